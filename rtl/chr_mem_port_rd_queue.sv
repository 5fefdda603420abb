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

  /* verilator lint_off PINCONNECTEMPTY */  // room is counted here, and the index is not needed

  localparam int unsigned CountWidth = $clog2(Depth + 1);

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

  // CONTEXT QUEUES
  logic [NumContexts-1:0] head_valid;
  logic [NumContexts-1:0] head_pop;
  mem_rd_req_t [NumContexts-1:0] head;
  logic [NumContexts-1:0] offer;

  for (genvar c = 0; c < NumContexts; c++) begin : g_queue
    logic push;
    logic [CountWidth-1:0] count;

    assign push = pipe_valid_q && (pipe_q.ctx == ctx_t'(c));
    assign room_o[c] = (32'(count) + 32'(push)) < Depth;
    assign offer[c] = head_valid[c] && rd_room_i[c];

    chr_fifo #(
        .Width($bits(mem_rd_req_t)),
        .Depth(Depth)
    ) u_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push),
        .push_ready_o(),
        .push_data_i (pipe_q),
        .pop_valid_o (head_valid[c]),
        .pop_ready_i (head_pop[c]),
        .pop_data_o  (head[c]),
        .count_o     (count),
        .full_o      ()
    );

    `CHR_ASSERT(push_has_room, push |-> (32'(count) < Depth))
  end

  // PORT
  // A context is offered only while the port has room for it, and that room
  // falls only when the port takes one of its requests, so an offered request
  // stays offered until it is taken and the arbiter's grant holds it stable.
  logic [NumContexts-1:0] grant;

  chr_rr_arb #(
      .N(NumContexts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (offer),
      .accept_i (rd_req_valid_o && rd_req_ready_i),
      .gnt_o    (grant),
      .gnt_idx_o()
  );

  always_comb begin
    rd_req_o = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      rd_req_o = rd_req_o | ({$bits(mem_rd_req_t){grant[c]}} & head[c]);
    end
  end

  assign rd_req_valid_o = |grant;
  assign head_pop = grant & {NumContexts{rd_req_ready_i}};

  // ASSERTIONS
  `CHR_ASSERT(grant_onehot, $onehot0(grant))
  `CHR_ASSERT(request_stable, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                              (rd_req_o))
  `CHR_ASSERT(request_has_room, rd_req_valid_o |-> rd_room_i[rd_req_o.ctx])

endmodule
