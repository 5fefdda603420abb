// Formats, precisions and FP16 arithmetic of the color blender.
package chr_rop_pkg;

  import chr_pkg::*;
  import chr_prefix_pkg::*;

  // These helpers read a few fields of wide arguments.
  /* verilator lint_off UNUSEDSIGNAL */

  // UNORM CHANNELS
  localparam int unsigned MaxPrecision = 12;

  typedef logic [MaxPrecision-1:0] unorm_t;  // a channel at its blend precision, right-aligned

  typedef struct packed {
    logic             present;
    logic             srgb;
    logic [3:0]       precision;  // blend precision B: 8, 10 or 12
    logic [3:0]       bits;       // stored width n
    logic [4:0]       offset;     // lowest stored bit in the 32-bit field
  } channel_fmt_t;

  // Stored fields of each render-target format
  function automatic channel_fmt_t channel_fmt(input format_e fmt, input int unsigned channel);
    channel_fmt_t info;
    info = '{present: 1'b1, srgb: 1'b0, precision: 4'd8, bits: 4'd8, offset: 5'(8 * channel)};
    case (fmt)
      FMT_SRGB8_A8: begin
        info.srgb = (channel != 3);
        info.precision = (channel != 3) ? 4'd12 : 4'd8;
      end
      FMT_RGB565: begin
        case (channel)
          0:       info = '{present: 1'b1, srgb: 1'b0, precision: 4'd8, bits: 4'd5, offset: 5'd11};
          1:       info = '{present: 1'b1, srgb: 1'b0, precision: 4'd8, bits: 4'd6, offset: 5'd5};
          2:       info = '{present: 1'b1, srgb: 1'b0, precision: 4'd8, bits: 4'd5, offset: 5'd0};
          default: info.present = 1'b0;
        endcase
      end
      FMT_RGBA4: begin
        info.bits = 4'd4;
        info.offset = 5'(12 - 4 * channel);
      end
      FMT_RGB10A2: begin
        info.precision = 4'd10;
        info.bits = (channel == 3) ? 4'd2 : 4'd10;
        info.offset = 5'(10 * channel);
      end
      FMT_R8:  info.present = (channel == 0);
      FMT_RG8: info.present = (channel < 2);
      default: ;
    endcase
    return info;
  endfunction

  function automatic unorm_t unorm_ones(input int unsigned precision);
    return unorm_t'((13'd1 << precision) - 13'd1);
  endfunction

  // (c * (2^B - 1) + 2^15) >> 16
  function automatic unorm_t unorm_from16(input logic [15:0] code,
                                          input int unsigned precision);
    logic [28:0] scaled;
    scaled = (29'(code) << precision) - 29'(code) + 29'h8000;
    return unorm_t'(scaled >> 16);
  endfunction

  // Dither matrix, indexed by {y & 3, x & 3}
  function automatic logic [3:0] dither_rank(input logic [1:0] y, input logic [1:0] x);
    logic [15:0][3:0] matrix;
    matrix = {4'd5, 4'd13, 4'd7, 4'd15, 4'd9, 4'd1, 4'd11, 4'd3,
              4'd6, 4'd14, 4'd4, 4'd12, 4'd10, 4'd2, 4'd8, 4'd0};
    return matrix[{y, x}];
  endfunction

  // FP16
  localparam int unsigned SamplesPerWideWord = 8;  // RGBA16F: two pixels of 64-bit samples

  typedef logic [15:0] half_t;

  localparam half_t HalfOne = 16'h3C00;
  localparam half_t HalfNan = 16'h7E00;
  localparam half_t HalfInf = 16'h7C00;

  // The sums of the FP16 datapath go through the prefix adder, because the adders that
  // synthesis infers come out as ripple chains. Callers truncate the result to their width.
  function automatic logic [15:0] half_field_add(input logic [15:0] a, input logic [15:0] b,
                                                 input logic carry_in);
    return 16'(prefix_add(prefix_t'(a), prefix_t'(b), carry_in));
  endfunction

  function automatic logic [15:0] half_field_sub(input logic [15:0] a, input logic [15:0] b);
    return half_field_add(a, ~b, 1'b1);
  endfunction

  // Aligned sum of two FP16 values, before normalization and rounding.
  typedef struct packed {
    logic        fixed;        // result known: a NaN, an infinity, a zero or an exact operand
    half_t       fixed_value;
    logic        sign;
    logic [4:0]  exponent;     // biased exponent of the larger operand
    logic [14:0] sum;          // leading one of the larger operand at bit 13, sticky in bit 0
  } half_sum_t;

  // Product of two FP16 values, before rounding.
  typedef struct packed {
    logic               fixed;
    half_t              fixed_value;
    logic               sign;
    logic signed [7:0]  exponent;  // biased, of a product in [1, 2)
    logic [21:0]        product;   // significand product, leading one at bit 21 or 20
  } half_prod_t;

  function automatic logic half_is_nan(input half_t value);
    return (value[14:10] == 5'h1F) && (value[9:0] != '0);
  endfunction

  function automatic logic half_is_inf(input half_t value);
    return (value[14:10] == 5'h1F) && (value[9:0] == '0);
  endfunction

  // Denormal operands are taken as zero of their sign.
  function automatic half_t half_flush(input half_t value);
    return (value[14:10] == '0) ? {value[15], 15'd0} : value;
  endfunction

  function automatic half_t half_negate(input half_t value);
    return {~value[15], value[14:0]};
  endfunction

  // Rounds 1.f * 2^(exponent - 15), with 11 significand bits, guard and sticky, to nearest
  // even, then flushes tiny results and overflows to infinity. The carry out of the rounding
  // only moves the exponent up by one, so both range checks are made on the unrounded exponent
  // beside the increment. A carry leaves a zero fraction, as rounded[9:0] is then zero.
  function automatic half_t half_round(input logic sign, input logic signed [7:0] exponent,
                                       input logic [10:0] significand, input logic guard,
                                       input logic sticky);
    logic        round_up;
    logic        carry;
    logic [10:0] rounded;
    logic signed [7:0] exponent_up;
    logic        overflow;
    logic        underflow;
    round_up = guard && (sticky || significand[0]);
    rounded = 11'(half_field_add(16'(significand), 16'(round_up), 1'b0));
    carry = round_up && (significand == '1);
    exponent_up = 8'(half_field_add(16'(exponent), 16'd1, 1'b0));
    overflow = carry ? (exponent >= 8'sd30) : (exponent >= 8'sd31);
    underflow = carry ? (exponent <= -8'sd1) : (exponent <= 8'sd0);
    if (overflow) begin
      return {sign, HalfInf[14:0]};
    end
    if (underflow) begin
      return {sign, 15'd0};
    end
    return {sign, carry ? exponent_up[4:0] : exponent[4:0], rounded[9:0]};
  endfunction

  // Nearest FP16 value of k/255. Its binary fraction repeats k every 8 bits, so it is never
  // a tie and the guard bit alone rounds.
  function automatic half_t half_from_unorm8(input logic [7:0] code);
    logic [31:0] pattern;
    logic [31:0] normal;
    logic [ 2:0] lead;
    logic [11:0] rounded;
    logic [ 4:0] exponent;
    if (code == 8'd0) begin
      return 16'h0000;
    end
    if (code == 8'hFF) begin
      return HalfOne;
    end
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
      if (code[bit_index]) begin
        lead = 3'(bit_index);
      end
    end
    pattern = {code, code, code, code};
    normal = pattern << (3'd7 - lead);
    rounded = 12'(normal[31:21]) + 12'(normal[20]);
    exponent = 5'(lead) + 5'd7 + 5'(rounded[11]);
    return {1'b0, exponent, rounded[11] ? rounded[10:1] : rounded[9:0]};
  endfunction

  // Significand of a flushed operand aligned to an exponent larger by distance, with the
  // bits shifted out kept as sticky in bit 0
  function automatic logic [14:0] half_align(input logic [9:0] fraction,
                                             input logic [4:0] distance);
    logic [30:0] shifted;
    logic [14:0] aligned;
    shifted = {1'b1, fraction, 20'd0} >> distance;
    aligned = {1'b0, shifted[30:17]};
    aligned[0] = aligned[0] | (shifted[16:0] != '0);
    return aligned;
  endfunction

  // First half of an addition of flushed operands: special cases, alignment and the sum.
  // Each operand is aligned to the other and both sums are formed, so the exponent compare
  // only picks a result and never steers a shifter. Equal exponents take a path without a
  // shift that subtracts both ways.
  function automatic half_sum_t half_add_align(input half_t a, input half_t b);
    half_sum_t   result;
    logic        a_zero;
    logic        b_zero;
    logic        swap;
    logic        subtract;
    logic [5:0]  a_over_b;  // exponent difference, borrow in bit 5
    logic [5:0]  b_over_a;
    logic [14:0] a_wide;
    logic [14:0] b_wide;
    logic [14:0] a_aligned;
    logic [14:0] b_aligned;
    logic [14:0] a_larger_sum;
    logic [14:0] b_larger_sum;
    logic [14:0] a_minus_b;
    logic [14:0] b_minus_a;
    half_t       larger;
    result = '0;
    a_zero = (a[14:10] == '0);
    b_zero = (b[14:10] == '0);
    subtract = (a[15] != b[15]);
    a_over_b = 6'(half_field_sub(16'(a[14:10]), 16'(b[14:10])));
    b_over_a = 6'(half_field_sub(16'(b[14:10]), 16'(a[14:10])));
    swap = a_over_b[5];
    larger = swap ? b : a;
    a_wide = {2'b01, a[9:0], 3'd0};
    b_wide = {2'b01, b[9:0], 3'd0};
    a_aligned = half_align(a[9:0], b_over_a[4:0]);
    b_aligned = half_align(b[9:0], a_over_b[4:0]);
    a_larger_sum = 15'(half_field_add(16'(a_wide), subtract ? ~16'(b_aligned) : 16'(b_aligned),
                                      subtract));
    b_larger_sum = 15'(half_field_add(16'(b_wide), subtract ? ~16'(a_aligned) : 16'(a_aligned),
                                      subtract));
    a_minus_b = 15'(half_field_sub(16'({a[9:0], 3'd0}), 16'({b[9:0], 3'd0})));
    b_minus_a = 15'(half_field_sub(16'({b[9:0], 3'd0}), 16'({a[9:0], 3'd0})));
    result.exponent = larger[14:10];
    if (a[14:10] != b[14:10]) begin
      result.sign = larger[15];
      result.sum = swap ? b_larger_sum : a_larger_sum;
    end else if (!subtract) begin
      result.sign = a[15];
      result.sum = 15'(half_field_add(16'(a_wide), 16'(b_wide), 1'b0));
    end else if (b_minus_a[14]) begin
      result.sign = a[15];
      result.sum = a_minus_b;
    end else begin
      result.sign = b[15];
      result.sum = b_minus_a;
    end
    if (half_is_nan(a) || half_is_nan(b) || (half_is_inf(a) && half_is_inf(b) && subtract))
    begin
      result.fixed = 1'b1;
      result.fixed_value = HalfNan;
    end else if (half_is_inf(larger)) begin
      result.fixed = 1'b1;
      result.fixed_value = larger;
    end else if (a_zero && b_zero) begin
      result.fixed = 1'b1;
      result.fixed_value = {a[15] && b[15], 15'd0};
    end else if (a_zero || b_zero) begin
      result.fixed = 1'b1;
      result.fixed_value = a_zero ? b : a;
    end
    return result;
  endfunction

  // Second half of an addition: normalization and rounding. Exact cancellation gives +0.
  function automatic half_t half_add_round(input half_sum_t value);
    logic [3:0] zeros;  // above the leading one
    logic [14:0] normal;
    logic [7:0] exponent_up;
    logic signed [7:0] exponent;
    if (value.fixed) begin
      return value.fixed_value;
    end
    if (value.sum == '0) begin
      return 16'h0000;
    end
    zeros = '0;
    for (int unsigned bit_index = 0; bit_index < 15; bit_index++) begin
      if (value.sum[bit_index]) begin
        zeros = 4'(14 - bit_index);
      end
    end
    normal = value.sum << zeros;
    exponent_up = 8'(half_field_add(16'(value.exponent), 16'd1, 1'b0));
    exponent = $signed(8'(half_field_sub(16'(exponent_up), 16'(zeros))));
    return half_round(value.sign, exponent, normal[14:4], normal[3], normal[2:0] != '0);
  endfunction

  // Three rows to two, the carries one bit up
  function automatic logic [1:0][21:0] half_compress(input logic [21:0] a, input logic [21:0] b,
                                                     input logic [21:0] c);
    prefix_t [1:0] pair;
    pair = carry_save(prefix_t'(a), prefix_t'(b), prefix_t'(c));
    return {22'(pair[1]), 22'(pair[0])};
  endfunction

  // Product of two significands with their leading ones. The eleven rows are reduced to two in
  // five levels of carry-save adders and summed by the prefix adder, because the multiplier
  // that synthesis infers ends in a ripple chain.
  function automatic logic [21:0] half_significand_product(input logic [10:0] a,
                                                           input logic [10:0] b);
    logic [10:0][21:0] rows;
    logic [1:0][21:0]  first;
    logic [1:0][21:0]  second;
    logic [1:0][21:0]  third;
    logic [1:0][21:0]  fourth;
    logic [1:0][21:0]  fifth;
    logic [1:0][21:0]  sixth;
    logic [1:0][21:0]  seventh;
    logic [1:0][21:0]  eighth;
    logic [1:0][21:0]  last;
    for (int unsigned row = 0; row < 11; row++) begin
      rows[row] = b[row] ? (22'(a) << row) : '0;
    end

    // Levels 1 to 5: 11, 8, 6, 4, 3 and 2 rows
    first   = half_compress(rows[0], rows[1], rows[2]);
    second  = half_compress(rows[3], rows[4], rows[5]);
    third   = half_compress(rows[6], rows[7], rows[8]);
    fourth  = half_compress(first[0], first[1], second[0]);
    fifth   = half_compress(second[1], third[0], third[1]);
    sixth   = half_compress(fourth[0], fourth[1], fifth[0]);
    seventh = half_compress(fifth[1], rows[9], rows[10]);
    eighth  = half_compress(sixth[0], sixth[1], seventh[0]);
    last    = half_compress(eighth[0], eighth[1], seventh[1]);
    return 22'(prefix_add(prefix_t'(last[0]), prefix_t'(last[1]), 1'b0));
  endfunction

  // First half of a multiplication of flushed operands: special cases and the product.
  function automatic half_prod_t half_mul_start(input half_t a, input half_t b);
    half_prod_t result;
    logic a_zero;
    logic b_zero;
    result = '0;
    a_zero = (a[14:10] == '0);
    b_zero = (b[14:10] == '0);
    result.sign = a[15] ^ b[15];
    result.exponent = $signed({3'd0, a[14:10]}) + $signed({3'd0, b[14:10]}) - 8'sd15;
    result.product = half_significand_product({1'b1, a[9:0]}, {1'b1, b[9:0]});
    if (half_is_nan(a) || half_is_nan(b) || (half_is_inf(a) && b_zero) ||
        (half_is_inf(b) && a_zero)) begin
      result.fixed = 1'b1;
      result.fixed_value = HalfNan;
    end else if (half_is_inf(a) || half_is_inf(b)) begin
      result.fixed = 1'b1;
      result.fixed_value = {result.sign, HalfInf[14:0]};
    end else if (a_zero || b_zero) begin
      result.fixed = 1'b1;
      result.fixed_value = {result.sign, 15'd0};
    end
    return result;
  endfunction

  function automatic half_t half_mul_round(input half_prod_t value);
    if (value.fixed) begin
      return value.fixed_value;
    end
    if (value.product[21]) begin
      return half_round(value.sign, value.exponent + 8'sd1, value.product[21:11],
                        value.product[10], value.product[9:0] != '0);
    end
    return half_round(value.sign, value.exponent, value.product[20:10], value.product[9],
                      value.product[8:0] != '0);
  endfunction

  // a < b numerically, for operands that are not NaN; zeros of either sign are equal
  function automatic logic half_less(input half_t a, input half_t b);
    logic a_zero;
    logic b_zero;
    a_zero = (a[14:0] == '0);
    b_zero = (b[14:0] == '0);
    if (a_zero && b_zero) begin
      return 1'b0;
    end
    if (a[15] != b[15]) begin
      return a[15];
    end
    return a[15] ? (a[14:0] > b[14:0]) : (a[14:0] < b[14:0]);
  endfunction

  // MIN and MAX: NaN when either is NaN, the first operand when they are equal.
  function automatic half_t half_min(input half_t a, input half_t b);
    if (half_is_nan(a) || half_is_nan(b)) begin
      return HalfNan;
    end
    return half_less(b, a) ? b : a;
  endfunction

  function automatic half_t half_max(input half_t a, input half_t b);
    if (half_is_nan(a) || half_is_nan(b)) begin
      return HalfNan;
    end
    return half_less(a, b) ? b : a;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
