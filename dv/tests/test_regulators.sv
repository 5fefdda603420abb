// REGULATOR TESTS
// A token bucket per context is kept beside the block from the AR and AW handshakes and the
// values written to REG_RATE and REG_BURST. Every burst must find its cost in that bucket, or
// a full bucket smaller than the cost. Long windows are checked against the rate as well.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam longint BucketFloor = -64'sd65536 * 256;
localparam int unsigned BucketGrace = 8;  // clocks after a write for it to apply, with margin
localparam int unsigned ApplyDelay = 6;   // 4 clocks after the response, plus the refill margin
localparam longint unsigned Never = 64'hFFFF_FFFF_FFFF_FFFF;

// BUCKET MODEL
// Every burst without its tokens is recorded, and bucket_report decides against the halt
// window of its context. A field change waiting in bucket_*_pending applies at bucket_*_at.
typedef struct {
  longint unsigned cycle;
  int unsigned     ctx;
  bit              write;
  addr_t           addr;
  longint          cost;   // 1/256 byte
  longint          level;
} untokened_t;

bit              bucket_check;
longint          bucket_level [NumContexts];  // 1/256 byte
longint          bucket_rate [NumContexts];   // REG_RATE
longint          bucket_size [NumContexts];   // REG_BURST, bytes
longint unsigned bucket_grace_until [NumContexts];
longint          bucket_rate_pending [NumContexts];
longint unsigned bucket_rate_at [NumContexts];
longint          bucket_size_pending [NumContexts];
longint unsigned bucket_size_at [NumContexts];
longint unsigned bucket_halt_from [NumContexts];
longint unsigned bucket_halt_until [NumContexts];
untokened_t      bucket_untokened_q[$];
int unsigned     bucket_violations;
int unsigned     bucket_halted [NumContexts];     // untokened bursts inside the halt
longint unsigned bucket_halted_bytes [NumContexts];
int unsigned     bucket_over_size [NumContexts];  // bursts costlier than REG_BURST

task automatic bucket_reset();
  for (int c = 0; c < NumContexts; c++) begin
    bucket_level[c] = 0;
    bucket_rate[c] = 0;
    bucket_size[c] = 0;
    bucket_grace_until[c] = 0;
    bucket_rate_at[c] = Never;
    bucket_size_at[c] = Never;
    bucket_halt_from[c] = Never;
    bucket_halt_until[c] = Never;
    bucket_halted[c] = 0;
    bucket_halted_bytes[c] = 0;
    bucket_over_size[c] = 0;
  end
  bucket_untokened_q.delete();
  bucket_violations = 0;
  bucket_check = 1'b1;
endtask

