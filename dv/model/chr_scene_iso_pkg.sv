package chr_scene_iso_pkg;

  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  import chr_pkg::*;
  import chr_tb_pkg::*;
  import chr_ref_pkg::*;
  import chr_shader_pkg::*;
  import chr_scene_pkg::*;

  // STATES
  function automatic rstate_t textured_state(input int unsigned desc, input int unsigned shift_s,
                                             input int unsigned shift_t);
    rstate_t state;
    state = state_default(32'h0);
    state.shader.program_id = ProgTexture;
    state.shader.constant = {16'h0, 4'(shift_t), 4'(shift_s), 8'(desc)};
    return state;
  endfunction

  // Pixel rectangle with one depth.
  function automatic void add_cell(inout scene_pass_t pass, input int x0, input int y0,
                                   input int x1, input int y1, input int unsigned z,
                                   input int unsigned state);
    add_triangle(pass, triangle(256 * x0, 256 * y0, 256 * x1, 256 * y0, 256 * x1, 256 * y1, z,
                                state));
    add_triangle(pass, triangle(256 * x0, 256 * y0, 256 * x1, 256 * y1, 256 * x0, 256 * y1, z,
                                state));
  endfunction

  // REGULATOR TRAFFIC
  // Color stores of every tile, in 128-byte rows, and streams of three records, so that no
  // burst of the pass is longer than a few lines. Each tile gets its own flat color.
  function automatic scene_pass_t store_pass(input int unsigned width, input int unsigned height,
                                             input int unsigned seed);
    /* verilator no_inline_task */
    scene_pass_t pass;
    int unsigned tiles_x;
    int unsigned tiles_y;
    pass = pass_default(width, height);
    pass.seed = seed;
    pass.depth_store = 1'b0;
    pass.clear_color = mix32(seed, 32'hC1EA);
    tiles_x = (width + 31) / 32;
    tiles_y = (height + 31) / 32;
    for (int unsigned tile = 0; tile < tiles_x * tiles_y; tile++) begin
      int x;
      int y;
      pass.states.push_back(state_default(mix32(seed, tile)));
      x = 32 * int'(tile % tiles_x);
      y = 32 * int'(tile / tiles_x);
      add_cell(pass, x + 3, y + 2, x + 29, y + 30, 24'h40_0000, tile);
    end
    return pass;
  endfunction

  // ISOLATION SCENES
  // Two triangles over the whole target, sampling a texture much larger than the cache at
  // 2^step texels per pixel with one level, so that nearly every quad misses on new lines.
  function automatic scene_pass_t thrash_pass(input int unsigned width, input int unsigned height,
                                              input int unsigned texture_size,
                                              input int unsigned step, input int unsigned seed);
    /* verilator no_inline_task */
    scene_pass_t pass;
    scene_texture_t texture;
    pass = pass_default(width, height);
    pass.seed = seed;
    pass.depth_store = 1'b0;
    texture = texture_default(texture_size, texture_size);
    texture.seed = seed + 1;
    pass.textures.push_back(texture);
    pass.states.push_back(textured_state(0, $clog2(texture_size) - step,
                                         $clog2(texture_size) - step));
    add_cell(pass, 0, 0, int'(width), int'(height), 24'h10_0000, 0);
    return pass;
  endfunction

  // One small texture that stays in the cache, sampled at one texel per pixel over every
  // pixel of the target, layers times.
  function automatic scene_pass_t hit_pass(input int unsigned width, input int unsigned height,
                                           input int unsigned layers, input int unsigned seed);
    /* verilator no_inline_task */
    scene_pass_t pass;
    scene_texture_t texture;
    pass = pass_default(width, height);
    pass.seed = seed;
    pass.depth_store = 1'b0;
    texture = texture_default(16, 16);
    texture.seed = seed + 1;
    pass.textures.push_back(texture);
    pass.states.push_back(textured_state(0, 4, 4));
    for (int unsigned layer = 0; layer < layers; layer++) begin
      add_cell(pass, 0, 0, int'(width), int'(height), 24'h10_0000, 0);
    end
    return pass;
  endfunction

  // One quad per descriptor, each with a texture of its own, so that every request misses on
  // its descriptor. The quads lie on a 16-pixel grid, row by row.
  function automatic scene_pass_t desc_miss_pass(input int unsigned width,
                                                 input int unsigned height,
                                                 input int unsigned descriptors,
                                                 input int unsigned seed);
    /* verilator no_inline_task */
    scene_pass_t pass;
    int unsigned columns;
    pass = pass_default(width, height);
    pass.seed = seed;
    pass.depth_store = 1'b0;
    columns = width / 16;
    for (int unsigned d = 0; d < descriptors; d++) begin
      scene_texture_t texture;
      int x;
      int y;
      texture = texture_default(8, 8);
      texture.seed = seed + 1 + d;
      pass.textures.push_back(texture);
      pass.states.push_back(textured_state(d, 3, 3));
      x = 16 * int'(d % columns);
      y = 16 * int'(d / columns);
      add_cell(pass, x + 6, y + 6, x + 8, y + 8, 24'h10_0000, d);
    end
    return pass;
  endfunction

  // One tile with a single textured quad, both planes cleared and stored.
  function automatic scene_pass_t held_tile_pass(input int unsigned seed);
    /* verilator no_inline_task */
    scene_pass_t pass;
    scene_texture_t texture;
    pass = pass_default(32, 32);
    pass.seed = seed;
    texture = texture_default(8, 8);
    texture.seed = seed + 1;
    pass.textures.push_back(texture);
    pass.states.push_back(textured_state(0, 3, 3));
    add_cell(pass, 4, 4, 6, 6, 24'h20_0000, 0);
    return pass;
  endfunction

  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */

endpackage
