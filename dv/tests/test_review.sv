// REVIEW TESTS
// Cases of the design review that need the whole block: late quads at the end of a tile,
// a discarding quad followed by an early quad, HiZ with shader depth or stencil side effects,
// and faults of one context in mid-tile.

// SHADER RETURN STEERING
// The shader model draws a latency per quad. These modes rewrite it from outside, between
// clock edges, so that the model picks the changed values at the next edge.
typedef enum int unsigned {
  STEER_OFF,
  STEER_LATE_LAST,     // discarding quads of a tile return after every other quad of it
  STEER_LATE_AT_ONCE   // discarding quads return at once, the others after 20 to 200 clocks
                       // (in the right half, discarding quads take 0 to 3 clocks)
} review_steer_e;

localparam longint unsigned ReviewHeld = 64'h7FFF_FFFF_0000_0000;
localparam int unsigned ReviewQuietGap = 40;  // clocks without a dispatch of the tile

review_steer_e   review_steer = STEER_OFF;
longint unsigned review_tile_dispatch [int unsigned];
bit              review_released [longint unsigned];
rng_t            review_rng;
int unsigned     review_held_tiles;
int unsigned     review_late_dispatches;

// Return statistics: the last return of every tile, and for the discard-then-early case the
// clocks from a discarding quad's return to the next early dispatch at its position.
shader_quad_t    review_in_flight [NumLanes][tag_t];
bit              review_tile_last_late [int unsigned];
longint unsigned review_late_return [longint unsigned];
longint unsigned review_late_latency_max;
bit              review_late_pending [longint unsigned];
int unsigned     review_gap_count [4];  // before, up to 4, 5 to 16, over 16 clocks after
bit              review_gap_seen [int unsigned];

longint unsigned review_late_dispatch_cycle [NumLanes][tag_t];

function automatic longint unsigned review_position_key(input shader_quad_t quad);
  return (longint'(quad.ctx) << 32) | (longint'(quad.y) << 16) | longint'(quad.x);
endfunction

