// ISOLATION TESTS
// Contexts that wait for tokens or descriptors beside a context that renders, and the
// isolation target: a priority context's pass time beside a thrashing context.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam real IsolationTarget = 0.90;
localparam int unsigned IsolationSoloPasses = 1;
localparam int unsigned IsolationSharedPasses = 2;
localparam int unsigned IsolationRingEntries = 16;

typedef struct {
  int unsigned     ctx;
  longint unsigned accepted;  // first offered on the request port
  longint unsigned latency;
} iso_return_t;

typedef struct {
  longint unsigned issued;
  longint unsigned returned;
} iso_interval_t;

// SLOT AND PORT TRACE
// With +iso_trace, slot events, memory-port requests and bus bursts of every context are
// printed between the clocks +iso_trace_from and +iso_trace_to.
bit              iso_trace;
longint unsigned iso_trace_from;
longint unsigned iso_trace_to;
slot_state_e     iso_trace_state [NumSlots];
logic [NumContexts-1:0] iso_trace_exempt;
logic [NumContexts-1:0] iso_trace_busy;

initial begin
  iso_trace = $test$plusargs("iso_trace");
  iso_trace_from = 0;
  iso_trace_to = 64'hFFFF_FFFF_FFFF_FFFF;
  void'($value$plusargs("iso_trace_from=%d", iso_trace_from));
  void'($value$plusargs("iso_trace_to=%d", iso_trace_to));
  for (int slot = 0; slot < NumSlots; slot++) iso_trace_state[slot] = SLOT_FREE;
  iso_trace_exempt = '0;
  iso_trace_busy = '0;
end

