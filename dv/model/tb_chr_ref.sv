// Checks the reference model against hand-computed cases.
module tb_chr_ref;

  import chr_pkg::*;
  import chr_tb_pkg::*;
  import chr_shader_pkg::*;
  import chr_ref_pkg::*;
  import chr_ref_tex_pkg::*;
  import chr_scene_pkg::*;

  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off UNUSEDSIGNAL */

  int unsigned passed_count;
  int unsigned failed_count;

  function automatic void check(input bit condition, input string text);
    if (condition) passed_count++;
    else begin
      failed_count++;
      $display("ERROR: %s", text);
    end
  endfunction

  function automatic longint absolute(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Renders a one-pass scene and returns the model's result.
  function automatic ref_result_t render(ref image_t image, inout scene_t scene);
    ref_ctx_t ring;
    ring = build_scene(image, scene, 0);
    return run_context(image, ring);
  endfunction

  function automatic logic [31:0] pixel(const ref image_t image, input scene_pass_t pass, input int x,
                                        input int y);
    return image_word(image, pass.color_base + addr_t'(y) * pass.color_pitch + addr_t'(4 * x));
  endfunction

  function automatic logic [31:0] depth_word(const ref image_t image, input scene_pass_t pass,
                                             input int x, input int y, input int sample);
    int tile;
    tile = (y / 32) * ((int'(pass.width) + 31) / 32) + x / 32;
    return image_word(image, pass.depth_base + addr_t'(TileBytesDepth * tile +
                                                       depth_offset(x % 32, y % 32, sample)));
  endfunction

  // LOOKUP TABLES
  task automatic test_tables();
    longint mant;
    int exponent;
    check(recip_table(0) == 64'd16777215, "T[0]");
    check(recip_table(1) == 64'd16760847, "T[1]");
    check(recip_table(1024) == 64'd8388608, "T[1024]");
    recip(64'd1, mant, exponent);
    check(mant == 64'd16777215 && exponent == 0, $sformatf("recip(1) = %0d, %0d", mant, exponent));
    recip(64'd3, mant, exponent);
    check(mant == 64'd11184810 && exponent == 1, $sformatf("recip(3) = %0d, %0d", mant, exponent));
    recip(64'd1 << 40, mant, exponent);
    check(mant == 64'd16777215 && exponent == 40, "recip(2^40)");
    // 1025 = 2^10 + 1: index 1 and no fraction
    recip(64'd1025, mant, exponent);
    check(mant == 64'd16760847 && exponent == 10, $sformatf("recip(1025) = %0d", mant));
    // 2049 = 2^11 + 1: index 0 and f = 2048, so m = T0 - (D0 * 2048 >> 12)
    recip(64'd2049, mant, exponent);
    check(mant == 64'd16777215 - ((64'd16777215 - 64'd16760847) * 2048 >> 12),
          $sformatf("recip(2049) = %0d", mant));
    check(log_table(0) == 0 && log_table(128) == 150 && log_table(255) == 255, "log table");
    check(log2_fixed(64'd1) == 0, "log2(1)");
    check(log2_fixed(64'd2) == 256, "log2(2)");
    check(log2_fixed(64'd3) == 406, "log2(3)");
    check(log2_fixed(64'd65536) == 4096, "log2(2^16)");
    check(log2_fixed(64'd393216) == 18 * 256 + 150, "log2(3 * 2^17)");
    check(div255(255 * 255) == 255 && div255(0) == 0 && div255(7650) == 30, "div255");
    check(fp32_to_fixed(32'h3F00_0000) == 32768, "0.5 to fixed");
    check(fp32_to_fixed(32'hBF00_0000) == -32768, "-0.5 to fixed");
    check(fp32_to_fixed(32'h2EDB_E6FF) == 0, "1e-10 to fixed");
    check(fp32_to_fixed(32'hAEDB_E6FF) == -1, "-1e-10 to fixed");
    check(fp32_to_fixed(32'h501502F9) == 64'sd2147483647, "1e10 to fixed");
    check(fp32_to_fixed(32'hD01502F9) == -64'sd2147483648, "-1e10 to fixed");
    check(fp32_to_fixed(32'h7FC0_0000) == 0, "NaN to fixed");
    check(fp32_to_fixed(32'h0000_0001) == 0, "denormal to fixed");
    check(fp32_to_fixed(32'h3FC0_0000) == 98304, "1.5 to fixed");
    check(fp32_to_fixed(32'h3EAA_AAAB) == 21845, "1/3 to fixed");
    check(fp32_to_fixed(32'hBEAA_AAAB) == -21846, "-1/3 to fixed");
    check(iw_to_fp32(64'h80_0000, 127) == 32'h3F80_0000, "iw 2^23 at e 127 is 1.0");
    check(iw_to_fp32(64'h40_0000, 127) == 32'h3F00_0000, "iw 2^22 at e 127 is 0.5");
    check(iw_to_fp32(64'd1, 10) == 32'h0, "iw underflow to zero");
  endtask

  // BLENDING, DEPTH AND STENCIL
  function automatic logic [31:0] blend8(input blend_t state, input logic [31:0] src,
                                         input logic [31:0] dst);
    return 32'(blend(state, FMT_RGBA8, widen_rgba8(src), stored_t'(dst), 0, 0));
  endfunction

  task automatic test_blend_units();
    blend_t state;
    logic [31:0] stored;
    zs_state_t zs;
    state = state_default(0).blend;
    check(blend8(state, 32'h11223344, 32'h55667788) == 32'h11223344, "blend off");
    state.write_mask = 4'b0101;
    check(blend8(state, 32'h11223344, 32'h55667788) == 32'h55227744, "color mask");
    state = state_default(0).blend;
    state.enable = 1'b1;
    state.src_rgb = BF_SRC_ALPHA;
    state.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
    state.src_alpha = BF_ONE;
    state.dst_alpha = BF_ZERO;
    check(blend8(state, 32'h8000_00C8, 32'h0000_0064) == 32'h8000_0096, "alpha blend 150");
    state.eq_rgb = BEQ_SUB;
    state.src_rgb = BF_ONE;
    state.dst_rgb = BF_ONE;
    check(blend8(state, 32'h8010_20C8, 32'h0020_1064) == 32'h8000_1064, "subtract");
    state.eq_rgb = BEQ_REV_SUB;
    check(blend8(state, 32'h8010_20C8, 32'h0020_1064) == 32'h8010_0000, "reverse subtract");
    state.eq_rgb = BEQ_MIN;
    state.eq_alpha = BEQ_MAX;
    check(blend8(state, 32'h8010_20C8, 32'h9020_1064) == 32'h9010_1064, "min and max");
    state.eq_rgb = BEQ_ADD;
    state.eq_alpha = BEQ_ADD;
    state.src_rgb = BF_SRC_ALPHA_SATURATE;
    state.src_alpha = BF_SRC_ALPHA_SATURATE;
    state.dst_rgb = BF_ZERO;
    state.dst_alpha = BF_ZERO;
    // f = min(0xC0, 255 - 0x80) = 0x7F for RGB, 255 for A
    check(blend8(state, 32'hC0FF_FFFF, 32'h8000_0000) == {8'hC0, {3{8'(div255(255 * 127))}}},
          "alpha saturate");
    state.src_rgb = BF_CONSTANT_COLOR;
    state.src_alpha = BF_ONE_MINUS_CONSTANT_ALPHA;
    state.constant = 32'h4000_FF80;
    check(blend8(state, 32'hFF10_FFFF, 32'h0) == {8'(div255(255 * 191)), 8'h00, 8'hFF, 8'h80},
          "constant factors");

    zs.z_test = 1'b1;
    zs.z_write = 1'b1;
    zs.z_func = CMP_LESS;
    zs.stencil_test = 1'b1;
    zs.face = face_default();
    zs.face.func = CMP_EQUAL;
    zs.face.ref_value = 8'h05;
    zs.face.read_mask = 8'h0F;
    zs.face.write_mask = 8'hF0;
    zs.face.sfail = SOP_INVERT;
    zs.face.zfail = SOP_INCR;
    zs.face.zpass = SOP_REPLACE;
    zs.face.write_mask = 8'h0F;
    stored = {8'h35, 24'h000100};
    check(!depth_stencil(zs, 24'h000200, stored) && stored == {8'h36, 24'h000100},
          $sformatf("zfail incr under write mask: %08h", stored));
    stored = {8'h36, 24'h000100};
    check(!depth_stencil(zs, 24'h000050, stored) && stored == {8'h39, 24'h000100},
          $sformatf("sfail invert under write mask: %08h", stored));
    zs.face.write_mask = 8'hF0;
    stored = {8'hF5, 24'h000100};
    check(depth_stencil(zs, 24'h000050, stored) && stored == {8'h05, 24'h000050},
          $sformatf("zpass replace: %08h", stored));
    zs.face.write_mask = 8'hFF;
    zs.face.zfail = SOP_INCR;
    stored = {8'hFF, 24'h000100};
    zs.face.read_mask = 8'h00;
    check(!depth_stencil(zs, 24'h000200, stored) && stored == {8'hFF, 24'h000100}, "incr saturates");
    zs.face.zfail = SOP_INCR_WRAP;
    check(!depth_stencil(zs, 24'h000200, stored) && stored == {8'h00, 24'h000100}, "incr wraps");
    zs.face.zfail = SOP_DECR;
    check(!depth_stencil(zs, 24'h000200, stored) && stored == {8'h00, 24'h000100}, "decr saturates");
    zs.face.zfail = SOP_DECR_WRAP;
    check(!depth_stencil(zs, 24'h000200, stored) && stored == {8'hFF, 24'h000100}, "decr wraps");
    zs.stencil_test = 1'b0;
    zs.z_write = 1'b0;
    stored = {8'h12, 24'h000100};
    check(depth_stencil(zs, 24'h000050, stored) && stored == {8'h12, 24'h000100}, "no z write");
    zs.z_test = 1'b0;
    zs.z_write = 1'b1;
    check(depth_stencil(zs, 24'h000500, stored) && stored == {8'h12, 24'h000100},
          "z write needs z test");
  endtask

  // COVERAGE
  task automatic test_coverage();
    image_t image;
    scene_t scene;
    scene_pass_t pass;
    ref_result_t result;
    int errors;

    // Right triangle of 32 pixels: 28 full pixels and 8 with samples 0 and 2
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(32, 32);
    pass.clear_color = 32'h0;
    pass.states.push_back(state_additive(32'h4040_4040));
    add_triangle(pass, triangle(0, 0, 256 * 8, 0, 0, 256 * 8, 24'h100, 0));
    scene.passes.push_back(pass);
    result = render(image, scene);
    check(result.samples_covered == 128, $sformatf("right triangle covers %0d samples",
                                                   result.samples_covered));
    check(result.quad_count_min == 10 && result.quad_count_max == 10,
          $sformatf("right triangle quads %0d", result.quad_count_min));
    check(result.tile_count == 1 && result.passes == 1 && result.irq_status == 2'b01 &&
          result.ring_tail == 1, "right triangle pass");
    errors = 0;
    for (int y = 0; y < 32; y++) begin
      for (int x = 0; x < 32; x++) begin
        logic [31:0] expected;
        expected = (x + y <= 6) ? 32'h4040_4040 : (x + y == 7) ? 32'h2020_2020 : 32'h0;
        if (pixel(image, scene.passes[0], x, y) != expected) errors++;
      end
    end
    check(errors == 0, $sformatf("right triangle image: %0d pixels wrong", errors));

    // The same with the other winding
    image.delete();
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(32, 32);
    pass.states.push_back(state_additive(32'h4040_4040));
    add_triangle(pass, triangle(0, 0, 0, 256 * 8, 256 * 8, 0, 24'h100, 0));
    scene.passes.push_back(pass);
    result = render(image, scene);
    check(result.samples_covered == 128, "right triangle, other winding");

    // A pixel-sized square whose edges pass through samples, in both windings and splits
    for (int variant = 0; variant < 4; variant++) begin
      int x0;
      int y0;
      int x1;
      int y1;
      image.delete();
      scene = scene_new(32'h1000_0000, 2);
      pass = pass_default(32, 32);
      pass.clear_color = 32'h0;
      pass.states.push_back(state_additive(32'h4040_4040));
      x0 = 6 * 16;
      y0 = 2 * 16;
      x1 = x0 + 256;
      y1 = y0 + 256;
      case (variant)
        0: begin
          add_triangle(pass, triangle(x0, y0, x1, y0, x1, y1, 1, 0));
          add_triangle(pass, triangle(x0, y0, x1, y1, x0, y1, 1, 0));
        end
        1: begin
          add_triangle(pass, triangle(x0, y0, x1, y1, x1, y0, 1, 0));
          add_triangle(pass, triangle(x0, y0, x0, y1, x1, y1, 1, 0));
        end
        2: begin
          add_triangle(pass, triangle(x0, y0, x1, y0, x0, y1, 1, 0));
          add_triangle(pass, triangle(x1, y0, x1, y1, x0, y1, 1, 0));
        end
        default: begin
          add_triangle(pass, triangle(x1, y0, x0, y0, x0, y1, 1, 0));
          add_triangle(pass, triangle(x1, y1, x1, y0, x0, y1, 1, 0));
        end
      endcase
      scene.passes.push_back(pass);
      result = render(image, scene);
      check(result.samples_covered == 4, $sformatf("sample-edge square %0d covers %0d", variant,
                                                   result.samples_covered));
      // Pixel (0,0) has samples 0, 1 and 3 at 0x40: (3 * 0x40 + 2) >> 2 = 0x30
      check(pixel(image, scene.passes[0], 0, 0) == 32'h3030_3030 &&
            pixel(image, scene.passes[0], 1, 0) == 32'h1010_1010 &&
            pixel(image, scene.passes[0], 0, 1) == 32'h0 &&
            pixel(image, scene.passes[0], 1, 1) == 32'h0,
            $sformatf("sample-edge square %0d image %08h %08h", variant,
                      pixel(image, scene.passes[0], 0, 0), pixel(image, scene.passes[0], 1, 0)));
    end

    // A jittered mesh over the whole target covers every sample exactly once
    for (int variant = 0; variant < 2; variant++) begin
      rng_t rng;
      int grid_x[9][9];
      int grid_y[9][9];
      image.delete();
      rng = rng_seed(variant, 77);
      scene = scene_new(32'h1000_0000, 2);
      pass = pass_default(40, 36);
      pass.clear_color = 32'h0;
      pass.states.push_back(state_additive(32'h4040_4040));
      for (int j = 0; j < 9; j++) begin
        for (int i = 0; i < 9; i++) begin
          grid_x[j][i] = 256 * (8 * i - 12);
          grid_y[j][i] = 256 * (8 * j - 12);
          if (i > 0 && i < 8) begin
            grid_x[j][i] += (variant == 0) ? int'(rng_range(rng, 0, 1023)) - 512
                                           : 16 * int'(2 + 4 * rng_range(rng, 0, 3));
          end
          if (j > 0 && j < 8) begin
            grid_y[j][i] += (variant == 0) ? int'(rng_range(rng, 0, 1023)) - 512
                                           : 16 * int'(2 + 4 * rng_range(rng, 0, 3));
          end
        end
      end
      for (int j = 0; j < 8; j++) begin
        for (int i = 0; i < 8; i++) begin
          if (((i + j) & 1) == 0) begin
            add_triangle(pass, triangle(grid_x[j][i], grid_y[j][i], grid_x[j][i+1],
                                        grid_y[j][i+1], grid_x[j+1][i+1], grid_y[j+1][i+1], 1, 0));
            add_triangle(pass, triangle(grid_x[j][i], grid_y[j][i], grid_x[j+1][i+1],
                                        grid_y[j+1][i+1], grid_x[j+1][i], grid_y[j+1][i], 1, 0));
          end else begin
            add_triangle(pass, triangle(grid_x[j][i+1], grid_y[j][i+1], grid_x[j+1][i+1],
                                        grid_y[j+1][i+1], grid_x[j+1][i], grid_y[j+1][i], 1, 0));
            add_triangle(pass, triangle(grid_x[j+1][i], grid_y[j+1][i], grid_x[j][i],
                                        grid_y[j][i], grid_x[j][i+1], grid_y[j][i+1], 1, 0));
          end
        end
      end
      scene.passes.push_back(pass);
      result = render(image, scene);
      errors = 0;
      for (int y = 0; y < 36; y++) begin
        for (int x = 0; x < 40; x++) begin
          if (pixel(image, scene.passes[0], x, y) != 32'h4040_4040) errors++;
        end
      end
      check(errors == 0 && result.samples_covered == 40 * 36 * 4,
            $sformatf("mesh %0d: %0d pixels wrong, %0d samples", variant, errors,
                      result.samples_covered));
      check(result.tile_count == 4, "mesh tile count");
    end
  endtask

  // DEPTH, STENCIL AND PROGRAMS THROUGH A PASS
  task automatic test_pass_features();
    image_t image;
    scene_t scene;
    scene_pass_t pass;
    ref_result_t result;
    rstate_t state;
    logic [31:0] value;

    // Nearer rectangle drawn second wins with LESS, loses when drawn first
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(32, 32);
    pass.states.push_back(state_depth(32'hFF00_00FF, CMP_LESS, 1'b1));
    pass.states.push_back(state_depth(32'hFF00_FF00, CMP_LESS, 1'b1));
    add_rect(pass, 0, 0, 8, 8, 24'h80_0000, 0);
    add_rect(pass, 4, 4, 12, 12, 24'h40_0000, 1);
    add_rect(pass, 16, 16, 24, 24, 24'h40_0000, 0);
    add_rect(pass, 20, 20, 28, 28, 24'h80_0000, 1);
    scene.passes.push_back(pass);
    result = render(image, scene);
    check(pixel(image, scene.passes[0], 5, 5) == 32'hFF00_FF00 &&
          pixel(image, scene.passes[0], 1, 1) == 32'hFF00_00FF &&
          pixel(image, scene.passes[0], 21, 21) == 32'hFF00_00FF &&
          pixel(image, scene.passes[0], 25, 25) == 32'hFF00_FF00, "depth LESS order");
    check(depth_word(image, scene.passes[0], 5, 5, 2) == 32'h0040_0000 &&
          depth_word(image, scene.passes[0], 30, 30, 1) == 32'h00FF_FFFF, "depth store");
    // 20 quads per rect, 10 per triangle, and the last rect loses 3 quads of each triangle
    check(result.quad_count_min == 74 && result.quad_count_max == 74,
          $sformatf("early-Z quads %0d", result.quad_count_min));

    // Stencil counts overlaps, then a test passes only where the count is 2
    image.delete();
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(32, 32);
    state = state_default(32'hFF11_1111);
    state.stencil_test = 1'b1;
    state.front.zpass = SOP_INCR;
    state.back.zpass = SOP_INCR;
    pass.states.push_back(state);
    state = state_default(32'hFF22_2222);
    state.stencil_test = 1'b1;
    state.front.func = CMP_EQUAL;
    state.front.ref_value = 8'd2;
    state.back = state.front;
    pass.states.push_back(state);
    add_rect(pass, 0, 0, 10, 10, 1, 0);
    add_rect(pass, 5, 5, 15, 15, 1, 0);
    add_rect(pass, 0, 0, 20, 20, 1, 1);
    scene.passes.push_back(pass);
    result = render(image, scene);
    check(pixel(image, scene.passes[0], 7, 7) == 32'hFF22_2222 &&
          pixel(image, scene.passes[0], 2, 2) == 32'hFF11_1111 &&
          pixel(image, scene.passes[0], 17, 17) == 32'hFF20_1008, "stencil equal 2");
    check(depth_word(image, scene.passes[0], 7, 7, 0) == 32'h02FF_FFFF &&
          depth_word(image, scene.passes[0], 2, 2, 3) == 32'h01FF_FFFF, "stencil store");

    // BARY at pixel centers on the vertices and on an edge midpoint
    image.delete();
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(32, 32);
    state = state_default(32'h7F00_0000);
    state.shader.program_id = ProgBary;
    pass.states.push_back(state);
    add_triangle(pass, triangle(128, 128, 256 * 40 + 128, 128, 128, 256 * 40 + 128, 1, 0));
    pass.tris[0].v[1].inv_w = 32'h3F00_0000;
    scene.passes.push_back(pass);
    result = render(image, scene);
    // Pixel (1,1): screen weights 0.025 for vertices 1 and 2, 1/w of vertex 1 is 0.5
    value = pixel(image, scene.passes[0], 1, 1);
    check(absolute(longint'(value[7:0]) - 246) <= 1 && absolute(longint'(value[15:8]) - 3) <= 1 &&
          absolute(longint'(value[23:16]) - 6) <= 1 && value[31:24] == 8'h7F,
          $sformatf("bary near vertex 0: %08h", value));
    // Pixel (20,1): screen weights 0.5 and 0.025, so b1 = 0.25 / 0.75 and b2 = 0.025 / 0.75
    value = pixel(image, scene.passes[0], 20, 1);
    check(absolute(longint'(value[7:0]) - 162) <= 1 && absolute(longint'(value[15:8]) - 85) <= 1 &&
          absolute(longint'(value[23:16]) - 8) <= 1,
          $sformatf("perspective bary: %08h", value));

    // DISCARD drops the samples of its pattern, DEPTH writes the shader's depth
    image.delete();
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(32, 32);
    pass.clear_color = 32'h0;
    state = state_default(32'hFF00_0000 | 32'h0000_0040);
    state.shader.program_id = ProgDiscard;
    state.shader.constant = 32'h0F00_0040;
    state.shader.discards = 1'b1;
    pass.states.push_back(state);
    state = state_depth(32'h0, CMP_ALWAYS, 1'b1);
    state.shader.program_id = ProgDepth;
    state.shader.constant = 32'h1000_1000;
    state.shader.writes_depth = 1'b1;
    pass.states.push_back(state);
    add_rect(pass, 0, 0, 2, 2, 1, 0);
    add_rect(pass, 4, 0, 6, 2, 1, 1);
    scene.passes.push_back(pass);
    result = render(image, scene);
    // Quad (0,0): samples 0..3 and 8..11 are discarded, so pixels 0 and 2 keep none
    check(pixel(image, scene.passes[0], 0, 0) == 32'h0 &&
          pixel(image, scene.passes[0], 1, 0) == 32'hFF00_0040 &&
          pixel(image, scene.passes[0], 0, 1) == 32'h0 &&
          pixel(image, scene.passes[0], 1, 1) == 32'hFF00_0040,
          $sformatf("discard pattern %08h %08h", pixel(image, scene.passes[0], 0, 0),
                    pixel(image, scene.passes[0], 1, 0)));
    check(depth_word(image, scene.passes[0], 5, 1, 2) == 32'h0000_1030 &&
          depth_word(image, scene.passes[0], 4, 0, 0) == 32'h0000_1000, "shader depth");
    check(result.quad_count_min == 4 && result.quad_count_max == 4, "late quads dispatched");
  endtask

  // TEXTURES
  task automatic test_textures();
    image_t image;
    scene_t scene;
    scene_pass_t pass;
    tex_desc_t desc;
    tex_trace_t trace;
    logic [3:0][31:0] s;
    logic [3:0][31:0] t;
    texels_t texel;
    addr_t desc_base;
    bit valid;

    scene = scene_new(32'h2000_0000, 2);
    pass = pass_default(32, 32);
    pass.textures.push_back(texture_default(4, 4));
    pass.textures.push_back(texture_default(16, 8));
    pass.textures[1].levels = 0;
    pass.textures[1].mip_mode = MIP_LINEAR;
    scene.passes.push_back(pass);
    void'(build_scene(image, scene, 0));
    desc_base = scene.passes[0].tex_desc_base;
    valid = tex_desc_decode(image, desc_base, 0, desc);
    check(valid && desc.width == 4 && desc.levels == 1, "descriptor decode");

    // One texel per pixel at texel centers: bilinear returns the texels
    for (int p = 0; p < 4; p++) begin
      s[p] = half_texel_fp32(16'(1 + (p & 1)), 4'd2, 1'b0);
      t[p] = half_texel_fp32(16'(2 + (p >> 1)), 4'd2, 1'b0);
    end
    tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
    check(trace.lod == 0 && !trace.minify && trace.texels == 16, "unit LOD");
    for (int p = 0; p < 4; p++) begin
      check(texel[p] == widen_rgba8(32'(fetch_texel(image, desc, 0, 1 + (p & 1), 2 + (p >> 1)))),
            $sformatf("bilinear at texel center, pixel %0d", p));
    end

    // Halfway between texels 3 and 0 across the repeat seam
    for (int p = 0; p < 4; p++) begin
      s[p] = 32'h0000_0000;
      t[p] = half_texel_fp32(16'd0, 4'd2, 1'b0);
    end
    tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
    for (int channel = 0; channel < 4; channel++) begin
      int left;
      int right;
      left = int'(fetch_texel(image, desc, 0, 3, 0) >> (8 * channel)) & 255;
      right = int'(fetch_texel(image, desc, 0, 0, 0) >> (8 * channel)) & 255;
      check(int'(texel[0][16*channel+:8]) == (left * 128 * 256 + right * 128 * 256 + 32768) >> 16,
            "repeat seam");
    end

    // Two texels per pixel on a 16x8 chain: LOD 1.0, levels 1 and 2 with weight 0
    valid = tex_desc_decode(image, desc_base, 1, desc);
    check(valid && desc.levels == 5, "full chain of 16x8");
    for (int p = 0; p < 4; p++) begin
      s[p] = half_texel_fp32(16'(4 + (p & 1)), 4'd3, 1'b0);
      t[p] = half_texel_fp32(16'(2 + (p >> 1)), 4'd2, 1'b0);
    end
    tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
    check(trace.lod == 256 && trace.minify && trace.level0 == 1 && trace.level1 == 2 &&
          trace.mip_weight == 0 && trace.texels == 32,
          $sformatf("LOD 1: lod %0d levels %0d %0d", trace.lod, trace.level0, trace.level1));
    // Bias of -0.5 gives LOD 0.5 and weight 128 between levels 0 and 1
    tex_filter(image, desc, 1'b0, -16'sd128, s, t, texel, trace);
    check(trace.lod == 128 && trace.level0 == 0 && trace.level1 == 1 && trace.mip_weight == 128,
          "bias");
    // Explicit LOD far beyond the chain clamps at the 1x1 level
    tex_filter(image, desc, 1'b1, 16'sd2000, s, t, texel, trace);
    check(trace.level0 == 4 && trace.level1 == 4 && trace.mip_weight == 0, "LOD clamped at 1x1");
    check(level_size(16, 4) == 1 && level_size(8, 4) == 1, "level sizes");
    check(texel[0] == widen_rgba8(32'(fetch_texel(image, desc, 4, 0, 0))), "1x1 level texel");
  endtask

  // TEXTURE FORMATS
  // FP16 of m * 2^-24 for a signed integer m.
  function automatic logic [15:0] half_of(input longint m, input int extra_shift = 0);
    return tex_fp16_round(tex_wide_t'(m), 24 + extra_shift);
  endfunction

  task automatic test_texture_arithmetic();
    int mismatches;
    longint channel[4];
    tex_fp16_acc_t acc;

    // sRGB tables: hand values on both sides of the linear segment, and the round trip
    check(tex_srgb_decode(0) == 0 && tex_srgb_decode(1) == 1 && tex_srgb_decode(10) == 12 &&
          tex_srgb_decode(11) == 14 && tex_srgb_decode(64) == 210 &&
          tex_srgb_decode(128) == 884 && tex_srgb_decode(255) == 4095,
          $sformatf("sRGB decode: DEC[10] %0d, DEC[11] %0d, DEC[128] %0d", tex_srgb_decode(10),
                    tex_srgb_decode(11), tex_srgb_decode(128)));
    mismatches = 0;
    for (int c = 0; c < 256; c++) if (tex_srgb_encode(tex_srgb_decode(c)) != c) mismatches++;
    check(mismatches == 0, $sformatf("ENC[DEC[c]] differs from c for %0d codes", mismatches));
    check(tex_srgb_encode(0) == 0 && tex_srgb_encode(4095) == 255 && tex_srgb(128) == 884,
          "sRGB encode ends");

    // FP32 of a real, ties to even
    check(tex_real_to_fp32(0.5) == 32'h3F00_0000 && tex_real_to_fp32(-1.5) == 32'hBFC0_0000 &&
          tex_real_to_fp32(1.0 / 3.0) == 32'h3EAA_AAAB &&
          tex_real_to_fp32(1.0 + 1.0 / 16777216.0) == 32'h3F80_0000 &&
          tex_real_to_fp32(1.0 + 3.0 / 16777216.0) == 32'h3F80_0002, "real to FP32");

    // Unorm widening by repetition
    check(tex_widen(5'h1F, 5, 8) == 255 && tex_widen(5'h10, 5, 8) == 8'h84 &&
          tex_widen(6'h21, 6, 8) == 8'h86 && tex_widen(2'b01, 2, 8) == 85 &&
          tex_widen(4'h9, 4, 8) == 8'h99, "widening to 8 bits");
    check(tex_widen(8'hA5, 8, 16) == 16'hA5A5 && tex_widen(10'h200, 10, 16) == 16'h8020 &&
          tex_widen(10'h3FF, 10, 16) == 16'hFFFF && tex_widen(12'h801, 12, 16) == 16'h8018 &&
          tex_widen(24'h0, 24, 16) == 0, "widening to 16 bits");

    // FP16 rounding
    check(half_of(64'd1 << 24) == 16'h3C00 && half_of(-(64'd1 << 24)) == 16'hBC00,
          "FP16 of 1.0 and -1.0");
    check(half_of(1) == 16'h0001 && half_of(3, 1) == 16'h0002 && half_of(1, 1) == 16'h0000 &&
          half_of(3, 2) == 16'h0001 && half_of(-1, 1) == 16'h0000, "FP16 denormal rounding");
    check(half_of(2047, 1) == 16'h0400, "denormal rounds up to the smallest normal");
    check(half_of((64'd1 << 24) + (64'd1 << 13)) == 16'h3C00 &&
          half_of((64'd1 << 24) + 3 * (64'd1 << 13)) == 16'h3C02 &&
          half_of((64'd1 << 24) + (64'd1 << 13) + 1) == 16'h3C01, "FP16 ties to even");
    check(half_of(64'd65504 << 24) == 16'h7BFF && half_of(64'd65520 << 24) == 16'h7C00,
          "FP16 largest value and overflow");
    check(tex_fp16_fixed(16'h0001) == 1 && tex_fp16_fixed(16'h0400) == 1024 &&
          tex_fp16_fixed(16'h3C00) == 64'd1 << 24 && tex_fp16_fixed(16'hC000) == -(64'd2 << 24),
          "FP16 to fixed");
    acc = '{sum: 0, nan: 1'b0, pos_inf: 1'b0, neg_inf: 1'b0};
    tex_fp16_add(acc, 16'h3C00, 3);
    tex_fp16_add(acc, 16'h8000, 1);
    check(tex_fp16_result(acc, 2) == 16'h3A00, "mean of 1.0, 1.0, 1.0 and -0 is 0.75");
    tex_fp16_add(acc, 16'hFC00, 1);
    check(tex_fp16_result(acc, 2) == 16'hFC00, "an infinity read gives that infinity");
    tex_fp16_add(acc, 16'h7C00, 1);
    check(tex_fp16_result(acc, 2) == 16'h7E00, "both infinities give NaN");
    acc = '{sum: 0, nan: 1'b0, pos_inf: 1'b1, neg_inf: 1'b0};
    tex_fp16_add(acc, 16'hFD01, 0);
    check(tex_fp16_result(acc, 0) == 16'h7E00, "a NaN read with zero weight gives NaN");
    acc = '{sum: 0, nan: 1'b0, pos_inf: 1'b0, neg_inf: 1'b0};
    tex_fp16_add(acc, 16'h8000, 65536);
    check(tex_fp16_result(acc, 16) == 16'h0000, "-0 returns +0");

    // Decode of each format at the filter precision
    tex_decode(FMT_RGB565, 64'hF81F, channel);
    check(channel[0] == 255 && channel[1] == 0 && channel[2] == 255 && channel[3] == 255,
          "RGB565 decode");
    tex_decode(FMT_RGB565, 64'h07E0, channel);
    check(channel[0] == 0 && channel[1] == 255 && channel[2] == 0, "RGB565 green");
    tex_decode(FMT_RGBA4, 64'h1234, channel);
    check(channel[0] == 8'h11 && channel[1] == 8'h22 && channel[2] == 8'h33 &&
          channel[3] == 8'h44, "RGBA4 decode");
    tex_decode(FMT_RGB10A2, 64'h4010_0401, channel);
    check(channel[0] == 1 && channel[1] == 1 && channel[2] == 1 && channel[3] == 85,
          "RGB10A2 decode");
    tex_decode(FMT_RGB10A2, 64'hFFFF_FFFF, channel);
    check(channel[0] == 1023 && channel[1] == 1023 && channel[2] == 1023 && channel[3] == 255,
          "RGB10A2 all ones");
    tex_decode(FMT_R8, 64'hFFFF_FF5A, channel);
    check(channel[0] == 8'h5A && channel[1] == 0 && channel[2] == 0 && channel[3] == 255,
          "R8 defaults");
    tex_decode(FMT_RG8, 64'hFFFF_A55A, channel);
    check(channel[0] == 8'h5A && channel[1] == 8'hA5 && channel[2] == 0 && channel[3] == 255,
          "RG8 defaults");
    tex_decode(FMT_SRGB8_A8, 64'h800B_0A80, channel);
    check(channel[0] == 884 && channel[1] == 12 && channel[2] == 14 && channel[3] == 8'h80,
          "sRGB8_A8 decode");
    tex_decode(FMT_D24S8, 64'h7F12_3456, channel);
    check(channel[0] == 24'h12_3456, "D24S8 depth");

    // Block geometry
    check(tex_block_width(FMT_R8) == 8 && tex_block_height(FMT_R8) == 8 &&
          tex_block_width(FMT_RG8) == 8 && tex_block_height(FMT_RGB565) == 4 &&
          tex_block_width(FMT_D24S8) == 4 && tex_block_height(FMT_RGB10A2) == 4 &&
          tex_block_width(FMT_RGBA16F) == 4 && tex_block_height(FMT_RGBA16F) == 2,
          "block sizes");
  endtask

  // Writes the raw bits of texel (x, y) of level 0 at an address worked out by hand.
  function automatic void poke_texel(ref image_t image, input addr_t addr, input int bytes,
                                     input logic [63:0] value);
    for (int i = 0; i < bytes; i++) image[addr + addr_t'(i)] = value[8*i+:8];
  endfunction

  // Four pixels at texel positions (in 1/16 texel) of a w x h level, one quad apart by the
  // given steps in 1/16 texel.
  function automatic void quad_coords(input int width, input int height, input int x16,
                                      input int y16, input int step_x, input int step_y,
                                      input int step_xy, output logic [3:0][31:0] s,
                                      output logic [3:0][31:0] t);
    for (int p = 0; p < 4; p++) begin
      real sx;
      real ty;
      sx = (x16 + (p & 1) * step_x + (p >> 1) * step_xy) / (16.0 * width);
      ty = (y16 + (p >> 1) * step_y + (p & 1) * step_xy) / (16.0 * height);
      s[p] = tex_real_to_fp32(sx);
      t[p] = tex_real_to_fp32(ty);
    end
  endfunction

  task automatic test_texture_formats();
    image_t image;
    scene_t scene;
    scene_pass_t pass;
    tex_desc_t desc;
    tex_trace_t trace;
    logic [3:0][31:0] s;
    logic [3:0][31:0] t;
    texels_t texel;
    addr_t base;
    bit valid;

    scene = scene_new(32'h2800_0000, 2);
    pass = pass_default(32, 32);
    pass.textures.push_back(texture_of_format(16, 16, FMT_R8, 3));
    pass.textures.push_back(texture_of_format(8, 4, FMT_RGBA16F, 4));
    pass.textures.push_back(texture_of_format(8, 8, FMT_D24S8, 5));
    pass.textures.push_back(texture_of_format(64, 64, FMT_RGBA8, 6));
    pass.textures[2].mag_linear = 1'b1;
    pass.textures[3].levels = 0;
    pass.textures[3].mip_mode = MIP_LINEAR;
    pass.textures[3].max_aniso = 16;
    pass.textures.push_back(pass.textures[3]);
    pass.textures[4].max_aniso = 2;
    scene.passes.push_back(pass);
    void'(build_scene(image, scene, 0));
    pass = scene.passes[0];

    // Layouts: R8 texel (9, 3) in 8x8 blocks and RGBA16F texel (5, 3) in 4x2 blocks
    valid = tex_desc_decode(image, pass.tex_desc_base, 0, desc);
    check(valid && desc.format == FMT_R8, "R8 descriptor");
    check(texel_addr(desc, 0, 9, 3) == desc.base + 64 + 25, "R8 texel address");
    check(level_base(desc, 1) == desc.base + 256 && level_base(desc, 2) == desc.base + 320,
          "R8 level bases");
    valid = tex_desc_decode(image, pass.tex_desc_base, 1, desc);
    check(valid && desc.format == FMT_RGBA16F, "RGBA16F descriptor");
    check(texel_addr(desc, 0, 5, 3) == desc.base + 64 * 3 + 8 * 5, "RGBA16F texel address");
    check(fetch_texel(image, desc, 0, 5, 3) == {image_word(image, desc.base + 236),
                                                image_word(image, desc.base + 232)},
          "RGBA16F texel fetch");

    // RGBA16F nearest: specials pass as the spec says, -0 becomes +0
    base = desc.base;
    poke_texel(image, base, 8, 64'h8000_7C01_FC00_3555);
    for (int p = 0; p < 4; p++) begin
      s[p] = 32'h3D80_0000;  // 1/16: texel 0 of 8
      t[p] = 32'h3E00_0000;  // 1/8: texel 0 of 4
    end
    desc.mag_linear = 1'b0;
    tex_filter(image, desc, 1'b1, 16'sd0, s, t, texel, trace);
    check(texel[0] == 64'h0000_7E00_FC00_3555, $sformatf("RGBA16F nearest: %h", texel[0]));

    // RGBA16F bilinear halfway between texels 0 and 1 of row 0
    poke_texel(image, base + 8, 8, 64'h0001_3C00_3C00_3C01);
    desc.mag_linear = 1'b1;
    for (int p = 0; p < 4; p++) begin
      s[p] = 32'h3E00_0000;  // 1/8: between texels 0 and 1
      t[p] = 32'h3E80_0000;  // 1/4: between rows 0 and 1
    end
    poke_texel(image, base + 32, 8, 64'h0000_0000_0000_3C00);  // texel (0, 1)
    poke_texel(image, base + 40, 8, 64'h0000_0000_0000_3C00);  // texel (1, 1)
    tex_filter(image, desc, 1'b1, 16'sd0, s, t, texel, trace);
    // Weights of 1/4 on four texels: G reads -inf and B a NaN, and A = 2^-24 / 4 rounds to +0
    check(trace.linear && texel[0][63:16] == 48'h0000_7E00_FC00,
          $sformatf("RGBA16F bilinear specials: %h", texel[0]));
    check(texel[0][15:0] == half_of(tex_fp16_fixed(16'h3555) + tex_fp16_fixed(16'h3C01) +
                                    2 * tex_fp16_fixed(16'h3C00), 2),
          $sformatf("RGBA16F bilinear mean: %h", texel[0][15:0]));

    // D24S8: depth filtered, stencil of the texel nearest the sample position
    valid = tex_desc_decode(image, pass.tex_desc_base, 2, desc);
    base = desc.base;
    poke_texel(image, base + 0, 4, 64'h1100_0000);
    poke_texel(image, base + 4, 4, 64'h22FF_FFFF);
    poke_texel(image, base + 16, 4, 64'h3300_0000);
    poke_texel(image, base + 20, 4, 64'h44FF_FFFF);
    for (int p = 0; p < 4; p++) begin
      s[p] = 32'h3DA0_0000;  // 5/64: u' = 0.625 - 0.5, fu = 32
      t[p] = 32'h3E10_0000;  // 9/64: fv = 160
    end
    tex_filter(image, desc, 1'b1, 16'sd0, s, t, texel, trace);
    check(texel[0] == {32'h0, 8'h33, 24'((64'hFF_FFFF * 32 * 256 + 32768) >> 16)},
          $sformatf("D24S8 bilinear: %h", texel[0]));

    // Anisotropy: 4 texels per pixel across, 1 down on a 64x64 chain
    valid = tex_desc_decode(image, pass.tex_desc_base, 3, desc);
    quad_coords(64, 64, 200, 300, 64, 16, 0, s, t);
    tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
    check(trace.probes == 4 && trace.lambda == 0 && trace.texels == 4 * 4 * 4,
          $sformatf("4:1 footprint: %0d probes, lambda %0d", trace.probes, trace.lambda));
    quad_coords(64, 64, 200, 300, 16, 64 * 3, 0, s, t);
    tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
    // ry = 9 * 2^20, log2 = 23*256 + LT[32] = 5932, k = (5932 - 4096 + 511) >> 9 = 4, so 16
    // probes and lambda = 918 - 1024, which magnifies
    check(trace.probes == 16 && trace.lambda == -106 && !trace.minify,
          $sformatf("12:1 footprint down: %0d probes, lambda %0d", trace.probes, trace.lambda));
    quad_coords(64, 64, 200, 300, 32, 32, 32, s, t);
    tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
    check(trace.probes == 1 && trace.rx == trace.ry, "diagonal square footprint is isotropic");
    tex_filter(image, desc, 1'b1, 16'sd128, s, t, texel, trace);
    check(trace.probes == 1 && trace.lod == 128, "explicit LOD takes one probe");
    valid = tex_desc_decode(image, pass.tex_desc_base, 4, desc);
    quad_coords(64, 64, 200, 300, 64, 16, 0, s, t);
    tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
    check(trace.probes == 2 && trace.lambda == 256 && trace.texels == 4 * 4 * 2 * 2,
          $sformatf("MAX_ANISO 2: %0d probes, lambda %0d", trace.probes, trace.lambda));

    // Two probes of a 2:1 footprint are the mean of the probes taken one at a time
    begin
      texels_t single[2];
      tex_trace_t probe_trace;
      logic [3:0][31:0] probe_s;
      logic [3:0][31:0] probe_t;
      quad_coords(64, 64, 200, 300, 32, 16, 0, s, t);
      tex_filter(image, desc, 1'b0, 16'sd0, s, t, texel, trace);
      check(trace.probes == 2 && trace.lod == 0, "2:1 footprint takes two probes at LOD 0");
      // Probes at a quarter of the quad step either side, 0.5 texel
      for (int j = 0; j < 2; j++) begin
        for (int p = 0; p < 4; p++) begin
          probe_s[p] = tex_real_to_fp32((200 + (p & 1) * 32 + (2 * j - 1) * 8) / 1024.0);
          probe_t[p] = t[p];
        end
        // A 1:1 footprint at the probe position, with the probe's LOD forced explicit
        tex_filter(image, desc, 1'b1, 16'sd0, probe_s, probe_t, single[j], probe_trace);
      end
      for (int c = 0; c < 4; c++) begin
        int first;
        int second;
        first = int'(single[0][0][16*c+8+:8]);
        second = int'(single[1][0][16*c+8+:8]);
        check(int'(texel[0][16*c+8+:8]) == (first + second + 1) >> 1,
              $sformatf("two-probe mean, channel %0d: %0d from %0d and %0d", c,
                        texel[0][16*c+8+:8], first, second));
      end
    end
  endtask

  // COLOR FORMATS
  task automatic test_format_units();
    blend_t state;
    int errors;
    stored_t value;

    // sRGB tables
    errors = 0;
    for (int c = 0; c < 256; c++) begin
      if (srgb_enc(srgb_dec(c)) != c) errors++;
      if (c > 0 && srgb_dec(c) <= srgb_dec(c - 1)) errors++;
    end
    check(errors == 0, $sformatf("ENC[DEC[c]] = c and DEC rising: %0d codes wrong", errors));
    check(srgb_dec(0) == 0 && srgb_dec(1) == 1 && srgb_dec(10) == 12 && srgb_dec(11) == 14 &&
          srgb_dec(128) == 884 && srgb_dec(254) == 4059 && srgb_dec(255) == 4095, "DEC entries");
    check(srgb_enc(0) == 0 && srgb_enc(1) == 1 && srgb_enc(884) == 128 && srgb_enc(2055) == 188 &&
          srgb_enc(4095) == 255, "ENC entries");

    // Width changes
    check(widen(22, 5, 8) == 181 && widen(1, 2, 10) == 341 && widen(8'hAB, 8, 12) == 12'hABA &&
          widen(8'hAB, 8, 10) == 10'h2AE && widen(9, 4, 8) == 8'h99, "widening");
    check(unorm16_to(32896, 8) == 128 && unorm16_to(32896, 10) == 513 &&
          unorm16_to(32896, 12) == 2055 && unorm16_to(65535, 12) == 4095, "unorm16 conversion");
    check(narrow(128, 8, 5, 1'b0, 0, 0) == 16 && narrow(128, 8, 5, 1'b1, 0, 0) == 15 &&
          narrow(128, 8, 5, 1'b1, 3, 0) == 16 && narrow(255, 8, 4, 1'b1, 1, 3) == 15 &&
          narrow(1023, 10, 2, 1'b0, 0, 0) == 3 && narrow(0, 10, 2, 1'b1, 2, 1) == 0,
          "narrowing");

    // Blending off, every format
    state = state_default(0).blend;
    value = blend(state, FMT_RGB565, widen_rgba8(32'hFF80_4020), '0, 0, 0);
    check(value == 64'h2210, $sformatf("RGB565 source %h", value));
    value = blend(state, FMT_RGBA4, widen_rgba8(32'hFF80_4020), '0, 0, 0);
    check(value == 64'h248F, $sformatf("RGBA4 source %h", value));
    value = blend(state, FMT_RGB10A2, widen_rgba8(32'hFF80_4020), '0, 0, 0);
    check(value == {32'h0, 2'd3, 10'd513, 10'd257, 10'd128},
          $sformatf("RGB10A2 source %h", value));
    value = blend(state, FMT_SRGB8_A8, widen_rgba8(32'h7F80_8080), '0, 0, 0);
    check(value == 64'h7FBC_BCBC, $sformatf("SRGB8_A8 source %h", value));
    value = blend(state, FMT_R8, widen_rgba8(32'hFF80_4020), 64'hAB, 0, 0);
    check(value == 64'h20, $sformatf("R8 source %h", value));
    value = blend(state, FMT_RG8, widen_rgba8(32'hFF80_4020), 64'hABCD, 0, 0);
    check(value == 64'h4020, $sformatf("RG8 source %h", value));
    value = blend(state, FMT_RGBA16F, 64'h0001_7E01_FC00_3C00, '0, 0, 0);
    check(value == 64'h0001_7E01_FC00_3C00, "RGBA16F source bit for bit");
    state.write_mask = 4'b1010;
    value = blend(state, FMT_RG8, widen_rgba8(32'hFF80_4020), 64'hABCD, 0, 0);
    check(value == 64'h40CD, $sformatf("RG8 color mask %h", value));
    value = blend(state, FMT_RGBA4, widen_rgba8(32'hFF80_4020), 64'h1234, 0, 0);
    check(value == 64'h143F, $sformatf("RGBA4 color mask %h", value));

    // sRGB alpha blend: s = 2055 and s.a = 2055 at 12 bits, d = DEC[0x40] = 210
    state = state_default(0).blend;
    state.enable = 1'b1;
    state.src_rgb = BF_SRC_ALPHA;
    state.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
    value = blend(state, FMT_SRGB8_A8, widen_rgba8(32'h8080_8080), 64'h0040_4040, 0, 0);
    check(value[23:0] == 24'h90_9090 && value[31:24] == 8'h80,
          $sformatf("SRGB8_A8 alpha blend %h", value));

    // A missing alpha reads as 1.0: ONE_MINUS_DST_ALPHA keeps none of the source
    state.src_rgb = BF_ONE_MINUS_DST_ALPHA;
    state.dst_rgb = BF_DST_ALPHA;
    value = blend(state, FMT_RGB565, widen_rgba8(32'hFFFF_FFFF), 64'h1234, 0, 0);
    check(value == 64'h1234, $sformatf("RGB565 missing alpha %h", value));

    // RGB10A2 additive at 10 bits saturates
    state.src_rgb = BF_ONE;
    state.dst_rgb = BF_ONE;
    state.src_alpha = BF_ONE;
    state.dst_alpha = BF_ONE;
    value = blend(state, FMT_RGB10A2, widen_rgba8(32'h4080_4020), {2'd2, 10'd1000, 10'd10, 10'd1},
                  0, 0);
    check(value == {32'h0, 2'd3, 10'd1023, 10'd267, 10'd129},
          $sformatf("RGB10A2 additive %h", value));

    // Dither changes the RGB565 result by position
    state = state_default(0).blend;
    state.dither = 1'b1;
    check(blend(state, FMT_RGB565, widen_rgba8(32'hFF80_8080), '0, 0, 0) == {5'd15, 6'd31, 5'd15} &&
          blend(state, FMT_RGB565, widen_rgba8(32'hFF80_8080), '0, 3, 0) == {5'd16, 6'd32, 5'd16},
          "RGB565 dither");
  endtask

  task automatic test_fp16();
    logic [15:0] terms[4];
    blend_t state;
    stored_t value;
    check(fp16_round(1'b0, 2049, -11) == 16'h3C00, "tie to even, down");
    check(fp16_round(1'b0, 2051, -11) == 16'h3C02, "tie to even, up");
    check(fp16_add(16'h7BFF, 16'h4C00) == 16'h7C00, "65504 + 16 rounds to infinity");
    check(fp16_add(16'h7BFF, 16'h4000) == 16'h7BFF, "65504 + 2 stays");
    check(fp16_mul(16'h0400, 16'h3800) == 16'h0000, "2^-15 becomes zero");
    check(fp16_mul(16'h8400, 16'h3800) == 16'h8000, "-2^-15 becomes -0");
    check(fp16_mul(16'h0400, 16'h3C01) == 16'h0401, "smallest normal kept");
    check(fp16_add(16'h0001, 16'h3C00) == 16'h3C00, "denormal operand as zero");
    check(fp16_mul(16'h7C00, 16'h0000) == 16'h7E00 && fp16_mul(16'h7C00, 16'h0200) == 16'h7E00,
          "infinity times zero");
    check(fp16_mul(16'hFC00, 16'h3800) == 16'hFC00, "infinity times a half");
    check(fp16_add(16'h7C00, 16'hFC00) == 16'h7E00, "opposite infinities");
    check(fp16_add(16'h7D00, 16'h3C00) == 16'h7E00, "NaN operand");
    check(fp16_sub(16'h3C00, 16'h3C00) == 16'h0000 && fp16_add(16'h8000, 16'h8000) == 16'h8000,
          "signs of zero sums");
    check(fp16_from_unorm8(255) == 16'h3C00 && fp16_from_unorm8(128) == 16'h3804 &&
          fp16_from_unorm8(1) == 16'h1C04 && fp16_from_unorm8(0) == 16'h0000, "k / 255");
    check(fp16_select(16'h8000, 16'h0000, 1'b0) == 16'h8000 &&
          fp16_select(16'h0000, 16'h8000, 1'b1) == 16'h0000, "MIN and MAX of equal zeros");
    check(fp16_select(16'h3C00, 16'h7E55, 1'b1) == 16'h7E00 &&
          fp16_select(16'hFC00, 16'hBC00, 1'b0) == 16'hFC00, "MIN and MAX specials");

    // Resolve
    terms = '{16'h3C00, 16'h3C00, 16'h3C00, 16'h3C01};
    check(fp16_sum(terms, 4, 2) == 16'h3C00, "mean below half an ulp");
    terms = '{16'h3C00, 16'h3C00, 16'h3C01, 16'h3C01};
    check(fp16_sum(terms, 4, 2) == 16'h3C00, "mean on a tie");
    terms = '{16'h3C00, 16'h3C01, 16'h3C01, 16'h3C01};
    check(fp16_sum(terms, 4, 2) == 16'h3C01, "mean above half an ulp");
    terms = '{16'h7BFF, 16'h7BFF, 16'h7BFF, 16'h7BFF};
    check(fp16_sum(terms, 4, 2) == 16'h7BFF, "mean of the largest value");
    terms = '{16'h7C00, 16'h3C00, 16'hC000, 16'h0000};
    check(fp16_sum(terms, 4, 2) == 16'h7C00, "mean with an infinity");
    terms = '{16'h7C00, 16'hFC00, 16'h0000, 16'h0000};
    check(fp16_sum(terms, 4, 2) == 16'h7E00, "mean with both infinities");
    terms = '{16'h0001, 16'h0001, 16'h0001, 16'h0001};
    check(fp16_sum(terms, 4, 2) == 16'h0000, "mean of denormals");
    terms = '{16'h0400, 16'h0000, 16'h0000, 16'h0000};
    check(fp16_sum(terms, 4, 2) == 16'h0000, "mean below the normal range");

    // Blending: s.a = 0.5 over d = 0.25 gives 0.5 + 0.125, the alpha 0.5 + 1.0 * 0.5
    state = state_default(0).blend;
    state.enable = 1'b1;
    state.src_rgb = BF_SRC_ALPHA;
    state.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
    state.src_alpha = BF_ONE;
    state.dst_alpha = BF_ONE_MINUS_SRC_ALPHA;
    value = blend(state, FMT_RGBA16F, 64'h3800_0000_3C00_3C00, 64'h3C00_3400_3400_3400, 0, 0);
    check(value == 64'h3C00_3000_3900_3900, $sformatf("FP16 alpha blend %h", value));
    state.eq_rgb = BEQ_REV_SUB;
    state.dst_rgb = BF_CONSTANT_COLOR;
    state.constant = 32'h00FF_FF80;
    value = blend(state, FMT_RGBA16F, 64'h3800_0000_7BFF_3C00, 64'h3C00_7BFF_FBFF_4000, 0, 0);
    check(value[15:0] == 16'h3808 && value[31:16] == 16'hFC00 && value[47:32] == 16'h7BFF,
          $sformatf("FP16 reverse subtract with constants %h", value));
    state.eq_rgb = BEQ_MIN;
    state.eq_alpha = BEQ_MAX;
    value = blend(state, FMT_RGBA16F, 64'h7E00_8000_0001_3C00, 64'h3C00_0000_8000_4000, 0, 0);
    check(value == 64'h7E00_8000_0000_3C00, $sformatf("FP16 MIN and MAX %h", value));
    state.eq_rgb = BEQ_ADD;
    state.eq_alpha = BEQ_ADD;
    state.src_rgb = BF_SRC_ALPHA_SATURATE;
    state.dst_rgb = BF_ZERO;
    state.src_alpha = BF_SRC_ALPHA_SATURATE;
    state.dst_alpha = BF_ZERO;
    state.write_mask = 4'b0111;
    value = blend(state, FMT_RGBA16F, 64'h3A00_4000_4000_4000, 64'h3800_1111_2222_3333, 0, 0);
    check(value == 64'h3800_3C00_3C00_3C00, $sformatf("FP16 alpha saturate %h", value));
  endtask

  // FORMATS THROUGH A PASS
  function automatic stored_t target_pixel(const ref image_t image, input scene_pass_t pass,
                                           input int x, input int y);
    stored_t value;
    int bytes;
    bytes = int'(format_bytes(pass.color_fmt));
    value = '0;
    for (int i = 0; i < bytes; i++) begin
      value[8*i+:8] = image_byte(image, pass.color_base + addr_t'(y) * pass.color_pitch +
                                        addr_t'(bytes * x + i));
    end
    return value;
  endfunction

  task automatic test_format_passes();
    image_t image;
    scene_t scene;
    scene_pass_t pass;
    ref_ctx_t ring;
    ref_result_t result;
    rstate_t state;
    logic [31:0] words[16];
    pass_t decoded;
    logic [7:0] beyond;

    // R8: one byte a pixel, the pitch padding left alone
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(40, 20);
    pass.color_fmt = FMT_R8;
    pass.clear_color = 32'h1234_5677;
    pass.states.push_back(state_default(32'h1122_3344));
    add_rect(pass, 0, 0, 36, 20, 1, 0);
    scene.passes.push_back(pass);
    ring = build_scene(image, scene, 0);
    beyond = image_byte(image, scene.passes[0].color_base + 40);
    result = run_context(image, ring);
    check(result.fault_cause == FAULT_NONE && result.tile_count == 2 &&
          scene.passes[0].color_pitch == 64, "R8 pass");
    check(target_pixel(image, scene.passes[0], 35, 19) == 64'h44 &&
          target_pixel(image, scene.passes[0], 36, 0) == 64'h77 &&
          image_byte(image, scene.passes[0].color_base + 40) == beyond, "R8 image");

    // RGBA16F: two jobs a tile, the clear color from both words, denormals resolved as zero
    image.delete();
    scene = scene_new(32'h1000_0000, 2);
    pass = pass_default(40, 40);
    pass.color_fmt = FMT_RGBA16F;
    pass.clear_color = 32'h3C00_4000;
    pass.clear_color_hi = 32'hBC00_0001;
    state = state_default(32'h3C00_4000);
    state.shader.program_id = ProgWide;
    pass.states.push_back(state);
    add_rect(pass, 0, 0, 36, 36, 1, 0);
    pass.tris[0].prim_id = 24'h3800;
    pass.tris[1].prim_id = 24'hB800;
    scene.passes.push_back(pass);
    ring = build_scene(image, scene, 0);
    result = run_context(image, ring);
    check(result.fault_cause == FAULT_NONE && result.tile_count == 8 &&
          scene.passes[0].color_pitch == 512, $sformatf("RGBA16F pass: %0d jobs",
                                                        result.tile_count));
    check(target_pixel(image, scene.passes[0], 33, 20) == 64'h3C00_3800_3C00_4000 &&
          target_pixel(image, scene.passes[0], 20, 33) == 64'h3C00_B800_3C00_4000 &&
          target_pixel(image, scene.passes[0], 37, 1) == 64'hBC00_0000_3C00_4000,
          $sformatf("RGBA16F image %h", target_pixel(image, scene.passes[0], 33, 20)));

    // Command checks per format
    image_read_record(image, ring.ring_base, words);
    check(pass_decode(words, 0, decoded) && decoded.clear_color == 64'hBC00_0001_3C00_4000,
          "RGBA16F command");
    words[5] = scene.passes[0].color_base + 128;
    check(!pass_decode(words, 0, decoded), "RGBA16F base aligned to 128 only");
    words[5] = scene.passes[0].color_base;
    words[6] = 32'd128;
    check(!pass_decode(words, 0, decoded), "RGBA16F pitch of 128");
    words[7] = 32'(FMT_R8);
    words[5] = scene.passes[0].color_base + 32;
    words[6] = 32'd32;
    check(pass_decode(words, 0, decoded) && decoded.clear_color == 64'h0,
          "R8 base and pitch of 32, clear color of one byte");
    words[6] = 32'd16;
    check(!pass_decode(words, 0, decoded), "R8 pitch of 16");
    words[6] = 32'd64;
    words[7] = 32'(FMT_RGB565);
    check(!pass_decode(words, 0, decoded), "RGB565 base aligned to 32");
    words[5] = scene.passes[0].color_base;
    check(pass_decode(words, 0, decoded), "RGB565 base and pitch of 64");
    words[7] = 32'(FMT_D24S8);
    check(!pass_decode(words, 0, decoded), "D24S8 target");
    words[7] = 32'h9;
    check(!pass_decode(words, 0, decoded), "format 9");

    // Two half jobs give the image of one whole-tile job
    for (int seed = 1; seed <= 2; seed++) begin
      image_t whole;
      random_options_t options;
      int differ;
      pass_t full;
      ref_result_t unused;
      image.delete();
      options = random_options_default();
      scene = scene_new(32'h1000_0000, 2);
      pass = format_random_pass(seed, FMT_RGBA16F, 70, 45, options);
      pass.color_load = (seed == 2) ? LOAD_LOAD : LOAD_CLEAR;
      pass.depth_load = (seed == 2) ? LOAD_LOAD : LOAD_CLEAR;
      scene.passes.push_back(pass);
      ring = build_scene(image, scene, 0);
      whole = image;
      result = run_context(image, ring);
      image_read_record(whole, ring.ring_base, words);
      unused = result_init();
      check(pass_decode(words, 0, full), "RGBA16F random pass command");
      for (int ty = 0; ty < 2; ty++) begin
        for (int tx = 0; tx < 3; tx++) void'(render_tile(whole, full, tx, ty, 0, 31, unused));
      end
      differ = 0;
      foreach (image[addr]) if (!whole.exists(addr) || whole[addr] !== image[addr]) differ++;
      check(result.tile_count == 12 && unused.tile_count == 6 && differ == 0 &&
            result.samples_blended == unused.samples_blended,
            $sformatf("RGBA16F halves against whole tiles, seed %0d: %0d bytes differ", seed,
                      differ));
    end
  endtask


  // FAULTS
  task automatic test_faults();
    image_t image;
    scene_t scene;
    scene_pass_t pass;
    ref_ctx_t ring;
    ref_result_t result;
    addr_t record;
    logic [31:0] value;

    scene = scene_new(32'h3000_0000, 3);
    pass = pass_default(64, 32);
    pass.nops_before = 1;
    add_rect(pass, 0, 0, 40, 8, 1, 0);
    scene.passes.push_back(pass);
    scene.passes.push_back(pass);
    ring = build_scene(image, scene, 1);
    result = run_context(image, ring);
    check(result.ring_tail == 4 && result.passes == 2 && result.tile_count == 4 &&
          result.fault_cause == FAULT_NONE,
          $sformatf("two passes with NOPs: tail %0d, %0d passes, %0d tiles, fault %0d at %08h",
                    result.ring_tail, result.passes, result.tile_count, result.fault_cause,
                    result.fault_addr));

    // Opcode 7 in the second pass command
    image_write_word(image, ring.ring_base + 64 * 3, 32'h0000_0007);
    result = run_context(image, ring);
    check(result.fault_cause == FAULT_BAD_COMMAND && result.fault_addr == ring.ring_base + 192 &&
          result.irq_status == 2'b11 && result.ring_tail == 3, "bad opcode");

    // Pitch of 64
    value = image_word(image, ring.ring_base + 64);
    image_write_word(image, ring.ring_base + 64 * 3, value);
    image_write_word(image, ring.ring_base + 64 * 3 + 24, 32'd64);
    result = run_context(image, ring);
    check(result.fault_cause == FAULT_BAD_COMMAND, "bad pitch");
    value = image_word(image, ring.ring_base + 88);
    image_write_word(image, ring.ring_base + 64 * 3 + 24, value);

    // Negative INV_W in the first triangle of the first tile
    record = image_word(image, scene.passes[0].tile_table);
    image_write_word(image, record + 16, 32'hBF80_0000);
    result = run_context(image, ring);
    check(result.fault_cause == FAULT_BAD_RECORD && result.fault_addr == record &&
          result.passes == 0, "negative INV_W");
    image_write_word(image, record + 16, 32'h3F80_0000);

    // A factor of 15 in state record 0
    image_write_word(image, scene.passes[0].state_base + 20, 32'h0000_F000);
    result = run_context(image, ring);
    check(result.fault_cause == FAULT_BAD_RECORD &&
          result.fault_addr == scene.passes[0].state_base, "invalid state");
  endtask

  // PLANES AGAINST REAL ARITHMETIC
  task automatic test_planes();
    rng_t rng;
    int worst;
    rng = rng_seed(5, 99);
    worst = 0;
    for (int n = 0; n < 300; n++) begin
      longint x[3];
      longint y[3];
      longint z[3];
      longint area;
      int tx;
      int ty;
      chr_ref_pkg::ref_plane_t plane;
      for (int i = 0; i < 3; i++) begin
        x[i] = longint'(rng_range(rng, 0, 256 * 400));
        y[i] = longint'(rng_range(rng, 0, 256 * 400));
        z[i] = longint'(rng_next(rng) & 32'hFF_FFFF);
      end
      area = (x[1] - x[0]) * (y[2] - y[0]) - (x[2] - x[0]) * (y[1] - y[0]);
      if (area == 0 || (area < 0 ? -area : area) < 256 * 256 * 4) continue;
      tx = int'(rng_range(rng, 0, 11));
      ty = int'(rng_range(rng, 0, 11));
      plane = chr_ref_pkg::plane_setup(z[0], z[1], z[2], x[1] - x[0], y[1] - y[0], x[2] - x[0],
                                       y[2] - y[0], area, x[0] - 8192 * tx, y[0] - 8192 * ty);
      for (int k = 0; k < 20; k++) begin
        longint u;
        longint v;
        real px;
        real py;
        real l1;
        real l2;
        real expected;
        longint value;
        int error;
        u = longint'(rng_range(rng, 0, 511));
        v = longint'(rng_range(rng, 0, 511));
        px = real'(8192 * tx + 16 * u);
        py = real'(8192 * ty + 16 * v);
        l1 = ((px - x[0]) * (y[2] - y[0]) - (py - y[0]) * (x[2] - x[0])) / real'(area);
        l2 = ((py - y[0]) * (x[1] - x[0]) - (px - x[0]) * (y[1] - y[0])) / real'(area);
        if (l1 < 0.0 || l2 < 0.0 || l1 + l2 > 1.0) continue;
        expected = z[0] + l1 * (z[1] - z[0]) + l2 * (z[2] - z[0]);
        value = chr_ref_pkg::plane_eval(plane, u, v);
        error = int'(value) - int'(expected + 0.5);
        if (error < 0) error = -error;
        if (error > worst) worst = error;
      end
    end
    check(worst <= 2, $sformatf("z plane differs from real interpolation by %0d", worst));
    $display("z plane: worst difference from real interpolation %0d", worst);
  endtask

  // RANDOM SCENES
  task automatic test_random();
    for (int seed = 1; seed <= 6; seed++) begin
      image_t image;
      scene_t scene;
      random_options_t options;
      ref_result_t result;
      options = random_options_default();
      options.use_textures = seed > 3;
      scene = scene_new(32'h4000_0000, 3);
      scene.passes.push_back(random_pass(seed, 70 + seed, 50, options));
      result = render(image, scene);
      check(result.fault_cause == FAULT_NONE && result.tile_count == 6 &&
            result.samples_blended > 0 && result.quad_count_min <= result.quad_count_max,
            $sformatf("random scene %0d: %0d drawn, %0d culled, %0d quads, %0d samples", seed,
                      result.triangles_drawn, result.triangles_culled, result.quad_count_min,
                      result.samples_blended));
      $display("random scene %0d: %0d drawn, %0d culled, quads %0d..%0d, texels %0d, %0d samples",
               seed, result.triangles_drawn, result.triangles_culled, result.quad_count_min,
               result.quad_count_max, result.texel_count_max, result.samples_blended);
    end
  endtask

  initial begin
    passed_count = 0;
    failed_count = 0;
    test_tables();
    test_blend_units();
    test_coverage();
    test_pass_features();
    test_textures();
    test_texture_arithmetic();
    test_texture_formats();
    test_planes();
    test_faults();
    test_format_units();
    test_fp16();
    test_format_passes();
    test_random();
    $display("%0d passed, %0d failed", passed_count, failed_count);
    if (failed_count != 0) $fatal(1, "reference model checks failed");
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on WIDTHEXPAND */

endmodule
