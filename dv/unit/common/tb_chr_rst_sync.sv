// Unit test of chr_rst_sync with reset pulses at random times.
module tb_chr_rst_sync;

  localparam int Pulses = 300;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic rst_no;
  int   errors = 0;
  int   checks = 0;
  int   edges_released = 0;

  always #5 clk_i = !clk_i;

  chr_rst_sync u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  // Clock edges seen with rst_ni high since it last fell
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_released <= 0;
    end else if (edges_released < 1000) begin
      edges_released <= edges_released + 1;
    end
  end

  always @(negedge clk_i) begin
    checks++;
    if (rst_no !== (edges_released >= 2)) begin
      $error("output %b after %0d released edges", rst_no, edges_released);
      errors++;
    end
  end

  always @(negedge rst_ni) begin
    #1;
    checks++;
    if (rst_no !== 1'b0) begin
      $error("output not asserted at once");
      errors++;
    end
  end

  initial begin
    for (int pulse = 0; pulse < Pulses; pulse++) begin
      // Edges fall between clock edges, never on them
      #($urandom_range(60, 1) * 10 + $urandom_range(4, 1));
      rst_ni = 1'b1;
      #($urandom_range(8, 0) * 10 + $urandom_range(4, 1));
      rst_ni = 1'b0;
    end
    #100;
    $display("tb_chr_rst_sync: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_rst_sync: FAIL");
    end
    $display("tb_chr_rst_sync: PASS");
    $finish;
  end

endmodule
