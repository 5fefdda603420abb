package chr_shader_pkg;

  import chr_pkg::*;

  // Every program takes the whole quad and uses the fields it needs, and the program numbers
  // are named for the tests and the reference model.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */

  // PROGRAMS
  localparam logic [7:0] ProgFlat = 8'd0;
  localparam logic [7:0] ProgBary = 8'd1;
  localparam logic [7:0] ProgTexture = 8'd2;
  localparam logic [7:0] ProgDiscard = 8'd3;
  localparam logic [7:0] ProgDepth = 8'd4;
  localparam logic [7:0] ProgWide = 8'd5;

  typedef color_t [3:0] texels_t;

  function automatic bit uses_texture(input logic [7:0] program_id);
    return program_id == ProgTexture;
  endfunction

  function automatic int unsigned texture_unit(input int unsigned lane);
    return lane % NumTexUnits;
  endfunction

  function automatic logic [15:0] pixel_x(input shader_quad_t quad, input int unsigned pixel);
    return quad.x + 16'(pixel & 1);
  endfunction

  function automatic logic [15:0] pixel_y(input shader_quad_t quad, input int unsigned pixel);
    return quad.y + 16'(pixel >> 1);
  endfunction

  // FP32 bits of (coord + 0.5) * 2^-shift, negated on request. The value is (2 coord + 1) *
  // 2^-(shift + 1), an odd integer of at most 17 bits, so it is exact.
  function automatic logic [31:0] half_texel_fp32(input logic [15:0] coord, input logic [3:0] shift,
                                                  input bit negate);
    /* verilator no_inline_task */  // pure, called from many places
    logic [16:0] odd;
    int unsigned lead;
    logic [7:0] exponent;
    logic [22:0] fraction;
    logic [39:0] aligned;
    odd = {coord, 1'b1};
    lead = 0;
    for (int bit_index = 0; bit_index < 17; bit_index++) begin
      if (odd[bit_index]) lead = bit_index;
    end
    exponent = 8'(127 + lead - 32'(shift) - 1);
    aligned = 40'(odd) << (23 - lead);
    fraction = aligned[22:0];
    return {negate, exponent, fraction};
  endfunction

  // The texture request of a TEXTURE quad, with the tag the shader core picked.
  function automatic tex_req_t texture_request(input shader_quad_t quad,
                                               input logic [TexTagWidth-1:0] tag);
    /* verilator no_inline_task */  // pure, called from many places
    tex_req_t request;
    logic [31:0] constant;
    constant = quad.constant;
    request.tag = tag;
    request.ctx = quad.ctx;
    request.desc = constant[7:0];
    request.explicit_lod = constant[24];
    request.lod = 16'(signed'(constant[23:16])) <<< 4;
    for (int pixel = 0; pixel < 4; pixel++) begin
      request.s[pixel] = half_texel_fp32(pixel_x(quad, pixel), constant[11:8], constant[25]);
      request.t[pixel] = half_texel_fp32(pixel_y(quad, pixel), constant[15:12], constant[26]);
    end
    return request;
  endfunction

  // An RGBA8 color in the return's 16-bit channels, each byte v as v * 257.
  function automatic color_t widen_rgba8(input logic [31:0] value);
    color_t result;
    for (int channel = 0; channel < 4; channel++) begin
      result[16*channel+:16] = {2{value[8*channel+:8]}};
    end
    return result;
  endfunction

  // Color of one sample. texel is used by TEXTURE only.
  function automatic color_t sample_color(input shader_quad_t quad, input texels_t texel,
                                               input int unsigned pixel, input int unsigned sample);
    /* verilator no_inline_task */  // pure, called from many places
    logic [31:0] constant;
    int b0;
    int b1;
    int b2;
    logic [7:0] red;
    logic [7:0] green;
    logic [7:0] blue;
    constant = quad.constant;
    case (quad.program_id)
      ProgBary: begin
        b1 = int'(quad.b1[pixel]);
        b2 = int'(quad.b2[pixel]);
        b0 = 65536 - b1 - b2;
        if (b0 < 0) b0 = 0;
        red = ((b0 >> 8) > 255) ? 8'd255 : 8'(b0 >> 8);
        green = ((b1 >> 8) > 255) ? 8'd255 : 8'(b1 >> 8);
        blue = ((b2 >> 8) > 255) ? 8'd255 : 8'(b2 >> 8);
        return widen_rgba8({constant[31:24], blue, green, red});
      end
      ProgTexture: return texel[pixel];
      ProgDiscard: return widen_rgba8({8'hFF, constant[23:0]});
      ProgDepth: return widen_rgba8({8'hFF, 8'h80, quad.prim_id[15:8], quad.prim_id[7:0]});
      ProgWide: return {constant[31:16], quad.prim_id[15:0], constant[31:16], constant[15:0]};
      default: return widen_rgba8(constant);
    endcase
  endfunction

  function automatic logic discards_sample(input shader_quad_t quad, input int unsigned pixel,
                                           input int unsigned sample);
    /* verilator no_inline_task */  // pure, called from many places
    int unsigned index;
    logic [7:0] pattern;
    if (quad.program_id != ProgDiscard) return 1'b0;
    pattern = quad.constant[31:24];
    index = (4 * pixel + sample + (int'(quad.x) >> 1) + (int'(quad.y) >> 1)) & 7;
    return pattern[index];
  endfunction

  // Depth of one pixel. Programs other than DEPTH return zero, which the block uses only
  // when the state says that the shader writes depth.
  function automatic depth_t pixel_depth(input shader_quad_t quad, input int unsigned pixel);
    /* verilator no_inline_task */  // pure, called from many places
    logic [31:0] constant;
    constant = quad.constant;
    if (quad.program_id != ProgDepth) return '0;
    return depth_t'(constant[23:0] + 24'(pixel) * 24'(constant[31:24]));
  endfunction

  // The whole return of a quad.
  function automatic shader_ret_t shade(input shader_quad_t quad, input texels_t texel);
    /* verilator no_inline_task */  // pure, called from many places
    shader_ret_t result;
    result.tag = quad.tag;
    for (int pixel = 0; pixel < 4; pixel++) begin
      result.depth[pixel] = pixel_depth(quad, pixel);
      for (int sample = 0; sample < 4; sample++) begin
        result.color[4*pixel+sample] = sample_color(quad, texel, pixel, sample);
        result.discard[4*pixel+sample] = discards_sample(quad, pixel, sample);
      end
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