function automatic int unsigned review_tile_key(input shader_quad_t quad);
  return (int'(quad.ctx) << 16) | ((int'(quad.y) / TileSize) << 8) | (int'(quad.x) / TileSize);
endfunction

task automatic review_steer_start(input review_steer_e mode);
  review_tile_dispatch.delete();
  review_released.delete();
  review_rng = rng_seed(test_seed, 32'h57EE);
  review_held_tiles = 0;
  review_late_dispatches = 0;
  review_tile_last_late.delete();
  review_late_return.delete();
  review_late_latency_max = 0;
  review_late_pending.delete();
  review_gap_seen.delete();
  review_gap_count = '{0, 0, 0, 0};
  for (int lane = 0; lane < NumLanes; lane++) review_in_flight[lane].delete();
  review_steer = mode;
endtask

always @(posedge clk) begin
  if (rst_n && review_steer != STEER_OFF) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (ret_valid[lane] && ret_ready[lane] && review_in_flight[lane].exists(ret[lane].tag)) begin
        shader_quad_t quad;
        quad = review_in_flight[lane][ret[lane].tag];
        review_in_flight[lane].delete(ret[lane].tag);
        review_tile_last_late[review_tile_key(quad)] = quad.program_id == ProgDiscard;
        if (quad.program_id == ProgDiscard) begin
          if (review_late_pending.exists(review_position_key(quad))) begin
            review_late_pending.delete(review_position_key(quad));
            review_late_return[review_position_key(quad)] = cycle;
          end
          if (cycle - review_late_dispatch_cycle[lane][ret[lane].tag] > review_late_latency_max) begin
            review_late_latency_max = cycle - review_late_dispatch_cycle[lane][ret[lane].tag];
          end
        end
      end
      if (disp_valid[lane] && disp_ready[lane]) begin
        review_tile_dispatch[review_tile_key(disp[lane])] = cycle;
        review_in_flight[lane][disp[lane].tag] = disp[lane];
        review_late_dispatch_cycle[lane][disp[lane].tag] = cycle;
        if (disp[lane].program_id == ProgDiscard) begin
          review_late_dispatches++;
          review_late_pending[review_position_key(disp[lane])] = 1'b1;
        end else if (review_late_pending.exists(review_position_key(disp[lane]))) begin
          review_gap_count[0]++;
          review_late_pending.delete(review_position_key(disp[lane]));
        end else if (review_late_return.exists(review_position_key(disp[lane]))) begin
          longint unsigned gap;
          gap = cycle - review_late_return[review_position_key(disp[lane])];
          review_gap_count[(gap <= 4) ? 1 : (gap <= 16) ? 2 : 3]++;
          review_gap_seen[int'(gap)] = 1'b1;
          review_late_return.delete(review_position_key(disp[lane]));
        end
      end
    end
  end
end

always @(negedge clk) begin
  if (rst_n && review_steer == STEER_LATE_LAST) begin
    int unsigned others [int unsigned];
    int unsigned held [int unsigned];
    others.delete();
    held.delete();
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int i = 0; i < u_shader.jobs[lane].size(); i++) begin
        if (u_shader.jobs[lane][i].quad.program_id != ProgDiscard) begin
          int unsigned key;
          key = review_tile_key(u_shader.jobs[lane][i].quad);
          others[key] = others.exists(key) ? others[key] + 1 : 1;
        end
      end
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int i = 0; i < u_shader.jobs[lane].size(); i++) begin
        longint unsigned serial;
        int unsigned key;
        serial = u_shader.jobs[lane][i].serial;
        if (u_shader.jobs[lane][i].quad.program_id != ProgDiscard ||
            review_released.exists(serial)) continue;
        key = review_tile_key(u_shader.jobs[lane][i].quad);
        if (others.exists(key) || !review_tile_dispatch.exists(key) ||
            cycle - review_tile_dispatch[key] < ReviewQuietGap) begin
          u_shader.jobs[lane][i].due = ReviewHeld;
          held[key] = 1;
        end else begin
          u_shader.jobs[lane][i].due = u_shader.cycle_q + longint'(rng_range(review_rng, 0, 6));
          review_released[serial] = 1'b1;
        end
      end
    end
    if (held.num() > review_held_tiles) review_held_tiles = held.num();
  end

  // A quad offered at the dispatch edge itself needs the latency bounds set before that edge.
  if (rst_n && review_steer == STEER_LATE_AT_ONCE) begin
    bit discarding;
    bit late_jitter;  // right half of the target: up to 3 clocks, to vary the phase
    discarding = 1'b0;
    late_jitter = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (disp_valid[lane] && disp[lane].program_id == ProgDiscard) begin
        discarding = 1'b1;
        if (disp[lane].x >= 16'(TileSize)) late_jitter = 1'b1;
      end
    end
    if (discarding) u_shader.set_latency(0, late_jitter ? 3 : 0);
    else u_shader.set_latency(20, 200);
  end
end

// SCENE HELPERS
function automatic rstate_t review_discard_state(input logic [7:0] mask,
                                                 input logic [23:0] color, input bit additive);
  rstate_t state;
  state = chr_scene_pkg::state_depth(32'h0, CMP_LESS, 1'b1);
  state.shader.program_id = ProgDiscard;
  state.shader.discards = 1'b1;
  state.shader.constant = {mask, color};
  if (additive) begin
    state.blend.enable = 1'b1;
    state.blend.dst_rgb = BF_ONE;
    state.blend.dst_alpha = BF_ZERO;
  end
  return state;
endfunction

function automatic rstate_t review_depth_writer(input cmp_func_e func, input logic [23:0] depth,
                                                input logic [7:0] step);
  rstate_t state;
  state = chr_scene_pkg::state_depth(32'h0, func, 1'b1);
  state.shader.program_id = ProgDepth;
  state.shader.writes_depth = 1'b1;
  state.shader.constant = {step, depth};
  return state;
endfunction

function automatic rstate_t review_stencil_state(input logic [31:0] color, input cmp_func_e func,
                                                 input logic [7:0] reference,
                                                 input stencil_op_e sfail,
                                                 input stencil_op_e zfail,
                                                 input stencil_op_e zpass);
  rstate_t state;
  state = chr_scene_pkg::state_depth(color, CMP_LESS, 1'b1);
  state.stencil_test = 1'b1;
  state.front.func = func;
  state.front.ref_value = reference;
  state.front.sfail = sfail;
  state.front.zfail = zfail;
  state.front.zpass = zpass;
  state.back = state.front;
  return state;
endfunction

// SCENES
// Every tile ends with three layers of discarding quads over its top-left quads, the words
// that resolve reads first.
function automatic void scene_review_last_late(inout render_setup_t setup,
                                               input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h1A57);
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.clear_depth = 24'hC0_0000;
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF40_3020, CMP_LESS, 1'b1));
  state = chr_scene_pkg::state_depth(32'hFF00_0000, CMP_LESS, 1'b1);
  state.shader.program_id = ProgBary;
  pass.states.push_back(state);
  pass.states.push_back(review_discard_state(8'h11, 24'h10_2030, 1'b1));
  pass.states.push_back(review_discard_state(8'h24, 24'h30_1008, 1'b1));
  pass.states.push_back(review_discard_state(8'h42, 24'h08_3010, 1'b1));

  // Background and random early triangles
  chr_scene_pkg::add_rect(pass, 0, 0, 64, 64, 24'hA0_0000, 0);
  for (int k = 0; k < 32; k++) begin
    int cx;
    int cy;
    int unsigned z;
    cx = int'(rng_range(rng, 0, 256 * 64));
    cy = int'(rng_range(rng, 0, 256 * 64));
    z = 24'h20_0000 + 24'(rng_range(rng, 0, 24'h80_0000));
    chr_scene_pkg::add_triangle(pass, render_ztri(
        cx - int'(rng_range(rng, 256, 256 * 20)), cy - int'(rng_range(rng, 256, 256 * 20)),
        cx + int'(rng_range(rng, 256, 256 * 20)), cy - int'(rng_range(rng, 0, 256 * 10)),
        cx - int'(rng_range(rng, 0, 256 * 10)), cy + int'(rng_range(rng, 256, 256 * 20)),
        z, z ^ 24'h0F_0000, z ^ 24'h00_F000, k % 2));
  end

  // Discarding layers last in every tile, each nearer than the one before
  for (int ty = 0; ty < 2; ty++) begin
    for (int tx = 0; tx < 2; tx++) begin
      for (int layer = 0; layer < 3; layer++) begin
        chr_scene_pkg::add_rect(pass, 32 * tx, 32 * ty, 32 * tx + 8 + 2 * layer, 32 * ty + 4,
                                24'h18_0000 - 24'h04_0000 * layer, 2 + layer);
      end
    end
  end
  render_add_pass(setup, pass);
endfunction

// Pairs at fresh quad positions: a discarding quad, filler quads elsewhere in the tile so
// that the early quad is allocated a varying number of clocks later, then an opaque early
// quad at the same pixels. Each triangle stays inside one quad.
function automatic chr_scene_pkg::scene_tri_t review_quad_tri(input int x, input int y,
                                                              input int unsigned z,
                                                              input int unsigned state);
  return render_tri(256 * x, 256 * y, 256 * (x + 2), 256 * y, 256 * x, 256 * (y + 2), z, state);
endfunction

function automatic void scene_review_discard_then_early(inout render_setup_t setup,
                                                        input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rng_t rng;
  logic [7:0] masks[4];
  rng = rng_seed(seed, 32'hD15C);
  masks = '{8'h0F, 8'h33, 8'h81, 8'h00};
  pass = chr_scene_pkg::pass_default(64, 32);
  for (int s = 0; s < 4; s++) begin
    pass.states.push_back(review_discard_state(masks[s], 24'h20_40C0 + 24'(s * 24'h10_1010),
                                               1'b0));
  end
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF20_80E0, CMP_LESS, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF55_5555));
  for (int tx = 0; tx < 2; tx++) begin
    int filler;
    filler = 0;
    for (int pair = 0; pair < 96; pair++) begin
      int x;
      int y;
      x = 32 * tx + 2 * (pair % 16);
      y = 2 * (pair / 16);
      chr_scene_pkg::add_triangle(pass, review_quad_tri(x, y, 24'h30_0000, pair % 4));
      for (int f = 0; f < (pair * 5) % 16; f++) begin
        chr_scene_pkg::add_triangle(pass, review_quad_tri(32 * tx + 2 * (filler % 16),
                                                          16 + 2 * ((filler / 16) % 8),
                                                          24'h80_0000, 5));
        filler++;
      end
      chr_scene_pkg::add_triangle(pass, review_quad_tri(
          x, y, 24'h20_0000 + 24'(rng_range(rng, 0, 24'h20_0000)), 4));
    end
  end
  render_add_pass(setup, pass);
endfunction

// Depth writers whose interpolated depth lies beyond the stored range, so that HiZ would reject
// their blocks, while the shader's depth passes.
function automatic void scene_review_hiz_shader_depth(inout render_setup_t setup,
                                                      input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rng_t rng;
  rng = rng_seed(seed, 32'h412D);
  pass = chr_scene_pkg::pass_default(96, 64);
  pass.clear_depth = 24'h30_0000;
  // 0 near fill, 1 LESS writer, 2 GREATER writer, 3 LESS writer that fails, 4 far early quads,
  // 5 GEQUAL writer
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF30_3030, CMP_LESS, 1'b1));
  pass.states.push_back(review_depth_writer(CMP_LESS, 24'h10_0000, 8'h03));
  pass.states.push_back(review_depth_writer(CMP_GREATER, 24'hE0_0000, 8'h05));
  pass.states.push_back(review_depth_writer(CMP_LESS, 24'hF8_0000, 8'h01));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF00_FF00, CMP_LESS, 1'b1));
  pass.states.push_back(review_depth_writer(CMP_GEQUAL, 24'hF0_0000, 8'h00));

  chr_scene_pkg::add_rect(pass, 0, 0, 48, 64, 24'h20_0000, 0);
  chr_scene_pkg::add_rect(pass, 4, 4, 92, 28, 24'hF0_0000, 1);
  chr_scene_pkg::add_rect(pass, 8, 30, 88, 60, 24'h00_0100, 2);
  chr_scene_pkg::add_rect(pass, 20, 10, 70, 50, 24'h00_1000, 3);
  chr_scene_pkg::add_rect(pass, 0, 0, 96, 64, 24'hFF_0000, 4);
  chr_scene_pkg::add_rect(pass, 40, 20, 96, 64, 24'h00_0200, 5);
  for (int k = 0; k < 12; k++) begin
    int x;
    int y;
    x = int'(rng_range(rng, 0, 80));
    y = int'(rng_range(rng, 0, 48));
    chr_scene_pkg::add_triangle(pass, render_ztri(256 * x, 256 * y, 256 * (x + 16), 256 * y + 77,
                                                  256 * x + 130, 256 * (y + 16), 24'hFF_F000,
                                                  24'hF0_0000, 24'hE8_0000, (k % 2 == 0) ? 1 : 5));
  end
  render_add_pass(setup, pass);
endfunction

// Stencil operations on a failed stencil or depth test over blocks whose stored depth is
// nearer than every triangle drawn there.
function automatic void scene_review_hiz_stencil(inout render_setup_t setup,
                                                 input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h5F11);
  pass = chr_scene_pkg::pass_default(96, 64);
  pass.clear_depth = 24'h20_0000;
  pass.clear_stencil = 8'h10;
  // 0 near fill, 1 SFAIL INCR, 2 ZFAIL INCR, 3 masked ops, 4 far quads without side effects,
  // 5 and 6 show the stencil values in color
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF30_3030, CMP_LESS, 1'b1));
  pass.states.push_back(review_stencil_state(32'hFF00_00FF, CMP_NEVER, 8'h00, SOP_INCR, SOP_KEEP,
                                             SOP_KEEP));
  pass.states.push_back(review_stencil_state(32'hFF00_FF00, CMP_ALWAYS, 8'h00, SOP_KEEP, SOP_INCR,
                                             SOP_KEEP));
  state = review_stencil_state(32'hFFFF_0000, CMP_EQUAL, 8'h11, SOP_INVERT, SOP_DECR_WRAP,
                               SOP_ZERO);
  state.front.write_mask = 8'h0F;
  state.back.write_mask = 8'h0F;
  pass.states.push_back(state);
  pass.states.push_back(review_stencil_state(32'hFF80_8080, CMP_ALWAYS, 8'h00, SOP_KEEP,
                                             SOP_KEEP, SOP_KEEP));
  state = review_stencil_state(32'hFF00_80FF, CMP_EQUAL, 8'h12, SOP_KEEP, SOP_KEEP, SOP_KEEP);
  state.z_func = CMP_ALWAYS;
  state.z_write = 1'b0;
  pass.states.push_back(state);
  state = review_stencil_state(32'hFFFF_8000, CMP_LESS, 8'h10, SOP_KEEP, SOP_KEEP, SOP_KEEP);
  state.z_func = CMP_ALWAYS;
  state.z_write = 1'b0;
  state.blend.enable = 1'b1;
  state.blend.dst_rgb = BF_ONE;
  pass.states.push_back(state);

  chr_scene_pkg::add_rect(pass, 0, 0, 40, 64, 24'h10_0000, 0);
  for (int layer = 0; layer < 3; layer++) begin
    chr_scene_pkg::add_rect(pass, 4 * layer, 2 + 8 * layer, 60 + 12 * layer, 40 + 8 * layer,
                            24'hF0_0000, 1);
    chr_scene_pkg::add_rect(pass, 30 - 8 * layer, 6 * layer, 90, 30 + 10 * layer, 24'hE0_0000,
                            2);
  end
  chr_scene_pkg::add_rect(pass, 10, 10, 80, 56, 24'hF8_0000, 3);
  chr_scene_pkg::add_rect(pass, 0, 0, 96, 64, 24'hFF_0000, 4);
  for (int k = 0; k < 10; k++) begin
    int x;
    int y;
    x = int'(rng_range(rng, 0, 80));
    y = int'(rng_range(rng, 0, 48));
    chr_scene_pkg::add_triangle(pass, render_ztri(256 * x, 256 * y, 256 * (x + 16), 256 * y + 99,
                                                  256 * x + 45, 256 * (y + 16), 24'hFA_0000,
                                                  24'hF2_0000, 24'hFF_0000, 1 + k % 3));
  end
  chr_scene_pkg::add_rect(pass, 0, 0, 96, 64, 24'h00_0000, 5);
  chr_scene_pkg::add_rect(pass, 0, 0, 96, 64, 24'h00_0000, 6);
  render_add_pass(setup, pass);
endfunction

// FAULTS IN MID-TILE
// Context 1 renders a good pass, then a pass that faults while its tiles are in flight, with
// context 0 rendering beside it. A context reset then lets context 1 render again.
task automatic review_remove_target(ref chr_ref_pkg::image_t image,
                                    input chr_scene_pkg::scene_pass_t pass);
  int unsigned tiles;
  tiles = ((pass.width + 31) / 32) * ((pass.height + 31) / 32);
  for (addr_t offset = 0; offset < pass.color_pitch * 32 * ((pass.height + 31) / 32); offset++) begin
    if (image.exists(pass.color_base + offset)) image.delete(pass.color_base + offset);
  end
  for (addr_t offset = 0; offset < 16384 * tiles; offset++) begin
    if (image.exists(pass.depth_base + offset)) image.delete(pass.depth_base + offset);
  end
endtask

function automatic render_target_t review_target(input int unsigned ctx, input int unsigned index,
                                                 input chr_scene_pkg::scene_pass_t pass);
  render_target_t target;
  target.ctx = ctx;
  target.index = index;
  target.color_base = pass.color_base;
  target.color_pitch = pass.color_pitch;
  target.depth_base = pass.depth_base;
  target.width = pass.width;
  target.height = pass.height;
  target.tiles_x = (pass.width + 31) / 32;
  target.tiles_y = (pass.height + 31) / 32;
  return target;
endfunction

// The faulting pass: random triangles, and for the error case a long stream in tile 1.
function automatic chr_scene_pkg::scene_pass_t review_fault_pass(input int unsigned seed,
                                                                 input bit long_stream);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::random_options_t options;
  rng_t rng;
  rng = rng_seed(seed, 32'hFA17);
  options = chr_scene_pkg::random_options_default();
  options.triangles = 30;
  pass = chr_scene_pkg::random_pass(seed, 64, 64, options);
  pass.color_store = 1'b1;
  pass.depth_store = 1'b1;
  chr_scene_pkg::add_rect(pass, 0, 0, 32, 32, 24'h00_0000, 0);
  if (long_stream) begin
    for (int k = 0; k < 120; k++) begin
      int x;
      int y;
      x = 32 + int'(rng_range(rng, 0, 28));
      y = int'(rng_range(rng, 0, 28));
      chr_scene_pkg::add_triangle(pass, render_tri(256 * x, 256 * y, 256 * (x + 3), 256 * y + 40,
                                                   256 * x + 90, 256 * (y + 3),
                                                   rng_next(rng) & 24'hFF_FFFF, k % 4));
    end
  end
  return pass;
endfunction

task automatic review_fault_test(input bit axi_error, input int unsigned seed, output bit passed);
  chr_scene_pkg::scene_t scenes[NumContexts];
  chr_scene_pkg::scene_t recovery;
  chr_scene_pkg::random_options_t options;
  chr_scene_pkg::scene_pass_t bad;
  chr_ref_pkg::image_t input_image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::ref_ctx_t rings[NumContexts];
  chr_ref_pkg::ref_ctx_t recovery_ring;
  chr_ref_pkg::ref_result_t result;
  chr_ref_pkg::ref_result_t recovery_result;
  render_setup_t setup;
  render_target_t targets[$];
  addr_t row_start;
  addr_t error_addr;
  addr_t error_first;
  addr_t error_last;
  logic [31:0] fault_addr;
  int unsigned mismatches;
  bit found_error;
  bit ok;

  set_budget(1_500_000);
  options = chr_scene_pkg::random_options_default();
  options.triangles = 40;

  // Build: context 0 renders two passes, context 1 a good pass then the faulting one, and
  // the recovery pass lies in its own heap with its own ring.
  setup = render_setup_new();
  setup.active[0] = 1'b1;
  scenes[0] = chr_scene_pkg::scene_new(region(0) + RenderHeapOffset, 4);
  scenes[0].passes.push_back(chr_scene_pkg::random_pass(seed, 96, 64, options));
  scenes[0].passes.push_back(chr_scene_pkg::random_pass(seed + 1, 64, 96, options));
  scenes[1] = chr_scene_pkg::scene_new(region(1) + RenderHeapOffset, 4);
  scenes[1].passes.push_back(chr_scene_pkg::random_pass(seed + 2, 64, 32, options));
  scenes[1].passes.push_back(review_fault_pass(seed + 3, axi_error));
  recovery = chr_scene_pkg::scene_new(region(1) + 32'h0080_0000, 3);
  recovery.passes.push_back(chr_scene_pkg::random_pass(seed + 4, 64, 64, options));
  rings[0] = chr_scene_pkg::build_scene(input_image, scenes[0], 0);
  rings[1] = chr_scene_pkg::build_scene(input_image, scenes[1], 1);
  recovery_ring = chr_scene_pkg::build_scene(input_image, recovery, 1);
  bad = scenes[1].passes[1];

  // Model: the faulting pass's targets are left out of the compare.
  expected = input_image;
  result = chr_ref_pkg::run_context(expected, rings[0]);
  check(result.fault_cause == FAULT_NONE, "context 0's scene faults in the model");
  begin
    chr_ref_pkg::ref_result_t unused;
    unused = chr_ref_pkg::run_context(expected, rings[1]);
    check(unused.fault_cause == FAULT_NONE, "context 1's scene faults in the model");
  end
  review_remove_target(expected, bad);
  targets.push_back(review_target(0, 0, scenes[0].passes[0]));
  targets.push_back(review_target(0, 1, scenes[0].passes[1]));
  targets.push_back(review_target(1, 0, scenes[1].passes[0]));
  targets.push_back(review_target(1, 1, bad));

  // Where the fault lands: row r of tile 0's color store, or a record deep in tile 1's stream
  row_start = bad.color_base + bad.color_pitch * addr_t'(tb_random(1, 30));
  error_addr = '0;
  if (axi_error) begin
    addr_t stream;
    int unsigned records;
    stream = chr_ref_pkg::image_word(input_image, bad.tile_table + 8);
    records = chr_ref_pkg::image_word(input_image, bad.tile_table + 12) & 32'hFFFF;
    check(records > 100, $sformatf("tile 1's stream has only %0d records", records));
    error_addr = stream + addr_t'(64 * tb_random(60, records - 20));
    note($sformatf("SLVERR on reads of 0x%08h, record %0d of %0d in tile 1's stream",
                   error_addr, (error_addr - stream) / 64, records));
  end else begin
    note($sformatf("color store row at 0x%08h of tile 0 outside the windows", row_start));
  end

  // Run
  u_shader.set_latency(0, 300);
  render_load(input_image);
  render_current_targets = targets;
  if (axi_error) begin
    u_mem.add_error_range(error_addr, error_addr + 63, 1'b1, 1'b0, 2'(RespSlvErr));
    ctx_window(1, 0, region(1), region(1) + RegionSize - 1, 1'b1, 1'b1);
  end else begin
    ctx_window(1, 0, region(1), row_start - 1, 1'b1, 1'b1);
    ctx_window(1, 1, row_start + 128, region(1) + RegionSize - 1, 1'b1, 1'b1);
  end
  render_write_list('{ctx_reg(1, RING_BASE), ctx_reg(1, RING_SIZE), ctx_reg(1, IRQ_ENABLE),
                      ctx_reg(1, CTRL)},
                    '{rings[1].ring_base, 32'(rings[1].ring_log2size), 32'h3, 32'h1});
  render_program(setup, rings);
  ring_doorbell(1, rings[1].ring_head);

  wait_ring_tail(0, rings[0].ring_head, test_budget, ok);
  wait_reg(ctx_reg(1, IRQ_STATUS), 32'h2, 32'h2, test_budget, ok);
  if (!ok) fail("ctx 1: no fault reported");
  wait_cycles(2000);

  // Context 1 stopped with the right record
  expect_reg(ctx_reg(1, FAULT_CAUSE), 32'(axi_error ? FAULT_AXI_READ : FAULT_WIN_WRITE), 32'hF);
  expect_reg(ctx_reg(1, IRQ_STATUS), 32'h3, 32'h3);
  expect_reg(ctx_reg(1, RING_TAIL), 32'h1, 32'hFFFF);
  check(irq[1] === 1'b1, "ctx 1: irq_o low after its fault");
  read_reg(ctx_reg(1, FAULT_ADDR), fault_addr);
  if (axi_error) begin
    found_error = first_error_read(1, error_first, error_last);
    check(found_error, "no read of ctx 1 got the error response");
    if (found_error) begin
      check(fault_addr >= error_first && fault_addr <= error_last,
            $sformatf("FAULT_ADDR 0x%08h, the failed burst spans 0x%08h to 0x%08h", fault_addr,
                      error_first, error_last));
    end
    check(u_mem.outstanding_reads(1) == 0, "reads of the faulted context left unanswered");
  end else begin
    check(fault_addr >= row_start && fault_addr < row_start + 128 &&
          fault_addr % AxiBeatBytes == 0,
          $sformatf("FAULT_ADDR 0x%08h, the row outside the windows starts at 0x%08h", fault_addr,
                    row_start));
  end
  begin
    int unsigned stored;
    stored = 0;
    foreach (u_mem.log_q[i]) begin
      if (u_mem.log_q[i].write && u_mem.log_q[i].id == 1 && u_mem.log_q[i].addr >= bad.color_base &&
          u_mem.log_q[i].addr < bad.color_base + bad.color_pitch * 32 * ((bad.height + 31) / 32)) begin
        stored++;
      end
    end
    note($sformatf("ctx 1 FAULT_ADDR 0x%08h, %0d color bursts of the faulting pass issued",
                   fault_addr, stored));
  end

  // Context 0 is untouched, and context 1's good pass is exact
  render_check_context(0, rings[0], result, 1'b0);
  render_compare(expected, targets, $sformatf("%s before the reset", test_name), mismatches);
  if (mismatches != 0) fail($sformatf("%0d bytes differ from the model", mismatches));

  // Context reset, then a good pass
  u_mem.clear_errors();
  ctx_reset(1, 200_000, ok);
  render_expect_list('{ctx_reg(1, FAULT_CAUSE), ctx_reg(1, FAULT_ADDR), ctx_reg(1, IRQ_STATUS),
                       ctx_reg(1, RING_TAIL), ctx_reg(1, CTRL), ctx_reg(1, QUAD_COUNT)},
                     '{32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0},
                     '{32'hF, 32'hFFFF_FFFF, 32'h3, 32'hFFFF, 32'h5, 32'hFFFF_FFFF});
  check(irq[1] === 1'b0, "ctx 1: irq_o high after its reset");
  check(u_mem.outstanding_reads(1) == 0 && u_mem.outstanding_writes(1) == 0,
        "ctx 1 has bursts outstanding after its reset");
  u_mem.clear_log();
  u_shader.clear_stats();
  recovery_result = chr_ref_pkg::run_context(expected, recovery_ring);
  ctx_window(1, 0, region(1), region(1) + RegionSize - 1, 1'b1, 1'b1);
  ctx_window(1, 1, '0, '0, 1'b0, 1'b0);
  render_write_list('{ctx_reg(1, RING_BASE), ctx_reg(1, RING_SIZE), ctx_reg(1, CTRL)},
                    '{recovery_ring.ring_base, 32'(recovery_ring.ring_log2size), 32'h1});
  ring_doorbell(1, recovery_ring.ring_head);
  wait_ring_tail(1, recovery_ring.ring_head, 400_000, ok);
  render_check_context(1, recovery_ring, recovery_result, 1'b0);
  targets.delete();
  targets.push_back(review_target(1, 2, recovery.passes[0]));
  render_compare(expected, targets, $sformatf("%s after the reset", test_name), mismatches);
  if (mismatches != 0) fail($sformatf("%0d bytes differ from the model after the reset",
                                      mismatches));
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic review_test_names(output string names[$]);
  names = '{
    "review_last_late",
    "review_discard_then_early",
    "review_hiz_shader_depth",
    "review_hiz_stencil",
    "fault_mid_tile",
    "axi_error_mid_tile"
  };
endtask

task automatic run_review_test(input string name, output bit found, output bit passed);
  render_setup_t setup;
  found = 1'b1;
  passed = 1'b0;
  setup = render_setup_new();
  case (name)
    "review_last_late": begin
      scene_review_last_late(setup, 41);
      setup.shader_latency_min = 1;
      setup.shader_latency_max = 300;
      review_steer_start(STEER_LATE_LAST);
      render_execute(setup, passed);
      review_steer = STEER_OFF;
      begin
        int unsigned late_last;
        late_last = 0;
        foreach (review_tile_last_late[key]) if (review_tile_last_late[key]) late_last++;
        note($sformatf("%0d discarding quads dispatched, at most %0d tiles held at once, %0d of %0d tiles ended with a discarding quad",
                       review_late_dispatches, review_held_tiles, late_last,
                       review_tile_last_late.num()));
        check(late_last == 4 && review_tile_last_late.num() == 4,
              "the stimulus did not end every tile with a discarding quad");
      end
    end
    "review_discard_then_early": begin
      scene_review_discard_then_early(setup, 42);
      setup.shader_latency_min = 20;
      setup.shader_latency_max = 200;
      setup.memory_gentle = 1'b1;
      u_shader.set_handshakes(100, 0, 10, 80);
      review_steer_start(STEER_LATE_AT_ONCE);
      render_execute(setup, passed);
      review_steer = STEER_OFF;
      note($sformatf("%0d discarding quads, at most %0d clocks from dispatch to return",
                     review_late_dispatches, review_late_latency_max));
      note($sformatf("early quads dispatched at the position of a discarding quad: %0d before its return, %0d within 4 clocks after, %0d within 16, %0d later",
                     review_gap_count[0], review_gap_count[1], review_gap_count[2],
                     review_gap_count[3]));
      // The filler sweep must move the early quad's dispatch clock by clock past the discarding
      // quad's return, so that some early quad was allocated just as the discarding quad left.
      // The filler sweep moves the early quad's dispatch past the discarding quad's return in
      // steps of at most one record fetch, so that some early quad was allocated just as the
      // discarding quad left.
      begin
        string gaps;
        int unsigned low;
        int unsigned high;
        int unsigned hole;
        int unsigned previous;
        bit any;
        gaps = "";
        any = 1'b0;
        low = 0;
        high = 0;
        hole = 0;
        previous = 0;
        foreach (review_gap_seen[gap]) begin
          if (!any) begin
            low = gap;
            any = 1'b1;
          end else if (gap <= low + 40 && gap - previous > hole) begin
            hole = gap - previous;
          end
          if (gap <= low + 40) begin
            high = gap;
            gaps = {gaps, $sformatf(" %0d", gap)};
          end
          previous = gap;
        end
        note($sformatf("clocks from the discarding quad's return to the early dispatch:%s", gaps));
        check(any && low <= 8 && high >= low + 24 && hole <= 4,
              "the early quads' dispatch does not sweep the discarding quads' returns");
      end
    end
    "review_hiz_shader_depth": begin
      scene_review_hiz_shader_depth(setup, 43);
      render_execute(setup, passed);
    end
    "review_hiz_stencil": begin
      scene_review_hiz_stencil(setup, 44);
      render_execute(setup, passed);
    end
    "fault_mid_tile": review_fault_test(1'b0, 45 + test_seed % 1000, passed);
    "axi_error_mid_tile": review_fault_test(1'b1, 46 + test_seed % 1000, passed);
    default: found = 1'b0;
  endcase
  if (found) passed = passed && (test_failures == 0);
endtask
