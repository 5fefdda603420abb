// SCENES OF THE RENDER TESTS
// These functions only describe scenes, so they stay out of line in every simulator.

localparam logic [31:0] AddOne = 32'h1010_1010;  // additive color that shows double coverage

function automatic chr_scene_pkg::scene_tri_t render_tri(input int x0, input int y0,
                                                         input int x1, input int y1,
                                                         input int x2, input int y2,
                                                         input int unsigned z,
                                                         input int unsigned state);
  return chr_scene_pkg::triangle(x0, y0, x1, y1, x2, y2, z, state);
endfunction

// A mesh of cols x rows cells of cell_size pixels from (x0, y0), with vertices jittered (mode 1),
// snapped to sample positions (mode 2) or exact (mode 0). Every other cell flips its diagonal.
function automatic void render_mesh(inout chr_scene_pkg::scene_pass_t pass, inout rng_t rng,
                                    input int x0, input int y0, input int cols, input int rows,
                                    input int cell_size, input int mode, input int unsigned state,
                                    input int unsigned z);
  /* verilator no_inline_task */
  int grid_x[$];
  int grid_y[$];
  for (int j = 0; j <= rows; j++) begin
    for (int i = 0; i <= cols; i++) begin
      int x;
      int y;
      x = 256 * (x0 + cell_size * i);
      y = 256 * (y0 + cell_size * j);
      if (i > 0 && i < cols && mode == 1) x += int'(rng_range(rng, 0, 64 * cell_size)) - 32 * cell_size;
      if (j > 0 && j < rows && mode == 1) y += int'(rng_range(rng, 0, 64 * cell_size)) - 32 * cell_size;
      if (i > 0 && i < cols && mode == 2) x += 16 * int'(2 + 4 * rng_range(rng, 0, 3));
      if (j > 0 && j < rows && mode == 2) y += 16 * int'(2 + 4 * rng_range(rng, 0, 3));
      grid_x.push_back(x);
      grid_y.push_back(y);
    end
  end
  for (int j = 0; j < rows; j++) begin
    for (int i = 0; i < cols; i++) begin
      int a;
      int b;
      int c;
      int d;
      a = j * (cols + 1) + i;
      b = a + 1;
      c = a + cols + 2;
      d = a + cols + 1;
      if (((i + j) & 1) == 0) begin
        chr_scene_pkg::add_triangle(pass, render_tri(grid_x[a], grid_y[a], grid_x[b], grid_y[b],
                                                     grid_x[c], grid_y[c], z, state));
        chr_scene_pkg::add_triangle(pass, render_tri(grid_x[a], grid_y[a], grid_x[c], grid_y[c],
                                                     grid_x[d], grid_y[d], z, state));
      end else begin
        chr_scene_pkg::add_triangle(pass, render_tri(grid_x[b], grid_y[b], grid_x[c], grid_y[c],
                                                     grid_x[d], grid_y[d], z, state));
        chr_scene_pkg::add_triangle(pass, render_tri(grid_x[d], grid_y[d], grid_x[a], grid_y[a],
                                                     grid_x[b], grid_y[b], z, state));
      end
    end
  end
endfunction

// A closed fan around sample 0 of pixel (cx, cy), its spokes ending on sample positions, in
// one winding or the other.
function automatic void render_fan(inout chr_scene_pkg::scene_pass_t pass, input int cx,
                                   input int cy, input int radius, input bit reverse,
                                   input int sample, input int unsigned state);
  /* verilator no_inline_task */
  int spoke_x[16];
  int spoke_y[16];
  int center_x;
  int center_y;
  spoke_x = '{2, 2, 2, 1, 0, -1, -2, -2, -2, -2, -2, -1, 0, 1, 2, 2};
  spoke_y = '{0, 1, 2, 2, 2, 2, 2, 1, 0, -1, -2, -2, -2, -2, -2, -1};
  center_x = 256 * cx + 16 * chr_ref_pkg::SampleX[0];
  center_y = 256 * cy + 16 * chr_ref_pkg::SampleY[0];
  for (int k = 0; k < 16; k++) begin
    int next;
    int ax;
    int ay;
    int bx;
    int by;
    next = (k + 1) % 16;
    ax = 256 * (cx + radius * spoke_x[k]) + 16 * chr_ref_pkg::SampleX[sample];
    ay = 256 * (cy + radius * spoke_y[k]) + 16 * chr_ref_pkg::SampleY[sample];
    bx = 256 * (cx + radius * spoke_x[next]) + 16 * chr_ref_pkg::SampleX[sample];
    by = 256 * (cy + radius * spoke_y[next]) + 16 * chr_ref_pkg::SampleY[sample];
    if (reverse) begin
      chr_scene_pkg::add_triangle(pass, render_tri(center_x, center_y, bx, by, ax, ay, 1, state));
    end else begin
      chr_scene_pkg::add_triangle(pass, render_tri(center_x, center_y, ax, ay, bx, by, 1, state));
    end
  end