always @(posedge clk) begin
  if (rst_n && iso_trace && cycle >= iso_trace_from && cycle <= iso_trace_to) begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_state_e state;
      tile_job_t job;
      state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[slot]);
      job = u_dut.u_ctx_sched.slot_job_o[slot];
      if (state != iso_trace_state[slot]) begin
        $display("trace %0d: slot %0d %s -> %s, ctx %0d tile %0d restore %0d", cycle, slot,
                 iso_trace_state[slot].name(), state.name(), job.pass.ctx,
                 handover_job_tile(job), job.restore);
      end
      iso_trace_state[slot] = state;
    end
    if (u_dut.u_ctx_sched.fetch_job_valid_o && u_dut.u_ctx_sched.fetch_job_ready_i) begin
      $display("trace %0d: grant slot %0d ctx %0d tile %0d restore %0d", cycle,
               u_dut.u_ctx_sched.fetch_job_o.slot, u_dut.u_ctx_sched.fetch_job_o.pass.ctx,
               handover_job_tile(u_dut.u_ctx_sched.fetch_job_o),
               u_dut.u_ctx_sched.fetch_job_o.restore);
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (u_dut.u_order.quad_valid_i[lane] && u_dut.u_order.quad_ready_o[lane]) begin
        $display("trace %0d: lane %0d quad of slot %0d taken by chr_order", cycle, lane,
                 u_dut.u_order.quad_i[lane].slot);
      end
      if (disp_valid[lane] && disp_ready[lane]) begin
        $display("trace %0d: lane %0d dispatch ctx %0d at (%0d, %0d)", cycle, lane, disp[lane].ctx,
                 disp[lane].x, disp[lane].y);
      end
    end
    if (u_dut.u_ctx_sched.preempt_valid_o) begin
      $display("trace %0d: preempt slot %0d", cycle, u_dut.u_ctx_sched.preempt_slot_o);
    end
    if (u_dut.u_ctx_sched.fetch_done_i) begin
      $display("trace %0d: fetch done slot %0d", cycle, u_dut.u_ctx_sched.fetch_done_slot_i);
    end
    if (u_dut.u_ctx_sched.raster_block_i) begin
      $display("trace %0d: block done slot %0d", cycle, u_dut.u_ctx_sched.raster_block_slot_i);
    end
    if (u_dut.u_tile_fetch.prim_valid_o && u_dut.u_tile_fetch.prim_ready_i) begin
      $display("trace %0d: primitive %s to setup", cycle, u_dut.u_tile_fetch.prim_o.kind.name());
    end
    if (u_dut.u_setup.tri_valid_o && u_dut.u_setup.tri_ready_i) begin
      $display("trace %0d: triangle %s to the rasterizer", cycle, u_dut.u_setup.tri_o.kind.name());
    end
    if (u_dut.u_ctx_sched.raster_done_i) begin
      $display("trace %0d: raster done slot %0d cut %0d", cycle,
               u_dut.u_ctx_sched.raster_done_slot_i, u_dut.u_ctx_sched.raster_done_cut_i);
    end
    if (u_dut.u_ctx_sched.store_valid_o && u_dut.u_ctx_sched.store_ready_i) begin
      $display("trace %0d: store save %0d discard %0d", cycle, u_dut.u_ctx_sched.store_save_o,
               u_dut.u_ctx_sched.store_discard_o);
    end
    if (u_dut.u_ctx_sched.store_sent_i) begin
      $display("trace %0d: store sent slot %0d", cycle, u_dut.u_ctx_sched.store_sent_slot_i);
    end
    if (u_dut.u_ctx_sched.store_acked_i) begin
      $display("trace %0d: store acked ctx %0d", cycle, u_dut.u_ctx_sched.store_acked_ctx_i);
    end
    if (u_dut.u_ctx_sched.ctx_exempt_o != iso_trace_exempt) begin
      $display("trace %0d: ctx_exempt %b", cycle, u_dut.u_ctx_sched.ctx_exempt_o);
    end
    iso_trace_exempt = u_dut.u_ctx_sched.ctx_exempt_o;
    if (u_dut.u_ctx_sched.ctx_busy_i != iso_trace_busy) begin
      $display("trace %0d: ctx_busy %b", cycle, u_dut.u_ctx_sched.ctx_busy_i);
    end
    iso_trace_busy = u_dut.u_ctx_sched.ctx_busy_i;
    for (int client = 0; client < NumRdClients; client++) begin
      if (u_dut.u_mem_port.rd_req_valid_i[client] && u_dut.u_mem_port.rd_req_ready_o[client]) begin
        $display("trace %0d: read request client %0d ctx %0d addr %08h beats %0d exempt %0d",
                 cycle, client, u_dut.u_mem_port.rd_req_i[client].ctx,
                 u_dut.u_mem_port.rd_req_i[client].addr,
                 int'(u_dut.u_mem_port.rd_req_i[client].len) + 1,
                 u_dut.u_mem_port.rd_req_i[client].exempt);
      end
    end
    for (int client = 0; client < NumWrClients; client++) begin
      if (u_dut.u_mem_port.wr_req_valid_i[client] && u_dut.u_mem_port.wr_req_ready_o[client]) begin
        $display("trace %0d: write request client %0d ctx %0d addr %08h beats %0d exempt %0d",
                 cycle, client, u_dut.u_mem_port.wr_req_i[client].ctx,
                 u_dut.u_mem_port.wr_req_i[client].addr,
                 int'(u_dut.u_mem_port.wr_req_i[client].len) + 1,
                 u_dut.u_mem_port.wr_req_i[client].exempt);
      end
    end
    if (m_axi_arvalid && m_axi_arready) begin
      $display("trace %0d: AR id %0d addr %08h beats %0d", cycle, m_axi_arid, m_axi_araddr,
               int'(m_axi_arlen) + 1);
    end
    if (m_axi_awvalid && m_axi_awready) begin
      $display("trace %0d: AW id %0d addr %08h beats %0d", cycle, m_axi_awid, m_axi_awaddr,
               int'(m_axi_awlen) + 1);
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
      $display("trace %0d: R last id %0d", cycle, m_axi_rid);
    end
  end
end

chr_iso_split_mon u_iso_split ();

// TEXTURE LATENCY AND DESCRIPTOR READS
bit              iso_watch;
longint unsigned iso_offer_cycle [NumTexUnits][logic [TexTagWidth-1:0]];
int unsigned     iso_open_ctx [NumTexUnits][logic [TexTagWidth-1:0]];
longint unsigned iso_open_cycle [NumTexUnits][logic [TexTagWidth-1:0]];
iso_return_t     iso_returns[$];
addr_t           iso_desc_first;
addr_t           iso_desc_last;
bit              iso_ar_desc[$];   // reads of ID 0 in issue order: descriptor or not
longint unsigned iso_ar_cycle[$];
iso_interval_t   iso_desc_reads[$];

task automatic iso_watch_start(input addr_t desc_first, input addr_t desc_last);
  for (int unit = 0; unit < NumTexUnits; unit++) begin
    iso_offer_cycle[unit].delete();
    iso_open_ctx[unit].delete();
    iso_open_cycle[unit].delete();
  end
  iso_returns.delete();
  iso_ar_desc.delete();
  iso_ar_cycle.delete();
  iso_desc_reads.delete();
  iso_desc_first = desc_first;
  iso_desc_last = desc_last;
  iso_watch = 1'b1;
endtask

always @(posedge clk) begin
  if (rst_n && iso_watch) begin
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      if (tex_req_valid[unit] && !iso_offer_cycle[unit].exists(tex_req[unit].tag)) begin
        iso_offer_cycle[unit][tex_req[unit].tag] = cycle;
      end
      if (tex_req_take[unit]) begin
        iso_open_ctx[unit][tex_req[unit].tag] = tex_req[unit].ctx;
        iso_open_cycle[unit][tex_req[unit].tag] = iso_offer_cycle[unit][tex_req[unit].tag];
        iso_offer_cycle[unit].delete(tex_req[unit].tag);
      end
      if (tex_rsp_valid[unit] && tex_rsp_ready[unit] &&
          iso_open_cycle[unit].exists(tex_rsp[unit].tag)) begin
        iso_return_t item;
        item.ctx = iso_open_ctx[unit][tex_rsp[unit].tag];
        item.accepted = iso_open_cycle[unit][tex_rsp[unit].tag];
        item.latency = cycle - item.accepted;
        iso_returns.push_back(item);
        iso_open_ctx[unit].delete(tex_rsp[unit].tag);
        iso_open_cycle[unit].delete(tex_rsp[unit].tag);
      end
    end
    if (m_axi_arvalid && m_axi_arready && m_axi_arid == 0) begin
      iso_ar_desc.push_back(m_axi_araddr <= iso_desc_last &&
                            m_axi_araddr + AxiBeatBytes * (m_axi_arlen + 1) > iso_desc_first);
      iso_ar_cycle.push_back(cycle);
    end
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == 0 && iso_ar_desc.size() != 0) begin
      if (iso_ar_desc[0]) begin
        iso_interval_t interval;
        interval.issued = iso_ar_cycle[0];
        interval.returned = cycle;
        iso_desc_reads.push_back(interval);
      end
      void'(iso_ar_desc.pop_front());
      void'(iso_ar_cycle.pop_front());
    end
  end
end

// Latency statistics of a context's texture returns, leaving out its first skip returns.
// With overlap set, only returns in flight during a descriptor read of context 0 count.
task automatic iso_latency(input int unsigned c, input int unsigned skip, input bit overlap,
                           output int unsigned count, output longint unsigned worst,
                           output real mean);
  int unsigned seen;
  real sum;
  count = 0;
  worst = 0;
  seen = 0;
  sum = 0.0;
  foreach (iso_returns[i]) begin
    bit overlaps;
    if (iso_returns[i].ctx != c) continue;
    seen++;
    if (seen <= skip) continue;
    overlaps = !overlap;
    foreach (iso_desc_reads[d]) begin
      if (iso_returns[i].accepted < iso_desc_reads[d].returned &&
          iso_returns[i].accepted + iso_returns[i].latency > iso_desc_reads[d].issued) begin
        overlaps = 1'b1;
      end
    end
    if (!overlaps) continue;
    count++;
    sum += real'(iso_returns[i].latency);
    if (iso_returns[i].latency > worst) worst = iso_returns[i].latency;
  end
  mean = (count == 0) ? 0.0 : sum / real'(count);
endtask

// Writes the command of ring entry 0 into every other entry, so that each doorbell runs the
// same pass again.
function automatic void iso_repeat_ring(ref chr_ref_pkg::image_t image,
                                        input chr_ref_pkg::ref_ctx_t ring);
  for (int unsigned entry = 1; entry < IsolationRingEntries; entry++) begin
    for (int unsigned offset = 0; offset < 64; offset++) begin
      image[ring.ring_base + addr_t'(64 * entry + offset)] = image[ring.ring_base + addr_t'(offset)];
    end
  end
endfunction

// MEMORY PORT
// Context 1 renders alone, then beside context 0 holding a tile slot in DRAIN with its one
// quad kept by the shader model, then beside context 0 storing that tile at 1/16 byte per
// clock with a run of NOPs behind it. Context 0 holds one slot in the last two runs, so they
// differ only in where its requests wait, and context 1 must take about as long in both.
localparam real IsolationPortSlack = 1.10;
localparam longint unsigned IsolationHeld = 64'h7FFF_FFFF_0000_0000;
localparam int unsigned IsolationNops = 10;

bit iso_hold_ctx0;

// The shader model picks up the changed due clocks at its next edge.
always @(negedge clk) begin
  if (rst_n && iso_hold_ctx0) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int i = 0; i < u_shader.jobs[lane].size(); i++) begin
        if (u_shader.jobs[lane][i].quad.ctx == 0) u_shader.jobs[lane][i].due = IsolationHeld;
      end
    end
  end
end

task automatic iso_release_ctx0();
  @(negedge clk);
  iso_hold_ctx0 = 1'b0;
  for (int lane = 0; lane < NumLanes; lane++) begin
    for (int i = 0; i < u_shader.jobs[lane].size(); i++) begin
      if (u_shader.jobs[lane][i].quad.ctx == 0) u_shader.jobs[lane][i].due = u_shader.cycle_q;
    end
  end
endtask

