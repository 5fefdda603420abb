/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

// Victim contexts PreVictim and RestoresSecond, priority context WaitPriority
localparam int unsigned RestoresSecond = (NumContexts > 2) ? NumContexts - 2 : 0;
localparam int unsigned RestoresLayers = 4;
localparam int unsigned RestoresSteady = 200;  // clocks of both victims in RASTER
localparam longint unsigned RestoresTimeout = 100_000;

typedef struct {
  longint unsigned cycle;
  string           text;
} restores_event_t;

// TWO-VICTIM MONITOR
// The slot monitor of the other preemption tests follows one victim and takes every save for
// its own, so this test turns it off and follows both victims here. The monitor runs in a
// branch of the test, because a static process would change the simulator's random stream
// and so every test's scene.
bit              restores_watch;
slot_state_e     restores_state [NumSlots];
tile_job_t       restores_job [NumSlots];
longint unsigned restores_granted [NumSlots];  // clock of the slot's entry into PREPARE
int unsigned     restores_blocks [NumSlots];   // 8x8 blocks since the slot entered RASTER
longint unsigned restores_both_from;           // clock from which both restores wait, or 0
longint unsigned restores_span_first[$];       // earlier spans of both restores in PREPARE
longint unsigned restores_span_last[$];
int unsigned     restores_saves [NumContexts];       // save record writes
int unsigned     restores_restored [NumContexts];    // restore jobs entering RASTER
int unsigned     restores_open_saves [NumContexts];  // save writes without a response
bit              restores_aw_save [NumContexts][$];  // per write burst in AW order
int unsigned     restores_order_errors;   // restore reads issued with a save write unanswered
int unsigned     restores_double_saves;   // a save while the context held a saved tile
int unsigned     restores_early_pulses;   // pulses on a restore before its first block
int unsigned     restores_priority_pulses;
bit              restores_ar_stalled;
restores_event_t restores_log[$];

function automatic bit restores_victim(input int unsigned ctx);
  return ctx == PreVictim || ctx == RestoresSecond;
endfunction

function automatic bit restores_in_save(input int unsigned ctx, input addr_t addr,
                                        input int unsigned len);
  return restores_victim(ctx) &&
         pre_touches(addr, len, region(ctx) + SaveOffset, region(ctx) + SaveOffset + SaveAreaBytes - 1);
endfunction

// Both slots in PREPARE, each with the restore of another victim
function automatic bit restores_both_now();
  for (int s = 0; s < NumSlots; s++) begin
    if (restores_state[s] != SLOT_PREPARE || !restores_job[s].restore ||
        !restores_victim(restores_job[s].pass.ctx)) begin
      return 1'b0;
    end
  end
  return restores_job[0].pass.ctx != restores_job[1].pass.ctx;
endfunction

function automatic bit restores_rasters_now();
  for (int s = 0; s < NumSlots; s++) begin
    if (restores_state[s] != SLOT_RASTER || !restores_victim(restores_job[s].pass.ctx)) return 1'b0;
  end
  return restores_job[0].pass.ctx != restores_job[1].pass.ctx;
endfunction

