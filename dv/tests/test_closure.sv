// CLOSURE TESTS
// Resets and errors in mid-traffic, and the stimulus of the surviving mutants.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam addr_t ClosureRecoveryOffset = 32'h0090_0000;

// TEXEL RETURNS PER CONTEXT
logic [NumContexts-1:0] closure_tex_ctx [NumTexUnits][logic [TexTagWidth-1:0]];
int unsigned            closure_tex_returns [NumContexts];
int unsigned            closure_tex_nonzero [NumContexts];

// Texel returns of one context after a clock, and the clock of the last register write
// response.
int unsigned            closure_watch_ctx;
longint unsigned        closure_watch_from;
int unsigned            closure_late_nonzero;   // returns with texels from that clock on
int unsigned            closure_late_zero;
longint unsigned        closure_last_b;

always @(posedge clk) begin
  if (rst_n) begin
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      if (tex_req_valid[unit] && tex_req_ready[unit]) begin
        closure_tex_ctx[unit][tex_req[unit].tag] = NumContexts'(tex_req[unit].ctx);
      end
      if (tex_rsp_valid[unit] && tex_rsp_ready[unit] &&
          closure_tex_ctx[unit].exists(tex_rsp[unit].tag)) begin
        int unsigned ctx;
        ctx = int'(closure_tex_ctx[unit][tex_rsp[unit].tag]);
        closure_tex_ctx[unit].delete(tex_rsp[unit].tag);
        closure_tex_returns[ctx]++;
        if (tex_rsp[unit].texel !== '0) closure_tex_nonzero[ctx]++;
        if (ctx == closure_watch_ctx && cycle >= closure_watch_from) begin
          if (tex_rsp[unit].texel !== '0) closure_late_nonzero++;
          else closure_late_zero++;
        end
      end
    end
  end
end

// QUADS IN FLIGHT PER CONTEXT
logic [NumContexts-1:0] closure_quad_ctx [NumLanes][logic [7:0]];
int unsigned            closure_in_flight [NumContexts];

always @(posedge clk) begin
  if (!rst_n) begin
    for (int lane = 0; lane < NumLanes; lane++) closure_quad_ctx[lane].delete();
    for (int c = 0; c < NumContexts; c++) closure_in_flight[c] = 0;
  end else begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (disp_valid[lane] && disp_ready[lane]) begin
        closure_quad_ctx[lane][disp[lane].tag] = NumContexts'(disp[lane].ctx);
        closure_in_flight[disp[lane].ctx]++;
      end
      if (ret_valid[lane] && ret_ready[lane] && closure_quad_ctx[lane].exists(ret[lane].tag)) begin
        closure_in_flight[closure_quad_ctx[lane][ret[lane].tag]]--;
        closure_quad_ctx[lane].delete(ret[lane].tag);
      end
    end
  end
end

always @(posedge clk) if (s_axil_bvalid && s_axil_bready) closure_last_b = cycle;

task automatic closure_tex_clear();
  for (int unit = 0; unit < NumTexUnits; unit++) closure_tex_ctx[unit].delete();
  for (int c = 0; c < NumContexts; c++) begin
    closure_tex_returns[c] = 0;
    closure_tex_nonzero[c] = 0;
  end
endtask

// BUS STATE
// Reads of a context outstanding at the memory model inside [base, limit].
function automatic int unsigned closure_reads_in(input int unsigned ctx, input addr_t base,
                                                 input addr_t limit);
  int unsigned count;
  count = 0;
  for (int i = 0; i < u_mem.rd_q[ctx].size(); i++) begin
    if (u_mem.rd_q[ctx][i].addr >= base && u_mem.rd_q[ctx][i].addr <= limit) count++;
  end
  return count;
endfunction

// Bytes of a texture with every level, rounded up to whole blocks.
function automatic addr_t closure_texture_bytes(input chr_scene_pkg::scene_texture_t texture);
  int unsigned block_w;
  int unsigned block_h;
  int unsigned width;
  int unsigned height;
  addr_t bytes;
  case (chr_ref_tex_pkg::tex_texel_bytes(texture.format))
    1: begin block_w = 8; block_h = 8; end
    2: begin block_w = 8; block_h = 4; end
    8: begin block_w = 4; block_h = 2; end
    default: begin block_w = 4; block_h = 4; end
  endcase
  width = texture.width;
  height = texture.height;
  bytes = 0;
  for (int level = 0; level < 13; level++) begin
    bytes += addr_t'(64 * ((width + block_w - 1) / block_w) * ((height + block_h - 1) / block_h));
    if (width == 1 && height == 1) break;
    width = (width > 1) ? width / 2 : 1;
    height = (height > 1) ? height / 2 : 1;
  end
  return bytes;
endfunction

// Texture line reads of a context outstanding at the memory model.
function automatic int unsigned closure_texture_reads(input int unsigned ctx,
                                                      input chr_scene_pkg::scene_t scene);
  int unsigned count;
  count = 0;
  foreach (scene.passes[p]) begin
    foreach (scene.passes[p].textures[t]) begin
      count += closure_reads_in(ctx, scene.passes[p].textures[t].base,
                                scene.passes[p].textures[t].base +
                                closure_texture_bytes(scene.passes[p].textures[t]) - 1);
    end
  end
  return count;
endfunction

// One textured rect whose only descriptor is valid or has a wrap mode of 3, in a format that
// lacks some channels.
function automatic chr_scene_pkg::scene_pass_t closure_format_pass(input logic [3:0] format,
                                                                   input bit bad,
                                                                   input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(32, 32);
  texture = chr_scene_pkg::texture_of_format(16, 16, format, seed);
  if (bad) texture.wrap_t = 2'd3;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 4, 4, 0, 1'b0, 1'b0, 1'b0)));
  chr_scene_pkg::add_rect(pass, 2, 2, 22, 18, 1, 0);
  return pass;
