// Burst issue of one direction: picks a context queue of a client whose head burst can go now.
module chr_mem_port_issue
  import chr_pkg::*;
  import chr_mem_port_pkg::*;
#(
    parameter  int unsigned NumClients  = 1,
    parameter  bit          IsWrite     = 1'b0,
    localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input  logic                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [ NumClients-1:0][NumContexts-1:0] head_valid_i,
    input  mem_burst_t    [ NumClients-1:0][NumContexts-1:0] head_i,
    input  logic          [ NumClients-1:0][NumContexts-1:0] head_urgent_i,
    input  logic          [NumContexts-1:0]                  halt_i,        // go without tokens
    output logic          [ NumClients-1:0][NumContexts-1:0] head_pop_o,
    input  logic          [ NumClients-1:0][NumContexts-1:0] room_i,        // client side is ready
    input  logic          [NumContexts-1:0]                  route_ready_i,
    input  logic                                            axi_ready_i,   // room for an AXI burst
    input  bucket_state_t [NumContexts-1:0]                  bucket_i,
    input  logic          [NumContexts-1:0]                  other_want_i,
    output logic          [NumContexts-1:0]                  want_o,
    output logic                                            issue_o,
    output logic          [NumContexts-1:0]                  issue_ctx_o,
    output logic          [ClientWidth-1:0]                  issue_client_o,
    output mem_burst_t                                      issue_burst_o,
    output mem_charge_t   [NumContexts-1:0]                  charge_o
);

  `include "chr_assert.svh"

  localparam int unsigned NumQueues = NumClients * NumContexts;

  // Bit i of the result is the OR of bits 0 to i
  function automatic logic [NumQueues-1:0] prefix_or(input logic [NumQueues-1:0] bits);
    logic [NumQueues-1:0] seen;
    seen = bits;
    for (int unsigned step = 1; step < NumQueues; step = step * 2) begin
      seen = seen | (seen << step);
    end
    return seen;
  endfunction

  // ELIGIBILITY
  // The regulated heads of a context take turns by client, and its reads and
  // writes take turns by direction. A head whose turn it is holds the others
  // back until its bucket covers it, so a long burst is not starved by short
  // ones of the same context. A regulated context issues at most one burst
  // per clock over both directions.
  logic [NumContexts-1:0] allowed;
  logic [NumContexts-1:0] turn_taken;
  logic [NumClients-1:0][NumContexts-1:0] ready;
  logic [NumClients-1:0][NumContexts-1:0] regulated;
  logic [NumContexts-1:0][NumClients-1:0] turn_req;
  logic [NumContexts-1:0][NumClients-1:0] turn_gnt;
  logic [NumQueues-1:0] eligible;
  logic [NumQueues-1:0] grant;

  for (genvar k = 0; k < NumClients; k++) begin : g_client
    for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
      /* verilator lint_off UNUSEDSIGNAL */  // eligibility reads the length and flags
      mem_burst_t head;
      /* verilator lint_on UNUSEDSIGNAL */
      logic tokens;
      logic exempt;

      assign head = head_i[k][c];
      assign exempt = head.exempt || head_urgent_i[k][c] || halt_i[c];
      assign ready[k][c] = head_valid_i[k][c] && room_i[k][c] && route_ready_i[c] &&
          (head.internal || axi_ready_i);
      assign regulated[k][c] = ready[k][c] && bucket_i[c].on && !head.internal && !exempt;
      assign turn_req[c][k] = regulated[k][c];
      assign tokens = bucket_allows(bucket_i[c], head.len);
      assign eligible[k*NumContexts+c] = ready[k][c] && (head.internal || exempt ||
          !bucket_i[c].on || (turn_gnt[c][k] && allowed[c] && tokens));
    end
  end

  // The turn of each context is a round robin over its clients in the same
  // one-hot form. A turn that was not taken stays put while its head waits.
  for (genvar c = 0; c < NumContexts; c++) begin : g_turn
    logic [NumClients-1:0] after_d, after_q;  // clients behind the last turn taken
    logic [NumClients-1:0] held_d, held_q;  // turn not yet taken
    logic [NumClients-1:0] after_req;
    logic [NumClients-1:0] after_seen;
    logic [NumClients-1:0] any_seen;
    logic [NumClients-1:0] picked;
    logic after_any;
    logic keep;

    assign want_o[c] = |turn_req[c];
    assign allowed[c] = !bucket_i[c].blocked &&
        ((bucket_i[c].turn_wr == IsWrite) || !other_want_i[c]);

    always_comb begin
      turn_taken[c] = 1'b0;
      for (int unsigned k = 0; k < NumClients; k++) begin
        turn_taken[c] = turn_taken[c] || (grant[k*NumContexts+c] && regulated[k][c]);
      end
    end

    assign after_req = turn_req[c] & after_q;
    // Shifts are done at the queue width, which a single client would overflow
    assign after_seen = NumClients'(prefix_or(NumQueues'(after_req)));
    assign any_seen = NumClients'(prefix_or(NumQueues'(turn_req[c])));
    assign after_any = after_seen[NumClients-1];
    assign picked = after_any ? (after_req & ~NumClients'(NumQueues'(after_seen) << 1)) :
        (turn_req[c] & ~NumClients'(NumQueues'(any_seen) << 1));
    assign keep = |(held_q & turn_req[c]);
    assign turn_gnt[c] = keep ? held_q : picked;
    assign held_d = turn_taken[c] ? '0 : turn_gnt[c];
    assign after_d = turn_taken[c] ?
        (NumClients'(prefix_or(NumQueues'(turn_gnt[c]))) & ~turn_gnt[c]) : after_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        after_q <= '1;
        held_q <= '0;
      end else begin
        after_q <= after_d;
        held_q <= held_d;
      end
    end

    `CHR_ASSERT(turn_onehot, $onehot0(turn_gnt[c]))
    `CHR_ASSERT(turn_requested, (turn_gnt[c] & ~turn_req[c]) == '0)
  end

  // ARBITRATION
  // Round robin in one-hot form. The queues after the last grant are kept as
  // a mask, and the first eligible queue is found with a prefix OR, so the
  // grant is only a few gate levels behind the eligible bits.
  logic [NumQueues-1:0] after_d, after_q;  // queues behind the last grant
  logic [NumQueues-1:0] after_eligible;
  logic [NumQueues-1:0] after_seen;
  logic [NumQueues-1:0] any_seen;
  logic after_any;

  assign issue_o = |eligible;
  assign after_eligible = eligible & after_q;
  assign after_seen = prefix_or(after_eligible);
  assign any_seen = prefix_or(eligible);
  assign after_any = after_seen[NumQueues-1];
  assign grant = after_any ? (after_eligible & ~(after_seen << 1)) : (eligible & ~(any_seen << 1));
  assign after_d = issue_o ? ((after_any ? after_seen : any_seen) & ~grant) : after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '1;
    end else begin
      after_q <= after_d;
    end
  end

  always_comb begin
    issue_burst_o = '0;
    issue_client_o = '0;
    for (int unsigned k = 0; k < NumClients; k++) begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        head_pop_o[k][c] = grant[k*NumContexts+c];
        if (grant[k*NumContexts+c]) begin
          issue_burst_o = issue_burst_o | head_i[k][c];
          issue_client_o = issue_client_o | ClientWidth'(k);
        end
      end
    end
  end

  // Per context, so that neither the charge nor the route push waits for
  // the full burst mux
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      issue_ctx_o[c] = 1'b0;
      charge_o[c] = '0;
      for (int unsigned k = 0; k < NumClients; k++) begin
        if (grant[k*NumContexts+c]) begin
          issue_ctx_o[c] = 1'b1;
          charge_o[c].valid = !head_i[k][c].internal;
          charge_o[c].len = head_i[k][c].len;
        end
      end
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(grant_eligible, (grant & ~eligible) == '0)
  `CHR_ASSERT(one_issue, $onehot0(grant))
  `CHR_ASSERT(issue_when_eligible, issue_o |-> (grant != '0))
  for (genvar k = 0; k < NumClients; k++) begin : g_check
    for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
      `CHR_ASSERT(head_in_queue, head_valid_i[k][c] |-> (head_i[k][c].ctx == ctx_t'(c)))
    end
  end

endmodule