task automatic restores_monitor();
  for (int s = 0; s < NumSlots; s++) begin
    restores_state[s] = SLOT_FREE;
    restores_job[s] = '0;
    restores_granted[s] = 0;
    restores_blocks[s] = 0;
  end
  for (int c = 0; c < NumContexts; c++) begin
    restores_saves[c] = 0;
    restores_restored[c] = 0;
    restores_open_saves[c] = 0;
    restores_aw_save[c].delete();
  end
  restores_both_from = 0;
  restores_span_first.delete();
  restores_span_last.delete();
  restores_order_errors = 0;
  restores_double_saves = 0;
  restores_early_pulses = 0;
  restores_priority_pulses = 0;
  restores_ar_stalled = 1'b0;
  restores_log.delete();

  while (restores_watch) begin
    @(posedge clk);

    // Slot states and jobs
    for (int s = 0; s < NumSlots; s++) begin
      slot_state_e state;
      tile_job_t job;
      state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
      job = u_dut.u_ctx_sched.slot_job_o[s];
      if (state != restores_state[s]) begin
        restores_event_t item;
        item.cycle = cycle;
        item.text = $sformatf("slot %0d %s -> %s, ctx %0d tile %0d%s", s, restores_state[s].name(),
                              state.name(), job.pass.ctx, job.index, job.restore ? " restore" : "");
        restores_log.push_back(item);
        if (state == SLOT_PREPARE) restores_granted[s] = cycle;
        if (state == SLOT_RASTER) begin
          restores_blocks[s] = 0;
          if (job.restore && restores_victim(job.pass.ctx)) restores_restored[job.pass.ctx]++;
        end
      end
      restores_state[s] = state;
      restores_job[s] = job;
    end
    if (restores_both_now()) begin
      if (restores_both_from == 0) restores_both_from = cycle;
    end else if (restores_both_from != 0) begin
      restores_span_first.push_back(restores_both_from);
      restores_span_last.push_back(cycle - 1);
      restores_both_from = 0;
    end

    // Blocks, then preempt pulses
    if (u_dut.u_ctx_sched.raster_block_i) restores_blocks[u_dut.u_ctx_sched.raster_block_slot_i]++;
    if (u_dut.u_ctx_sched.preempt_valid_o) begin
      int unsigned slot;
      restores_event_t item;
      tile_job_t job;
      slot = int'(u_dut.u_ctx_sched.preempt_slot_o);
      job = restores_job[slot];
      item.cycle = cycle;
      item.text = $sformatf("preempt pulse on slot %0d in %s, ctx %0d tile %0d%s, %0d blocks", slot,
                            restores_state[slot].name(), job.pass.ctx, job.index,
                            job.restore ? " restore" : "", restores_blocks[slot]);
      restores_log.push_back(item);
      if (int'(job.pass.ctx) == WaitPriority &&
          (restores_state[slot] == SLOT_PREPARE || restores_state[slot] == SLOT_RASTER)) begin
        restores_priority_pulses++;
      end
      if (restores_victim(job.pass.ctx) && job.restore &&
          (restores_state[slot] == SLOT_PREPARE ||
           (restores_state[slot] == SLOT_RASTER && restores_blocks[slot] == 0))) begin
        restores_early_pulses++;
        $display("[%0t] %s: %s", $time, test_name, item.text);
      end
    end

    // A restore read is checked in its first clock on AR, before this clock's responses
    if (m_axi_arvalid && !restores_ar_stalled && restores_in_save(m_axi_arid, m_axi_araddr, m_axi_arlen) &&
        restores_open_saves[m_axi_arid] != 0) begin
      restores_order_errors++;
      if (restores_order_errors <= 4) begin
        $display("[%0t] %s: ctx %0d restore read at %08h issued with %0d save writes unanswered",
                 $time, test_name, m_axi_arid, m_axi_araddr, restores_open_saves[m_axi_arid]);
      end
    end
    restores_ar_stalled = m_axi_arvalid && !m_axi_arready;

    // Write bursts and their responses, in order per ID
    if (m_axi_bvalid && m_axi_bready && restores_aw_save[m_axi_bid].size() != 0) begin
      if (restores_aw_save[m_axi_bid].pop_front()) restores_open_saves[m_axi_bid]--;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      bit save;
      save = restores_in_save(m_axi_awid, m_axi_awaddr, m_axi_awlen);
      restores_aw_save[m_axi_awid].push_back(save);
      if (save) begin
        restores_open_saves[m_axi_awid]++;
        if (m_axi_awaddr == region(m_axi_awid) + SaveOffset + SaveRecordOffset) begin
          if (restores_saves[m_axi_awid] != restores_restored[m_axi_awid]) restores_double_saves++;
          restores_saves[m_axi_awid]++;
        end
      end
    end
  end
endtask

function automatic bit restores_held_at(input longint unsigned at);
  foreach (restores_span_first[i]) begin
    if (at >= restores_span_first[i] && at <= restores_span_last[i]) return 1'b1;
  end
  return restores_both_from != 0 && at >= restores_both_from;
endfunction

// SCENES
// Two tiles, each with two triangles of wait_priority_pass's shape. The second tile's
// PRIM_IDs lie outside the doorbell's range, so only the first tile's quad closes the wait.
function automatic chr_scene_pkg::scene_pass_t restores_wide_priority_pass(input int unsigned number);
  chr_scene_pkg::scene_pass_t pass;
  int unsigned count;
  pass = wait_priority_pass(number);
  pass.width = 64;
  count = pass.tris.size();
  for (int unsigned i = 0; i < count; i++) begin
    chr_scene_pkg::scene_tri_t prim;
    prim = pass.tris[i];
    for (int v = 0; v < 3; v++) prim.v[v].x += 256 * 32;
    prim.prim_id = WaitPrimStep * number + count + i;
    chr_scene_pkg::add_triangle(pass, prim);
  end
  return pass;
endfunction

// STIMULUS
task automatic restores_wait_rasters(input longint unsigned timeout, output bit seen);
  longint unsigned start;
  int unsigned steady;
  start = cycle;
  steady = 0;
  while (steady < RestoresSteady && cycle - start < timeout) begin
    @(posedge clk);
    steady = restores_rasters_now() ? steady + 1 : 0;
  end
  seen = steady >= RestoresSteady;
endtask

