// Miss tracker of the texture cache: one entry per line fill in flight.
module chr_tex_cache_miss
  import chr_pkg::*;
  import chr_tex_pkg::*;
#(
    parameter  int unsigned Banks          = TexBanks,
    parameter  int unsigned EntriesPerBank = MissPerBank,
    localparam int unsigned EntryWidth     = (EntriesPerBank > 1) ? $clog2(EntriesPerBank) : 1,
    localparam int unsigned BankIdxWidth   = (Banks > 1) ? $clog2(Banks) : 1,
    localparam int unsigned CountWidth     = $clog2(Banks * EntriesPerBank + 1),
    localparam int unsigned BankCountWidth = $clog2(EntriesPerBank + 1)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // ALLOCATION, ONE CONTEXT PER CLOCK
    input  logic       [      Banks-1:0]                                         alloc_valid_i,
    input  ctx_t                                                                 alloc_ctx_i,
    input  line_addr_t [      Banks-1:0]                                         alloc_line_i,
    input  logic       [      Banks-1:0][  LineIdxWidth-1:0]                     alloc_slot_i,
    output logic       [      Banks-1:0]                                         bank_free_o,
    output logic       [      Banks-1:0][    EntryWidth-1:0]                     alloc_entry_o,
    output logic       [NumContexts-1:0][    CountWidth-1:0]                     ctx_count_o,
    output logic       [NumContexts-1:0][         Banks-1:0][BankCountWidth-1:0] bank_count_o,
    output logic       [      Banks-1:0][EntriesPerBank-1:0]                     entry_busy_o,
    input  logic       [NumContexts-1:0]                                         exempt_i,

    // LINE READ CLIENT
    output logic                          req_valid_o,
    input  logic                          req_ready_i,
    output mem_rd_req_t                   req_o,
    input  logic                          rsp_valid_i,
    output logic                          rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the entry keeps the context
    input  mem_rd_rsp_t                   rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NumContexts-1:0] rd_room_i,    // the port takes a read of the context

    // FILL WRITES AND COMPLETIONS
    output logic                    fill_we_o,
    output logic [BankIdxWidth-1:0] fill_bank_o,
    output logic [   BeatWidth-1:0] fill_beat_o,
    output logic [LineIdxWidth-1:0] fill_slot_o,
    output logic [AxiDataWidth-1:0] fill_data_o,
    output logic                    done_valid_o,
    output logic [BankIdxWidth-1:0] done_bank_o,
    output logic [LineIdxWidth-1:0] done_slot_o,
    output ctx_t                    done_ctx_o,
    output logic                    done_err_o
);

  `include "chr_assert.svh"

  // ENTRY STATE
  logic [Banks-1:0][EntriesPerBank-1:0] busy_d;
  logic [Banks-1:0][EntriesPerBank-1:0] busy_q;
  logic [Banks-1:0][EntriesPerBank-1:0] issued_d;
  logic [Banks-1:0][EntriesPerBank-1:0] issued_q;
  logic [Banks-1:0][EntriesPerBank-1:0] err_d;
  logic [Banks-1:0][EntriesPerBank-1:0] err_q;
  ctx_t [Banks-1:0][EntriesPerBank-1:0] ctx_d;
  ctx_t [Banks-1:0][EntriesPerBank-1:0] ctx_q;
  line_addr_t [Banks-1:0][EntriesPerBank-1:0] line_d;
  line_addr_t [Banks-1:0][EntriesPerBank-1:0] line_q;
  logic [Banks-1:0][EntriesPerBank-1:0][LineIdxWidth-1:0] slot_d;
  logic [Banks-1:0][EntriesPerBank-1:0][LineIdxWidth-1:0] slot_q;
  logic [Banks-1:0][EntriesPerBank-1:0][BeatWidth-1:0] beat_d;
  logic [Banks-1:0][EntriesPerBank-1:0][BeatWidth-1:0] beat_q;
  logic [NumContexts-1:0][CountWidth-1:0] count_d;
  logic [NumContexts-1:0][CountWidth-1:0] count_q;
  logic [NumContexts-1:0][Banks-1:0][BankCountWidth-1:0] bank_count_d;
  logic [NumContexts-1:0][Banks-1:0][BankCountWidth-1:0] bank_count_q;

  // FREE ENTRY PER BANK
  logic [Banks-1:0] alloc;
  logic [Banks-1:0][EntryWidth-1:0] free_idx;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_free_o[b] = 1'b0;
      free_idx[b] = '0;
      for (int e = EntriesPerBank - 1; e >= 0; e--) begin
        if (!busy_q[b][e]) begin
          bank_free_o[b] = 1'b1;
          free_idx[b] = EntryWidth'(e);
        end
      end
    end
  end

  assign alloc = alloc_valid_i & bank_free_o;
  assign alloc_entry_o = free_idx;
  assign entry_busy_o = busy_q;

  // ISSUE
  // The request leaves from a register, so a new allocation cannot change a
  // request that waits for ready. An entry is a candidate only while the port
  // has room for its context's read, and that room falls only when the port
  // takes a read, so a context that waits for tokens never holds the client.
  // The context of the request in the register waits a clock after it is
  // taken, as its room may fall then.
  logic [NumContexts-1:0] ctx_open;
  logic [Banks-1:0] cand_valid;
  logic [Banks-1:0][EntryWidth-1:0] cand_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // the index is enough
  logic [Banks-1:0] arb_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BankIdxWidth-1:0] arb_idx;
  logic load;
  logic req_valid_d;
  logic req_valid_q;
  mem_rd_req_t req_d;
  mem_rd_req_t req_q;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_open[c] = rd_room_i[c] && !(req_valid_q && (req_q.ctx == ctx_t'(c)));
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      cand_valid[b] = 1'b0;
      cand_idx[b]   = '0;
      for (int e = EntriesPerBank - 1; e >= 0; e--) begin
        if (busy_q[b][e] && !issued_q[b][e] && ctx_open[ctx_q[b][e]]) begin
          cand_valid[b] = 1'b1;
          cand_idx[b]   = EntryWidth'(e);
        end
      end
    end
  end

  assign load = (cand_valid != '0) && (!req_valid_q || req_ready_i);

  chr_rr_arb #(
      .N(Banks)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cand_valid),
      .accept_i (load),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx)
  );

  always_comb begin
    req_valid_d = req_valid_q;
    req_d = req_q;
    if (req_valid_q && req_ready_i) begin
      req_valid_d = 1'b0;
    end
    if (load) begin
      req_valid_d = 1'b1;
      req_d.ctx   = ctx_q[arb_idx][cand_idx[arb_idx]];
      req_d.addr  = {line_q[arb_idx][cand_idx[arb_idx]], 6'd0};
      req_d.len   = MemLenWidth'(BeatsPerLine - 1);
      req_d.tag   = MemTagWidth'({arb_idx, cand_idx[arb_idx]});
      req_d.exempt = exempt_i[ctx_q[arb_idx][cand_idx[arb_idx]]];
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // FILL RESPONSES
  logic [BankIdxWidth-1:0] rsp_bank;
  logic [EntryWidth-1:0] rsp_entry;
  logic rsp_take;
  logic rsp_done;
  logic rsp_err;

  assign rsp_ready_o = 1'b1;
  assign rsp_take = rsp_valid_i;
  assign rsp_bank = rsp_i.tag[EntryWidth+:BankIdxWidth];
  assign rsp_entry = rsp_i.tag[EntryWidth-1:0];
  assign rsp_done = rsp_take && rsp_i.last;
  assign rsp_err = err_q[rsp_bank][rsp_entry] || rsp_i.err;

  // A faulted read already carries zero data. Zeros are forced anyway so an
  // error never leaves stale bytes in a line that a pinned step reads.
  assign fill_we_o = rsp_take;
  assign fill_bank_o = rsp_bank;
  assign fill_beat_o = beat_q[rsp_bank][rsp_entry];
  assign fill_slot_o = slot_q[rsp_bank][rsp_entry];
  assign fill_data_o = rsp_i.err ? '0 : rsp_i.data;

  assign done_valid_o = rsp_done;
  assign done_bank_o = rsp_bank;
  assign done_slot_o = slot_q[rsp_bank][rsp_entry];
  assign done_ctx_o = ctx_q[rsp_bank][rsp_entry];
  assign done_err_o = rsp_err;

  // STATE UPDATE
  always_comb begin
    busy_d = busy_q;
    issued_d = issued_q;
    err_d = err_q;
    ctx_d = ctx_q;
    line_d = line_q;
    slot_d = slot_q;
    beat_d = beat_q;
    count_d = count_q;
    bank_count_d = bank_count_q;

    for (int b = 0; b < Banks; b++) begin
      if (alloc[b]) begin
        busy_d[b][free_idx[b]] = 1'b1;
        issued_d[b][free_idx[b]] = 1'b0;
        err_d[b][free_idx[b]] = 1'b0;
        ctx_d[b][free_idx[b]] = alloc_ctx_i;
        line_d[b][free_idx[b]] = alloc_line_i[b];
        slot_d[b][free_idx[b]] = alloc_slot_i[b];
        beat_d[b][free_idx[b]] = '0;
      end
    end

    // One adder per context, fed by the number of allocations
    for (int c = 0; c < NumContexts; c++) begin
      logic [CountWidth-1:0] delta;
      delta = '0;
      if (alloc_ctx_i == ctx_t'(c)) begin
        delta = CountWidth'($countones(alloc));
      end
      if (rsp_done && (ctx_q[rsp_bank][rsp_entry] == ctx_t'(c))) begin
        delta = delta - 1'b1;
      end
      count_d[c] = count_q[c] + delta;
      for (int b = 0; b < Banks; b++) begin
        if ((alloc_ctx_i == ctx_t'(c)) && alloc[b]) begin
          bank_count_d[c][b] = bank_count_d[c][b] + 1'b1;
        end
        if (rsp_done && (rsp_bank == BankIdxWidth'(b)) &&
            (ctx_q[rsp_bank][rsp_entry] == ctx_t'(c))) begin
          bank_count_d[c][b] = bank_count_d[c][b] - 1'b1;
        end
      end
    end

    if (load) begin
      issued_d[arb_idx][cand_idx[arb_idx]] = 1'b1;
    end

    if (rsp_take) begin
      beat_d[rsp_bank][rsp_entry] = beat_q[rsp_bank][rsp_entry] + 1'b1;
      err_d[rsp_bank][rsp_entry]  = rsp_err;
    end

    if (rsp_done) begin
      busy_d[rsp_bank][rsp_entry]   = 1'b0;
      issued_d[rsp_bank][rsp_entry] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      issued_q     <= '0;
      count_q      <= '0;
      bank_count_q <= '0;
      req_valid_q  <= 1'b0;
    end else begin
      busy_q       <= busy_d;
      issued_q     <= issued_d;
      count_q      <= count_d;
      bank_count_q <= bank_count_d;
      req_valid_q  <= req_valid_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    err_q  <= err_d;
    ctx_q  <= ctx_d;
    line_q <= line_d;
    slot_q <= slot_d;
    beat_q <= beat_d;
    req_q  <= req_d;
  end

  assign ctx_count_o  = count_q;
  assign bank_count_o = bank_count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int unsigned busy_of(input ctx_t c);
    int unsigned n;
    n = 0;
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < EntriesPerBank; e++) begin
        if (busy_q[b][e] && (ctx_q[b][e] == c)) begin
          n++;
        end
      end
    end
    return n;
  endfunction

  logic count_ok;
  logic [Banks-1:0] alloc_hits_busy;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      alloc_hits_busy[b] = alloc[b] && busy_q[b][free_idx[b]];
    end
  end

  always_comb begin
    count_ok = 1'b1;
    for (int c = 0; c < NumContexts; c++) begin
      if (32'(count_q[c]) != busy_of(ctx_t'(c))) begin
        count_ok = 1'b0;
      end
      for (int b = 0; b < Banks; b++) begin
        int unsigned n;
        n = 0;
        for (int e = 0; e < EntriesPerBank; e++) begin
          if (busy_q[b][e] && (ctx_q[b][e] == ctx_t'(c))) begin
            n++;
          end
        end
        if (32'(bank_count_q[c][b]) != n) begin
          count_ok = 1'b0;
        end
      end
    end
  end
`endif

  `CHR_ASSERT(alloc_needs_free_entry, (alloc_valid_i & ~bank_free_o) == '0)
  `CHR_ASSERT(issue_once,
              load |-> busy_q[arb_idx][cand_idx[arb_idx]] && !issued_q[arb_idx][cand_idx[arb_idx]])
  `CHR_ASSERT(issued_is_busy, (issued_q & ~busy_q) == '0)
  `CHR_ASSERT(
      response_of_issued,
      rsp_valid_i |-> busy_q[rsp_bank][rsp_entry] && issued_q[rsp_bank][rsp_entry] && !(req_valid_q && (req_q.tag == rsp_i.tag)))
  `CHR_ASSERT(free_once, rsp_done |=> !busy_q[$past(rsp_bank)][$past(rsp_entry)])
  `CHR_ASSERT(count_matches_entries, count_ok)
  `CHR_ASSERT(alloc_of_free_entry, alloc_hits_busy == '0)
  `CHR_ASSERT(busy_follows_events, $countones(busy_d) == $countones(busy_q) + $countones(alloc)
              - 32'(rsp_done))
  `CHR_ASSERT(request_stable, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `CHR_ASSERT(request_has_room, req_valid_o |-> rd_room_i[req_o.ctx])
  `CHR_ASSERT_KNOWN(rsp_valid_known, rsp_valid_i)
  `CHR_ASSERT_KNOWN(req_ready_known, req_ready_i)
  `CHR_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i)

endmodule
