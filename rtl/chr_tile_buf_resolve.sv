// Four-sample resolve of one color plane word in the target's stored format.
module chr_tile_buf_resolve
  import chr_pkg::*;
(
    input  logic         clk_i,
    input  format_e      fmt_i,     // constant while a store runs
    input  word_t        word_i,
    output logic [127:0] result_o   // four 32-bit pixels, or two RGBA16F pixels
);

  localparam int unsigned MagWidth = 41;  // FP16 magnitude in units of 2^-25
  localparam int unsigned OperandWidth = MagWidth + 1;
  localparam int unsigned SumWidth = MagWidth + 3;
  localparam int unsigned NormWidth = SumWidth - 1;
  localparam int unsigned FpChannels = 8;  // two pixels of four channels
  localparam logic [15:0] FpNan = 16'h7E00;

  typedef logic [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
    logic all_neg_zero;
  } special_t;

  function automatic logic [31:0] field_mean(input logic [127:0] samples, input int unsigned low,
                                             input int unsigned width);
    logic [11:0] total;
    total = '0;
    for (int unsigned sample = 0; sample < 4; sample++) begin
      total += 12'((samples[32*sample+:32] >> low) & ((32'd1 << width) - 1));
    end
    total += 12'd2;
    return 32'(total >> 2) << low;
  endfunction

  // UNORM FORMATS
  logic [3:0][31:0] rgba8;
  logic [3:0][31:0] rgb565;
  logic [3:0][31:0] rgba4;
  logic [3:0][31:0] rgb10a2;
  logic [3:0][31:0] unorm_d;

  for (genvar pixel = 0; pixel < 4; pixel++) begin : g_unorm
    logic [127:0] samples;

    assign samples = word_i[128*pixel+:128];
    assign rgba8[pixel] = field_mean(samples, 0, 8) | field_mean(samples, 8, 8) |
        field_mean(samples, 16, 8) | field_mean(samples, 24, 8);
    assign rgb565[pixel] = field_mean(samples, 0, 5) | field_mean(samples, 5, 6) |
        field_mean(samples, 11, 5);
    assign rgba4[pixel] = field_mean(samples, 0, 4) | field_mean(samples, 4, 4) |
        field_mean(samples, 8, 4) | field_mean(samples, 12, 4);
    assign rgb10a2[pixel] = field_mean(samples, 0, 10) | field_mean(samples, 10, 10) |
        field_mean(samples, 20, 10) | field_mean(samples, 30, 2);

    always_comb begin
      case (fmt_i)
        FMT_RGB565:  unorm_d[pixel] = rgb565[pixel];
        FMT_RGBA4:   unorm_d[pixel] = rgba4[pixel];
        FMT_RGB10A2: unorm_d[pixel] = rgb10a2[pixel];
        default:     unorm_d[pixel] = rgba8[pixel];
      endcase
    end
  end

  // SRGB DECODE
  // Samples are decoded and summed in pairs here, and the pairs are summed in
  // the next stage beside the encode, which keeps the table and the whole sum
  // out of one stage.
  logic [3:0][2:0][1:0][12:0] pair_d;

  for (genvar pixel = 0; pixel < 4; pixel++) begin : g_decode
    for (genvar channel = 0; channel < 3; channel++) begin : g_channel
      logic [3:0][11:0] decoded;

      for (genvar sample = 0; sample < 4; sample++) begin : g_sample
        chr_srgb_dec_table u_dec (
            .code_i  (word_i[128*pixel+32*sample+8*channel+:8]),
            .linear_o(decoded[sample])
        );
      end

      assign pair_d[pixel][channel][0] = 13'(decoded[0]) + 13'(decoded[1]);
      assign pair_d[pixel][channel][1] = 13'(decoded[2]) + 13'(decoded[3]);
    end
  end

  // FP16 ALIGN
  // Every finite operand is an integer in units of 2^-25, so the sum is exact.
  // A negative operand is inverted, and the count of its missing +1s joins the
  // four operands in the next stage's carry-save sum. The aligned operands are
  // registered ahead of that sum, which keeps the shift and the three adder
  // levels out of one stage.
  logic     [FpChannels-1:0][3:0][OperandWidth-1:0] operand_d;
  logic     [FpChannels-1:0][2:0]                   carry_d;  // count of negative operands
  special_t [FpChannels-1:0]                        special_d;

  for (genvar channel = 0; channel < FpChannels; channel++) begin : g_align
    localparam int unsigned Pixel = channel / 4;
    localparam int unsigned Field = channel % 4;

    logic [3:0] negative;
    logic [3:0] is_nan;
    logic [3:0] is_pos_inf;
    logic [3:0] is_neg_inf;
    logic [3:0] is_neg_zero;

    for (genvar sample = 0; sample < 4; sample++) begin : g_sample
      logic [15:0]         value;
      logic [4:0]          exponent;
      logic                finite;  // normal, so the magnitude is not zero
      logic [MagWidth-1:0] magnitude;

      assign value = word_i[256*Pixel+64*sample+16*Field+:16];
      assign exponent = value[14:10];
      assign finite = (exponent != 5'd0) && (exponent != 5'd31);
      assign magnitude = finite ? MagWidth'({1'b1, value[9:0]}) << exponent : '0;
      assign negative[sample] = value[15] && finite;
      assign operand_d[channel][sample] = negative[sample] ? ~OperandWidth'(magnitude) :
          OperandWidth'(magnitude);
      assign is_nan[sample] = (exponent == 5'd31) && (value[9:0] != '0);
      assign is_pos_inf[sample] = (exponent == 5'd31) && (value[9:0] == '0) && !value[15];
      assign is_neg_inf[sample] = (exponent == 5'd31) && (value[9:0] == '0) && value[15];
      assign is_neg_zero[sample] = (exponent == 5'd0) && value[15];
    end

    assign carry_d[channel] = 3'(negative[0]) + 3'(negative[1]) + 3'(negative[2]) +
        3'(negative[3]);
    assign special_d[channel].nan = (is_nan != '0) || ((is_pos_inf != '0) && (is_neg_inf != '0));
    assign special_d[channel].pos_inf = (is_pos_inf != '0);
    assign special_d[channel].neg_inf = (is_neg_inf != '0);
    assign special_d[channel].all_neg_zero = (is_neg_zero == 4'hF);
  end

  // STAGE 1
  logic     [3:0][31:0]                             unorm_q;
  logic     [3:0][2:0][1:0][12:0]                   pair_q;
  logic     [FpChannels-1:0][3:0][OperandWidth-1:0] operand_q;
  logic     [FpChannels-1:0][2:0]                   carry_q;
  special_t [FpChannels-1:0]                        special_q;

  always_ff @(posedge clk_i) begin
    unorm_q   <= unorm_d;
    pair_q    <= pair_d;
    operand_q <= operand_d;
    carry_q   <= carry_d;
    special_q <= special_d;
  end

  // SRGB MEAN AND ENCODE
  logic [3:0][31:0] srgb_d;

  for (genvar pixel = 0; pixel < 4; pixel++) begin : g_encode
    for (genvar channel = 0; channel < 3; channel++) begin : g_channel
      logic [13:0] total;
      logic [11:0] linear;

      assign total = 14'(pair_q[pixel][channel][0]) + 14'(pair_q[pixel][channel][1]) + 14'd2;
      assign linear = 12'(total >> 2);

      chr_srgb_enc_table u_enc (
          .linear_i(linear),
          .code_o  (srgb_d[pixel][8*channel+:8])
      );
    end
    assign srgb_d[pixel][31:24] = unorm_q[pixel][31:24];
  end

  // FP16 TOTAL
  // The total and the total minus one are summed side by side, each as a
  // carry-select add whose halves are picked in the next stage. The inverse of
  // the total minus one is the negation.
  localparam int unsigned LowWidth = SumWidth / 2;
  localparam int unsigned HighWidth = SumWidth - LowWidth;

  typedef struct packed {
    logic [LowWidth:0]         low;   // with its carry out
    logic [1:0][HighWidth-1:0] high;  // for a carry in of 0 and 1
  } split_sum_t;

  function automatic split_sum_t split_add(input sum_t first, input sum_t second);
    split_sum_t result;
    result.low = {1'b0, first[LowWidth-1:0]} + {1'b0, second[LowWidth-1:0]};
    result.high[0] = first[SumWidth-1:LowWidth] + second[SumWidth-1:LowWidth];
    result.high[1] = first[SumWidth-1:LowWidth] + second[SumWidth-1:LowWidth] + HighWidth'(1);
    return result;
  endfunction

  function automatic sum_t split_join(input split_sum_t value);
    return {value.high[value.low[LowWidth]], value.low[LowWidth-1:0]};
  endfunction

  split_sum_t [FpChannels-1:0] total_d;
  split_sum_t [FpChannels-1:0] less_one_d;

  for (genvar channel = 0; channel < FpChannels; channel++) begin : g_total
    logic [4:0][SumWidth-1:0] extended;
    logic [SumWidth-1:0]      level_sum;
    logic [SumWidth-1:0]      level_carry;
    logic [SumWidth-1:0]      middle_sum;
    logic [SumWidth-1:0]      middle_carry;
    sum_t                     first;
    sum_t                     second;

    for (genvar sample = 0; sample < 4; sample++) begin : g_extend
      assign extended[sample] = SumWidth'($signed(operand_q[channel][sample]));
    end
    assign extended[4] = SumWidth'(carry_q[channel]);

    // Five operands to two in three full-adder levels
    assign level_sum = extended[0] ^ extended[1] ^ extended[2];
    assign level_carry = ((extended[0] & extended[1]) | (extended[0] & extended[2]) |
        (extended[1] & extended[2])) << 1;
    assign middle_sum = level_sum ^ level_carry ^ extended[3];
    assign middle_carry = ((level_sum & level_carry) | (level_sum & extended[3]) |
        (level_carry & extended[3])) << 1;
    assign first = middle_sum ^ middle_carry ^ extended[4];
    assign second = ((middle_sum & middle_carry) | (middle_sum & extended[4]) |
        (middle_carry & extended[4])) << 1;
    assign total_d[channel] = split_add(first, second);
    assign less_one_d[channel] = split_add(~(first ^ second), (first | second) << 1);
  end

  // STAGE 2
  logic       [3:0][31:0]      unorm2_q;
  split_sum_t [FpChannels-1:0] total_q;
  split_sum_t [FpChannels-1:0] less_one_q;
  special_t   [FpChannels-1:0] special2_q;

  always_ff @(posedge clk_i) begin
    unorm2_q   <= (fmt_i == FMT_SRGB8_A8) ? srgb_d : unorm_q;
    total_q    <= total_d;
    less_one_q <= less_one_d;
    special2_q <= special_q;
  end

  // FP16 MAGNITUDE
  logic [FpChannels-1:0][NormWidth-1:0] magnitude_d;
  logic [FpChannels-1:0]                sign_d;

  for (genvar channel = 0; channel < FpChannels; channel++) begin : g_magnitude
    sum_t                 total;
    logic [NormWidth-1:0] less_one;

    assign total = split_join(total_q[channel]);
    assign less_one = NormWidth'(split_join(less_one_q[channel]));
    assign sign_d[channel] = total[SumWidth-1];
    assign magnitude_d[channel] = sign_d[channel] ? ~less_one :
        total[NormWidth-1:0];
  end

  // FP16 LEADING ONE
  localparam int unsigned LeadWidth = $clog2(NormWidth);

  logic [FpChannels-1:0][LeadWidth-1:0] lead_d;
  logic [FpChannels-1:0][LeadWidth-1:0] shift_d;
  logic [FpChannels-1:0]                zero_d;

  for (genvar channel = 0; channel < FpChannels; channel++) begin : g_lead
    always_comb begin
      lead_d[channel] = '0;
      for (int unsigned bit_index = 0; bit_index < NormWidth; bit_index++) begin
        if (magnitude_d[channel][bit_index]) begin
          lead_d[channel] = LeadWidth'(bit_index);
        end
      end
    end
    assign shift_d[channel] = LeadWidth'(NormWidth - 1) - lead_d[channel];
    assign zero_d[channel] = (magnitude_d[channel] == '0);
  end

  // STAGE 3
  logic     [3:0][31:0]                     unorm3_q;
  logic     [FpChannels-1:0][NormWidth-1:0] magnitude_q;
  logic     [FpChannels-1:0][LeadWidth-1:0] lead3_q;
  logic     [FpChannels-1:0][LeadWidth-1:0] shift_q;
  logic     [FpChannels-1:0]                zero3_q;
  logic     [FpChannels-1:0]                sign_q;
  special_t [FpChannels-1:0]                special3_q;

  always_ff @(posedge clk_i) begin
    unorm3_q    <= unorm2_q;
    magnitude_q <= magnitude_d;
    lead3_q     <= lead_d;
    shift_q     <= shift_d;
    zero3_q     <= zero_d;
    sign_q      <= sign_d;
    special3_q  <= special2_q;
  end

  // FP16 NORMALIZE
  logic [FpChannels-1:0][NormWidth-1:0] normal_d;

  for (genvar channel = 0; channel < FpChannels; channel++) begin : g_normalize
    assign normal_d[channel] = magnitude_q[channel] << shift_q[channel];
  end

  // STAGE 4
  logic     [3:0][31:0]                     unorm4_q;
  logic     [FpChannels-1:0][NormWidth-1:0] normal_q;
  logic     [FpChannels-1:0][LeadWidth-1:0] lead_q;
  logic     [FpChannels-1:0]                zero_q;
  logic     [FpChannels-1:0]                sign2_q;
  special_t [FpChannels-1:0]                special4_q;

  always_ff @(posedge clk_i) begin
    unorm4_q   <= unorm3_q;
    normal_q   <= normal_d;
    lead_q     <= lead3_q;
    zero_q     <= zero3_q;
    sign2_q    <= sign_q;
    special4_q <= special3_q;
  end

  // FP16 ROUND AND PACK
  // The mean is the sum in units of 2^-27, so a leading one at bit L gives the
  // biased exponent L - 12. Rounding is to nearest even at an unbounded
  // exponent, and a result below 2^-14 then flushes to zero.
  logic [FpChannels-1:0][15:0] half_d;

  for (genvar channel = 0; channel < FpChannels; channel++) begin : g_round
    logic [10:0]       kept;
    logic              guard;
    logic              sticky;
    /* verilator lint_off UNUSEDSIGNAL */  // bit 10 is the hidden one
    logic [11:0]       rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [7:0] exponent;
    logic [15:0]       finite;

    assign kept = normal_q[channel][NormWidth-1-:11];
    assign guard = normal_q[channel][NormWidth-12];
    assign sticky = (normal_q[channel][NormWidth-13:0] != '0);
    assign rounded = 12'(kept) + 12'(guard && (sticky || kept[0]));
    assign exponent = 8'(lead_q[channel]) - 8'sd12 + 8'(rounded[11]);

    always_comb begin
      if (exponent < 8'sd1) begin
        finite = {sign2_q[channel], 15'd0};
      end else if (exponent > 8'sd30) begin
        finite = {sign2_q[channel], 5'h1F, 10'd0};
      end else begin
        finite = {sign2_q[channel], exponent[4:0], rounded[9:0]};
      end

      if (special4_q[channel].nan) begin
        half_d[channel] = FpNan;
      end else if (special4_q[channel].pos_inf) begin
        half_d[channel] = 16'h7C00;
      end else if (special4_q[channel].neg_inf) begin
        half_d[channel] = 16'hFC00;
      end else if (zero_q[channel]) begin
        half_d[channel] = {special4_q[channel].all_neg_zero, 15'd0};
      end else begin
        half_d[channel] = finite;
      end
    end
  end

  // STAGE 5
  always_ff @(posedge clk_i) begin
    result_o <= (fmt_i == FMT_RGBA16F) ? 128'(half_d) : unorm4_q;
  end

endmodule
