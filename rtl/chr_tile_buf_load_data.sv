// Data path of the tile preparation: read beats, save record, quad assembly and plane writes.
module chr_tile_buf_load_data
  import chr_pkg::*;
  import chr_tile_buf_load_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job being prepared
    input  logic                      clear_i,            // the job's clear clock
    input  logic                      load_i,             // beats of the job are taken
    input  logic                      drop_i,
    input  slot_t                     slot_i,
    input  gen_t                      gen_i,
    input  logic                      load_color_i,
    input  logic                      load_depth_i,
    input  logic                      restore_i,
    input  logic                      wide_i,             // RGBA16F
    input  logic                      bottom_half_i,
    input  logic   [             1:0] size_i,             // log2 of bytes per pixel
    input  logic   [             5:0] rows_i,
    input  logic   [RowBeatWidth-1:0] row_mask_i,         // beats per row minus one
    input  logic   [DepthBeatWidth:0] last_depth_beat_i,
    input  logic   [            31:0] clear_color_i,
    input  block_t                    restore_block_i,
    output logic                      idle_o,             // every beat of the job written
    output depth_t                    restore_zmin_o,     // saved bounds of restore_block_i
    output depth_t                    restore_zmax_o,

    // Depth beats for the HiZ bounds
    output logic                    depth_valid_o,
    output logic [AxiDataWidth-1:0] depth_beat_o,
    output logic [             7:0] depth_word_o,
    output logic [   PartWidth-1:0] depth_part_o,
    output logic                    depth_form_o,   // last beat of the word

    // PLANES
    output logic       [         1:0][NumLanes-1:0][WordsPerLane-1:0] flag_value_o,
    output logic       [NumLanes-1:0]                                 wr_valid_o,
    output logic       [NumLanes-1:0]                                 wr_depth_o,
    output word_addr_t [NumLanes-1:0]                                 wr_word_o,
    output word_t      [NumLanes-1:0]                                 wr_data_o,

    // MEMORY READ DATA
    input  logic        rd_rsp_valid_i,
    output logic        rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the tag names the beat, errors fault elsewhere
    input  mem_rd_rsp_t rd_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "chr_assert.svh"

  localparam int unsigned BufferBeats = 128 / BeatBytes;  // a row of up to 4 bytes per pixel
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned BufferWidth = $clog2(BufferBeats);
  localparam int unsigned RecordWidth = $clog2(RecordBeats);

  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [BeatBytes-1:0][7:0] beat_bytes_t;
  typedef logic [BeatBytes/2-1:0][15:0] beat_shorts_t;
  typedef logic [BeatBytes/4-1:0][31:0] beat_longs_t;
  typedef logic [BeatBytes/8-1:0][63:0] beat_wides_t;

  typedef struct packed {
    slot_t      slot;
    gen_t       gen;
    logic       depth;
    word_addr_t word;
    word_t      data;
  } entry_t;

  // RESPONSE STAGE
  // Beats are taken in any state. A beat that does not carry the running
  // job's slot and generation passes the stage without effect.
  logic                         beat_valid_d;
  logic                         beat_valid_q;
  beat_t                        beat_q;
  read_tag_t                    beat_tag_q;
  logic                         beat_last_q;
  logic                         beat_current;
  logic                         beat_depth;  // depth or raw plane words
  logic                         beat_record;
  logic                         beat_advance;
  logic                         beat_use;
  logic                         rsp_take;
  logic      [             5:0] color_row_d;
  logic      [             5:0] color_row_q;
  logic      [RowBeatWidth-1:0] color_beat_d;
  logic      [RowBeatWidth-1:0] color_beat_q;
  logic                         color_done_d;
  logic                         color_done_q;
  logic      [DepthBeatWidth:0] depth_beat_d;
  logic      [DepthBeatWidth:0] depth_beat_q;
  logic                         depth_done_d;
  logic                         depth_done_q;
  logic      [ RecordWidth-1:0] record_beat_d;
  logic      [ RecordWidth-1:0] record_beat_q;
  logic                         record_done_d;
  logic                         record_done_q;

  assign rd_rsp_ready_o = !beat_valid_q || beat_advance;
  assign rsp_take = rd_rsp_valid_i && rd_rsp_ready_o;
  assign beat_valid_d = rsp_take || (beat_valid_q && !beat_advance);
  assign beat_current = beat_valid_q && load_i && (beat_tag_q.slot == slot_i) &&
      (beat_tag_q.gen == gen_i);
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
    if (clear_i) begin
      color_row_d   = '0;
      color_beat_d  = '0;
      color_done_d  = !load_color_i;
      depth_beat_d  = '0;
      depth_done_d  = !load_depth_i && !restore_i;
      record_beat_d = '0;
      record_done_d = !restore_i;
    end else if (beat_use && beat_record) begin
      record_beat_d = record_beat_q + 1'b1;
      record_done_d = (record_beat_q == RecordWidth'(RecordBeats - 1));
    end else if (beat_use && !beat_depth) begin
      color_beat_d = color_beat_q + 1'b1;
      if (color_beat_q == row_mask_i) begin
        color_beat_d = '0;
        color_row_d  = color_row_q + 6'd1;
        color_done_d = (color_row_d == rows_i);
      end
    end else if (beat_use) begin
      depth_beat_d = depth_beat_q + 1'b1;
      depth_done_d = (depth_beat_q == last_depth_beat_i);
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
  logic [               KeptWords-1:0][31:0] kept;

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
  beat_t       [ BufferBeats-1:0] row_buffer_q;
  beat_t       [BeatsPerWord-1:0] word_buffer_q;
  logic                           color_form;
  logic                           color_hold;
  beat_t                          top_beat;
  beat_t                          bottom_beat;
  beat_t                          clear_beat;
  logic        [             2:0] word_last;  // words per lane per beat minus one
  logic        [             2:0] sub_d;
  logic        [             2:0] sub_q;
  logic                           sub_last;
  logic        [             3:0] qx_base;
  logic        [   PartWidth-1:0] depth_part;
  logic        [             7:0] depth_word;
  logic                           depth_form;
  entry_t      [    NumLanes-1:0] color_entry;
  entry_t                         depth_entry;
  logic        [    NumLanes-1:0] push_lanes;
  logic        [    NumLanes-1:0] push_valid;
  entry_t      [    NumLanes-1:0] push_data;
  logic        [    NumLanes-1:0] queue_ready;
  logic                           push_need;
  logic                           push_ok;
  beat_wides_t                    wides;

  assign wides = beat_q;

  always_comb begin
    case (size_i)
      2'd0:    clear_beat = {BeatBytes{clear_color_i[7:0]}};
      2'd1:    clear_beat = {(BeatBytes / 2) {clear_color_i[15:0]}};
      default: clear_beat = {(BeatBytes / 4) {clear_color_i[31:0]}};
    endcase
  end

  assign color_form = wide_i || color_row_q[0] || ((color_row_q + 6'd1) == rows_i);
  assign color_hold = !color_form;
  assign top_beat = color_row_q[0] ? row_buffer_q[color_beat_q[BufferWidth-1:0]] : beat_q;
  assign bottom_beat = color_row_q[0] ? beat_q : clear_beat;
  assign word_last = 3'(7 >> size_i);
  assign qx_base = 4'((32'(color_beat_q) * NumLanes * 8) >> size_i);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_color_entry
    logic         [3:0]       quad;  // within the beat
    logic         [3:0]       qx;
    beat_bytes_t  [1:0]       bytes;
    beat_shorts_t [1:0]       shorts;
    beat_longs_t  [1:0]       longs;
    logic         [3:0][31:0] pixel;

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
        case (size_i)
          2'd0:    pixel[index] = 32'(bytes[Row][column[$clog2(BeatBytes)-1:0]]);
          2'd1:    pixel[index] = 32'(shorts[Row][column[$clog2(BeatBytes/2)-1:0]]);
          default: pixel[index] = longs[Row][column[$clog2(BeatBytes/4)-1:0]];
        endcase
      end
    end

    always_comb begin
      color_entry[lane].slot  = slot_i;
      color_entry[lane].gen   = gen_i;
      color_entry[lane].depth = 1'b0;
      if (wide_i) begin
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
      {bottom_half_i && !restore_i, 7'd0};
  assign depth_form = (depth_part == PartWidth'(BeatsPerWord - 1));

  always_comb begin
    depth_entry = '0;
    depth_entry.slot = slot_i;
    depth_entry.gen = gen_i;
    depth_entry.depth = !restore_i || depth_beat_q[DepthBeatWidth];
    depth_entry.word = word_addr_t'(32'(depth_word) / NumLanes);
    for (int unsigned part = 0; part < BeatsPerWord; part++) begin
      depth_entry.data[AxiDataWidth*part+:AxiDataWidth] =
          (part == BeatsPerWord - 1) ? beat_q : word_buffer_q[part];
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_push
    assign push_lanes[lane] = beat_depth ? ((32'(depth_word) % NumLanes) == lane) : 1'b1;
    assign push_data[lane]  = beat_depth ? depth_entry : color_entry[lane];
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
    assign wr_valid_o[lane] = queue_valid[lane] && (queue_head[lane].slot == slot_i) &&
        (queue_head[lane].gen == gen_i) && !drop_i;
    assign wr_depth_o[lane] = queue_head[lane].depth;
    assign wr_word_o[lane] = queue_head[lane].word;
    assign wr_data_o[lane] = queue_head[lane].data;
  end

  // OUTPUTS
  assign idle_o = color_done_q && depth_done_q && record_done_q && (queue_valid == '0);
  assign restore_zmin_o = kept[BoundWord-FlagWord+2*restore_block_i][23:0];
  assign restore_zmax_o = kept[BoundWord-FlagWord+2*restore_block_i+1][23:0];
  assign depth_valid_o = beat_use && (beat_tag_q.kind == KIND_DEPTH);
  assign depth_beat_o = beat_q;
  assign depth_word_o = depth_word;
  assign depth_part_o = depth_part;
  assign depth_form_o = depth_form;

  // ASSERTIONS
  `CHR_ASSERT(color_beats_first, beat_use && (beat_tag_q.kind == KIND_COLOR) |-> !color_done_q)
  `CHR_ASSERT(plane_beats_second, beat_use && beat_depth |-> color_done_q && !depth_done_q)
  `CHR_ASSERT(record_beats_last, beat_use && beat_record |-> depth_done_q && !record_done_q)
  `CHR_ASSERT(
      color_last_matches,
      beat_use && (beat_tag_q.kind == KIND_COLOR) |-> (beat_last_q == (color_beat_q == row_mask_i)))
  `CHR_COVER(lone_last_row, beat_advance && !beat_depth && !wide_i && !color_row_q[0] && color_form)
  `CHR_COVER(queue_backpressure, beat_valid_q && !beat_advance)
  `CHR_COVER(stale_beat, beat_valid_q && !beat_current)

endmodule
