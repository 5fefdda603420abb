// Command ring fetch and render-pass decode for every context.
module chr_cmd
  import chr_pkg::*;
(
    input logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // only the ring fields and ENABLE are read here
    input ctx_cfg_t [NumContexts-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NumContexts-1:0] ctx_halt_i,
    input logic     [NumContexts-1:0] ctx_reset_i,

    // RING READS
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    output logic        rd_rsp_ready_o,
    input  logic [NumContexts-1:0] rd_room_i,  // the port takes a read of the context
    /* verilator lint_off UNUSEDSIGNAL */  // words 12 to 15 of an entry are reserved
    input  mem_rd_rsp_t rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PASSES
    output logic       [NumContexts-1:0]       pass_valid_o,
    input  logic       [NumContexts-1:0]       pass_ready_i,
    output pass_t      [NumContexts-1:0]       pass_o,
    input  logic       [NumContexts-1:0]       pass_done_i,
    output logic       [NumContexts-1:0][15:0] ring_tail_o,
    output fault_evt_t                         fault_o
);

  `include "chr_assert.svh"

  /* verilator lint_off PINCONNECTEMPTY */  // the arbiter's one-hot grant is not needed

  localparam int unsigned EntryBytes = 64;
  localparam int unsigned EntryBeats = EntryBytes / AxiBeatBytes;
  localparam int unsigned BeatIdxWidth = (EntryBeats > 1) ? $clog2(EntryBeats) : 1;
  localparam int unsigned WordsPerBeat = AxiDataWidth / 32;
  localparam int unsigned NumWords = 12;  // words 0 to 11 carry fields
  localparam int unsigned TailDepth = 4;
  localparam int unsigned TailPtrWidth = $clog2(TailDepth);
  localparam int unsigned PassCountWidth = 3;
  localparam logic [7:0] OpNop = 8'h00;
  localparam logic [7:0] OpRenderPass = 8'h01;
  localparam logic [15:0] MaxSize = 16'd4096;

  typedef logic [15:0] index_t;

  // Ready outputs stay low until the first clock after reset.
  logic active_d, active_q;

  assign active_d = 1'b1;

  // RING INDEX MASK
  function automatic index_t ring_mask(input logic [4:0] log2_entries);
    logic [16:0] entries;
    entries = 17'd1 << log2_entries;
    return index_t'(entries - 1'b1);
  endfunction

  // FETCH
  index_t [NumContexts-1:0] fetch_d, fetch_q;  // next entry to fetch
  logic [NumContexts-1:0] busy_d, busy_q;  // one entry fetch outstanding
  logic [NumContexts-1:0] stale_d, stale_q;  // that fetch predates a context reset
  logic [NumContexts-1:0] stop_d, stop_q;  // bad entry or read error seen
  logic [NumContexts-1:0] pass_valid_d, pass_valid_q;
  pass_t [NumContexts-1:0] pass_d, pass_q;
  logic [NumContexts-1:0] want;
  logic [CtxWidth-1:0] want_idx;
  logic req_valid_d, req_valid_q;
  mem_rd_req_t req_d, req_q;
  logic load;

  // Entry address and next index per context
  // Both are formed beside the arbiter rather than behind it, so that a
  // late context reset only has to pass the arbiter and the request mux.
  addr_t [NumContexts-1:0] ring_addr_d, ring_addr_q;
  index_t [NumContexts-1:0] fetch_next;

  // A context is picked only while the port has room for its read, so that
  // the request register never holds a read that waits for its context's
  // tokens while another context could be served. That room falls only when
  // the port takes a read of the context, so a loaded read keeps it.
  for (genvar c = 0; c < NumContexts; c++) begin : g_want
    assign want[c] = cfg_i[c].enable && (fetch_q[c] != cfg_i[c].ring_head) && !ctx_halt_i[c] &&
        !ctx_reset_i[c] && !busy_q[c] && !stop_q[c] && !pass_valid_q[c] && rd_room_i[c];
    assign ring_addr_d[c] = cfg_i[c].ring_base + {10'd0, fetch_q[c], 6'd0};
    assign fetch_next[c] = (fetch_q[c] + 1'b1) & ring_mask(cfg_i[c].ring_log2size);
  end

  assign load = active_q && (|want) && (!req_valid_q || rd_req_ready_i);

  chr_rr_arb #(
      .N(NumContexts)
  ) u_fetch_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (want),
      .accept_i (load),
      .gnt_o    (),
      .gnt_idx_o(want_idx)
  );

  always_comb begin
    req_valid_d = req_valid_q;
    req_d = req_q;
    if (req_valid_q && rd_req_ready_i) begin
      req_valid_d = 1'b0;
    end
    if (load) begin
      req_valid_d = 1'b1;
      req_d.ctx   = ctx_t'(want_idx);
      req_d.addr  = ring_addr_q[want_idx];
      req_d.len   = MemLenWidth'(EntryBeats - 1);
      req_d.tag   = fetch_q[want_idx][MemTagWidth-1:0];
      req_d.exempt = 1'b0;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;
  assign rd_rsp_ready_o = active_q;

  // ENTRY DECODE
  // Fields are written straight into the context's pass register, which is
  // empty while its entry is in flight. Field errors gather over the beats.
  ctx_t rsp_ctx;
  logic rsp_take;
  logic [NumContexts-1:0][BeatIdxWidth-1:0] beat_d, beat_q;
  logic [NumContexts-1:0][7:0] opcode_d, opcode_q;
  logic [NumContexts-1:0] bad_d, bad_q;  // a field of the entry is out of range
  logic [NumContexts-1:0] err_d, err_q;  // the read returned an error
  logic [NumWords-1:0] word_here;
  logic [NumWords-1:0][31:0] word;
  pass_t captured;
  logic [7:0] captured_opcode;
  logic beat_bad;
  logic entry_bad;
  logic entry_err;
  logic entry_discard;
  logic entry_end;
  logic is_nop;
  logic is_pass;
  index_t [NumContexts-1:0] decode_d, decode_q;  // entry whose beats arrive next
  index_t entry_next;

  assign rsp_ctx  = rd_rsp_i.ctx;
  assign rsp_take = rd_rsp_valid_i && rd_rsp_ready_o;

  for (genvar w = 0; w < NumWords; w++) begin : g_word
    assign word_here[w] = (32'(beat_q[rsp_ctx]) == (w / WordsPerBeat));
    assign word[w] = rd_rsp_i.data[(w%WordsPerBeat)*32+:32];
  end

  // Base and pitch are checked against the format in the beat that carries word 7.
  if ((5 / WordsPerBeat) != (7 / WordsPerBeat)) begin : g_color_words_split
    $error("color base, pitch and format must arrive in one beat");
  end

  // Row of a tile: 32 pixels of the format's size
  function automatic logic [31:0] color_align_mask(input format_e fmt);
    return (32'd32 * 32'(format_bytes(fmt))) - 32'd1;
  endfunction

  always_comb begin
    captured = pass_q[rsp_ctx];
    captured_opcode = opcode_q[rsp_ctx];
    beat_bad = 1'b0;
    if (word_here[0]) begin
      captured_opcode = word[0][7:0];
      captured.color_load = load_op_e'(word[0][9:8]);
      captured.depth_load = load_op_e'(word[0][11:10]);
      captured.color_store = word[0][12];
      captured.depth_store = word[0][13];
      beat_bad |= (word[0][9:8] == 2'd3) || (word[0][11:10] == 2'd3);
    end
    if (word_here[1]) begin
      captured.width   = word[1][15:0];
      captured.height  = word[1][31:16];
      captured.tiles_x = 8'((17'(word[1][15:0]) + 17'd31) >> 5);
      captured.tiles_y = 8'((17'(word[1][31:16]) + 17'd31) >> 5);
      beat_bad |= (word[1][15:0] == '0) || (word[1][15:0] > MaxSize);
      beat_bad |= (word[1][31:16] == '0) || (word[1][31:16] > MaxSize);
    end
    if (word_here[2]) begin
      captured.tile_table = word[2];
      beat_bad |= (word[2][5:0] != '0);
    end
    if (word_here[3]) begin
      captured.tex_desc_base = word[3];
      beat_bad |= (word[3][5:0] != '0);
    end
    if (word_here[4]) begin
      captured.state_base = word[4];
      beat_bad |= (word[4][5:0] != '0);
    end
    if (word_here[5]) begin
      captured.color_base = word[5];
    end
    if (word_here[6]) begin
      captured.color_pitch = word[6];
      beat_bad |= (word[6] == '0);
    end
    if (word_here[7]) begin
      captured.color_fmt = format_e'(word[7][3:0]);
      beat_bad |= !format_is_target(captured.color_fmt);
      beat_bad |= ((word[5] | word[6]) & color_align_mask(captured.color_fmt)) != '0;
    end
    if (word_here[8]) begin
      captured.depth_base = word[8];
      beat_bad |= (word[8][5:0] != '0);
    end
    if (word_here[9]) begin
      captured.clear_color[31:0] = word[9];
    end
    if (word_here[11]) begin
      captured.clear_color[63:32] = word[11];
    end
    if (word_here[10]) begin
      captured.clear_depth   = word[10][23:0];
      captured.clear_stencil = word[10][31:24];
    end
    captured.ctx = rsp_ctx;
    captured.ring_next = entry_next;
  end

  assign entry_next = (decode_q[rsp_ctx] + 1'b1) & ring_mask(cfg_i[rsp_ctx].ring_log2size);
  assign entry_end = rsp_take && rd_rsp_i.last;
  assign entry_bad = bad_q[rsp_ctx] || beat_bad;
  assign entry_err = err_q[rsp_ctx] || rd_rsp_i.err;
  assign entry_discard = stale_q[rsp_ctx] || ctx_reset_i[rsp_ctx] || ctx_halt_i[rsp_ctx] ||
      stop_q[rsp_ctx] || entry_err;
  assign is_nop = entry_end && !entry_discard && (captured_opcode == OpNop);
  assign is_pass = entry_end && !entry_discard && (captured_opcode == OpRenderPass) && !entry_bad;

  // BAD COMMAND
  fault_evt_t fault_d, fault_q;
  logic bad_command;

  assign bad_command = entry_end && !entry_discard &&
      ((captured_opcode != OpNop) && ((captured_opcode != OpRenderPass) || entry_bad));

  always_comb begin
    fault_d = '0;
    if (bad_command) begin
      fault_d.valid = 1'b1;
      fault_d.ctx   = rsp_ctx;
      fault_d.cause = FAULT_BAD_COMMAND;
      fault_d.addr  = cfg_i[rsp_ctx].ring_base + {10'd0, decode_q[rsp_ctx], 6'd0};
    end
  end

  assign fault_o = fault_q;

  // RING TAIL
  // A pass completes on pass_done_i, oldest first. The tail then moves to the
  // entry after the pass and the NOPs behind it, which is the next pass's
  // entry or, for the youngest pass, the decode index. The next-pass indices
  // wait in a small queue per context.
  index_t [NumContexts-1:0] tail_d, tail_q;
  logic [NumContexts-1:0][PassCountWidth-1:0] passes_d, passes_q;  // decoded, not done
  index_t [NumContexts-1:0][TailDepth-1:0] tailq_d, tailq_q;
  logic [NumContexts-1:0][TailPtrWidth-1:0] tailq_head_d, tailq_head_q;
  logic [NumContexts-1:0][TailPtrWidth:0] tailq_count_d, tailq_count_q;

  always_comb begin
    fetch_d = fetch_q;
    busy_d = busy_q;
    stale_d = stale_q;
    stop_d = stop_q;
    pass_valid_d = pass_valid_q;
    pass_d = pass_q;
    beat_d = beat_q;
    opcode_d = opcode_q;
    bad_d = bad_q;
    err_d = err_q;
    decode_d = decode_q;
    tail_d = tail_q;
    passes_d = passes_q;
    tailq_d = tailq_q;
    tailq_head_d = tailq_head_q;
    tailq_count_d = tailq_count_q;

    // handover
    for (int c = 0; c < NumContexts; c++) begin
      if (pass_valid_q[c] && pass_ready_i[c]) begin
        pass_valid_d[c] = 1'b0;
      end
    end

    // fetch issue
    for (int c = 0; c < NumContexts; c++) begin
      if (load && (want_idx == CtxWidth'(c))) begin
        busy_d[c]  = 1'b1;
        fetch_d[c] = fetch_next[c];
      end
    end

    // response beats
    if (rsp_take) begin
      pass_d[rsp_ctx] = captured;
      opcode_d[rsp_ctx] = captured_opcode;
      bad_d[rsp_ctx] = entry_bad;
      err_d[rsp_ctx] = entry_err;
      beat_d[rsp_ctx] = beat_q[rsp_ctx] + 1'b1;
      if (rd_rsp_i.last) begin
        beat_d[rsp_ctx]  = '0;
        bad_d[rsp_ctx]   = 1'b0;
        err_d[rsp_ctx]   = 1'b0;
        busy_d[rsp_ctx]  = 1'b0;
        stale_d[rsp_ctx] = 1'b0;
        if (!entry_discard) begin
          decode_d[rsp_ctx] = entry_next;
        end
        if (bad_command || (!stale_q[rsp_ctx] && entry_err)) begin
          stop_d[rsp_ctx] = 1'b1;
        end
        if (is_pass) begin
          pass_valid_d[rsp_ctx] = 1'b1;
        end
      end
    end

    // completion
    for (int c = 0; c < NumContexts; c++) begin
      logic [PassCountWidth-1:0] left;
      left = passes_q[c];
      if (pass_done_i[c]) begin
        left = passes_q[c] - 1'b1;
        if (tailq_count_q[c] != '0) begin
          tail_d[c] = tailq_q[c][tailq_head_q[c]];
          tailq_head_d[c] = tailq_head_q[c] + 1'b1;
          tailq_count_d[c] = tailq_count_q[c] - 1'b1;
        end else begin
          tail_d[c] = decode_q[c];
        end
      end
      passes_d[c] = left;
      if (is_nop && (rsp_ctx == ctx_t'(c)) && (left == '0)) begin
        tail_d[c] = entry_next;
      end
      if (is_pass && (rsp_ctx == ctx_t'(c))) begin
        passes_d[c] = left + 1'b1;
        if (left != '0) begin
          tailq_d[c][tailq_head_q[c]+TailPtrWidth'(tailq_count_q[c])] = decode_q[c];
          tailq_count_d[c] = tailq_count_d[c] + 1'b1;
        end
      end
    end

    // context reset
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_reset_i[c]) begin
        fetch_d[c] = '0;
        decode_d[c] = '0;
        tail_d[c] = '0;
        passes_d[c] = '0;
        tailq_head_d[c] = '0;
        tailq_count_d[c] = '0;
        pass_valid_d[c] = 1'b0;
        stop_d[c] = 1'b0;
        stale_d[c] = busy_d[c];
      end
    end
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_out
    assign ring_tail_o[c] = tail_q[c];
  end

  assign pass_valid_o = pass_valid_q;
  assign pass_o = pass_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      fetch_q <= '0;
      busy_q <= '0;
      stale_q <= '0;
      stop_q <= '0;
      pass_valid_q <= '0;
      req_valid_q <= 1'b0;
      beat_q <= '0;
      opcode_q <= '0;
      bad_q <= '0;
      err_q <= '0;
      decode_q <= '0;
      tail_q <= '0;
      passes_q <= '0;
      tailq_head_q <= '0;
      tailq_count_q <= '0;
      fault_q <= '0;
    end else begin
      active_q <= active_d;
      fetch_q <= fetch_d;
      busy_q <= busy_d;
      stale_q <= stale_d;
      stop_q <= stop_d;
      pass_valid_q <= pass_valid_d;
      req_valid_q <= req_valid_d;
      beat_q <= beat_d;
      opcode_q <= opcode_d;
      bad_q <= bad_d;
      err_q <= err_d;
      decode_q <= decode_d;
      tail_q <= tail_d;
      passes_q <= passes_d;
      tailq_head_q <= tailq_head_d;
      tailq_count_q <= tailq_count_d;
      fault_q <= fault_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    ring_addr_q <= ring_addr_d;
    req_q   <= req_d;
    pass_q  <= pass_d;
    tailq_q <= tailq_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(request_stable, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                              (rd_req_o))
  `CHR_ASSERT(request_has_room, rd_req_valid_o |-> rd_room_i[rd_req_o.ctx])
  `CHR_ASSERT(response_expected, rsp_take |-> busy_q[rsp_ctx])
  `CHR_ASSERT(response_beats,
              rsp_take |-> (rd_rsp_i.last == (32'(beat_q[rsp_ctx]) == EntryBeats - 1)))
  `CHR_ASSERT(pass_free_while_fetching, rsp_take |-> !pass_valid_q[rsp_ctx])
  for (genvar c = 0; c < NumContexts; c++) begin : g_check
    `CHR_ASSERT(pass_stable,
                pass_valid_o[c] && !pass_ready_i[c] && !ctx_reset_i[c] |=>
                pass_valid_o[c] && $stable(
                    pass_o[c]
                ))
    `CHR_ASSERT(done_has_pass, pass_done_i[c] && !ctx_reset_i[c] |-> (passes_q[c] != '0))
    `CHR_ASSERT(tail_queue_bounded, tailq_count_q[c] <= (TailPtrWidth + 1)'(TailDepth))
    `CHR_ASSERT(pass_count_bounded, passes_q[c] <= PassCountWidth'(4))
  end
  `CHR_ASSERT_KNOWN(response_valid_known, rd_rsp_valid_i)
  `CHR_COVER(bad_command_seen, bad_command)
  `CHR_COVER(nop_seen, is_nop)

endmodule
