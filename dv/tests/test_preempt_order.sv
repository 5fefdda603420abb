// PREEMPTION GRANT ORDER
// preempt_random's scene, doorbells and model timing, with five victim passes of 300
// triangles, fixed at one seed. With one more clock between the late queue of chr_zs and the
// ROP, this run once stopped with both slots in PREPARE. The slot granted first held a guarded
// victim tile of a later pass, which cannot be prepared before its context's older pass ends,
// and the priority tile in the other slot waited behind it in grant order. The scene comes
// from pre_random_start and pre_random_bells, so a change to either moves this run as well.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned PreOrderSeed = 32'd2328997158;

task automatic preempt_grant_order(output bit passed);
  pre_setup_t setup;
  int unsigned bells;
  int unsigned on_victim;

  // Every model draws from the test seed, so the run is restarted on the fixed one.
  test_seed = PreOrderSeed;
  prepare_test();

  set_budget(2_500_000);
  pre_random_start(setup, 5, 300);
  pre_random_bells(setup, bells, on_victim);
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
