// SCENES
// Random triangles over a target, with the pass's textures when asked.
function automatic chr_scene_pkg::scene_pass_t random_scene_pass(input int unsigned seed,
                                                                 input int unsigned width,
                                                                 input int unsigned height,
                                                                 input int unsigned triangles,
                                                                 input bit textures);
  /* verilator no_inline_task */
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = triangles;
  options.use_textures = textures;
  return chr_scene_pkg::random_pass(seed, width, height, options);
endfunction

// A 64x32 pass with a 128x128 texture (64 KiB) and two states that sample it at four texels
// per pixel, so that nearly every quad misses in a cold cache. The caller adds the triangles.
function automatic chr_scene_pkg::scene_pass_t miss_texture_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(64, 32);
  pass.seed = seed;
  texture = chr_scene_pkg::texture_default(128, 128);
  texture.seed = seed + 1;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 5, 5, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(0, 5, 4, 0, 1'b0, 1'b1, 1'b0)));
  return pass;
endfunction

// MODEL TIMING
// Short memory and shader latencies without stalls, for the rest of a victim's passes once the
// part of a test that is measured or provoked is over. Checks at the end are unchanged.
task automatic models_fast_finish();
  u_mem.set_latency(1, 20, 1, 20);
  u_mem.set_backpressure(0, 0, 0, 0, 0);
  u_shader.set_latency(0, 20);
  u_shader.set_handshakes(100, 0, 0, 100);
endtask

// MEMORY LOG
// The first read burst of a context in the log that got an error response.
function automatic bit first_error_read(input int unsigned ctx, output addr_t first,
                                        output addr_t last);
  foreach (u_mem.log_q[i]) begin
    if (!u_mem.log_q[i].write && u_mem.log_q[i].id == ctx &&
        u_mem.log_q[i].resp != 2'(RespOkay)) begin
      first = u_mem.log_q[i].addr;
      last = first + addr_t'((u_mem.log_q[i].len + 1) * AxiBeatBytes - 1);
      return 1'b1;
    end
  end
  first = '0;
  last = '0;
  return 1'b0;
endfunction

// CONTEXT RUNS
// A context that ends its ring: tail, counters and interrupt against the model.
task automatic ring_finish(input int unsigned c, input reg_ctx_t built,
                           input longint unsigned timeout);
  bit ok;
  wait_ring_tail(c, built.ring.ring_head, timeout, ok);
  if (ok) render_check_context(c, built.ring, built.result, 1'b0);
endtask

// One pass of a fresh scene for context c at heap_offset of its region, run with window 0 over
// the region and window 1 closed, and compared with the model.
task automatic fresh_pass_run(input int unsigned c, input chr_scene_pkg::scene_pass_t pass,
                              input addr_t heap_offset, ref chr_ref_pkg::image_t expected,
                              input longint unsigned timeout, input string what,
                              output render_target_t targets[$]);
  chr_scene_pkg::scene_pass_t passes[$];
  chr_ref_pkg::image_t image;
  reg_ctx_t fresh;
  passes.push_back(pass);
  reg_build(c, passes, heap_offset, image, expected, fresh);
  foreach (image[addr]) u_mem.write_byte(addr, image[addr]);
  fresh.result = chr_ref_pkg::run_context(expected, fresh.ring);
  u_shader.clear_stats();
  u_mem.clear_log();
  ctx_window(c, 0, region(c), region(c) + RegionSize - 1, 1'b1, 1'b1);
  ctx_window(c, 1, '0, '0, 1'b0, 1'b0);
  reg_program(c, fresh.ring, 32'h1, 1'b1);
  ring_finish(c, fresh, timeout);
  targets.delete();
  reg_targets(c, fresh, targets);
  reg_compare(expected, targets, what);
endtask

// RANDOM PREEMPTION
// A victim of random passes over one 128x64 target, the later ones loading it, and 18
// priority passes of one or two tiles, built and modelled without preemption, then loaded
// and started.
task automatic pre_random_start(inout pre_setup_t setup, input int unsigned victim_passes,
                                input int unsigned triangles);
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = triangles;
  options.states = 6;
  options.use_textures = 1'b1;
  options.max_size = 24;
  options.huge_percent = 1;
  for (int p = 0; p < victim_passes; p++) begin
    passes.push_back(chr_scene_pkg::random_pass(test_seed + p, 128, 64, options));
    if (p > 0) begin
      passes[p].reuse_targets = 1'b1;
      passes[p].color_load = LOAD_LOAD;
      passes[p].depth_load = LOAD_LOAD;
    end
  end
  for (int i = 0; i < 18; i++) begin
    priority_passes.push_back(pre_priority_pass(test_seed + 100 + i, 1 + i % 2, i % 3 == 0));
  end
  pre_scenes(setup, passes, 3, priority_passes, 5);
  note($sformatf("victim: %0d tiles, %0d triangles drawn; priority: %0d passes, %0d tiles",
                 setup.victim.result.tile_count, setup.victim.result.triangles_drawn,
                 setup.prio.result.passes, setup.prio.result.tile_count));
  pre_start(setup, 1'b1, 1'b1);
endtask

// The 18 priority passes, each rung at a random point of a victim tile in RASTER, then the
// end of the victim's ring.
task automatic pre_random_bells(const ref pre_setup_t setup, output int unsigned bells,
                                output int unsigned on_victim);
  bit ok;
  bit done;
  bells = 0;
  on_victim = 0;
  for (int k = 1; k <= 18; k++) begin
    longint unsigned answered;
    pre_victim_done(setup.victim.ring, done);
    if (!done) begin
      pre_wait_victim_raster(50_000, 1'b0);
      wait_cycles(tb_random(1, 1200));
    end
    if (pre_holds_slot(PreVictim)) on_victim++;
    pre_priority_pass_run(k, 32, 400_000, answered, ok);
    bells++;
    if (!ok) break;
  end
  models_fast_finish();
  pre_victim_end(setup.victim.ring.ring_head, 1_500_000);
  render_texel_check = 1'b0;
  pre_summary(test_name);
  note($sformatf("%0d priority passes rung, %0d of them while the victim held a slot", bells,
                 on_victim));
endtask
