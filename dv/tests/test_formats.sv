// TARGET FORMAT TESTS
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

typedef struct {
  int unsigned ctx;
  int unsigned index;
  format_e     fmt;
  int unsigned bytes;  // per pixel
  addr_t       color_base;
  addr_t       color_pitch;
  addr_t       depth_base;
  int unsigned width;
  int unsigned height;
  int unsigned tiles_x;
  int unsigned tiles_y;
} format_target_t;

function automatic void format_targets(input render_setup_t setup, output format_target_t targets[$]);
  targets.delete();
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    foreach (setup.scenes[c].passes[p]) begin
      format_target_t target;
      target.ctx = c;
      target.index = p;
      target.fmt = setup.scenes[c].passes[p].color_fmt;
      target.bytes = int'(format_bytes(target.fmt));
      target.color_base = setup.scenes[c].passes[p].color_base;
      target.color_pitch = setup.scenes[c].passes[p].color_pitch;
      target.depth_base = setup.scenes[c].passes[p].depth_base;
      target.width = setup.scenes[c].passes[p].width;
      target.height = setup.scenes[c].passes[p].height;
      target.tiles_x = (target.width + 31) / 32;
      target.tiles_y = (target.height + 31) / 32;
      targets.push_back(target);
    end
  end
endfunction

// The same targets without their format, for the burst check.
function automatic void format_plain_targets(input format_target_t targets[$],
                                             output render_target_t plain[$]);
  plain.delete();
  foreach (targets[t]) begin
    render_target_t target;
    target.ctx = targets[t].ctx;
    target.index = targets[t].index;
    target.color_base = targets[t].color_base;
    target.color_pitch = targets[t].color_pitch;
    target.depth_base = targets[t].depth_base;
    target.width = targets[t].width;
    target.height = targets[t].height;
    target.tiles_x = targets[t].tiles_x;
    target.tiles_y = targets[t].tiles_y;
    plain.push_back(target);
  end
endfunction

