/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned WaitPriority = NumContexts - 1;  // beside victim context 0
localparam int unsigned WaitFirstBell = 600;     // victim's first quad to the first doorbell
localparam int unsigned WaitSecondBell = 1000;   // first priority quad to the second doorbell
localparam longint unsigned WaitTimeout = 100_000;
localparam logic [23:0] WaitPrimStep = 24'h01_0000;  // PRIM_ID range of each priority pass

// SCENES
// Three triangles over the pass, each leaving out an eighth of it at a different corner.
function automatic void wait_layer(inout chr_scene_pkg::scene_pass_t pass, input int layer,
                                   input int unsigned z, input int unsigned state);
  int w;
  int h;
  w = 256 * int'(pass.width);
  h = 256 * int'(pass.height);
  for (int t = 0; t < 3; t++) begin
    int corner;
    int u[3];
    int v[3];
    int x[3];
    int y[3];
    corner = (layer + t) % 4;
    u = '{-w / 4, 7 * w / 4, -w / 4};
    v = '{-h / 4, -h / 4, 7 * h / 4};
    for (int i = 0; i < 3; i++) begin
      x[i] = (corner % 2 == 1) ? u[i] : w - u[i];
      y[i] = (corner / 2 == 1) ? v[i] : h - v[i];
    end
    chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(x[0], y[0], x[1], y[1], x[2], y[2],
                                                              z + 24'h1000 * t, state));
  end
endfunction

// Layers of BARY with depth LEQUAL or blended FLAT with depth ALWAYS, drawn at random.
function automatic chr_scene_pkg::scene_pass_t wait_victim_pass(input int unsigned width,
                                                                input int unsigned height,
                                                                input int unsigned layers);
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  pass = chr_scene_pkg::pass_default(width, height);
  pass.seed = test_seed;
  pass.clear_depth = 24'hC0_0000;
  state = chr_scene_pkg::state_depth(32'h0, CMP_LEQUAL, 1'b1);
  state.shader.program_id = ProgBary;
  state.shader.constant = 32'hFF00_0000;
  pass.states.push_back(state);
  state = chr_scene_pkg::state_depth(AddOne, CMP_ALWAYS, 1'b1);
  state.blend.enable = 1'b1;
  state.blend.dst_rgb = BF_ONE;
  state.blend.dst_alpha = BF_ONE;
  pass.states.push_back(state);
  for (int layer = 0; layer < int'(layers); layer++) begin
    wait_layer(pass, layer, 24'h10_0000 * tb_random(1, 13), tb_random(0, 1));
  end
  return pass;
endfunction

// One tile of two triangles with depth LESS, whose PRIM_IDs start at WaitPrimStep * number.
function automatic chr_scene_pkg::scene_pass_t wait_priority_pass(input int unsigned number);
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_tri_t prim;
  int x0;
  int y0;
  int x1;
  int y1;
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.seed = test_seed + number;
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF30_6090 + number, CMP_LESS, 1'b1));
  x0 = 256 * (2 + number);
  y0 = 256 * 3;
  x1 = 256 * 28;
  y1 = 256 * (29 - number);
  prim = chr_scene_pkg::triangle(x0, y0, x1, y0, x1, y1, 24'h40_0000, 0);
  prim.prim_id = WaitPrimStep * number;
  chr_scene_pkg::add_triangle(pass, prim);
  prim = chr_scene_pkg::triangle(x0, y0, x1, y1, x0, y1, 24'h30_0000, 0);
  prim.prim_id = WaitPrimStep * number + 1;
  chr_scene_pkg::add_triangle(pass, prim);
  return pass;
endfunction

// Both contexts built and modelled without preemption, with their targets. The model's
// images are those expected.
task automatic wait_scenes(inout pre_setup_t setup, input chr_scene_pkg::scene_pass_t victim_pass,
                           input int unsigned bells);
  chr_scene_pkg::scene_pass_t passes[$];
  passes.push_back(victim_pass);
  wait_scene_passes(setup, passes, 2, bells, 2);
endtask

// Victim passes and one priority pass per doorbell, with rings of the depths given
task automatic wait_scene_passes(inout pre_setup_t setup,
                                 input chr_scene_pkg::scene_pass_t victim_passes[$],
                                 input int unsigned victim_depth, input int unsigned bells,
                                 input int unsigned depth);
  chr_scene_pkg::scene_pass_t passes[$];
  pre_build(PreVictim, victim_passes, victim_depth, setup.image, setup.expected, setup.victim);
  for (int unsigned number = 1; number <= bells; number++) passes.push_back(wait_priority_pass(number));
  pre_build(WaitPriority, passes, depth, setup.image, setup.expected, setup.prio);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  setup.prio.result = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(WaitPriority, setup.prio, setup.targets);
  note($sformatf("victim: %0d tiles, %0d triangles drawn; priority: %0d passes",
                 setup.victim.result.tile_count, setup.victim.result.triangles_drawn,
                 setup.prio.result.passes));
endtask

// STIMULUS
// Reads are answered 256 clocks after their address, write responses come 5 to 30 clocks after
// the last beat, and every quad returns 500 clocks after dispatch. Both contexts have weight 1
// and a quota of 256 quads.
task automatic wait_start(const ref pre_setup_t setup, input logic [31:0] save_size);
  models_benchmark_mode(256, 500);
  u_mem.set_latency(256, 256, 5, 30);
  reg_load(setup.image, '{setup.victim, setup.prio}, '{PreVictim, WaitPriority});
  render_texel_check = 1'b0;
  pre_watch_start(region(PreVictim) + SaveOffset, '0, '0);
  render_write_list('{ctx_reg(PreVictim, SAVE_BASE), ctx_reg(PreVictim, SAVE_SIZE),
                      ctx_reg(PreVictim, WEIGHT), ctx_reg(PreVictim, QUAD_QUOTA),
                      ctx_reg(WaitPriority, WEIGHT), ctx_reg(WaitPriority, QUAD_QUOTA),
                      ctx_reg(WaitPriority, PRIO_BURST)},
                    '{region(PreVictim) + SaveOffset, save_size, 32'd1, 32'd256, 32'd1, 32'd256,
                      32'hFFFF});
  reg_program(WaitPriority, setup.prio.ring, 32'h3, 1'b0);
  reg_program(PreVictim, setup.victim.ring, 32'h1, 1'b1);
endtask

// Waits for a quad of the context taken on quad dispatch and returns its clock, or 0.
task automatic wait_dispatched(input int unsigned ctx, input longint unsigned timeout,
                               output longint unsigned seen);
  longint unsigned start;
  start = cycle;
  seen = 0;
  while (seen == 0 && cycle - start < timeout) begin
    @(posedge clk);
    for (int l = 0; l < NumLanes; l++) begin
      if (disp_valid[l] && disp_ready[l] && int'(disp[l].ctx) == ctx) seen = cycle;
    end
  end
  if (seen == 0) fail($sformatf("no quad of ctx %0d dispatched in %0d clocks", ctx, timeout));
endtask

// Priority doorbell of pass number, with the PRIM_ID range of that pass.
task automatic wait_bell(input int unsigned number, output int index);
  bell_ring(WaitPriority, number, index, WaitPrimStep * number, WaitPrimStep * number + 1);
endtask

task automatic wait_measure(input int index, input int unsigned number,
                            inout longint unsigned latencies[$]);
  longint unsigned latency;
  bit found;
  bell_latency(index, WaitTimeout, latency, found);
  if (found) begin
    latencies.push_back(latency);
    note($sformatf("doorbell %0d answered in clock %0d, first priority quad %0d clocks later",
                   number, bell_waits[index].answered - test_start_cycle, latency));
  end else begin
    fail($sformatf("doorbell %0d: no quad of the priority pass offered in %0d clocks", number,
                   WaitTimeout));
  end
endtask

// Both rings to their end, the latencies against the target, and both contexts against the
// model. The victim's counters take the result given.
task automatic wait_finish(const ref pre_setup_t setup, input chr_ref_pkg::ref_result_t victim_result,
                           input longint unsigned latencies[$], input int unsigned bells,
                           input bit latency_check = 1'b1);
  longint unsigned worst;
  real mean;
  string figures;
  chr_ref_pkg::ref_result_t prio_result;
  bit ok;
  wait_ring_tail(WaitPriority, bells, 400_000, ok);
  wait_ring_tail(PreVictim, setup.victim.ring.ring_head, 600_000, ok);
  wait_cycles(200);
  pre_watch = 1'b0;

  latency_stats(latencies, worst, mean);
  figures = "";
  foreach (latencies[i]) figures = {figures, $sformatf("%s%0d", (i == 0) ? "" : ",", latencies[i])};
  pre_summary(test_name);
  $display("%s: build=%s worst=%0d latencies=%s target=%0d doorbells=%0d", test_name,
           (NumLanes == 1) ? "small" : "large", worst, figures, PreLatencyTarget, latencies.size());
  check(latencies.size() == bells, $sformatf("%0d of %0d doorbells measured", latencies.size(), bells));
  foreach (latencies[i]) begin
    if (!latency_check) break;
    check(latencies[i] <= PreLatencyTarget,
          $sformatf("doorbell %0d: preemption latency %0d clocks, target %0d", i + 1, latencies[i],
                    PreLatencyTarget));
  end
  pre_common_checks();
  victim_result.irq_status = 2'b01;
  render_check_context(PreVictim, setup.victim.ring, victim_result, 1'b0);
  prio_result = setup.prio.result;
  prio_result.irq_status = 2'b01;
  render_check_context(WaitPriority, setup.prio.ring, prio_result, 1'b0);
  pre_compare(setup.expected, setup.targets, test_name);
endtask

// TESTS
// The victim has no save area and one tile of 14 layers. The first doorbell comes 600 clocks
// after its first quad is dispatched, the second 1,000 clocks after the first priority pass
// offers its first quad.
task automatic preempt_wait_restarted(output bit passed);
  pre_setup_t setup;
  longint unsigned latencies[$];
  longint unsigned first;
  int index;

  set_budget(800_000);
  wait_scenes(setup, wait_victim_pass(32, 32, 14), 2);
  wait_start(setup, 32'h0);

  wait_dispatched(PreVictim, 50_000, first);
  while (cycle < first + WaitFirstBell) @(posedge clk);
  wait_bell(1, index);
  wait_measure(index, 1, latencies);
  if (index >= 0 && bell_waits[index].first_quad != 0) begin
    while (cycle < bell_waits[index].first_quad + WaitSecondBell) @(posedge clk);
  end
  wait_bell(2, index);
  wait_measure(index, 2, latencies);

  wait_finish(setup, shr_restart_bounds(setup.victim.result), latencies, 2);
  note($sformatf("%0d victim stops after PRIM_END, %0d before, %0d discarding stores",
                 pre_late_stops, pre_early_stops, pre_discards));
  check(pre_saves == 0 && pre_save_writes.size() == 0, "the victim without a save area saved a tile");
  passed = (test_failures == 0);
endtask

// The victim has a save area and one pass of 2x2 tiles (2x1 on the small build) of 9 layers,
// with color and depth loaded or cleared at random. The first doorbell comes 600 clocks after
// its first quad is dispatched, and the second in the clock in which the victim's first read
// of its save area is on AR.
task automatic preempt_wait_restore(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t pass;
  longint unsigned latencies[$];
  longint unsigned first;
  longint unsigned start;
  longint unsigned restore_read;
  int index;

  set_budget(800_000);
  pass = wait_victim_pass(64, (NumLanes == 1) ? 32 : 64, 9);
  pass.color_load = (tb_random(0, 1) == 1) ? LOAD_LOAD : LOAD_CLEAR;
  pass.depth_load = (tb_random(0, 1) == 1) ? LOAD_LOAD : LOAD_CLEAR;
  note($sformatf("victim color %s, depth %s", pass.color_load.name(), pass.depth_load.name()));
  wait_scenes(setup, pass, 2);
  wait_start(setup, PreSaveSize);

  wait_dispatched(PreVictim, 50_000, first);
  while (cycle < first + WaitFirstBell) @(posedge clk);
  wait_bell(1, index);
  wait_measure(index, 1, latencies);

  // The victim's first read of its save area
  start = cycle;
  restore_read = 0;
  while (restore_read == 0 && cycle - start < 300_000) begin
    @(posedge clk);
    if (m_axi_arvalid && int'(m_axi_arid) == PreVictim && pre_in_save(m_axi_araddr, m_axi_arlen)) begin
      restore_read = cycle;
    end
  end
  check(restore_read != 0, "the victim issued no read of its save area");
  wait_bell(2, index);
  if (index >= 0) begin
    note($sformatf("restore read on AR in clock %0d, the second doorbell answered %0d clocks later",
                   restore_read - test_start_cycle, bell_waits[index].answered - restore_read));
  end
  wait_measure(index, 2, latencies);

  wait_finish(setup, setup.victim.result, latencies, 2);
  check(pre_saves != 0, "no victim tile was saved");
  passed = (test_failures == 0);
endtask

// STOPS AFTER PRIM_END
// The victim has no save area and one pass of four tiles of 5 layers. Each doorbell is rung
// once, for 32 clocks, a victim tile in RASTER after its PRIM_END has had no next tile, its
// context has owed no tile, and the other slot has held a tile that is neither in PREPARE nor
// fed, or after 60,000 clocks without it. While the next tile waits for the slot fed before,
// that slot's tile must be kept and the other one stopped.
localparam int unsigned LateBells = 3;
localparam int unsigned LateSteady = 32;

function automatic bit late_case_now();
  bit stoppable;
  stoppable = 1'b0;
  for (int s = 0; s < NumSlots; s++) begin
    if (pre_state_q[s] == SLOT_FREE || pre_state_q[s] == SLOT_PREPARE) return 1'b0;
    if (pre_stop_required(s)) stoppable = 1'b1;
    else if (pre_state_q[s] == SLOT_RASTER && !pre_end_out[s]) return 1'b0;
  end
  return stoppable;
endfunction

task automatic late_case_wait(input longint unsigned timeout, output bit found);
  longint unsigned start;
  int unsigned steady;
  start = cycle;
  steady = 0;
  while (steady < LateSteady && cycle - start < timeout && !irq[PreVictim]) begin
    @(posedge clk);
    steady = late_case_now() ? steady + 1 : 0;
  end
  found = steady >= LateSteady;
endtask

task automatic preempt_late_stop(output bit passed);
  pre_setup_t setup;
  longint unsigned latencies[$];
  int index;
  int unsigned found;
  bit ok;

  set_budget(600_000);
  wait_scenes(setup, wait_victim_pass(128, 32, 5), LateBells);
  wait_start(setup, 32'h0);

  found = 0;
  for (int unsigned bell = 1; bell <= LateBells; bell++) begin
    bit now;
    late_case_wait(60_000, now);
    if (now) found++;
    wait_bell(bell, index);
    wait_measure(index, bell, latencies);
    wait_ring_tail(WaitPriority, bell, 200_000, ok);
  end

  wait_finish(setup, shr_restart_bounds(setup.victim.result), latencies, LateBells, 1'b0);
  note($sformatf("%0d of %0d doorbells rung at a stoppable tile after its PRIM_END", found, LateBells));
  pre_late_note();
  check(found != 0, "no doorbell found a victim tile after its PRIM_END that could be stopped");
  check(pre_rule_stops + pre_missed_stops != 0,
        "no preemption found a victim tile after its PRIM_END with no next tile and no tile owed");
  check(pre_next_chances != 0,
        "no preemption came while a victim tile after its PRIM_END had its next tile waiting");
  pre_late_checks();
  check(pre_double_restarts == 0,
        $sformatf("%0d victim tiles were restarted a second time", pre_double_restarts));
  check(pre_saves == 0 && pre_save_writes.size() == 0, "the victim without a save area saved a tile");
  passed = (test_failures == 0);
endtask

// DOORBELL SWEEP
// Twelve rounds, each of one victim pass of 2x1 tiles of 3 layers and one or two one-tile
// priority passes whose doorbell is rung at a victim state seen on the ports. The victim loads
// color and depth in the loading rounds and clears them otherwise, and has a save area in the
// rounds marked so. A fed tile counts as rasterizing only while no victim tile is in PREPARE,
// which a doorbell would drop instead. A second doorbell follows a first one rung while a
// victim tile is fed: in the restore round at the victim's first read of its save area, in
// the restart round when the stopped tile is granted again, and otherwise 300 clocks after
// the first doorbell's answer.
typedef enum int unsigned {
  SWEEP_LOADING,    // a victim tile in PREPARE
  SWEEP_RASTER,     // a victim tile in RASTER before its PRIM_END
  SWEEP_DRAIN,
  SWEEP_STORE,
  SWEEP_RESTORE,
  SWEEP_RESTARTED,
  SWEEP_SECOND
} sweep_point_e;

typedef struct {
  sweep_point_e point;
  bit           save;
} sweep_round_t;

localparam int unsigned SweepSecondGap = 300;

function automatic bit sweep_at(input sweep_point_e point);
  if (point == SWEEP_RASTER) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (int'(pre_job_q[s].pass.ctx) == PreVictim && pre_state_q[s] == SLOT_PREPARE) return 1'b0;
    end
  end
  for (int s = 0; s < NumSlots; s++) begin
    if (int'(pre_job_q[s].pass.ctx) != PreVictim) continue;
    case (point)
      SWEEP_LOADING: if (pre_state_q[s] == SLOT_PREPARE) return 1'b1;
      SWEEP_DRAIN: if (pre_state_q[s] == SLOT_DRAIN) return 1'b1;
      SWEEP_STORE: if (pre_state_q[s] == SLOT_STORE) return 1'b1;
      SWEEP_RESTARTED: if (pre_restarted[s]) return 1'b1;
      default: if (pre_state_q[s] == SLOT_RASTER && !pre_end_out[s]) return 1'b1;
    endcase
  end
  return 1'b0;
endfunction

// Waits for the point and reports whether it came before the victim's pass ended, which
// raises its interrupt.
task automatic sweep_wait(input sweep_point_e point, output bit seen);
  longint unsigned start;
  start = cycle;
  seen = 1'b0;
  while (!seen && cycle - start < 100_000 && !irq[PreVictim]) begin
    @(posedge clk);
    if (point == SWEEP_RESTORE) begin
      seen = m_axi_arvalid && int'(m_axi_arid) == PreVictim && pre_in_save(m_axi_araddr, m_axi_arlen);
    end else begin
      seen = sweep_at(point);
    end
  end
endtask

task automatic preempt_wait_sweep(output bit passed);
  sweep_round_t rounds[$];
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  pre_setup_t setup;
  longint unsigned latencies[$];
  longint unsigned worst;
  real mean;
  string names[$];
  int unsigned bell;
  bit ok;

  set_budget(1_500_000);
  for (int save = 1; save >= 0; save--) begin
    sweep_round_t round;
    round.save = save[0];
    round.point = SWEEP_LOADING;
    rounds.push_back(round);
    round.point = SWEEP_RASTER;
    rounds.push_back(round);
    round.point = SWEEP_DRAIN;
    rounds.push_back(round);
    round.point = SWEEP_STORE;
    rounds.push_back(round);
    round.point = SWEEP_SECOND;
    rounds.push_back(round);
    round.point = save ? SWEEP_RESTORE : SWEEP_RESTARTED;
    rounds.push_back(round);
  end

  // Both rings, built and modelled in round order
  bell = 0;
  foreach (rounds[r]) begin
    chr_scene_pkg::scene_pass_t pass;
    pass = wait_victim_pass(64, 32, 3);
    if (rounds[r].point == SWEEP_LOADING) begin
      pass.color_load = LOAD_LOAD;
      pass.depth_load = LOAD_LOAD;
    end
    victim_passes.push_back(pass);
    priority_passes.push_back(wait_priority_pass(++bell));
    if (rounds[r].point inside {SWEEP_SECOND, SWEEP_RESTORE, SWEEP_RESTARTED}) begin
      priority_passes.push_back(wait_priority_pass(++bell));
    end
  end
  pre_build(PreVictim, victim_passes, 4, setup.image, setup.expected, setup.victim);
  pre_build(WaitPriority, priority_passes, 5, setup.image, setup.expected, setup.prio);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  setup.prio.result = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(WaitPriority, setup.prio, setup.targets);
  note($sformatf("victim: %0d passes, %0d tiles; priority: %0d passes", rounds.size(),
                 setup.victim.result.tile_count, setup.prio.result.passes));

  setup.victim.ring.ring_head = 0;
  wait_start(setup, PreSaveSize);
  setup.victim.ring.ring_head = rounds.size();

  bell = 0;
  foreach (rounds[r]) begin
    string name;
    int index;
    int second;
    bit seen;
    name = $sformatf("%s%s", rounds[r].point.name(), rounds[r].save ? " with save area" : "");
    if (r != 0) begin
      clear_irq(PreVictim, 2'b01);
      clear_irq(WaitPriority, 2'b01);
    end
    write_reg(ctx_reg(PreVictim, SAVE_SIZE), rounds[r].save ? PreSaveSize : 32'h0);
    ring_doorbell(PreVictim, r + 1);

    sweep_wait((rounds[r].point inside {SWEEP_SECOND, SWEEP_RESTORE, SWEEP_RESTARTED}) ?
               SWEEP_RASTER : rounds[r].point, seen);
    check(seen, $sformatf("round %0d (%s): the victim state was not seen", r, name));
    wait_bell(++bell, index);
    names.push_back(name);
    second = -1;
    if (rounds[r].point == SWEEP_SECOND) begin
      if (index >= 0) begin
        while (cycle < bell_waits[index].answered + SweepSecondGap) @(posedge clk);
      end
      wait_bell(++bell, second);
    end else if (rounds[r].point inside {SWEEP_RESTORE, SWEEP_RESTARTED}) begin
      sweep_wait(rounds[r].point, seen);
      check(seen, $sformatf("round %0d (%s): the victim state was not seen", r, name));
      wait_bell(++bell, second);
    end
    wait_measure(index, bell - (second >= 0), latencies);
    if (second >= 0) begin
      names.push_back({name, ", second doorbell"});
      wait_measure(second, bell, latencies);
    end

    wait_ring_tail(PreVictim, r + 1, 300_000, ok);
    wait_ring_tail(WaitPriority, bell, 300_000, ok);
    note($sformatf("round %0d (%s) ended", r, name));
  end

  foreach (latencies[i]) begin
    $display("%s: %s: preemption latency %0d clocks", test_name, names[i], latencies[i]);
  end
  wait_finish(setup, shr_restart_bounds(setup.victim.result), latencies, bell);
  pre_late_note();
  note($sformatf("%0d discarding stores, %0d of them of a restarted tile", pre_discards,
                 pre_double_restarts));
  check(pre_double_restarts == 0,
        $sformatf("%0d victim tiles were restarted a second time", pre_double_restarts));
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_wait_test_names(output string names[$]);
  names = '{"preempt_wait_restarted", "preempt_wait_restore", "preempt_late_stop",
            "preempt_wait_sweep"};
endtask

task automatic run_preempt_wait_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "preempt_wait_restarted": preempt_wait_restarted(passed);
    "preempt_wait_restore": preempt_wait_restore(passed);
    "preempt_late_stop": preempt_late_stop(passed);
    "preempt_wait_sweep": preempt_wait_sweep(passed);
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
