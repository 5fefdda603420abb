// PREEMPTION GRANT ORDER
// preempt_random's scene, doorbells and model timing, fixed at one seed. With one more clock
// between the late queue of chr_zs and the ROP, this run once stopped with both slots in
// PREPARE. The slot granted first held a guarded victim tile of a later pass, which cannot
// be prepared before its context's older pass ends, and the priority tile in the other slot
// waited behind it in grant order. The scene is kept here as it was then, so that later
// changes to preempt_random do not move it.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned PreOrderSeed = 32'd2328997158;

task automatic preempt_grant_order(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  chr_scene_pkg::random_options_t options;
  int unsigned bells;
  int unsigned on_victim;
  bit ok;
  bit done;

  // Every model draws from the test seed, so the run is restarted on the fixed one.
  test_seed = PreOrderSeed;
  prepare_test();

  set_budget(2_500_000);
  options = chr_scene_pkg::random_options_default();
  options.triangles = 300;
  options.states = 6;
  options.use_textures = 1'b1;
  options.max_size = 24;
  options.huge_percent = 1;
  for (int p = 0; p < 5; p++) begin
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
  pre_victim_end(setup.victim.ring.ring_head, 1_500_000);
  render_texel_check = 1'b0;

  pre_summary(test_name);
  note($sformatf("%0d priority passes rung, %0d of them while the victim held a slot", bells,
                 on_victim));
  check(pre_saves >= 1, "no RASTER preemption ended in a save");
  pre_check_both(setup);
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_order_test_names(output string names[$]);
  names = '{"preempt_grant_order"};
endtask

task automatic run_preempt_order_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "preempt_grant_order": preempt_grant_order(passed);
    default: found = 1'b0;
  endcase
  pre_watch = 1'b0;
  render_texel_check = 1'b0;
  u_mem.release_write_responses();
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