function automatic void bucket_issue(input int unsigned c, input longint cost,
                                     input longint level, input bit write,
                                     input logic [AddrWidth-1:0] addr);
  longint full;
  longint slack;
  untokened_t entry;
  full = 256 * bucket_size[c];
  slack = 2 * bucket_rate[c] + 1;
  if (cost > full) bucket_over_size[c]++;
  if (cycle >= bucket_grace_until[c] && level + slack < cost &&
      !(full < cost && level + slack >= full)) begin
    entry.cycle = cycle;
    entry.ctx = c;
    entry.write = write;
    entry.addr = addr;
    entry.cost = cost;
    entry.level = level;
    bucket_untokened_q.push_back(entry);
    if (bucket_untokened_q.size() <= 12) begin
      $display("[%0t] bucket model: ctx %0d %s burst at %08h of %0d bytes issued with %0d.%02d bytes in the bucket (REG_RATE 0x%04h, REG_BURST %0d) at clock %0d",
               $time, c, write ? "write" : "read", addr, cost / 256, level / 256,
               ((level % 256 + 256) % 256) * 100 / 256, bucket_rate[c], bucket_size[c], cycle);
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n && bucket_check) begin
    longint level[NumContexts];
    for (int c = 0; c < NumContexts; c++) begin
      // Field changes due this clock
      if (cycle >= bucket_size_at[c]) begin
        bucket_size[c] = bucket_size_pending[c];
        if (bucket_level[c] > 256 * bucket_size[c]) bucket_level[c] = 256 * bucket_size[c];
        bucket_size_at[c] = Never;
      end
      if (cycle >= bucket_rate_at[c]) begin
        if (bucket_rate[c] == 0) bucket_level[c] = 256 * bucket_size[c];
        bucket_rate[c] = bucket_rate_pending[c];
        bucket_rate_at[c] = Never;
      end

      if (bucket_rate[c] == 0) bucket_level[c] = 256 * bucket_size[c];
      else if (bucket_level[c] + bucket_rate[c] > 256 * bucket_size[c]) begin
        if (bucket_level[c] < 256 * bucket_size[c]) bucket_level[c] = 256 * bucket_size[c];
      end else bucket_level[c] = bucket_level[c] + bucket_rate[c];
      level[c] = bucket_level[c];
    end

    // Both bursts of one clock are checked against the bucket before either charge
    if (m_axi_arvalid && m_axi_arready && bucket_rate[m_axi_arid] != 0) begin
      bucket_issue(m_axi_arid, 256 * longint'(m_axi_arlen + 1) * AxiBeatBytes,
                   level[m_axi_arid], 1'b0, m_axi_araddr);
      bucket_level[m_axi_arid] -= 256 * longint'(m_axi_arlen + 1) * AxiBeatBytes;
    end
    if (m_axi_awvalid && m_axi_awready && bucket_rate[m_axi_awid] != 0) begin
      bucket_issue(m_axi_awid, 256 * longint'(m_axi_awlen + 1) * AxiBeatBytes,
                   level[m_axi_awid], 1'b1, m_axi_awaddr);
      bucket_level[m_axi_awid] -= 256 * longint'(m_axi_awlen + 1) * AxiBeatBytes;
    end
    for (int c = 0; c < NumContexts; c++) begin
      if (bucket_level[c] < BucketFloor) bucket_level[c] = BucketFloor;
    end
  end
end

// REGISTER BUS EVENTS
// The clock of the last write response, and of the last CTRL write of each context.
longint unsigned axil_response_cycle;
longint unsigned ctrl_write_cycle [NumContexts];

always @(posedge clk) begin
  if (s_axil_bvalid && s_axil_bready) axil_response_cycle = cycle;
  if (s_axil_awvalid && s_axil_awready) begin
    for (int c = 0; c < NumContexts; c++) begin
      if (s_axil_awaddr == ctx_reg(c, CTRL)) ctrl_write_cycle[c] = cycle;
    end
  end
end

// Writes both registers and follows them in the model at once, leaving bursts unchecked for
// BucketGrace clocks after. The isolation benchmark sets its regulators this way before it
// rings any context.
task automatic regulator_set(input int unsigned c, input int unsigned rate,
                             input int unsigned burst);
  bucket_grace_until[c] = Never;
  bucket_rate_at[c] = Never;
  bucket_size_at[c] = Never;
  write_reg(ctx_reg(c, REG_BURST), burst);
  write_reg(ctx_reg(c, REG_RATE), rate);
  if (bucket_rate[c] == 0 && rate != 0) bucket_level[c] = 256 * longint'(burst);
  if (bucket_level[c] > 256 * longint'(burst)) bucket_level[c] = 256 * longint'(burst);
  bucket_rate[c] = rate;
  bucket_size[c] = burst;
  bucket_grace_until[c] = cycle + BucketGrace;
endtask

// Writes REG_BURST, then REG_RATE, and follows each in the model at the clock that allows
// the most: a raised field and a rate turned off apply at once, a lowered field and a rate
// turned on from zero apply ApplyDelay clocks after the write response. Any burst the model
// then refuses was issued against the rule whenever the design applied the write.
task automatic regulator_change(input int unsigned c, input int unsigned rate,
                                input int unsigned burst);
  longint unsigned response;

  if (burst >= bucket_size[c]) begin
    bucket_size[c] = burst;
    bucket_size_at[c] = Never;
    write_reg(ctx_reg(c, REG_BURST), burst);
  end else begin
    write_reg(ctx_reg(c, REG_BURST), burst);
    response = axil_response_cycle;
    bucket_size_pending[c] = burst;
    bucket_size_at[c] = response + ApplyDelay;
  end

  if (rate == 0 || (bucket_rate[c] != 0 && rate >= bucket_rate[c])) begin
    bucket_rate[c] = rate;
    bucket_rate_at[c] = Never;
    write_reg(ctx_reg(c, REG_RATE), rate);
  end else begin
    write_reg(ctx_reg(c, REG_RATE), rate);
    response = axil_response_cycle;
    bucket_rate_pending[c] = rate;
    bucket_rate_at[c] = response + ApplyDelay;
  end
endtask

// After a context reset the bucket is full.
task automatic regulator_refill(input int unsigned c);
  bucket_level[c] = 256 * bucket_size[c];
  bucket_grace_until[c] = cycle + BucketGrace;
endtask

task automatic regulator_hw_reset();
  hw_reset(tb_random(3, 20));
  bucket_reset();
endtask

// A context halts from the clock given, and the halt ends now, when its reset has completed.
// Bursts without tokens inside the halt are allowed and were charged.
task automatic regulator_halt(input int unsigned c, input longint unsigned from);
  bucket_halt_from[c] = from;
  bucket_halt_until[c] = cycle;
endtask

task automatic bucket_classify();
  bucket_violations = 0;
  for (int c = 0; c < NumContexts; c++) begin
    bucket_halted[c] = 0;
    bucket_halted_bytes[c] = 0;
  end
  foreach (bucket_untokened_q[i]) begin
    untokened_t entry;
    entry = bucket_untokened_q[i];
    if (entry.cycle >= bucket_halt_from[entry.ctx] && entry.cycle <= bucket_halt_until[entry.ctx]) begin
      bucket_halted[entry.ctx]++;
      bucket_halted_bytes[entry.ctx] += entry.cost / 256;
    end else begin
      bucket_violations++;
      if (bucket_violations <= 8) begin
        note($sformatf("ctx %0d %s burst at %08h of %0d bytes at clock %0d, %0d bytes in the bucket and no halt",
                       entry.ctx, entry.write ? "write" : "read", entry.addr, entry.cost / 256,
                       entry.cycle, entry.level / 256));
      end
    end
  end
endtask

// Tokens needed to issue a context's halted bursts under the rule, less the level at the halt.
function automatic longint bucket_halted_need(input int unsigned c, input longint level);
  longint need;
  need = -level;
  foreach (bucket_untokened_q[i]) begin
    if (bucket_untokened_q[i].ctx == c && bucket_untokened_q[i].cycle >= bucket_halt_from[c] &&
        bucket_untokened_q[i].cycle <= bucket_halt_until[c]) begin
      need += (bucket_untokened_q[i].cost < 256 * bucket_size[c]) ? bucket_untokened_q[i].cost
                                                                 : 256 * bucket_size[c];
    end
  end
  return need;
endfunction

task automatic bucket_report();
  bucket_classify();
  if (bucket_violations != 0) begin
    fail($sformatf("%0d bursts were issued without the tokens for them", bucket_violations));
  end
endtask

// Bytes issued for a context over clocks [first, last] against REG_RATE, within REG_BURST
// plus the largest burst of the window. The lower bound holds only where the context always
// has a request waiting, so a window with dependent reads in it checks the upper bound alone.
// Returns the measured bytes per clock.
task automatic regulator_window(input int unsigned c, input int unsigned rate,
                                input int unsigned burst, input longint unsigned first,
                                input longint unsigned last, input bit lower, input string what,
                                output real measured);
  longint unsigned bytes;
  longint unsigned largest;
  longint unsigned clocks;
  real expected;
  real tolerance;
  clocks = last - first + 1;
  bytes = u_mem.bytes_issued(c, first, last);
  largest = u_mem.largest_burst(c, first, last);
  expected = real'(rate) * real'(clocks) / 256.0;
  tolerance = real'(burst + largest);
  measured = real'(bytes) / real'(clocks);
  note($sformatf("%s: ctx %0d REG_RATE 0x%04h (%0.4f bytes per clock), %0d clocks: %0d bytes (%0.4f per clock), expected %0.0f +- %0.0f",
                 what, c, rate, real'(rate) / 256.0, clocks, bytes, measured, expected,
                 tolerance));
  check((!lower || real'(bytes) >= expected - tolerance) && real'(bytes) <= expected + tolerance,
        $sformatf("%s: ctx %0d issued %0d bytes in %0d clocks, REG_RATE 0x%04h allows %0.0f +- %0.0f",
                  what, c, bytes, clocks, rate, expected, tolerance));
endtask

// PASS TIMING
// A context's DONE interrupt marks the end of each pass. The waiter clears it again.
longint unsigned pass_done_count [NumContexts];
longint unsigned pass_done_cycle [NumContexts];
longint          pass_irq_level [NumContexts];  // bucket at the last rise
logic [NumContexts-1:0] pass_irq_q;

always @(posedge clk) begin
  if (!rst_n) pass_irq_q <= '0;
  else begin
    for (int c = 0; c < NumContexts; c++) begin
      if (irq[c] && !pass_irq_q[c]) begin
        pass_done_count[c]++;
        pass_done_cycle[c] = cycle;
        pass_irq_level[c] = bucket_level[c];
      end
    end
    pass_irq_q <= irq;
  end
end

task automatic pass_done_reset();
  for (int c = 0; c < NumContexts; c++) begin
    pass_done_count[c] = 0;
    pass_done_cycle[c] = 0;
  end
endtask

// Waits for the count of a context's ended passes to reach count, then clears DONE unless
// clear is 0.
task automatic pass_done_wait(input int unsigned c, input longint unsigned count,
                              input longint unsigned timeout, output longint unsigned at,
                              output bit ok, input bit clear = 1'b1);
  longint unsigned start;
  start = cycle;
  while (pass_done_count[c] < count && cycle - start <= timeout) @(posedge clk);
  ok = pass_done_count[c] >= count;
  at = pass_done_cycle[c];
  if (!ok) fail($sformatf("ctx %0d: pass %0d did not end within %0d clocks", c, count, timeout));
  else if (clear) clear_irq(c, 2'b01);
endtask

// BUILD AND RUN
typedef struct {
  chr_scene_pkg::scene_t     scene;
  chr_ref_pkg::ref_ctx_t     ring;
  chr_ref_pkg::ref_result_t  result;
} reg_ctx_t;

// Builds the passes of a context into the image, at the heap offset given, and models them.
task automatic reg_build(input int unsigned c, input chr_scene_pkg::scene_pass_t passes[$],
                         input addr_t heap_offset, ref chr_ref_pkg::image_t image,
                         ref chr_ref_pkg::image_t expected, output reg_ctx_t built);
  built.scene = chr_scene_pkg::scene_new(region(c) + heap_offset, 4);
  foreach (passes[p]) built.scene.passes.push_back(passes[p]);
  built.ring = chr_scene_pkg::build_scene(image, built.scene, c);
  foreach (image[addr]) if (!expected.exists(addr)) expected[addr] = image[addr];
endtask

function automatic void reg_targets(input int unsigned c, input reg_ctx_t built,
                                    inout render_target_t targets[$]);
  foreach (built.scene.passes[p]) begin
    render_target_t target;
    target.ctx = c;
    target.index = p;
    target.color_base = built.scene.passes[p].color_base;
    target.color_pitch = built.scene.passes[p].color_pitch;
    target.depth_base = built.scene.passes[p].depth_base;
    target.width = built.scene.passes[p].width;
    target.height = built.scene.passes[p].height;
    target.tiles_x = (target.width + 31) / 32;
    target.tiles_y = (target.height + 31) / 32;
    targets.push_back(target);
  end
endfunction

// Window 0 over the region, the ring, interrupts and CTRL, and the doorbell when ring is set.
task automatic reg_program(input int unsigned c, input chr_ref_pkg::ref_ctx_t ring,
                           input logic [31:0] ctrl, input bit doorbell);
  u_mem.set_window(c, 0, region(c), region(c) + RegionSize - 1, 1'b1, 1'b1);
  render_write_list('{win_reg(c, 0, WIN_BASE0), win_reg(c, 0, WIN_LIMIT0), win_reg(c, 0, WIN_PERM0),
                      ctx_reg(c, RING_BASE), ctx_reg(c, RING_SIZE), ctx_reg(c, IRQ_ENABLE),
                      ctx_reg(c, CTRL)},
                    '{region(c), region(c) + RegionSize - 1, 32'h3, ring.ring_base,
                      32'(ring.ring_log2size), 32'h3, ctrl});
  if (doorbell) ring_doorbell(c, ring.ring_head);
endtask

// Counters and status after the pass, whose DONE the waiter has cleared.
task automatic reg_check_context(input int unsigned c, input chr_ref_pkg::ref_ctx_t ring,
                                 input chr_ref_pkg::ref_result_t result);
  result.irq_status = 2'b00;
  render_check_context(c, ring, result, 1'b0);
endtask

task automatic reg_compare(const ref chr_ref_pkg::image_t expected,
                           input render_target_t targets[$], input string what);
  int unsigned mismatches;
  render_compare(expected, targets, what, mismatches);
  if (mismatches != 0) fail($sformatf("%s: %0d bytes differ from the model", what, mismatches));
endtask

// Loads the image and starts the texel monitor on the passes given.
task automatic reg_load(const ref chr_ref_pkg::image_t image, input reg_ctx_t contexts[$],
                        input int unsigned ids[$]);
  render_load(image);
  render_texel_image = image;
  for (int c = 0; c < NumContexts; c++) render_texel_desc[c].delete();
  foreach (contexts[i]) begin
    foreach (contexts[i].scene.passes[p]) begin
      if (contexts[i].scene.passes[p].textures.size() != 0) begin
        render_texel_desc[ids[i]].push_back(contexts[i].scene.passes[p].tex_desc_base);
      end
    end
  end
  render_texel_checked = 0;
  render_texel_errors = 0;
  render_texel_zero_ok = 1'b0;
  render_texel_check = 1'b1;
endtask

task automatic reg_texel_report();
  render_texel_check = 1'b0;
  if (render_texel_errors != 0) begin
    fail($sformatf("%0d of %0d texel returns differ from the model", render_texel_errors,
                   render_texel_checked));
  end
endtask

// One store pass of context 0, built and modelled.
task automatic reg_store_scene(input int unsigned width, input int unsigned height,
                               input int unsigned seed, ref chr_ref_pkg::image_t image,
                               ref chr_ref_pkg::image_t expected, output reg_ctx_t work,
                               output render_target_t targets[$]);
  chr_scene_pkg::scene_pass_t passes[$];
  passes.push_back(chr_scene_iso_pkg::store_pass(width, height, seed));
  reg_build(0, passes, RenderHeapOffset, image, expected, work);
  work.result = chr_ref_pkg::run_context(expected, work.ring);
  reg_targets(0, work, targets);
endtask

// Model timing from 20 clocks up, then the image and an empty memory log.
task automatic reg_start(const ref chr_ref_pkg::image_t image, input reg_ctx_t contexts[$],
                         input int unsigned ids[$], input int unsigned mem_max,
                         input int unsigned stall, input int unsigned shader_max);
  u_mem.set_latency(20, mem_max, 20, mem_max);
  u_mem.set_backpressure(0, stall, 0, stall, stall);
  u_shader.set_latency(0, shader_max);
  reg_load(image, contexts, ids);
  u_mem.clear_log();
endtask

// A context's counters, its texels and its targets against the model.
task automatic reg_finish(input int unsigned c, input reg_ctx_t built,
                          const ref chr_ref_pkg::image_t expected,
                          input render_target_t targets[$], input string what);
  reg_check_context(c, built.ring, built.result);
  reg_texel_report();
  reg_compare(expected, targets, what);
endtask

// The recovery pass of context 1 after its reset, run alone and compared.
task automatic reg_recovery(input reg_ctx_t recovery, const ref chr_ref_pkg::image_t expected,
                            input string what);
  render_target_t targets[$];
  longint unsigned finish;
  bit ok;
  u_mem.clear_log();
  u_shader.clear_stats();
  reg_program(1, recovery.ring, 32'h1, 1'b1);
  pass_done_wait(1, 1, 150_000, finish, ok);
  reg_check_context(1, recovery.ring, recovery.result);
  reg_targets(1, recovery, targets);
  reg_compare(expected, targets, what);
  bucket_report();
  reg_texel_report();
endtask

// TESTS
// Rates from 1/16 to 1.5 bytes per clock, each set in mid-pass, with REG_BURST lowered in the
// third phase. The pass ends unregulated.
task automatic regulator_rates(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t work;
  render_target_t targets[$];
  int unsigned rates[4];
  int unsigned bursts[4];
  int unsigned clocks[4];
  longint unsigned start;
  longint unsigned finish;
  string summary;
  bit ok;

  rates = '{32'h0010, 32'h0040, 32'h00C0, 32'h0180};
  bursts = '{1024, 1024, 256, 256};
  clocks = '{32_000, 16_000, 8_000, 4_000};
  set_budget(400_000);
  bucket_reset();
  reg_store_scene(128, 128, 301, image, expected, work, targets);
  reg_start(image, '{work}, '{0}, 120, 10, 200);

  regulator_change(0, rates[0], bursts[0]);
  reg_program(0, work.ring, 32'h1, 1'b1);
  start = cycle;
  summary = "";
  for (int phase = 0; phase < 4; phase++) begin
    real measured;
    if (phase > 0) begin
      regulator_change(0, rates[phase], bursts[phase]);
      start = cycle;
    end
    wait_cycles(clocks[phase]);
    check(pass_done_count[0] == 0, $sformatf("the pass ended in phase %0d", phase));
    regulator_window(0, rates[phase], bursts[phase], start + BucketGrace, cycle, 1'b1,
                     $sformatf("phase %0d", phase), measured);
    summary = {summary, $sformatf(" 0x%04h:%0.4f", rates[phase], measured)};
  end
  note($sformatf("REG_RATE:bytes per clock%s", summary));

  regulator_change(0, 0, 256);
  start = cycle;
  pass_done_wait(0, 1, 100_000, finish, ok);
  if (ok && finish > start) note($sformatf("unregulated rest of the pass took %0d clocks", finish - start));
  bucket_report();
  reg_finish(0, work, expected, targets, test_name);
  passed = (test_failures == 0);
endtask

// REG_BURST of 8 bytes is below every burst, so each one waits for a full bucket and leaves
// it in debt. The whole pass runs at one byte per clock.
task automatic regulator_burst(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t work;
  render_target_t targets[$];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned first;
  longint unsigned last;
  real measured;
  bit ok;

  set_budget(200_000);
  bucket_reset();
  reg_store_scene(64, 64, 311, image, expected, work, targets);
  reg_start(image, '{work}, '{0}, 120, 10, 200);

  regulator_change(0, 32'h0100, 8);
  reg_program(0, work.ring, 32'h1, 1'b1);
  start = cycle;
  pass_done_wait(0, 1, 150_000, finish, ok);

  // The whole pass, and the store of tile 0, whose data waits in the tile buffer throughout
  note($sformatf("pass took %0d clocks, %0d bursts above REG_BURST", finish - start,
                 bucket_over_size[0]));
  check(bucket_over_size[0] != 0, "no burst was costlier than REG_BURST");
  if (ok) regulator_window(0, 32'h0100, 8, start, finish, 1'b0, "pass", measured);
  first = 0;
  last = 0;
  foreach (u_mem.log_q[i]) begin
    addr_t offset;
    if (u_mem.log_q[i].id != 0 || !u_mem.log_q[i].write) continue;
    offset = u_mem.log_q[i].addr - work.scene.passes[0].color_base;
    if (offset >= 32 * work.scene.passes[0].color_pitch ||
        offset % work.scene.passes[0].color_pitch >= 128) continue;
    if (first == 0) first = u_mem.log_q[i].cycle;
    last = u_mem.log_q[i].cycle;
  end
  check(last > first, "tile 0 was stored in fewer than two bursts");
  if (ok && last > first) begin
    regulator_window(0, 32'h0100, 8, first, last - 1, 1'b1, "tile 0 store", measured);
  end
  bucket_report();
  reg_finish(0, work, expected, targets, test_name);
  passed = (test_failures == 0);
endtask

// The same pass three times with fixed latencies: with reset values, with REG_RATE 0 beside a
// REG_BURST of 16 bytes, and regulated at half a byte per clock until REG_RATE goes back to 0
// in mid-pass. The first two must take the same time.
task automatic regulator_off(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t work;
  render_target_t targets[$];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned times[3];
  longint unsigned difference;
  bit ok;

  set_budget(400_000);
  reg_store_scene(96, 64, 321, image, expected, work, targets);

  for (int run = 0; run < 3; run++) begin
    if (run > 0) regulator_hw_reset();
    else bucket_reset();
    pass_done_reset();
    models_benchmark_mode(64, 100);
    reg_load(image, '{work}, '{0});
    u_mem.clear_log();
    u_shader.clear_stats();
    case (run)
      1: regulator_change(0, 0, 16);
      2: regulator_change(0, 32'h0080, 64);
      default: ;
    endcase
    reg_program(0, work.ring, 32'h1, 1'b0);
    ring_doorbell(0, work.ring.ring_head);
    start = cycle;
    if (run == 2) begin
      wait_cycles(4000);
      check(pass_done_count[0] == 0, "the regulated pass ended within 4000 clocks");
      regulator_change(0, 0, 64);
    end
    pass_done_wait(0, 1, 100_000, finish, ok);
    times[run] = finish - start;
    reg_finish(0, work, expected, targets, $sformatf("%s run %0d", test_name, run));
  end
  difference = (times[1] > times[0]) ? times[1] - times[0] : times[0] - times[1];
  note($sformatf("pass time: reset values %0d clocks, REG_RATE 0 with REG_BURST 16 %0d clocks, regulated for 4000 clocks then off %0d clocks",
                 times[0], times[1], times[2]));
  check(difference * 100 <= times[0] + 2000,
        $sformatf("REG_RATE 0 changed the pass time from %0d to %0d clocks", times[0], times[1]));
  check(times[2] <= times[0] + 4000 + 2000,
        $sformatf("after REG_RATE went to 0 the pass took %0d clocks in all, %0d unregulated",
                  times[2], times[0]));
  bucket_report();
  passed = (test_failures == 0);
endtask

// RATE CHANGES
// A pass under four changes, each written in mid-pass: a rate lowered while requests wait, a
// rate raised from starvation with REG_BURST raised, REG_BURST cut below a full bucket before
// the rate is lowered, and a rate turned on from zero. The bucket model applies each lowered
// field ApplyDelay clocks after its response, so a design that applied it later issues a burst
// the model refuses. The raise and the start from zero are checked by the bursts that follow.
localparam longint unsigned RaiseBound = 12;  // response to the first burst after a raise

// First burst of a context at or after clock from, or 0.
function automatic longint unsigned regulator_first_burst(input int unsigned c,
                                                          input longint unsigned from);
  foreach (u_mem.log_q[i]) begin
    if (int'(u_mem.log_q[i].id) == c && u_mem.log_q[i].cycle >= from) return u_mem.log_q[i].cycle;
  end
  return 0;
endfunction

task automatic regulator_rate_change(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t work;
  render_target_t targets[$];
  longint unsigned start;
  longint unsigned response;
  longint unsigned first;
  longint unsigned finish;
  longint unsigned bytes;
  real measured;
  bit ok;

  set_budget(400_000);
  bucket_reset();
  reg_store_scene(128, 128, 351, image, expected, work, targets);
  reg_start(image, '{work}, '{0}, 120, 10, 200);

  // One byte per clock from the start
  regulator_change(0, 32'h0100, 512);
  reg_program(0, work.ring, 32'h1, 1'b1);
  start = cycle;
  wait_cycles(6000);
  regulator_window(0, 32'h0100, 512, start + ApplyDelay, cycle, 1'b0, "1 byte per clock",
                   measured);

  // Lowered to 1/32 while requests wait
  regulator_change(0, 32'h0008, 512);
  start = axil_response_cycle + ApplyDelay;
  wait_cycles(6000);
  regulator_window(0, 32'h0008, 512, start, cycle, 1'b0, "lowered to 1/32", measured);

  // Raised from starvation, with REG_BURST raised first
  regulator_change(0, 32'h8000, 2048);
  response = axil_response_cycle;
  wait_cycles(300);
  first = regulator_first_burst(0, response);
  note($sformatf("first burst %0d clocks after the response of the raise", first - response));
  check(first != 0 && first <= response + RaiseBound,
        $sformatf("after REG_RATE was raised from 1/32 to 128 bytes per clock the first burst came %0d clocks after the response",
                  first - response));

  // REG_BURST cut below the full bucket, then the rate lowered
  regulator_change(0, 32'h8000, 128);
  regulator_change(0, 32'h0040, 128);
  start = axil_response_cycle + ApplyDelay;
  wait_cycles(3000);
  regulator_window(0, 32'h0040, 128, start, cycle, 1'b0, "cut to 128 bytes at 1/4", measured);

  // Off for 100 clocks with REG_BURST 1024, then on at 1/16 from a full bucket
  regulator_change(0, 32'h0000, 1024);
  wait_cycles(100);
  regulator_change(0, 32'h0010, 1024);
  response = axil_response_cycle;
  wait_cycles(600);
  bytes = u_mem.bytes_issued(0, response, response + 4 + 512);
  note($sformatf("%0d bytes in the 516 clocks after REG_RATE went from 0 to 1/16", bytes));
  check(bytes >= 512,
        $sformatf("only %0d bytes were issued in the 516 clocks after REG_RATE went from 0 to 1/16 with REG_BURST 1024, so the bucket did not start full",
                  bytes));
  wait_cycles(1000);

  regulator_change(0, 32'h0000, 1024);
  check(pass_done_count[0] == 0, "the pass ended before the last change, so it did not see them all");
  pass_done_wait(0, 1, 150_000, finish, ok);
  bucket_report();
  reg_finish(0, work, expected, targets, test_name);
  passed = (test_failures == 0);
endtask

// HALTS
// Every burst of a halted context must leave within HaltBound clocks of the halt's start, far
// sooner than its tokens allow. The bound leaves room for the rest of a tile store, which a
// halted context may still send at bus rate (about 2,400 clocks for 37 KiB on the small build).
// The interrupt of a fault follows the fault by a few clocks, so the halt is taken to start
// FaultIrqLag clocks before it.
localparam longint unsigned HaltBound = 8_000;
localparam longint unsigned FaultIrqLag = 16;

// Last burst of a context issued at or after clock from, and the count of them.
function automatic void regulator_bursts_after(input int unsigned c, input longint unsigned from,
                                               output longint unsigned last,
                                               output int unsigned count);
  last = 0;
  count = 0;
  foreach (u_mem.log_q[i]) begin
    if (int'(u_mem.log_q[i].id) == c && u_mem.log_q[i].cycle >= from) begin
      count++;
      if (u_mem.log_q[i].cycle > last) last = u_mem.log_q[i].cycle;
    end
  end
endfunction

// Prints the first bursts of a context from clock from on.
task automatic regulator_list_bursts(input int unsigned c, input longint unsigned from,
                                     input int unsigned count);
  int unsigned shown;
  shown = 0;
  foreach (u_mem.log_q[i]) begin
    if (int'(u_mem.log_q[i].id) != c || u_mem.log_q[i].cycle < from) continue;
    if (shown == count) break;
    shown++;
    note($sformatf("ctx %0d %s burst at %08h of %0d beats at clock %0d", c,
                   u_mem.log_q[i].write ? "write" : "read", u_mem.log_q[i].addr,
                   u_mem.log_q[i].len + 1, u_mem.log_q[i].cycle));
  end
endtask

// Checks a halt that started at clock from with the bucket at level: some bursts went out
// without tokens inside it, and their tokens would have taken longer than HaltBound.
task automatic regulator_halt_check(input int unsigned c, input longint unsigned from,
                                    input longint level, input string what);
  longint need;
  longint unsigned token_clocks;
  bucket_classify();
  need = bucket_halted_need(c, level);
  token_clocks = (need > 0 && bucket_rate[c] != 0) ? need / bucket_rate[c] : 0;
  note($sformatf("%s: ctx %0d halted at clock %0d with %0d bytes in the bucket, %0d bursts of %0d bytes left without tokens, which at REG_RATE 0x%04h need %0d clocks",
                 what, c, from, level / 256, bucket_halted[c], bucket_halted_bytes[c],
                 bucket_rate[c], token_clocks));
  check(bucket_halted[c] != 0,
        $sformatf("%s: ctx %0d had no request waiting for tokens at its halt, so the case was not run",
                  what, c));
  check(bucket_halted[c] == 0 || token_clocks > HaltBound,
        $sformatf("%s: the halted bursts of ctx %0d need only %0d clocks of tokens, within the bound of %0d",
                  what, c, token_clocks, HaltBound));
endtask

// Context 1, regulated at a quarter byte per clock, stores a row of tile 0 outside its windows
// while its later rows and other requests wait for tokens. Context 0 renders beside it under a
// regulator of its own. After a context reset, context 1 renders again under its regulator.
task automatic regulator_fault(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::random_options_t options;
  chr_scene_pkg::scene_pass_t bad;
  reg_ctx_t other;
  reg_ctx_t faulty;
  reg_ctx_t recovery;
  render_target_t targets[$];
  addr_t row_start;
  logic [31:0] fault_addr;
  longint unsigned fault_irq;
  longint unsigned halt_start;
  longint unsigned last;
  longint unsigned reset_start;
  int unsigned count;
  bit ok;

  set_budget(600_000);
  bucket_reset();
  options = chr_scene_pkg::random_options_default();
  options.triangles = 40;
  passes.push_back(chr_scene_pkg::random_pass(331, 96, 64, options));
  passes.push_back(chr_scene_pkg::random_pass(332, 64, 64, options));
  reg_build(0, passes, RenderHeapOffset, image, expected, other);
  passes.delete();
  passes.push_back(review_fault_pass(333, 1'b0));
  reg_build(1, passes, RenderHeapOffset, image, expected, faulty);
  passes.delete();
  passes.push_back(chr_scene_iso_pkg::store_pass(64, 32, 334));
  reg_build(1, passes, 32'h0080_0000, image, expected, recovery);
  bad = faulty.scene.passes[0];
  other.result = chr_ref_pkg::run_context(expected, other.ring);
  check(other.result.fault_cause == FAULT_NONE, "context 0's scene faults in the model");
  reg_targets(0, other, targets);
  targets.push_back(review_target(1, 0, bad));

  reg_start(image, '{other, faulty}, '{0, 1}, 200, 20, 300);

  // Row r of tile 0's color store lies outside context 1's windows
  row_start = bad.color_base + bad.color_pitch * addr_t'(tb_random(4, 28));
  note($sformatf("color store row at 0x%08h of tile 0 outside the windows", row_start));
  regulator_change(0, 32'h0800, 4096);
  regulator_change(1, 32'h0040, 256);
  reg_program(1, faulty.ring, 32'h1, 1'b0);
  ctx_window(1, 0, region(1), row_start - 1, 1'b1, 1'b1);
  ctx_window(1, 1, row_start + 128, region(1) + RegionSize - 1, 1'b1, 1'b1);
  reg_program(0, other.ring, 32'h1, 1'b1);
  ring_doorbell(1, faulty.ring.ring_head);

  // Context 1's only interrupt is its fault
  wait_reg(ctx_reg(1, IRQ_STATUS), 32'h2, 32'h2, 300_000, ok);
  if (!ok) fail("ctx 1: no fault reported");
  fault_irq = pass_done_cycle[1];
  halt_start = fault_irq - FaultIrqLag;
  wait_ring_tail(0, other.ring.ring_head, 200_000, ok);
  regulator_bursts_after(0, fault_irq, last, count);
  check(count != 0, "ctx 0 issued no burst after ctx 1's fault, so it did not run beside the halt");
  expect_reg(ctx_reg(1, FAULT_CAUSE), 32'(FAULT_WIN_WRITE), 32'hF);
  expect_reg(ctx_reg(1, RING_TAIL), 32'h0, 32'hFFFF);
  read_reg(ctx_reg(1, FAULT_ADDR), fault_addr);
  check(fault_addr >= row_start && fault_addr < row_start + 128,
        $sformatf("FAULT_ADDR 0x%08h, the row outside the windows starts at 0x%08h", fault_addr,
                  row_start));
  render_check_context(0, other.ring, other.result, 1'b0);
  review_remove_target(expected, bad);
  reg_compare(expected, targets, $sformatf("%s before the reset", test_name));

  // The halt ends in bounded time before any reset
  regulator_bursts_after(1, halt_start, last, count);
  note($sformatf("fault interrupt of ctx 1 at clock %0d, %0d bursts after it, the last at clock %0d",
                 fault_irq, count, last));
  regulator_list_bursts(1, halt_start, 6);
  check(count == 0 || last <= fault_irq + HaltBound,
        $sformatf("ctx 1 issued a burst at clock %0d, %0d clocks after its fault", last,
                  last - fault_irq));
  check(u_mem.outstanding_reads(1) == 0 && u_mem.outstanding_writes(1) == 0,
        "ctx 1 has bursts outstanding long after its fault");

  // Context reset, then a pass under the same regulator
  reset_start = cycle;
  ctx_reset(1, 100_000, ok);
  regulator_halt(1, halt_start);
  regulator_refill(1);
  note($sformatf("context reset took %0d clocks", cycle - reset_start));
  regulator_halt_check(1, halt_start, pass_irq_level[1], "fault");
  expect_reg(ctx_reg(1, REG_RATE), 32'h0040, 32'hFFFF);
  expect_reg(ctx_reg(1, REG_BURST), 32'd256, 32'hFFFF);
  check(u_mem.outstanding_reads(1) == 0 && u_mem.outstanding_writes(1) == 0,
        "ctx 1 has bursts outstanding after its reset");
  regulator_change(1, 32'h0100, 256);
  recovery.result = chr_ref_pkg::run_context(expected, recovery.ring);
  ctx_window(1, 0, region(1), region(1) + RegionSize - 1, 1'b1, 1'b1);
  ctx_window(1, 1, '0, '0, 1'b0, 1'b0);
  pass_done_reset();
  reg_recovery(recovery, expected, $sformatf("%s after the reset", test_name));
  passed = (test_failures == 0);
endtask

// Context 1 at 1/16 byte per clock is reset while the rows of its tile store wait for tokens,
// and context 0 renders beside it under a regulator of its own. Context 1 then renders again.
task automatic regulator_reset(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::random_options_t options;
  reg_ctx_t other;
  reg_ctx_t slow;
  reg_ctx_t recovery;
  render_target_t targets[$];
  longint level;
  longint unsigned reset_start;
  longint unsigned reset_clocks;
  longint unsigned finish;
  addr_t table_base;
  addr_t store_base;
  addr_t store_limit;
  int unsigned bursts;
  bit ok;

  set_budget(500_000);
  bucket_reset();
  options = chr_scene_pkg::random_options_default();
  options.triangles = 60;
  passes.push_back(chr_scene_pkg::random_pass(341, 64, 64, options));
  reg_build(0, passes, RenderHeapOffset, image, expected, other);
  passes.delete();
  passes.push_back(chr_scene_iso_pkg::store_pass(64, 64, 342));
  reg_build(1, passes, RenderHeapOffset, image, expected, slow);
  passes.delete();
  passes.push_back(chr_scene_iso_pkg::store_pass(64, 32, 343));
  reg_build(1, passes, 32'h0080_0000, image, expected, recovery);
  other.result = chr_ref_pkg::run_context(expected, other.ring);
  review_remove_target(expected, slow.scene.passes[0]);
  reg_targets(0, other, targets);
  targets.push_back(review_target(1, 0, slow.scene.passes[0]));

  reg_start(image, '{other}, '{0}, 200, 20, 300);

  regulator_change(0, 32'h0200, 1024);
  regulator_change(1, 32'h0010, 128);
  reg_program(1, slow.ring, 32'h1, 1'b1);

  // Context 0 rings once context 1's tile table read shows that its tile holds a slot. If
  // context 0 rang first, both slots could go to its tiles before context 1's pass was read,
  // and context 1 would wait for a slot until context 0's first store had ended.
  table_base = slow.scene.passes[0].tile_table;
  while (u_mem.first_burst_in(1, 1'b0, table_base, table_base + 7, 0) == 0 &&
         cycle < test_start_cycle + 200_000) begin
    wait_cycles(8);
  end
  check(u_mem.first_burst_in(1, 1'b0, table_base, table_base + 7, 0) != 0,
        "context 1 never read its tile table entry");
  reg_program(0, other.ring, 32'h1, 1'b1);

  // Reset once the store of context 1's tile has spent its bucket on its first row. Its other
  // rows then wait for tokens, 2,048 clocks a row.
  store_base = slow.scene.passes[0].color_base;
  store_limit = store_base + 32 * slow.scene.passes[0].color_pitch - 1;
  while (u_mem.first_burst_in(1, 1'b1, store_base, store_limit, 0) == 0 &&
         cycle < test_start_cycle + 200_000) begin
    wait_cycles(8);
  end
  check(u_mem.first_burst_in(1, 1'b1, store_base, store_limit, 0) != 0,
        "context 1 never stored its first tile");
  wait_cycles(tb_random(16, 256));
  bursts = 0;
  foreach (u_mem.log_q[i]) if (u_mem.log_q[i].id == 1) bursts++;
  check(bursts >= 4, "context 1 issued fewer than 4 bursts");
  check(pass_done_count[0] == 0, "context 0 ended before the reset, so it did not overlap");
  level = bucket_level[1];
  reset_start = cycle;
  ctx_reset(1, HaltBound, ok);
  reset_clocks = cycle - ctrl_write_cycle[1];
  regulator_halt(1, ctrl_write_cycle[1]);
  regulator_refill(1);
  note($sformatf("context 1 issued %0d bytes before its reset, which took %0d clocks from the CTRL write",
                 u_mem.bytes_issued(1, 0, reset_start), reset_clocks));
  regulator_halt_check(1, ctrl_write_cycle[1], level, "reset");
  render_expect_list('{ctx_reg(1, RING_TAIL), ctx_reg(1, RING_HEAD), ctx_reg(1, CTRL),
                       ctx_reg(1, IRQ_STATUS), ctx_reg(1, TILE_COUNT), ctx_reg(1, REG_RATE),
                       ctx_reg(1, REG_BURST)},
                     '{32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0010, 32'd128},
                     '{32'hFFFF, 32'hFFFF, 32'h5, 32'h3, 32'hFFFF_FFFF, 32'hFFFF, 32'hFFFF});
  check(u_mem.outstanding_reads(1) == 0 && u_mem.outstanding_writes(1) == 0,
        "ctx 1 has bursts outstanding after its reset");

  // Context 0 is unaffected
  pass_done_wait(0, 1, 300_000, finish, ok);
  reg_check_context(0, other.ring, other.result);
  reg_compare(expected, targets, $sformatf("%s context 0", test_name));

  // Context 1 renders afresh at two bytes per clock
  regulator_change(1, 32'h0200, 128);
  recovery.result = chr_ref_pkg::run_context(expected, recovery.ring);
  reg_recovery(recovery, expected, $sformatf("%s context 1 after the reset", test_name));
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic regulator_test_names(output string names[$]);
  names = '{
    "regulator_rates",
    "regulator_burst",
    "regulator_off",
    "regulator_rate_change",
    "regulator_fault",
    "regulator_reset"
  };
endtask

task automatic run_regulator_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "regulator_rates": regulator_rates(passed);
    "regulator_burst": regulator_burst(passed);
    "regulator_off": regulator_off(passed);
    "regulator_rate_change": regulator_rate_change(passed);
    "regulator_fault": regulator_fault(passed);
    "regulator_reset": regulator_reset(passed);
    default: found = 1'b0;
  endcase
  bucket_check = 1'b0;
  render_texel_check = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
