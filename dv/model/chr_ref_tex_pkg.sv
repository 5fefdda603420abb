package chr_ref_tex_pkg;

  // Plain integer arithmetic on texel fields, so width growth and unused bits are expected.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  import chr_pkg::*;

  typedef logic signed [127:0] tex_wide_t;

  // Up to four texels of one level, c00, c10, c01 and c11 for linear filtering.
  typedef struct {
    logic [63:0] raw[4];
    int          count;
    int          fu;
    int          fv;
  } tex_taps_t;

  // FORMAT GEOMETRY
  function automatic int tex_texel_bytes(input logic [3:0] format);
    case (format)
      FMT_R8: return 1;
      FMT_RGB565, FMT_RGBA4, FMT_RG8: return 2;
      FMT_RGBA16F: return 8;
      default: return 4;
    endcase
  endfunction

  function automatic int tex_block_width(input logic [3:0] format);
    return (tex_texel_bytes(format) <= 2) ? 8 : 4;
  endfunction

  function automatic int tex_block_height(input logic [3:0] format);
    case (tex_texel_bytes(format))
      1: return 8;
      2, 4: return 4;
      default: return 2;
    endcase
  endfunction

  // UNORM WIDTHS
  // Repeats the n-bit pattern from the top until m bits are filled.
  function automatic longint tex_widen(input longint value, input int from_bits,
                                       input int to_bits);
    longint result;
    int position;
    result = 0;
    position = to_bits;
    while (position > 0) begin
      if (position >= from_bits) result |= value << (position - from_bits);
      else result |= value >> (from_bits - position);
      position -= from_bits;
    end
    return result;
  endfunction

  // Filter precision F of one channel (R, G, B, A).
  function automatic int tex_filter_bits(input logic [3:0] format, input int channel);
    case (format)
      FMT_SRGB8_A8: return (channel == 3) ? 8 : 12;
      FMT_RGB10A2: return (channel == 3) ? 8 : 10;
      FMT_D24S8: return 24;
      default: return 8;
    endcase
  endfunction

  // SRGB
  // Both tables are computed in real arithmetic and refused where the rounding is too close to
  // call, like the log2 table.
  function automatic int tex_round_half_up(input real value, input string what, input int index);
    real floor_value;
    floor_value = $floor(value + 0.5);
    if (value + 0.5 - floor_value < 1.0e-9 || value + 0.5 - floor_value > 1.0 - 1.0e-9) begin
      $fatal(1, "%s entry %0d is not exactly determined", what, index);
    end
    return int'(floor_value);
  endfunction

  function automatic int tex_srgb_decode(input int code);
    /* verilator no_inline_task */
    real x;
    real linear;
    x = real'(code) / 255.0;
    if (x <= 0.04045) linear = x / 12.92;
    else linear = $pow((x + 0.055) / 1.055, 2.4);
    return tex_round_half_up(4095.0 * linear, "sRGB decode", code);
  endfunction

  function automatic int tex_srgb_encode(input int level);
    /* verilator no_inline_task */
    real y;
    real code;
    y = real'(level) / 4095.0;
    if (y <= 0.0031308) code = 12.92 * y;
    else code = 1.055 * $pow(y, 1.0 / 2.4) - 0.055;
    return tex_round_half_up(255.0 * code, "sRGB encode", level);
  endfunction

  function automatic int tex_srgb(input int code);
    return tex_srgb_decode(code & 255);
  endfunction

  // FP32 bits of a real, to nearest with ties to even. The tests use it for coordinates of
  // moderate size, so denormals and overflow are not handled.
  function automatic logic [31:0] tex_real_to_fp32(input real value);
    /* verilator no_inline_task */
    logic [63:0] bits;
    logic [52:0] mant;
    logic [23:0] kept;
    logic [28:0] rest;
    int exponent;
    if (value == 0.0) return 32'h0;
    bits = $realtobits(value);
    mant = {1'b1, bits[51:0]};
    exponent = int'(bits[62:52]) - 1023 + 127;
    kept = mant[52:29];
    rest = mant[28:0];
    if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && kept[0])) begin
      if (kept == 24'hFF_FFFF) begin
        kept = 24'h80_0000;
        exponent++;
      end else kept = kept + 1;
    end
    return {bits[63], 8'(exponent), kept[22:0]};
  endfunction

  // FP16
  function automatic bit tex_fp16_nan(input logic [15:0] value);
    return value[14:10] == 5'h1F && value[9:0] != 0;
  endfunction

  function automatic bit tex_fp16_inf(input logic [15:0] value);
    return value[14:10] == 5'h1F && value[9:0] == 0;
  endfunction

  // A finite value as a signed integer count of 2^-24.
  function automatic longint tex_fp16_fixed(input logic [15:0] value);
    longint magnitude;
    if (value[14:10] == 0) magnitude = longint'(value[9:0]);
    else magnitude = longint'({1'b1, value[9:0]}) << (int'(value[14:10]) - 1);
    return value[15] ? -magnitude : magnitude;
  endfunction

  // FP16 of sum * 2^-shift, to nearest with ties to even, denormals kept, zero as +0.
  function automatic logic [15:0] tex_fp16_round(input tex_wide_t sum, input int shift);
    /* verilator no_inline_task */
    tex_wide_t magnitude;
    tex_wide_t kept;
    tex_wide_t rest;
    tex_wide_t half;
    bit negative;
    int lead;
    int quantum;
    int drop;
    int biased;
    if (sum == 0) return 16'h0000;
    negative = sum < 0;
    magnitude = negative ? -sum : sum;
    lead = 0;
    for (int i = 0; i < 127; i++) if (magnitude[i]) lead = i;

    // Quantum 2^quantum: 10 bits below the leading one, or 2^-24 for denormals
    quantum = lead - shift - 10;
    if (quantum < -24) quantum = -24;
    drop = quantum + shift;
    if (drop <= 0) kept = magnitude <<< (-drop);
    else begin
      kept = magnitude >>> drop;
      rest = magnitude - (kept <<< drop);
      half = tex_wide_t'(1) <<< (drop - 1);
      if (rest > half || (rest == half && kept[0])) kept = kept + 1;
    end
    if (kept == 0) return 16'h0000;
    if (kept >= 2048) begin
      kept = kept >>> 1;
      quantum++;
    end

    // kept holds 11 bits for normals and fewer at quantum -24, which encodes as it is
    if (quantum == -24) return {negative, 15'(kept)};
    biased = quantum + 25;
    if (biased >= 31) return {negative, 15'h7C00};
    return {negative, 5'(biased), 10'(kept - 1024)};
  endfunction

  // TEXEL DECODE
  // Channels of a unorm, sRGB or depth texel at the filter precision, defaults included.
  function automatic void tex_decode(input logic [3:0] format, input logic [63:0] raw,
                                     output longint channel[4]);
    /* verilator no_inline_task */
    channel[0] = 0;
    channel[1] = 0;
    channel[2] = 0;
    channel[3] = 255;
    case (format)
      FMT_RGBA8: for (int c = 0; c < 4; c++) channel[c] = longint'(raw[8*c+:8]);
      FMT_SRGB8_A8: begin
        for (int c = 0; c < 3; c++) channel[c] = longint'(tex_srgb(int'(raw[8*c+:8])));
        channel[3] = longint'(raw[31:24]);
      end
      FMT_RGB565: begin
        channel[0] = tex_widen(longint'(raw[15:11]), 5, 8);
        channel[1] = tex_widen(longint'(raw[10:5]), 6, 8);
        channel[2] = tex_widen(longint'(raw[4:0]), 5, 8);
      end
      FMT_RGBA4: begin
        channel[0] = tex_widen(longint'(raw[15:12]), 4, 8);
        channel[1] = tex_widen(longint'(raw[11:8]), 4, 8);
        channel[2] = tex_widen(longint'(raw[7:4]), 4, 8);
        channel[3] = tex_widen(longint'(raw[3:0]), 4, 8);
      end
      FMT_RGB10A2: begin
        channel[0] = longint'(raw[9:0]);
        channel[1] = longint'(raw[19:10]);
        channel[2] = longint'(raw[29:20]);
        channel[3] = tex_widen(longint'(raw[31:30]), 2, 8);
      end
      FMT_R8: channel[0] = longint'(raw[7:0]);
      FMT_RG8: begin
        channel[0] = longint'(raw[7:0]);
        channel[1] = longint'(raw[15:8]);
      end
      FMT_D24S8: channel[0] = longint'(raw[23:0]);
      default: ;
    endcase
  endfunction

  // LEVEL FILTER
  // Per channel, the nearest texel or the rounded bilinear mean, at the filter precision.
  function automatic void tex_level_unorm(input logic [3:0] format, input tex_taps_t taps,
                                          output longint value[4]);
    /* verilator no_inline_task */
    longint texel[4][4];
    for (int i = 0; i < taps.count; i++) tex_decode(format, taps.raw[i], texel[i]);
    for (int c = 0; c < 4; c++) begin
      longint top;
      longint bottom;
      if (taps.count == 1) begin
        value[c] = texel[0][c];
        continue;
      end
      top = texel[0][c] * (256 - taps.fu) + texel[1][c] * taps.fu;
      bottom = texel[2][c] * (256 - taps.fu) + texel[3][c] * taps.fu;
      value[c] = (top * (256 - taps.fv) + bottom * taps.fv + 32768) >> 16;
    end
  endfunction

  // Weight of tap i out of 65536.
  function automatic longint tex_tap_weight(input tex_taps_t taps, input int index);
    longint wu;
    longint wv;
    if (taps.count == 1) return 65536;
    wu = (index & 1) ? taps.fu : 256 - taps.fu;
    wv = (index & 2) ? taps.fv : 256 - taps.fv;
    return wu * wv;
  endfunction

  // RGBA16F accumulation of one channel: exact sum of weight * value in 2^-24 units, and the
  // specials seen.
  typedef struct {
    tex_wide_t sum;
    bit        nan;
    bit        pos_inf;
    bit        neg_inf;
  } tex_fp16_acc_t;

  function automatic void tex_fp16_add(inout tex_fp16_acc_t acc, input logic [15:0] value,
                                       input longint weight);
    if (tex_fp16_nan(value)) acc.nan = 1'b1;
    else if (tex_fp16_inf(value)) begin
      if (value[15]) acc.neg_inf = 1'b1;
      else acc.pos_inf = 1'b1;
    end else acc.sum += tex_wide_t'(weight) * tex_wide_t'(tex_fp16_fixed(value));
  endfunction

  function automatic logic [15:0] tex_fp16_result(input tex_fp16_acc_t acc, input int shift);
    if (acc.nan || (acc.pos_inf && acc.neg_inf)) return 16'h7E00;
    if (acc.pos_inf) return 16'h7C00;
    if (acc.neg_inf) return 16'hFC00;
    return tex_fp16_round(acc.sum, shift + 24);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endpackage
