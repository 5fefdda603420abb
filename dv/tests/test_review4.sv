// FOURTH REVIEW TESTS
// Directed cases of the fourth design review, each against the model or a figure of the
// interface specification.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned Rv4Halted = 0;      // context halted with reads outstanding
localparam int unsigned Rv4Taker = 1;       // context whose tiles take the released slots
localparam longint unsigned Rv4Never = 64'hFFFF_FFFF_FFFF_FFFF;

typedef enum int unsigned {
  RV4_LOAD_FAULT,   // WIN_READ on a depth load of the halted context's second tile
  RV4_LOAD_RESET,   // CTRL.RESET while both of its tiles wait for load beats
  RV4_FETCH_RESET,  // CTRL.RESET while its fed tile waits for stream beats
  RV4_FETCH_FAULT   // WIN_READ inside the stream of its fed tile
} rv4_halt_e;

// SLOT TAKE-OVER MONITOR
// At the halt, each slot of the halted context whose tile still has load or stream reads
// outstanding at the memory model is marked. The taker's tiles that then enter PREPARE in a
// marked slot are counted, and so are those that enter it while those reads are still out.
bit                         rv4_watch;
longint unsigned            rv4_halt_cycle;
chr_scene_pkg::scene_pass_t rv4_pass;                    // the halted context's pass
addr_t                      rv4_stream [3];              // each tile's stream, first byte
addr_t                      rv4_stream_bytes [3];
bit                         rv4_held [NumSlots];         // the halted context holds the slot
int unsigned                rv4_tile [NumSlots];         // its tile there
bit                         rv4_pending [NumSlots];      // with reads outstanding at the halt
int unsigned                rv4_taken [NumSlots];        // taker tiles entering it since
int unsigned                rv4_taken_early [NumSlots];  // the same, with those reads still out
slot_state_e                rv4_state_q [NumSlots];
int unsigned                rv4_trace;
int unsigned                rv4_slow_latency;            // set for the halted context once it prepares

// Reads of the halted context's tile still outstanding at the memory model: its color rows,
// its depth tile and its stream.
function automatic int unsigned rv4_tile_reads(input int unsigned tile);
  int unsigned count;
  addr_t first;
  int unsigned tx;
  int unsigned ty;
  tx = tile % ((rv4_pass.width + 31) / 32);
  ty = tile / ((rv4_pass.width + 31) / 32);
  first = rv4_pass.depth_base + addr_t'(DepthTileBytes * tile);
  count = closure_reads_in(Rv4Halted, first, first + DepthTileBytes - 1);
  for (int y = 0; y < 32; y++) begin
    first = rv4_pass.color_base + addr_t'(32 * ty + y) * rv4_pass.color_pitch + addr_t'(128 * tx);
    count += closure_reads_in(Rv4Halted, first, first + 127);
  end
  if (tile < 3 && rv4_stream_bytes[tile] != 0) begin
    count += closure_reads_in(Rv4Halted, rv4_stream[tile], rv4_stream[tile] + rv4_stream_bytes[tile] - 1);
  end
  return count;
endfunction

task automatic rv4_watch_start();
  rv4_halt_cycle = Rv4Never;
  for (int s = 0; s < NumSlots; s++) begin
    rv4_held[s] = 1'b0;
    rv4_tile[s] = 0;
    rv4_pending[s] = 1'b0;
    rv4_taken[s] = 0;
    rv4_taken_early[s] = 0;
    rv4_state_q[s] = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
  end
  rv4_trace = 0;
  rv4_watch = 1'b1;
endtask

// The halt starts now: slots held with reads of their tile outstanding are marked.
task automatic rv4_mark_halt(input string when);
  string text;
  rv4_halt_cycle = cycle;
  text = "";
  for (int s = 0; s < NumSlots; s++) begin
    slot_state_e state;
    int unsigned reads;
    state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
    reads = rv4_held[s] ? rv4_tile_reads(rv4_tile[s]) : 0;
    rv4_pending[s] = reads != 0;
    text = {text, $sformatf(" slot %0d %s ctx %0d tile %0d with %0d reads out;", s, state.name(),
                            u_dut.u_ctx_sched.slot_job_o[s].pass.ctx,
                            u_dut.u_ctx_sched.slot_job_o[s].index, reads)};
  end
  note($sformatf("%s:%s", when, text));
endtask

always @(posedge clk) begin
  if (rst_n && rv4_watch) begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_state_e state;
      int unsigned ctx;
      state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
      ctx = u_dut.u_ctx_sched.slot_job_o[s].pass.ctx;
      if (state == SLOT_PREPARE && ctx == Rv4Halted && rv4_slow_latency != 0) begin
        u_mem.set_id_latency(Rv4Halted, rv4_slow_latency, 0);
        rv4_slow_latency = 0;
      end
      if (rv4_halt_cycle == Rv4Never) begin
        rv4_held[s] = state != SLOT_FREE && ctx == Rv4Halted;
        rv4_tile[s] = u_dut.u_ctx_sched.slot_job_o[s].index;
      end else if (state != rv4_state_q[s]) begin
        if (rv4_trace < 16) begin
          rv4_trace++;
          note($sformatf("clock %0d after the halt: slot %0d %s, ctx %0d tile %0d",
                         cycle - rv4_halt_cycle, s, state.name(), ctx,
                         u_dut.u_ctx_sched.slot_job_o[s].index));
        end
        if (state == SLOT_PREPARE && ctx == Rv4Taker && rv4_pending[s]) begin
          rv4_taken[s]++;
          if (rv4_tile_reads(rv4_tile[s]) != 0) rv4_taken_early[s]++;
        end
      end
      rv4_state_q[s] = state;
    end
  end
