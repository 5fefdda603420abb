// Tile store: resolve and write the color plane, write the depth plane, track responses.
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
    output logic  store_sent_o,
    output slot_t store_sent_slot_o,
    output logic  store_acked_o,
    output ctx_t  store_acked_ctx_o,
    output logic  busy_o,
    output slot_t slot_o,

    // SLOT DESCRIPTIONS
    input ctx_t  [NumSlots-1:0]      info_ctx_i,
    input addr_t [NumSlots-1:0]      info_color_row_i,
    input addr_t [NumSlots-1:0]      info_pitch_i,
    input addr_t [NumSlots-1:0]      info_depth_tile_i,
    input logic  [NumSlots-1:0][5:0] info_rows_i,
    input logic  [NumSlots-1:0][5:0] info_cols_i,
    input logic  [NumSlots-1:0]      info_color_store_i,
    input logic  [NumSlots-1:0]      info_depth_store_i,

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
    input  logic        wr_rsp_valid_i,
    output logic        wr_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // error responses fault the context elsewhere
    input  mem_wr_rsp_t wr_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "chr_assert.svh"

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BeatPixels = AxiDataWidth / 32;
  localparam int unsigned BeatsPerRow = 128 / BeatBytes;
  localparam int unsigned BufferBits = 2048;  // two pixel rows or four quad words
  localparam int unsigned BufferBeats = BufferBits / AxiDataWidth;
  localparam int unsigned DepthBeats = 16384 / BeatBytes;
  localparam int unsigned ColorSteps = QuadsPerSide / NumLanes;
  localparam int unsigned DepthSteps = 4 / NumLanes;
  localparam int unsigned DepthGroups = 64;
  localparam int unsigned NumTrackers = 4;
  localparam int unsigned StepWidth = $clog2(ColorSteps + 1);
  localparam int unsigned BeatWidth = $clog2(BufferBeats + 1);
  localparam int unsigned TotalWidth = $clog2(32 * BeatsPerRow + DepthBeats + 1);
  localparam int unsigned TrackerWidth = $clog2(NumTrackers);
  localparam int unsigned CountBits = 16;

  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [BufferBits-1:0] buffer_t;

  function automatic logic [31:0] resolve(input logic [127:0] samples);
    logic [31:0] pixel;
    for (int unsigned channel = 0; channel < 4; channel++) begin
      logic [9:0] total;
      total = 10'(samples[8*channel+:8]) + 10'(samples[32+8*channel+:8]) +
          10'(samples[64+8*channel+:8]) + 10'(samples[96+8*channel+:8]) + 10'd2;
      pixel[8*channel+:8] = 8'(total >> 2);
    end
    return pixel;
  endfunction

  // COMMAND
  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN
  } state_e;

  state_e       state_d;
  state_e       state_q;
  logic         store_take;
  logic         tracker_free;
  slot_t        slot_q;
  ctx_t         ctx_q;
  addr_t        pitch_q;
  logic   [5:0] rows_q;
  logic   [5:0] cols_q;
  logic         do_depth_q;
  logic         empty_store;

  assign store_ready_o = (state_q == ST_IDLE) && tracker_free;
  assign store_take = store_valid_i && store_ready_o;
  assign empty_store = store_discard_i ||
      (!info_color_store_i[store_slot_i] && !info_depth_store_i[store_slot_i]);
  assign busy_o = (state_q == ST_RUN);
  assign slot_o = slot_q;

  always_ff @(posedge clk_i) begin
    if (store_take) begin
      slot_q     <= store_slot_i;
      ctx_q      <= info_ctx_i[store_slot_i];
      pitch_q    <= info_pitch_i[store_slot_i];
      rows_q     <= info_rows_i[store_slot_i];
      cols_q     <= info_cols_i[store_slot_i];
      do_depth_q <= info_depth_store_i[store_slot_i];
    end
  end

  // REQUESTS
  // Color rows come first, one burst each, then the depth plane in bursts
  // that stop at every 4 KiB boundary.
  logic                    req_active_d;
  logic                    req_active_q;
  logic                    req_depth_d;
  logic                    req_depth_q;
  logic  [            5:0] req_row_d;
  logic  [            5:0] req_row_q;
  addr_t                   req_addr_d;
  addr_t                   req_addr_q;
  logic  [           14:0] depth_left_d;
  logic  [           14:0] depth_left_q;
  logic  [           12:0] page_left;
  logic  [           14:0] chunk_bytes;
  logic  [MemLenWidth-1:0] req_len;
  logic                    req_take;
  logic                    chunk_ready;
  logic                    requests_done;

  assign page_left = 13'd4096 - 13'(req_addr_q[11:0]);
  assign chunk_bytes = (depth_left_q < 15'(page_left)) ? depth_left_q : 15'(page_left);
  assign req_len = req_depth_q ? MemLenWidth'((chunk_bytes >> $clog2(
      BeatBytes
  )) - 1'b1) : MemLenWidth'(BeatsPerRow - 1);

  assign wr_req_valid_o = (state_q == ST_RUN) && req_active_q && chunk_ready;
  assign wr_req_o.ctx = ctx_q;
  assign wr_req_o.addr = req_addr_q;
  assign wr_req_o.len = req_len;
  assign wr_req_o.exempt = 1'b0;
  assign req_take = wr_req_valid_o && wr_req_ready_i;
  assign requests_done = (state_q == ST_RUN) && !req_active_q;

  always_comb begin
    req_active_d = req_active_q;
    req_depth_d = req_depth_q;
    req_row_d = req_row_q;
    req_addr_d = req_addr_q;
    depth_left_d = depth_left_q;
    if (store_take) begin
      req_active_d = !empty_store;
      req_depth_d = !info_color_store_i[store_slot_i];
      req_row_d = '0;
      req_addr_d = info_color_store_i[store_slot_i] ? info_color_row_i[store_slot_i] :
          info_depth_tile_i[store_slot_i];
      depth_left_d = 15'd16384;
    end else if (req_take) begin
      if (!req_depth_q) begin
        req_row_d  = req_row_q + 6'd1;
        req_addr_d = req_addr_q + pitch_q;
        if (req_row_d == rows_q) begin
          req_active_d = do_depth_q;
          req_depth_d  = 1'b1;
          req_addr_d   = info_depth_tile_i[slot_q];
        end
      end else begin
        depth_left_d = depth_left_q - chunk_bytes;
        req_addr_d   = req_addr_q + addr_t'(chunk_bytes);
        if (depth_left_d == '0) begin
          req_active_d = 1'b0;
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
    req_depth_q  <= req_depth_d;
    req_row_q    <= req_row_d;
    req_addr_q   <= req_addr_d;
    depth_left_q <= depth_left_d;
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
  logic                 fill_active_d;
  logic                 fill_active_q;
  logic                 fill_depth_d;
  logic                 fill_depth_q;
  logic [          5:0] fill_index_d;  // row pair or group of four words
  logic [          5:0] fill_index_q;
  logic [StepWidth-1:0] fill_step_d;
  logic [StepWidth-1:0] fill_step_q;
  logic                 fill_buffer_d;
  logic                 fill_buffer_q;
  logic [          1:0] buffer_full_d;
  logic [          1:0] buffer_full_q;
  logic                 fill_go;
  logic                 fill_last_step;
  logic                 fill_last_item;
  logic [          5:0] color_pairs;

  assign color_pairs = (rows_q + 6'd1) >> 1;
  assign fill_go = (state_q == ST_RUN) && fill_active_q && !buffer_full_q[fill_buffer_q];
  assign fill_last_step = fill_depth_q ? (fill_step_q == StepWidth'(DepthSteps - 1)) :
      (fill_step_q == StepWidth'(ColorSteps - 1));
  assign fill_last_item = fill_depth_q ? (fill_index_q == 6'(DepthGroups - 1)) :
      ((fill_index_q + 6'd1) == color_pairs);

  assign rd_depth_o = fill_depth_q;
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_read
    assign rd_valid_o[lane] = fill_go;
    assign rd_word_o[lane] = fill_depth_q ?
        word_addr_t'(32'(fill_index_q) * (4 / NumLanes) + 32'(fill_step_q)) :
        word_addr_t'(32'(fill_index_q[3:0]) * ColorSteps + 32'(fill_step_q));
  end

  always_comb begin
    fill_active_d = fill_active_q;
    fill_depth_d  = fill_depth_q;
    fill_index_d  = fill_index_q;
    fill_step_d   = fill_step_q;
    fill_buffer_d = fill_buffer_q;
    if (store_take) begin
      fill_active_d = !empty_store;
      fill_depth_d  = !info_color_store_i[store_slot_i];
      fill_index_d  = '0;
      fill_step_d   = '0;
      fill_buffer_d = 1'b0;
    end else if (fill_go) begin
      fill_step_d = fill_step_q + 1'b1;
      if (fill_last_step) begin
        fill_step_d   = '0;
        fill_index_d  = fill_index_q + 6'd1;
        fill_buffer_d = !fill_buffer_q;
        if (fill_last_item) begin
          fill_index_d  = '0;
          fill_depth_d  = 1'b1;
          fill_active_d = !fill_depth_q && do_depth_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
    end else begin
      fill_active_q <= fill_active_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_depth_q  <= fill_depth_d;
    fill_index_q  <= fill_index_d;
    fill_step_q   <= fill_step_d;
    fill_buffer_q <= fill_buffer_d;
  end

  // Read tags, aligned with the plane data two clocks later
  typedef struct packed {
    logic                 valid;
    logic                 buffer;
    logic                 depth;
    logic                 last;
    logic                 bottom;  // the pair has a second row
    logic [StepWidth-1:0] step;
  } read_tag_t;

  read_tag_t [PlaneRdLatency-1:0] tag_q;
  read_tag_t                      tag_in;

  assign tag_in.valid  = fill_go;
  assign tag_in.buffer = fill_buffer_q;
  assign tag_in.depth  = fill_depth_q;
  assign tag_in.last   = fill_last_step;
  assign tag_in.bottom = fill_depth_q || ((32'(fill_index_q) * 2 + 1) < 32'(rows_q));
  assign tag_in.step   = fill_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[PlaneRdLatency-2:0], tag_in};
    end
  end

  read_tag_t arrive;
  assign arrive = tag_q[PlaneRdLatency-1];

  // Buffer contents
  buffer_t [1:0]                buffer_q;
  buffer_t [1:0]                buffer_d;
  logic    [1:0][BeatWidth-1:0] buffer_beats_d;
  logic    [1:0][BeatWidth-1:0] buffer_beats_q;
  logic    [1:0]                buffer_depth_d;
  logic    [1:0]                buffer_depth_q;
  logic    [1:0]                drain_free;

  always_comb begin
    buffer_d = buffer_q;
    buffer_beats_d = buffer_beats_q;
    buffer_depth_d = buffer_depth_q;
    buffer_full_d = buffer_full_q & ~drain_free;
    if (arrive.valid) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (arrive.depth) begin
          buffer_d[arrive.buffer][WordBits*(NumLanes*32'(arrive.step)+lane)+:WordBits] =
              rd_data_i[lane];
        end else begin
          for (int unsigned pixel = 0; pixel < 4; pixel++) begin
            buffer_d[arrive.buffer][1024*(pixel/2)+64*(NumLanes*32'(arrive.step)+lane)+
                32*(pixel%2)+:32] = resolve(rd_data_i[lane][128*pixel+:128]);
          end
        end
      end
      if (arrive.last) begin
        buffer_full_d[arrive.buffer] = 1'b1;
        buffer_depth_d[arrive.buffer] = arrive.depth;
        buffer_beats_d[arrive.buffer] = arrive.bottom ? BeatWidth'(BufferBeats) :
            BeatWidth'(BeatsPerRow);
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
    buffer_beats_q <= buffer_beats_d;
    buffer_depth_q <= buffer_depth_d;
  end

  // DRAIN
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
  logic                   sent_d;
  logic                   sent_q;

  assign wr_dat_valid_o = (state_q == ST_RUN) && buffer_full_q[drain_buffer_q] && chunk_valid;
  assign wr_dat_o.data = buffer_q[drain_buffer_q][AxiDataWidth*drain_beat_q+:AxiDataWidth];
  assign wr_dat_o.last = (chunk_beat_q == chunk_len);
  assign row_beat = drain_beat_q % BeatWidth'(BeatsPerRow);

  for (genvar pixel = 0; pixel < BeatPixels; pixel++) begin : g_strobe
    logic in_area;
    assign in_area = (32'(row_beat) * BeatPixels + pixel) < 32'(cols_q);
    assign wr_dat_o.strb[4*pixel+:4] = {4{buffer_depth_q[drain_buffer_q] || in_area}};
  end

  assign beat_take = wr_dat_valid_o && wr_dat_ready_i;
  assign last_beat = (drain_beat_q == buffer_beats_q[drain_buffer_q] - 1'b1);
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
      total_d = (info_color_store_i[store_slot_i] ?
                 TotalWidth'(info_rows_i[store_slot_i]) * TotalWidth'(BeatsPerRow) : '0) +
          (info_depth_store_i[store_slot_i] ? TotalWidth'(DepthBeats) : '0);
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
  assign store_sent_slot_o = slot_q;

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

  // RESPONSE TRACKING
  // Each store waits until the responses of its context have caught up with
  // the request count at its last request. Responses of one context return in
  // order, so a running count per context is enough.
  logic [ NumContexts-1:0][CountBits-1:0] issued_d;
  logic [ NumContexts-1:0][CountBits-1:0] issued_q;
  logic [ NumContexts-1:0][CountBits-1:0] answered_d;
  logic [ NumContexts-1:0][CountBits-1:0] answered_q;
  logic [ NumTrackers-1:0]                track_valid_d;
  logic [ NumTrackers-1:0]                track_valid_q;
  logic [ NumTrackers-1:0]                track_closed_d;
  logic [ NumTrackers-1:0]                track_closed_q;
  ctx_t [ NumTrackers-1:0]                track_ctx_d;
  ctx_t [ NumTrackers-1:0]                track_ctx_q;
  logic [ NumTrackers-1:0][CountBits-1:0] track_mark_d;
  logic [ NumTrackers-1:0][CountBits-1:0] track_mark_q;
  logic [TrackerWidth-1:0]                current_d;
  logic [TrackerWidth-1:0]                current_q;
  logic [TrackerWidth-1:0]                free_index;
  logic [ NumTrackers-1:0]                track_done;
  logic                                   acked_d;
  logic                                   acked_q;
  ctx_t                                   acked_ctx_d;
  ctx_t                                   acked_ctx_q;
  ctx_t                                   new_ctx;

  assign wr_rsp_ready_o = 1'b1;
  assign new_ctx = info_ctx_i[store_slot_i];

  always_comb begin
    tracker_free = 1'b0;
    free_index   = '0;
    for (int index = NumTrackers - 1; index >= 0; index--) begin
      if (!track_valid_q[index]) begin
        tracker_free = 1'b1;
        free_index   = TrackerWidth'(index);
      end
    end
  end

  for (genvar index = 0; index < NumTrackers; index++) begin : g_track
    logic [CountBits-1:0] margin;
    assign margin = answered_q[track_ctx_q[index]] - track_mark_q[index];
    assign track_done[index] = track_valid_q[index] && track_closed_q[index] &&
        !margin[CountBits-1];
  end

  always_comb begin
    issued_d = issued_q;
    answered_d = answered_q;
    track_valid_d = track_valid_q;
    track_closed_d = track_closed_q;
    track_ctx_d = track_ctx_q;
    track_mark_d = track_mark_q;
    current_d = current_q;
    acked_d = 1'b0;
    acked_ctx_d = acked_ctx_q;

    if (wr_rsp_valid_i) begin
      answered_d[wr_rsp_i.ctx] = answered_q[wr_rsp_i.ctx] + 1'b1;
    end

    for (int index = NumTrackers - 1; index >= 0; index--) begin
      if (track_done[index]) begin
        acked_d = 1'b1;
        acked_ctx_d = track_ctx_q[index];
      end
    end
    for (int index = 0; index < NumTrackers; index++) begin
      if (track_done[index]) begin
        track_valid_d[index] = 1'b0;
        break;
      end
    end

    if (store_take) begin
      current_d = free_index;
      track_valid_d[free_index] = 1'b1;
      track_closed_d[free_index] = empty_store;
      track_ctx_d[free_index] = new_ctx;
      track_mark_d[free_index] = issued_q[new_ctx];
    end else if (req_take) begin
      issued_d[ctx_q] = issued_q[ctx_q] + 1'b1;
      track_mark_d[current_q] = issued_d[ctx_q];
    end

    if (requests_done && track_valid_q[current_q]) begin
      track_closed_d[current_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q       <= '0;
      answered_q     <= '0;
      track_valid_q  <= '0;
      track_closed_q <= '0;
      track_ctx_q    <= '0;
      track_mark_q   <= '0;
      current_q      <= '0;
      acked_q        <= 1'b0;
      acked_ctx_q    <= '0;
    end else begin
      issued_q       <= issued_d;
      answered_q     <= answered_d;
      track_valid_q  <= track_valid_d;
      track_closed_q <= track_closed_d;
      track_ctx_q    <= track_ctx_d;
      track_mark_q   <= track_mark_d;
      current_q      <= current_d;
      acked_q        <= acked_d;
      acked_ctx_q    <= acked_ctx_d;
    end
  end

  assign store_acked_o = acked_q;
  assign store_acked_ctx_o = acked_ctx_q;

  // ASSERTIONS
  `CHR_ASSERT(request_payload_stable,
              wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  `CHR_ASSERT(data_payload_stable, wr_dat_valid_o && !wr_dat_ready_i |=> wr_dat_valid_o && $stable
                                   (wr_dat_o))
  `CHR_ASSERT(store_command_stable, store_valid_i && !store_ready_o |=> store_valid_i && $stable
                                    (store_slot_i) && $stable(store_discard_i))
  `CHR_ASSERT(
      burst_in_page,
      wr_req_valid_o |-> ((32'(wr_req_o.addr[11:0]) + (32'(wr_req_o.len) + 1) * BeatBytes) <= 4096))
  `CHR_ASSERT(burst_aligned, wr_req_valid_o |-> (wr_req_o.addr % BeatBytes == 0))
  `CHR_ASSERT(no_response_without_request,
              wr_rsp_valid_i |-> (answered_q[wr_rsp_i.ctx] != issued_q[wr_rsp_i.ctx]))
  `CHR_ASSERT(fill_never_overwrites, arrive.valid |-> !buffer_full_q[arrive.buffer])
  `CHR_ASSERT(data_within_store, beat_take |-> (total_q != '0))
  `CHR_ASSERT(requests_before_end, sent_d && !store_take |-> !req_active_q)
  `CHR_ASSERT_KNOWN(known_store_valid, store_valid_i)
  `CHR_ASSERT_KNOWN(known_response_valid, wr_rsp_valid_i)
  `CHR_COVER(page_split, req_take && req_depth_q && (chunk_bytes < depth_left_q))
  `CHR_COVER(half_pair, arrive.valid && arrive.last && !arrive.bottom)

endmodule
