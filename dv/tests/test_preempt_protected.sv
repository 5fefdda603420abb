/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

// ATTEMPTS ON QUAD DISPATCH
// Within one attempt of a tile every victim quad (PRIM_ID, x, y) is dispatched once, because a
// stopped or suspended tile resumes at the first block not yet rasterized. A quad that repeats
// one of the tile's current attempt therefore opens the tile's next attempt.
bit              prot_watch;
bit              prot_quads [int][logic [55:0]];  // quads of each tile's current attempt
int unsigned     prot_attempts [int];
longint unsigned prot_last [int];                 // clock of each tile's last quad
int              prot_tile;                       // first tile seen in a second attempt, or -1
longint unsigned prot_again;                      // clock of that attempt's first quad
int unsigned     prot_third;                      // tiles that began a third attempt

task automatic prot_watch_start();
  prot_quads.delete();
  prot_attempts.delete();
  prot_last.delete();
  prot_tile = -1;
  prot_again = 0;
  prot_watch = 1'b1;
endtask

function automatic int prot_tile_of(input shader_quad_t quad);
  return int'(quad.x / 32) + 256 * int'(quad.y / 32);
endfunction

always @(posedge clk) begin
  if (rst_n && prot_watch) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (disp_valid[l] && disp_ready[l] && int'(disp[l].ctx) == PreVictim) begin
        int tile;
        logic [55:0] key;
        tile = prot_tile_of(disp[l]);
        key = {disp[l].prim_id, disp[l].x, disp[l].y};
        if (!prot_attempts.exists(tile)) prot_attempts[tile] = 1;
        if (prot_quads.exists(tile) && prot_quads[tile].exists(key)) begin
          prot_quads[tile].delete();
          prot_attempts[tile]++;
          if (prot_attempts[tile] == 3) prot_third++;
          if (prot_tile < 0) begin
            prot_tile = tile;
            prot_again = cycle;
          end
          if (pre_trace) begin
            $display("[%0t] %s: victim tile %0d begins attempt %0d with PRIM_ID %0d", $time,
                     test_name, tile, prot_attempts[tile], disp[l].prim_id);
          end
        end
        prot_quads[tile][key] = 1'b1;
        prot_last[tile] = cycle;
      end
    end
  end
end

// PROTECTED SLOTS
// Each round is one victim pass without a save area of 2x2 tiles (2x1 on the small build) of
// 16 layers, with color and depth loaded or cleared at random, and two one-tile priority
// passes. The first doorbell comes 600 clocks after the victim's first quad, stops one tile,
// which is restarted, and drops the other. The second comes a round's delay after the
// restarted tile's first quad. If the dropped tile has taken the other slot by then, both
// slots hold protected tiles and the priority tile waits for the restarted tile's store.
localparam int unsigned ProtLayers = 16;
localparam longint unsigned ProtRoundTimeout = 400_000;

task automatic prot_round(input int unsigned round, input longint unsigned delay,
                          inout longint unsigned latencies[$], output bit reached);
  longint unsigned first;
  longint unsigned start;
  int index;
  int tile;
  int started;
  bit ok;

  prot_watch_start();
  ring_doorbell(PreVictim, round + 1);
  wait_dispatched(PreVictim, 50_000, first);
  while (cycle < first + WaitFirstBell) @(posedge clk);
  wait_bell(2 * round + 1, index);
  wait_measure(index, 2 * round + 1, latencies);

  // The restarted tile's first quad again
  start = cycle;
  while (prot_tile < 0 && cycle - start < 100_000 && !irq[PreVictim]) @(posedge clk);
  tile = prot_tile;
  if (tile >= 0) begin
    note($sformatf("round %0d: victim tile %0d restarted, its first quad again in clock %0d", round,
                   tile, prot_again - test_start_cycle));
    while (cycle < prot_again + delay) @(posedge clk);
  end else begin
    fail($sformatf("round %0d: no victim tile was restarted after the first doorbell", round));
  end
  started = prot_attempts.size();
  wait_bell(2 * round + 2, index);
  wait_measure(index, 2 * round + 2, latencies);

  wait_ring_tail(PreVictim, round + 1, ProtRoundTimeout, ok);
  wait_ring_tail(WaitPriority, 2 * round + 2, ProtRoundTimeout, ok);
  prot_watch = 1'b0;

  // The second doorbell must have found the restarted tile in its second attempt, dispatching
  // before and after the doorbell's answer.
  reached = tile >= 0 && index >= 0 && prot_attempts[tile] >= 2 &&
            prot_again < bell_waits[index].answered && prot_last[tile] > bell_waits[index].answered;
  if (reached) begin
    note($sformatf("round %0d: second doorbell answered %0d clocks after the restarted tile's first quad, %0d of %0d victim tiles dispatched by then, the restarted tile's last quad %0d clocks after it",
                   round, bell_waits[index].answered - prot_again, started,
                   (NumLanes == 1) ? 2 : 4, prot_last[tile] - bell_waits[index].answered));
  end
  check(reached, $sformatf("round %0d: the second doorbell did not find a restarted victim tile in RASTER in its second attempt",
                           round));
endtask

task automatic preempt_protected_slots(output bit passed);
  longint unsigned delays[$];
  chr_scene_pkg::scene_pass_t victim_passes[$];
  pre_setup_t setup;
  longint unsigned latencies[$];
  int unsigned reached;

  delays = '{100, 3000};
  set_budget(600_000 * delays.size());
  prot_third = 0;

  // Both rings, built and modelled in round order
  foreach (delays[r]) begin
    chr_scene_pkg::scene_pass_t pass;
    pass = wait_victim_pass(64, (NumLanes == 1) ? 32 : 64, ProtLayers);
    pass.color_load = (tb_random(0, 1) == 1) ? LOAD_LOAD : LOAD_CLEAR;
    pass.depth_load = (tb_random(0, 1) == 1) ? LOAD_LOAD : LOAD_CLEAR;
    note($sformatf("round %0d: victim color %s, depth %s, second doorbell %0d clocks after the restart",
                   r, pass.color_load.name(), pass.depth_load.name(), delays[r]));
    victim_passes.push_back(pass);
  end
  wait_scene_passes(setup, victim_passes, 3, 2 * delays.size(), 4);

  // The victim's doorbell is rung by each round.
  setup.victim.ring.ring_head = 0;
  wait_start(setup, 32'h0);
  setup.victim.ring.ring_head = delays.size();

  reached = 0;
  foreach (delays[r]) begin
    bit now;
    if (r != 0) begin
      clear_irq(PreVictim, 2'b01);
      clear_irq(WaitPriority, 2'b01);
    end
    prot_round(r, delays[r], latencies, now);
    if (now) reached++;
  end

  foreach (latencies[i]) begin
    $display("%s: round %0d doorbell %0d: preemption latency %0d clocks", test_name, i / 2,
             i % 2 + 1, latencies[i]);
  end
  wait_finish(setup, shr_restart_bounds(setup.victim.result), latencies, 2 * delays.size());
  note($sformatf("%0d of %0d second doorbells found a restarted tile in RASTER, %0d discarding stores",
                 reached, delays.size(), pre_discards));
  check(pre_double_restarts == 0 && prot_third == 0,
        $sformatf("victim tiles restarted a second time: %0d discarding stores of a restarted tile, %0d third attempts on quad dispatch",
                  pre_double_restarts, prot_third));
  check(pre_saves == 0 && pre_save_writes.size() == 0, "the victim without a save area saved a tile");
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_protected_test_names(output string names[$]);
  names = '{"preempt_protected_slots"};
endtask

task automatic run_preempt_protected_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "preempt_protected_slots": preempt_protected_slots(passed);
    default: found = 1'b0;
  endcase
  pre_watch = 1'b0;
  prot_watch = 1'b0;
  render_texel_check = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