endfunction

// Z that varies across a triangle.
function automatic chr_scene_pkg::scene_tri_t render_ztri(input int x0, input int y0,
                                                          input int x1, input int y1,
                                                          input int x2, input int y2,
                                                          input int unsigned z0,
                                                          input int unsigned z1,
                                                          input int unsigned z2,
                                                          input int unsigned state);
  chr_scene_pkg::scene_tri_t shape;
  shape = chr_scene_pkg::triangle(x0, y0, x1, y1, x2, y2, z0, state);
  shape.v[1].z = z1;
  shape.v[2].z = z2;
  return shape;
endfunction

// SCENES
function automatic void scene_flat_one_tile(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF40_80C0));
  chr_scene_pkg::add_triangle(pass, render_tri(845, 691, 6426, 1587, 2662, 7398, 24'h12_3456, 0));
  render_add_pass(setup, pass);
endfunction

function automatic void scene_shared_edges(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  rng_t rng;
  rng = rng_seed(seed, 32'h5EED);
  for (int mode = 0; mode < 3; mode++) begin
    chr_scene_pkg::scene_pass_t pass;
    pass = chr_scene_pkg::pass_default(64, 32);
    pass.clear_color = 32'h0;
    pass.states.push_back(chr_scene_pkg::state_additive(AddOne));
    render_mesh(pass, rng, -10, -9, 7 + mode, 5, 12 - mode, mode, 0, 1);
    render_add_pass(setup, pass);
  end
endfunction

function automatic void scene_sample_edges(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.clear_color = 32'h0;
  pass.states.push_back(chr_scene_pkg::state_additive(AddOne));
  for (int f = 0; f < 8; f++) begin
    render_fan(pass, 8 + 15 * (f % 4) + f / 4, 14 + 32 * (f / 4), 3 + (f % 3) * 2, f[0], f % 4,
               0);
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_cull(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  pass = chr_scene_pkg::pass_default(96, 64);
  pass.clear_color = 32'h0;
  for (int s = 0; s < 8; s++) begin
    state = chr_scene_pkg::state_additive(AddOne << (s % 4));
    state.cull = cull_e'(s % 4);
    state.front_ccw = (s >= 4);
    pass.states.push_back(state);
  end
  for (int s = 0; s < 8; s++) begin
    int x;
    int y;
    x = 256 * (12 * s);
    y = 256 * 2;
    // Clockwise, counter-clockwise, and zero-area shapes
    chr_scene_pkg::add_triangle(pass, render_tri(x, y, x + 2560, y + 512, x + 512, y + 5120, 1, s));
    chr_scene_pkg::add_triangle(pass, render_tri(x, y + 7680, x + 512, y + 12800, x + 2560,
                                                 y + 8192, 1, s));
    chr_scene_pkg::add_triangle(pass, render_tri(x, y + 15360, x + 1280, y + 16640, x + 2560,
                                                 y + 17920, 1, s));
    chr_scene_pkg::add_triangle(pass, render_tri(x + 100, y + 100, x + 100, y + 100, x + 2000,
                                                 y + 900, 1, s));
    chr_scene_pkg::add_triangle(pass, render_tri(x, y + 2560, x + 2560, y + 2560, x + 1000,
                                                 y + 2560, 1, s));
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_scissor(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h5C15);
  pass = chr_scene_pkg::pass_default(80, 70);
  pass.clear_color = 32'h0;
  for (int s = 0; s < 8; s++) begin
    state = chr_scene_pkg::state_additive(AddOne);
    state.scissor_en = 1'b1;
    case (s)
      0: {state.scissor_x0, state.scissor_y0, state.scissor_x1, state.scissor_y1} =
          {16'd3, 16'd5, 16'd41, 16'd33};
      1: {state.scissor_x0, state.scissor_y0, state.scissor_x1, state.scissor_y1} =
          {16'd31, 16'd31, 16'd33, 16'd33};
      2: {state.scissor_x0, state.scissor_y0, state.scissor_x1, state.scissor_y1} =
          {16'd50, 16'd40, 16'd50, 16'd60};
      3: {state.scissor_x0, state.scissor_y0, state.scissor_x1, state.scissor_y1} =
          {16'd60, 16'd10, 16'd20, 16'd30};
      4: {state.scissor_x0, state.scissor_y0, state.scissor_x1, state.scissor_y1} =
          {16'd70, 16'd60, 16'd900, 16'd900};
      5: {state.scissor_x0, state.scissor_y0, state.scissor_x1, state.scissor_y1} =
          {16'd0, 16'd0, 16'd1, 16'd70};
      default: begin
        state.scissor_x0 = 16'(rng_range(rng, 0, 79));
        state.scissor_y0 = 16'(rng_range(rng, 0, 69));
        state.scissor_x1 = 16'(rng_range(rng, 0, 100));
        state.scissor_y1 = 16'(rng_range(rng, 0, 100));
      end
    endcase
    pass.states.push_back(state);
  end
  for (int s = 0; s < 8; s++) begin
    chr_scene_pkg::add_triangle(pass, render_tri(-2000, -3000, 256 * 200, -1000, -500, 256 * 150,
                                                 1, s));
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_large_negative(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h1A26);
  pass = chr_scene_pkg::pass_default(64, 64);
  state = chr_scene_pkg::state_depth(32'hFF00_0000, CMP_LESS, 1'b1);
  state.shader.program_id = ProgBary;
  pass.states.push_back(state);
  state.blend.enable = 1'b1;
  state.blend.src_rgb = BF_SRC_ALPHA;
  state.blend.dst_rgb = BF_ONE_MINUS_SRC_ALPHA;
  state.shader.constant = 32'h8000_0000;
  state.z_func = CMP_ALWAYS;
  pass.states.push_back(state);
  // Whole-screen triangles far outside, and triangles straddling the origin
  chr_scene_pkg::add_triangle(pass, render_ztri(-256 * 30000, -256 * 20000, 256 * 30000,
                                                -256 * 100, -256 * 50, 256 * 32000, 24'h90_0000,
                                                24'h10_0000, 24'hF0_0000, 0));
  chr_scene_pkg::add_triangle(pass, render_ztri(-256 * 3000, 256 * 2000, 256 * 2500, 256 * 1500,
                                                256 * 60, -256 * 4000, 24'h20_0000, 24'hFF_FFFF,
                                                24'h00_0000, 1));
  for (int i = 0; i < 12; i++) begin
    chr_scene_pkg::scene_tri_t shape;
    for (int v = 0; v < 3; v++) begin
      int x;
      int y;
      x = int'(rng_range(rng, 0, 256 * 240)) - 256 * 120;
      y = int'(rng_range(rng, 0, 256 * 220)) - 256 * 110;
      shape.v[v] = chr_scene_pkg::vertex(x, y, rng_next(rng) & 32'hFF_FFFF);
      shape.v[v].inv_w = chr_scene_pkg::random_inv_w(rng);
    end
    shape.state = i % 2;
    shape.prim_id = 24'(i + 1);
    chr_scene_pkg::add_triangle(pass, shape);
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_depth_funcs(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  pass = chr_scene_pkg::pass_default(128, 64);
  pass.clear_depth = 24'h80_0000;
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF80_8080, CMP_ALWAYS, 1'b1));
  for (int f = 0; f < 8; f++) begin
    state = chr_scene_pkg::state_depth(32'hFF00_0000 | (32'h1F << (f % 3 * 8)) | 32'(f << 5),
                                       cmp_func_e'(f), f != 3);
    pass.states.push_back(state);
  end
  for (int f = 0; f < 8; f++) begin
    int x;
    int y;
    x = 256 * (32 * (f % 4));
    y = 256 * (32 * (f / 4));
    // A ramp in x, an opposing ramp, then the first ramp again for EQUAL
    chr_scene_pkg::add_triangle(pass, render_ztri(x, y, x + 256 * 24, y, x, y + 256 * 24,
                                                  24'h20_0000, 24'hE0_0000, 24'h20_0000, 0));
    chr_scene_pkg::add_triangle(pass, render_ztri(x, y, x + 256 * 24, y, x, y + 256 * 24,
                                                  24'hE0_0000, 24'h20_0000, 24'h60_0000, f + 1));
    chr_scene_pkg::add_triangle(pass, render_ztri(x, y, x + 256 * 24, y, x, y + 256 * 24,
                                                  24'h20_0000, 24'hE0_0000, 24'h20_0000, f + 1));
    chr_scene_pkg::add_triangle(pass, render_ztri(x + 256 * 30, y + 256 * 2, x + 256 * 30,
                                                  y + 256 * 30, x + 256 * 4, y + 256 * 30,
                                                  24'h80_0000, 24'h80_0000, 24'h80_0000, f + 1));
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_stencil(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h57E1);
  pass = chr_scene_pkg::pass_default(64, 48);
  pass.clear_stencil = 8'h80;
  pass.clear_depth = 24'h80_0000;
  for (int s = 0; s < 16; s++) begin
    state = chr_scene_pkg::state_depth(rng_next(rng) | 32'hFF00_0000, CMP_LESS, 1'b1);
    state.stencil_test = 1'b1;
    state.front.func = cmp_func_e'(s % 8);
    state.front.sfail = stencil_op_e'(s % 8);
    state.front.zfail = stencil_op_e'((s + 3) % 8);
    state.front.zpass = stencil_op_e'((s + 5) % 8);
    state.front.ref_value = 8'(8'h7E + s % 5);
    state.front.read_mask = (s < 8) ? 8'hFF : 8'hF3;
    state.front.write_mask = (s < 8) ? 8'hFF : 8'h3C;
    state.back.func = cmp_func_e'((s + 4) % 8);
    state.back.sfail = stencil_op_e'((s + 1) % 8);
    state.back.zfail = stencil_op_e'((s + 6) % 8);
    state.back.zpass = stencil_op_e'((s + 2) % 8);
    state.back.ref_value = 8'(8'h81 - s % 4);
    state.back.read_mask = (s < 8) ? 8'h7F : 8'hFF;
    state.back.write_mask = (s < 8) ? 8'hC3 : 8'hFF;
    state.front_ccw = s[0];
    pass.states.push_back(state);
  end
  for (int s = 0; s < 16; s++) begin
    int x;
    int y;
    x = 256 * (16 * (s % 4));
    y = 256 * (12 * (s / 4));
    for (int k = 0; k < 6; k++) begin
      int unsigned z;
      z = (k % 3 == 0) ? 24'h40_0000 : (k % 3 == 1) ? 24'hC0_0000 : 24'h80_0000;
      if (k % 2 == 0) begin
        chr_scene_pkg::add_triangle(pass, render_ztri(x + 128 * k, y, x + 256 * 14, y + 128 * k,
                                                      x, y + 256 * 11, z, z ^ 24'h10_0000, z, s));
      end else begin
        chr_scene_pkg::add_triangle(pass, render_ztri(x + 128 * k, y, x, y + 256 * 11,
                                                      x + 256 * 14, y + 128 * k, z,
                                                      z ^ 24'h10_0000, z, s));
      end
    end
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_random_states(inout render_setup_t setup, input int unsigned seed,
                                            input int unsigned states, input int unsigned count,
                                            input bit textures);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.states = states;
  options.triangles = count;
  options.use_textures = textures;
  render_add_pass(setup, chr_scene_pkg::random_pass(seed, 96, 64, options));
endfunction

function automatic void scene_odd_sizes(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  int unsigned widths[5];
  int unsigned heights[5];
  chr_scene_pkg::random_options_t options;
  widths = '{1, 33, 63, 40, 7};
  heights = '{1, 17, 35, 40, 65};
  options = chr_scene_pkg::random_options_default();
  options.triangles = 12;
  for (int i = 0; i < 5; i++) begin
    chr_scene_pkg::scene_pass_t pass;
    pass = chr_scene_pkg::random_pass(seed + i, widths[i], heights[i], options);
    pass.pitch_pad = i % 2;
    render_add_pass(setup, pass);
  end
endfunction

function automatic void scene_load_store(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  chr_scene_pkg::scene_pass_t pass;
  options = chr_scene_pkg::random_options_default();
  options.triangles = 12;
  setup.scenes[0].ring_log2size = 3;

  // Rendered and stored, then loaded and drawn over twice
  pass = chr_scene_pkg::random_pass(seed, 50, 24, options);
  render_add_pass(setup, pass);
  pass = chr_scene_pkg::random_pass(seed + 1, 50, 24, options);
  pass.reuse_targets = 1'b1;
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  render_add_pass(setup, pass);
  pass = chr_scene_pkg::random_pass(seed + 2, 50, 24, options);
  pass.reuse_targets = 1'b1;
  pass.color_load = LOAD_DONT_CARE;
  pass.depth_load = LOAD_LOAD;
  pass.depth_store = 1'b0;
  render_add_pass(setup, pass);
  pass = chr_scene_pkg::random_pass(seed + 3, 50, 24, options);
  pass.reuse_targets = 1'b1;
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_DONT_CARE;
  pass.color_store = 1'b0;
  render_add_pass(setup, pass);
  pass = chr_scene_pkg::random_pass(seed + 4, 50, 24, options);
  pass.reuse_targets = 1'b1;
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pass.color_store = 1'b0;
  pass.depth_store = 1'b0;
  render_add_pass(setup, pass);

  // Loads of targets written before the scene, with a padded pitch
  pass = chr_scene_pkg::random_pass(seed + 5, 40, 45, options);
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pass.pitch_pad = 2;
  render_add_pass(setup, pass);
endfunction

function automatic void scene_blend(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  rng_t rng;
  rng = rng_seed(seed, 32'hB1E0);
  for (int half = 0; half < 2; half++) begin
    chr_scene_pkg::scene_pass_t pass;
    rstate_t state;
    pass = chr_scene_pkg::pass_default(32, 32);
    state = chr_scene_pkg::state_default(32'h8000_0000);
    state.shader.program_id = ProgBary;
    state.shader.constant = 32'h6000_0000;
    pass.states.push_back(state);
    chr_scene_pkg::add_triangle(pass, render_tri(-256 * 10, -256 * 10, 256 * 150, 0, 0,
                                                 256 * 150, 1, 0));
    for (int k = 0; k < 225; k++) begin
      state = chr_scene_pkg::state_default(rng_next(rng));
      state.blend.enable = 1'b1;
      if (half == 0) begin
        state.blend.src_rgb = blend_factor_e'(k % 15);
        state.blend.dst_rgb = blend_factor_e'(k / 15);
        state.blend.src_alpha = blend_factor_e'((k / 15 + k) % 15);
        state.blend.dst_alpha = blend_factor_e'((2 * k + 3) % 15);
        state.blend.eq_rgb = blend_eq_e'((k / 15) % 3);
        state.blend.eq_alpha = blend_eq_e'(k % 3);
      end else begin
        state.blend.src_rgb = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.dst_rgb = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.src_alpha = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.dst_alpha = blend_factor_e'(rng_range(rng, 0, 14));
        state.blend.eq_rgb = blend_eq_e'(rng_range(rng, 0, 4));
        state.blend.eq_alpha = blend_eq_e'(rng_range(rng, 0, 4));
        state.blend.write_mask = 4'(k % 16);
        if (k % 3 == 0) state.blend.enable = 1'b0;
      end
      state.blend.constant = rng_next(rng);
      if (k % 4 == 1) begin
        state.shader.program_id = ProgBary;
        state.shader.constant = rng_next(rng);
      end
      pass.states.push_back(state);
      chr_scene_pkg::add_rect(pass, 2 * (k % 15), 2 * (k / 15), 2 * (k % 15) + 2, 2 * (k / 15) + 2,
                              1, k + 1);
    end
    render_add_pass(setup, pass);
  end
endfunction

// Discarding, depth-writing and early-Z-off quads at the same pixels as early-Z quads.
function automatic void scene_late_early_mix(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h1A7E);
  pass = chr_scene_pkg::pass_default(32, 32);
  // 0 early, 1 discard, 2 depth writer, 3 early-Z off, 4 early with stencil
  state = chr_scene_pkg::state_depth(32'hFF30_3030, CMP_LESS, 1'b1);
  pass.states.push_back(state);
  state = chr_scene_pkg::state_depth(32'h0060_6060, CMP_LESS, 1'b1);
  state.shader.program_id = ProgDiscard;
  state.shader.constant = 32'h5A60_6060;
  state.shader.discards = 1'b1;
  pass.states.push_back(state);
  state = chr_scene_pkg::state_depth(32'h0, CMP_LEQUAL, 1'b1);
  state.shader.program_id = ProgDepth;
  state.shader.constant = 32'h0840_0000;
  state.shader.writes_depth = 1'b1;
  pass.states.push_back(state);
  state = chr_scene_pkg::state_depth(32'hFFA0_20A0, CMP_GREATER, 1'b1);
  state.shader.early_z_off = 1'b1;
  pass.states.push_back(state);
  state = chr_scene_pkg::state_depth(32'hFF10_90F0, CMP_LESS, 1'b1);
  state.stencil_test = 1'b1;
  state.front.zpass = SOP_INCR;
  state.back.zpass = SOP_INCR;
  state.front.func = CMP_GEQUAL;
  state.back.func = CMP_GEQUAL;
  state.front.ref_value = 8'd3;
  state.back.ref_value = 8'd3;
  pass.states.push_back(state);
  for (int k = 0; k < 24; k++) begin
    int unsigned z;
    int unsigned kind;
    int x;
    int y;
    kind = (k < 10) ? k % 5 : rng_range(rng, 0, 4);
    z = 24'h40_0000 + 24'(rng_range(rng, 0, 24'h80_0000));
    x = 256 * int'(rng_range(rng, 0, 4));
    y = 256 * int'(rng_range(rng, 0, 4));
    if (k % 2 == 0) begin
      chr_scene_pkg::add_rect(pass, x / 256, y / 256, x / 256 + 20 + k % 4, y / 256 + 18, z, kind);
    end else begin
      chr_scene_pkg::add_triangle(pass, render_ztri(x, y, x + 256 * 30, y + 256 * 3,
                                                    x + 256 * 5, y + 256 * 29, z,
                                                    z ^ 24'h3F_0000, z ^ 24'h0F_F000, kind));
    end
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_multi_context(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = 20;
  for (int c = 0; c < NumContexts; c++) begin
    setup.weights[c] = 1 + 2 * c;
    for (int p = 0; p < 2; p++) begin
      render_add_pass(setup, chr_scene_pkg::random_pass(seed + 10 * c + p, 32 + 8 * c, 32,
                                                        options), c);
    end
  end
endfunction

function automatic void scene_back_to_back(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = 15;
  setup.scenes[0].ring_log2size = 3;
  for (int p = 0; p < 5; p++) begin
    chr_scene_pkg::scene_pass_t pass;
    pass = chr_scene_pkg::random_pass(seed + p, 24 + 8 * p, 24, options);
    pass.nops_before = (p == 2) ? 1 : 0;
    render_add_pass(setup, pass);
  end
endfunction

function automatic void scene_empty_tiles(inout render_setup_t setup);
  /* verilator no_inline_task */
  for (int p = 0; p < 2; p++) begin
    chr_scene_pkg::scene_pass_t pass;
    pass = chr_scene_pkg::pass_default(64, 64);
    pass.end_only_empty = p;
    pass.states.push_back(chr_scene_pkg::state_default(32'hFF12_3456));
    chr_scene_pkg::add_triangle(pass, render_tri(256 * 40, 256 * 40, 256 * 60, 256 * 42,
                                                 256 * 45, 256 * 60, 1, 0));
    chr_scene_pkg::add_triangle(pass, render_tri(256 * 40, 256 * 5, 256 * 60, 256 * 6,
                                                 256 * 50, 256 * 20, 1, 0));
    render_add_pass(setup, pass);
  end
endfunction

function automatic void scene_hiz(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rng_t rng;
  rng = rng_seed(seed, 32'h41A2);
  pass = chr_scene_pkg::pass_default(64, 32);
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF20_4060, CMP_LESS, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF60_4020, CMP_GREATER, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF80_8080, CMP_LEQUAL, 1'b0));
  for (int layer = 0; layer < 6; layer++) begin
    int unsigned z;
    z = (layer < 3) ? 24'h30_0000 * (layer + 1) : 24'hF0_0000 - 24'h30_0000 * (layer - 3);
    render_mesh(pass, rng, -4 - layer, -3, 5, 3, 16, 1, (layer == 4) ? 1 : (layer == 5) ? 2 : 0,
                z);
  end
  render_add_pass(setup, pass);
endfunction

function automatic void scene_bad_record(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_tri_t shape;
  pass = chr_scene_pkg::pass_default(64, 32);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_FF00));
  chr_scene_pkg::add_rect(pass, 2, 2, 20, 20, 1, 0);
  shape = render_tri(256 * 40, 256 * 4, 256 * 60, 256 * 8, 256 * 44, 256 * 30, 1, 0);
  shape.v[2].inv_w = 32'hBF80_0000;
  chr_scene_pkg::add_triangle(pass, shape);
  render_add_pass(setup, pass);
endfunction

// A STATE record mid-stream names a state with a blend factor of 15.
function automatic void scene_bad_state(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_FF00));
  state = chr_scene_pkg::state_default(32'hFFFF_0000);
  state.blend.dst_alpha = blend_factor_e'(4'hF);
  pass.states.push_back(state);
  chr_scene_pkg::add_rect(pass, 2, 2, 20, 20, 1, 0);
  chr_scene_pkg::add_rect(pass, 40, 40, 50, 50, 1, 0);
  chr_scene_pkg::add_rect(pass, 42, 42, 60, 60, 1, 1);
  render_add_pass(setup, pass);
endfunction

// A TEXTURE quad names a descriptor with a wrap mode of 3.
function automatic void scene_bad_desc(inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(64, 32);
  texture = chr_scene_pkg::texture_default(16, 16);
  pass.textures.push_back(texture);
  texture.wrap_t = 2'd3;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 4, 4, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(1, 4, 4, 0, 1'b0, 1'b0, 1'b0)));
  chr_scene_pkg::add_rect(pass, 0, 0, 8, 8, 1, 0);
  chr_scene_pkg::add_rect(pass, 40, 10, 44, 14, 1, 1);
  render_add_pass(setup, pass);
endfunction

// TEXTURES
// TEXTURE program constant: descriptor, coordinate shifts, LOD, explicit LOD and negation.
function automatic logic [31:0] texture_constant(input int desc, input int shift_s,
                                                 input int shift_t, input int lod_4_4,
                                                 input bit explicit_lod, input bit negate_s,
                                                 input bit negate_t);
  return {5'h0, negate_t, negate_s, explicit_lod, 8'(lod_4_4), 4'(shift_t), 4'(shift_s),
          8'(desc)};
endfunction

function automatic rstate_t texture_state(input logic [31:0] constant);
  rstate_t state;
  state = chr_scene_pkg::state_default(constant);
  state.shader.program_id = ProgTexture;
  return state;
endfunction

// One rect per state over a grid of cells of the target.
function automatic void texture_cells(inout chr_scene_pkg::scene_pass_t pass, input int cell_size);
  /* verilator no_inline_task */
  int cols;
  cols = int'(pass.width) / cell_size;
  foreach (pass.states[s]) begin
    chr_scene_pkg::add_rect(pass, cell_size * (s % cols), cell_size * (s / cols), cell_size * (s % cols) + cell_size,
                            cell_size * (s / cols) + cell_size, 1, s);
  end
endfunction

function automatic void scene_texture(inout render_setup_t setup, input string name,
                                      input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(64, 32);
  case (name)
    "render_texture_mag": begin
      for (int i = 0; i < 2; i++) begin
        texture = chr_scene_pkg::texture_default(16, 16);
        texture.mag_linear = i;
        texture.seed = seed + i;
        pass.textures.push_back(texture);
      end
      for (int s = 0; s < 12; s++) begin
        pass.states.push_back(texture_state(texture_constant(s % 2, 4 + s / 4, 4 + (s / 2) % 3,
                                                             0, 1'b0, s % 3 == 0, s % 5 == 0)));
      end
    end
    "render_texture_min": begin
      for (int i = 0; i < 6; i++) begin
        texture = chr_scene_pkg::texture_default(64, 64);
        texture.levels = 0;
        texture.mip_mode = 2'(i % 3);
        texture.min_linear = i / 3;
        texture.seed = seed + i;
        pass.textures.push_back(texture);
      end
      for (int s = 0; s < 24; s++) begin
        pass.states.push_back(texture_state(texture_constant(s % 6, (s / 6) % 4, (s / 12) + 1,
                                                             0, 1'b0, 1'b0, 1'b0)));
      end
    end
    "render_texture_wrap": begin
      for (int i = 0; i < 9; i++) begin
        texture = chr_scene_pkg::texture_default(8, 16);
        texture.wrap_s = 2'(i % 3);
        texture.wrap_t = 2'(i / 3);
        texture.mag_linear = i % 2;
        texture.seed = seed + i;
        pass.textures.push_back(texture);
      end
      for (int s = 0; s < 18; s++) begin
        pass.states.push_back(texture_state(texture_constant(s % 9, 2, 3, 0, 1'b0, s >= 9,
                                                             s % 2 == 1)));
      end
    end
    "render_texture_npot": begin
      for (int i = 0; i < 4; i++) begin
        texture = chr_scene_pkg::texture_default(37 - 6 * i, 23 + 5 * i);
        texture.levels = 0;
        texture.mip_mode = (i < 2) ? MIP_LINEAR : MIP_NEAREST;
        texture.min_linear = i % 2;
        texture.wrap_s = 2'(i % 3);
        texture.seed = seed + i;
        pass.textures.push_back(texture);
      end
      for (int s = 0; s < 16; s++) begin
        pass.states.push_back(texture_state(texture_constant(s % 4, 1 + s / 4, 2 + s / 8,
                                                             (s >= 12) ? 127 : 0, s >= 12, 1'b0,
                                                             1'b0)));
      end
    end
    default: begin
      // Bias, explicit LOD and the LOD clamps of the descriptor
      for (int i = 0; i < 4; i++) begin
        texture = chr_scene_pkg::texture_default(32, 32);
        texture.levels = 0;
        texture.mip_mode = (i % 2) ? MIP_LINEAR : MIP_NEAREST;
        texture.min_lod = (i >= 2) ? 16 : 0;
        texture.max_lod = (i == 3) ? 40 : 255;
        texture.seed = seed + i;
        pass.textures.push_back(texture);
      end
      for (int s = 0; s < 24; s++) begin
        pass.states.push_back(texture_state(texture_constant(s % 4, 2 + (s / 4) % 3, 3,
                                                             -40 + 9 * s, s >= 16, 1'b0, 1'b0)));
      end
    end
  endcase
  texture_cells(pass, 8);
  render_add_pass(setup, pass);
endfunction

// SCENE FILES
function automatic bit scene_cases(inout render_setup_t setup);
  /* verilator no_inline_task */
  string directory;
  string files[4];
  int unsigned errors;
  files = '{"single_triangle.scene", "hexagon_fan.scene", "depth_stencil.scene",
            "texture_quad.scene"};
  if (!$value$plusargs("cases=%s", directory)) directory = "dv/tests/cases";
  errors = 0;
  foreach (files[i]) begin
    errors += chr_scene_pkg::load_scene_file({directory, "/", files[i]}, setup.scenes[0]);
  end
  setup.scenes[0].ring_log2size = 3;
  setup.active[0] = 1'b1;
  return errors == 0 && setup.scenes[0].passes.size() != 0;
endfunction

// Fills the setup for a test name. Returns 0 for a name that is not a render test.
function automatic bit render_scene_for(input string name, input int unsigned seed_of_run,
                                        inout render_setup_t setup);
  /* verilator no_inline_task */
  case (name)
    "render_flat_one_tile": scene_flat_one_tile(setup);
    "render_shared_edges": scene_shared_edges(setup, 11);
    "render_sample_edges": scene_sample_edges(setup);
    "render_cull": scene_cull(setup);
    "render_scissor": scene_scissor(setup, 12);
    "render_large_negative": scene_large_negative(setup, 13);
    "render_depth_funcs": scene_depth_funcs(setup);
    "render_stencil": scene_stencil(setup, 14);
    "render_state_changes": scene_random_states(setup, 15, 12, 50, 1'b0);
    "render_odd_sizes": scene_odd_sizes(setup, 16);
    "render_load_store": scene_load_store(setup, 17);
    "render_blend": begin
      // Every cell has a state of its own, so each quad waits for a state read. Short memory
      // latency keeps that wait from setting the length of the run.
      scene_blend(setup, 18);
      setup.memory_gentle = 1'b1;
    end
    "render_late_early_mix": begin
      scene_late_early_mix(setup, 19);
      setup.hiz_both = 1'b1;
    end
    "render_shader_latency": begin
      scene_random_states(setup, 20, 6, 40, 1'b0);
      setup.shader_latency_min = 300;
      setup.shader_latency_max = 500;
      setup.memory_gentle = 1'b1;
    end
    "render_random_1": scene_random_states(setup, 21, 4, 40, 1'b0);
    "render_random_2": scene_random_states(setup, 22, 6, 50, 1'b0);
    "render_random_3": scene_random_states(setup, 23 + seed_of_run % 1000, 8, 40, 1'b0);
    "render_multi_context": scene_multi_context(setup, 24);
    "render_back_to_back": scene_back_to_back(setup, 25);
    "render_empty_tiles": scene_empty_tiles(setup);
    "render_hiz_both": begin
      scene_hiz(setup, 26);
      setup.hiz_both = 1'b1;
    end
    "render_bad_record": begin
      scene_bad_record(setup);
      setup.expect_fault = 1'b1;
    end
    "render_bad_state": begin
      scene_bad_state(setup);
      setup.expect_fault = 1'b1;
    end
    "render_bad_desc": begin
      scene_bad_desc(setup);
      setup.expect_fault = 1'b1;
    end
    "render_texture_mag", "render_texture_min", "render_texture_wrap", "render_texture_npot",
    "render_texture_lod": scene_texture(setup, name, 27);
    "render_texture_random": scene_random_states(setup, 28, 6, 30, 1'b1);
    "render_cases": return scene_cases(setup);
    "fill_rate": begin
      fill_scene(setup);
      setup.benchmark = 1'b1;
      setup.budget = 2_000_000;
    end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction
