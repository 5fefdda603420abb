// Issue register, AXI address queue and per-context route queues of one direction of the memory port.
module chr_mem_port_addr
  import chr_pkg::*;
  import chr_mem_port_pkg::*;
#(
    parameter  int unsigned NumClients      = 1,
    parameter  int unsigned RouteDepth      = 64,
    parameter  int unsigned RouteWidth      = 8,
    parameter  int unsigned AddrDepth       = 3,
    localparam int unsigned ClientWidth     = (NumClients > 1) ? $clog2(NumClients) : 1,
    localparam int unsigned RouteCountWidth = $clog2(RouteDepth + 1)
) (
    input  logic                                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                             issue_i,
    input  logic       [NumContexts-1:0]                     issue_ctx_i,
    input  logic       [ClientWidth-1:0]                     issue_client_i,
    input  mem_burst_t                                       issue_burst_i,
    output logic                                             iss_valid_o,
    output logic       [NumContexts-1:0]                     iss_ctx_o,
    output logic       [ClientWidth-1:0]                     iss_client_o,
    output mem_burst_t                                       iss_burst_o,
    output logic                                             axi_ready_o,    // room for a burst
    output logic       [NumContexts-1:0]                     route_ready_o,
    input  logic       [ RouteWidth-1:0]                     route_data_i,   // of the iss_ burst
    output logic       [NumContexts-1:0]                     route_valid_o,
    input  logic       [NumContexts-1:0]                     route_pop_i,
    output logic       [NumContexts-1:0][ RouteWidth-1:0]    route_head_o,
    output logic                                             a_valid_o,
    input  logic                                             a_ready_i,
    output ctx_t                                             a_id_o,
    output addr_t                                            a_addr_o,
    output logic       [                7:0]                 a_len_o
);

  `include "chr_assert.svh"

  /* verilator lint_off PINCONNECTEMPTY */  // unused status outputs of the queues are left open

  // ISSUE REGISTER
  // The chosen burst is registered before it enters the address and route
  // queues, which are therefore asked for room for it and for the one in
  // flight.
  logic iss_valid_q;
  logic [NumContexts-1:0] iss_ctx_q;
  logic [ClientWidth-1:0] iss_client_q;
  mem_burst_t iss_burst_q;
  logic [$clog2(AddrDepth+1)-1:0] addr_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q <= 1'b0;
      iss_ctx_q <= '0;
    end else begin
      iss_valid_q <= issue_i;
      iss_ctx_q <= issue_ctx_i;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      iss_client_q <= issue_client_i;
      iss_burst_q <= issue_burst_i;
    end
  end

  assign iss_valid_o = iss_valid_q;
  assign iss_ctx_o = iss_ctx_q;
  assign iss_client_o = iss_client_q;
  assign iss_burst_o = iss_burst_q;
  // The registered burst is counted even when it is answered inside the
  // port, which keeps its internal bit out of the arbitration path.
  assign axi_ready_o = 32'(addr_count) + 32'(iss_valid_q) < AddrDepth;

  // ROUTE QUEUES
  // Each issued burst leaves its route in its context's queue, to steer its
  // beats or response back to the client.
  logic [NumContexts-1:0][RouteCountWidth-1:0] route_count;

  for (genvar c = 0; c < NumContexts; c++) begin : g_route
    assign route_ready_o[c] = 32'(route_count[c]) + 32'(iss_ctx_q[c]) < RouteDepth;

    chr_fifo #(
        .Width (RouteWidth),
        .Depth (RouteDepth),
        .UseRam(1'b1)
    ) u_route_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(iss_ctx_q[c]),
        .push_ready_o(),
        .push_data_i (route_data_i),
        .pop_valid_o (route_valid_o[c]),
        .pop_ready_i (route_pop_i[c]),
        .pop_data_o  (route_head_o[c]),
        .count_o     (route_count[c]),
        .full_o      ()
    );
  end

  `CHR_ASSERT(route_push_has_room, iss_valid_q |-> (32'(route_count[iss_burst_q.ctx]) < RouteDepth))

  // ADDRESS QUEUE
  axi_addr_t head;

  chr_fifo #(
      .Width($bits(axi_addr_t)),
      .Depth(AddrDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(iss_valid_q && !iss_burst_q.internal),
      .push_ready_o(),
      .push_data_i (axi_addr_t'{id: iss_burst_q.ctx, addr: iss_burst_q.addr, len: iss_burst_q.len}),
      .pop_valid_o (a_valid_o),
      .pop_ready_i (a_ready_i),
      .pop_data_o  (head),
      .count_o     (addr_count),
      .full_o      ()
  );

  assign a_id_o   = head.id;
  assign a_addr_o = head.addr;
  assign a_len_o  = 8'(head.len);

endmodule
