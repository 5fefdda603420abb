// Tile store engine of one bank: resolve and write the color plane, write the depth plane, or save the bank.
module chr_tile_buf_store
  import chr_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // STORE COMMAND
    input  logic  store_valid_i,
    output logic  store_ready_o,
    input  slot_t store_slot_i,
    input  logic  store_discard_i,
    input  logic  store_save_i,
    input  resume_t store_resume_i,
    output logic  store_sent_o,
    output logic  empty_o,  // the store offered now writes nothing
    output ctx_t  ctx_o,
    output logic  requests_done_o,
    output logic  busy_o,

    // SLOT DESCRIPTIONS
    input ctx_t    [NumSlots-1:0]      info_ctx_i,
    input format_e [NumSlots-1:0]      info_fmt_i,
    input logic    [NumSlots-1:0]      info_half_i,
    input addr_t   [NumSlots-1:0]      info_color_row_i,
    input addr_t   [NumSlots-1:0]      info_pitch_i,
    input addr_t   [NumSlots-1:0]      info_depth_tile_i,
    input logic    [NumSlots-1:0][5:0] info_rows_i,
    input logic    [NumSlots-1:0][5:0] info_cols_i,
    input logic    [NumSlots-1:0]      info_color_store_i,
    input logic    [NumSlots-1:0]      info_depth_store_i,
    input logic    [NumSlots-1:0][15:0] info_index_i,
    input addr_t   [NumSlots-1:0]      info_save_base_i,

    // SAVE RECORD SOURCES, OF THE STORING SLOT
    input logic       [1:0][NumLanes-1:0][WordsPerLane-1:0] flags_i,
    input hiz_bound_t [NumBlocks-1:0]                         bounds_i,

    // PLANE READS
    output logic       [NumLanes-1:0] rd_valid_o,
    output logic                      rd_depth_o,
    output word_addr_t [NumLanes-1:0] rd_word_o,
    input  word_t      [NumLanes-1:0] rd_data_i,

    // MEMORY WRITES
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output mem_wr_req_t wr_req_o,
    output logic        wr_dat_valid_o,
    input  logic        wr_dat_ready_i,
    output mem_wr_dat_t wr_dat_o,
    input  logic [NumContexts-1:0] wr_room_i
);

  `include "chr_assert.svh"

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned RowShift = $clog2(32 / BeatBytes);  // beats per row of 1-byte pixels
  localparam int unsigned BufferBits = 2048;  // two pixel rows, one RGBA16F row or four words
  localparam int unsigned BufferBeats = BufferBits / AxiDataWidth;
  localparam int unsigned DepthBeats = 16384 / BeatBytes;
  localparam int unsigned MaxBurst = 4096 / BeatBytes;  // what the write room admits
  localparam int unsigned DepthChunks = DepthBeats / MaxBurst;
  localparam int unsigned ColorSteps = QuadsPerSide / NumLanes;
  localparam int unsigned DepthSteps = 4 / NumLanes;
  localparam int unsigned DepthGroups = 64;
  localparam int unsigned ResolveLatency = 5;
  localparam int unsigned StepWidth = $clog2(ColorSteps + 1);
  localparam int unsigned BeatWidth = $clog2(BufferBeats);
  localparam int unsigned ChunkWidth = $clog2(DepthChunks) + 1;  // a save writes both planes
  localparam int unsigned SaveBeats = 2 * DepthBeats + BufferBeats;  // planes and the record
  localparam int unsigned TotalWidth = $clog2(SaveBeats + 1);

  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [BufferBits-1:0] buffer_t;

  // COMMAND
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN
  } state_e;

  state_e                  state_d;
  state_e                  state_q;
  logic                    store_take;
  slot_t                   slot_q;
  ctx_t                    ctx_q;
  format_e                 fmt_q;
  logic                    half_q;
  logic  [            1:0] size_q;
  logic                    wide_q;  // RGBA16F, one pixel row per buffer
  logic  [            5:0] rows_q;
  logic  [            5:0] items_q;
  logic  [            8:0] byte_limit_q;
  logic  [  BeatWidth-1:0] row_mask_q;  // beats per row minus one
  logic                    do_depth_q;
  logic                    save_q;
  resume_t                 resume_q;
  logic  [           15:0] index_q;
  logic                    take_save;
  logic                    empty_store;
  logic                    take_color;
  logic                    take_depth;
  format_e                 take_fmt;
  logic  [            1:0] take_size;
  logic  [            5:0] take_rows;
  logic  [            4:0] take_shift;

  assign take_fmt = info_fmt_i[store_slot_i];
  assign take_size = format_bytes_log(take_fmt);
  assign take_rows = info_rows_i[store_slot_i];
  assign take_shift = 5'(take_size) + 5'(RowShift);
  assign take_color = info_color_store_i[store_slot_i] && (take_rows != '0);
  assign take_depth = info_depth_store_i[store_slot_i];
  assign take_save = store_save_i && !store_discard_i;

  assign store_ready_o = (state_q == ST_IDLE);
  assign store_take = store_valid_i && store_ready_o;
  assign empty_store = store_discard_i || (!take_save && !take_color && !take_depth);
  assign empty_o = empty_store;
  assign ctx_o = info_ctx_i[store_slot_i];
  assign busy_o = (state_q == ST_RUN);

  always_ff @(posedge clk_i) begin
    if (store_take) begin
      slot_q       <= store_slot_i;
      ctx_q        <= info_ctx_i[store_slot_i];
      fmt_q        <= take_fmt;
      half_q       <= info_half_i[store_slot_i];
      size_q       <= take_size;
      wide_q       <= (take_fmt == FMT_RGBA16F);
      rows_q       <= take_rows;
      items_q      <= (take_fmt == FMT_RGBA16F) ? take_rows : ((take_rows + 6'd1) >> 1);
      byte_limit_q <= 9'(info_cols_i[store_slot_i]) << take_size;
      row_mask_q   <= BeatWidth'((1 << take_shift) - 1);
      do_depth_q   <= take_depth;
      save_q       <= take_save;
      resume_q     <= store_resume_i;
      index_q      <= info_index_i[store_slot_i];
    end
  end

  // REQUESTS
  // Color rows come first, one burst each, then the depth plane in bursts of
  // the largest length. The memory port splits bursts at 4 KiB boundaries.
  // A save writes the save area in order: both planes in bursts of the
  // largest length, then the record.
  logic                    req_record_d;
  logic                    req_record_q;
  logic                    req_active_d;
  logic                    req_active_q;
  logic                    req_depth_d;
  logic                    req_depth_q;
  logic  [            5:0] req_row_d;
  logic  [            5:0] req_row_q;
  logic  [ ChunkWidth-1:0] req_chunk_d;
  logic  [ ChunkWidth-1:0] req_chunk_q;
  addr_t                   req_addr_d;
  addr_t                   req_addr_q;
  addr_t                   req_step_d;
  addr_t                   req_step_q;
  logic  [MemLenWidth-1:0] req_len;
  logic                    req_take;
  logic                    chunk_ready;
  logic                    requests_done;
  logic  [ ChunkWidth-1:0] last_chunk;

  always_comb begin
    if (req_record_q) begin
      req_len = MemLenWidth'(BufferBeats - 1);
    end else if (req_depth_q) begin
      req_len = MemLenWidth'(MaxBurst - 1);
    end else begin
      req_len = MemLenWidth'(row_mask_q);
    end
    if (save_q) begin
      last_chunk = ChunkWidth'(2 * DepthChunks - 1);
    end else if (wide_q) begin
      last_chunk = ChunkWidth'(DepthChunks / 2 - 1);
    end else begin
      last_chunk = ChunkWidth'(DepthChunks - 1);
    end
  end

  assign wr_req_valid_o = (state_q == ST_RUN) && req_active_q && chunk_ready && wr_room_i[ctx_q];
  assign wr_req_o.ctx = ctx_q;
  assign wr_req_o.addr = req_addr_q;
  assign wr_req_o.len = req_len;
  assign wr_req_o.exempt = save_q;
  assign req_take = wr_req_valid_o && wr_req_ready_i;
  assign requests_done = (state_q == ST_RUN) && !req_active_q;
  assign requests_done_o = requests_done;

  always_comb begin
    req_active_d = req_active_q;
    req_record_d = req_record_q;
    req_depth_d = req_depth_q;
    req_row_d = req_row_q;
    req_chunk_d = req_chunk_q;
    req_addr_d = req_addr_q;
    req_step_d = req_step_q;
    if (store_take) begin
      req_active_d = !empty_store;
      req_record_d = 1'b0;
      req_depth_d = take_save || !take_color;
      req_row_d = '0;
      req_chunk_d = '0;
      if (take_save) begin
        req_addr_d = info_save_base_i[store_slot_i];
      end else if (take_color) begin
        req_addr_d = info_color_row_i[store_slot_i];
      end else begin
        req_addr_d = info_depth_tile_i[store_slot_i];
      end
      req_step_d = (take_color && !take_save) ? info_pitch_i[store_slot_i] :
          addr_t'(MaxBurst * BeatBytes);
    end else if (req_take) begin
      req_addr_d = req_addr_q + req_step_q;
      if (req_record_q) begin
        req_active_d = 1'b0;
      end else if (!req_depth_q) begin
        req_row_d = req_row_q + 6'd1;
        if (req_row_d == rows_q) begin
          req_active_d = do_depth_q;
          req_depth_d  = 1'b1;
          req_addr_d   = info_depth_tile_i[slot_q];
          req_step_d   = addr_t'(MaxBurst * BeatBytes);
        end
      end else begin
        req_chunk_d = req_chunk_q + 1'b1;
        if (req_chunk_q == last_chunk) begin
          req_active_d = save_q;
          req_record_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_active_q <= 1'b0;
    end else begin
      req_active_q <= req_active_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_record_q <= req_record_d;
    req_depth_q <= req_depth_d;
    req_row_q   <= req_row_d;
    req_chunk_q <= req_chunk_d;
    req_addr_q  <= req_addr_d;
    req_step_q  <= req_step_d;
  end

  // Burst lengths for the data side, in request order
  localparam int unsigned ChunkDepth = 4;

  logic                            chunk_valid;
  logic                            chunk_pop;
  logic [         MemLenWidth-1:0] chunk_len;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy outputs of the queue are not needed
  logic [$clog2(ChunkDepth+1)-1:0] chunk_count;
  logic                            chunk_full;
  /* verilator lint_on UNUSEDSIGNAL */

  chr_fifo #(
      .Width(MemLenWidth),
      .Depth(ChunkDepth)
  ) u_chunks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(req_take),
      .push_ready_o(chunk_ready),
      .push_data_i (req_len),
      .pop_valid_o (chunk_valid),
      .pop_ready_i (chunk_pop),
      .pop_data_o  (chunk_len),
      .count_o     (chunk_count),
      .full_o      (chunk_full)
  );

  // FILL
  // Two buffers alternate: one fills from the planes while the other drains.
  // A buffer is claimed when its last read issues and freed when it drains,
  // because color arrives through the resolve stages later than depth.
  logic                 fill_active_d;
  logic                 fill_active_q;
  logic                 fill_depth_d;  // raw words, depth or saved planes
  logic                 fill_depth_q;
  logic                 fill_plane_d;  // plane read, depth when set
  logic                 fill_plane_q;
  logic                 fill_record_d;
  logic                 fill_record_q;
  logic [          5:0] fill_index_d;  // row pair, RGBA16F row, or group of four words
  logic [          5:0] fill_index_q;
  logic [StepWidth-1:0] fill_step_d;
  logic [StepWidth-1:0] fill_step_q;
  logic                 fill_buffer_d;
  logic                 fill_buffer_q;
  logic [          1:0] claim_d;
  logic [          1:0] claim_q;
  logic [          1:0] buffer_full_d;
  logic [          1:0] buffer_full_q;
  logic                 fill_go;
  logic                 fill_last_step;
  logic                 fill_last_item;
  logic [          5:0] last_group;

  // An RGBA16F job stores the depth groups of its own half
  assign last_group = (wide_q && !half_q && !save_q) ? 6'(DepthGroups / 2 - 1) :
      6'(DepthGroups - 1);
  logic [          1:0] drain_free;

  assign fill_go = (state_q == ST_RUN) && fill_active_q && !claim_q[fill_buffer_q];
  assign fill_last_step = fill_depth_q ? (fill_step_q == StepWidth'(DepthSteps - 1)) :
      (fill_step_q == StepWidth'(ColorSteps - 1));
  assign fill_last_item = fill_depth_q ? (fill_index_q == last_group) :
      ((fill_index_q + 6'd1) == items_q);

  assign rd_depth_o = fill_plane_q;
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_read
    assign rd_valid_o[lane] = fill_go && !fill_record_q;
    assign rd_word_o[lane] = fill_depth_q ?
        word_addr_t'(32'(fill_index_q) * DepthSteps + 32'(fill_step_q)) :
        word_addr_t'(32'(fill_index_q[3:0]) * ColorSteps + 32'(fill_step_q));
  end

  always_comb begin
    fill_active_d = fill_active_q;
    fill_depth_d  = fill_depth_q;
    fill_plane_d  = fill_plane_q;
    fill_record_d = fill_record_q;
    fill_index_d  = fill_index_q;
    fill_step_d   = fill_step_q;
    fill_buffer_d = fill_buffer_q;
    claim_d       = claim_q & ~drain_free;
    if (store_take) begin
      fill_active_d = !empty_store;
      fill_depth_d  = take_save || !take_color;
      fill_plane_d  = !take_save && !take_color;
      fill_record_d = 1'b0;
      fill_index_d  = (!take_save && !take_color && info_half_i[store_slot_i]) ? 6'd32 : 6'd0;
      fill_step_d   = '0;
      fill_buffer_d = 1'b0;
    end else if (fill_go && fill_record_q) begin
      fill_buffer_d = !fill_buffer_q;
      claim_d[fill_buffer_q] = 1'b1;
      fill_active_d = 1'b0;
    end else if (fill_go) begin
      fill_step_d = fill_step_q + 1'b1;
      if (fill_last_step) begin
        fill_step_d   = '0;
        fill_index_d  = fill_index_q + 6'd1;
        fill_buffer_d = !fill_buffer_q;
        claim_d[fill_buffer_q] = 1'b1;
        if (fill_last_item && save_q) begin
          fill_index_d  = '0;
          fill_plane_d  = 1'b1;
          fill_record_d = fill_plane_q;
        end else if (fill_last_item) begin
          fill_index_d  = half_q ? 6'd32 : 6'd0;
          fill_depth_d  = 1'b1;
          fill_plane_d  = 1'b1;
          fill_active_d = !fill_depth_q && do_depth_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      claim_q       <= '0;
    end else begin
      fill_active_q <= fill_active_d;
      claim_q       <= claim_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_depth_q  <= fill_depth_d;
    fill_plane_q  <= fill_plane_d;
    fill_record_q <= fill_record_d;
    fill_index_q  <= fill_index_d;
    fill_step_q   <= fill_step_d;
    fill_buffer_q <= fill_buffer_d;
  end

  // Read tags, aligned with the plane data and then with the resolve result
  typedef struct packed {
    logic                 valid;
    logic                 buffer;
    logic                 depth;
    logic                 last;
    logic                 bottom;  // the buffer holds a second pixel row
    logic [StepWidth-1:0] step;
  } read_tag_t;

  read_tag_t [PlaneRdLatency-1:0] tag_q;
  read_tag_t [ResolveLatency-1:0] resolve_tag_q;
  read_tag_t                      tag_in;
  read_tag_t                      plane_tag;
  /* verilator lint_off UNUSEDSIGNAL */  // the path of a tag tells its kind
  read_tag_t                      depth_arrive;
  read_tag_t                      color_arrive;
  /* verilator lint_on UNUSEDSIGNAL */
  read_tag_t                      color_tag;

  assign tag_in.valid  = fill_go && !fill_record_q;
  assign tag_in.buffer = fill_buffer_q;
  assign tag_in.depth  = fill_depth_q;
  assign tag_in.last   = fill_last_step;
  assign tag_in.bottom = fill_depth_q || (!wide_q && ((32'(fill_index_q) * 2 + 1) < 32'(rows_q)));
  assign tag_in.step   = fill_step_q;

  assign plane_tag = tag_q[PlaneRdLatency-1];

  always_comb begin
    color_tag = plane_tag;
    color_tag.valid = plane_tag.valid && !plane_tag.depth;
    depth_arrive = plane_tag;
    depth_arrive.valid = plane_tag.valid && plane_tag.depth;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q         <= '0;
      resolve_tag_q <= '0;
    end else begin
      tag_q         <= {tag_q[PlaneRdLatency-2:0], tag_in};
      resolve_tag_q <= {resolve_tag_q[ResolveLatency-2:0], color_tag};
    end
  end

  assign color_arrive = resolve_tag_q[ResolveLatency-1];

  // Resolve
  logic [NumLanes-1:0][127:0] resolved;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_resolve
    chr_tile_buf_resolve u_resolve (
        .clk_i   (clk_i),
        .fmt_i   (fmt_q),
        .word_i  (rd_data_i[lane]),
        .result_o(resolved[lane])
    );
  end

  // Buffer contents
  logic [NumLanes-1:0][3:0] color_qx;
  logic [NumLanes-1:0][1:0] depth_position;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_position
    assign color_qx[lane] = 4'(NumLanes * 32'(color_arrive.step) + lane);
    assign depth_position[lane] = 2'(NumLanes * 32'(depth_arrive.step) + lane);
  end

  // Save record
  logic [BufferBits/32-1:0][31:0] record;

  always_comb begin
    record = '0;
    record[0] = {15'd0, half_q, index_q};
    record[1] = 32'(resume_q.rec);
    record[2] = 32'(resume_q.block);
    record[3] = 32'(resume_q.state);
    for (int unsigned plane = 0; plane < 2; plane++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        for (int unsigned word = 0; word < WordsPerLane; word++) begin
          record[8+8*plane+(NumLanes*word+lane)/32][(NumLanes*word+lane)%32] =
              flags_i[plane][lane][word];
        end
      end
    end
    for (int unsigned block = 0; block < NumBlocks; block++) begin
      record[24+2*block]   = 32'(bounds_i[block].zmin);
      record[24+2*block+1] = 32'(bounds_i[block].zmax);
    end
  end

  buffer_t [1:0]                buffer_q;
  buffer_t [1:0]                buffer_d;
  logic    [1:0][BeatWidth-1:0] buffer_last_d;  // index of the buffer's last beat
  logic    [1:0][BeatWidth-1:0] buffer_last_q;
  logic    [1:0]                buffer_depth_d;
  logic    [1:0]                buffer_depth_q;

  always_comb begin
    buffer_d = buffer_q;
    buffer_last_d = buffer_last_q;
    buffer_depth_d = buffer_depth_q;
    buffer_full_d = buffer_full_q & ~drain_free;

    if (color_arrive.valid) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (wide_q) begin
          buffer_d[color_arrive.buffer][128*color_qx[lane]+:128] = resolved[lane];
        end else begin
          buffer_d[color_arrive.buffer][64*color_qx[lane]+:64] = resolved[lane][63:0];
          buffer_d[color_arrive.buffer][1024+64*color_qx[lane]+:64] = resolved[lane][127:64];
        end
      end
      if (color_arrive.last) begin
        buffer_full_d[color_arrive.buffer] = 1'b1;
        buffer_depth_d[color_arrive.buffer] = 1'b0;
        buffer_last_d[color_arrive.buffer] = color_arrive.bottom ?
            BeatWidth'({row_mask_q, 1'b1}) : row_mask_q;
      end
    end

    if (fill_go && fill_record_q) begin
      buffer_d[fill_buffer_q] = record;
      buffer_full_d[fill_buffer_q] = 1'b1;
      buffer_depth_d[fill_buffer_q] = 1'b1;
      buffer_last_d[fill_buffer_q] = BeatWidth'(BufferBeats - 1);
    end

    if (depth_arrive.valid) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        buffer_d[depth_arrive.buffer][WordBits*depth_position[lane]+:WordBits] = rd_data_i[lane];
      end
      if (depth_arrive.last) begin
        buffer_full_d[depth_arrive.buffer] = 1'b1;
        buffer_depth_d[depth_arrive.buffer] = 1'b1;
        buffer_last_d[depth_arrive.buffer] = BeatWidth'(BufferBeats - 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_full_q <= '0;
    end else begin
      buffer_full_q <= buffer_full_d;
    end
  end

  always_ff @(posedge clk_i) begin
    buffer_q       <= buffer_d;
    buffer_last_q  <= buffer_last_d;
    buffer_depth_q <= buffer_depth_d;
  end

  // DRAIN
  // Pixels of 1 and 2 bytes are packed from the low bytes of the buffer's
  // 32-bit fields, so each packed view has its own beat count.
  localparam int unsigned ByteBeats = BufferBeats / 4;
  localparam int unsigned ShortBeats = BufferBeats / 2;

  logic                   drain_buffer_d;
  logic                   drain_buffer_q;
  logic [  BeatWidth-1:0] drain_beat_d;
  logic [  BeatWidth-1:0] drain_beat_q;
  logic [MemLenWidth-1:0] chunk_beat_d;
  logic [MemLenWidth-1:0] chunk_beat_q;
  logic [ TotalWidth-1:0] total_d;
  logic [ TotalWidth-1:0] total_q;
  logic                   beat_take;
  logic                   last_beat;
  logic [  BeatWidth-1:0] row_beat;
  logic [            8:0] row_byte;
  logic                   sent_d;
  logic                   sent_q;
  buffer_t                drain_words;
  logic [ 8*64-1:0]       byte_view;
  logic [16*64-1:0]       short_view;
  beat_t                  byte_beat;
  beat_t                  short_beat;
  logic                   drain_depth;

  assign drain_words = buffer_q[drain_buffer_q];
  assign drain_depth = buffer_depth_q[drain_buffer_q];

  for (genvar field = 0; field < 64; field++) begin : g_view
    assign byte_view[8*field+:8] = drain_words[32*field+:8];
    assign short_view[16*field+:16] = drain_words[32*field+:16];
  end

  assign byte_beat = byte_view[AxiDataWidth*drain_beat_q[$clog2(ByteBeats)-1:0]+:AxiDataWidth];
  assign short_beat = short_view[AxiDataWidth*drain_beat_q[$clog2(ShortBeats)-1:0]+:AxiDataWidth];

  always_comb begin
    if (drain_depth || size_q[1]) begin
      wr_dat_o.data = drain_words[AxiDataWidth*drain_beat_q+:AxiDataWidth];
    end else if (size_q[0]) begin
      wr_dat_o.data = short_beat;
    end else begin
      wr_dat_o.data = byte_beat;
    end
  end

  assign wr_dat_valid_o = (state_q == ST_RUN) && buffer_full_q[drain_buffer_q] && chunk_valid;
  assign wr_dat_o.last = (chunk_beat_q == chunk_len);
  assign row_beat = drain_beat_q & row_mask_q;
  assign row_byte = 9'(row_beat) * 9'(BeatBytes);

  for (genvar index = 0; index < BeatBytes; index++) begin : g_strobe
    assign wr_dat_o.strb[index] = drain_depth || ((row_byte + 9'(index)) < byte_limit_q);
  end

  assign beat_take = wr_dat_valid_o && wr_dat_ready_i;
  assign last_beat = (drain_beat_q == buffer_last_q[drain_buffer_q]);
  assign chunk_pop = beat_take && wr_dat_o.last;

  always_comb begin
    drain_free = '0;
    drain_buffer_d = drain_buffer_q;
    drain_beat_d = drain_beat_q;
    chunk_beat_d = chunk_beat_q;
    total_d = total_q;
    sent_d = 1'b0;
    if (store_take) begin
      drain_buffer_d = 1'b0;
      drain_beat_d = '0;
      chunk_beat_d = '0;
      if (take_save) begin
        total_d = TotalWidth'(SaveBeats);
      end else begin
        total_d = (take_color ? TotalWidth'(take_rows) << take_shift : '0) +
            (take_depth ? TotalWidth'(DepthBeats) >> (take_fmt == FMT_RGBA16F) : '0);
      end
      sent_d = empty_store;
    end else if (beat_take) begin
      drain_beat_d = drain_beat_q + 1'b1;
      chunk_beat_d = wr_dat_o.last ? '0 : chunk_beat_q + 1'b1;
      total_d = total_q - 1'b1;
      sent_d = (total_q == TotalWidth'(1));
      if (last_beat) begin
        drain_free[drain_buffer_q] = 1'b1;
        drain_buffer_d = !drain_buffer_q;
        drain_beat_d = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= sent_d;
    end
  end

  always_ff @(posedge clk_i) begin
    drain_buffer_q <= drain_buffer_d;
    drain_beat_q   <= drain_beat_d;
    chunk_beat_q   <= chunk_beat_d;
    total_q        <= total_d;
  end

  assign store_sent_o = sent_q;

  always_comb begin
    state_d = state_q;
    if (store_take && !empty_store) begin
      state_d = ST_RUN;
    end else if ((state_q == ST_RUN) && beat_take && (total_q == TotalWidth'(1))) begin
      state_d = ST_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(request_payload_stable,
              wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  `CHR_ASSERT(data_payload_stable, wr_dat_valid_o && !wr_dat_ready_i |=> wr_dat_valid_o && $stable
                                   (wr_dat_o))
  `CHR_ASSERT(store_command_stable, store_valid_i && !store_ready_o |=> store_valid_i && $stable
                                    (store_slot_i) && $stable(store_discard_i))
  `CHR_ASSERT(row_burst_in_page,
              wr_req_valid_o && !req_depth_q |->
                  ((32'(wr_req_o.addr[11:0]) + (32'(wr_req_o.len) + 1) * BeatBytes) <= 4096))
  `CHR_ASSERT(burst_aligned, wr_req_valid_o |-> (wr_req_o.addr % BeatBytes == 0))
  `CHR_ASSERT(color_never_overwrites, color_arrive.valid |-> !buffer_full_q[color_arrive.buffer])
  `CHR_ASSERT(depth_never_overwrites, depth_arrive.valid |-> !buffer_full_q[depth_arrive.buffer])
  `CHR_ASSERT(record_into_free_buffer,
              fill_go && fill_record_q |-> !buffer_full_q[fill_buffer_q] &&
                  !(depth_arrive.valid && (depth_arrive.buffer == fill_buffer_q)))
  `CHR_ASSERT(arrivals_apart,
              color_arrive.valid && depth_arrive.valid |-> (color_arrive.buffer != depth_arrive.buffer))
  `CHR_ASSERT(data_within_store, beat_take |-> (total_q != '0))
  `CHR_ASSERT(requests_before_end, sent_d && !store_take |-> !req_active_q)
  `CHR_ASSERT_KNOWN(known_store_valid, store_valid_i)
  `CHR_ASSERT(burst_fits_room, wr_req_valid_o |-> ((32'(wr_req_o.len) + 1) * BeatBytes <= 4096))
  `CHR_COVER(depth_burst_crosses_page, req_take && req_depth_q && (req_addr_q[11:0] != '0))
  `CHR_COVER(half_pair, color_arrive.valid && color_arrive.last && !color_arrive.bottom)
  `CHR_COVER(arrivals_together, color_arrive.valid && depth_arrive.valid)
  `CHR_COVER(save_record_sent, sent_d && save_q)

endmodule
