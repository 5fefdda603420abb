// Types and helpers private to the texture filter.
package chr_tex_filter_pkg;

  import chr_pkg::*;
  import chr_tex_pkg::*;

  // Every unit reads only some of the constants.
  /* verilator lint_off UNUSEDPARAM */

  // UNORM CHANNELS AT FILTER PRECISION
  // Red also carries the depth of D24S8, green and blue the linear sRGB values.
  localparam int unsigned RedBits = 24;
  localparam int unsigned GreenBits = 12;
  localparam int unsigned BlueBits = 12;
  localparam int unsigned AlphaBits = 8;

  // FP16 TERMS
  // A texel's value in units of 2^-24 is mant << shift. The products with the
  // weights (2^24 for one) are summed exactly. A step's sum stays below 2^64
  // and a quad's below 2^64 times the probe count.
  localparam int unsigned HalfMantBits = 11;
  localparam int unsigned HalfShiftBits = 5;
  localparam int unsigned WeightBits = 25;  // level, column and row weights, up to 2^24
  localparam int unsigned PairWeightBits = 17;  // column and row weights, up to 2^16
  localparam int unsigned ProductBits = HalfMantBits + WeightBits - 1;
  localparam int unsigned TermBits = ProductBits + 30 + 1;  // shifted, signed
  localparam int unsigned AccWidth = 65 + MaxProbeLog;
  localparam int unsigned MagWidth = AccWidth - 1;
  localparam int unsigned MagIdxWidth = $clog2(MagWidth);
  localparam int unsigned SumPartBits = (AccWidth + 2) / 3;  // a third of a split sum
  localparam int unsigned SumWidth = 3 * SumPartBits;

  localparam logic [15:0] HalfNan = 16'h7E00;
  localparam logic [15:0] HalfPosInf = 16'h7C00;
  localparam logic [15:0] HalfNegInf = 16'hFC00;

  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [AlphaBits-1:0] a;
    logic [BlueBits-1:0]  b;
    logic [GreenBits-1:0] g;
    logic [RedBits-1:0]   r;
  } unorm_texel_t;

  typedef struct packed {
    logic                     sign;
    logic [HalfShiftBits-1:0] shift;
    logic [HalfMantBits-1:0]  mant;   // zero for NaN and infinities
  } half_term_t;

  // Sum in three parts. Part k weighs 2^(SumPartBits k) and has a pending carry of 0 to
  // 3 into it.
  typedef struct packed {
    logic [2:0][1:0]             carry;
    logic [2:0][SumPartBits-1:0] part;
  } split_sum_t;

  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } half_flags_t;

  // FP16 result that the texels' special values decide.
  typedef enum logic [1:0] {
    SPECIAL_NONE    = 2'd0,
    SPECIAL_NAN     = 2'd1,
    SPECIAL_POS_INF = 2'd2,
    SPECIAL_NEG_INF = 2'd3
  } special_e;

  // Level, column and row weights of texel 4p+k, k = 0 (x0, y0), 1 (x1, y0),
  // 2 (x0, y1), 3 (x1, y1).
  function automatic logic [8:0] column_weight(input logic [7:0] fu, input int unsigned k);
    return (k % 2 == 1) ? {1'b0, fu} : 9'd256 - {1'b0, fu};
  endfunction

  // Each part adds its own pending carries, and its carry out is held for the part above.
  // The top part wraps.
  function automatic split_sum_t split_add(input split_sum_t a, input split_sum_t b);
    split_sum_t sum;
    logic [1:0][1:0] carry_out;
    for (int k = 0; k < 2; k++) begin
      logic [SumPartBits+1:0] total;
      total = (SumPartBits + 2)'(a.part[k]) + (SumPartBits + 2)'(b.part[k]) +
          (SumPartBits + 2)'(a.carry[k]) + (SumPartBits + 2)'(b.carry[k]);
      sum.part[k] = total[SumPartBits-1:0];
      carry_out[k] = total[SumPartBits+1:SumPartBits];
    end
    sum.part[2] = a.part[2] + b.part[2] + SumPartBits'(a.carry[2]) + SumPartBits'(b.carry[2]);
    sum.carry = {carry_out, 2'd0};
    return sum;
  endfunction

  function automatic logic [8:0] row_weight(input logic [7:0] fv, input int unsigned k);
    return (k / 2 == 1) ? {1'b0, fv} : 9'd256 - {1'b0, fv};
  endfunction

endpackage