end

// HALT SCENES
// The halted context draws 64x32 with both planes loaded, and the taker a 64x64 pass of
// random triangles with both planes cleared, so that a stale load beat written into the
// taker's bank shows in its stored targets. With long streams the halted context clears
// instead and draws 400 small triangles. With shifted set they move 32 pixels right in a
// 96x32 pass, and those still reaching into the first tile are left out, so that the first
// tile is empty and the first long tile is fed in slot 1.
function automatic chr_scene_pkg::scene_pass_t rv4_halted_pass(input int unsigned seed,
                                                               input bit long_streams,
                                                               input bit shifted);
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = long_streams ? 400 : 12;
  options.use_textures = 1'b0;
  options.max_size = 12;
  options.huge_percent = 0;
  pass = chr_scene_pkg::random_pass(seed, 64, 32, options);
  if (shifted) begin
    chr_scene_pkg::scene_tri_t kept[$];
    pass.width = 96;
    foreach (pass.tris[i]) begin
      bit beyond;
      beyond = 1'b1;
      for (int v = 0; v < 3; v++) begin
        pass.tris[i].v[v].x += 256 * 32;
        if (pass.tris[i].v[v].x < 256 * 32) beyond = 1'b0;
      end
      if (beyond) kept.push_back(pass.tris[i]);
    end
    pass.tris = kept;
  end
  pass.color_load = long_streams ? LOAD_CLEAR : LOAD_LOAD;
  pass.depth_load = long_streams ? LOAD_CLEAR : LOAD_LOAD;
  pass.color_store = 1'b1;
  pass.depth_store = 1'b1;
  return pass;
endfunction

function automatic chr_scene_pkg::scene_pass_t rv4_taker_pass(input int unsigned seed);
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::random_options_t options;
  options = chr_scene_pkg::random_options_default();
  options.triangles = 24;
  options.use_textures = 1'b0;
  pass = chr_scene_pkg::random_pass(seed, 64, 64, options);
  pass.color_load = LOAD_CLEAR;
  pass.depth_load = LOAD_CLEAR;
  pass.color_store = 1'b1;
  pass.depth_store = 1'b1;
  return pass;
endfunction

// Windows of the halted context that leave out one 4 KiB page at first..first+4095
task automatic rv4_window_hole(input addr_t first);
  ctx_window(Rv4Halted, 0, region(Rv4Halted), first - 1, 1'b1, 1'b1);
  ctx_window(Rv4Halted, 1, first + 4096, region(Rv4Halted) + RegionSize - 1, 1'b1, 1'b1);
endtask

// Stream reads outstanding for the halted context's tile that is fed
function automatic int unsigned rv4_fed_reads();
  for (int s = 0; s < NumSlots; s++) begin
    if (rv4_held[s] && slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]) == SLOT_RASTER) begin
      return rv4_tile_reads(rv4_tile[s]);
    end
  end
  return 0;
endfunction

// A slot of the halted context in the given state
function automatic bit rv4_holds(input slot_state_e wanted);
  for (int s = 0; s < NumSlots; s++) begin
    if (slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]) == wanted &&
        int'(u_dut.u_ctx_sched.slot_job_o[s].pass.ctx) == Rv4Halted) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic int unsigned rv4_slots_held();
  int unsigned held;
  held = 0;
  for (int s = 0; s < NumSlots; s++) begin
    if (slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]) != SLOT_FREE &&
        int'(u_dut.u_ctx_sched.slot_job_o[s].pass.ctx) == Rv4Halted) begin
      held++;
    end
  end
  return held;
endfunction

