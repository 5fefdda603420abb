// Preparation engine of one slot: clear flags, color and depth loads, restores and HiZ bounds.
module chr_tile_buf_load_slot
  import chr_pkg::*;
  import chr_tile_buf_load_pkg::*;
#(
    parameter slot_t Slot = '0
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // JOB
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  tile_job_t job_i,
    output logic      done_o,
    input  logic      done_ready_i,
    output logic      busy_o,
    input  logic      drop_i,
    input  slot_t     drop_slot_i,

    // SLOT DESCRIPTION FOR THE STORE
    output logic        info_valid_o,
    output ctx_t        info_ctx_o,
    output format_e     info_fmt_o,
    output logic        info_half_o,
    output addr_t       info_color_row_o,
    output addr_t       info_pitch_o,
    output addr_t       info_depth_tile_o,
    output logic  [5:0] info_rows_o,
    output logic  [5:0] info_cols_o,
    output logic        info_color_store_o,
    output logic        info_depth_store_o,
    output logic [15:0] info_index_o,
    output addr_t       info_save_base_o,

    // PLANES
    output logic                      flag_set_o,
    output logic                      flag_load_o,
    output logic [1:0][NumLanes-1:0][WordsPerLane-1:0] flag_value_o,
    output logic       [NumLanes-1:0] wr_valid_o,
    output logic       [NumLanes-1:0] wr_depth_o,
    output word_addr_t [NumLanes-1:0] wr_word_o,
    output word_t      [NumLanes-1:0] wr_data_o,

    // MEMORY READS
    output logic        rd_req_valid_o,
    input  logic        rd_req_present_i,  // the client offers this request to the port
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic [NumContexts-1:0] rd_room_i,
    output logic [NumContexts-1:0] rd_drop_o,
    input  logic        rd_rsp_valid_i,
    output logic        rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the tag names the beat, errors fault elsewhere
    input  mem_rd_rsp_t rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // HIZ
    output logic     hiz_clr_valid_o,
    output slot_t    hiz_clr_slot_o,
    output depth_t   hiz_clr_z_o,
    output logic     hiz_set_valid_o,
    input  logic     hiz_set_ready_i,
    output hiz_set_t hiz_set_o
);

  `include "chr_assert.svh"

  localparam int unsigned BeatPixels = AxiDataWidth / 32;
  localparam int unsigned RowShift = $clog2(32 / BeatBytes);  // beats per row of 1-byte pixels
  localparam int unsigned SetupClocks = 4;

  typedef logic [AxiDataWidth-1:0] beat_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_CLEAR,
    ST_LOAD,
    ST_RESTORE,
    ST_FINISH
  } state_e;

  // JOB
  state_e          state_d;
  state_e          state_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the job carries more of the pass than a load needs
  tile_job_t       job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            job_take;
  logic      [1:0] setup_count_d;
  logic      [1:0] setup_count_q;

  logic            drop_slot;
  logic            drop_job;
  logic            restore;

  assign job_ready_o = (state_q == ST_IDLE);
  assign job_take = job_valid_i && job_ready_o;
  assign busy_o = (state_q != ST_IDLE);
  assign drop_slot = drop_i && (drop_slot_i == Slot);
  assign drop_job = drop_slot && (state_q != ST_IDLE);
  assign restore = job_q.restore;

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      job_q <= job_i;
    end
  end

  // GENERATIONS
  // A drop advances the slot's generation. Every read carries the generation
  // of its job, so beats still returning for a dropped job are recognised
  // and thrown away.
  gen_t gen_d;
  gen_t gen_q;

  assign gen_d = drop_slot ? gen_q + 1'b1 : gen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
    end else begin
      gen_q <= gen_d;
    end
  end

  // GENERATION REUSE
  // Reads of a slot are counted from the port's take to their last beat,
  // and the drops of the slot since it last had none outstanding. Once the
  // generation has gone round, a new job of the slot waits in setup for the
  // old reads, whose beats would otherwise match it.
  localparam int unsigned InflightWidth = 9;
  localparam int unsigned SpanWidth = GenWidth + 1;
  localparam logic [SpanWidth-1:0] SpanFull = SpanWidth'(1 << GenWidth);

  logic [InflightWidth-1:0] inflight_d;
  logic [InflightWidth-1:0] inflight_q;
  logic [SpanWidth-1:0] span_d;
  logic [SpanWidth-1:0] span_q;
  logic req_take;
  logic req_orphan;
  logic rsp_last;
  logic reuse_wait;
  logic quiet;
  /* verilator lint_off UNUSEDSIGNAL */  // only the slot is checked
  read_tag_t rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_tag = read_tag_t'(rd_rsp_i.tag);

  assign req_take = rd_req_valid_o && rd_req_ready_i;
  assign rsp_last = rd_rsp_valid_i && rd_rsp_ready_o && rd_rsp_i.last;
  assign reuse_wait = (span_q == SpanFull);
  assign inflight_d = inflight_q + InflightWidth'(req_take) - InflightWidth'(rsp_last);
  assign quiet = (inflight_q == '0) && !req_orphan;

  always_comb begin
    span_d = quiet ? SpanWidth'(drop_slot) : span_q;
    if (!quiet && drop_slot && (span_q != SpanFull)) begin
      span_d = span_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      span_q <= '0;
    end else begin
      inflight_q <= inflight_d;
      span_q <= span_d;
    end
  end

  // TILE ADDRESSES
  // Four clocks: multiplier operands, partial products, their sums, then the
  // base offsets. The operands are copied from job_q first, because the fanout
  // of job_q.ty made the products the slowest path of the unit. An RGBA16F job
  // covers rows 16 * half to 16 * half + 15 of the tile.
  logic         wide;
  logic  [ 1:0] size;
  logic  [23:0] pitch_low_d;
  logic  [23:0] pitch_low_q;
  logic  [23:0] pitch_high_d;
  logic  [23:0] pitch_high_q;
  logic  [15:0] tile_row_d;
  logic  [15:0] tile_row_q;
  logic  [ 5:0] tile_rows_d;
  logic  [ 5:0] tile_rows_q;
  logic  [ 5:0] rows_d;
  logic  [ 5:0] rows_q;
  logic  [ 5:0] cols_d;
  logic  [ 5:0] cols_q;
  addr_t        row_offset_d;
  addr_t        row_offset_q;
  addr_t        column_offset_d;
  addr_t        column_offset_q;
  logic  [15:0] tile_index_d;
  logic  [15:0] tile_index_q;
  addr_t        color_start_d;
  addr_t        color_start_q;
  addr_t        depth_tile_d;
  addr_t        depth_tile_q;
  logic  [15:0] rows_left;
  logic  [15:0] cols_left;
  logic         bottom_half;

  assign wide = (job_q.pass.color_fmt == FMT_RGBA16F);
  assign size = format_bytes_log(job_q.pass.color_fmt);
  assign bottom_half = wide && job_q.half;

  logic  [ 7:0] product_ty_q;
  addr_t        product_pitch_q;

  assign pitch_low_d = 24'(product_ty_q) * 24'(product_pitch_q[15:0]);
  assign pitch_high_d = 24'(product_ty_q) * 24'(product_pitch_q[31:16]);
  assign tile_row_d = 16'(job_q.ty) * 16'(job_q.pass.tiles_x);
  assign rows_left = job_q.pass.height - {3'd0, job_q.ty, 5'd0};
  assign cols_left = job_q.pass.width - {3'd0, job_q.tx, 5'd0};
  assign tile_rows_d = (rows_left >= 16'd32) ? 6'd32 : rows_left[5:0];
  assign cols_d = (cols_left >= 16'd32) ? 6'd32 : cols_left[5:0];

  always_comb begin
    if (!wide) begin
      rows_d = tile_rows_q;
    end else if (bottom_half) begin
      rows_d = (tile_rows_q > 6'd16) ? tile_rows_q - 6'd16 : 6'd0;
    end else begin
      rows_d = (tile_rows_q > 6'd16) ? 6'd16 : tile_rows_q;
    end
  end

  assign row_offset_d = addr_t'(pitch_low_q) + (addr_t'(pitch_high_q) << 16);
  assign column_offset_d = (addr_t'(job_q.tx) << (5 + size)) +
      (bottom_half ? (job_q.pass.color_pitch << 4) : '0);
  assign tile_index_d = tile_row_q + 16'(job_q.tx);

  assign color_start_d = job_q.pass.color_base + (row_offset_q << 5) + column_offset_q;
  assign depth_tile_d = job_q.pass.depth_base + {2'd0, tile_index_q[15:0], bottom_half, 13'd0};

  always_ff @(posedge clk_i) begin
    product_ty_q    <= job_q.ty;
    product_pitch_q <= job_q.pass.color_pitch;
    pitch_low_q     <= pitch_low_d;
    pitch_high_q    <= pitch_high_d;
    tile_row_q      <= tile_row_d;
    tile_rows_q     <= tile_rows_d;
    rows_q          <= rows_d;
    cols_q          <= cols_d;
    row_offset_q    <= row_offset_d;
    column_offset_q <= column_offset_d;
    tile_index_q    <= tile_index_d;
    color_start_q   <= color_start_d;
    depth_tile_q    <= depth_tile_d;
  end

  assign info_valid_o = (state_q == ST_CLEAR);
  assign info_ctx_o = job_q.pass.ctx;
  assign info_fmt_o = job_q.pass.color_fmt;
  assign info_half_o = bottom_half;
  assign info_color_row_o = color_start_q;
  assign info_pitch_o = job_q.pass.color_pitch;
  assign info_depth_tile_o = depth_tile_q;
  assign info_rows_o = rows_q;
  assign info_cols_o = cols_q;
  assign info_color_store_o = job_q.pass.color_store;
  assign info_depth_store_o = job_q.pass.depth_store;
  assign info_index_o = job_q.index;
  assign info_save_base_o = job_q.save_base;

  logic                   load_color;
  logic                   load_depth;
  logic [RowBeatWidth-1:0] row_mask;  // beats per row minus one
  logic [ChunkWidth-1:0]   last_chunk;
  logic [DepthBeatWidth:0]   last_depth_beat;

  assign load_color = !restore && (job_q.pass.color_load == LOAD_LOAD) && (rows_q != '0);
  assign load_depth = !restore && (job_q.pass.depth_load == LOAD_LOAD);
  assign row_mask = RowBeatWidth'((1 << (32'(size) + RowShift)) - 1);

  always_comb begin
    if (restore) begin
      last_chunk = ChunkWidth'(2 * DepthChunks - 1);
      last_depth_beat = (DepthBeatWidth + 1)'(2 * DepthBeats - 1);
    end else if (wide) begin
      last_chunk = ChunkWidth'(DepthChunks / 2 - 1);
      last_depth_beat = (DepthBeatWidth + 1)'(DepthBeats / 2 - 1);
    end else begin
      last_chunk = ChunkWidth'(DepthChunks - 1);
      last_depth_beat = (DepthBeatWidth + 1)'(DepthBeats - 1);
    end
  end

  // CLEAR
  // Every prepare sets the flags of both planes, and a load then writes over
  // the words it reads, so rows below the render area read as the clear value.
  assign flag_set_o = (state_q == ST_CLEAR);
  assign hiz_clr_valid_o = (state_q == ST_CLEAR) && !load_depth && !restore;
  assign hiz_clr_slot_o = Slot;
  assign hiz_clr_z_o = job_q.pass.clear_depth;

  // REQUESTS
  logic req_active;

  chr_tile_buf_load_req u_req (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (state_q == ST_CLEAR),
      .drop_i        (drop_job),
      .slot_i        (Slot),
      .ctx_i         (job_q.pass.ctx),
      .gen_i         (gen_q),
      .load_color_i  (load_color),
      .load_depth_i  (load_depth),
      .restore_i     (restore),
      .save_base_i   (job_q.save_base),
      .color_start_i (color_start_q),
      .color_pitch_i (job_q.pass.color_pitch),
      .depth_tile_i  (depth_tile_q),
      .rows_i        (rows_q),
      .row_mask_i    (row_mask),
      .last_chunk_i  (last_chunk),
      .active_o      (req_active),
      .orphan_o      (req_orphan),
      .drop_o        (rd_drop_o),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_present_i(rd_req_present_i),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_room_i     (rd_room_i)
  );

  // READ DATA AND PLANE WRITES
  logic                   data_idle;
  depth_t                 restore_zmin;
  depth_t                 restore_zmax;
  logic                   depth_valid;  // a depth beat was taken
  /* verilator lint_off UNUSEDSIGNAL */  // the bounds read 24 bits of each sample
  beat_t                  depth_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [          7:0] depth_word;
  logic   [PartWidth-1:0] depth_part;
  logic                   depth_form;
  block_t                 restore_block_d;
  block_t                 restore_block_q;

  chr_tile_buf_load_data u_data (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (state_q == ST_CLEAR),
      .load_i           (state_q == ST_LOAD),
      .drop_i           (drop_job),
      .slot_i           (Slot),
      .gen_i            (gen_q),
      .load_color_i     (load_color),
      .load_depth_i     (load_depth),
      .restore_i        (restore),
      .wide_i           (wide),
      .bottom_half_i    (bottom_half),
      .size_i           (size),
      .rows_i           (rows_q),
      .row_mask_i       (row_mask),
      .last_depth_beat_i(last_depth_beat),
      .clear_color_i    (job_q.pass.clear_color[31:0]),
      .restore_block_i  (restore_block_q),
      .idle_o           (data_idle),
      .restore_zmin_o   (restore_zmin),
      .restore_zmax_o   (restore_zmax),
      .depth_valid_o    (depth_valid),
      .depth_beat_o     (depth_beat),
      .depth_word_o     (depth_word),
      .depth_part_o     (depth_part),
      .depth_form_o     (depth_form),
      .flag_value_o     (flag_value_o),
      .wr_valid_o       (wr_valid_o),
      .wr_depth_o       (wr_depth_o),
      .wr_word_o        (wr_word_o),
      .wr_data_o        (wr_data_o),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_ready_o   (rd_rsp_ready_o),
      .rd_rsp_i         (rd_rsp_i)
  );

  // HIZ BOUNDS OF LOADED DEPTH
  // Each beat folds to a bound per sample pair, then to one, then into the
  // accumulator of its block column. The set reads the accumulator a clock
  // later, which is safe because a column is next written a quad row later.
  localparam int unsigned NumPairs = BeatPixels / 2;

  logic           fold_valid_d;
  logic           fold_valid_q;
  depth_t   [NumPairs-1:0] fold_min_d;
  depth_t   [NumPairs-1:0] fold_min_q;
  depth_t   [NumPairs-1:0] fold_max_d;
  depth_t   [NumPairs-1:0] fold_max_q;
  logic           fold_first_q;
  logic           fold_last_q;
  logic     [1:0] fold_column_q;
  block_t         fold_block_q;
  depth_t   [3:0] block_min_q;
  depth_t   [3:0] block_max_q;
  depth_t   [3:0] block_min_d;
  depth_t   [3:0] block_max_d;
  logic     [3:0] depth_qx;
  logic     [3:0] depth_qy;
  depth_t         beat_min;
  depth_t         beat_max;
  logic           merge_valid_q;
  depth_t         merge_min_q;
  depth_t         merge_max_q;
  logic           merge_first_q;
  logic           merge_last_q;
  logic     [1:0] merge_column_q;
  block_t         merge_block_q;
  logic           pend_valid_q;
  logic     [1:0] pend_column_q;
  block_t         pend_block_q;
  logic           set_valid_d;
  logic           set_valid_q;
  logic           set_hold;  // the bound waits for the HiZ port
  hiz_set_t       set_d;
  hiz_set_t       set_q;

  assign depth_qx = depth_word[3:0];
  assign depth_qy = depth_word[7:4];
  assign fold_valid_d = depth_valid;

  // Bounds of each sample pair
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_fold
    depth_t first;
    depth_t second;

    assign first = depth_beat[64*pair+:24];
    assign second = depth_beat[64*pair+32+:24];
    assign fold_min_d[pair] = (first < second) ? first : second;
    assign fold_max_d[pair] = (first > second) ? first : second;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q  <= 1'b0;
      merge_valid_q <= 1'b0;
      pend_valid_q  <= 1'b0;
      set_valid_q   <= 1'b0;
    end else begin
      fold_valid_q  <= fold_valid_d && !drop_job;
      merge_valid_q <= fold_valid_q && !drop_job;
      pend_valid_q  <= merge_valid_q && merge_last_q && !drop_job;
      set_valid_q   <= set_valid_d && !drop_job;
    end
  end

  always_ff @(posedge clk_i) begin
    fold_min_q    <= fold_min_d;
    fold_max_q    <= fold_max_d;
    fold_first_q  <= (depth_qx[1:0] == 2'd0) && (depth_qy[1:0] == 2'd0) && (depth_part == '0);
    fold_last_q   <= (depth_qx[1:0] == 2'd3) && (depth_qy[1:0] == 2'd3) && depth_form;
    fold_column_q <= depth_qx[3:2];
    fold_block_q  <= quad_block(depth_qx, depth_qy);
  end

  // Bounds of the beat as a tree of compares
  always_comb begin
    depth_t [NumPairs-1:0] low;
    depth_t [NumPairs-1:0] high;
    low  = fold_min_q;
    high = fold_max_q;
    for (int unsigned width = NumPairs; width > 1; width = width / 2) begin
      for (int unsigned index = 0; index < width / 2; index++) begin
        low[index]  = (low[2*index] < low[2*index+1]) ? low[2*index] : low[2*index+1];
        high[index] = (high[2*index] > high[2*index+1]) ? high[2*index] : high[2*index+1];
      end
    end
    beat_min = low[0];
    beat_max = high[0];
  end

  always_ff @(posedge clk_i) begin
    merge_min_q    <= beat_min;
    merge_max_q    <= beat_max;
    merge_first_q  <= fold_first_q;
    merge_last_q   <= fold_last_q;
    merge_column_q <= fold_column_q;
    merge_block_q  <= fold_block_q;
    pend_column_q  <= merge_column_q;
    pend_block_q   <= merge_block_q;
  end

  always_comb begin
    block_min_d = block_min_q;
    block_max_d = block_max_q;
    if (merge_valid_q) begin
      if (merge_first_q || (merge_min_q < block_min_q[merge_column_q])) begin
        block_min_d[merge_column_q] = merge_min_q;
      end
      if (merge_first_q || (merge_max_q > block_max_q[merge_column_q])) begin
        block_max_d[merge_column_q] = merge_max_q;
      end
    end
  end

  // A restore sends the saved bounds of block restore_block_q, one block
  // each clock that the HiZ port takes the last one. The other slot's engine
  // shares the port.
  assign set_hold = set_valid_q && !hiz_set_ready_i;
  assign set_valid_d = set_hold || pend_valid_q || (state_q == ST_RESTORE);
  assign set_d.slot = Slot;

  always_comb begin
    if (state_q == ST_RESTORE) begin
      set_d.block = restore_block_q;
      set_d.zmin  = restore_zmin;
      set_d.zmax  = restore_zmax;
    end else begin
      set_d.block = pend_block_q;
      set_d.zmin  = block_min_q[pend_column_q];
      set_d.zmax  = block_max_q[pend_column_q];
    end
  end

  always_ff @(posedge clk_i) begin
    block_min_q <= block_min_d;
    block_max_q <= block_max_d;
    if (!set_hold) begin
      set_q <= set_d;
    end
  end

  assign hiz_set_valid_o = set_valid_q && !drop_slot;
  assign hiz_set_o = set_q;

  // SEQUENCE
  logic drained;

  assign drained = data_idle && !fold_valid_q && !merge_valid_q && !pend_valid_q &&
      !set_valid_q && !req_active;

  always_comb begin
    state_d = state_q;
    setup_count_d = setup_count_q;
    restore_block_d = restore_block_q;
    case (state_q)
      ST_IDLE: begin
        setup_count_d = '0;
        if (job_take) begin
          state_d = ST_SETUP;
        end
      end
      ST_SETUP: begin
        // A read left over from a dropped job goes out first
        if (setup_count_q != 2'(SetupClocks - 1)) begin
          setup_count_d = setup_count_q + 2'd1;
        end else if (!req_active && !reuse_wait) begin
          state_d = ST_CLEAR;
        end
      end
      ST_CLEAR: state_d = ST_LOAD;
      ST_LOAD: begin
        restore_block_d = '0;
        if (drained) begin
          state_d = restore ? ST_RESTORE : ST_FINISH;
        end
      end
      ST_RESTORE: begin
        if (!set_hold) begin
          restore_block_d = restore_block_q + 1'b1;
          if (restore_block_q == block_t'(NumBlocks - 1)) begin
            state_d = ST_FINISH;
          end
        end
      end
      ST_FINISH: begin
        if (done_o && done_ready_i) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
    if (drop_job) begin
      state_d = ST_IDLE;
      setup_count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      setup_count_q <= '0;
    end else begin
      state_q       <= state_d;
      setup_count_q <= setup_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    restore_block_q <= restore_block_d;
  end

  // The scheduler ignores a done in the clock of a drop, so it is not masked
  // here, which keeps the drop out of the done path. Done waits for the
  // restore's last bound and for the other slot's done.
  assign done_o = (state_q == ST_FINISH) && !set_valid_q;
  assign flag_load_o = (state_q == ST_RESTORE) && (restore_block_q == '0) && !drop_job;

  // ASSERTIONS
  `CHR_ASSERT(job_payload_stable, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `CHR_ASSERT(request_payload_stable, rd_req_valid_o && rd_req_present_i && !rd_req_ready_i |=>
              rd_req_valid_o && $stable(rd_req_o))
  `CHR_ASSERT(bound_not_overwritten, pend_valid_q |-> !set_hold)
  `CHR_ASSERT(ready_only_when_presented, rd_req_ready_i |-> rd_req_present_i)
  `CHR_ASSERT(orphan_after_drop, req_orphan |-> (state_q inside {ST_IDLE, ST_SETUP}))
  `CHR_ASSERT(no_write_before_clear, (wr_valid_o != '0) |-> (state_q == ST_LOAD))
  `CHR_ASSERT(known_job_valid, !$isunknown(job_valid_i))
  `CHR_ASSERT_KNOWN(known_response_valid, rd_rsp_valid_i)
  `CHR_ASSERT_KNOWN(known_request_ready, rd_req_ready_i)
  `CHR_COVER(orphan_read, req_orphan && req_take)
  `CHR_COVER(reuse_wait_seen, (state_q == ST_SETUP) && reuse_wait)
  `CHR_ASSERT(inflight_no_wrap, !((inflight_q == '0) && rsp_last && !req_take))
  `CHR_ASSERT(inflight_bounded, inflight_q != '1)
  `CHR_ASSERT(own_beats, rd_rsp_valid_i |-> (rsp_tag.slot == Slot))
  `CHR_COVER(bound_held, set_hold)

endmodule
