// Reference models of the target formats for the tile buffer testbenches.
package tb_chr_tile_buf_model_pkg;
  import chr_pkg::*;

  // UNORM
  function automatic logic [31:0] unorm_mean(input logic [127:0] samples, input format_e format);
    int low[4];
    int width[4];
    int count;
    logic [31:0] pixel;
    case (format)
      FMT_RGB565: begin
        low = '{0, 5, 11, 0};
        width = '{5, 6, 5, 0};
        count = 3;
      end
      FMT_RGBA4: begin
        low = '{0, 4, 8, 12};
        width = '{4, 4, 4, 4};
        count = 4;
      end
      FMT_RGB10A2: begin
        low = '{0, 10, 20, 30};
        width = '{10, 10, 10, 2};
        count = 4;
      end
      FMT_R8: begin
        low = '{0, 0, 0, 0};
        width = '{8, 0, 0, 0};
        count = 1;
      end
      FMT_RG8: begin
        low = '{0, 8, 0, 0};
        width = '{8, 8, 0, 0};
        count = 2;
      end
      default: begin
        low = '{0, 8, 16, 24};
        width = '{8, 8, 8, 8};
        count = 4;
      end
    endcase
    pixel = '0;
    for (int channel = 0; channel < count; channel++) begin
      int total;
      total = 2;
      for (int sample = 0; sample < 4; sample++) begin
        total += int'((samples[32*sample+:32] >> low[channel]) & ((32'd1 << width[channel]) - 1));
      end
      pixel |= 32'(total / 4) << low[channel];
    end
    return pixel;
  endfunction

  // Bytes of the stored pixel that the result must match
  function automatic logic [31:0] stored_mask(input format_e format);
    case (format)
      FMT_R8:                         return 32'h0000_00FF;
      FMT_RGB565, FMT_RGBA4, FMT_RG8: return 32'h0000_FFFF;
      default:                        return 32'hFFFF_FFFF;
    endcase
  endfunction

  // SRGB
  function automatic int decode(input int code);
    real x;
    real y;
    x = real'(code) / 255.0;
    y = (x <= 0.04045) ? x / 12.92 : ((x + 0.055) / 1.055) ** 2.4;
    return int'($floor(4095.0 * y + 0.5));
  endfunction

  function automatic int encode(input int linear);
    real y;
    real x;
    y = real'(linear) / 4095.0;
    x = (y <= 0.0031308) ? 12.92 * y : 1.055 * (y ** (1.0 / 2.4)) - 0.055;
    return int'($floor(255.0 * x + 0.5));
  endfunction

  function automatic logic [31:0] srgb_mean(input logic [127:0] samples);
    logic [31:0] pixel;
    pixel = unorm_mean(samples, FMT_RGBA8);
    for (int channel = 0; channel < 3; channel++) begin
      int total;
      total = 2;
      for (int sample = 0; sample < 4; sample++) begin
        total += decode(int'(samples[32*sample+8*channel+:8]));
      end
      pixel[8*channel+:8] = 8'(encode(total / 4));
    end
    return pixel;
  endfunction

  // FP16
  // Powers of two by steps, because Verilator 5.052 stops on a real base raised to an int.
  function automatic real power_of_two(input int exponent);
    real value;
    value = 1.0;
    for (int step = 0; step < exponent; step++) value = value * 2.0;
    for (int step = 0; step > exponent; step--) value = value / 2.0;
    return value;
  endfunction

  function automatic real half_value(input logic [15:0] value);
    real magnitude;
    if (value[14:10] == 5'd0) begin
      magnitude = 0.0;
    end else begin
      magnitude = (1.0 + real'(value[9:0]) / 1024.0) * power_of_two(int'(value[14:10]) - 15);
    end
    return value[15] ? -magnitude : magnitude;
  endfunction

  function automatic logic [15:0] half_mean(input logic [3:0][15:0] values);
    bit  nan;
    bit  pos_inf;
    bit  neg_inf;
    bit  all_neg_zero;
    real total;
    real magnitude;
    real scaled;
    real kept;
    bit  sign;
    int  exponent;
    nan = 0;
    pos_inf = 0;
    neg_inf = 0;
    all_neg_zero = 1;
    total = 0.0;
    foreach (values[index]) begin
      if (values[index][14:10] == 5'd31) begin
        if (values[index][9:0] != 0) begin
          nan = 1;
        end else if (values[index][15]) begin
          neg_inf = 1;
        end else begin
          pos_inf = 1;
        end
      end else begin
        total += half_value(values[index]);
      end
      if (!(values[index][15] && values[index][14:10] == 5'd0)) begin
        all_neg_zero = 0;
      end
    end
    if (nan || (pos_inf && neg_inf)) begin
      return 16'h7E00;
    end
    if (pos_inf) begin
      return 16'h7C00;
    end
    if (neg_inf) begin
      return 16'hFC00;
    end
    if (total == 0.0) begin
      return {all_neg_zero, 15'd0};
    end
    sign = (total < 0.0);
    magnitude = (sign ? -total : total) / 4.0;
    exponent = 0;
    while (magnitude >= power_of_two(exponent + 1)) begin
      exponent++;
    end
    while (magnitude < power_of_two(exponent)) begin
      exponent--;
    end
    scaled = magnitude / power_of_two(exponent - 10);
    kept = $floor(scaled);
    if ((scaled - kept > 0.5) || ((scaled - kept == 0.5) && (int'(kept) % 2 == 1))) begin
      kept += 1.0;
    end
    if (kept == 2048.0) begin
      kept = 1024.0;
      exponent++;
    end
    if (exponent < -14) begin
      return {sign, 15'd0};
    end
    if (exponent > 15) begin
      return {sign, 15'h7C00};
    end
    return {sign, 5'(exponent + 15), 10'(int'(kept) - 1024)};
  endfunction

  function automatic logic [31:0] narrow_mean(input logic [127:0] samples, input format_e format);
    return (format == FMT_SRGB8_A8) ? srgb_mean(samples) : unorm_mean(samples, format);
  endfunction

  // Resolved pixel of four samples held as 64-bit fields (the low 32 bits for narrow formats)
  function automatic logic [63:0] resolve_pixel(input logic [3:0][63:0] samples,
                                                input format_e format);
    logic [63:0] pixel;
    if (format == FMT_RGBA16F) begin
      for (int channel = 0; channel < 4; channel++) begin
        logic [3:0][15:0] values;
        for (int sample = 0; sample < 4; sample++) begin
          values[sample] = samples[sample][16*channel+:16];
        end
        pixel[16*channel+:16] = half_mean(values);
      end
    end else begin
      pixel = 64'(narrow_mean({samples[3][31:0], samples[2][31:0], samples[1][31:0],
                               samples[0][31:0]}, format));
    end
    return pixel;
  endfunction

  function automatic int bytes_of(input format_e format);
    case (format)
      FMT_R8:                         return 1;
      FMT_RGB565, FMT_RGBA4, FMT_RG8: return 2;
      FMT_RGBA16F:                    return 8;
      default:                        return 4;
    endcase
  endfunction

endpackage
