// Decodes one texel into unorm channels at filter precision and FP16 terms.
module chr_tex_decode
  import chr_pkg::*;
  import chr_tex_filter_pkg::*;
(
    input  format_e                 format_i,
    input  logic         [63:0]     texel_i,
    output unorm_texel_t            unorm_o,
    output half_term_t   [3:0]      half_o,
    output half_flags_t  [3:0]      flags_o
);

  // SRGB TABLES
  logic [2:0][11:0] linear;

  for (genvar c = 0; c < 3; c++) begin : g_srgb
    chr_srgb_dec_table u_dec (
        .code_i  (texel_i[8*c+:8]),
        .linear_o(linear[c])
    );
  end

  // UNORM CHANNELS
  always_comb begin
    unorm_o = '0;
    unorm_o.a = 8'hFF;
    unique case (format_i)
      FMT_SRGB8_A8: begin
        unorm_o.r = RedBits'(linear[0]);
        unorm_o.g = linear[1];
        unorm_o.b = linear[2];
        unorm_o.a = texel_i[31:24];
      end
      FMT_RGB565: begin
        unorm_o.r = RedBits'(8'(unorm_widen(16'(texel_i[15:11]), 5, 8)));
        unorm_o.g = GreenBits'(8'(unorm_widen(16'(texel_i[10:5]), 6, 8)));
        unorm_o.b = BlueBits'(8'(unorm_widen(16'(texel_i[4:0]), 5, 8)));
      end
      FMT_RGBA4: begin
        unorm_o.r = RedBits'(8'(unorm_widen(16'(texel_i[15:12]), 4, 8)));
        unorm_o.g = GreenBits'(8'(unorm_widen(16'(texel_i[11:8]), 4, 8)));
        unorm_o.b = BlueBits'(8'(unorm_widen(16'(texel_i[7:4]), 4, 8)));
        unorm_o.a = 8'(unorm_widen(16'(texel_i[3:0]), 4, 8));
      end
      FMT_RGB10A2: begin
        unorm_o.r = RedBits'(texel_i[9:0]);
        unorm_o.g = GreenBits'(texel_i[19:10]);
        unorm_o.b = BlueBits'(texel_i[29:20]);
        unorm_o.a = 8'(unorm_widen(16'(texel_i[31:30]), 2, 8));
      end
      FMT_R8: begin
        unorm_o.r = RedBits'(texel_i[7:0]);
      end
      FMT_RG8: begin
        unorm_o.r = RedBits'(texel_i[7:0]);
        unorm_o.g = GreenBits'(texel_i[15:8]);
      end
      FMT_D24S8: begin
        unorm_o.r = texel_i[23:0];
        unorm_o.a = '0;
      end
      FMT_RGBA16F: begin
        unorm_o.a = '0;
      end
      default: begin
        unorm_o.r = RedBits'(texel_i[7:0]);
        unorm_o.g = GreenBits'(texel_i[15:8]);
        unorm_o.b = BlueBits'(texel_i[23:16]);
        unorm_o.a = texel_i[31:24];
      end
    endcase
  end

  // FP16 TERMS
  // A denormal has the shift of the smallest normal and no hidden bit.
  always_comb begin
    for (int c = 0; c < 4; c++) begin
      logic [15:0] value;
      logic [4:0] exponent;
      logic [9:0] fraction;
      value = texel_i[16*c+:16];
      exponent = value[14:10];
      fraction = value[9:0];
      half_o[c].sign = value[15];
      half_o[c].shift = (exponent == 5'd0) ? 5'd0 : exponent - 5'd1;
      half_o[c].mant = {exponent != 5'd0, fraction};
      flags_o[c].nan = (exponent == 5'd31) && (fraction != '0);
      flags_o[c].pos_inf = (exponent == 5'd31) && (fraction == '0) && !value[15];
      flags_o[c].neg_inf = (exponent == 5'd31) && (fraction == '0) && value[15];
      if (exponent == 5'd31) begin
        half_o[c].mant = '0;
      end
    end
  end

endmodule
