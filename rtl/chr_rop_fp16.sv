// FP16 blend arithmetic of one RGBA16F plane word (two pixels).
module chr_rop_fp16
  import chr_pkg::*;
  import chr_rop_pkg::*;
(
    input logic clk_i,

    // STAGE 1: SOURCE AND STATE
    /* verilator lint_off UNUSEDSIGNAL */  // the merge applies the mask, and FP16 has no dither
    input blend_t                     blend_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input color_t [SamplesPerWideWord-1:0] color_i,

    // STAGE 3: STORED WORD
    input word_t dst_i,

    // STAGE 9: STORED LAYOUT, BEFORE MASKS
    output word_t result_o
);

  localparam int unsigned NumChannels = 4;

  typedef half_t [NumChannels-1:0] pixel_t;

  typedef struct packed {
    logic      enable;
    blend_eq_e eq_rgb;
    blend_eq_e eq_alpha;
  } equations_t;

  typedef struct packed {
    equations_t    equations;
    blend_factor_e src_rgb;
    blend_factor_e dst_rgb;
    blend_factor_e src_alpha;
    blend_factor_e dst_alpha;
  } factors_t;

  // Factor choices that wait for 1 - d
  typedef enum logic [2:0] {
    PICK_EARLY,            // chosen from source, constant and d in stage 3
    PICK_ONE_MINUS_DST,
    PICK_ONE_MINUS_DST_ALPHA,
    PICK_SATURATE          // min(s.a, 1 - d.a), in stage 6 beside the products
  } pick_e;

  // CONTROL PIPELINE
  factors_t   s2_blend_q;
  factors_t   s3_blend_q;
  equations_t s4_blend_q;
  equations_t s5_blend_q;
  equations_t s6_blend_q;
  equations_t s7_blend_q;
  equations_t s8_blend_q;
  logic       s9_enable_q;

  always_ff @(posedge clk_i) begin
    s2_blend_q <= '{
        equations: '{enable: blend_i.enable, eq_rgb: blend_i.eq_rgb, eq_alpha: blend_i.eq_alpha},
        src_rgb: blend_i.src_rgb,
        dst_rgb: blend_i.dst_rgb,
        src_alpha: blend_i.src_alpha,
        dst_alpha: blend_i.dst_alpha
    };
    s3_blend_q <= s2_blend_q;
    s4_blend_q <= s3_blend_q.equations;
    s5_blend_q <= s4_blend_q;
    s6_blend_q <= s5_blend_q;
    s7_blend_q <= s6_blend_q;
    s8_blend_q <= s7_blend_q;
    s9_enable_q <= s8_blend_q.enable;
  end

  // STAGE 1: SOURCE, CONSTANT AND 1 - s ALIGNMENT
  pixel_t    [SamplesPerWideWord-1:0]                  s2_raw_q;  // s bit for bit, for BLEND_EN 0
  pixel_t    [SamplesPerWideWord-1:0]                  s2_src_q;
  half_sum_t [SamplesPerWideWord-1:0][NumChannels-1:0] s2_src_inverse_q;
  pixel_t                                          s2_konst_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_konst
    always_ff @(posedge clk_i) begin
      s2_konst_q[channel] <= half_from_unorm8(blend_i.constant[8*channel+:8]);
    end
  end

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_src
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      half_t raw;
      half_t src;
      assign raw = color_i[sample][16*channel+:16];
      assign src = half_flush(raw);
      always_ff @(posedge clk_i) begin
        s2_raw_q[sample][channel] <= raw;
        s2_src_q[sample][channel] <= src;
        s2_src_inverse_q[sample][channel] <= half_add_align(HalfOne, half_negate(src));
      end
    end
  end

  // STAGE 2: 1 - s ROUNDING, 1 - k ALIGNMENT
  pixel_t    [SamplesPerWideWord-1:0] s3_raw_q;
  pixel_t    [SamplesPerWideWord-1:0] s3_src_q;
  pixel_t    [SamplesPerWideWord-1:0] s3_src_inverse_q;
  pixel_t                         s3_konst_q;
  half_sum_t [NumChannels-1:0]    s3_konst_inverse_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_konst_inverse
    always_ff @(posedge clk_i) begin
      s3_konst_inverse_q[channel] <= half_add_align(HalfOne, half_negate(s2_konst_q[channel]));
    end
  end

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_src_inverse
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      always_ff @(posedge clk_i) begin
        s3_src_inverse_q[sample][channel] <= half_add_round(s2_src_inverse_q[sample][channel]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s3_raw_q   <= s2_raw_q;
    s3_src_q   <= s2_src_q;
    s3_konst_q <= s2_konst_q;
  end

  // STAGE 3: DESTINATION AND FACTORS THAT DO NOT WAIT
  // The stored word comes late in the clock, behind the forwarding select, so 1 - d starts
  // from its register in stage 4.
  pixel_t                         s3_konst_inverse;
  pixel_t [SamplesPerWideWord-1:0] s4_raw_q;
  pixel_t [SamplesPerWideWord-1:0] s4_src_q;
  pixel_t [SamplesPerWideWord-1:0] s4_dst_q;
  pixel_t [SamplesPerWideWord-1:0] s4_src_factor_q;
  pixel_t [SamplesPerWideWord-1:0] s4_dst_factor_q;
  pick_e  [NumChannels-1:0]        s4_src_pick_q;
  pick_e  [NumChannels-1:0]        s4_dst_pick_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_konst_round
    assign s3_konst_inverse[channel] = half_add_round(s3_konst_inverse_q[channel]);
  end

  function automatic half_t early_factor(input blend_factor_e code, input int unsigned channel,
                                         input pixel_t src, input pixel_t src_inverse,
                                         input pixel_t dst, input pixel_t konst,
                                         input pixel_t konst_inverse);
    case (code)
      BF_ONE:                      return HalfOne;
      BF_SRC_COLOR:                return src[channel];
      BF_ONE_MINUS_SRC_COLOR:      return src_inverse[channel];
      BF_DST_COLOR:                return dst[channel];
      BF_SRC_ALPHA:                return src[3];
      BF_ONE_MINUS_SRC_ALPHA:      return src_inverse[3];
      BF_DST_ALPHA:                return dst[3];
      BF_CONSTANT_COLOR:           return konst[channel];
      BF_ONE_MINUS_CONSTANT_COLOR: return konst_inverse[channel];
      BF_CONSTANT_ALPHA:           return konst[3];
      BF_ONE_MINUS_CONSTANT_ALPHA: return konst_inverse[3];
      BF_SRC_ALPHA_SATURATE:       return (channel == 3) ? HalfOne : src[3];
      default:                     return 16'h0000;
    endcase
  endfunction

  function automatic pick_e late_pick(input blend_factor_e code, input int unsigned channel);
    case (code)
      BF_ONE_MINUS_DST_COLOR: return (channel == 3) ? PICK_ONE_MINUS_DST_ALPHA : PICK_ONE_MINUS_DST;
      BF_ONE_MINUS_DST_ALPHA: return PICK_ONE_MINUS_DST_ALPHA;
      BF_SRC_ALPHA_SATURATE:  return (channel == 3) ? PICK_EARLY : PICK_SATURATE;
      default:                return PICK_EARLY;
    endcase
  endfunction

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_pick
    always_ff @(posedge clk_i) begin
      s4_src_pick_q[channel] <= late_pick((channel == 3) ? s3_blend_q.src_alpha :
                                          s3_blend_q.src_rgb, channel);
      s4_dst_pick_q[channel] <= late_pick((channel == 3) ? s3_blend_q.dst_alpha :
                                          s3_blend_q.dst_rgb, channel);
    end
  end

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_dst
    pixel_t dst;

    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      assign dst[channel] = half_flush(dst_i[64*sample+16*channel+:16]);

      always_ff @(posedge clk_i) begin
        s4_src_factor_q[sample][channel] <= early_factor(
            (channel == 3) ? s3_blend_q.src_alpha : s3_blend_q.src_rgb, channel,
            s3_src_q[sample], s3_src_inverse_q[sample], dst, s3_konst_q, s3_konst_inverse);
        s4_dst_factor_q[sample][channel] <= early_factor(
            (channel == 3) ? s3_blend_q.dst_alpha : s3_blend_q.dst_rgb, channel,
            s3_src_q[sample], s3_src_inverse_q[sample], dst, s3_konst_q, s3_konst_inverse);
      end
    end

    always_ff @(posedge clk_i) begin
      s4_dst_q[sample] <= dst;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_raw_q <= s3_raw_q;
    s4_src_q <= s3_src_q;
  end

  // STAGE 4: 1 - d ALIGNMENT
  pixel_t    [SamplesPerWideWord-1:0]                  s5_raw_q;
  pixel_t    [SamplesPerWideWord-1:0]                  s5_src_q;
  pixel_t    [SamplesPerWideWord-1:0]                  s5_dst_q;
  half_sum_t [SamplesPerWideWord-1:0][NumChannels-1:0] s5_dst_inverse_q;
  pixel_t    [SamplesPerWideWord-1:0]                  s5_src_factor_q;
  pixel_t    [SamplesPerWideWord-1:0]                  s5_dst_factor_q;
  pick_e     [NumChannels-1:0]                         s5_src_pick_q;
  pick_e     [NumChannels-1:0]                         s5_dst_pick_q;

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_dst_inverse
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      always_ff @(posedge clk_i) begin
        s5_dst_inverse_q[sample][channel] <= half_add_align(HalfOne,
                                                            half_negate(s4_dst_q[sample][channel]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s5_raw_q        <= s4_raw_q;
    s5_src_q        <= s4_src_q;
    s5_dst_q        <= s4_dst_q;
    s5_src_factor_q <= s4_src_factor_q;
    s5_dst_factor_q <= s4_dst_factor_q;
    s5_src_pick_q   <= s4_src_pick_q;
    s5_dst_pick_q   <= s4_dst_pick_q;
  end

  // STAGE 5: 1 - d ROUNDING AND FACTOR PICK
  // The factors that wait for 1 - d are picked here, after its rounding, so the pick codes
  // do not fan out in front of the multipliers.
  pixel_t [SamplesPerWideWord-1:0] s6_raw_q;
  pixel_t [SamplesPerWideWord-1:0] s6_src_q;
  pixel_t [SamplesPerWideWord-1:0] s6_dst_q;
  half_t  [SamplesPerWideWord-1:0] s6_alpha_inverse_q;  // 1 - d.a for the saturate compare
  pixel_t [SamplesPerWideWord-1:0] s6_src_factor_q;
  pixel_t [SamplesPerWideWord-1:0] s6_dst_factor_q;
  pick_e  [2:0]                    s6_src_pick_q;  // only the saturate channels
  pick_e  [2:0]                    s6_dst_pick_q;

  // The saturate multipliers take 1 - d.a from two registers of their own, one for the
  // source side and one for the destination side. Each is cleared unless its side saturates,
  // so that synthesis cannot join it with 1 - d.a, and no operand reaches more than three
  // multipliers.
  half_t [SamplesPerWideWord-1:0] s6_src_alpha_inverse_q;
  half_t [SamplesPerWideWord-1:0] s6_dst_alpha_inverse_q;

  function automatic half_t pick_factor(input pick_e pick, input int unsigned channel,
                                        input half_t early, input pixel_t dst_inverse);
    case (pick)
      PICK_ONE_MINUS_DST:       return dst_inverse[channel];
      PICK_ONE_MINUS_DST_ALPHA: return dst_inverse[3];
      default:                  return early;
    endcase
  endfunction

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_late
    pixel_t inverse;

    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      assign inverse[channel] = half_add_round(s5_dst_inverse_q[sample][channel]);

      always_ff @(posedge clk_i) begin
        s6_src_factor_q[sample][channel] <= pick_factor(s5_src_pick_q[channel], channel,
                                                        s5_src_factor_q[sample][channel],
                                                        inverse);
        s6_dst_factor_q[sample][channel] <= pick_factor(s5_dst_pick_q[channel], channel,
                                                        s5_dst_factor_q[sample][channel],
                                                        inverse);
      end
    end

    always_ff @(posedge clk_i) begin
      s6_alpha_inverse_q[sample] <= inverse[3];
      s6_src_alpha_inverse_q[sample] <= (s5_src_pick_q[0] == PICK_SATURATE) ? inverse[3] : '0;
      s6_dst_alpha_inverse_q[sample] <= (s5_dst_pick_q[0] == PICK_SATURATE) ? inverse[3] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_raw_q        <= s5_raw_q;
    s6_src_q        <= s5_src_q;
    s6_dst_q        <= s5_dst_q;
    s6_src_pick_q   <= s5_src_pick_q[2:0];
    s6_dst_pick_q   <= s5_dst_pick_q[2:0];
  end

  // STAGE 6: PRODUCTS
  // A saturate factor holds s.a from stage 3. The product with 1 - d.a is formed beside it,
  // and stage 7 picks one by min(s.a, 1 - d.a), so the compare runs beside the multipliers
  // and its wide fanout starts from a flop.
  half_prod_t [SamplesPerWideWord-1:0][NumChannels-1:0] s7_src_product_q;
  half_prod_t [SamplesPerWideWord-1:0][NumChannels-1:0] s7_dst_product_q;
  half_prod_t [SamplesPerWideWord-1:0][2:0]             s7_src_saturated_q;
  half_prod_t [SamplesPerWideWord-1:0][2:0]             s7_dst_saturated_q;
  logic       [SamplesPerWideWord-1:0]                  s7_inverse_smaller_q;
  logic       [2:0]                                     s7_src_saturate_q;
  logic       [2:0]                                     s7_dst_saturate_q;
  pixel_t     [SamplesPerWideWord-1:0]                  s7_raw_q;
  pixel_t     [SamplesPerWideWord-1:0]                  s7_src_q;
  pixel_t     [SamplesPerWideWord-1:0]                  s7_dst_q;

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_product
    half_t src_alpha;
    half_t alpha_inverse;

    assign src_alpha = s6_src_q[sample][3];
    assign alpha_inverse = s6_alpha_inverse_q[sample];

    // min(s.a, 1 - d.a) is 1 - d.a, NaN included
    always_ff @(posedge clk_i) begin
      s7_inverse_smaller_q[sample] <= half_is_nan(alpha_inverse) ||
          (!half_is_nan(src_alpha) && half_less(alpha_inverse, src_alpha));
    end

    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      always_ff @(posedge clk_i) begin
        s7_src_product_q[sample][channel] <= half_mul_start(s6_src_q[sample][channel],
                                                            s6_src_factor_q[sample][channel]);
        s7_dst_product_q[sample][channel] <= half_mul_start(s6_dst_q[sample][channel],
                                                            s6_dst_factor_q[sample][channel]);
      end

      if (channel < 3) begin : g_saturate
        always_ff @(posedge clk_i) begin
          s7_src_saturated_q[sample][channel] <= half_mul_start(s6_src_q[sample][channel],
                                                                s6_src_alpha_inverse_q[sample]);
          s7_dst_saturated_q[sample][channel] <= half_mul_start(s6_dst_q[sample][channel],
                                                                s6_dst_alpha_inverse_q[sample]);
        end
      end
    end
  end

  for (genvar channel = 0; channel < 3; channel++) begin : g_saturate_pick
    always_ff @(posedge clk_i) begin
      s7_src_saturate_q[channel] <= (s6_src_pick_q[channel] == PICK_SATURATE);
      s7_dst_saturate_q[channel] <= (s6_dst_pick_q[channel] == PICK_SATURATE);
    end
  end

  always_ff @(posedge clk_i) begin
    s7_raw_q <= s6_raw_q;
    s7_src_q <= s6_src_q;
    s7_dst_q <= s6_dst_q;
  end

  // STAGE 7: SATURATE PICK, PRODUCT ROUNDING AND EQUATION OPERANDS
  pixel_t [SamplesPerWideWord-1:0] s8_first_q;   // ps, or pd for REV_SUB
  pixel_t [SamplesPerWideWord-1:0] s8_second_q;  // pd, -pd or -ps
  pixel_t [SamplesPerWideWord-1:0] s8_raw_q;
  pixel_t [SamplesPerWideWord-1:0] s8_fixed_q;   // MIN, MAX or s

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_product_round
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      blend_eq_e  equation;
      half_prod_t src_exact;
      half_prod_t dst_exact;
      half_t      src_product;
      half_t      dst_product;

      if (channel < 3) begin : g_saturate
        assign src_exact = (s7_src_saturate_q[channel] && s7_inverse_smaller_q[sample]) ?
            s7_src_saturated_q[sample][channel] : s7_src_product_q[sample][channel];
        assign dst_exact = (s7_dst_saturate_q[channel] && s7_inverse_smaller_q[sample]) ?
            s7_dst_saturated_q[sample][channel] : s7_dst_product_q[sample][channel];
      end else begin : g_plain
        assign src_exact = s7_src_product_q[sample][channel];
        assign dst_exact = s7_dst_product_q[sample][channel];
      end

      assign equation = (channel == 3) ? s7_blend_q.eq_alpha : s7_blend_q.eq_rgb;
      assign src_product = half_mul_round(src_exact);
      assign dst_product = half_mul_round(dst_exact);

      always_ff @(posedge clk_i) begin
        case (equation)
          BEQ_SUB: begin
            s8_first_q[sample][channel] <= src_product;
            s8_second_q[sample][channel] <= half_negate(dst_product);
          end
          BEQ_REV_SUB: begin
            s8_first_q[sample][channel] <= dst_product;
            s8_second_q[sample][channel] <= half_negate(src_product);
          end
          default: begin
            s8_first_q[sample][channel] <= src_product;
            s8_second_q[sample][channel] <= dst_product;
          end
        endcase
        s8_fixed_q[sample][channel] <= (equation == BEQ_MIN) ?
            half_min(s7_src_q[sample][channel], s7_dst_q[sample][channel]) :
            half_max(s7_src_q[sample][channel], s7_dst_q[sample][channel]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s8_raw_q <= s7_raw_q;
  end

  // STAGE 8: EQUATION SUM
  half_sum_t [SamplesPerWideWord-1:0][NumChannels-1:0] s9_sum_q;
  logic      [NumChannels-1:0]                         s9_arith_q;
  pixel_t    [SamplesPerWideWord-1:0]                  s9_raw_q;
  pixel_t    [SamplesPerWideWord-1:0]                  s9_fixed_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_arith
    blend_eq_e equation;
    assign equation = (channel == 3) ? s8_blend_q.eq_alpha : s8_blend_q.eq_rgb;
    always_ff @(posedge clk_i) begin
      s9_arith_q[channel] <= equation inside {BEQ_ADD, BEQ_SUB, BEQ_REV_SUB};
    end
  end

  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_sum
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      always_ff @(posedge clk_i) begin
        s9_sum_q[sample][channel] <= half_add_align(s8_first_q[sample][channel],
                                                    s8_second_q[sample][channel]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s9_raw_q   <= s8_raw_q;
    s9_fixed_q <= s8_fixed_q;
  end

  // STAGE 9: EQUATION ROUNDING AND RESULT
  for (genvar sample = 0; sample < SamplesPerWideWord; sample++) begin : g_result
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      half_t value;

      always_comb begin
        if (!s9_enable_q) begin
          value = s9_raw_q[sample][channel];
        end else if (s9_arith_q[channel]) begin
          value = half_add_round(s9_sum_q[sample][channel]);
        end else begin
          value = s9_fixed_q[sample][channel];
        end
      end

      assign result_o[64*sample+16*channel+:16] = value;
    end
  end

endmodule
