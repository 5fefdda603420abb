// Blend arithmetic of the unorm render-target formats for one quad word.
module chr_rop_unorm
  import chr_pkg::*;
  import chr_rop_pkg::*;
(
    input logic clk_i,

    // STAGE 1: SOURCE AND STATE
    input format_e                      fmt_i,
    input blend_t                       blend_i,
    input logic                         quad_x_odd_i,
    input logic                         quad_y_odd_i,
    input color_t  [SamplesPerQuad-1:0] color_i,

    // STAGE 3: STORED WORD
    input word_t dst_i,

    // STAGE 8: STORED LAYOUT, BEFORE MASKS
    output word_t result_o
);

  localparam int unsigned NumChannels = 4;
  localparam int unsigned NumTargetFormats = 7;  // RGBA8 to RG8
  localparam int unsigned ProductBits = 2 * MaxPrecision;
  localparam int unsigned SumBits = ProductBits + 2;

  typedef struct packed {
    format_e fmt;
    blend_t  blend;
    logic    quad_x_odd;
    logic    quad_y_odd;
  } ctl_t;

  typedef struct packed {
    format_e fmt;
    logic    dither;
    logic    quad_x_odd;
    logic    quad_y_odd;
  } store_ctl_t;

  typedef unorm_t [NumChannels-1:0] pixel_t;

  typedef struct packed {
    logic                arith;  // take the scaled sum, else the fixed value
    logic [SumBits-1:0] sum;     // equation result plus 2^(B-1)
    unorm_t              fixed;
  } channel_sum_t;

  // PRECISION PER CHANNEL
  function automatic logic [3:0] precision_of(input format_e fmt, input int unsigned channel);
    if (fmt == FMT_SRGB8_A8) begin
      return (channel != 3) ? 4'd12 : 4'd8;
    end
    return (fmt == FMT_RGB10A2) ? 4'd10 : 4'd8;
  endfunction

  // The shift is chosen before the subtraction, so each channel has one subtractor.
  function automatic unorm_t from16(input logic [15:0] code, input logic [3:0] precision);
    logic [28:0] shifted;
    logic [28:0] scaled;
    case (precision)
      4'd12:   shifted = 29'(code) << 12;
      4'd10:   shifted = 29'(code) << 10;
      default: shifted = 29'(code) << 8;
    endcase
    scaled = shifted - 29'(code) + 29'h8000;
    return unorm_t'(scaled >> 16);
  endfunction

  function automatic unorm_t widen8(input logic [7:0] code, input logic [3:0] precision);
    case (precision)
      4'd12:   return unorm_t'(unorm_widen(16'(code), 8, 12));
      4'd10:   return unorm_t'(unorm_widen(16'(code), 8, 10));
      default: return unorm_t'(code);
    endcase
  endfunction

  function automatic unorm_t factor(input blend_factor_e code, input int unsigned channel,
                                    input unorm_t ones, input unorm_t src_value,
                                    input unorm_t dst_value, input unorm_t src_alpha,
                                    input unorm_t dst_alpha, input unorm_t konst,
                                    input unorm_t konst_alpha);
    case (code)
      BF_ZERO:                     return '0;
      BF_ONE:                      return ones;
      BF_SRC_COLOR:                return src_value;
      BF_ONE_MINUS_SRC_COLOR:      return ones ^ src_value;
      BF_DST_COLOR:                return dst_value;
      BF_ONE_MINUS_DST_COLOR:      return ones ^ dst_value;
      BF_SRC_ALPHA:                return src_alpha;
      BF_ONE_MINUS_SRC_ALPHA:      return ones ^ src_alpha;
      BF_DST_ALPHA:                return dst_alpha;
      BF_ONE_MINUS_DST_ALPHA:      return ones ^ dst_alpha;
      BF_CONSTANT_COLOR:           return konst;
      BF_ONE_MINUS_CONSTANT_COLOR: return ones ^ konst;
      BF_CONSTANT_ALPHA:           return konst_alpha;
      BF_ONE_MINUS_CONSTANT_ALPHA: return ones ^ konst_alpha;
      BF_SRC_ALPHA_SATURATE: begin
        if (channel == 3) begin
          return ones;
        end
        return (src_alpha < (ones ^ dst_alpha)) ? src_alpha : (ones ^ dst_alpha);
      end
      default:                     return '0;
    endcase
  endfunction

  // CONTROL PIPELINE
  ctl_t s1_ctl;
  ctl_t s2_ctl_q;
  ctl_t s3_ctl_q;
  ctl_t s4_ctl_q;
  ctl_t s5_ctl_q;
  ctl_t s6_ctl_q;
  ctl_t s7_ctl_q;
  store_ctl_t s8_ctl_q;

  assign s1_ctl.fmt = fmt_i;
  assign s1_ctl.blend = blend_i;
  assign s1_ctl.quad_x_odd = quad_x_odd_i;
  assign s1_ctl.quad_y_odd = quad_y_odd_i;

  always_ff @(posedge clk_i) begin
    s2_ctl_q <= s1_ctl;
    s3_ctl_q <= s2_ctl_q;
    s4_ctl_q <= s3_ctl_q;
    s5_ctl_q <= s4_ctl_q;
    s6_ctl_q <= s5_ctl_q;
    s7_ctl_q <= s6_ctl_q;
    s8_ctl_q <= '{
        fmt: s7_ctl_q.fmt,
        dither: s7_ctl_q.blend.dither,
        quad_x_odd: s7_ctl_q.quad_x_odd,
        quad_y_odd: s7_ctl_q.quad_y_odd
    };
  end

  // STAGE 1: SOURCE AND CONSTANT AT BLEND PRECISION
  pixel_t [SamplesPerQuad-1:0] s2_src_d;
  pixel_t [SamplesPerQuad-1:0] s2_src_q;
  pixel_t [SamplesPerQuad-1:0] s2_src_alpha_d;  // source alpha at each channel's precision
  pixel_t [SamplesPerQuad-1:0] s2_src_alpha_q;
  pixel_t                      s2_konst_d;
  pixel_t                      s2_konst_alpha_d;
  pixel_t                      s2_konst_q;
  pixel_t                      s2_konst_alpha_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_konst
    logic [3:0] precision;
    assign precision = precision_of(fmt_i, channel);
    assign s2_konst_d[channel] = widen8(blend_i.constant[8*channel+:8], precision);
    assign s2_konst_alpha_d[channel] = widen8(blend_i.constant[31:24], precision);
  end

  // Only SRGB8_A8 has an alpha precision below that of the other channels.
  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_src
    unorm_t wide_alpha;

    assign wide_alpha = unorm_from16(color_i[sample][63:48], 12);

    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      assign s2_src_d[sample][channel] = from16(color_i[sample][16*channel+:16],
                                                precision_of(fmt_i, channel));
      assign s2_src_alpha_d[sample][channel] = (fmt_i == FMT_SRGB8_A8 && channel != 3) ?
          wide_alpha : s2_src_d[sample][3];
    end
  end

  pixel_t [SamplesPerQuad-1:0] s3_src_q;
  pixel_t [SamplesPerQuad-1:0] s3_src_alpha_q;
  pixel_t                      s3_konst_q;
  pixel_t                      s3_konst_alpha_q;
  pixel_t [SamplesPerQuad-1:0] s4_src_q;
  pixel_t [SamplesPerQuad-1:0] s4_src_alpha_q;
  pixel_t                      s4_konst_q;
  pixel_t                      s4_konst_alpha_q;

  always_ff @(posedge clk_i) begin
    s2_src_q         <= s2_src_d;
    s2_src_alpha_q   <= s2_src_alpha_d;
    s2_konst_q       <= s2_konst_d;
    s2_konst_alpha_q <= s2_konst_alpha_d;
    s3_src_q         <= s2_src_q;
    s3_src_alpha_q   <= s2_src_alpha_q;
    s3_konst_q       <= s2_konst_q;
    s3_konst_alpha_q <= s2_konst_alpha_q;
    s4_src_q         <= s3_src_q;
    s4_src_alpha_q   <= s3_src_alpha_q;
    s4_konst_q       <= s3_konst_q;
    s4_konst_alpha_q <= s3_konst_alpha_q;
  end

  // STAGE 3: DESTINATION DECODE
  // Every format is decoded with constant field positions and the slot's format picks one.
  pixel_t [SamplesPerQuad-1:0] s4_dst_d;
  pixel_t [SamplesPerQuad-1:0] s4_dst_q;
  pixel_t [SamplesPerQuad-1:0] s4_dst_alpha_d;  // stored alpha at each channel's precision
  pixel_t [SamplesPerQuad-1:0] s4_dst_alpha_q;

  function automatic unorm_t decode(input format_e fmt, input int unsigned channel,
                                    input logic [31:0] stored, input unorm_t linear);
    channel_fmt_t info;
    unorm_t       field;
    info = channel_fmt(fmt, channel);
    field = unorm_t'((stored >> info.offset) & ((32'd1 << info.bits) - 32'd1));
    if (!info.present) begin
      return (channel == 3) ? unorm_ones(32'(info.precision)) : '0;
    end
    if (info.srgb) begin
      return linear;
    end
    return unorm_t'(unorm_widen(16'(field), 32'(info.bits), 32'(info.precision)));
  endfunction

  // Stored alpha at the precision of the given channel
  function automatic unorm_t decode_alpha(input format_e fmt, input int unsigned channel,
                                          input logic [31:0] stored);
    return unorm_t'(unorm_widen(16'(decode(fmt, 3, stored, '0)),
                                32'(channel_fmt(fmt, 3).precision),
                                32'(channel_fmt(fmt, channel).precision)));
  endfunction

  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_dst
    logic   [           31:0] stored;
    unorm_t [NumChannels-2:0] linear;

    assign stored = dst_i[32*sample+:32];

    for (genvar channel = 0; channel < NumChannels - 1; channel++) begin : g_srgb
      logic [11:0] table_value;
      chr_srgb_dec_table u_dec (
          .code_i  (stored[8*channel+:8]),
          .linear_o(table_value)
      );
      assign linear[channel] = table_value;
    end

    always_comb begin
      s4_dst_d[sample] = '0;
      s4_dst_alpha_d[sample] = '0;
      for (int unsigned f = 0; f < NumTargetFormats; f++) begin
        if (s3_ctl_q.fmt == format_e'(f)) begin
          for (int unsigned channel = 0; channel < NumChannels; channel++) begin
            s4_dst_d[sample][channel] = decode(format_e'(f), channel, stored,
                                               linear[channel%3]);
            s4_dst_alpha_d[sample][channel] = decode_alpha(format_e'(f), channel, stored);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s4_dst_q       <= s4_dst_d;
    s4_dst_alpha_q <= s4_dst_alpha_d;
  end

  // STAGE 4: FACTORS
  pixel_t [SamplesPerQuad-1:0] s5_src_factor_d;
  pixel_t [SamplesPerQuad-1:0] s5_dst_factor_d;
  pixel_t [SamplesPerQuad-1:0] s5_src_factor_q;
  pixel_t [SamplesPerQuad-1:0] s5_dst_factor_q;
  pixel_t [SamplesPerQuad-1:0] s5_src_q;
  pixel_t [SamplesPerQuad-1:0] s5_dst_q;

  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_factor
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      blend_factor_e src_code;
      blend_factor_e dst_code;
      unorm_t        ones;

      assign src_code = (channel == 3) ? s4_ctl_q.blend.src_alpha : s4_ctl_q.blend.src_rgb;
      assign dst_code = (channel == 3) ? s4_ctl_q.blend.dst_alpha : s4_ctl_q.blend.dst_rgb;
      assign ones = unorm_ones(32'(precision_of(s4_ctl_q.fmt, channel)));
      assign s5_src_factor_d[sample][channel] = factor(
          src_code, channel, ones, s4_src_q[sample][channel], s4_dst_q[sample][channel],
          s4_src_alpha_q[sample][channel], s4_dst_alpha_q[sample][channel],
          s4_konst_q[channel], s4_konst_alpha_q[channel]);
      assign s5_dst_factor_d[sample][channel] = factor(
          dst_code, channel, ones, s4_src_q[sample][channel], s4_dst_q[sample][channel],
          s4_src_alpha_q[sample][channel], s4_dst_alpha_q[sample][channel],
          s4_konst_q[channel], s4_konst_alpha_q[channel]);
    end
  end

  always_ff @(posedge clk_i) begin
    s5_src_factor_q <= s5_src_factor_d;
    s5_dst_factor_q <= s5_dst_factor_d;
    s5_src_q        <= s4_src_q;
    s5_dst_q        <= s4_dst_q;
  end

  // STAGE 5: PRODUCTS
  logic   [SamplesPerQuad-1:0][NumChannels-1:0][ProductBits-1:0] s6_src_product_q;
  logic   [SamplesPerQuad-1:0][NumChannels-1:0][ProductBits-1:0] s6_dst_product_q;
  pixel_t [SamplesPerQuad-1:0]                                   s6_src_q;
  pixel_t [SamplesPerQuad-1:0]                                   s6_dst_q;

  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_product
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      always_ff @(posedge clk_i) begin
        s6_src_product_q[sample][channel] <= s5_src_q[sample][channel] *
            s5_src_factor_q[sample][channel];
        s6_dst_product_q[sample][channel] <= s5_dst_q[sample][channel] *
            s5_dst_factor_q[sample][channel];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s6_src_q <= s5_src_q;
    s6_dst_q <= s5_dst_q;
  end

  // STAGE 6: EQUATION
  // The equation and its rounding term are decoded in stage 5, so the wide selects below
  // start from flops. Both differences are formed beside their compares.
  typedef struct packed {
    logic               enable;
    logic               add;
    logic               sub;
    logic               rev_sub;
    logic               min;
    logic [SumBits-1:0] half;
  } equation_ctl_t;

  equation_ctl_t [NumChannels-1:0] s6_equation_q;

  for (genvar channel = 0; channel < NumChannels; channel++) begin : g_equation_ctl
    blend_eq_e equation;

    assign equation = (channel == 3) ? s5_ctl_q.blend.eq_alpha : s5_ctl_q.blend.eq_rgb;

    always_ff @(posedge clk_i) begin
      s6_equation_q[channel] <= '{
          enable: s5_ctl_q.blend.enable,
          add: (equation == BEQ_ADD),
          sub: (equation == BEQ_SUB),
          rev_sub: (equation == BEQ_REV_SUB),
          min: (equation == BEQ_MIN),
          half: SumBits'(1) << (precision_of(s5_ctl_q.fmt, channel) - 4'd1)
      };
    end
  end

  channel_sum_t [SamplesPerQuad-1:0][NumChannels-1:0] s7_sum_d;
  channel_sum_t [SamplesPerQuad-1:0][NumChannels-1:0] s7_sum_q;

  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_equation
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      equation_ctl_t      control;
      logic [SumBits-1:0] src_product;
      logic [SumBits-1:0] dst_product;
      logic [SumBits-1:0] total;
      logic [SumBits-1:0] src_minus_dst;
      logic [SumBits-1:0] dst_minus_src;
      unorm_t             src;
      unorm_t             dst;

      assign control = s6_equation_q[channel];
      assign src_product = SumBits'(s6_src_product_q[sample][channel]);
      assign dst_product = SumBits'(s6_dst_product_q[sample][channel]);
      assign total = src_product + dst_product + control.half;
      assign src_minus_dst = src_product - dst_product + control.half;
      assign dst_minus_src = dst_product - src_product + control.half;
      assign src = s6_src_q[sample][channel];
      assign dst = s6_dst_q[sample][channel];

      always_comb begin
        s7_sum_d[sample][channel] = '0;
        if (!control.enable) begin
          s7_sum_d[sample][channel].fixed = src;
        end else if (control.add) begin
          s7_sum_d[sample][channel].arith = 1'b1;
          s7_sum_d[sample][channel].sum = total;
        end else if (control.sub) begin
          s7_sum_d[sample][channel].arith = 1'b1;
          s7_sum_d[sample][channel].sum = (src_product < dst_product) ? control.half :
              src_minus_dst;
        end else if (control.rev_sub) begin
          s7_sum_d[sample][channel].arith = 1'b1;
          s7_sum_d[sample][channel].sum = (dst_product < src_product) ? control.half :
              dst_minus_src;
        end else if (control.min) begin
          s7_sum_d[sample][channel].fixed = (dst < src) ? dst : src;
        end else begin
          s7_sum_d[sample][channel].fixed = (dst > src) ? dst : src;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s7_sum_q <= s7_sum_d;
  end

  // STAGE 7: SCALING
  // div(x) = (x + 2^(B-1) + ((x + 2^(B-1)) >> B)) >> B, clamped to 2^B - 1
  pixel_t [SamplesPerQuad-1:0] s8_result_d;
  pixel_t [SamplesPerQuad-1:0] s8_result_q;

  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_scale
    for (genvar channel = 0; channel < NumChannels; channel++) begin : g_channel
      channel_sum_t       value;
      logic [3:0]         precision;
      logic [SumBits:0]   folded;
      logic [SumBits:0]   scaled;
      unorm_t             ones;

      assign value = s7_sum_q[sample][channel];
      assign precision = precision_of(s7_ctl_q.fmt, channel);
      assign ones = unorm_ones(32'(precision));

      always_comb begin
        case (precision)
          4'd12: begin
            folded = (SumBits + 1)'(value.sum) + (SumBits + 1)'(value.sum >> 12);
            scaled = folded >> 12;
          end
          4'd10: begin
            folded = (SumBits + 1)'(value.sum) + (SumBits + 1)'(value.sum >> 10);
            scaled = folded >> 10;
          end
          default: begin
            folded = (SumBits + 1)'(value.sum) + (SumBits + 1)'(value.sum >> 8);
            scaled = folded >> 8;
          end
        endcase
        if (!value.arith) begin
          s8_result_d[sample][channel] = value.fixed;
        end else if (scaled > (SumBits + 1)'(ones)) begin
          s8_result_d[sample][channel] = ones;
        end else begin
          s8_result_d[sample][channel] = unorm_t'(scaled);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s8_result_q <= s8_result_d;
  end

  // STAGE 8: STORE NARROWING AND SRGB ENCODE
  // (r * (2^n - 1) + t) >> B, with t = 2^(B-1), or the dither threshold of the pixel
  function automatic logic [31:0] store(input format_e fmt, input int unsigned channel,
                                        input unorm_t value, input logic [7:0] code,
                                        input logic dither, input logic [3:0] rank);
    channel_fmt_t info;
    logic [23:0]  threshold;
    /* verilator lint_off UNUSEDSIGNAL */  // the top bits only carry the sum
    logic [23:0]  scaled;
    /* verilator lint_on UNUSEDSIGNAL */
    unorm_t       narrowed;
    unorm_t       field;
    info = channel_fmt(fmt, channel);
    threshold = dither ? (24'({rank, 1'b1}) << (info.precision - 4'd5)) :
        (24'd1 << (info.precision - 4'd1));
    scaled = ((24'(value) << info.bits) - 24'(value) + threshold) >> info.precision;
    narrowed = unorm_t'(scaled);
    if (!info.present) begin
      field = '0;
    end else if (info.srgb) begin
      field = unorm_t'(code);
    end else if (info.bits != info.precision) begin
      field = narrowed;
    end else begin
      field = value;
    end
    return 32'(field) << info.offset;
  endfunction

  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_store
    localparam int unsigned Pixel = sample / 4;

    logic [3:0]                  rank;
    logic [NumChannels-2:0][7:0] code;

    assign rank = dither_rank({s8_ctl_q.quad_y_odd, 1'(Pixel >> 1)},
                              {s8_ctl_q.quad_x_odd, 1'(Pixel & 1)});

    for (genvar channel = 0; channel < NumChannels - 1; channel++) begin : g_srgb
      chr_srgb_enc_table u_enc (
          .linear_i(s8_result_q[sample][channel]),
          .code_o  (code[channel])
      );
    end

    always_comb begin
      result_o[32*sample+:32] = '0;
      for (int unsigned f = 0; f < NumTargetFormats; f++) begin
        if (s8_ctl_q.fmt == format_e'(f)) begin
          for (int unsigned channel = 0; channel < NumChannels; channel++) begin
            result_o[32*sample+:32] = result_o[32*sample+:32] | store(
                format_e'(f), channel, s8_result_q[sample][channel], code[channel%3],
                s8_ctl_q.dither, rank);
          end
        end
      end
    end
  end

endmodule
