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
      if (tex_req_valid[unit] && tex_req_ready[unit]) begin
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
  passes.push_back(chr_scene_iso_pkg::hit_pass(96, 64, 3, 401));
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

    // Context 0 takes its slot first
    if (run > 0) begin
      if (run == 1) iso_hold_ctx0 = 1'b1;
      else regulator_set(0, 32'h0010, 64);
      reg_program(0, holder.ring, 32'h1, 1'b1);
      held = 0;
      while (held == 0 && cycle < test_start_cycle + 1_000_000) begin
        wait_cycles(20);
        if (run == 1) held = (u_shader.dispatched_ctx[0] != 0) ? cycle : 0;
        else held = u_mem.first_burst_in(0, 1'b1, 32'h0, 32'hFFFF_FFFF, 0);
      end
      check(held != 0, $sformatf("context 0 %s", (run == 1) ? "dispatched no quad" : "issued no store"));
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
      regulator_set(0, 0, 64);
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
  passes.push_back(chr_scene_iso_pkg::hit_pass(96, 64, 4, 411));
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
  int unsigned rate;
  int unsigned index;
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
    ring_doorbell(0, index % IsolationRingEntries);
    start = cycle;
    pass_done_wait(0, index, 1_000_000, finish, ok);
    if (k == 0) period = 2 * (finish - start);
    solo_sum += finish - start;
    note($sformatf("solo pass %0d: %0d clocks", k, finish - start));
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
    ring_doorbell(0, index % IsolationRingEntries);
    start = cycle;
    pass_done_wait(0, index, 1_000_000, finish, ok);
    shared_sum += finish - start;
    if (finish - start < shared_least) shared_least = finish - start;
    if (finish - start > shared_most) shared_most = finish - start;
    note($sformatf("shared pass %0d: %0d clocks, ctx 1 has ended %0d passes", k,
                   finish - start, pass_done_count[1]));
  end
  // The last passes of context 1 may end within one clear of DONE, so RING_TAIL counts them
  iso_feed = 1'b0;
  wait_cycles(20);
  wait_ring_tail(1, iso_fed % IsolationRingEntries, 1_000_000, ok);
  check(iso_fed >= 3, $sformatf("ctx 1 was rung for %0d passes only", iso_fed));

  solo_mean = real'(solo_sum) / real'(IsolationSoloPasses);
  shared_mean = real'(shared_sum) / real'(IsolationSharedPasses);
  ratio = solo_mean / shared_mean;
  $display("isolation: build=%s solo_mean=%0.0f shared_mean=%0.0f ratio=%0.3f target=%0.2f",
           (NumLanes == 1) ? "small" : "large", solo_mean, shared_mean, ratio, IsolationTarget);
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

// TEST LIST
task automatic isolation_test_names(output string names[$]);
  names = '{
    "isolation_mem_port",
    "isolation_tex_desc",
    "isolation"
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
    default: found = 1'b0;
  endcase
  iso_hold_ctx0 = 1'b0;
  iso_watch = 1'b0;
  iso_feed = 1'b0;
  bucket_check = 1'b0;
  render_texel_check = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
