// Two-stage signed multiplier for triangle setup, split on the second operand.
module chr_setup_mul #(
    parameter  int unsigned AWidth  = 25,
    parameter  int unsigned BWidth  = 25,
    localparam int unsigned PWidth  = AWidth + BWidth,
    localparam int unsigned LoWidth = (BWidth + 1) / 2,
    localparam int unsigned HiWidth = BWidth - LoWidth
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic signed [AWidth-1:0] a_i,
    input  logic signed [BWidth-1:0] b_i,
    output logic signed [PWidth-1:0] p_o
);

  logic signed [AWidth+LoWidth:0] lo_d;  // a times the unsigned low half
  logic signed [AWidth+LoWidth:0] lo_q;
  logic signed [AWidth+HiWidth-1:0] hi_d;  // a times the signed high half
  logic signed [AWidth+HiWidth-1:0] hi_q;
  logic signed [PWidth-1:0] p_d;
  logic signed [PWidth-1:0] p_q;

  // PARTIAL PRODUCTS
  assign lo_d = a_i * $signed({1'b0, b_i[LoWidth-1:0]});
  assign hi_d = a_i * $signed(b_i[BWidth-1:LoWidth]);

  // SUM
  assign p_d  = (PWidth'(hi_q) <<< LoWidth) + PWidth'(lo_q);

  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      lo_q <= lo_d;
      hi_q <= hi_d;
      p_q  <= p_d;
    end
  end

  assign p_o = p_q;

endmodule
