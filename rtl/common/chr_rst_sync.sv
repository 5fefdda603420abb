// Reset synchronizer: asynchronous assertion, release two clocks after rst_ni.
module chr_rst_sync (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  `include "chr_assert.svh"

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_d;
  logic [Stages-1:0] sync_q;

  assign sync_d = {sync_q[Stages-2:0], 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= sync_d;
    end
  end

  assign rst_no = sync_q[Stages-1];

  // ASSERTIONS
  `CHR_ASSERT(release_is_final, rst_no |=> rst_no)
  // A release that lands on a clock edge may be sampled one edge early, so allow one more.
  `CHR_ASSERT(release_in_time, !rst_no |-> ##[1:Stages+1] rst_no)

endmodule
