// Round-robin arbiter that moves on only when its grant is accepted.
module chr_rr_arb #(
    parameter  int unsigned N        = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [       N-1:0] req_i,
    input  logic                accept_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o
);

  `include "chr_assert.svh"

  localparam logic [IdxWidth-1:0] LastIdx = IdxWidth'(N - 1);
  localparam int unsigned Slots = 2 ** IdxWidth;

  logic [IdxWidth-1:0] next_d;  // requester with the highest priority
  logic [IdxWidth-1:0] next_q;
  logic hold_d;  // last grant not yet accepted
  logic hold_q;
  logic [IdxWidth-1:0] held_idx_d;
  logic [IdxWidth-1:0] held_idx_q;
  logic [N-1:0] upper_req;
  logic upper_found;
  logic [IdxWidth-1:0] upper_idx;
  logic any_found;
  logic [IdxWidth-1:0] any_idx;
  logic granted;
  logic [IdxWidth-1:0] winner;
  logic [Slots-1:0] req_slots;  // every index value names a bit

  assign req_slots = Slots'(req_i);

  // PRIORITY SEARCH
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      upper_req[i] = req_i[i] && (IdxWidth'(i) >= next_q);
    end
  end

  always_comb begin
    upper_found = 1'b0;
    upper_idx   = '0;
    any_found   = 1'b0;
    any_idx     = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper_req[i]) begin
        upper_found = 1'b1;
        upper_idx   = IdxWidth'(i);
      end
      if (req_i[i]) begin
        any_found = 1'b1;
        any_idx   = IdxWidth'(i);
      end
    end
  end

  // An unaccepted grant stays put while its request does, so the payload
  // behind it is stable.
  always_comb begin
    granted = any_found;
    if (hold_q && req_slots[held_idx_q]) begin
      winner = held_idx_q;
    end else if (upper_found) begin
      winner = upper_idx;
    end else begin
      winner = any_idx;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      gnt_o[i] = granted && (winner == IdxWidth'(i));
    end
  end

  assign gnt_idx_o = winner;

  // POINTER UPDATE
  always_comb begin
    next_d = next_q;
    hold_d = 1'b0;
    held_idx_d = held_idx_q;
    if (granted && accept_i) begin
      next_d = (winner == LastIdx) ? '0 : winner + 1'b1;
    end else if (granted) begin
      hold_d = 1'b1;
      held_idx_d = winner;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q     <= '0;
      hold_q     <= 1'b0;
      held_idx_q <= '0;
    end else begin
      next_q     <= next_d;
      hold_q     <= hold_d;
      held_idx_q <= held_idx_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(grant_onehot, $onehot0(gnt_o))
  `CHR_ASSERT(grant_requested, (gnt_o & ~req_i) == '0)
  `CHR_ASSERT(grant_when_requested, (req_i != '0) |-> (gnt_o != '0))
  `CHR_ASSERT(lone_requester_granted, $onehot(req_i) |-> (gnt_o == req_i))
  `CHR_ASSERT(index_matches_grant, (gnt_o != '0) |-> (32'(gnt_idx_o) < N) && gnt_o[gnt_idx_o])
  `CHR_ASSERT(accept_needs_grant, accept_i |-> (gnt_o != '0))
  `CHR_ASSERT(grant_holds_until_accepted, hold_q && req_slots[held_idx_q] |-> gnt_o[held_idx_q])
  `CHR_ASSERT_KNOWN(request_known, req_i)
  `CHR_ASSERT_KNOWN(accept_known, accept_i)

endmodule
