/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned NextLayers = 16;
localparam logic [31:0] NextQuota = 32'd64;        // victim's QUAD_QUOTA
localparam int unsigned NextBellLow = 100;         // next tile's stream read to the doorbell
localparam int unsigned NextBellHigh = 1100;
localparam longint unsigned NextTimeout = 200_000;
localparam int unsigned NextBusyLayers = 10;      // more layers of the first priority tile

// SCENES
// One tile of NextLayers layers, each a state record and two triangles over the whole tile,
// each layer nearer than the one before.
function automatic chr_scene_pkg::scene_pass_t next_heavy_pass();
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.seed = test_seed;
  pass.states.push_back(chr_scene_pkg::state_default(32'hFFFF_FFFF));
  for (int layer = 0; layer < int'(NextLayers); layer++) begin
    if (tb_random(0, 1) == 0) begin
      state = chr_scene_pkg::state_depth(32'h0, CMP_LEQUAL, 1'b1);
      state.shader.program_id = ProgBary;
      state.shader.constant = 32'hFF00_0000 + layer;
    end else begin
      state = chr_scene_pkg::state_depth(AddOne + layer, CMP_ALWAYS, 1'b1);
      state.blend.enable = 1'b1;
      state.blend.dst_rgb = BF_ONE;
      state.blend.dst_alpha = BF_ONE;
    end
    pass.states.push_back(state);
    chr_scene_pkg::add_rect(pass, 0, 0, 32, 32, 24'hF0_0000 - 24'h0E_0000 * layer, layer + 1);
  end
  return pass;
endfunction

// Two tiles in a row, each with one small triangle.
function automatic chr_scene_pkg::scene_pass_t next_light_pass();
  chr_scene_pkg::scene_pass_t pass;
  pass = chr_scene_pkg::pass_default(64, 32);
  pass.seed = test_seed + 17;
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF40_8020, CMP_LESS, 1'b1));
  for (int tile = 0; tile < 2; tile++) begin
    int x;
    x = 256 * (32 * tile + 5 + 3 * tile);
    chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(x, 256 * 6, x + 256 * 9, 256 * 7,
                                                              x + 256 * 3, 256 * 15,
                                                              24'h20_0000, 0));
  end
  return pass;
endfunction

// Priority pass number, with layers more full-tile layers after its two triangles, each nearer
// than the one before. Only the first two triangles fall in the pass's PRIM_ID range.
function automatic chr_scene_pkg::scene_pass_t next_priority_pass(input int unsigned number,
                                                                  input int unsigned layers);
  chr_scene_pkg::scene_pass_t pass;
  pass = wait_priority_pass(number);
  for (int layer = 0; layer < int'(layers); layer++) begin
    chr_scene_pkg::add_rect(pass, 0, 0, 32, 32, 24'h2C_0000 - 24'h02_0000 * layer, 0);
  end
  return pass;
endfunction

// Both contexts built and modelled without preemption, with their targets
task automatic next_scenes(inout pre_setup_t setup, input int unsigned bells,
                           input int unsigned first_layers);
  chr_scene_pkg::scene_pass_t passes[$];
  passes.push_back(next_heavy_pass());
  passes.push_back(next_light_pass());
  pre_build(PreVictim, passes, 2, setup.image, setup.expected, setup.victim);
  passes.delete();
  for (int unsigned number = 1; number <= bells; number++) begin
    passes.push_back(next_priority_pass(number, (number == 1) ? first_layers : 0));
  end
  pre_build(WaitPriority, passes, 2, setup.image, setup.expected, setup.prio);
  setup.victim.result = chr_ref_pkg::run_context(setup.expected, setup.victim.ring);
  setup.prio.result = chr_ref_pkg::run_context(setup.expected, setup.prio.ring);
  reg_targets(PreVictim, setup.victim, setup.targets);
  reg_targets(WaitPriority, setup.prio, setup.targets);
  note($sformatf("victim: %0d tiles, %0d triangles drawn; priority: %0d passes",
                 setup.victim.result.tile_count, setup.victim.result.triangles_drawn,
                 setup.prio.result.passes));
endtask

// Victim rung last, once its quota is written.
task automatic next_start(inout pre_setup_t setup, input logic [31:0] save_size);
  int unsigned head;
  head = setup.victim.ring.ring_head;
  setup.victim.ring.ring_head = 0;
  wait_start(setup, save_size);
  setup.victim.ring.ring_head = head;
  write_reg(ctx_reg(PreVictim, QUAD_QUOTA), NextQuota);
  ring_doorbell(PreVictim, head);
endtask

// NEXT TILES
// Victim read bursts on AR, and the victim job that waits as the next tile of a slot whose
// tile of the heavy pass is in RASTER after its PRIM_END. The slot states, jobs and owed tiles
// are those of the preemption monitor.
typedef struct {
  addr_t           addr;
  int unsigned     len;
  longint unsigned cycle;
} next_read_t;

next_read_t next_reads[$];

// The monitor runs in a branch of the test, because a static process would change the
// simulator's random stream and so every test's scene.
task automatic next_read_monitor();
  forever begin
    @(posedge clk);
    if (rst_n && pre_watch && m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == PreVictim) begin
      next_read_t read;
      read.addr = m_axi_araddr;
      read.len = m_axi_arlen;
      read.cycle = cycle;
      next_reads.push_back(read);
    end
  end
endtask

function automatic int next_heavy_slot(input addr_t heavy_table);
  for (int s = 0; s < NumSlots; s++) begin
    if (pre_state_q[s] == SLOT_RASTER && int'(pre_job_q[s].pass.ctx) == PreVictim &&
        pre_job_q[s].pass.tile_table == heavy_table && pre_end_out[s] && pre_waiting_valid[s] &&
        int'(pre_waiting[s].pass.ctx) == PreVictim) begin
      return s;
    end
  end
  return -1;
endfunction

// Whether the job was granted as a tile that its context owed, which protects it
function automatic bit next_guarded(input tile_job_t job);
  foreach (pre_repaid[i]) begin
    if (pre_repaid[i].restore == job.restore &&
        (job.restore || (pre_repaid[i].pass_key == job.pass.tile_table &&
                         pre_repaid[i].index == int'(job.index)))) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Clock of the first victim read of the job's stream at or after from, or 0
function automatic longint unsigned next_stream_read(const ref pre_setup_t setup,
                                                     input tile_job_t job,
                                                     input longint unsigned from);
  addr_t entry;
  addr_t stream;
  int unsigned records;
  entry = job.pass.tile_table + addr_t'(8 * job.index);
  for (int b = 0; b < 4; b++) begin
    stream[8*b+:8] = setup.image[entry + addr_t'(b)];
    records[8*b+:8] = setup.image[entry + addr_t'(4 + b)];
  end
  records = records & 32'hFFFF;
  for (int i = next_reads.size() - 1; i >= 0 && next_reads[i].cycle >= from; i--) begin
    if (pre_touches(next_reads[i].addr, next_reads[i].len, stream, stream + 64 * records - 1)) begin
      return next_reads[i].cycle;
    end
  end
  return 0;
endfunction

// Waits until a tile of the heavy pass, in RASTER after its PRIM_END, has a next tile that is
// protected (guarded set) or not, and that tile's stream has been read. Gives up once the
// heavy pass has ended or after timeout clocks.
task automatic next_wait(const ref pre_setup_t setup, input bit guarded,
                         input longint unsigned timeout, output longint unsigned read_at,
                         output tile_job_t next);
  longint unsigned start;
  longint unsigned granted;
  addr_t heavy_table;
  tile_job_t held;
  bit holding;
  heavy_table = setup.victim.scene.passes[0].tile_table;
  start = cycle;
  read_at = 0;
  holding = 1'b0;
  granted = 0;
  while (read_at == 0 && cycle - start < timeout && pass_done_count[PreVictim] == 0) begin
    int slot;
    @(posedge clk);
    slot = next_heavy_slot(heavy_table);
    if (slot < 0 || next_guarded(pre_waiting[slot]) != guarded) begin
      holding = 1'b0;
      continue;
    end
    if (!holding || !pre_same_job(held, pre_waiting[slot])) granted = cycle;
    held = pre_waiting[slot];
    holding = 1'b1;
    read_at = next_stream_read(setup, held, granted - 2);
  end
  next = held;
endtask

// The scene at the doorbell's answer: the tile of the heavy pass still in RASTER after its
// PRIM_END, with the same next tile waiting.
task automatic next_scene_check(const ref pre_setup_t setup, input int unsigned number,
                                input tile_job_t next, input bit guarded);
  int slot;
  slot = next_heavy_slot(setup.victim.scene.passes[0].tile_table);
  if (slot >= 0 && pre_same_job(pre_waiting[slot], next) && next_guarded(next) == guarded) begin
    note($sformatf("doorbell %0d: victim tile %0d%s in RASTER in slot %0d after its PRIM_END, next tile %0d of pass %08h (%s)",
                   number, pre_job_q[slot].index, pre_job_q[slot].restore ? " (restore)" : "",
                   slot, next.index, next.pass.tile_table, guarded ? "protected" : "not protected"));
  end else begin
    fail($sformatf("doorbell %0d: no victim tile of the heavy pass in RASTER after its PRIM_END with its %s next tile at the answer",
                   number, guarded ? "protected" : "unprotected"));
  end
endtask

// Rings priority pass number a random gap after read_at and checks the scene at the answer.
// Without read_at the doorbell is rung at once, and the scene check fails.
task automatic next_bell(const ref pre_setup_t setup, input int unsigned number,
                         input longint unsigned read_at, input tile_job_t next, input bit guarded,
                         output int index);
  int unsigned gap;
  gap = tb_random(NextBellLow, NextBellHigh);
  while (read_at != 0 && cycle < read_at + gap) @(posedge clk);
  wait_bell(number, index);
  if (index >= 0 && read_at != 0) begin
    note($sformatf("doorbell %0d answered %0d clocks after the next tile's stream read",
                   number, bell_waits[index].answered - read_at));
  end
  next_scene_check(setup, number, next, guarded);
endtask

// TESTS
// Victim context 0 has QUAD_QUOTA 64 and two passes: one tile of NextLayers layers, then two
// tiles of one small triangle each. The priority context rings a one-tile pass once the
// victim's heavy tile has sent its PRIM_END and the second tile of pass 2 waits as its next
// tile, which drops the first tile of pass 2 in PREPARE. With protected_next set, that
// doorbell is the first of two. The second comes once a tile of the heavy pass, after its
// PRIM_END again, has a next tile that its context owed, such as the dropped one. The first
// priority tile then has NextBusyLayers more layers, so that it still holds the other slot
// when the heavy pass's tile has rasterized its first block again, and the owed tile can only
// wait as that tile's next tile.
task automatic preempt_next_run(input bit save, input bit protected_next, output bit passed);
  pre_setup_t setup;
  longint unsigned latencies[$];
  longint unsigned read_at;
  tile_job_t next;
  int indexes[$];
  int unsigned bells;
  int index;

  set_budget(500_000);
  bells = protected_next ? 2 : 1;
  next_scenes(setup, bells, protected_next ? NextBusyLayers : 0);
  next_reads.delete();
  fork
    next_read_monitor();
  join_none
  next_start(setup, save ? PreSaveSize : 32'h0);

  next_wait(setup, 1'b0, NextTimeout, read_at, next);
  check(read_at != 0, "no unprotected next tile of the heavy victim tile after its PRIM_END had its stream read");
  next_bell(setup, 1, read_at, next, 1'b0, index);
  indexes.push_back(index);

  if (protected_next) begin
    next_wait(setup, 1'b1, NextTimeout, read_at, next);
    check(read_at != 0, "after the first doorbell, no tile of the heavy pass in RASTER after its PRIM_END had a protected next tile whose stream was read");
    next_bell(setup, 2, read_at, next, 1'b1, index);
    indexes.push_back(index);
  end

  foreach (indexes[i]) wait_measure(indexes[i], i + 1, latencies);
  wait_finish(setup, save ? setup.victim.result : shr_restart_bounds(setup.victim.result),
              latencies, bells);
  pre_late_note();
  note($sformatf("%0d victim stops after PRIM_END, %0d before, %0d discarding stores, %0d moves",
                 pre_late_stops, pre_early_stops, pre_discards, pre_moves));
  check(pre_double_restarts == 0,
        $sformatf("%0d victim tiles were restarted a second time", pre_double_restarts));
  if (!save) begin
    check(pre_saves == 0 && pre_save_writes.size() == 0, "the victim without a save area saved a tile");
  end
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic preempt_next_test_names(output string names[$]);
  names = '{"preempt_next_open", "preempt_next_saved", "preempt_next_protected"};
endtask

task automatic run_preempt_next_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "preempt_next_open": preempt_next_run(1'b0, 1'b0, passed);
    "preempt_next_saved": preempt_next_run(1'b1, 1'b0, passed);
    "preempt_next_protected": preempt_next_run(1'b1, 1'b1, passed);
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