// One round: the halted context starts with its reads answered after latency clocks, is
// halted as kind says while those reads are outstanding, and the taker's tiles take the
// released slots. The taker's targets must match the model, and the halted context's
// targets must be as they were, since its slots are released without a store.
task automatic rv4_halt_round(input rv4_halt_e kind, input int unsigned latency,
                              input int unsigned seed, input bit shifted,
                              output logic [NumSlots-1:0] reached);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t halted;
  reg_ctx_t taker;
  render_target_t targets[$];
  chr_scene_pkg::scene_pass_t pass;
  longint unsigned start;
  longint unsigned finish;
  addr_t hole;
  bit fetch;
  bit ok;
  string what;

  what = $sformatf("%s %s at latency %0d", test_name, kind.name(), latency);
  pass_done_reset();
  fetch = (kind == RV4_FETCH_RESET || kind == RV4_FETCH_FAULT);
  passes.push_back(rv4_halted_pass(seed, fetch, shifted));
  reg_build(Rv4Halted, passes, RenderHeapOffset, image, expected, halted);
  passes.delete();
  passes.push_back(rv4_taker_pass(seed + 1));
  reg_build(Rv4Taker, passes, RenderHeapOffset, image, expected, taker);
  expected = image;
  taker.result = chr_ref_pkg::run_context(expected, taker.ring);
  if (shifted) closure_forget(expected, halted);  // its empty first tile is stored
  reg_targets(Rv4Halted, halted, targets);
  reg_targets(Rv4Taker, taker, targets);

  models_benchmark_mode(60, 100);
  u_shader.clear_stats();
  reg_load(image, '{halted, taker}, '{Rv4Halted, Rv4Taker});
  u_mem.clear_log();
  reg_program(Rv4Halted, halted.ring, 32'h1, 1'b0);
  reg_program(Rv4Taker, taker.ring, 32'h1, 1'b0);

  // The hole is the last whole page of tile 1's depth, or a page in mid-stream of the first
  // long tile
  pass = halted.scene.passes[0];
  if (kind == RV4_LOAD_FAULT) begin
    hole = ((pass.depth_base + 2 * DepthTileBytes) & ~addr_t'(32'hFFF)) - 4096;
    rv4_window_hole(hole);
  end else if (kind == RV4_FETCH_FAULT) begin
    addr_t stream;
    int unsigned records;
    stream = chr_ref_pkg::image_word(image, pass.tile_table + (shifted ? 8 : 0));
    records = chr_ref_pkg::image_word(image, pass.tile_table + (shifted ? 12 : 4)) & 32'hFFFF;
    hole = ((stream + addr_t'(64 * records) / 2) & ~addr_t'(32'hFFF));
    check(records > 100 && hole > stream + 64 * 8 && hole + 4096 <= stream + addr_t'(64 * records),
          $sformatf("%s: the fed tile's stream of %0d records at 0x%08h holds no whole page", what,
                    records, stream));
    rv4_window_hole(hole);
  end
  rv4_pass = pass;
  for (int t = 0; t < 3; t++) begin
    rv4_stream[t] = chr_ref_pkg::image_word(image, pass.tile_table + addr_t'(8 * t));
    rv4_stream_bytes[t] = 64 * (chr_ref_pkg::image_word(image, pass.tile_table + addr_t'(8 * t + 4)) & 32'hFFFF);
  end
  // Load reads are slowed from the first PREPARE on, so that the ring and table reads before
  // it stay short. Stream reads are slowed from the start.
  rv4_watch_start();
  rv4_slow_latency = fetch ? 0 : latency;
  if (fetch) u_mem.set_id_latency(Rv4Halted, latency, 0);
  ring_doorbell(Rv4Halted, halted.ring.ring_head);

  // The taker is rung once the halted context holds both slots, so that its tiles wait for
  // the slots that the halt releases
  start = cycle;
  while (rv4_slots_held() < NumSlots && cycle - start < 50_000) @(posedge clk);
  check(rv4_slots_held() == NumSlots, $sformatf("%s: ctx %0d never held both slots", what,
                                                Rv4Halted));
  ring_doorbell(Rv4Taker, taker.ring.ring_head);

  start = cycle;
  case (kind)
    RV4_LOAD_FAULT, RV4_FETCH_FAULT: begin
      while (irq[Rv4Halted] !== 1'b1 && cycle - start < 200_000) begin
        @(posedge clk);
        if (u_dut.u_ctx_sched.ctx_halt_o[Rv4Halted] && rv4_halt_cycle == Rv4Never) begin
          rv4_mark_halt("halt");
        end
      end
      check(irq[Rv4Halted] === 1'b1, $sformatf("%s: no fault", what));
      render_expect_list('{ctx_reg(Rv4Halted, FAULT_CAUSE)}, '{32'(FAULT_WIN_READ)}, '{32'hF});
    end
    RV4_LOAD_RESET: begin
      // Both tiles in PREPARE with load reads at the memory
      while (!(rv4_holds(SLOT_PREPARE) && rv4_held[0] && rv4_held[1] &&
               rv4_tile_reads(rv4_tile[0]) != 0 && rv4_tile_reads(rv4_tile[1]) != 0) &&
             cycle - start < 100_000) begin
        @(posedge clk);
      end
      rv4_mark_halt("reset");
      ctx_reset(Rv4Halted, 100_000, ok);
    end
    RV4_FETCH_RESET: begin
      // Fed, with stream reads of the fed tile at the memory
      while (!(rv4_fed_reads() != 0) && cycle - start < 100_000) @(posedge clk);
      rv4_mark_halt("reset");
      ctx_reset(Rv4Halted, 100_000, ok);
    end
  endcase

  // The taker ends, and its targets and the untouched ones of the halted context
  pass_done_wait(Rv4Taker, 1, 400_000, finish, ok);
  rv4_watch = 1'b0;
  for (int s = 0; s < NumSlots; s++) begin
    reached[s] = rv4_pending[s] && rv4_taken[s] != 0;
    note($sformatf("%s: slot %0d %s at the halt with reads out, then %0d taker tiles, %0d of them before those reads were answered",
                   what, s, rv4_pending[s] ? "held" : "not held", rv4_taken[s], rv4_taken_early[s]));
  end
  if (ok) reg_check_context(Rv4Taker, taker.ring, taker.result);
  reg_texel_report();
  reg_compare(expected, targets, what);
  u_mem.clear_latency_overrides();
endtask

// Rounds of a halt kind and a read latency each, after a hardware reset, the second and third
// ones of fetch kinds with the shifted scene. Over the rounds, both slots must each have been held at
// a halt with their tile's reads outstanding and then taken by the taker.
task automatic rv4_halt_rounds(input rv4_halt_e kinds[$], input int unsigned latencies[$],
                               output bit passed);
  logic [NumSlots-1:0] hits;
  set_budget(3_000_000);
  hits = '0;
  foreach (kinds[k]) begin
    logic [NumSlots-1:0] reached;
    if (k > 0) begin
      hw_reset(tb_random(3, 20));
      u_mem.clear_windows();
    end
    rv4_halt_round(kinds[k], latencies[k], 1400 + 10 * k,
                   (k == 1 || k == 2) && (kinds[k] == RV4_FETCH_RESET ||
                                          kinds[k] == RV4_FETCH_FAULT), reached);
    hits |= reached;
  end
  check(&hits, $sformatf("slots taken over after a halt with reads outstanding: %b, both wanted",
                         hits));
  passed = (test_failures == 0);
endtask

// PRIORITY LATENCY BESIDE A REGULATED VICTIM
// Slots of the victim and the priority context, with the restore flag, and the victim's
// bucket in the regulator model
task automatic rv4_slot_note(input string when);
  string text;
  text = "";
  for (int s = 0; s < NumSlots; s++) begin
    slot_state_e state;
    state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
    text = {text, $sformatf(" slot %0d %s ctx %0d tile %0d%s;", s, state.name(),
                            u_dut.u_ctx_sched.slot_job_o[s].pass.ctx,
                            u_dut.u_ctx_sched.slot_job_o[s].index,
                            u_dut.u_ctx_sched.slot_job_o[s].restore ? " restore" : "")};
  end
  note($sformatf("%s:%s victim bucket %0d bytes", when, text, bucket_level[PreVictim] / 256));
endtask

// Both contexts' registers and images after a victim pass of one interrupt and a priority
// pass repeated once a doorbell
task automatic rv4_check_contexts(inout pre_setup_t setup, input chr_ref_pkg::ref_result_t one,
                                  input int unsigned bell);
  pre_common_checks();
  setup.victim.result.irq_status = 2'b01;
  render_check_context(PreVictim, setup.victim.ring, setup.victim.result, 1'b0);
  setup.prio.ring.ring_head = bell % 16;
  setup.prio.result = pre_repeat_result(one, bell);
  reg_check_context(PrePriority, setup.prio.ring, setup.prio.result);
endtask

// The victim loads both planes of eight tiles at 4 bytes per clock with REG_BURST 4,096, at
// 256 clocks of memory latency and 500 of shader latency. Two doorbells of one-tile priority
// passes are rung: the first soon after a victim tile enters RASTER, which saves it and leaves
// its bucket in debt, the second soon after the first pass ends, while the victim's restore or
// dropped tile and its next tiles wait for tokens. Every priority pass must offer its first
// quad within the preemption target. With stores clear the victim stores nothing, so that
// no slot waits in STORE for its tokens and only the protected tiles stand in the way.
localparam logic [31:0] Rv4VictimRate = 32'h0400;  // 4 bytes per clock

task automatic review4_regulated_latency(input bit stores, output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::random_options_t options;
  chr_ref_pkg::ref_result_t one;
  longint unsigned latencies[$];
  longint unsigned worst;
  real mean;
  int unsigned bell;
  bit ok;

  set_budget(1_500_000);
  options = chr_scene_pkg::random_options_default();
  options.triangles = 320;
  options.use_textures = 1'b0;
  options.use_depth_programs = 1'b0;
  pass = chr_scene_pkg::random_pass(test_seed, 128, 64, options);
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pass.color_store = stores;
  pass.depth_store = stores;
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  passes.delete();
  passes.push_back(pre_priority_pass(test_seed + 700, 1, 1'b0));
  pre_build(PrePriority, passes, 4, setup.image, setup.expected, setup.prio);
  pre_repeat_ring(setup.image, setup.prio.ring, 16);
  pre_repeat_ring(setup.expected, setup.prio.ring, 16);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(PrePriority, setup.prio, setup.targets);

  models_benchmark_mode(256, 500);
  pre_start(setup, 1'b0, 1'b0);
  bucket_reset();
  regulator_set(PreVictim, Rv4VictimRate, 4096);
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);

  bell = 0;
  for (int k = 0; k < 2; k++) begin
    longint unsigned latency;
    longint unsigned since;
    bit measured;
    if (k == 0) begin
      pre_wait_victim_raster(200_000, 1'b0);
      wait_cycles(tb_random(1, 200));
    end else begin
      wait_cycles(tb_random(1, 300));
    end
    bell++;
    rv4_slot_note($sformatf("doorbell %0d", bell));
    since = cycle;
    pre_priority_latency(bell, 16, latency, measured, ok);
    if (measured) latencies.push_back(latency);
    if (!ok) break;
    note($sformatf("doorbell %0d: first priority quad after %0d clocks, %0d victim tiles dropped",
                   bell, latency, pre_count(pre_drops, PreVictim, since)));
  end

  // The victim ends unregulated and fast
  regulator_change(PreVictim, 0, 4096);
  models_fast_finish();
  pre_victim_end(setup.victim.ring.ring_head, 1_000_000);
  bucket_check = 1'b0;

  latency_stats(latencies, worst, mean);
  pre_summary(test_name);
  $display("%s: build=%s worst=%0d mean=%0.0f target=%0d doorbells=%0d saves=%0d", test_name,
           (NumLanes == 1) ? "small" : "large", worst, mean, PreLatencyTarget, latencies.size(),
           pre_saves);
  check(latencies.size() == 2,
        $sformatf("only %0d doorbells measured while the victim rendered", latencies.size()));
  check(worst <= PreLatencyTarget, $sformatf("worst preemption latency %0d clocks, target %0d",
                                             worst, PreLatencyTarget));
  check(pre_saves != 0, "no RASTER preemption of the victim ended in a save");
  rv4_check_contexts(setup, one, bell);
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// RESTORES UNDER FREQUENT PRIORITY PASSES
// The victim's one tile of 16 cells, each triangle followed by culled back faces, alone and
// then beside one-tile priority passes rung every 1,000 clocks. The victim's reads take 300
// clocks and the priority context's 50, so a restore needs more than 1,000 clocks of reads and
// the priority tile of the last pass can still hold the other slot at the next doorbell. The
// victim must end within its time alone plus C clocks per block of its triangles
// (Preemption), and must have been saved at least once. With a rate given, the victim is
// regulated to it with REG_BURST 4,096 in both runs, so that each restore starts from the
// save's debt.
localparam int unsigned Rv4VictimRead = 300;
localparam int unsigned Rv4BellPeriod = 1000;
localparam logic [31:0] Rv4RestoreRate = 32'h0800;  // 8 bytes per clock

task automatic review4_restore_starve(input logic [31:0] rate, output bit passed);
  pre_setup_t setup;
  chr_ref_pkg::image_t expected_victim;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_ref_pkg::ref_result_t one;
  render_target_t victim_targets[$];
  rstate_t state;
  longint unsigned blocks;
  longint unsigned alone;
  longint unsigned shared;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned bound;
  int unsigned bells;
  int unsigned skipped;
  int unsigned restore_drops;
  bit ok;

  pass = chr_scene_pkg::pass_default(32, 16);
  pass.seed = test_seed;
  state = chr_scene_pkg::state_depth(32'h0, CMP_LEQUAL, 1'b1);
  state.shader.program_id = ProgBary;
  state.shader.constant = 32'hFF00_0000;
  state.cull = CULL_BACK;
  pass.states.push_back(state);
  pre_cells(pass, 8, 24'h40_0000, 0, PreBackFaces);
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  blocks = pre_blocks(setup.victim.scene.passes[0]);
  passes.delete();
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.seed = test_seed + 1;
  pass.depth_store = 1'b0;
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF40_8020));
  chr_scene_pkg::add_rect(pass, 2, 3, 27, 30, 24'h10_0000, 0);
  passes.push_back(pass);
  pre_build(PrePriority, passes, 8, setup.image, setup.expected, setup.prio);
  pre_repeat_ring(setup.image, setup.prio.ring, 256);
  pre_repeat_ring(setup.expected, setup.prio.ring, 256);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  expected_victim = setup.expected;
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, victim_targets);
  setup.targets = victim_targets;
  reg_targets(PrePriority, setup.prio, setup.targets);
  set_budget(400_000);

  // Alone
  models_benchmark_mode(50, 50);
  u_mem.set_id_latency(PreVictim, Rv4VictimRead, Rv4VictimRead);
  pre_start(setup, 1'b0, 1'b1);
  if (rate != 0) begin
    bucket_reset();
    regulator_set(PreVictim, rate, 4096);
  end
  start = cycle;
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);
  pass_done_wait(PreVictim, 1, 200_000, finish, ok);
  alone = finish - start;
  render_texel_check = 1'b0;
  reg_check_context(PreVictim, setup.victim.ring, setup.victim.result);
  pre_compare(expected_victim, victim_targets, {test_name, " alone"});

  // Beside the priority context
  hw_reset(tb_random(3, 20));
  pass_done_reset();
  u_mem.clear_log();
  u_shader.clear_stats();
  models_benchmark_mode(50, 50);
  u_mem.set_id_latency(PreVictim, Rv4VictimRead, Rv4VictimRead);
  pre_start(setup, 1'b0, 1'b0);
  if (rate != 0) begin
    bucket_reset();
    regulator_set(PreVictim, rate, 4096);
  end
  bound = alone + PreBlockCost * blocks;
  set_budget(cycle - test_start_cycle + bound + 100_000);
  start = cycle;
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);
  bells = 0;
  skipped = 0;
  while (pass_done_count[PreVictim] == 0 && cycle - start < bound + 10_000) begin
    if (cycle >= start + Rv4BellPeriod * (bells + skipped + 1)) begin
      logic [31:0] tail;
      // Software must not let RING_HEAD overtake RING_TAIL
      read_reg(ctx_reg(PrePriority, RING_TAIL), tail);
      if ((bells - tail[15:0]) % 256 < 250) begin
        bells++;
        ring_doorbell(PrePriority, bells % 256);
      end else begin
        skipped++;
      end
    end
    @(posedge clk);
  end
  shared = (pass_done_count[PreVictim] != 0) ? pass_done_cycle[PreVictim] - start : cycle - start;
  if (pass_done_count[PreVictim] != 0) clear_irq(PreVictim, 2'b01);
  if (rate != 0) regulator_change(PreVictim, 0, 4096);
  bucket_check = 1'b0;
  models_fast_finish();
  u_mem.clear_latency_overrides();
  wait_ring_tail(PrePriority, bells % 256, 400_000, ok);
  if (pass_done_count[PreVictim] == 0) begin
    pass_done_wait(PreVictim, 1, 100_000, finish, ok);
  end
  wait_cycles(200);
  pre_watch = 1'b0;

  restore_drops = 0;
  foreach (pre_drops[d]) if (int'(pre_drops[d].ctx) == PreVictim && pre_drops[d].restore) restore_drops++;
  pre_summary(test_name);
  $display("%s: build=%s alone=%0d shared=%0d blocks=%0d bound=%0d bells=%0d skipped=%0d victim drops=%0d of restores=%0d",
           test_name, (NumLanes == 1) ? "small" : "large", alone, shared, blocks, bound, bells,
           skipped, pre_count(pre_drops, PreVictim, 0), restore_drops);
  check(pre_saves != 0, "the victim was never saved, so no restore was exposed to the doorbells");
  check(shared <= bound, $sformatf("the victim's pass took %0d clocks beside the priority context, the bound is %0d",
                                   shared, bound));
  pre_common_checks();
  reg_check_context(PreVictim, setup.victim.ring, setup.victim.result);
  setup.prio.ring.ring_head = bells % 256;
  setup.prio.result = pre_repeat_result(one, bells);
  setup.prio.result.irq_status = (bells != 0) ? 2'b01 : 2'b00;
  render_check_context(PrePriority, setup.prio.ring, setup.prio.result, 1'b0);
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// TAKE-BACK OF A WAITING NEXT TILE
// A victim tile in RASTER whose PRIM_END has been sent, with its context's next tile waiting
// at tile fetch for the same slot, has a next tile and must not be stopped (Preemption). The
// next tile can be taken back only once the slot is in DRAIN or STORE, as for a move, because
// the pulse also reaches the rasterizer. A pulse for such a slot is marked, and the slot's
// following raster_done must not report a cut unless another pulse for the slot came between
// them.
bit          rv4_cut_watch;
bit          rv4_armed [NumSlots];
int unsigned rv4_takebacks_seen;
int unsigned rv4_wrong_cuts;
int unsigned rv4_kept;

task automatic rv4_cut_watch_start();
  for (int s = 0; s < NumSlots; s++) rv4_armed[s] = 1'b0;
  rv4_takebacks_seen = 0;
  rv4_wrong_cuts = 0;
  rv4_kept = 0;
  rv4_cut_watch = 1'b1;
endtask

function automatic bit rv4_takeback_ready(input int unsigned slot);
  return slot_state_e'(u_dut.u_ctx_sched.slot_state_o[slot]) == SLOT_RASTER &&
         int'(u_dut.u_ctx_sched.slot_job_o[slot].pass.ctx) == PreVictim && pre_end_sent[slot] &&
         pre_waiting_valid[slot] && int'(pre_waiting[slot].pass.ctx) == PreVictim;
endfunction

always @(posedge clk) begin
  if (rst_n && rv4_cut_watch) begin
    if (u_dut.u_ctx_sched.raster_done_i) begin
      int unsigned slot;
      slot = int'(u_dut.u_ctx_sched.raster_done_slot_i);
      if (rv4_armed[slot]) begin
        if (u_dut.u_ctx_sched.raster_done_cut_i) begin
          rv4_wrong_cuts++;
          note($sformatf("slot %0d: the victim's tile %0d was cut after its next tile was taken back",
                         slot, u_dut.u_ctx_sched.slot_job_o[slot].index));
        end else begin
          rv4_kept++;
        end
        rv4_armed[slot] = 1'b0;
      end
    end
    if (u_dut.u_ctx_sched.preempt_valid_o) begin
      int unsigned slot;
      slot = int'(u_dut.u_ctx_sched.preempt_slot_o);
      // A later pulse for the slot may stop the tile by right, so the mark is dropped
      if (rv4_takeback_ready(slot) && !rv4_armed[slot]) begin
        rv4_armed[slot] = 1'b1;
        rv4_takebacks_seen++;
      end else begin
        rv4_armed[slot] = 1'b0;
      end
    end
  end
end

// The victim draws 320 random triangles over eight tiles at 500 clocks of shader latency, so
// that its tiles stay in RASTER after their PRIM_END. Each priority doorbell is rung in the
// clock in which a victim slot meets the case, or after 20,000 clocks without it.
localparam int unsigned Rv4TakebackBells = 8;

task automatic review4_takeback_cut(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::random_options_t options;
  chr_ref_pkg::ref_result_t one;
  int unsigned bell;
  bit ok;
  bit done;

  set_budget(1_500_000);
  options = chr_scene_pkg::random_options_default();
  options.triangles = 320;
  options.use_textures = 1'b0;
  options.use_depth_programs = 1'b0;
  pass = chr_scene_pkg::random_pass(test_seed, 128, 64, options);
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  passes.delete();
  passes.push_back(pre_priority_pass(test_seed + 800, 1, 1'b0));
  pre_build(PrePriority, passes, 4, setup.image, setup.expected, setup.prio);
  pre_repeat_ring(setup.image, setup.prio.ring, 16);
  pre_repeat_ring(setup.expected, setup.prio.ring, 16);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(PrePriority, setup.prio, setup.targets);

  models_benchmark_mode(100, 500);
  pre_start(setup, 1'b1, 1'b0);
  rv4_cut_watch_start();

  bell = 0;
  for (int k = 0; k < Rv4TakebackBells; k++) begin
    longint unsigned start;
    longint unsigned latency;
    bit measured;
    bit found;
    pre_victim_done(setup.victim.ring, done);
    if (done) break;
    start = cycle;
    found = 1'b0;
    while (!found && cycle - start < 20_000 && !irq[PreVictim]) begin
      @(posedge clk);
      for (int s = 0; s < NumSlots; s++) if (rv4_takeback_ready(s)) found = 1'b1;
    end
    if (irq[PreVictim]) break;
    bell++;
    pre_priority_latency(bell, 16, latency, measured, ok);
    if (!ok) break;
  end
  models_fast_finish();
  pre_victim_end(setup.victim.ring.ring_head, 1_000_000);
  rv4_cut_watch = 1'b0;

  pre_summary(test_name);
  pre_late_note();
  note($sformatf("%0d doorbells, %0d pulses on a slot in RASTER whose tile had sent its PRIM_END and had its next tile waiting, %0d of those tiles cut, %0d kept",
                 bell, rv4_takebacks_seen, rv4_wrong_cuts, rv4_kept));
  check(pre_next_chances != 0,
        "no preemption came while a victim tile in RASTER after its PRIM_END had its next tile waiting");
  check(rv4_wrong_cuts == 0,
        $sformatf("%0d victim tiles with a next tile were stopped after their PRIM_END", rv4_wrong_cuts));
  pre_late_checks();
  rv4_check_contexts(setup, one, bell);
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// TEXTURE DRAIN
// The victim covers four tiles with trilinear texturing at 16 texels across and 1 down a
// pixel, so that each quad takes the build's MaxAniso probes on two levels, at 256 clocks of
// memory latency and 500 of shader latency. Priority doorbells are rung soon after a victim
// tile enters RASTER, and every priority pass must offer its first quad within the preemption
// target.
localparam int unsigned Rv4TextureBells = 4;

task automatic review4_texture_drain(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  chr_ref_pkg::ref_result_t one;
  longint unsigned latencies[$];
  longint unsigned worst;
  real mean;
  int unsigned bell;
  bit ok;
  bit done;

  set_budget(1_500_000);
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.seed = test_seed;
  texture = chr_scene_pkg::texture_default(128, 128);
  texture.levels = 0;
  texture.mip_mode = MIP_LINEAR;
  texture.max_aniso = 16;
  texture.seed = test_seed + 1;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 3, 7, 8, 1'b0, 1'b0, 1'b0)));
  chr_scene_pkg::add_rect(pass, 0, 0, 64, 64, 1, 0);
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  passes.delete();
  passes.push_back(pre_priority_pass(test_seed + 900, 1, 1'b0));
  pre_build(PrePriority, passes, 4, setup.image, setup.expected, setup.prio);
  pre_repeat_ring(setup.image, setup.prio.ring, 16);
  pre_repeat_ring(setup.expected, setup.prio.ring, 16);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(PrePriority, setup.prio, setup.targets);

  models_benchmark_mode(256, 500);
  pre_start(setup, 1'b1, 1'b1);

  bell = 0;
  for (int k = 0; k < Rv4TextureBells; k++) begin
    longint unsigned latency;
    bit measured;
    pre_victim_done(setup.victim.ring, done);
    if (done) break;
    pre_wait_victim_raster(200_000, 1'b1);
    if (irq[PreVictim]) break;
    wait_cycles(tb_random(200, 1200));
    bell++;
    rv4_slot_note($sformatf("doorbell %0d", bell));
    pre_priority_latency(bell, 16, latency, measured, ok);
    if (measured) latencies.push_back(latency);
    if (!ok) break;
    note($sformatf("doorbell %0d: first priority quad after %0d clocks", bell, latency));
  end
  models_fast_finish();
  pre_victim_end(setup.victim.ring.ring_head, 1_000_000);

  latency_stats(latencies, worst, mean);
  pre_summary(test_name);
  $display("%s: build=%s worst=%0d mean=%0.0f target=%0d doorbells=%0d saves=%0d", test_name,
           (NumLanes == 1) ? "small" : "large", worst, mean, PreLatencyTarget, latencies.size(),
           pre_saves);
  check(latencies.size() >= 2, $sformatf("only %0d doorbells measured while the victim rendered",
                                         latencies.size()));
  check(pre_raster_preempts(PreVictim) != 0, "no victim tile was stopped in RASTER");
  check(worst <= PreLatencyTarget, $sformatf("worst preemption latency %0d clocks, target %0d",
                                             worst, PreLatencyTarget));
  rv4_check_contexts(setup, one, bell);
  reg_texel_report();
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// DROP OF A CRAWLING TILE
// The victim loads both planes of eight tiles and is regulated to 1/256 byte per clock from
// its first load read on, so that its tiles' load and stream reads wait for tokens. Once it
// holds both slots with unprotected tiles in PREPARE, a priority doorbell drops them. The
// priority pass must offer its first quad within the preemption target. A wait beyond four times the
// target is ended by lifting the victim's regulator, so that the run stays short.
task automatic review4_drop_crawl(output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_ref_pkg::ref_result_t one;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned latency;
  int index;
  bit measured;
  bit ok;

  set_budget(600_000);
  pass = chr_scene_pkg::pass_default(128, 64);
  pass.seed = test_seed;
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pre_cells(pass, 8, 24'h40_0000, 0);
  passes.push_back(pass);
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  passes.delete();
  passes.push_back(pre_priority_pass(test_seed + 1000, 1, 1'b0));
  pre_build(PrePriority, passes, 2, setup.image, setup.expected, setup.prio);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  one = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  setup.prio.result = one;
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(PrePriority, setup.prio, setup.targets);

  models_benchmark_mode(256, 500);
  pre_start(setup, 1'b0, 1'b0);
  shr_watch_start();
  bucket_reset();
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);

  // The victim crawls from its first load read on
  start = cycle;
  while (shr_accepts[RdTileBuf][PreVictim].size() == 0 && cycle - start < 50_000) @(posedge clk);
  check(shr_accepts[RdTileBuf][PreVictim].size() != 0, "the victim issued no load read");
  regulator_set(PreVictim, ShrCrawlRate, 64);

  // Both slots in PREPARE with the victim's first grants
  start = cycle;
  while (!(slot_state_e'(u_dut.u_ctx_sched.slot_state_o[0]) == SLOT_PREPARE &&
           slot_state_e'(u_dut.u_ctx_sched.slot_state_o[1]) == SLOT_PREPARE) &&
         cycle - start < 50_000) begin
    @(posedge clk);
  end
  wait_cycles(500);
  rv4_slot_note("doorbell 1");
  check(pre_count(pre_drops, PreVictim, 0) == 0 && pre_saves == 0,
        "the victim was preempted before the doorbell");

  bell_ring(PrePriority, 1, index);
  ok = index >= 0;
  bell_latency(index, 4 * PreLatencyTarget, latency, measured);
  note($sformatf("doorbell 1: %s %0d clocks, %0d victim tiles dropped",
                 measured ? "first priority quad after" : "no priority quad after",
                 latency, pre_count(pre_drops, PreVictim, 0)));
  $display("%s: build=%s worst=%s%0d target=%0d doorbells=1", test_name,
           (NumLanes == 1) ? "small" : "large", measured ? "" : "over ", latency, PreLatencyTarget);
  rv4_slot_note("after the wait");
  check(pre_count(pre_drops, PreVictim, 0) != 0, "no victim tile was dropped");
  check(measured && latency <= PreLatencyTarget,
        $sformatf("preemption latency %0s%0d clocks, target %0d", measured ? "" : "over ",
                  latency, PreLatencyTarget));

  // Everything unregulated to the end
  regulator_change(PreVictim, 0, 64);
  bucket_check = 1'b0;
  shr_watch = 1'b0;
  if (ok) pass_done_wait(PrePriority, 1, 200_000, finish, ok);
  models_fast_finish();
  pre_victim_end(setup.victim.ring.ring_head, 400_000);
  pre_summary(test_name);
  pre_common_checks();
  setup.victim.result.irq_status = 2'b01;
  render_check_context(PreVictim, setup.victim.ring, setup.victim.result, 1'b0);
  reg_check_context(PrePriority, setup.prio.ring, setup.prio.result);
  pre_compare(setup.expected, setup.targets, test_name);
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic review4_test_names(output string names[$]);
  names = '{
    "review4_halt_loads",
    "review4_halt_fetch",
    "review4_regulated_store",
    "review4_regulated_protect",
    "review4_restore_starve",
    "review4_restore_rate",
    "review4_takeback_cut",
    "review4_texture_drain",
    "review4_drop_crawl"
  };
endtask

task automatic run_review4_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "review4_halt_loads": rv4_halt_rounds('{RV4_LOAD_FAULT, RV4_LOAD_RESET}, '{2000, 800}, passed);
    "review4_halt_fetch": rv4_halt_rounds('{RV4_FETCH_RESET, RV4_FETCH_RESET, RV4_FETCH_FAULT, RV4_FETCH_FAULT},
                                          '{400, 1500, 400, 1500}, passed);
    "review4_regulated_store": review4_regulated_latency(1'b1, passed);
    "review4_regulated_protect": review4_regulated_latency(1'b0, passed);
    "review4_restore_starve": review4_restore_starve(0, passed);
    "review4_restore_rate": review4_restore_starve(Rv4RestoreRate, passed);
    "review4_takeback_cut": review4_takeback_cut(passed);
    "review4_texture_drain": review4_texture_drain(passed);
    "review4_drop_crawl": review4_drop_crawl(passed);
    default: found = 1'b0;
  endcase
  rv4_watch = 1'b0;
  rv4_cut_watch = 1'b0;
  pre_watch = 1'b0;
  shr_watch = 1'b0;
  bucket_check = 1'b0;
  render_texel_check = 1'b0;
  u_mem.clear_latency_overrides();
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