// Where an address falls: 0 elsewhere, 1 color, 2 depth, 3 a target byte outside the render
// area, which the block may leave or rewrite.
function automatic int format_locate(input format_target_t targets[$], input addr_t addr,
                                     output string where);
  where = "";
  foreach (targets[i]) begin
    longint offset;
    offset = longint'(addr) - longint'(targets[i].color_base);
    if (offset >= 0 && offset < longint'(targets[i].color_pitch) * 32 * targets[i].tiles_y) begin
      int unsigned x;
      int unsigned y;
      y = int'(offset / longint'(targets[i].color_pitch));
      x = int'((offset % longint'(targets[i].color_pitch)) / targets[i].bytes);
      where = $sformatf("ctx %0d pass %0d %s pixel (%0d, %0d) byte %0d", targets[i].ctx,
                        targets[i].index, targets[i].fmt.name(), x, y,
                        (offset % longint'(targets[i].color_pitch)) % targets[i].bytes);
      return (x < targets[i].width && y < targets[i].height) ? 1 : 3;
    end
    offset = longint'(addr) - longint'(targets[i].depth_base);
    if (offset >= 0 && offset < 64'd16384 * targets[i].tiles_x * targets[i].tiles_y) begin
      int unsigned tile;
      int unsigned quad;
      int unsigned sample;
      int unsigned x;
      int unsigned y;
      tile = int'(offset / 16384);
      quad = int'((offset % 16384) / 64);
      sample = int'((offset % 64) / 4);
      x = 32 * (tile % targets[i].tiles_x) + 2 * (quad % 16) + (sample >> 2) % 2;
      y = 32 * (tile / targets[i].tiles_x) + 2 * (quad / 16) + (sample >> 3);
      where = $sformatf("ctx %0d pass %0d depth pixel (%0d, %0d) sample %0d byte %0d",
                        targets[i].ctx, targets[i].index, x, y, sample % 4, offset % 4);
      return (x < targets[i].width && y < targets[i].height) ? 2 : 3;
    end
  end
  return 0;
endfunction

task automatic format_compare(const ref chr_ref_pkg::image_t expected,
                              input format_target_t targets[$], input string name,
                              output int unsigned mismatches);
  render_target_t plain[$];
  int unsigned outside;
  string where;
  mismatches = 0;
  outside = 0;
  foreach (expected[addr]) begin
    byte_t actual;
    int kind;
    actual = u_mem.read_byte(addr);
    if (actual === expected[addr]) continue;
    kind = format_locate(targets, addr, where);
    if (kind == 3) begin
      outside++;
      continue;
    end
    if (mismatches < 12) begin
      $display("[%0t] %s: byte %08h (%s) is %02h, expected %02h", $time, name, addr,
               (kind == 0) ? "not a target" : where, actual, expected[addr]);
    end
    mismatches++;
  end
  if (outside != 0) note($sformatf("%0d bytes outside the render areas were rewritten", outside));
  format_plain_targets(targets, plain);
  render_check_bursts(plain, name, "every target", 1'b0);
endtask

// RUN
// Waits for a context's ring to drain, and gives up early when the context faults.
task automatic format_wait(input int unsigned c, input int unsigned head, output bit ok);
  logic [31:0] tail;
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  ok = 1'b0;
  forever begin
    render_read_pair(ctx_reg(c, RING_TAIL), ctx_reg(c, IRQ_STATUS), tail, status);
    if (tail[15:0] == 16'(head)) begin
      ok = 1'b1;
      return;
    end
    if (status[1]) begin
      render_read_pair(ctx_reg(c, FAULT_CAUSE), ctx_reg(c, FAULT_ADDR), tail, status);
      fail($sformatf("ctx %0d: fault cause %0d at %08h", c, tail[3:0], status));
      return;
    end
    if (cycle - start > test_budget) begin
      fail($sformatf("ctx %0d: RING_TAIL did not reach %0d", c, head));
      return;
    end
    wait_cycles(50);
  end
endtask

task automatic format_execute(inout render_setup_t setup, output bit passed);
  chr_ref_pkg::image_t input_image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::ref_ctx_t rings[NumContexts];
  chr_ref_pkg::ref_result_t results[NumContexts];
  format_target_t targets[$];
  longint unsigned work;
  int unsigned mismatches;
  bit ok;

  // Build and model
  work = 0;
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    rings[c] = chr_scene_pkg::build_scene(input_image, setup.scenes[c], c);
  end
  expected = input_image;
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    results[c] = chr_ref_pkg::run_context(expected, rings[c]);
    work += 2000 * results[c].tile_count + 40 * results[c].quad_count_max;
    note($sformatf("ctx %0d: %0d passes, %0d tile jobs, %0d triangles drawn, %0d to %0d quads, %0d samples blended, fault %0d",
                   c, results[c].passes, results[c].tile_count, results[c].triangles_drawn,
                   results[c].quad_count_min, results[c].quad_count_max,
                   results[c].samples_blended, results[c].fault_cause));
    if (results[c].fault_cause != FAULT_NONE) fail($sformatf("ctx %0d: the scene faults in the model", c));
  end
  format_targets(setup, targets);
  set_budget((setup.budget != 0) ? setup.budget : 100_000 + 2 * work);

  // Harness check without the block: memory takes the expected image, then one flipped byte
  // in the last row of every target must be found.
  if ($test$plusargs("format_loopback")) begin
    render_load(expected);
    format_compare(expected, targets, {test_name, " loopback"}, mismatches);
    check(mismatches == 0, $sformatf("loopback: %0d bytes differ", mismatches));
    foreach (targets[t]) begin
      addr_t probe;
      probe = targets[t].color_base + targets[t].color_pitch * (targets[t].height - 1) +
              targets[t].bytes * (targets[t].width - 1);
      u_mem.write_byte(probe, ~expected[probe]);
      format_compare(expected, targets, {test_name, " loopback with a flipped byte"}, mismatches);
      check(mismatches == 1, $sformatf("loopback: the flipped byte of target %0d was not found", t));
      u_mem.write_byte(probe, expected[probe]);
    end
    passed = (test_failures == 0);
    return;
  end

  // Run
  u_shader.set_latency(setup.shader_latency_min, setup.shader_latency_max);
  render_load(input_image);
  render_texel_check = 1'b0;
  render_program(setup, rings);
  for (int c = 0; c < NumContexts; c++) begin
    if (setup.active[c]) format_wait(c, rings[c].ring_head, ok);
    if (!ok) begin
      passed = 1'b0;
      return;
    end
  end

  // Results
  for (int c = 0; c < NumContexts; c++) begin
    if (setup.active[c]) render_check_context(c, rings[c], results[c], setup.hiz_disable);
  end
  format_compare(expected, targets, test_name, mismatches);
  if (mismatches != 0) fail($sformatf("%0d bytes differ from the model", mismatches));
  passed = (test_failures == 0);
endtask

// SCENES
localparam format_e FormatOrder[8] = '{FMT_RGBA8, FMT_SRGB8_A8, FMT_RGB565, FMT_RGBA4,
                                       FMT_RGB10A2, FMT_R8, FMT_RG8, FMT_RGBA16F};

// Per format: cleared, drawn and stored; loaded, drawn over and stored; then a don't-care load
// that stores color only, on an odd render area.
function automatic void format_scene_targets(inout render_setup_t setup, input int unsigned first,
                                             input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  int unsigned widths[4];
  int unsigned heights[4];
  widths = '{45, 33, 17, 40};
  heights = '{37, 17, 24, 20};
  options = chr_scene_pkg::random_options_default();
  options.triangles = 10;
  setup.scenes[0].ring_log2size = 5;
  for (int f = first; f < first + 4; f++) begin
    chr_scene_pkg::scene_pass_t pass;
    int unsigned width;
    int unsigned height;
    width = widths[f % 4];
    height = heights[f % 4];
    pass = chr_scene_pkg::format_random_pass(seed + 10 * f, FormatOrder[f], width, height, options);
    pass.pitch_pad = f % 2;
    render_add_pass(setup, pass);
    pass = chr_scene_pkg::format_random_pass(seed + 10 * f + 1, FormatOrder[f], width, height,
                                             options);
    pass.reuse_targets = 1'b1;
    pass.color_load = LOAD_LOAD;
    pass.depth_load = LOAD_LOAD;
    render_add_pass(setup, pass);
    pass = chr_scene_pkg::format_random_pass(seed + 10 * f + 2, FormatOrder[f], width, height,
                                             options);
    pass.reuse_targets = 1'b1;
    pass.color_load = LOAD_DONT_CARE;
    pass.depth_load = LOAD_LOAD;
    pass.depth_store = 1'b0;
    render_add_pass(setup, pass);
  end
endfunction

// Per format, passes without triangles: a clear, a load of random contents over an odd render
// area with a padded pitch, and a load of what that pass stored. The areas of RGBA8 and RGB10A2
// span two tile rows and columns, the others fit in one tile.
function automatic void format_scene_clear_load(inout render_setup_t setup,
                                                input int unsigned seed);
  /* verilator no_inline_task */
  rng_t rng;
  rng = rng_seed(seed, 32'hC1EA);
  setup.scenes[0].ring_log2size = 5;
  for (int f = 0; f < 8; f++) begin
    chr_scene_pkg::scene_pass_t pass;
    if (f % 4 == 0) pass = chr_scene_pkg::pass_default(33 + 2 * f, 37 + f);
    else pass = chr_scene_pkg::pass_default(9 + 3 * f, 31 - 2 * f);
    pass.color_fmt = FormatOrder[f];
    pass.clear_color = rng_next(rng);
    pass.clear_color_hi = rng_next(rng);
    pass.end_only_empty = f[0];
    render_add_pass(setup, pass);
    pass.seed = seed + f;
    pass.color_load = LOAD_LOAD;
    pass.pitch_pad = 1 + f % 2;
    render_add_pass(setup, pass);
    pass.reuse_targets = 1'b1;
    pass.depth_load = LOAD_LOAD;
    render_add_pass(setup, pass);
  end
endfunction

// R5 of the design review: context 0 fills every word of its tiles in RGBA8 while context 1
// renders RGBA16F quads that cover one word of two, in the same slots.
function automatic void format_scene_review_r5(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  for (int p = 0; p < 2; p++) begin
    pass = chr_scene_pkg::pass_default(64, 32);
    pass.states.push_back(chr_scene_pkg::state_default(32'h7F6E_5D4C + p));
    chr_scene_pkg::add_rect(pass, 0, 0, 64, 32, 24'h10_0000, 0);
    render_add_pass(setup, pass, 0);
  end
  render_add_pass(setup, chr_scene_pkg::format_half_word_pass(seed, 64, 40), 1);
  render_add_pass(setup, chr_scene_pkg::format_half_word_pass(seed + 1, 40, 40), 1);

  // The same slot order within one context
  render_add_pass(setup, chr_scene_pkg::format_half_word_pass(seed + 2, 64, 24), 0);
endfunction

// Each context renders passes of formats in turn, from format c times the passes on, so that
// the contexts take every format between them when they have eight passes in all.
function automatic void format_scene_back_to_back(inout render_setup_t setup,
                                                  input int unsigned seed,
                                                  input int unsigned contexts,
                                                  input int unsigned passes);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = 8;
  for (int c = 0; c < int'(contexts); c++) begin
    setup.scenes[c].ring_log2size = 4;
    for (int p = 0; p < int'(passes); p++) begin
      chr_scene_pkg::scene_pass_t pass;
      pass = chr_scene_pkg::format_random_pass(seed + 16 * c + p,
                                               FormatOrder[(p + c * passes) % 8], 33 + 4 * p,
                                               24 + 4 * c, options);
      if (p % 3 == 2) pass.color_load = LOAD_LOAD;
      render_add_pass(setup, pass, c);
    end
  end
endfunction

function automatic bit format_scene_for(input string name, inout render_setup_t setup);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  chr_scene_pkg::scene_pass_t pass;
  case (name)
    "format_clear_load": format_scene_clear_load(setup, 90);
    "format_targets_a": format_scene_targets(setup, 0, 100);
    "format_targets_b": format_scene_targets(setup, 4, 200);
    "format_blend_unorm_a": begin
      for (int f = 0; f < 4; f++) begin
        render_add_pass(setup, chr_scene_pkg::format_blend_pass(300 + f, FormatOrder[f], 0, 3,
                                                                3 * f, 0));
      end
    end
    "format_blend_unorm_b": begin
      for (int f = 4; f < 7; f++) begin
        render_add_pass(setup, chr_scene_pkg::format_blend_pass(300 + f, FormatOrder[f], 0, 3,
                                                                3 * f, 0));
      end
      for (int f = 0; f < 2; f++) begin
        render_add_pass(setup, chr_scene_pkg::format_blend_pass(310 + f, FormatOrder[f], 1, 16,
                                                                0, 0));
      end
    end
    "format_blend_unorm_c": begin
      for (int f = 2; f < 7; f++) begin
        render_add_pass(setup, chr_scene_pkg::format_blend_pass(310 + f, FormatOrder[f], 1, 16,
                                                                0, 0));
      end
    end
    "format_blend_fp16": begin
      render_add_pass(setup, chr_scene_pkg::format_blend_pass(320, FMT_RGBA16F, 0, 3, 0, 5));
      render_add_pass(setup, chr_scene_pkg::format_blend_pass(321, FMT_RGBA16F, 1, 16, 0, 5));
    end
    "format_fp16_specials": begin
      render_add_pass(setup, chr_scene_pkg::format_blend_pass(330, FMT_RGBA16F, 0, 3, 3, 60));
      render_add_pass(setup, chr_scene_pkg::format_blend_pass(331, FMT_RGBA16F, 1, 16, 0, 60));
    end
    "format_srgb": render_add_pass(setup, chr_scene_pkg::format_srgb_pass(340));
    "format_dither": begin
      for (int f = 0; f < 5; f++) begin
        render_add_pass(setup, chr_scene_pkg::format_dither_pass(350 + f, FormatOrder[f]));
      end
    end
    "format_fp16_late": begin
      options = chr_scene_pkg::random_options_default();
      options.triangles = 24;
      options.states = 6;
      for (int p = 0; p < 3; p++) begin
        pass = chr_scene_pkg::format_random_pass(360 + p, FMT_RGBA16F, 40, 40 - 8 * p, options);
        if (p == 1) pass.color_load = LOAD_LOAD;
        foreach (pass.states[i]) if (i % 2 == 1) pass.states[i].shader.early_z_off = 1'b1;
        render_add_pass(setup, pass);
      end
      render_add_pass(setup, chr_scene_pkg::format_half_word_pass(363, 40, 24));
    end
    "format_review_r5": format_scene_review_r5(setup, 370);
    "format_back_to_back": format_scene_back_to_back(setup, 380, 1, 8);
    "format_multi_context": format_scene_back_to_back(setup, 390, NumContexts, 8 / NumContexts);
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// TEST LIST
task automatic format_test_names(output string names[$]);
  names = '{
    "format_clear_load",
    "format_targets_a",
    "format_targets_b",
    "format_blend_unorm_a",
    "format_blend_unorm_b",
    "format_blend_unorm_c",
    "format_blend_fp16",
    "format_fp16_specials",
    "format_srgb",
    "format_dither",
    "format_fp16_late",
    "format_review_r5",
    "format_back_to_back",
    "format_multi_context"
  };
endtask

// The RGBA16F context must have had quads that cover only the upper or only the lower word.
task automatic format_check_half_words(input int unsigned ctx);
  int unsigned upper;
  int unsigned lower;
  upper = 0;
  lower = 0;
  foreach (u_shader.log_q[i]) begin
    if (int'(u_shader.log_q[i].quad.ctx) != ctx) continue;
    if (u_shader.log_q[i].quad.coverage[15:8] == 0) upper++;
    if (u_shader.log_q[i].quad.coverage[7:0] == 0) lower++;
  end
  note($sformatf("ctx %0d: %0d quads cover the upper word only, %0d the lower only", ctx, upper,
                 lower));
  check(upper != 0 && lower != 0, "the RGBA16F quads did not cover single words");
endtask

task automatic run_format_test(input string name, output bit found, output bit passed);
  render_setup_t setup;
  found = 1'b1;
  passed = 1'b0;
  setup = render_setup_new();
  if (!format_scene_for(name, setup)) begin
    found = 1'b0;
    return;
  end
  u_shader.log_enable = 1'b1;
  format_execute(setup, passed);
  u_shader.log_enable = 1'b0;
  if (name == "format_review_r5" && !$test$plusargs("format_loopback")) begin
    format_check_half_words(1);
    passed = passed && (test_failures == 0);
  end
endtask

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
