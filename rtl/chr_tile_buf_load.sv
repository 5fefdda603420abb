// Tile preparation: clear flags, color and depth loads, restores and HiZ bounds of a slot.
module chr_tile_buf_load
  import chr_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // JOB
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  tile_job_t job_i,
    output logic      done_o,
    output logic      busy_o,
    output slot_t     slot_o,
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
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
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
    output hiz_set_t hiz_set_o
);

  `include "chr_assert.svh"

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BeatPixels = AxiDataWidth / 32;
  localparam int unsigned RowShift = $clog2(32 / BeatBytes);  // beats per row of 1-byte pixels
  localparam int unsigned BufferBeats = 128 / BeatBytes;  // a row of up to 4 bytes per pixel
  localparam int unsigned BeatsPerWord = WordBits / AxiDataWidth;
  localparam int unsigned DepthBeats = 16384 / BeatBytes;
  localparam int unsigned MaxBurst = 256;
  localparam int unsigned DepthChunks = DepthBeats / MaxBurst;
  localparam int unsigned RecordBeats = SaveRecordBytes / BeatBytes;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned RowBeatWidth = $clog2(256 / BeatBytes);
  localparam int unsigned BufferWidth = $clog2(BufferBeats);
  localparam int unsigned DepthBeatWidth = $clog2(DepthBeats);
  localparam int unsigned PartWidth = $clog2(BeatsPerWord);
  localparam int unsigned ChunkWidth = $clog2(DepthChunks) + 1;  // a restore reads both planes
  localparam int unsigned RecordWidth = $clog2(RecordBeats);
  localparam int unsigned SetupClocks = 3;
  localparam int unsigned SlotWidth = $bits(slot_t);
  localparam int unsigned GenWidth = MemTagWidth - 2 - SlotWidth;

  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [BeatBytes-1:0][7:0] beat_bytes_t;
  typedef logic [BeatBytes/2-1:0][15:0] beat_shorts_t;
  typedef logic [BeatBytes/4-1:0][31:0] beat_longs_t;
  typedef logic [BeatBytes/8-1:0][63:0] beat_wides_t;

  typedef logic [GenWidth-1:0] gen_t;

  // Read kinds, carried in the low tag bits
  typedef enum logic [1:0] {
    KIND_COLOR,
    KIND_DEPTH,
    KIND_PLANE,  // restore: raw words of both planes
    KIND_RECORD
  } kind_e;

  typedef struct packed {
    gen_t  gen;
    slot_t slot;
    kind_e kind;
  } read_tag_t;

  typedef struct packed {
    slot_t      slot;
    gen_t       gen;
    logic       depth;
    word_addr_t word;
    word_t      data;
  } entry_t;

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

  logic            drop_job;
  logic            restore;

  assign job_ready_o = (state_q == ST_IDLE);
  assign job_take = job_valid_i && job_ready_o;
  assign busy_o = (state_q != ST_IDLE);
  assign slot_o = job_q.slot;
  assign drop_job = drop_i && (drop_slot_i == job_q.slot) && (state_q != ST_IDLE);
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
  gen_t [NumSlots-1:0] gen_d;
  gen_t [NumSlots-1:0] gen_q;

  always_comb begin
    gen_d = gen_q;
    if (drop_i) begin
      gen_d[drop_slot_i] = gen_q[drop_slot_i] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
    end else begin
      gen_q <= gen_d;
    end
  end

  // TILE ADDRESSES
  // Three clocks: partial products, their sums, then the base offsets. An
  // RGBA16F job covers rows 16 * half to 16 * half + 15 of the tile.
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

  assign pitch_low_d = 24'(job_q.ty) * 24'(job_q.pass.color_pitch[15:0]);
  assign pitch_high_d = 24'(job_q.ty) * 24'(job_q.pass.color_pitch[31:16]);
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
  assign hiz_clr_slot_o = job_q.slot;
  assign hiz_clr_z_o = job_q.pass.clear_depth;

  // REQUESTS
  // The request is held in registers of its own, so that one already offered
  // when its job is dropped stays stable until the memory port takes it.
  logic                   req_active_d;
  logic                   req_active_q;
  logic                   req_orphan_d;  // offered before a drop, the last one
  logic                   req_orphan_q;
  kind_e                  req_kind_d;
  kind_e                  req_kind_q;
  logic  [           5:0] req_row_d;
  logic  [           5:0] req_row_q;
  logic  [ChunkWidth-1:0] req_chunk_d;
  logic  [ChunkWidth-1:0] req_chunk_q;
  addr_t                  req_addr_d;
  addr_t                  req_addr_q;
  logic [MemLenWidth-1:0] req_len_d;
  logic [MemLenWidth-1:0] req_len_q;
  ctx_t                   req_ctx_q;
  gen_t                   req_gen_q;
  slot_t                  req_slot_q;
  logic                   req_take;

  assign rd_req_valid_o = req_active_q;
  assign rd_req_o.ctx = req_ctx_q;
  assign rd_req_o.addr = req_addr_q;
  assign rd_req_o.tag = {req_gen_q, req_slot_q, req_kind_q};
  assign rd_req_o.exempt = 1'b0;
  assign req_take = rd_req_valid_o && rd_req_ready_i;

  assign rd_req_o.len = req_len_q;

  always_comb begin
    case (req_kind_d)
      KIND_COLOR:  req_len_d = MemLenWidth'(row_mask);
      KIND_RECORD: req_len_d = MemLenWidth'(RecordBeats - 1);
      default:     req_len_d = MemLenWidth'(MaxBurst - 1);
    endcase
  end

  always_comb begin
    req_active_d = req_active_q;
    req_orphan_d = req_orphan_q;
    req_kind_d = req_kind_q;
    req_row_d = req_row_q;
    req_chunk_d = req_chunk_q;
    req_addr_d = req_addr_q;
    if (req_orphan_q) begin
      req_active_d = !req_take;
      req_orphan_d = !req_take;
    end else if (drop_job) begin
      req_active_d = req_active_q && !req_take;
      req_orphan_d = req_active_q && !req_take;
    end else if (state_q == ST_CLEAR) begin
      req_active_d = load_color || load_depth || restore;
      req_kind_d = restore ? KIND_PLANE : (load_color ? KIND_COLOR : KIND_DEPTH);
      req_row_d = '0;
      req_chunk_d = '0;
      req_addr_d = restore ? job_q.save_base : (load_color ? color_start_q : depth_tile_q);
    end else if (req_take) begin
      case (req_kind_q)
        KIND_COLOR: begin
          req_row_d  = req_row_q + 6'd1;
          req_addr_d = req_addr_q + job_q.pass.color_pitch;
          if (req_row_d == rows_q) begin
            req_active_d = load_depth;
            req_kind_d   = KIND_DEPTH;
            req_addr_d   = depth_tile_q;
          end
        end
        KIND_RECORD: req_active_d = 1'b0;
        default: begin
          // The record follows the planes in the save area
          req_chunk_d = req_chunk_q + 1'b1;
          req_addr_d  = req_addr_q + addr_t'(MaxBurst * BeatBytes);
          if (req_chunk_q == last_chunk) begin
            req_active_d = restore;
            req_kind_d   = KIND_RECORD;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_active_q <= 1'b0;
      req_orphan_q <= 1'b0;
    end else begin
      req_active_q <= req_active_d;
      req_orphan_q <= req_orphan_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_kind_q  <= req_kind_d;
    req_row_q   <= req_row_d;
    req_chunk_q <= req_chunk_d;
    req_addr_q  <= req_addr_d;
    if (!req_orphan_q) begin
      req_len_q <= req_len_d;
    end
    if (state_q == ST_CLEAR) begin
      req_ctx_q  <= job_q.pass.ctx;
      req_gen_q  <= gen_q[job_q.slot];
      req_slot_q <= job_q.slot;
    end
  end

  // RESPONSE STAGE
  // Beats are taken in any state. A beat that does not carry the running
  // job's slot and generation passes the stage without effect.
  logic                     beat_valid_d;
  logic                     beat_valid_q;
  beat_t                    beat_q;
  read_tag_t                beat_tag_q;
  logic                     beat_last_q;
  logic                     beat_current;
  logic                     beat_depth;  // depth or raw plane words
  logic                     beat_record;
  logic                     beat_advance;
  logic                     beat_use;
  logic                     rsp_take;
  logic [              5:0] color_row_d;
  logic [              5:0] color_row_q;
  logic [ RowBeatWidth-1:0] color_beat_d;
  logic [ RowBeatWidth-1:0] color_beat_q;
  logic                     color_done_d;
  logic                     color_done_q;
  logic [ DepthBeatWidth:0] depth_beat_d;
  logic [ DepthBeatWidth:0] depth_beat_q;
  logic                     depth_done_d;
  logic                     depth_done_q;
  logic [  RecordWidth-1:0] record_beat_d;
  logic [  RecordWidth-1:0] record_beat_q;
  logic                     record_done_d;
  logic                     record_done_q;

  assign rd_rsp_ready_o = !beat_valid_q || beat_advance;
  assign rsp_take = rd_rsp_valid_i && rd_rsp_ready_o;
  assign beat_valid_d = rsp_take || (beat_valid_q && !beat_advance);
  assign beat_current = beat_valid_q && (state_q == ST_LOAD) && (beat_tag_q.slot == job_q.slot) &&
      (beat_tag_q.gen == gen_q[job_q.slot]);
  assign beat_depth = (beat_tag_q.kind == KIND_DEPTH) || (beat_tag_q.kind == KIND_PLANE);
  assign beat_record = (beat_tag_q.kind == KIND_RECORD);
  assign beat_use = beat_advance && beat_current;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_take) begin
      beat_q      <= rd_rsp_i.data;
      beat_tag_q  <= rd_rsp_i.tag;
      beat_last_q <= rd_rsp_i.last;
    end
  end

  // Beat position
  always_comb begin
    color_row_d   = color_row_q;
    color_beat_d  = color_beat_q;
    color_done_d  = color_done_q;
    depth_beat_d  = depth_beat_q;
    depth_done_d  = depth_done_q;
    record_beat_d = record_beat_q;
    record_done_d = record_done_q;
    if (state_q == ST_CLEAR) begin
      color_row_d   = '0;
      color_beat_d  = '0;
      color_done_d  = !load_color;
      depth_beat_d  = '0;
      depth_done_d  = !load_depth && !restore;
      record_beat_d = '0;
      record_done_d = !restore;
    end else if (beat_use && beat_record) begin
      record_beat_d = record_beat_q + 1'b1;
      record_done_d = (record_beat_q == RecordWidth'(RecordBeats - 1));
    end else if (beat_use && !beat_depth) begin
      color_beat_d = color_beat_q + 1'b1;
      if (color_beat_q == row_mask) begin
        color_beat_d = '0;
        color_row_d  = color_row_q + 6'd1;
        color_done_d = (color_row_d == rows_q);
      end
    end else if (beat_use) begin
      depth_beat_d = depth_beat_q + 1'b1;
      depth_done_d = (depth_beat_q == last_depth_beat);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      color_done_q  <= 1'b1;
      depth_done_q  <= 1'b1;
      record_done_q <= 1'b1;
    end else begin
      color_done_q  <= color_done_d;
      depth_done_q  <= depth_done_d;
      record_done_q <= record_done_d;
    end
  end

  always_ff @(posedge clk_i) begin
    color_row_q   <= color_row_d;
    color_beat_q  <= color_beat_d;
    depth_beat_q  <= depth_beat_d;
    record_beat_q <= record_beat_d;
  end

  // SAVE RECORD
  // Only the flag and bound words are kept, the rest of the record is read
  // and dropped.
  localparam int unsigned FlagWord = 8;
  localparam int unsigned BoundWord = 24;
  localparam int unsigned KeptWords = BoundWord + 2 * NumBlocks - FlagWord;
  localparam int unsigned WordsPerBeat = BeatBytes / 4;

  logic [RecordBeats*WordsPerBeat-1:0][31:0] record_d;
  logic [RecordBeats*WordsPerBeat-1:0][31:0] record_q;
  logic [KeptWords-1:0][31:0]                kept;

  always_comb begin
    record_d = record_q;
    if (beat_use && beat_record) begin
      for (int unsigned word = 0; word < WordsPerBeat; word++) begin
        record_d[WordsPerBeat*record_beat_q+word] = beat_q[32*word+:32];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    record_q <= record_d;
  end

  assign kept = record_q[BoundWord+2*NumBlocks-1:FlagWord];

  for (genvar plane = 0; plane < 2; plane++) begin : g_record_plane
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      for (genvar word = 0; word < WordsPerLane; word++) begin : g_word
        localparam int unsigned Bit = 256 * plane + NumLanes * word + lane;
        assign flag_value_o[plane][lane][word] = kept[Bit/32][Bit%32];
      end
    end
  end

  // QUAD ASSEMBLY
  // A color quad of up to 4 bytes per pixel needs two rows, so an even row
  // waits in the row buffer and the odd row completes the quads. A lone last
  // row takes the clear color below it. An RGBA16F row fills one word of each
  // quad by itself. A beat stays for as many clocks as it has words per lane.
  beat_t  [ BufferBeats-1:0] row_buffer_q;
  beat_t  [BeatsPerWord-1:0] word_buffer_q;
  logic                      color_form;
  logic                      color_hold;
  beat_t                     top_beat;
  beat_t                     bottom_beat;
  beat_t                     clear_beat;
  logic   [             2:0] word_last;  // words per lane per beat minus one
  logic   [             2:0] sub_d;
  logic   [             2:0] sub_q;
  logic                      sub_last;
  logic   [             3:0] qx_base;
  logic   [   PartWidth-1:0] depth_part;
  logic   [             7:0] depth_word;
  logic                      depth_form;
  entry_t [    NumLanes-1:0] color_entry;
  entry_t                    depth_entry;
  logic   [    NumLanes-1:0] push_lanes;
  logic   [    NumLanes-1:0] push_valid;
  entry_t [    NumLanes-1:0] push_data;
  logic   [    NumLanes-1:0] queue_ready;
  logic                      push_need;
  logic                      push_ok;
  beat_wides_t               wides;

  assign wides = beat_q;

  always_comb begin
    case (size)
      2'd0:    clear_beat = {BeatBytes{job_q.pass.clear_color[7:0]}};
      2'd1:    clear_beat = {(BeatBytes / 2) {job_q.pass.clear_color[15:0]}};
      default: clear_beat = {(BeatBytes / 4) {job_q.pass.clear_color[31:0]}};
    endcase
  end

  assign color_form = wide || color_row_q[0] || ((color_row_q + 6'd1) == rows_q);
  assign color_hold = !color_form;
  assign top_beat = color_row_q[0] ? row_buffer_q[color_beat_q[BufferWidth-1:0]] : beat_q;
  assign bottom_beat = color_row_q[0] ? beat_q : clear_beat;
  assign word_last = 3'(7 >> size);
  assign qx_base = 4'((32'(color_beat_q) * NumLanes * 8) >> size);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_color_entry
    logic         [3:0] quad;  // within the beat
    logic         [3:0] qx;
    beat_bytes_t  [1:0] bytes;
    beat_shorts_t [1:0] shorts;
    beat_longs_t  [1:0] longs;
    logic [3:0][31:0]   pixel;

    assign quad = 4'(NumLanes * 32'(sub_q) + lane);
    assign qx = qx_base + quad;
    assign bytes = {bottom_beat, top_beat};
    assign shorts = {bottom_beat, top_beat};
    assign longs = {bottom_beat, top_beat};

    for (genvar index = 0; index < 4; index++) begin : g_pixel
      localparam int unsigned Row = index / 2;
      logic [$clog2(BeatBytes)-1:0] column;

      assign column = $clog2(BeatBytes)'({quad, 1'b0} + 5'(index % 2));
      always_comb begin
        case (size)
          2'd0:    pixel[index] = 32'(bytes[Row][column[$clog2(BeatBytes)-1:0]]);
          2'd1:    pixel[index] = 32'(shorts[Row][column[$clog2(BeatBytes/2)-1:0]]);
          default: pixel[index] = longs[Row][column[$clog2(BeatBytes/4)-1:0]];
        endcase
      end
    end

    always_comb begin
      color_entry[lane].slot = job_q.slot;
      color_entry[lane].gen = gen_q[job_q.slot];
      color_entry[lane].depth = 1'b0;
      if (wide) begin
        color_entry[lane].word = quad_word(qx, color_row_q[3:0]);
        color_entry[lane].data = {{4{wides[2*lane+1]}}, {4{wides[2*lane]}}};
      end else begin
        color_entry[lane].word = quad_word(qx, color_row_q[4:1]);
        for (int unsigned index = 0; index < 4; index++) begin
          color_entry[lane].data[128*index+:128] = {4{pixel[index]}};
        end
      end
    end
  end

  if (BeatsPerWord > 1) begin : g_part
    assign depth_part = depth_beat_q[PartWidth-1:0];
  end else begin : g_whole
    assign depth_part = '0;
  end
  assign depth_word = 8'(depth_beat_q[DepthBeatWidth-1:0] / BeatsPerWord) |
      {bottom_half && !restore, 7'd0};
  assign depth_form = (depth_part == PartWidth'(BeatsPerWord - 1));

  always_comb begin
    depth_entry = '0;
    depth_entry.slot = job_q.slot;
    depth_entry.gen = gen_q[job_q.slot];
    depth_entry.depth = !restore || depth_beat_q[DepthBeatWidth];
    depth_entry.word = word_addr_t'(32'(depth_word) / NumLanes);
    for (int unsigned part = 0; part < BeatsPerWord; part++) begin
      depth_entry.data[AxiDataWidth*part+:AxiDataWidth] =
          (part == BeatsPerWord - 1) ? beat_q : word_buffer_q[part];
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_push
    assign push_lanes[lane] = beat_depth ? ((32'(depth_word) % NumLanes) == lane) : 1'b1;
    assign push_data[lane] = beat_depth ? depth_entry : color_entry[lane];
  end

  assign push_need = beat_current && !beat_record && (beat_depth ? depth_form : color_form);
  assign push_ok = ((push_lanes & ~queue_ready) == '0);
  assign sub_last = beat_depth || (sub_q == word_last);
  assign beat_advance = beat_valid_q && (!push_need || (push_ok && sub_last));
  assign push_valid = (push_need && push_ok) ? push_lanes : '0;
  always_comb begin
    sub_d = sub_q;
    if (beat_valid_q && !beat_current) begin
      sub_d = '0;
    end else if (push_need && push_ok) begin
      sub_d = sub_last ? 3'd0 : sub_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_q <= '0;
    end else begin
      sub_q <= sub_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_use && !beat_depth && !beat_record && color_hold) begin
      row_buffer_q[color_beat_q[BufferWidth-1:0]] <= beat_q;
    end
    if (beat_use && beat_depth) begin
      word_buffer_q[depth_part] <= beat_q;
    end
  end

  // LANE QUEUES AND PLANE WRITES
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  logic [NumLanes-1:0] queue_valid;
  entry_t [NumLanes-1:0] queue_head;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy outputs of the queues are not needed
  logic [NumLanes-1:0][CountWidth-1:0] queue_count;
  logic [NumLanes-1:0] queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    chr_fifo #(
        .Width ($bits(entry_t)),
        .Depth (QueueDepth),
        .UseRam(1'b1)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid[lane]),
        .push_ready_o(queue_ready[lane]),
        .push_data_i (push_data[lane]),
        .pop_valid_o (queue_valid[lane]),
        .pop_ready_i (queue_valid[lane]),
        .pop_data_o  (queue_head[lane]),
        .count_o     (queue_count[lane]),
        .full_o      (queue_full[lane])
    );

    // Entries of a dropped job are popped without a write
    assign wr_valid_o[lane] = queue_valid[lane] && (queue_head[lane].slot == job_q.slot) &&
        (queue_head[lane].gen == gen_q[job_q.slot]) && !drop_job;
    assign wr_depth_o[lane] = queue_head[lane].depth;
    assign wr_word_o[lane]  = queue_head[lane].word;
    assign wr_data_o[lane]  = queue_head[lane].data;
  end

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
  hiz_set_t       set_d;
  hiz_set_t       set_q;

  assign depth_qx = depth_word[3:0];
  assign depth_qy = depth_word[7:4];
  assign fold_valid_d = beat_use && (beat_tag_q.kind == KIND_DEPTH);

  // Bounds of each sample pair
  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_fold
    depth_t first;
    depth_t second;

    assign first = beat_q[64*pair+:24];
    assign second = beat_q[64*pair+32+:24];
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

  // A restore sends the saved bounds of block restore_block_q
  block_t restore_block_d;
  block_t restore_block_q;

  assign set_valid_d = pend_valid_q || (state_q == ST_RESTORE);
  assign set_d.slot = job_q.slot;

  always_comb begin
    if (state_q == ST_RESTORE) begin
      set_d.block = restore_block_q;
      set_d.zmin  = kept[BoundWord-FlagWord+2*restore_block_q][23:0];
      set_d.zmax  = kept[BoundWord-FlagWord+2*restore_block_q+1][23:0];
    end else begin
      set_d.block = pend_block_q;
      set_d.zmin  = block_min_q[pend_column_q];
      set_d.zmax  = block_max_q[pend_column_q];
    end
  end

  always_ff @(posedge clk_i) begin
    block_min_q <= block_min_d;
    block_max_q <= block_max_d;
    set_q       <= set_d;
  end

  assign hiz_set_valid_o = set_valid_q && !(drop_i && (drop_slot_i == set_q.slot));
  assign hiz_set_o = set_q;

  // SEQUENCE
  logic drained;

  assign drained = color_done_q && depth_done_q && record_done_q && (queue_valid == '0) &&
      !fold_valid_q && !merge_valid_q && !pend_valid_q && !set_valid_q && !req_active_q;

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
        end else if (!req_active_q) begin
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
        restore_block_d = restore_block_q + 1'b1;
        if (restore_block_q == block_t'(NumBlocks - 1)) begin
          state_d = ST_FINISH;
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
  // here, which keeps the drop out of the done path.
  assign done_o = (state_q == ST_FINISH);
  assign flag_load_o = (state_q == ST_RESTORE) && (restore_block_q == '0) && !drop_job;

  // ASSERTIONS
  `CHR_ASSERT(job_payload_stable, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `CHR_ASSERT(request_payload_stable,
              rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o))
  `CHR_ASSERT(color_beats_first,
              beat_use && (beat_tag_q.kind == KIND_COLOR) |-> !color_done_q)
  `CHR_ASSERT(plane_beats_second,
              beat_use && beat_depth |-> color_done_q && !depth_done_q)
  `CHR_ASSERT(record_beats_last,
              beat_use && beat_record |-> depth_done_q && !record_done_q)
  `CHR_ASSERT(color_last_matches,
              beat_use && (beat_tag_q.kind == KIND_COLOR) |-> (beat_last_q == (color_beat_q == row_mask)))
  `CHR_ASSERT(orphan_after_drop, req_orphan_q |-> (state_q inside {ST_IDLE, ST_SETUP}))
  `CHR_ASSERT(no_write_before_clear, (wr_valid_o != '0) |-> (state_q == ST_LOAD))
  `CHR_ASSERT(known_job_valid, !$isunknown(job_valid_i))
  `CHR_ASSERT_KNOWN(known_response_valid, rd_rsp_valid_i)
  `CHR_ASSERT_KNOWN(known_request_ready, rd_req_ready_i)
  `CHR_COVER(lone_last_row, beat_advance && !beat_depth && !wide && !color_row_q[0] && color_form)
  `CHR_COVER(queue_backpressure, beat_valid_q && !beat_advance)
  `CHR_COVER(stale_beat, beat_valid_q && !beat_current)
  `CHR_COVER(orphan_read, req_orphan_q && req_take)

endmodule