task automatic restores_wait_both(input longint unsigned timeout, output bit seen);
  longint unsigned start;
  start = cycle;
  while (restores_both_from == 0 && cycle - start < timeout) @(posedge clk);
  seen = restores_both_from != 0;
endtask

// Slot moves and pulses from the doorbell's answer to the first priority quad
task automatic restores_breakdown(input longint unsigned answered, input longint unsigned first_quad);
  foreach (restores_log[i]) begin
    if (restores_log[i].cycle >= answered && restores_log[i].cycle <= first_quad) begin
      note($sformatf("+%0d: %s", restores_log[i].cycle - answered, restores_log[i].text));
    end
  end
endtask

// Every ring to its end, the latencies against the target, and every context and memory
// against the model.
task automatic restores_finish(const ref pre_setup_t setup, const ref reg_ctx_t second,
                               input longint unsigned latencies[$]);
  longint unsigned worst;
  real mean;
  string figures;
  chr_ref_pkg::ref_result_t result;
  bit ok;
  wait_ring_tail(WaitPriority, setup.prio.ring.ring_head, 400_000, ok);
  wait_ring_tail(PreVictim, setup.victim.ring.ring_head, 600_000, ok);
  wait_ring_tail(RestoresSecond, second.ring.ring_head, 600_000, ok);
  wait_cycles(200);
  restores_watch = 1'b0;

  latency_stats(latencies, worst, mean);
  figures = "";
  foreach (latencies[i]) figures = {figures, $sformatf("%s%0d", (i == 0) ? "" : ",", latencies[i])};
  $display("%s: build=%s worst=%0d latencies=%s target=%0d doorbells=%0d", test_name,
           (NumLanes == 1) ? "small" : "large", worst, figures, PreLatencyTarget, latencies.size());
  check(latencies.size() == 2, $sformatf("%0d of 2 doorbells measured", latencies.size()));
  foreach (latencies[i]) begin
    check(latencies[i] <= PreLatencyTarget,
          $sformatf("doorbell %0d: preemption latency %0d clocks, target %0d", i + 1, latencies[i],
                    PreLatencyTarget));
  end

  note($sformatf("saves and restores: ctx %0d %0d and %0d, ctx %0d %0d and %0d", PreVictim,
                 restores_saves[PreVictim], restores_restored[PreVictim], RestoresSecond,
                 restores_saves[RestoresSecond], restores_restored[RestoresSecond]));
  for (int c = 0; c < NumContexts; c++) begin
    if (!restores_victim(c)) continue;
    check(restores_saves[c] == restores_restored[c],
          $sformatf("ctx %0d: %0d saves and %0d restores", c, restores_saves[c], restores_restored[c]));
    check(restores_open_saves[c] == 0,
          $sformatf("ctx %0d: %0d save writes without a response at the end", c, restores_open_saves[c]));
  end
  check(restores_order_errors == 0,
        $sformatf("%0d restore reads were issued before every write response of the save had returned",
                  restores_order_errors));
  check(restores_double_saves == 0,
        $sformatf("%0d saves started while the context held a saved tile", restores_double_saves));
  check(restores_early_pulses == 0,
        $sformatf("%0d restores preempted before their first block", restores_early_pulses));
  check(restores_priority_pulses == 0,
        $sformatf("%0d tiles of the priority context dropped or stopped", restores_priority_pulses));

  result = setup.victim.result;
  result.irq_status = 2'b01;
  render_check_context(PreVictim, setup.victim.ring, result, 1'b0);
  result = second.result;
  result.irq_status = 2'b01;
  render_check_context(RestoresSecond, second.ring, result, 1'b0);
  result = setup.prio.result;
  result.irq_status = 2'b01;
  render_check_context(WaitPriority, setup.prio.ring, result, 1'b0);
  pre_compare(setup.expected, setup.targets, test_name);
endtask

// TEST
// Victims PreVictim and RestoresSecond each have a save area and one pass of 2x1 tiles of
// RestoresLayers layers, and priority context WaitPriority has a pass of two tiles and then
// one of one tile. The first doorbell comes once both slots have held a tile of each victim
// in RASTER for RestoresSteady clocks, so that both tiles are saved and the two priority tiles
// then hold both slots. As they end, the slots take the victims' restores. The second
// doorbell is rung in the first clock in which both restores are in PREPARE, and they must
// still be there at its answer.
// The two-tile pass stores nothing, so that its slots free a few hundred clocks apart rather
// than a tile store apart, and the two restores read side by side for longer.
task automatic preempt_two_restores(output bit passed);
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t second_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  pre_setup_t setup;
  reg_ctx_t second;
  longint unsigned latencies[$];

  if (NumContexts < 3) begin
    fail($sformatf("needs two victim contexts beside the priority context, and the build has %0d contexts",
                   NumContexts));
    passed = 1'b0;
    return;
  end
  set_budget(400_000);

  // All three contexts, built and modelled without preemption
  victim_passes.push_back(wait_victim_pass(64, 32, RestoresLayers));
  second_passes.push_back(wait_victim_pass(64, 32, RestoresLayers));
  second_passes[0].seed = test_seed + 7;
  priority_passes.push_back(restores_wide_priority_pass(1));
  priority_passes[0].color_store = 1'b0;
  priority_passes[0].depth_store = 1'b0;
  priority_passes.push_back(wait_priority_pass(2));
  pre_build(PreVictim, victim_passes, 2, setup.image, setup.expected, setup.victim);
  pre_build(RestoresSecond, second_passes, 2, setup.image, setup.expected, second);
  pre_build(WaitPriority, priority_passes, 2, setup.image, setup.expected, setup.prio);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  second.result = chr_ref_pkg::run_context(setup.expected, second.ring);
  setup.prio.result = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(RestoresSecond, second, setup.targets);
  reg_targets(WaitPriority, setup.prio, setup.targets);
  setup.targets.push_back(pre_save_target(RestoresSecond, region(RestoresSecond) + SaveOffset));
  note($sformatf("victims: %0d and %0d tiles, %0d and %0d triangles drawn; priority: %0d passes",
                 setup.victim.result.tile_count, second.result.tile_count,
                 setup.victim.result.triangles_drawn, second.result.triangles_drawn,
                 setup.prio.result.passes));

  restores_watch = 1'b1;
  fork
    restores_monitor();
    begin
      int index;
      bit seen;
      bit ok;
      longint unsigned finish;

      wait_start(setup, PreSaveSize);
      pre_watch = 1'b0;
      render_write_list('{ctx_reg(RestoresSecond, SAVE_BASE), ctx_reg(RestoresSecond, SAVE_SIZE),
                          ctx_reg(RestoresSecond, WEIGHT), ctx_reg(RestoresSecond, QUAD_QUOTA)},
                        '{region(RestoresSecond) + SaveOffset, PreSaveSize, 32'd1, 32'd256});
      reg_program(RestoresSecond, second.ring, 32'h1, 1'b1);

      // One saved tile of each victim
      restores_wait_rasters(50_000, seen);
      check(seen, $sformatf("both slots never held a tile of each victim in RASTER for %0d clocks",
                            RestoresSteady));
      wait_bell(1, index);
      wait_measure(index, 1, latencies);
      restores_wait_both(RestoresTimeout, seen);
      note($sformatf("saves before the second doorbell: ctx %0d %0d, ctx %0d %0d", PreVictim,
                     restores_saves[PreVictim], RestoresSecond, restores_saves[RestoresSecond]));
      check(restores_saves[PreVictim] == 1 && restores_saves[RestoresSecond] == 1,
            "the first doorbell did not leave each victim one saved tile");
      check(seen, $sformatf("both slots never held the two victims' restores in PREPARE within %0d clocks",
                            RestoresTimeout));

      // The second doorbell beside both restores in PREPARE
      wait_bell(2, index);
      if (index >= 0) begin
        longint unsigned answered;
        int older;
        answered = bell_waits[index].answered;
        older = (restores_granted[0] <= restores_granted[1]) ? 0 : 1;
        check(restores_held_at(answered),
              "both restores were not in PREPARE at the answer of the second doorbell");
        note($sformatf("second doorbell answered %0d clocks after both restores were in PREPARE; older restore ctx %0d in slot %0d, granted %0d clocks before the other",
                       (restores_both_from != 0) ? answered - restores_both_from : 0,
                       restores_job[older].pass.ctx, older,
                       restores_granted[1 - older] - restores_granted[older]));
      end
      wait_measure(index, 2, latencies);
      if (index >= 0 && bell_waits[index].first_quad != 0) begin
        restores_breakdown(bell_waits[index].answered, bell_waits[index].first_quad);
        $display("%s: build=%s two restores in PREPARE: preemption latency %0d clocks, target %0d",
                 test_name, (NumLanes == 1) ? "small" : "large",
                 bell_waits[index].first_quad - bell_waits[index].answered, PreLatencyTarget);
      end
      pass_done_wait(WaitPriority, 1, 200_000, finish, ok);
      models_fast_finish();

      restores_finish(setup, second, latencies);
    end
  join
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_restores_test_names(output string names[$]);
  names = '{"preempt_two_restores"};
endtask

task automatic run_preempt_restores_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "preempt_two_restores": preempt_two_restores(passed);
    default: found = 1'b0;
  endcase
  pre_watch = 1'b0;
  restores_watch = 1'b0;
  render_texel_check = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
