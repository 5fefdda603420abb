// Plane constant of triangle setup, a0 minus the slopes times vertex 0, over four clocks.
module chr_setup_const
  import chr_prefix_pkg::*;
#(
    parameter  int unsigned SlopeWidth   = 40,
    parameter  int unsigned CoordWidth   = 25,
    parameter  int unsigned ValueWidth   = 24,
    parameter  int unsigned ValueShift   = 16,  // a0 fraction bits in the constant
    parameter  int unsigned ConstWidth   = 68,
    localparam int unsigned SectionWidth = 24,
    localparam int unsigned TotalWidth   = 3 * SectionWidth
) (
    input  logic                                 clk_i,
    input  logic                                 en_i,
    input  logic signed [     1:0][SlopeWidth-1:0] slope_i,  // x then y
    input  logic signed [CoordWidth-1:0]           x0_i,
    input  logic signed [CoordWidth-1:0]           y0_i,
    input  logic        [ValueWidth-1:0]           a0_i,
    output logic signed [ConstWidth-1:0]           const_o
);

  // The constant is a0 * 2^16 - ((x slope * x0 + y slope * y0) >>> 4). With
  // S the sum of products, it equals ~((S - a0 * 2^20 - 16) >>> 4), so both
  // products, the a0 term and the offset go into one carry-save tree and the
  // wide add is split into three 24-bit sections over the next clocks.
  localparam int unsigned DropBits = 4;
  localparam int unsigned NumRows = 2 * CoordWidth + 2;

  typedef logic [TotalWidth-1:0] row_t;

  // Each row's sign is an inverted top bit plus a constant, as in the
  // setup multiplier. The last row of each product has negative weight.
  function automatic row_t offset();
    row_t total;
    total = '0;
    for (int unsigned product = 0; product < 2; product++) begin
      for (int unsigned row = 0; row < CoordWidth; row++) begin
        total = total - (row_t'(1) << (row + SlopeWidth - 1));
      end
      total = total + (row_t'(1) << (CoordWidth - 1));
    end
    return total + row_t'(1) - (row_t'(1) << DropBits);
  endfunction

  localparam row_t Offset = offset();

  function automatic row_t [NumRows-1:0] partial_rows(
      input logic [1:0][SlopeWidth-1:0] slope, input logic [1:0][CoordWidth-1:0] coord,
      input logic [ValueWidth-1:0] value);
    row_t [NumRows-1:0] rows;
    for (int unsigned product = 0; product < 2; product++) begin
      for (int unsigned row = 0; row < CoordWidth; row++) begin
        logic [SlopeWidth-1:0] term;
        if (row == CoordWidth - 1) begin
          term = coord[product][row] ? ~slope[product] : '1;
        end else begin
          term = coord[product][row] ? slope[product] : '0;
        end
        term[SlopeWidth-1] = !term[SlopeWidth-1];
        rows[product*CoordWidth+row] = row_t'(term) << row;
      end
    end
    rows[2*CoordWidth]   = ~(row_t'(value) << (ValueShift + DropBits));
    rows[2*CoordWidth+1] = Offset;
    return rows;
  endfunction

  // STAGE 1: CARRY-SAVE TREE
  row_t [NumRows-1:0] rows;
  row_t [1:0] saved;
  row_t [1:0] saved_q;

  assign rows = partial_rows(slope_i, {y0_i, x0_i}, a0_i);

  chr_setup_csa #(
      .NumRows(NumRows),
      .Width  (TotalWidth)
  ) u_csa (
      .rows_i (rows),
      .saved_o(saved)
  );

  // STAGES 2 TO 4: ONE SECTION A CLOCK
  localparam int unsigned LowKept = SectionWidth - DropBits;

  logic [SectionWidth:0] low_sum;
  logic [SectionWidth:0] mid_sum;
  logic [SectionWidth-1:0] high_sum;  // its carry is past the constant
  logic [1:0][2*SectionWidth-1:0] upper_q;  // both rows above the low section
  logic [1:0][SectionWidth-1:0] top_q;
  logic [LowKept-1:0] low_q;
  logic [LowKept-1:0] low2_q;
  logic [SectionWidth-1:0] mid_q;
  logic low_carry_q;
  logic mid_carry_q;
  logic signed [ConstWidth-1:0] const_q;

  assign low_sum = (SectionWidth + 1)'(prefix_add(prefix_t'(saved_q[0][SectionWidth-1:0]),
                                                  prefix_t'(saved_q[1][SectionWidth-1:0]), 1'b0));
  assign mid_sum = (SectionWidth + 1)'(prefix_add(prefix_t'(upper_q[0][SectionWidth-1:0]),
                                                  prefix_t'(upper_q[1][SectionWidth-1:0]),
                                                  low_carry_q));
  assign high_sum = SectionWidth'(prefix_add(prefix_t'(top_q[0]), prefix_t'(top_q[1]),
                                             mid_carry_q));

  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      saved_q     <= saved;
      low_q       <= low_sum[SectionWidth-1:DropBits];
      low_carry_q <= low_sum[SectionWidth];
      upper_q[0]  <= saved_q[0][TotalWidth-1:SectionWidth];
      upper_q[1]  <= saved_q[1][TotalWidth-1:SectionWidth];
      low2_q      <= low_q;
      mid_q       <= mid_sum[SectionWidth-1:0];
      mid_carry_q <= mid_sum[SectionWidth];
      top_q[0]    <= upper_q[0][2*SectionWidth-1:SectionWidth];
      top_q[1]    <= upper_q[1][2*SectionWidth-1:SectionWidth];
      const_q     <= ~ConstWidth'({high_sum, mid_q, low2_q});
    end
  end

  assign const_o = const_q;

  if (TotalWidth - DropBits < ConstWidth) begin : g_width_check
    $error("chr_setup_const: the sections must cover the constant");
  end

endmodule
