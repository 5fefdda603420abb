// Response buffers of the memory-port clients of one direction, and its response fault.
module chr_mem_port_rsp
  import chr_pkg::*;
#(
    parameter  int unsigned  NumClients  = 1,
    parameter  int unsigned  Width       = 8,
    parameter  int unsigned  Depth       = 2,
    parameter  int unsigned  DeepClient  = 0,      // client whose buffer holds DeepDepth
    parameter  int unsigned  DeepDepth   = Depth,
    parameter  bit           UseRam      = 1'b0,
    parameter  fault_cause_e Cause       = FAULT_AXI_READ,
    localparam int unsigned  ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 push_valid_i,
    input  logic       [ClientWidth-1:0]         push_client_i,
    input  logic       [      Width-1:0]         push_data_i,
    output logic       [ NumClients-1:0]         push_ready_o,
    output logic       [ NumClients-1:0]         rsp_valid_o,
    input  logic       [ NumClients-1:0]         rsp_ready_i,
    output logic       [ NumClients-1:0][Width-1:0] rsp_o,
    input  logic                                 fault_valid_i,
    input  ctx_t                                 fault_ctx_i,
    input  addr_t                                fault_addr_i,
    output fault_evt_t                           fault_o
);

  /* verilator lint_off PINCONNECTEMPTY */  // unused status outputs of the queues are left open

  // CLIENT BUFFERS
  for (genvar k = 0; k < NumClients; k++) begin : g_client
    chr_fifo #(
        .Width (Width),
        .Depth ((k == DeepClient) ? DeepDepth : Depth),
        .UseRam(UseRam)
    ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid_i && (push_client_i == ClientWidth'(k))),
        .push_ready_o(push_ready_o[k]),
        .push_data_i (push_data_i),
        .pop_valid_o (rsp_valid_o[k]),
        .pop_ready_i (rsp_ready_i[k]),
        .pop_data_o  (rsp_o[k]),
        .count_o     (),
        .full_o      ()
    );
  end

  // RESPONSE FAULT
  fault_evt_t fault_d, fault_q;

  always_comb begin
    fault_d = '0;
    if (fault_valid_i) begin
      fault_d.valid = 1'b1;
      fault_d.ctx   = fault_ctx_i;
      fault_d.cause = Cause;
      fault_d.addr  = fault_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= fault_d;
    end
  end

  assign fault_o = fault_q;

endmodule