endfunction

// One tile of 160 small triangles, so that its stream spans several pages.
function automatic chr_scene_pkg::scene_pass_t closure_long_tile_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rng_t rng;
  rng = rng_seed(seed, 32'h10A6);
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF20_8040));
  pass.states.push_back(chr_scene_pkg::state_default(32'h8000_FF00));
  for (int k = 0; k < 160; k++) begin
    int x;
    int y;
    x = int'(rng_range(rng, 0, 28));
    y = int'(rng_range(rng, 0, 28));
    chr_scene_pkg::add_triangle(pass, render_tri(256 * x, 256 * y, 256 * (x + 3), 256 * y + 40,
                                                 256 * x + 90, 256 * (y + 3),
                                                 rng_next(rng) & 24'hFF_FFFF, k % 2));
  end
  return pass;
endfunction

// Every quad of a 64x64 target draws bilinear texels from one of two small textures, so that
// after the first lines the cache hits and the filter is busy every clock.
function automatic chr_scene_pkg::scene_pass_t closure_hit_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(64, 64);
  for (int i = 0; i < 2; i++) begin
    texture = chr_scene_pkg::texture_default(16, 16);
    texture.seed = seed + i;
    pass.textures.push_back(texture);
  end
  for (int s = 0; s < 4; s++) begin
    pass.states.push_back(texture_state(texture_constant(s % 2, 3 + s / 2, 3, 0, 1'b0, 1'b0,
                                                         1'b0)));
  end
  for (int layer = 0; layer < 3; layer++) texture_cells(pass, 32);
  return pass;
endfunction

// RUN HELPERS
// Builds one scene per context into a fresh image and models it.
task automatic closure_build(input chr_scene_pkg::scene_pass_t passes[NumContexts][$],
                             input addr_t heap_offset, output chr_ref_pkg::image_t image,
                             output chr_ref_pkg::image_t expected, output reg_ctx_t built[NumContexts],
                             output render_target_t targets[$]);
  image.delete();
  expected.delete();
  targets.delete();
  for (int c = 0; c < NumContexts; c++) begin
    reg_build(c, passes[c], heap_offset, image, expected, built[c]);
  end
  expected = image;
  for (int c = 0; c < NumContexts; c++) begin
    built[c].result = chr_ref_pkg::run_context(expected, built[c].ring);
    reg_targets(c, built[c], targets);
  end
endtask

task automatic closure_load(const ref chr_ref_pkg::image_t image, input reg_ctx_t built[NumContexts]);
  reg_ctx_t contexts[$];
  int unsigned ids[$];
  for (int c = 0; c < NumContexts; c++) begin
    contexts.push_back(built[c]);
    ids.push_back(c);
  end
  reg_load(image, contexts, ids);
  closure_tex_clear();
  u_mem.clear_log();
  u_shader.clear_stats();
endtask

// The targets of a context leave the compare, as after its fault or reset.
task automatic closure_forget(ref chr_ref_pkg::image_t expected, input reg_ctx_t built);
  foreach (built.scene.passes[p]) review_remove_target(expected, built.scene.passes[p]);
endtask

// One pass of a fresh scene in the context's own heap, checked against the model.
task automatic closure_recover(input int unsigned c, input int unsigned seed,
                               ref chr_ref_pkg::image_t expected, input string what);
  render_target_t targets[$];
  fresh_pass_run(c, random_scene_pass(seed, 40, 32, 30, 1'b0), ClosureRecoveryOffset, expected,
                 300_000, what, targets);
endtask

// Registers of a context after its reset: ring state, status, fault and counters cleared.
task automatic closure_expect_clean(input int unsigned c);
  render_expect_list('{ctx_reg(c, FAULT_CAUSE), ctx_reg(c, FAULT_ADDR), ctx_reg(c, IRQ_STATUS),
                       ctx_reg(c, RING_TAIL), ctx_reg(c, TILE_COUNT), ctx_reg(c, QUAD_COUNT),
                       ctx_reg(c, TEXEL_COUNT)},
                     '{32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0},
                     '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
                       32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF});
  check(irq[c] === 1'b0, $sformatf("ctx %0d: irq_o high after its reset", c));
  check(u_mem.outstanding_reads(c) == 0 && u_mem.outstanding_writes(c) == 0,
        $sformatf("ctx %0d has bursts outstanding after its reset", c));
endtask

// HARDWARE RESET RELEASE WITH AN ACCESS
// Releases the reset with a write of PRIO_BURST and a read of WEIGHT offered in the first
// clock, checks both, and writes PRIO_BURST back to its reset value.
task automatic closure_release_with_access(input string what);
  logic [31:0] value;
  logic [31:0] data;
  int write_resp;
  int read_resp;
  int unsigned ctx;
  bit offered;
  ctx = tb_random(0, NumContexts - 1);
  value = (rng_next(tb_rng) & 32'hFFFF) | 32'h1;
  u_axil.set_fast();
  fork
    u_axil.reg_write(32'(ctx_reg(ctx, PRIO_BURST)), value, 4'hF, write_resp);
    u_axil.reg_read(32'(ctx_reg(ctx, WEIGHT)), data, read_resp);
    begin
      hw_reset_release();
      @(posedge clk);
      offered = s_axil_awvalid && s_axil_wvalid && s_axil_arvalid;
      check(offered, $sformatf("%s: access not offered in the first clock", what));
    end
  join
  check(write_resp == RespOkay, $sformatf("%s: first write got %s", what, resp_name(write_resp)));
  check(read_resp == RespOkay && data == 32'd1,
        $sformatf("%s: first read of WEIGHT got %s 0x%08h", what, resp_name(read_resp), data));
  void'(predict_write(ctx_reg(ctx, PRIO_BURST), value, 4'hF));
  check_reg(ctx_reg(ctx, PRIO_BURST));
  write_reg(ctx_reg(ctx, PRIO_BURST), 32'h0);
  u_axil.set_timing(3, 0, 70, 70);
endtask

// TESTS
// Each context but the last draws from one descriptor with a wrap mode of 3, in a format that
// lacks channels (R8, RG8 or RGB565), and faults with BAD_DESC. Every texel return of those
// contexts must be zero, not the format's default of 1.0 for a missing alpha. The last
// context renders the valid descriptor of the same format beside them.
task automatic closure_zero_texels(output bit passed);
  logic [3:0] formats[3];
  chr_scene_pkg::scene_pass_t passes[NumContexts][$];
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t built[NumContexts];
  render_target_t targets[$];
  int unsigned bystander;
  int unsigned rounds;
  bit ok;

  set_budget(1_500_000);
  formats = '{FMT_R8, FMT_RG8, FMT_RGB565};
  bystander = NumContexts - 1;
  rounds = (NumContexts > 3) ? 1 : 3;
  for (int round = 0; round < rounds; round++) begin
    if (round > 0) hw_reset(tb_random(3, 20));
    for (int c = 0; c < NumContexts; c++) begin
      passes[c].delete();
      passes[c].push_back(closure_format_pass(formats[(round + c) % 3], c != bystander,
                                              700 + 10 * round + c));
    end
    closure_build(passes, RenderHeapOffset, image, expected, built, targets);
    for (int c = 0; c < NumContexts; c++) begin
      if (c == bystander) continue;
      check(built[c].result.fault_cause == FAULT_BAD_DESC,
            $sformatf("ctx %0d: the model gives fault %0d, not BAD_DESC", c,
                      built[c].result.fault_cause));
      closure_forget(expected, built[c]);
    end
    u_mem.set_latency(1, 60, 1, 60);
    u_shader.set_latency(0, 100);
    closure_load(image, built);
    for (int c = 0; c < NumContexts; c++) reg_program(c, built[c].ring, 32'h1, 1'b1);

    for (int c = 0; c < NumContexts; c++) begin
      if (c == bystander) begin
        ring_finish(c, built[c], 200_000);
      end else begin
        wait_reg(ctx_reg(c, IRQ_STATUS), 32'h2, 32'h2, 200_000, ok);
        if (!ok) fail($sformatf("ctx %0d: no fault reported", c));
        render_check_context(c, built[c].ring, built[c].result, 1'b0);
      end
    end
    wait_cycles(500);
    for (int c = 0; c < NumContexts; c++) begin
      note($sformatf("round %0d ctx %0d format %0d: %0d texel returns, %0d not zero", round, c,
                     formats[(round + c) % 3], closure_tex_returns[c], closure_tex_nonzero[c]));
      if (c == bystander) continue;
      check(closure_tex_returns[c] != 0,
            $sformatf("ctx %0d: no texel return of the faulting descriptor", c));
      check(closure_tex_nonzero[c] == 0,
            $sformatf("ctx %0d: %0d of %0d texel returns of an invalid descriptor are not zero",
                      c, closure_tex_nonzero[c], closure_tex_returns[c]));
    end
    check(closure_tex_nonzero[bystander] != 0, "the valid descriptor returned no texels");
    reg_texel_report();
    reg_compare(expected, targets, $sformatf("%s round %0d", test_name, round));
  end
  passed = (test_failures == 0);
endtask

// Context 0 is reset by CTRL.RESET while its texture requests stream through the filter,
// with the texel returns always accepted. Every return of context 0 that leaves HaltMargin
// clocks or more after the write response of CTRL.RESET must carry zero texels. The other
// contexts render exactly, and context 0 reads clean and renders again.
localparam longint unsigned HaltMargin = 4;

task automatic closure_halt_texels(output bit passed);
  chr_scene_pkg::scene_pass_t passes[NumContexts][$];
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t built[NumContexts];
  render_target_t targets[$];
  longint unsigned start;
  longint unsigned reset_at;
  int unsigned refused;
  int unsigned zero_after;
  bit ok;

  set_budget(3_000_000);
  zero_after = 0;
  for (int round = 0; round < 3; round++) begin
    if (round > 0) hw_reset(tb_random(3, 20));
    for (int c = 0; c < NumContexts; c++) begin
      passes[c].delete();
      if (c == 0) begin
        passes[c].push_back(closure_hit_pass(1200 + 10 * round));
      end else begin
        passes[c].push_back(random_scene_pass(1202 + 10 * round + c, 32, 32, 30, 1'b1));
      end
    end
    closure_build(passes, RenderHeapOffset, image, expected, built, targets);
    closure_forget(expected, built[0]);
    u_mem.set_latency(1, 40, 1, 40);
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    u_shader.set_latency(0, 60);
    u_shader.set_handshakes(100, 0, 0, 100);
    closure_load(image, built);
    closure_watch_ctx = 0;
    closure_watch_from = Never;
    closure_late_nonzero = 0;
    closure_late_zero = 0;
    render_texel_zero_ok = 1'b1;
    for (int c = 0; c < NumContexts; c++) reg_program(c, built[c].ring, 32'h1, 1'b1);

    // Reset once context 0 has a steady stream of texel returns
    start = cycle;
    while (closure_tex_returns[0] < 40 + 60 * round && cycle - start < 200_000) @(posedge clk);
    wait_cycles(tb_random(0, 7));
    write_reg(ctx_reg(0, CTRL), 32'h5);
    reset_at = closure_last_b;
    closure_watch_from = reset_at + HaltMargin;
    note($sformatf("round %0d: CTRL.RESET answered at clock %0d after %0d texel returns", round,
                   reset_at, closure_tex_returns[0]));
    head_writes_across_reset(0, 200_000, refused);
    closure_expect_clean(0);
    write_reg(ctx_reg(0, RING_HEAD), 32'h0);
    note($sformatf("round %0d: %0d returns of ctx 0 from %0d clocks after the reset, %0d with texels",
                   round, closure_late_zero + closure_late_nonzero, HaltMargin,
                   closure_late_nonzero));
    check(closure_late_nonzero == 0,
          $sformatf("round %0d: %0d texel returns of ctx 0 were not zero %0d or more clocks after its reset",
                    round, closure_late_nonzero, HaltMargin));
    zero_after += closure_late_zero;
    closure_watch_from = Never;

    for (int c = 1; c < NumContexts; c++) ring_finish(c, built[c], 400_000);
    reg_texel_report();
    reg_compare(expected, targets, $sformatf("%s round %0d", test_name, round));
    u_shader.set_random_mode();
    closure_recover(0, 1250 + round, expected,
                    $sformatf("%s round %0d ctx 0 after its reset", test_name, round));
  end
  check(zero_after != 0, "no texel return of ctx 0 left after its reset");
  passed = (test_failures == 0);
endtask

// A ring whose first read faults with the cause given: outside the context's window for
// WIN_READ, or answered with SLVERR for AXI_READ. Each round takes its own 1 KiB.
task automatic closure_fault_ring(input int unsigned c, input int unsigned round,
                                  input fault_cause_e cause, output addr_t ring_base);
  pass_t pass;
  if (cause == FAULT_WIN_READ) begin
    ring_base = OutsideBase + addr_t'(32'h1_0000 * c + 32'h400 * round);
  end else begin
    ring_base = region(c) + RingOffset + addr_t'(32'h400 * round);
    u_mem.add_error_range(ring_base, ring_base + 64 * 4 - 1, 1'b1, 1'b0, 2'(RespSlvErr));
  end
  ctx_window(c, 0, region(c), region(c) + RegionSize - 1, 1'b1, 1'b1);
  render_write_list('{ctx_reg(c, RING_BASE), ctx_reg(c, RING_SIZE), ctx_reg(c, IRQ_ENABLE),
                      ctx_reg(c, CTRL)},
                    '{ring_base, 32'd2, 32'h3, 32'h1});
  pass = default_pass(c, 32, 32);
  put_empty_tiles(pass, 1'b0);
  if (cause == FAULT_AXI_READ) ring_put(c, 0, pass_words(pass));
endtask

// Every context's ring faults on its first read, WIN_READ for a ring outside its windows and
// AXI_READ for one that gets SLVERR, with the doorbells back to back. The read latency moves
// from round to round, so that error responses land in the clocks of the other contexts'
// window faults. Each context must keep its own first fault.
task automatic closure_fault_pairs(output bit passed);
  addr_t ring_base[NumContexts];
  fault_cause_e cause[NumContexts];
  int unsigned order[NumContexts];
  int unsigned latency;
  bit ok;

  set_budget(1_500_000);
  for (int round = 0; round < 16; round++) begin
    if (round > 0) hw_reset(tb_random(3, 20));
    latency = 1 + round;
    u_mem.set_latency(latency, latency, latency, latency);
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    u_axil.set_fast();
    for (int c = 0; c < NumContexts; c++) begin
      cause[c] = ((c + round) % 2 == 0) ? FAULT_WIN_READ : FAULT_AXI_READ;
      closure_fault_ring(c, round, cause[c], ring_base[c]);
      order[c] = c;
    end
    for (int i = NumContexts - 1; i > 0; i--) begin
      int unsigned pick;
      int unsigned held;
      pick = tb_random(0, i);
      held = order[i];
      order[i] = order[pick];
      order[pick] = held;
    end
    foreach (order[i]) ring_doorbell(order[i], 1);

    for (int c = 0; c < NumContexts; c++) begin
      wait_irq(c, 20_000, ok);
      expect_fault(c, cause[c], 0);
      expect_reg(ctx_reg(c, FAULT_ADDR), ring_base[c], 32'hFFFF_FFFF);
    end
    u_mem.clear_errors();
    u_axil.set_timing(3, 0, 70, 70);
  end

  // A faulted context runs again after its reset
  recover_context(tb_random(0, NumContexts - 1));
  passed = (test_failures == 0);
endtask

// Waits, at most timeout clocks, for a clock with quads in flight, texture line reads of
// context 0 outstanding and a write burst half sent. While the first two hold, the memory
// model stops a write burst at its first beat, so that a store that starts then stays half
// sent until the clock is seen, whatever the block's own timing.
localparam int unsigned ClosureSlowRead = 1_000;  // clocks

task automatic closure_busy_wait(input chr_scene_pkg::scene_t scene, input longint unsigned timeout,
                                 output bit quads, output bit misses, output bit half_sent);
  longint unsigned start;
  start = cycle;
  while (cycle - start < timeout) begin
    @(posedge clk);
    quads = u_shader.in_flight() != 0;
    misses = closure_texture_reads(0, scene) != 0;
    half_sent = u_mem.w_beats_current != 0;
    if (quads && misses && half_sent) break;
    u_mem.hold_write_data(quads && misses);
  end
endtask

// Hardware reset with quads in flight, texture misses outstanding and a write burst half
// sent (rounds 0 and 1), and with a preemption save in progress (round 2). An access is
// offered in the first clock after the release, every register reads its reset value, and
// a fresh scene on every context then matches the model.
task automatic closure_reset_busy(output bit passed);
  chr_scene_pkg::scene_pass_t passes[NumContexts][$];
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t built[NumContexts];
  render_target_t targets[$];
  longint unsigned start;
  bit quads;
  bit misses;
  bit half_sent;
  bit saving;

  set_budget(3_000_000);
  for (int round = 0; round < 3; round++) begin
    check_ports_in_reset = 1'b1;
    quads = 1'b0;
    misses = 1'b0;
    half_sent = 1'b0;
    saving = 1'b0;
    if (round < 2) begin
      for (int c = 0; c < NumContexts; c++) begin
        passes[c].delete();
        if (c == 0) begin
          chr_scene_pkg::scene_pass_t miss;
          miss = miss_texture_pass(800 + 10 * round);
          chr_scene_pkg::add_rect(miss, 0, 0, 64, 16, 1, 0);
          chr_scene_pkg::add_rect(miss, 0, 0, 64, 16, 1, 1);
          passes[c].push_back(miss);
        end else begin
          passes[c].push_back(random_scene_pass(800 + 10 * round + c, 64, 32, 30, c % 2 == 0));
        end
      end
      closure_build(passes, RenderHeapOffset, image, expected, built, targets);
      u_mem.set_latency(100, 400, 20, 200);
      u_mem.set_backpressure(0, 30, 0, 20, 20);
      u_shader.set_latency(50, 400);

      // Context 0 draws two layers over the top half of its target that miss in the texture
      // cache on nearly every quad, and its reads are slow, so that its misses stay
      // outstanding while the other contexts' tiles drain and store
      u_mem.set_id_latency(0, ClosureSlowRead, 0);
      closure_load(image, built);
      for (int c = 0; c < NumContexts; c++) reg_program(c, built[c].ring, 32'h1, 1'b1);
      closure_busy_wait(built[0].scene, 300_000, quads, misses, half_sent);
    end else begin
      preempt_setup_t setup;
      chr_scene_pkg::scene_pass_t victim_passes[$];
      chr_scene_pkg::scene_pass_t priority_passes[$];
      bit ok;
      preempt_timing(3_000_000, 10, 200, 10, 100, 600);
      victim_passes.push_back(preempt_victim_pass(830 + test_seed % 1000, 64, 64, 12, 1'b0));
      priority_passes.push_back(random_scene_pass(831, 64, 32, 20, 1'b0));
      preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);
      preempt_ring(setup.preemptor.ring.ring_head, 400, 50, ok);
      start = cycle;
      while (ok && cycle - start < 50_000 && !saving) begin
        @(posedge clk);
        saving = preempt_saves.size() != 0 && preempt_save_landed < SaveAreaBytes;
      end
      quads = u_shader.in_flight() != 0;
      half_sent = u_mem.w_beats_current != 0;
      check(saving, "round 2: no save in progress to reset");
      preempt_watch = 1'b0;
    end
    note($sformatf("round %0d: reset at clock %0d with quads in flight %0b, texture reads %0b, a burst half sent %0b, a save in progress %0b",
                   round, cycle, quads, misses, half_sent, saving));
    if (round < 2) begin
      check(quads && misses && half_sent,
            $sformatf("round %0d: the reset found no quads in flight, texture misses and a burst half sent at once",
                      round));
    end

    hw_reset_assert();
    u_mem.hold_write_data(1'b0);
    wait_cycles(tb_random(2, 12));
    closure_release_with_access($sformatf("round %0d", round));
    check_ports_in_reset = 1'b0;
    check(u_mem.idle(), "memory model still holds bursts after the reset");
    check(u_shader.idle(), "shader model still holds quads after the reset");
    expect_all_reset_values($sformatf("round %0d after the reset", round));
    u_mem.clear_windows();
    u_mem.clear_errors();
    u_mem.clear_latency_overrides();
    render_texel_check = 1'b0;

    // A fresh scene on every context
    for (int c = 0; c < NumContexts; c++) begin
      passes[c].delete();
      passes[c].push_back(random_scene_pass(850 + 10 * round + c, 32, 32, 30, c % 2 == 1));
    end
    closure_build(passes, RenderHeapOffset, image, expected, built, targets);
    u_mem.set_latency(1, 200, 1, 200);
    u_shader.set_latency(0, 300);
    closure_load(image, built);
    for (int c = 0; c < NumContexts; c++) reg_program(c, built[c].ring, 32'h1, 1'b1);
    for (int c = 0; c < NumContexts; c++) ring_finish(c, built[c], 400_000);
    reg_texel_report();
    reg_compare(expected, targets, $sformatf("%s round %0d after the reset", test_name, round));
    hw_reset(tb_random(3, 20));
  end
  passed = (test_failures == 0);
endtask

// Each context in turn is reset while every context renders, with its quads in flight and
// texture misses outstanding. Writes to it are offered back to back until accepted, so the
// first lands in the clock the reset ends. The other contexts' images match the model byte
// for byte, and the reset context reads clean and renders a fresh pass.
task automatic closure_reset_ctx_busy(output bit passed);
  chr_scene_pkg::scene_pass_t passes[NumContexts][$];
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t built[NumContexts];
  render_target_t targets[$];
  longint unsigned start;
  int unsigned refused;
  bit quads;
  bit misses;

  set_budget(4_000_000);
  for (int victim = 0; victim < NumContexts; victim++) begin
    if (victim > 0) hw_reset(tb_random(3, 20));
    for (int c = 0; c < NumContexts; c++) begin
      passes[c].delete();
      if (c == victim) begin
        passes[c].push_back(random_scene_pass(900 + 10 * victim + c, 64, 32, 30, 1'b1));
        passes[c].push_back(random_scene_pass(905 + 10 * victim, 32, 32, 30, 1'b1));
      end else begin
        passes[c].push_back(random_scene_pass(900 + 10 * victim + c, 32, 32, 30, 1'b1));
      end
    end
    closure_build(passes, RenderHeapOffset, image, expected, built, targets);
    closure_forget(expected, built[victim]);
    u_mem.set_latency(100, 400, 20, 200);
    u_mem.set_backpressure(0, 20, 0, 20, 20);
    u_shader.set_latency(50, 400);
    closure_load(image, built);
    render_texel_zero_ok = 1'b1;
    for (int c = 0; c < NumContexts; c++) reg_program(c, built[c].ring, 32'h1, 1'b1);

    start = cycle;
    quads = 1'b0;
    misses = 1'b0;
    while (cycle - start < 300_000 && !(quads && misses)) begin
      @(posedge clk);
      quads = closure_in_flight[victim] != 0;
      misses = closure_texture_reads(victim, built[victim].scene) != 0;
    end
    note($sformatf("ctx %0d reset at clock %0d, quads in flight %0b, texture reads outstanding %0b",
                   victim, cycle, quads, misses));
    check(quads && misses, $sformatf("ctx %0d: the reset found no quads in flight with texture misses",
                                     victim));
    write_reg(ctx_reg(victim, CTRL), 32'h5);
    head_writes_across_reset(victim, 200_000, refused);
    check(refused > 0, $sformatf("ctx %0d: no write was refused during its reset", victim));
    closure_expect_clean(victim);
    write_reg(ctx_reg(victim, RING_HEAD), 32'h0);

    for (int c = 0; c < NumContexts; c++) begin
      if (c != victim) ring_finish(c, built[c], 600_000);
    end
    reg_texel_report();
    reg_compare(expected, targets, $sformatf("%s ctx %0d reset", test_name, victim));
    closure_recover(victim, 950 + victim, expected,
                    $sformatf("%s ctx %0d after its reset", test_name, victim));
  end
  passed = (test_failures == 0);
endtask

// The victim of a preemption is reset by CTRL.RESET while its save is being written. The
// save is discarded, the priority pass completes exactly, and the victim's next pass starts
// from a cleared state without reading the save area.
task automatic closure_reset_ctx_save(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  longint unsigned start;
  int unsigned refused;
  bit saving;
  bit ok;

  preempt_timing(1_500_000, 10, 200, 10, 100, 600);
  victim_passes.push_back(preempt_victim_pass(961 + test_seed % 1000, 64, 64, 12, 1'b0));
  priority_passes.push_back(random_scene_pass(962, 64, 64, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);
  preempt_ring(setup.preemptor.ring.ring_head, 400, 50, ok);
  saving = 1'b0;
  start = cycle;
  while (ok && !saving && cycle - start < 50_000) begin
    @(posedge clk);
    saving = preempt_saves.size() != 0 && preempt_save_landed < SaveAreaBytes;
  end
  check(saving, "no save in progress to reset");
  note($sformatf("victim reset at clock %0d with %0d of %0d save bytes landed", cycle,
                 preempt_save_landed, SaveAreaBytes));
  write_reg(ctx_reg(PreemptVictim, CTRL), 32'h5);
  head_writes_across_reset(PreemptVictim, 200_000, refused);
  check(refused > 0, "no write was refused during the victim's reset");
  write_reg(ctx_reg(PreemptVictim, RING_HEAD), 32'h0);

  ring_finish(PreemptPriority, setup.preemptor, 300_000);
  closure_forget(setup.expected, setup.victim);
  reg_compare(setup.expected, setup.targets, $sformatf("%s before the victim's next pass",
                                                       test_name));
  preempt_recover(setup, PreemptVictim, 963, 1'b0);
  check(preempt_read_bytes(0, cycle) == 0,
        $sformatf("%0d bytes of the discarded save were read back", preempt_read_bytes(0, cycle)));
  reg_texel_report();
  passed = (test_failures == 0);
endtask

// Context 1 textures from a texture whose lines get SLVERR, read while its quads wait for
// the miss. It faults with AXI_READ at an address of the failed burst, its waiting quads
// retire, and the other contexts render exactly. After its reset it renders again.
task automatic closure_tex_axi_error(output bit passed);
  chr_scene_pkg::scene_pass_t passes[NumContexts][$];
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  reg_ctx_t built[NumContexts];
  render_target_t targets[$];
  chr_scene_pkg::scene_pass_t textured;
  addr_t error_first;
  addr_t error_last;
  logic [31:0] fault_addr;
  longint unsigned start;
  bit waiting;
  bit found;
  bit ok;

  set_budget(1_500_000);
  for (int c = 0; c < NumContexts; c++) begin
    passes[c].delete();
    passes[c].push_back(random_scene_pass(1000 + c, 64, 32, 30, 1'b1));
  end
  closure_build(passes, RenderHeapOffset, image, expected, built, targets);
  closure_forget(expected, built[1]);
  textured = built[1].scene.passes[0];
  check(textured.textures.size() != 0, "ctx 1's pass has no texture");

  u_mem.set_latency(50, 300, 20, 200);
  u_mem.set_backpressure(0, 20, 0, 20, 20);
  u_shader.set_latency(20, 300);
  closure_load(image, built);
  render_texel_zero_ok = 1'b1;
  foreach (textured.textures[t]) begin
    note($sformatf("SLVERR on every read of ctx 1's texture %0d at 0x%08h, %0d bytes", t,
                   textured.textures[t].base, closure_texture_bytes(textured.textures[t])));
    u_mem.add_error_range(textured.textures[t].base,
                          textured.textures[t].base + closure_texture_bytes(textured.textures[t]) - 1,
                          1'b1, 1'b0, 2'(RespSlvErr));
  end
  for (int c = 0; c < NumContexts; c++) reg_program(c, built[c].ring, 32'h1, 1'b1);

  // The error must find quads of ctx 1 waiting for texels
  waiting = 1'b0;
  start = cycle;
  while (!waiting && irq[1] !== 1'b1 && cycle - start < 200_000) begin
    @(posedge clk);
    waiting = closure_texture_reads(1, built[1].scene) != 0 && closure_in_flight[1] != 0;
  end
  check(waiting, "no texture read of ctx 1 was outstanding with its quads in flight");
  wait_reg(ctx_reg(1, IRQ_STATUS), 32'h2, 32'h2, 200_000, ok);
  if (!ok) fail("ctx 1: no fault reported");

  for (int c = 0; c < NumContexts; c++) if (c != 1) ring_finish(c, built[c], 600_000);
  expect_reg(ctx_reg(1, FAULT_CAUSE), 32'(FAULT_AXI_READ), 32'hF);
  expect_reg(ctx_reg(1, IRQ_STATUS), 32'h2, 32'h2);
  check(irq[1] === 1'b1, "ctx 1: irq_o low after its fault");
  read_reg(ctx_reg(1, FAULT_ADDR), fault_addr);
  found = first_error_read(1, error_first, error_last);
  check(found, "no read of ctx 1 got the error response");
  if (found) begin
    check(fault_addr >= error_first && fault_addr <= error_last,
          $sformatf("FAULT_ADDR 0x%08h, the first failed burst spans 0x%08h to 0x%08h",
                    fault_addr, error_first, error_last));
  end
  wait_cycles(2000);
  check(closure_in_flight[1] == 0, "quads of ctx 1 never returned after its fault");
  check(u_mem.outstanding_reads(1) == 0, "reads of the faulted context left unanswered");
  reg_texel_report();
  reg_compare(expected, targets, $sformatf("%s before the reset", test_name));

  u_mem.clear_errors();
  ctx_reset(1, 200_000, ok);
  closure_expect_clean(1);
  write_reg(ctx_reg(1, RING_HEAD), 32'h0);
  closure_recover(1, 1010, expected, $sformatf("%s after the reset", test_name));
  passed = (test_failures == 0);
endtask

// The priority context's window 0 ends inside the stream of its only tile, so a stream read
// in mid-tile faults with WIN_READ while the victim is stopped, drained and saved. The victim
// is restored and completes exactly.
task automatic closure_prio_window_fault(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  addr_t stream;
  addr_t limit;
  int unsigned records;
  logic [31:0] fault_addr;
  longint unsigned stop_cycle;
  longint unsigned beat_last;
  longint unsigned fault_cycle;
  bit ok;

  preempt_timing(1_500_000, 10, 150, 10, 300, 900);
  victim_passes.push_back(preempt_victim_pass(1101 + test_seed % 1000, 64, 64, 6, 1'b0));
  priority_passes.push_back(closure_long_tile_pass(1102));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);

  // The window ends a whole number of 4 KiB pages into tile 0's stream
  stream = chr_ref_pkg::image_word(setup.image, setup.preemptor.scene.passes[0].tile_table);
  records = chr_ref_pkg::image_word(setup.image, setup.preemptor.scene.passes[0].tile_table + 4)
            & 32'hFFFF;
  limit = ((stream + addr_t'(64 * records / 2)) & ~addr_t'(32'hFFF)) - 1;
  check(limit > stream + 64 * 8 && limit < stream + addr_t'(64 * records),
        $sformatf("tile 0's stream of %0d records at 0x%08h has no page boundary inside", records,
                  stream));
  note($sformatf("priority stream of %0d records at 0x%08h, window 0 ends at 0x%08h", records,
                 stream, limit));
  ctx_window(PreemptPriority, 0, region(PreemptPriority), limit, 1'b1, 1'b1);

  preempt_skip_first = 1'b0;
  preempt_ring(setup.preemptor.ring.ring_head, 400, 50, ok);
  preempt_skip_first = 1'b1;
  stop_cycle = ok ? preempt_stops[$].cycle : cycle;
  fault_cycle = 0;
  while (fault_cycle == 0 && cycle - stop_cycle <= 100_000) begin
    @(posedge clk);
    if (irq[PreemptPriority] === 1'b1) fault_cycle = cycle;
  end
  check(fault_cycle != 0, "priority: no fault reported");
  preempt_wait_saved(stop_cycle, 100_000, beat_last, ok);
  if (ok && fault_cycle != 0) begin
    note($sformatf("priority fault %0d clocks after the stop, save ended %0d clocks after the stop",
                   fault_cycle - stop_cycle, beat_last - stop_cycle));
  end

  render_expect_list('{ctx_reg(PreemptPriority, FAULT_CAUSE), ctx_reg(PreemptPriority, IRQ_STATUS)},
                     '{32'(FAULT_WIN_READ), 32'h2}, '{32'hF, 32'h2});
  check(irq[PreemptPriority] === 1'b1, "priority: irq_o low after its fault");
  read_reg(ctx_reg(PreemptPriority, FAULT_ADDR), fault_addr);
  check(fault_addr > limit - 4096 && fault_addr <= limit + 1 && fault_addr % AxiBeatBytes == 0,
        $sformatf("FAULT_ADDR 0x%08h, window 0 ends at 0x%08h", fault_addr, limit));
  closure_forget(setup.expected, setup.preemptor);
  ring_finish(PreemptVictim, setup.victim, 400_000);
  preempt_check_restored(setup, 1'b1, 1'b1);

  ctx_reset(PreemptPriority, 100_000, ok);
  closure_expect_clean(PreemptPriority);
  write_reg(ctx_reg(PreemptPriority, RING_HEAD), 32'h0);
  closure_recover(PreemptPriority, 1103, setup.expected,
                  $sformatf("%s priority context after its reset", test_name));
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic closure_test_names(output string names[$]);
  names = '{
    "closure_zero_texels",
    "closure_halt_texels",
    "closure_fault_pairs",
    "closure_reset_busy",
    "closure_reset_ctx_busy",
    "closure_reset_ctx_save",
    "closure_tex_axi_error",
    "closure_prio_window_fault"
  };
endtask

task automatic run_closure_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "closure_zero_texels": closure_zero_texels(passed);
    "closure_halt_texels": closure_halt_texels(passed);
    "closure_fault_pairs": closure_fault_pairs(passed);
    "closure_reset_busy": closure_reset_busy(passed);
    "closure_reset_ctx_busy": closure_reset_ctx_busy(passed);
    "closure_reset_ctx_save": closure_reset_ctx_save(passed);
    "closure_tex_axi_error": closure_tex_axi_error(passed);
    "closure_prio_window_fault": closure_prio_window_fault(passed);
    default: found = 1'b0;
  endcase
  preempt_watch = 1'b0;
  preempt_skip_first = 1'b1;
  render_texel_check = 1'b0;
  closure_watch_from = Never;
  u_mem.clear_latency_overrides();
  u_mem.clear_errors();
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
