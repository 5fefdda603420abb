// Read request queues of a memory-port client, one per context, each presented only while the port has room for it.
module chr_mem_port_rd_queue
  import chr_pkg::*;
#(
    parameter int unsigned Depth = 3
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         push_valid_i,
    input  mem_rd_req_t                  push_i,
    output logic       [NumContexts-1:0] room_o,         // a request of the context can be pushed
    output logic                         rd_req_valid_o,
    input  logic                         rd_req_ready_i,
    output mem_rd_req_t                  rd_req_o,
    input  logic       [NumContexts-1:0] rd_room_i
);

  `include "chr_assert.svh"

  /* verilator lint_off PINCONNECTEMPTY */  // the grant index is not needed

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  function automatic logic [PtrWidth-1:0] next_ptr(input logic [PtrWidth-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  // PUSH REGISTER
  // The request is registered before its queue, which keeps the client's
  // choice out of the queue's write enables. Room is counted with it.
  logic pipe_valid_q;
  mem_rd_req_t pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= 1'b0;
    end else begin
      pipe_valid_q <= push_valid_i;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    pipe_q <= push_i;
  end

  // PRESENTED REQUEST
  // The request at the port is a register copy of one context's head, so the
  // port's accept decision starts from flops. Only the port's room gates it.
  logic [NumContexts-1:0] sel_d, sel_q;  // context presented, one-hot
  mem_rd_req_t out_d, out_q;
  logic take;
  logic hold;

  assign rd_req_valid_o = |(sel_q & rd_room_i);
  assign rd_req_o = out_q;
  assign take = rd_req_valid_o && rd_req_ready_i;
  assign hold = rd_req_valid_o && !rd_req_ready_i;

  // CONTEXT QUEUES
  logic [NumContexts-1:0] pop;
  logic [NumContexts-1:0] next_valid;  // a head is there in the next clock
  mem_rd_req_t [NumContexts-1:0] next_head;

  for (genvar c = 0; c < NumContexts; c++) begin : g_queue
    logic push;
    logic [CountWidth-1:0] count_d, count_q;
    logic [PtrWidth-1:0] read_d, read_q;
    logic [PtrWidth-1:0] write_d, write_q;
    mem_rd_req_t [Depth-1:0] entry_q;
    mem_rd_req_t [(1 << PtrWidth)-1:0] entry_read;  // padded to a power of two

    assign push = pipe_valid_q && (pipe_q.ctx == ctx_t'(c));
    assign pop[c] = take && sel_q[c];
    assign room_o[c] = (32'(count_q) + 32'(push)) < Depth;

    assign entry_read = $bits(entry_read)'(entry_q);
    assign count_d = count_q + CountWidth'(push) - CountWidth'(pop[c]);
    assign read_d = pop[c] ? next_ptr(read_q) : read_q;
    assign write_d = push ? next_ptr(write_q) : write_q;

    // The entry behind the head is read for both outcomes of the pop, which
    // then only selects.
    assign next_valid[c] = (count_q > CountWidth'(pop[c])) || push;
    always_comb begin
      mem_rd_req_t kept;
      mem_rd_req_t popped;
      kept = (count_q != '0) ? entry_read[read_q] : pipe_q;
      popped = (count_q > CountWidth'(1)) ? entry_read[next_ptr(read_q)] : pipe_q;
      next_head[c] = pop[c] ? popped : kept;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        read_q  <= '0;
        write_q <= '0;
      end else begin
        count_q <= count_d;
        read_q  <= read_d;
        write_q <= write_d;
      end
    end

    // Payload is not reset
    always_ff @(posedge clk_i) begin
      if (push) begin
        entry_q[write_q] <= pipe_q;
      end
    end

    `CHR_ASSERT(push_has_room, push |-> (32'(count_q) < Depth))
    `CHR_ASSERT(presented_is_head,
                sel_q[c] |-> (count_q != '0) && (out_q == entry_read[read_q]))
  end

  // NEXT PRESENTED REQUEST
  // A request that is offered and not taken stays. Otherwise the next one is
  // chosen among the contexts whose room holds in the next clock. Room falls
  // only when the port takes a request of the context, so the context taken
  // now is chosen on the chance that its room stays, and is offered only if
  // it does. A context without room is presented while no other has work.
  logic [NumContexts-1:0] roomy;
  logic [NumContexts-1:0] candidates;
  logic [NumContexts-1:0] grant;

  assign roomy = next_valid & (rd_room_i | pop);
  assign candidates = hold ? '0 : ((roomy != '0) ? roomy : next_valid);

  chr_rr_arb #(
      .N(NumContexts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .accept_i (candidates != '0),
      .gnt_o    (grant),
      .gnt_idx_o()
  );

  always_comb begin
    sel_d = hold ? sel_q : grant;
    out_d = out_q;
    if (!hold) begin
      out_d = '0;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        out_d = out_d | ({$bits(mem_rd_req_t){grant[c]}} & next_head[c]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= '0;
    end else begin
      sel_q <= sel_d;
    end
  end

  // Payload is qualified by the select and not reset
  always_ff @(posedge clk_i) begin
    out_q <= out_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(select_onehot, $onehot0(sel_q))
  `CHR_ASSERT(select_matches_request, (sel_q != '0) |-> sel_q[out_q.ctx])
  `CHR_ASSERT(request_stable, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                              (rd_req_o))
  `CHR_ASSERT(request_has_room, rd_req_valid_o |-> rd_room_i[rd_req_o.ctx])

endmodule
