// Two-stage signed multiply-add for triangle setup, carry-save between the stages.
module chr_setup_mul
  import chr_prefix_pkg::*;
#(
    parameter  int unsigned AWidth = 25,
    parameter  int unsigned BWidth = 25,
    parameter  int unsigned LowWidth = 0,  // low product bits added in the first clock
    localparam int unsigned PWidth = AWidth + BWidth
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic signed [AWidth-1:0] a_i,
    input  logic signed [BWidth-1:0] b_i,
    input  logic        [PWidth-1:0] c_i,    // added to the product
    output logic signed [PWidth-1:0] p_o
);

  // The partial products and the adder tree are written out, because the
  // multipliers and adders that synthesis infers come out as ripple chains.
  localparam int unsigned NumRows = BWidth + 2;  // one row per bit of b, the constant, the addend

  typedef logic [PWidth-1:0] product_t;

  // Sign of every row is handled as an inverted top bit plus a constant, so
  // no row is sign-extended. The last row has negative weight, so it takes
  // the inverted multiplicand and one more unit.
  function automatic product_t correction();
    product_t total;
    total = '0;
    for (int unsigned row = 0; row < BWidth; row++) begin
      total = total - (product_t'(1) << (row + AWidth - 1));
    end
    return total + (product_t'(1) << (BWidth - 1));
  endfunction

  localparam product_t Correction = correction();

  function automatic product_t [NumRows-1:0] partial_rows(
      input logic [AWidth-1:0] a, input logic [BWidth-1:0] b, input product_t c);
    product_t [NumRows-1:0] rows;
    for (int unsigned row = 0; row < BWidth; row++) begin
      logic [AWidth-1:0] term;
      if (row == BWidth - 1) begin
        term = b[row] ? ~a : '1;
      end else begin
        term = b[row] ? a : '0;
      end
      term[AWidth-1] = !term[AWidth-1];
      rows[row] = product_t'(term) << row;
    end
    rows[BWidth]   = Correction;
    rows[BWidth+1] = c;
    return rows;
  endfunction

  // STAGE 1: PARTIAL PRODUCTS IN CARRY-SAVE FORM
  product_t [NumRows-1:0] rows;
  product_t [1:0] saved;

  assign rows = partial_rows(a_i, b_i, c_i);

  chr_setup_csa #(
      .NumRows(NumRows),
      .Width  (PWidth)
  ) u_csa (
      .rows_i (rows),
      .saved_o(saved)
  );

  // STAGE 2: SUM
  logic signed [PWidth-1:0] p_d;
  logic signed [PWidth-1:0] p_q;

  if (LowWidth == 0) begin : g_whole
    product_t [1:0] saved_q;

    assign p_d = PWidth'(prefix_add(prefix_t'(saved_q[0]), prefix_t'(saved_q[1]), 1'b0));

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        saved_q <= saved;
      end
    end

  end else begin : g_split
    // The low bits of the sum are completed in the first clock, so the second
    // only propagates the carry through the upper bits.
    localparam int unsigned HighWidth = PWidth - LowWidth;

    logic [LowWidth:0]         low_d;
    logic [1:0][HighWidth-1:0] saved_q;
    logic [LowWidth-1:0]       low_q;
    logic                      carry_q;

    assign low_d = (LowWidth + 1)'(prefix_add(prefix_t'(saved[0][LowWidth-1:0]),
                                              prefix_t'(saved[1][LowWidth-1:0]), 1'b0));
    assign p_d = {HighWidth'(prefix_add(prefix_t'(saved_q[0]), prefix_t'(saved_q[1]), carry_q)),
                  low_q};

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        saved_q[0] <= saved[0][PWidth-1:LowWidth];
        saved_q[1] <= saved[1][PWidth-1:LowWidth];
        low_q      <= low_d[LowWidth-1:0];
        carry_q    <= low_d[LowWidth];
      end
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      p_q <= p_d;
    end
  end

  assign p_o = p_q;

endmodule