task automatic isolation_mem_port(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::image_t expected_work;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t work;
  reg_ctx_t holder;
  render_target_t work_targets[$];
  longint unsigned times[3];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned held;
  string names[3];
  bit ok;

  set_budget(1_500_000);
  names = '{"alone", "beside a tile held in DRAIN", "beside a tile held by its regulator"};
  passes.push_back(chr_scene_iso_pkg::hit_pass(64, 64, 3, 401));
  reg_build(1, passes, RenderHeapOffset, image, expected, work);
  passes.delete();
  passes.push_back(chr_scene_iso_pkg::held_tile_pass(402));
  reg_build(0, passes, RenderHeapOffset, image, expected, holder);
  holder.ring.ring_head += IsolationNops;
  work.result = chr_ref_pkg::run_context(expected, work.ring);
  expected_work = expected;
  holder.result = chr_ref_pkg::run_context(expected, holder.ring);
  reg_targets(1, work, work_targets);
  reg_targets(0, holder, work_targets);

  for (int run = 0; run < 3; run++) begin
    if (run > 0) regulator_hw_reset();
    else bucket_reset();
    pass_done_reset();
    models_benchmark_mode(100, 100);
    reg_load(image, '{work, holder}, '{1, 0});
    u_mem.clear_log();
    u_shader.clear_stats();

    // Context 0 takes its slot first. Its quad is held until the regulator is set, so that
    // only its store runs at the low rate and its reads do not lengthen the run.
    if (run > 0) begin
      iso_hold_ctx0 = 1'b1;
      reg_program(0, holder.ring, 32'h1, 1'b1);
      held = 0;
      while (held == 0 && cycle < test_start_cycle + 1_000_000) begin
        wait_cycles(20);
        held = (u_shader.dispatched_ctx[0] != 0) ? cycle : 0;
      end
      check(held != 0, "context 0 dispatched no quad");
      if (run == 2) begin
        regulator_change(0, 32'h0010, 64);
        iso_release_ctx0();
        held = 0;
        while (held == 0 && cycle < test_start_cycle + 1_000_000) begin
          wait_cycles(20);
          held = u_mem.first_burst_in(0, 1'b1, 32'h0, 32'hFFFF_FFFF, 0);
        end
        check(held != 0, "context 0 issued no store");
      end
    end

    reg_program(1, work.ring, 32'h1, 1'b0);
    ring_doorbell(1, work.ring.ring_head);
    start = cycle;
    pass_done_wait(1, 1, 400_000, finish, ok);
    times[run] = ok ? finish - start : 400_000;
    reg_check_context(1, work.ring, work.result);
    if (run < 2) reg_compare(expected_work, work_targets, $sformatf("%s %s", test_name, names[run]));
    note($sformatf("ctx 1 pass %s: %0d clocks", names[run], times[run]));
    if (run > 0) begin
      check(pass_done_count[0] == 0, $sformatf("ctx 0 ended while ctx 1 rendered %s", names[run]));
    end

    // Context 0 finishes unregulated
    if (run == 1) iso_release_ctx0();
    if (run == 2) begin
      regulator_change(0, 0, 64);
      pass_done_wait(0, 1, 200_000, finish, ok);
      reg_check_context(0, holder.ring, holder.result);
      reg_compare(expected, work_targets, $sformatf("%s %s", test_name, names[run]));
    end
    reg_texel_report();
  end
  note($sformatf("ctx 1 pass time beside the regulated context is %0.3f of its time beside the held slot, %0.3f of its time alone",
                 real'(times[2]) / real'(times[1]), real'(times[2]) / real'(times[0])));
  check(real'(times[2]) <= IsolationPortSlack * real'(times[1]),
        $sformatf("ctx 1 took %0d clocks beside the regulated context, %0d beside a held slot",
                  times[2], times[1]));
  bucket_report();
  passed = (test_failures == 0);
endtask

// TEXTURE DESCRIPTORS
// Context 0 sends one request on each of 32 cold descriptors, with every read of its ID taking
// 400 clocks. Context 1 samples a texture that stays in the cache. Requests of context 1 in
// flight during a descriptor read of context 0, counted from their offer at the port, must
// not wait for it.
localparam int unsigned IsolationDescriptors = 32;
localparam int unsigned IsolationColdLatency = 400;
localparam int unsigned IsolationWarmReturns = 64;
localparam longint unsigned IsolationLatencySlack = 100;

task automatic isolation_tex_desc(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::image_t expected_hits;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t hits;
  reg_ctx_t misses;
  render_target_t targets[$];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned first_read;
  longint unsigned solo_worst;
  longint unsigned worst;
  longint unsigned shared_worst;
  real solo_mean;
  real mean;
  real shared_mean;
  int unsigned count;
  int unsigned shared_count;
  addr_t desc_first;
  addr_t desc_last;
  bit ok;

  set_budget(1_500_000);
  passes.push_back(chr_scene_iso_pkg::hit_pass(64, 64, 4, 411));
  reg_build(1, passes, RenderHeapOffset, image, expected, hits);
  passes.delete();
  passes.push_back(chr_scene_iso_pkg::desc_miss_pass(128, 64, IsolationDescriptors, 412));
  reg_build(0, passes, RenderHeapOffset, image, expected, misses);
  hits.result = chr_ref_pkg::run_context(expected, hits.ring);
  expected_hits = expected;
  misses.result = chr_ref_pkg::run_context(expected, misses.ring);
  reg_targets(1, hits, targets);
  reg_targets(0, misses, targets);
  desc_first = misses.scene.passes[0].tex_desc_base;
  desc_last = desc_first + 32 * IsolationDescriptors - 1;

  // Context 1 alone
  bucket_reset();
  models_benchmark_mode(20, 100);
  reg_load(image, '{hits}, '{1});
  iso_watch_start(desc_first, desc_last);
  reg_program(1, hits.ring, 32'h1, 1'b0);
  ring_doorbell(1, hits.ring.ring_head);
  start = cycle;
  pass_done_wait(1, 1, 400_000, finish, ok);
  iso_watch = 1'b0;
  iso_latency(1, IsolationWarmReturns, 1'b0, count, solo_worst, solo_mean);
  note($sformatf("ctx 1 alone: pass %0d clocks, %0d warm texture returns, latency mean %0.1f, worst %0d",
                 finish - start, count, solo_mean, solo_worst));
  reg_check_context(1, hits.ring, hits.result);
  reg_texel_report();
  reg_compare(expected_hits, targets, $sformatf("%s ctx 1 alone", test_name));

  // Both, context 0 first with its cold descriptors
  regulator_hw_reset();
  pass_done_reset();
  models_benchmark_mode(20, 100);
  u_mem.set_id_latency(0, IsolationColdLatency, IsolationColdLatency);
  reg_load(image, '{hits, misses}, '{1, 0});
  u_shader.clear_stats();
  iso_watch_start(desc_first, desc_last);
  reg_program(0, misses.ring, 32'h1, 1'b1);
  first_read = 0;
  while (first_read == 0 && cycle < test_start_cycle + 1_000_000) begin
    wait_cycles(10);
    foreach (iso_ar_desc[i]) if (iso_ar_desc[i]) first_read = iso_ar_cycle[i];
    if (iso_desc_reads.size() != 0) first_read = iso_desc_reads[0].issued;
  end
  check(first_read != 0, "ctx 0 read no descriptor");
  reg_program(1, hits.ring, 32'h1, 1'b1);
  start = cycle;
  pass_done_wait(1, 1, 400_000, finish, ok);
  iso_latency(1, IsolationWarmReturns, 1'b0, count, worst, mean);
  iso_latency(1, IsolationWarmReturns, 1'b1, shared_count, shared_worst, shared_mean);
  note($sformatf("ctx 1 beside ctx 0: pass %0d clocks, %0d warm texture returns, latency mean %0.1f, worst %0d; %0d of them during %0d descriptor reads of ctx 0, mean %0.1f, worst %0d",
                 finish - start, count, mean, worst, shared_count, iso_desc_reads.size(),
                 shared_mean, shared_worst));
  pass_done_wait(0, 1, 400_000, finish, ok);
  iso_watch = 1'b0;
  check(iso_desc_reads.size() >= IsolationDescriptors / 2,
        $sformatf("ctx 0 read descriptors %0d times", iso_desc_reads.size()));
  check(shared_count >= 16, $sformatf("only %0d returns of ctx 1 overlapped a descriptor read of ctx 0",
                                      shared_count));
  check(shared_worst <= solo_worst + IsolationLatencySlack,
        $sformatf("a texture return of ctx 1 took %0d clocks during a descriptor read of ctx 0, at most %0d alone",
                  shared_worst, solo_worst));
  reg_check_context(0, misses.ring, misses.result);
  reg_check_context(1, hits.ring, hits.result);
  reg_texel_report();
  reg_compare(expected, targets, $sformatf("%s both", test_name));
  passed = (test_failures == 0);
endtask

// ISOLATION TARGET
// Context 0 is the priority context with weight 3, half the cache ways and half the
// bandwidth, and renders the fill scene in passes rung every two solo pass times. Context 1
// renders a thrashing pass again and again with a quota of 64 quads, 16 miss entries and the
// other half of the bandwidth. Every pass of a context repeats its first ring entry. Texel
// returns are not checked one by one here, to keep the run short, and the images stand for them.
bit          iso_feed;
int unsigned iso_fed;

initial begin : isolation_feeder
  iso_feed = 1'b0;
  iso_fed = 0;
  forever begin
    @(posedge clk);
    if (iso_feed && iso_fed < pass_done_count[1] + 2) begin
      if (pass_done_count[1] != 0 && iso_fed == pass_done_count[1] + 1) clear_irq(1, 2'b01);
      iso_fed++;
      ring_doorbell(1, iso_fed % IsolationRingEntries);
    end
  end
end

task automatic isolation(output bit passed);
  render_setup_t fill;
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t cluster;
  reg_ctx_t thrash;
  render_target_t targets[$];
  longint unsigned period;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned solo_sum;
  longint unsigned shared_sum;
  longint unsigned shared_least;
  longint unsigned shared_most;
  longint unsigned origin;
  longint unsigned latency;
  longint unsigned latencies[$];
  longint unsigned worst;
  real latency_mean;
  int unsigned rate;
  int unsigned index;
  int bell;
  bit measured;
  real solo_mean;
  real shared_mean;
  real ratio;
  bit ok;

  set_budget(4_000_000);
  bucket_reset();
  fill = render_setup_new();
  fill_scene(fill);
  passes.push_back(fill.scenes[0].passes[0]);
  reg_build(0, passes, RenderHeapOffset, image, expected, cluster);
  passes.delete();
  passes.push_back(chr_scene_iso_pkg::thrash_pass(64, 64, 256, 2, 421));
  reg_build(1, passes, RenderHeapOffset, image, expected, thrash);
  iso_repeat_ring(image, cluster.ring);
  iso_repeat_ring(image, thrash.ring);
  iso_repeat_ring(expected, cluster.ring);
  iso_repeat_ring(expected, thrash.ring);
  cluster.result = chr_ref_pkg::run_context(expected, cluster.ring);
  thrash.result = chr_ref_pkg::run_context(expected, thrash.ring);
  reg_targets(0, cluster, targets);
  reg_targets(1, thrash, targets);

  models_benchmark_mode(256, 100);
  reg_load(image, '{cluster, thrash}, '{0, 1});
  render_texel_check = 1'b0;
  rate = 128 * AxiBeatBytes;
  regulator_set(0, rate, 8192);
  regulator_set(1, rate, 8192);
  render_write_list('{ctx_reg(0, WEIGHT), ctx_reg(0, PRIO_BURST), ctx_reg(0, TEX_WAYS),
                      ctx_reg(1, WEIGHT), ctx_reg(1, QUAD_QUOTA), ctx_reg(1, MISS_SHARE),
                      ctx_reg(1, TEX_WAYS)},
                    '{32'd3, 32'd16384, 32'h0F, 32'd1, 32'd64, 32'd16, 32'hF0});
  reg_program(0, cluster.ring, 32'h3, 1'b0);
  reg_program(1, thrash.ring, 32'h1, 1'b0);

  // Solo passes: the first sets the period
  solo_sum = 0;
  index = 0;
  for (int k = 0; k < IsolationSoloPasses; k++) begin
    if (k > 0) while (cycle < origin + period * k) @(posedge clk);
    else origin = cycle;
    index++;
    bell_ring(0, index % IsolationRingEntries, bell);
    u_iso_split.iso_split_start(k == 0);
    start = cycle;
    pass_done_wait(0, index, 1_000_000, finish, ok);
    u_iso_split.iso_split_stop(1'b1);
    if (k == 0) period = 2 * (finish - start);
    solo_sum += finish - start;
    bell_latency(bell, 0, latency, measured);
    note($sformatf("solo pass %0d: %0d clocks, first quad %0d clocks after the doorbell", k,
                   finish - start, latency));
  end

  // Context 1 runs from here on, and context 0 keeps its period
  iso_fed = 0;
  iso_feed = 1'b1;
  wait_cycles(8000);
  shared_sum = 0;
  shared_least = 64'hFFFF_FFFF_FFFF_FFFF;
  shared_most = 0;
  origin = cycle;
  for (int k = 0; k < IsolationSharedPasses; k++) begin
    while (cycle < origin + period * k) @(posedge clk);
    index++;
    bell_ring(0, index % IsolationRingEntries, bell);
    u_iso_split.iso_split_start(1'b0);
    start = cycle;
    pass_done_wait(0, index, 1_000_000, finish, ok);
    u_iso_split.iso_split_stop(1'b0);
    shared_sum += finish - start;
    if (finish - start < shared_least) shared_least = finish - start;
    if (finish - start > shared_most) shared_most = finish - start;
    bell_latency(bell, 0, latency, measured);
    if (measured) latencies.push_back(latency);
    note($sformatf("shared pass %0d: %0d clocks, first quad %0d clocks after the doorbell, ctx 1 has ended %0d passes",
                   k, finish - start, latency, pass_done_count[1]));
  end
  // The last passes of context 1 may end within one clear of DONE, so RING_TAIL counts them
  iso_feed = 1'b0;
  wait_cycles(20);
  wait_ring_tail(1, iso_fed % IsolationRingEntries, 1_000_000, ok);
  check(iso_fed >= 3, $sformatf("ctx 1 was rung for %0d passes only", iso_fed));

  solo_mean = real'(solo_sum) / real'(IsolationSoloPasses);
  shared_mean = real'(shared_sum) / real'(IsolationSharedPasses);
  ratio = solo_mean / shared_mean;
  latency_stats(latencies, worst, latency_mean);
  $display("isolation: build=%s solo_mean=%0.0f shared_mean=%0.0f ratio=%0.3f target=%0.2f",
           (NumLanes == 1) ? "small" : "large", solo_mean, shared_mean, ratio, IsolationTarget);
  $display("isolation: build=%s preemption latency worst=%0d mean=%0.0f target=%0d doorbells=%0d",
           (NumLanes == 1) ? "small" : "large", worst, latency_mean, PreLatencyTarget,
           latencies.size());
  check(latencies.size() == IsolationSharedPasses,
        $sformatf("%0d of %0d shared passes offered a quad after their doorbell", latencies.size(),
                  IsolationSharedPasses));
  note($sformatf("shared passes from %0d to %0d clocks, a spread of %0.1f%% of their mean",
                 shared_least, shared_most,
                 100.0 * real'(shared_most - shared_least) / shared_mean));
  check(ratio >= IsolationTarget, $sformatf("isolation ratio %0.3f is below %0.2f", ratio,
                                            IsolationTarget));

  // Counters and images of the last passes
  render_expect_list('{ctx_reg(0, FAULT_CAUSE), ctx_reg(1, FAULT_CAUSE), ctx_reg(0, TILE_COUNT),
                       ctx_reg(1, TILE_COUNT), ctx_reg(0, RING_TAIL), ctx_reg(1, RING_TAIL)},
                     '{32'h0, 32'h0, 32'(index * cluster.result.tile_count),
                       32'(iso_fed * thrash.result.tile_count), 32'(index % IsolationRingEntries),
                       32'(iso_fed % IsolationRingEntries)},
                     '{32'hF, 32'hF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF, 32'hFFFF});
  reg_compare(expected, targets, test_name);
  bucket_report();
  passed = (test_failures == 0);
endtask

// REGULATED DRAIN
// The victim (context 0) runs at 4 bytes per clock with a 256-byte bucket and a quota of 64
// quads. Tile 1 of its pass holds layers of 8x8 cells that sample a 256x256 RGBA8 texture
// (256 KiB) at 4 texels per pixel, one 64-byte line per pixel, so that its misses far outrun
// the regulator. The priority doorbell is rung while tile 1 is fed and has texture requests
// open. Its drain reads and its save must not wait for tokens, and the tokens they used must
// be repaid before the victim issues again.
localparam int unsigned DrainVictim = 0;
localparam int unsigned DrainPriority = 1;
localparam int unsigned DrainRate = 32'h0400;   // 4 bytes per clock
localparam int unsigned DrainBucket = 256;
localparam int unsigned DrainQuota = 64;
localparam int unsigned DrainLayers = 6;
localparam int unsigned DrainTextureSize = 256;
localparam int unsigned DrainLineBytes = 64;
localparam int unsigned DrainReadMax = 300;      // memory read latency, clocks
localparam int unsigned DrainShaderMax = 200;
localparam int unsigned DrainMissEntries = 64;   // outstanding misses per texture unit
localparam longint unsigned DrainPortWait = 256; // port acceptance to AR while exempt
localparam longint unsigned DrainMargin = 500;

// Bound from the stop to the last data beat of the save, from the drain's own work: the
// texture lines it read and the quads it drained. Quads of blocks that the rasterizer
// finished before the stop drain as well, so their number is taken from the run. The lines
// are served in rounds of the texture units' outstanding misses, each round taking the
// longest read latency and its beats, and the quads enter in rounds of the quota, each
// waiting at most the longest shader latency. Then the previous tile's color store may still
// be queued ahead of the save at the write client, and the save's 33,024 bytes follow at one
// beat per clock. DrainMargin covers the pipelines between these steps. At the regulated rate
// the save alone would take 8,256 clocks, and every drain line 16 more.
function automatic longint unsigned drain_bound(input longint unsigned lines,
                                                input longint unsigned quads);
  longint unsigned line_rounds;
  longint unsigned quad_rounds;
  longint unsigned line_beats;
  line_beats = DrainLineBytes / AxiBeatBytes;
  line_rounds = (lines + DrainMissEntries * NumTexUnits - 1) / (DrainMissEntries * NumTexUnits);
  quad_rounds = (quads + DrainQuota - 1) / DrainQuota;
  return line_rounds * (DrainReadMax + DrainMissEntries * NumTexUnits * line_beats) +
         quad_rounds * DrainShaderMax + TilePixels * TilePixels * 4 / AxiBeatBytes +
         SaveAreaBytes / AxiBeatBytes + DrainMargin;
endfunction

typedef struct {
  addr_t           addr;
  int unsigned     client;
  longint unsigned accepted;
} drain_request_t;

bit                  drain_watch;
addr_t               drain_save_base;
slot_state_e         drain_state_q [NumSlots];
longint unsigned     drain_enter [NumSlots];    // clock the slot last entered RASTER
int unsigned         drain_tex_open;            // victim texture requests at the top ports
int unsigned         drain_tex_owner [NumTexUnits][logic [TexTagWidth-1:0]];
longint unsigned     drain_stop;                // first stop of a victim tile in RASTER
int unsigned         drain_stop_slot;
int unsigned         drain_stop_tile;
int unsigned         drain_stop_open;           // victim texture requests open at the stop
string               drain_other;               // the other slot at the doorbell
longint unsigned     drain_cut;
longint unsigned     drain_rise;                // ctx_exempt of the victim
longint unsigned     drain_fall;
bit                  drain_exempt_q;
longint unsigned     drain_aw_beats;
longint unsigned     drain_w_beats;
longint unsigned     drain_save_ends[$];        // AW beat count that ends a save burst
longint unsigned     drain_save_bytes;          // announced on AW
longint unsigned     drain_save_last;           // clock the first whole save landed
drain_request_t      drain_pending [addr_t][$]; // victim reads accepted by the port, not yet on AR
longint unsigned     drain_checked;             // reads whose wait overlapped the exempt window
longint unsigned     drain_worst_wait;
addr_t               drain_worst_addr;
longint unsigned     drain_line_reads;          // texture line reads of the victim while exempt
longint unsigned     drain_bursts_after;        // first victim burst after the save
int unsigned         drain_quads_after;         // victim quads dispatched from the stop to the cut
int unsigned         drain_requests_after;      // victim texture requests from the stop on
int unsigned         drain_prims_after;         // primitives from tile fetch, stop to PRIM_END
int unsigned         drain_tris_after;          // triangles from setup, stop to PRIM_END
int unsigned         drain_blocks_after;        // 8x8 blocks finished, stop to cut
int unsigned         drain_accepted_after;      // quads of the tile taken by chr_order, stop to cut
longint unsigned     drain_fetch_end;           // PRIM_END of the stopped tile sent

task automatic drain_watch_start(input addr_t save_base);
  for (int slot = 0; slot < NumSlots; slot++) begin
    drain_state_q[slot] = SLOT_FREE;
    drain_enter[slot] = 0;
  end
  drain_tex_open = 0;
  for (int unit = 0; unit < NumTexUnits; unit++) drain_tex_owner[unit].delete();
  drain_save_base = save_base;
  drain_stop = 0;
  drain_stop_slot = 0;
  drain_stop_tile = 0;
  drain_stop_open = 0;
  drain_other = "";
  drain_cut = 0;
  drain_rise = 0;
  drain_fall = 0;
  drain_exempt_q = 1'b0;
  drain_aw_beats = 0;
  drain_w_beats = 0;
  drain_save_ends.delete();
  drain_save_bytes = 0;
  drain_save_last = 0;
  drain_pending.delete();
  drain_checked = 0;
  drain_worst_wait = 0;
  drain_worst_addr = '0;
  drain_line_reads = 0;
  drain_bursts_after = 0;
  drain_quads_after = 0;
  drain_requests_after = 0;
  drain_prims_after = 0;
  drain_tris_after = 0;
  drain_blocks_after = 0;
  drain_accepted_after = 0;
  drain_fetch_end = 0;
  drain_watch = 1'b1;
endtask

function automatic bit drain_in_save(input addr_t addr);
  return addr >= drain_save_base && addr < drain_save_base + SaveAreaBytes;
endfunction

// Wait at the port of a read accepted at clock accepted and issued at clock issued, counted
// from the start of the exempt window when it was accepted before it.
function automatic void drain_wait(input drain_request_t request, input longint unsigned issued);
  longint unsigned from;
  if (drain_rise == 0 || request.accepted > ((drain_fall == 0) ? cycle : drain_fall) ||
      issued < drain_rise) begin
    return;
  end
  from = (request.accepted > drain_rise) ? request.accepted : drain_rise;
  drain_checked++;
  if (issued - from > drain_worst_wait) begin
    drain_worst_wait = issued - from;
    drain_worst_addr = request.addr;
  end
endfunction

always @(posedge clk) begin
  if (rst_n && drain_watch) begin
    // Slots and the stop
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_state_e state;
      state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[slot]);
      if (state == SLOT_RASTER && drain_state_q[slot] != SLOT_RASTER) drain_enter[slot] = cycle;
      drain_state_q[slot] = state;
    end
    if (u_dut.u_ctx_sched.preempt_valid_o && drain_stop == 0) begin
      int unsigned slot;
      tile_job_t job;
      slot = u_dut.u_ctx_sched.preempt_slot_o;
      job = u_dut.u_ctx_sched.slot_job_o[slot];
      if (int'(job.pass.ctx) == DrainVictim && drain_state_q[slot] == SLOT_RASTER) begin
        drain_stop = cycle;
        drain_stop_slot = slot;
        drain_stop_tile = handover_job_tile(job);
        drain_stop_open = drain_tex_open;
      end
    end
    if (drain_stop != 0 && drain_cut == 0 && u_dut.u_ctx_sched.raster_done_i &&
        u_dut.u_ctx_sched.raster_done_cut_i &&
        int'(u_dut.u_ctx_sched.raster_done_slot_i) == drain_stop_slot) begin
      drain_cut = cycle;
    end
    if (u_dut.u_ctx_sched.ctx_exempt_o[DrainVictim] && !drain_exempt_q && drain_rise == 0) begin
      drain_rise = cycle;
    end
    if (!u_dut.u_ctx_sched.ctx_exempt_o[DrainVictim] && drain_exempt_q && drain_fall == 0) begin
      drain_fall = cycle;
    end
    drain_exempt_q = u_dut.u_ctx_sched.ctx_exempt_o[DrainVictim];

    // Victim texture requests in flight at the top ports
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      if (tex_rsp_valid[unit] && tex_rsp_ready[unit] && drain_tex_owner[unit].exists(tex_rsp[unit].tag)) begin
        drain_tex_open--;
        drain_tex_owner[unit].delete(tex_rsp[unit].tag);
      end
      if (tex_req_take[unit] && int'(tex_req[unit].ctx) == DrainVictim) begin
        if (drain_stop != 0 && drain_fall == 0) drain_requests_after++;
        drain_tex_open++;
        drain_tex_owner[unit][tex_req[unit].tag] = 1;
      end
    end

    for (int lane = 0; lane < NumLanes; lane++) begin
      if (disp_valid[lane] && disp_ready[lane] && int'(disp[lane].ctx) == DrainVictim &&
          drain_stop != 0 && drain_cut == 0) begin
        drain_quads_after++;
      end
    end

    if (drain_stop != 0 && drain_fetch_end == 0) begin
      if (u_dut.u_tile_fetch.prim_valid_o && u_dut.u_tile_fetch.prim_ready_i &&
          u_dut.u_tile_fetch.prim_o.kind != PRIM_END) begin
        drain_prims_after++;
      end
      if (u_dut.u_setup.tri_valid_o && u_dut.u_setup.tri_ready_i &&
          u_dut.u_setup.tri_o.kind != PRIM_END) begin
        drain_tris_after++;
      end
      if (u_dut.u_ctx_sched.fetch_done_i &&
          int'(u_dut.u_ctx_sched.fetch_done_slot_i) == drain_stop_slot) begin
        drain_fetch_end = cycle;
      end
    end
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (drain_stop != 0 && drain_cut == 0 && u_dut.u_order.quad_valid_i[lane] &&
          u_dut.u_order.quad_ready_o[lane] &&
          int'(u_dut.u_order.quad_i[lane].slot) == drain_stop_slot) begin
        drain_accepted_after++;
      end
    end
    if (drain_stop != 0 && drain_cut == 0 && u_dut.u_ctx_sched.raster_block_i &&
        int'(u_dut.u_ctx_sched.raster_block_slot_i) == drain_stop_slot) begin
      drain_blocks_after++;
    end

    // Victim reads from the port's acceptance to AR
    for (int client = 0; client < NumRdClients; client++) begin
      if (u_dut.u_mem_port.rd_req_valid_i[client] && u_dut.u_mem_port.rd_req_ready_o[client] &&
          int'(u_dut.u_mem_port.rd_req_i[client].ctx) == DrainVictim) begin
        drain_request_t request;
        request.addr = u_dut.u_mem_port.rd_req_i[client].addr;
        request.client = client;
        request.accepted = cycle;
        drain_pending[request.addr].push_back(request);
      end
    end
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == DrainVictim) begin
      if (drain_pending.exists(m_axi_araddr)) begin
        drain_request_t request;
        request = drain_pending[m_axi_araddr].pop_front();
        if (drain_pending[m_axi_araddr].size() == 0) drain_pending.delete(m_axi_araddr);
        drain_wait(request, cycle);
        if (drain_rise != 0 && drain_fall == 0 && request.client >= RdTexBase &&
            (request.client - RdTexBase) % 2 == 1) begin
          drain_line_reads++;
        end
      end
      if (drain_save_last != 0 && drain_bursts_after == 0) drain_bursts_after = cycle;
    end
    if (m_axi_awvalid && m_axi_awready && int'(m_axi_awid) == DrainVictim && drain_save_last != 0 &&
        drain_bursts_after == 0) begin
      drain_bursts_after = cycle;
    end

    // Save bursts and the clock their last data beat is accepted
    if (m_axi_awvalid && m_axi_awready) begin
      drain_aw_beats += longint'(m_axi_awlen) + 1;
      if (int'(m_axi_awid) == DrainVictim && drain_in_save(m_axi_awaddr)) begin
        drain_save_bytes += (longint'(m_axi_awlen) + 1) * AxiBeatBytes;
        drain_save_ends.push_back(drain_aw_beats);
      end
    end
    if (m_axi_wvalid && m_axi_wready) drain_w_beats++;
    while (drain_save_ends.size() != 0 && drain_w_beats >= drain_save_ends[0]) begin
      void'(drain_save_ends.pop_front());
      if (drain_save_ends.size() == 0 && drain_save_bytes >= SaveAreaBytes && drain_save_last == 0) begin
        drain_save_last = cycle;
      end
    end
  end
end

// Reads still waiting at the end of the exempt window that were accepted inside it or before.
function automatic void drain_unissued();
  foreach (drain_pending[addr]) begin
    for (int i = 0; i < drain_pending[addr].size(); i++) drain_wait(drain_pending[addr][i], drain_fall);
  end
endfunction

// Flat cells over tiles 0, 2 and 3, and DrainLayers layers of textured cells over tile 1. The
// odd layers flip t, so that each layer reads other lines.
function automatic chr_scene_pkg::scene_pass_t drain_victim_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  rstate_t state;
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.seed = seed;
  pass.depth_store = 1'b0;
  texture = chr_scene_pkg::texture_default(DrainTextureSize, DrainTextureSize);
  texture.seed = seed + 1;
  pass.textures.push_back(texture);
  pass.states.push_back(chr_scene_pkg::state_default(chr_scene_pkg::mix32(seed, 32'hF1A7)));
  pass.states.push_back(chr_scene_iso_pkg::textured_state(0, $clog2(DrainTextureSize) - 2,
                                                          $clog2(DrainTextureSize) - 2));
  state = chr_scene_iso_pkg::textured_state(0, $clog2(DrainTextureSize) - 2,
                                            $clog2(DrainTextureSize) - 2);
  state.shader.constant[26] = 1'b1;
  pass.states.push_back(state);

  // Flat tiles
  for (int unsigned tile = 0; tile < 4; tile++) begin
    int x;
    int y;
    if (tile == 1) continue;
    x = 32 * int'(tile % 2);
    y = 32 * int'(tile / 2);
    chr_scene_iso_pkg::add_cell(pass, x + 2, y + 2, x + 14, y + 30, 24'h40_0000, 0);
    chr_scene_iso_pkg::add_cell(pass, x + 18, y + 2, x + 30, y + 30, 24'h40_0000, 0);
  end

  // Textured layers of tile 1
  for (int unsigned layer = 0; layer < DrainLayers; layer++) begin
    for (int square = 0; square < 16; square++) begin
      int x;
      int y;
      x = 32 + 8 * (square % 4);
      y = 8 * (square / 4);
      chr_scene_iso_pkg::add_cell(pass, x, y, x + 8, y + 8, 24'h20_0000, 1 + layer % 2);
    end
  end
  return pass;
endfunction

function automatic chr_scene_pkg::scene_pass_t drain_priority_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.seed = seed;
  pass.states.push_back(chr_scene_pkg::state_default(chr_scene_pkg::mix32(seed, 32'h0B1E)));
  chr_scene_iso_pkg::add_cell(pass, 3, 5, 27, 29, 24'h30_0000, 0);
  return pass;
endfunction

// The victim's tile 1 is fed with texture requests open, and the other slot holds a victim
// tile, so that the priority tile finds no free slot.
function automatic bit drain_ready();
  int unsigned fed;
  tile_job_t job;
  if (!u_dut.u_ctx_sched.raster_go_o) return 1'b0;
  fed = u_dut.u_ctx_sched.raster_slot_o;
  job = u_dut.u_ctx_sched.slot_job_o[fed];
  if (int'(job.pass.ctx) != DrainVictim || job.restore || handover_job_tile(job) != 1) return 1'b0;
  if (drain_state_q[fed] != SLOT_RASTER || cycle - drain_enter[fed] < 200) return 1'b0;
  for (int other = 0; other < NumSlots; other++) begin
    if (other != int'(fed) && (drain_state_q[other] == SLOT_FREE ||
                               int'(u_dut.u_ctx_sched.slot_job_o[other].pass.ctx) != DrainVictim)) begin
      return 1'b0;
    end
  end
  return drain_tex_open >= 4;
endfunction

task automatic drain_regulated(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t victim;
  reg_ctx_t preemptor;
  render_target_t targets[$];
  render_target_t save_target;
  addr_t save_base;
  longint unsigned start;
  longint unsigned bound;
  longint unsigned finish;
  longint level_after;
  longint debt;
  bit ok;

  set_budget(1_000_000);
  passes.push_back(drain_victim_pass(431 + test_seed % 1000));
  reg_build(DrainVictim, passes, RenderHeapOffset, image, expected, victim);
  passes.delete();
  passes.push_back(drain_priority_pass(432));
  reg_build(DrainPriority, passes, RenderHeapOffset, image, expected, preemptor);
  victim.result = chr_ref_pkg::run_context(expected, victim.ring);
  preemptor.result = chr_ref_pkg::run_context(expected, preemptor.ring);
  reg_targets(DrainVictim, victim, targets);
  reg_targets(DrainPriority, preemptor, targets);

  // The save area stands as a victim target with no expected byte, so that its bursts pass
  // the check that every burst lies in a target of its own context
  save_base = region(DrainVictim) + SaveOffset;
  save_target.ctx = DrainVictim;
  save_target.index = 99;
  save_target.color_base = save_base;
  save_target.color_pitch = SaveAreaBytes / 32;
  save_target.depth_base = save_base;
  save_target.width = 0;
  save_target.height = 0;
  save_target.tiles_x = 0;
  save_target.tiles_y = 1;
  targets.push_back(save_target);
  note($sformatf("victim: %0d tiles, %0d to %0d quads", victim.result.tile_count,
                 victim.result.quad_count_min, victim.result.quad_count_max));

  // Models, regulator and registers
  u_mem.set_latency(100, DrainReadMax, 20, 200);
  u_mem.set_backpressure(0, 0, 0, 0, 0);
  u_shader.set_latency(20, DrainShaderMax);
  reg_load(image, '{victim, preemptor}, '{DrainVictim, DrainPriority});
  u_mem.clear_log();
  u_shader.clear_stats();
  bucket_reset();
  regulator_change(DrainVictim, DrainRate, DrainBucket);
  wait_cycles(8);
  render_write_list('{ctx_reg(DrainVictim, SAVE_BASE), ctx_reg(DrainVictim, SAVE_SIZE),
                      ctx_reg(DrainVictim, QUAD_QUOTA), ctx_reg(DrainPriority, WEIGHT),
                      ctx_reg(DrainPriority, PRIO_BURST)},
                    '{save_base, SaveAreaBytes, DrainQuota, 32'h8, 32'h1000});
  drain_watch_start(save_base);
  reg_program(DrainPriority, preemptor.ring, 32'h3, 1'b0);
  reg_program(DrainVictim, victim.ring, 32'h1, 1'b1);

  // Doorbell while tile 1 misses
  start = cycle;
  while (!drain_ready() && cycle - start < 300_000) @(posedge clk);
  check(drain_ready(), "tile 1 of the victim was never fed with texture requests open");
  for (int slot = 0; slot < NumSlots; slot++) begin
    if (slot != int'(u_dut.u_ctx_sched.raster_slot_o)) begin
      drain_other = $sformatf("slot %0d in %s with tile %0d", slot, drain_state_q[slot].name(),
                              handover_job_tile(u_dut.u_ctx_sched.slot_job_o[slot]));
    end
  end
  ring_doorbell(DrainPriority, preemptor.ring.ring_head);
  start = cycle;
  while (drain_stop == 0 && cycle - start < 20_000) @(posedge clk);
  check(drain_stop != 0, "no victim tile was stopped in RASTER");
  while (drain_stop != 0 && (drain_fall == 0 || drain_save_last == 0) && cycle - start < 60_000) begin
    @(posedge clk);
  end
  check(drain_cut != 0, "the rasterizer reported no cut of the stopped tile");
  check(drain_fall != 0, "ctx_exempt of the victim did not end within 60,000 clocks");
  check(drain_save_last != 0, "the victim's save did not complete within 60,000 clocks");

  bound = drain_bound(drain_line_reads, drain_stop_open + drain_quads_after);
  if (drain_stop != 0 && drain_save_last != 0) begin
    note($sformatf("stop of tile %0d at clock %0d with %0d texture requests open, other %s at the doorbell; cut %0d clocks later, exempt from %0d to %0d, save of %0d bytes ended %0d clocks after the stop (bound %0d)",
                   drain_stop_tile, drain_stop, drain_stop_open, drain_other, drain_cut - drain_stop,
                   drain_rise, drain_fall, drain_save_bytes, drain_save_last - drain_stop, bound));
    check(drain_stop_open != 0, "the victim had no texture request open at the stop");
    check(drain_save_last - drain_stop <= bound,
          $sformatf("drain and save took %0d clocks, over %0d", drain_save_last - drain_stop, bound));
  end

  // Reads while exempt
  drain_unissued();
  note($sformatf("%0d victim reads waited at the port during the exempt window, the longest %0d clocks (at %08h); %0d texture line reads issued in it, for %0d texture requests after the stop and %0d quads dispatched from the stop to the cut",
                 drain_checked, drain_worst_wait, drain_worst_addr, drain_line_reads,
                 drain_requests_after, drain_quads_after));
  note($sformatf("from the stop, tile fetch sent %0d primitives and its PRIM_END %0d clocks later, setup sent %0d triangles meanwhile, and before the cut chr_order took %0d quads of the tile and the rasterizer reported %0d finished blocks of it",
                 drain_prims_after, drain_fetch_end - drain_stop, drain_tris_after,
                 drain_accepted_after, drain_blocks_after));
  check(drain_line_reads != 0, "the drain issued no texture line read");
  check(drain_worst_wait <= DrainPortWait,
        $sformatf("a victim read waited %0d clocks at the port while its context was exempt",
                  drain_worst_wait));

  // Debt after the save
  if (drain_save_last != 0) begin
    bucket_halt_from[DrainVictim] = drain_stop;
    bucket_halt_until[DrainVictim] = drain_save_last + BucketGrace;
  end
  wait_cycles(BucketGrace);
  level_after = bucket_level[DrainVictim];
  debt = -level_after / 256;
  note($sformatf("victim bucket %0d bytes after the save", -debt));
  check(level_after < -256 * longint'(SaveAreaBytes / 2),
        $sformatf("the bucket holds %0d bytes after the save, not a debt of the save's size", -debt));
  start = cycle;
  while (drain_bursts_after == 0 && cycle - start < 100_000) @(posedge clk);
  check(drain_bursts_after != 0, "the victim issued nothing after its save");
  if (drain_bursts_after != 0 && drain_save_last != 0) begin
    note($sformatf("first victim burst %0d clocks after the save, %0d bytes of debt at 4 bytes per clock",
                   drain_bursts_after - drain_save_last, debt));
    check(longint'(drain_bursts_after - drain_save_last) + 16 >= debt / 4,
          $sformatf("the victim issued a burst %0d clocks after its save with %0d bytes of debt",
                    drain_bursts_after - drain_save_last, debt));
  end

  // The rest runs unregulated to keep the test short
  regulator_change(DrainVictim, 0, DrainBucket);
  pass_done_wait(DrainPriority, 1, 200_000, finish, ok);
  reg_check_context(DrainPriority, preemptor.ring, preemptor.result);
  pass_done_wait(DrainVictim, 1, 400_000, finish, ok);
  reg_check_context(DrainVictim, victim.ring, victim.result);
  drain_watch = 1'b0;
  bucket_classify();
  note($sformatf("%0d victim bursts beyond the tokens from the stop to the save's last beat, %0d outside it",
                 bucket_halted[DrainVictim], bucket_violations));
  check(bucket_halted[DrainVictim] != 0, "no victim burst went beyond its tokens in the drain and save");
  bucket_report();
  check(drain_save_bytes == SaveAreaBytes,
        $sformatf("%0d save bytes, one save is %0d", drain_save_bytes, SaveAreaBytes));
  reg_texel_report();
  reg_compare(expected, targets, test_name);
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic isolation_test_names(output string names[$]);
  names = '{
    "isolation_mem_port",
    "isolation_tex_desc",
    "isolation",
    "drain_regulated"
  };
endtask

task automatic run_isolation_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "isolation_mem_port": isolation_mem_port(passed);
    "isolation_tex_desc": isolation_tex_desc(passed);
    "isolation": isolation(passed);
    "drain_regulated": drain_regulated(passed);
    default: found = 1'b0;
  endcase
  iso_hold_ctx0 = 1'b0;
  iso_watch = 1'b0;
  iso_feed = 1'b0;
  drain_watch = 1'b0;
  u_mem.clear_latency_overrides();
  bucket_check = 1'b0;
  render_texel_check = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
