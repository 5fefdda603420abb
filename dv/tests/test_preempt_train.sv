/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned TrainBells = 5;       // priority doorbells per half
localparam int unsigned TrainLayers = 10;
localparam int unsigned TrainGapLow = 100;    // priority pass end to the next doorbell
localparam int unsigned TrainGapHigh = 2500;

// RESTARTED TILES ON QUAD DISPATCH
// A slot's tile counts as redrawn once a victim quad inside it is dispatched while the slot
// holds the tile's restart in RASTER. The restart itself is known from the discarding store
// that released the tile.
bit train_redrawn [NumSlots];

always @(posedge clk) begin
  if (!rst_n || !pre_watch) begin
    for (int s = 0; s < NumSlots; s++) train_redrawn[s] = 1'b0;
  end else begin
    for (int s = 0; s < NumSlots; s++) begin
      tile_job_t job;
      job = u_dut.u_ctx_sched.slot_job_o[s];
      if (slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]) != SLOT_RASTER || !pre_restarted[s]) begin
        train_redrawn[s] = 1'b0;
        continue;
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (disp_valid[l] && disp_ready[l] && int'(disp[l].ctx) == PreVictim &&
            int'(job.pass.ctx) == PreVictim && int'(disp[l].x / 32) == int'(job.tx) &&
            int'(disp[l].y / 32) == int'(job.ty)) begin
          train_redrawn[s] = 1'b1;
        end
      end
    end
  end
end

function automatic bit train_on_restart();
  for (int s = 0; s < NumSlots; s++) begin
    if (train_redrawn[s] && pre_state_q[s] == SLOT_RASTER && pre_restarted[s]) return 1'b1;
  end
  return 1'b0;
endfunction

// ONE HALF
// The victim's pass number half + 1 with or without its save area, and TrainBells priority
// doorbells. The first comes a random gap after the victim's first quad, every later one the
// same gap after the previous priority pass has ended. The DONE of the run's last priority
// pass stays set for the final check.
task automatic train_half(input int unsigned half, input bit save, inout longint unsigned latencies[$],
                          output longint unsigned worst, output int unsigned on_restart);
  longint unsigned from;
  longint unsigned ended;
  longint unsigned half_latencies[$];
  real mean;
  bit ok;

  if (half != 0) begin
    wait_ring_tail(PreVictim, half, 600_000, ok);
    clear_irq(PreVictim, 2'b01);
  end
  write_reg(ctx_reg(PreVictim, SAVE_SIZE), save ? PreSaveSize : 32'h0);
  ring_doorbell(PreVictim, half + 1);
  wait_dispatched(PreVictim, 50_000, from);

  on_restart = 0;
  for (int unsigned bell = 1; bell <= TrainBells; bell++) begin
    int unsigned number;
    int unsigned gap;
    int index;
    bit restarted;
    bit victim;
    number = half * TrainBells + bell;
    gap = tb_random(TrainGapLow, TrainGapHigh);
    while (cycle < from + gap) @(posedge clk);
    victim = pre_holds_slot(PreVictim);
    wait_bell(number, index);
    restarted = train_on_restart();
    if (restarted) on_restart++;
    note($sformatf("doorbell %0d rung %0d clocks after %s, victim %s%s", number, gap,
                   (bell == 1) ? "the victim's first quad" : "the previous priority pass",
                   victim ? "in a slot" : "in no slot",
                   restarted ? ", a restarted victim tile in RASTER" : ""));
    wait_measure(index, number, half_latencies);
    pass_done_wait(WaitPriority, number, 300_000, ended, ok, 1'b0);
    if (!ok) break;
    if (number != 2 * TrainBells) clear_irq(WaitPriority, 2'b01);
    from = ended;
  end

  latency_stats(half_latencies, worst, mean);
  $display("%s: build=%s half=%s worst=%0d mean=%0.0f target=%0d doorbells=%0d on_restart=%0d",
           test_name, (NumLanes == 1) ? "small" : "large", save ? "save_area" : "no_save_area",
           worst, mean, PreLatencyTarget, half_latencies.size(), on_restart);
  foreach (half_latencies[i]) latencies.push_back(half_latencies[i]);
endtask

// TEST
// Victim context 0 has weight 1, a quota of 256 quads and two passes of 2x2 tiles (2x1 on the
// small build) of TrainLayers layers, with color and depth loaded or cleared at random. The
// first pass runs without a save area and the second with one. Priority context
// NumContexts - 1 has ten one-tile passes.
task automatic preempt_protected_train(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  longint unsigned latencies[$];
  longint unsigned worst [2];
  int unsigned on_restart [2];
  int unsigned saves;
  int unsigned discards;

  set_budget(1_500_000);
  for (int half = 0; half < 2; half++) begin
    chr_scene_pkg::scene_pass_t pass;
    pass = wait_victim_pass(64, (NumLanes == 1) ? 32 : 64, TrainLayers);
    pass.color_load = (tb_random(0, 1) == 1) ? LOAD_LOAD : LOAD_CLEAR;
    pass.depth_load = (tb_random(0, 1) == 1) ? LOAD_LOAD : LOAD_CLEAR;
    note($sformatf("victim pass %0d: color %s, depth %s", half, pass.color_load.name(),
                   pass.depth_load.name()));
    victim_passes.push_back(pass);
  end
  wait_scene_passes(setup, victim_passes, 2, 2 * TrainBells, 4);

  // Programmed with no victim pass rung
  setup.victim.ring.ring_head = 0;
  wait_start(setup, 32'h0);
  setup.victim.ring.ring_head = 2;

  train_half(0, 1'b0, latencies, worst[0], on_restart[0]);
  saves = pre_saves;
  discards = pre_discards;
  train_half(1, 1'b1, latencies, worst[1], on_restart[1]);

  wait_finish(setup, shr_restart_bounds(setup.victim.result), latencies, 2 * TrainBells);
  pre_late_note();
  note($sformatf("without a save area: %0d discarding stores, %0d saves; with one: %0d saves, %0d discarding stores",
                 discards, saves, pre_saves - saves, pre_discards - discards));
  check(saves == 0, "the victim without a save area saved a tile");
  check(discards != 0, "no victim tile was restarted in the half without a save area");
  check(pre_saves != saves, "no victim tile was saved in the half with a save area");
  check(on_restart[0] + on_restart[1] != 0,
        "no doorbell was rung while a restarted victim tile was in RASTER and drawing again");
  check(pre_double_restarts == 0,
        $sformatf("%0d victim tiles were restarted a second time", pre_double_restarts));
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_train_test_names(output string names[$]);
  names = '{"preempt_protected_train"};
endtask

task automatic run_preempt_train_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "preempt_protected_train": preempt_protected_train(passed);
    default: found = 1'b0;
  endcase
  pre_watch = 1'b0;
  render_texel_check = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
