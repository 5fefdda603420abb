// TEXTURE ISOLATION TESTS
// Requests go on texture unit 0 directly, through the shader-core model's queues, once each
// context has started a flat pass that holds its textures.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam logic [TexTagWidth-1:0] TexIsoTagBase = 16'hC000;
localparam int unsigned TexIsoTags = 16384;
localparam int unsigned TexIsoUnit = 0;
localparam longint unsigned TexIsoBudget = 400_000;

// Bounds of the measured context beside the flooding one
localparam longint unsigned TexIsoWorstSlack = 40;  // clocks over the worst alone
localparam real TexIsoMeanSlack = 8.0;  // clocks over the mean alone

typedef struct {
  int unsigned     ctx;
  int unsigned     phase;
  longint unsigned latency;
} tex_iso_return_t;

// MONITOR
bit                  tex_iso_watch;
int unsigned         tex_iso_phase;  // label of the returns being collected
longint unsigned     tex_iso_queued [logic [TexTagWidth-1:0]];
int unsigned         tex_iso_phase_of [logic [TexTagWidth-1:0]];
logic [TexTagWidth-1:0] tex_iso_order [NumContexts][$];  // request order per context
tex_iso_return_t     tex_iso_returns[$];
int unsigned         tex_iso_tag_next;
int unsigned         tex_iso_order_errors;
longint unsigned     tex_iso_hold_clocks;  // clocks with the cache's age count stopped
longint unsigned     tex_iso_full_clocks;  // clocks with context 1's step queue full

always @(posedge clk) begin
  if (rst_n && tex_iso_watch) begin
    if (tex_req_take[TexIsoUnit] && tex_iso_queued.exists(tex_req[TexIsoUnit].tag)) begin
      tex_iso_order[tex_req[TexIsoUnit].ctx].push_back(tex_req[TexIsoUnit].tag);
    end
    if (tex_rsp_valid[TexIsoUnit] && tex_rsp_ready[TexIsoUnit] &&
        tex_iso_queued.exists(tex_rsp[TexIsoUnit].tag)) begin
      tex_iso_return_t item;
      logic [TexTagWidth-1:0] tag;
      int unsigned ctx;
      tag = tex_rsp[TexIsoUnit].tag;
      ctx = 0;
      for (int c = 0; c < NumContexts; c++) begin
        for (int i = 0; i < tex_iso_order[c].size(); i++) begin
          if (tex_iso_order[c][i] == tag) ctx = c;
        end
      end
      if (tex_iso_order[ctx].size() == 0 || tex_iso_order[ctx][0] != tag) begin
        tex_iso_order_errors++;
        if (tex_iso_order_errors <= 4) begin
          $display("[%0t] %s: tag %0h of ctx %0d returned out of its context's order", $time,
                   test_name, tag, ctx);
        end
      end
      for (int i = 0; i < tex_iso_order[ctx].size(); i++) begin
        if (tex_iso_order[ctx][i] == tag) begin
          tex_iso_order[ctx].delete(i);
          break;
        end
      end
      item.ctx = ctx;
      item.phase = tex_iso_phase_of[tag];
      item.latency = cycle - tex_iso_queued[tag];
      tex_iso_returns.push_back(item);
      tex_iso_queued.delete(tag);
      tex_iso_phase_of.delete(tag);
    end
    if (u_dut.g_tex[TexIsoUnit].u_tex_unit.u_cache.age_hold) tex_iso_hold_clocks++;
    if (u_dut.g_tex[TexIsoUnit].u_tex_unit.u_addr.u_texel.owed_q[1] ==
        chr_tex_pkg::TexStepInDepth) begin
      tex_iso_full_clocks++;
    end
  end
end

task automatic tex_iso_watch_start();
  tex_iso_queued.delete();
  tex_iso_phase_of.delete();
  for (int c = 0; c < NumContexts; c++) tex_iso_order[c].delete();
  tex_iso_returns.delete();
  tex_iso_order_errors = 0;
  tex_iso_hold_clocks = 0;
  tex_iso_full_clocks = 0;
  tex_iso_phase = 0;
  tex_iso_watch = 1'b1;
endtask

// REQUESTS
// A bilinear request at level 0 whose quad spans one texel each way from texel (x, y) of a
// texture of the given size, so that it reads the lines around that texel.
function automatic tex_req_t tex_iso_request(input int unsigned ctx, input int unsigned desc,
                                             input int unsigned size, input real x,
                                             input real y);
  tex_req_t request;
  request.tag = '0;
  request.ctx = ctx_t'(ctx);
  request.desc = 8'(desc);
  request.explicit_lod = 1'b1;
  request.lod = '0;
  for (int p = 0; p < 4; p++) begin
    request.s[p] = chr_ref_tex_pkg::tex_real_to_fp32((x + real'(p & 1)) / real'(size));
    request.t[p] = chr_ref_tex_pkg::tex_real_to_fp32((y + real'(p >> 1)) / real'(size));
  end
  return request;
endfunction

// Queues a request in the shader-core model after the clock edge, with a tag that belongs to
// no quad.
task automatic tex_iso_send(input tex_req_t request);
  logic [TexTagWidth-1:0] tag;
  tag = TexIsoTagBase + 16'(tex_iso_tag_next % TexIsoTags);
  tex_iso_tag_next++;
  request.tag = tag;
  @(negedge clk);
  tex_iso_queued[tag] = cycle;
  tex_iso_phase_of[tag] = tex_iso_phase;
  u_shader.tex_owner[TexIsoUnit][tag] = '{0, 64'hFFFF_FFFF_FFFF_FFFF};
  u_shader.tex_issue_q[TexIsoUnit][request.ctx].push_back(request);
endtask

task automatic tex_iso_wait_answers(input longint unsigned timeout);
  longint unsigned start;
  start = cycle;
  while (tex_iso_queued.num() != 0 && cycle - start < timeout) @(posedge clk);
  check(tex_iso_queued.num() == 0, $sformatf("%0d direct requests not answered in %0d clocks",
                                             tex_iso_queued.num(), timeout));
endtask

// Latency of the returns of one context and phase, past the first skip of them.
task automatic tex_iso_latency(input int unsigned ctx, input int unsigned phase,
                               input int unsigned skip, output int unsigned count,
                               output longint unsigned worst, output real mean);
  int unsigned seen;
  real sum;
  count = 0;
  worst = 0;
  seen = 0;
  sum = 0.0;
  foreach (tex_iso_returns[i]) begin
    if (tex_iso_returns[i].ctx != ctx || tex_iso_returns[i].phase != phase) continue;
    seen++;
    if (seen <= skip) continue;
    count++;
    sum += real'(tex_iso_returns[i].latency);
    if (tex_iso_returns[i].latency > worst) worst = tex_iso_returns[i].latency;
  end
  mean = (count == 0) ? 0.0 : sum / real'(count);
endtask

// Checks the measured phase of a context against its reference phase.
task automatic tex_iso_compare(input int unsigned ctx, input int unsigned reference,
                               input int unsigned measured, input int unsigned skip,
                               input int unsigned expected, input string what);
  int unsigned ref_count;
  int unsigned count;
  longint unsigned ref_worst;
  longint unsigned worst;
  real ref_mean;
  real mean;
  tex_iso_latency(ctx, reference, skip, ref_count, ref_worst, ref_mean);
  tex_iso_latency(ctx, measured, skip, count, worst, mean);
  note($sformatf("ctx %0d without the flooding context: %0d returns, latency mean %0.1f, worst %0d",
                 ctx, ref_count, ref_mean, ref_worst));
  note($sformatf("ctx %0d %s: %0d returns, latency mean %0.1f, worst %0d", ctx, what, count,
                 mean, worst));
  check(ref_count == expected && count == expected,
        $sformatf("ctx %0d: %0d and %0d returns measured, %0d sent", ctx, ref_count, count,
                  expected));
  check(worst <= ref_worst + TexIsoWorstSlack,
        $sformatf("ctx %0d %s: worst latency %0d, %0d without it", ctx, what, worst, ref_worst));
  check(mean <= ref_mean + TexIsoMeanSlack,
        $sformatf("ctx %0d %s: mean latency %0.1f, %0.1f without it", ctx, what, mean, ref_mean));
endtask

// SETUP
// Every context in use runs one flat pass that holds its textures, which sets its descriptor
// table. The texel monitor checks every return against the model.
task automatic tex_iso_start(input chr_scene_pkg::scene_texture_t textures[NumContexts][$],
                             input bit active[NumContexts], input int unsigned seed);
  render_setup_t setup;
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::ref_ctx_t rings[NumContexts];
  chr_ref_pkg::ref_result_t result;
  render_target_t targets[$];
  int unsigned mismatches;
  bit ok;

  setup = render_setup_new();
  for (int c = 0; c < NumContexts; c++) begin
    chr_scene_pkg::scene_pass_t pass;
    if (!active[c]) continue;
    pass = chr_scene_pkg::pass_default(32, 32);
    pass.seed = seed + c;
    for (int i = 0; i < textures[c].size(); i++) pass.textures.push_back(textures[c][i]);
    pass.states.push_back(chr_scene_pkg::state_default(32'hFF20_4060 + 32'(c)));
    chr_scene_pkg::add_rect(pass, 0, 0, 32, 32, 1, 0);
    render_add_pass(setup, pass, c);
  end
  for (int c = 0; c < NumContexts; c++) begin
    if (active[c]) rings[c] = chr_scene_pkg::build_scene(image, setup.scenes[c], c);
  end
  expected = image;
  for (int c = 0; c < NumContexts; c++) begin
    if (!active[c]) continue;
    result = chr_ref_pkg::run_context(expected, rings[c]);
    check(result.fault_cause == FAULT_NONE && result.texel_count_max == 0,
          $sformatf("ctx %0d: the flat pass faults or samples in the model", c));
  end
  render_targets(setup, targets);
  set_budget(TexIsoBudget);

  models_benchmark_mode(40, 100);
  render_load(image);
  render_texel_image = image;
  for (int c = 0; c < NumContexts; c++) begin
    render_texel_desc[c].delete();
    if (active[c]) render_texel_desc[c].push_back(setup.scenes[c].passes[0].tex_desc_base);
  end
  render_texel_checked = 0;
  render_texel_errors = 0;
  render_texel_check = 1'b1;
  render_texel_zero_ok = 1'b0;
  render_current_targets = targets;
  render_program(setup, rings);
  for (int c = 0; c < NumContexts; c++) begin
    if (active[c]) wait_ring_tail(c, rings[c].ring_head, 50_000, ok);
  end
  render_compare(expected, targets, test_name, mismatches);
  check(mismatches == 0, $sformatf("%0d bytes of the flat passes differ from the model",
                                   mismatches));
  tex_iso_tag_next = 0;
  tex_iso_watch_start();
endtask

task automatic tex_iso_finish();
  tex_iso_watch = 1'b0;
  render_texel_check = 1'b0;
  check(tex_iso_order_errors == 0, $sformatf("%0d returns out of their context's order",
                                             tex_iso_order_errors));
  if (render_texel_errors != 0 || render_texel_checked != tex_iso_returns.size()) begin
    fail($sformatf("%0d of %0d texel returns differ from the model, %0d returns seen",
                   render_texel_errors, render_texel_checked, tex_iso_returns.size()));
  end
endtask

// Requests of a context on a texture of size texels that stays in the cache once read, one
// every gap clocks, over its texels in turn.
task automatic tex_iso_hits(input int unsigned ctx, input int unsigned size,
                            input int unsigned count, input int unsigned gap);
  for (int unsigned i = 0; i < count; i++) begin
    tex_iso_send(tex_iso_request(ctx, 0, size, real'(i % size) + 0.5,
                                 real'((i / size) % size) + 0.5));
    if (gap > 1) wait_cycles(gap - 1);
  end
endtask

// PORT
// Context 0 floods the port with requests of one cold descriptor, each read of its ID taking
// TexIsoSlowRead clocks, so that well over 16 of them wait for the descriptor and then for
// their lines. Context 1 samples a texture that stays in the cache, and its measured requests
// end before the descriptor read alone.
localparam int unsigned TexIsoSlowRead = 1500;
localparam int unsigned TexIsoFlood = 96;
localparam int unsigned TexIsoMeasured = 160;

task automatic tex_iso_port(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  bit active[NumContexts];
  for (int c = 0; c < NumContexts; c++) active[c] = (c < 2);
  textures[0].push_back(chr_scene_pkg::texture_default(64, 64));
  textures[1].push_back(chr_scene_pkg::texture_default(16, 16));
  tex_iso_start(textures, active, 511);

  // Every line of context 1's texture, then context 1 alone
  tex_iso_hits(1, 16, 256, 1);
  tex_iso_wait_answers(20_000);
  tex_iso_phase = 1;
  tex_iso_hits(1, 16, TexIsoMeasured, 4);
  tex_iso_wait_answers(20_000);

  // Context 1 beside the flood
  u_mem.set_id_latency(0, TexIsoSlowRead, TexIsoSlowRead);
  tex_iso_phase = 2;
  for (int unsigned i = 0; i < TexIsoFlood; i++) begin
    tex_iso_send(tex_iso_request(0, 0, 64, real'(4 * (i % 16)) + 0.5,
                                 real'(4 * (i / 16)) + 0.5));
  end
  wait_cycles(200);
  check(tex_req_ready[TexIsoUnit][0] == 1'b0, "ctx 0 does not fill its request queue");
  tex_iso_hits(1, 16, TexIsoMeasured, 4);
  tex_iso_wait_answers(40 * TexIsoSlowRead);
  tex_iso_finish();
  tex_iso_compare(1, 1, 2, 0, TexIsoMeasured, "beside the flooded port");
  passed = (test_failures == 0);
endtask

// DESCRIPTOR FILLS
// Context 0 sends one request on each of TexIsoDescSlow cold descriptors, each read of its ID
// taking TexIsoSlowRead clocks. Context 1 cycles over 16 descriptors, more than the four
// entries it owns, so every request of it waits for a fill of its own. Its measured requests
// end before context 0's six fills in turn.
localparam int unsigned TexIsoDescSlow = 6;
localparam int unsigned TexIsoDescs = 16;
localparam int unsigned TexIsoDescMeasured = 48;
localparam int unsigned TexIsoDescGap = 160;

task automatic tex_iso_desc_fill(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  bit active[NumContexts];
  for (int c = 0; c < NumContexts; c++) active[c] = (c < 2);
  for (int unsigned d = 0; d < TexIsoDescs; d++) begin
    chr_scene_pkg::scene_texture_t texture;
    texture = chr_scene_pkg::texture_default(8, 8);
    texture.seed = 520 + d;
    textures[0].push_back(texture);
    texture.seed = 540 + d;
    textures[1].push_back(texture);
  end
  tex_iso_start(textures, active, 521);

  // The lines of context 1's textures, then context 1 alone and beside the slow fills
  for (int unsigned d = 0; d < TexIsoDescs; d++) begin
    tex_iso_send(tex_iso_request(1, d, 8, 3.5, 3.5));
    wait_cycles(TexIsoDescGap - 1);
  end
  tex_iso_wait_answers(20_000);
  for (int phase = 1; phase <= 2; phase++) begin
    tex_iso_phase = phase;
    if (phase == 2) begin
      u_mem.set_id_latency(0, TexIsoSlowRead, TexIsoSlowRead);
      for (int unsigned d = 0; d < TexIsoDescSlow; d++) begin
        tex_iso_send(tex_iso_request(0, d, 8, 2.5, 2.5));
      end
      wait_cycles(200);
    end
    for (int unsigned i = 0; i < TexIsoDescMeasured; i++) begin
      tex_iso_send(tex_iso_request(1, i % TexIsoDescs, 8, real'(i % 7) + 0.5, 3.5));
      wait_cycles(TexIsoDescGap - 1);
    end
    tex_iso_wait_answers(4 * TexIsoDescSlow * TexIsoSlowRead);
  end
  tex_iso_finish();
  tex_iso_compare(1, 1, 2, 0, TexIsoDescMeasured, "beside slow descriptor fills");
  passed = (test_failures == 0);
endtask

// AGE ORDER
// Context 0's line reads take TexIsoStuckRead clocks, so its head waits long enough for the
// cache to stop its age count, and the count stays stopped. Context 1 sends one request on a
// cold line, read in TexIsoLineRead clocks, then TexIsoWalkRun - 1 requests on warm lines, so
// those pile up behind the miss and are ready together when it is filled. Contexts 2 and 3,
// where the build has them, flood the unit with hits. The reference phase runs contexts 1 to
// 3 without context 0. The stalled reads end about 3,000 clocks after the walk's last request,
// so the count stays stopped until every measured request is answered.
localparam int unsigned TexIsoStuckRead = 8000;
localparam int unsigned TexIsoStuck = 8;  // requests of context 0, one miss entry each
localparam int unsigned TexIsoLineRead = 480;
localparam int unsigned TexIsoWalkRun = 96;
localparam int unsigned TexIsoWalk = 4 * TexIsoWalkRun;
localparam int unsigned TexIsoWalkGap = 8;
localparam int unsigned TexIsoWarmSide = 14;  // texels of the warm corner of context 1

task automatic tex_iso_flood(input int unsigned ctx, input int unsigned count);
  for (int unsigned i = 0; i < count; i++) begin
    @(negedge clk);
    if (u_shader.tex_issue_q[TexIsoUnit][ctx].size() < 8) begin
      tex_iso_send(tex_iso_request(ctx, 0, 16, real'(i % 16) + 0.5, real'((i / 16) % 16) + 0.5));
    end
  end
endtask

task automatic tex_iso_age(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  bit active[NumContexts];
  int unsigned others;
  longint unsigned walk_clocks;
  others = (NumContexts >= 4) ? 2 : 0;
  for (int c = 0; c < NumContexts; c++) begin
    active[c] = (c < 2 + others);
    textures[c].push_back(chr_scene_pkg::texture_default((c < 2) ? 256 : 16, (c < 2) ? 256 : 16));
  end
  tex_iso_start(textures, active, 531);
  if (NumContexts >= 4) begin
    render_write_list('{ctx_reg(0, TEX_WAYS), ctx_reg(1, TEX_WAYS), ctx_reg(2, TEX_WAYS),
                        ctx_reg(3, TEX_WAYS), ctx_reg(0, MISS_SHARE)},
                      '{32'h03, 32'h0C, 32'h30, 32'hC0, 32'd8});
  end else begin
    render_write_list('{ctx_reg(0, TEX_WAYS), ctx_reg(1, TEX_WAYS), ctx_reg(0, MISS_SHARE)},
                      '{32'h0F, 32'hF0, 32'd8});
  end
  u_mem.set_id_latency(1, TexIsoLineRead, TexIsoLineRead);
  walk_clocks = TexIsoWalk * TexIsoWalkGap;

  // The descriptors of contexts 0 and 1, so that their later requests wait only for lines,
  // and the warm corner of context 1
  tex_iso_send(tex_iso_request(0, 0, 256, 0.5, 0.5));
  for (int unsigned i = 0; i < TexIsoWarmSide * TexIsoWarmSide; i++) begin
    tex_iso_send(tex_iso_request(1, 0, 256, real'(i % TexIsoWarmSide) + 0.5,
                                 real'(i / TexIsoWarmSide) + 0.5));
  end
  tex_iso_wait_answers(20_000);

  for (int phase = 1; phase <= 2; phase++) begin
    longint unsigned hold_before;
    tex_iso_phase = phase;

    // Warm lines of the flooding contexts, then a stuck context 0 in the second phase
    for (int c = 2; c < 2 + others; c++) tex_iso_hits(c, 16, 256, 1);
    tex_iso_wait_answers(20_000);
    if (phase == 2) begin
      u_mem.set_id_latency(0, TexIsoStuckRead, TexIsoStuckRead);
      for (int unsigned i = 0; i < TexIsoStuck; i++) begin
        tex_iso_send(tex_iso_request(0, 0, 256, real'(4 * i) + 0.5, 100.5));
      end
    end
    fork
      if (others != 0) tex_iso_flood(2, 1500 + walk_clocks);
      if (others != 0) tex_iso_flood(3, 1500 + walk_clocks);
      begin
        // The age count stops once context 0's head has waited out the flood's steps
        wait_cycles(1500);
        hold_before = tex_iso_hold_clocks;
        for (int unsigned i = 0; i < TexIsoWalk; i++) begin
          int unsigned k;
          k = i % TexIsoWalkRun;
          if (k == 0) begin
            tex_iso_send(tex_iso_request(1, 0, 256, real'(4 * (i / TexIsoWalkRun)) + 0.5,
                                         real'(32 + 32 * phase) + 0.5));
          end else begin
            tex_iso_send(tex_iso_request(1, 0, 256, real'(k % TexIsoWarmSide) + 0.5,
                                         real'((k / TexIsoWarmSide) % TexIsoWarmSide) + 0.5));
          end
          wait_cycles(TexIsoWalkGap - 1);
        end
      end
    join
    if (phase == 2 && others != 0) begin
      check(tex_iso_hold_clocks - hold_before >= walk_clocks * 9 / 10,
            $sformatf("the cache's age count stood for %0d of the %0d clocks of the walk",
                      tex_iso_hold_clocks - hold_before, walk_clocks));
    end
    tex_iso_wait_answers(phase == 2 ? 2 * TexIsoStuckRead : 20_000);
  end
  tex_iso_finish();
  tex_iso_compare(1, 1, 2, 0, TexIsoWalk, "beside a context whose line reads stall");
  passed = (test_failures == 0);
endtask

// LINE READS OF A REGULATED CONTEXT
// Context 1 reads at one byte per clock from an empty bucket and raises TexIsoLineMisses
// misses at once, one line each. Context 0 then sends requests on cold lines of its own, one
// every TexIsoLineGap clocks. Every line of both is in block row and column of even number,
// so in cache bank 0. The two contexts own disjoint ways and half the miss entries each, so
// they share only the line client and the entries of bank 0.
localparam int unsigned TexIsoLineMisses = 32;
localparam int unsigned TexIsoLineMeasured = 32;
localparam int unsigned TexIsoLineGap = 32;
localparam int unsigned TexIsoSlowRate = 32'h100;  // REG_RATE of one byte per clock
localparam int unsigned TexIsoSlowBurst = 64;

// A request on the one line of block (bx, by) of a 256 by 256 RGBA8 texture
function automatic tex_req_t tex_iso_line_request(input int unsigned ctx, input int unsigned bx,
                                                  input int unsigned by);
  return tex_iso_request(ctx, 0, 256, real'(4 * bx) + 0.5, real'(4 * by) + 0.5);
endfunction

task automatic tex_iso_lines(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  bit active[NumContexts];
  for (int c = 0; c < NumContexts; c++) begin
    active[c] = (c < 2);
    textures[c].push_back(chr_scene_pkg::texture_default(256, 256));
  end
  tex_iso_start(textures, active, 551);
  render_write_list('{ctx_reg(0, TEX_WAYS), ctx_reg(1, TEX_WAYS), ctx_reg(0, MISS_SHARE),
                      ctx_reg(1, MISS_SHARE)}, '{32'h0F, 32'hF0, 32'd32, 32'd32});

  // Both descriptors, so that later requests wait only for lines
  tex_iso_send(tex_iso_line_request(0, 63, 63));
  tex_iso_send(tex_iso_line_request(1, 63, 63));
  tex_iso_wait_answers(20_000);

  for (int phase = 1; phase <= 2; phase++) begin
    tex_iso_phase = phase;
    if (phase == 2) begin
      render_write_list('{ctx_reg(1, REG_BURST), ctx_reg(1, REG_RATE)},
                        '{TexIsoSlowBurst, TexIsoSlowRate});
      for (int unsigned i = 0; i < TexIsoLineMisses; i++) begin
        tex_iso_send(tex_iso_line_request(1, 2 * (i % 16), 2 * (16 + i / 16)));
      end
      wait_cycles(200);
    end
    for (int unsigned i = 0; i < TexIsoLineMeasured; i++) begin
      tex_iso_send(tex_iso_line_request(0, 2 * (i % 16), 2 * (2 * phase + i / 16)));
      wait_cycles(TexIsoLineGap - 1);
    end
    tex_iso_wait_answers(100 * TexIsoLineMisses * TexIsoSlowBurst);
  end
  tex_iso_finish();
  tex_iso_compare(0, 1, 2, 0, TexIsoLineMeasured, "beside a context that waits for tokens");
  passed = (test_failures == 0);
endtask

// ANISOTROPIC MISSES OF A SLOW CONTEXT
// Context 1 sends TexIsoAnisoRequests 16x anisotropic trilinear requests over a full mip
// chain, each on lines not read before, whose reads take TexIsoAnisoRead clocks. Each takes
// 32 level steps, so its step queue fills, and its lines come back in bursts that make many
// of its older steps ready at once. Context 0 samples a texture that stays in the cache.
localparam int unsigned TexIsoAnisoRequests = 192 / MaxAniso;  // 384 level steps
localparam int unsigned TexIsoAnisoRead = 1500;
localparam int unsigned TexIsoAnisoHitGap = 16;  // clocks between context 0's requests
localparam real TexIsoAnisoMajor = 24.0;  // texels between pixels along s
localparam real TexIsoAnisoMinor = 1.5;  // texels between pixels along t

// A quad at texel (x, y) of a 256 by 256 texture whose footprint is 16 times longer along s
function automatic tex_req_t tex_iso_aniso_request(input int unsigned ctx, input real x,
                                                   input real y);
  tex_req_t request;
  request = tex_iso_request(ctx, 0, 256, x, y);
  request.explicit_lod = 1'b0;
  for (int p = 0; p < 4; p++) begin
    request.s[p] = chr_ref_tex_pkg::tex_real_to_fp32((x + TexIsoAnisoMajor * real'(p & 1)) /
                                                      256.0);
    request.t[p] = chr_ref_tex_pkg::tex_real_to_fp32((y + TexIsoAnisoMinor * real'(p >> 1)) /
                                                      256.0);
  end
  return request;
endfunction

task automatic tex_iso_aniso(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  chr_scene_pkg::scene_texture_t texture;
  bit active[NumContexts];
  longint unsigned full_before;
  for (int c = 0; c < NumContexts; c++) active[c] = (c < 2);
  textures[0].push_back(chr_scene_pkg::texture_default(16, 16));
  texture = chr_scene_pkg::texture_default(256, 256);
  texture.mip_mode = MIP_LINEAR;
  texture.levels = 0;
  texture.max_aniso = 16;
  textures[1].push_back(texture);
  tex_iso_start(textures, active, 561);
  render_write_list('{ctx_reg(0, TEX_WAYS), ctx_reg(1, TEX_WAYS)}, '{32'h0F, 32'hF0});

  // Every line of context 0's texture and context 1's descriptor, then context 0 alone
  tex_iso_send(tex_iso_aniso_request(1, 0.5, 250.5));
  tex_iso_hits(0, 16, 256, 1);
  tex_iso_wait_answers(20_000);
  tex_iso_phase = 1;
  tex_iso_hits(0, 16, TexIsoMeasured, TexIsoAnisoHitGap);
  tex_iso_wait_answers(20_000);

  // Context 0 beside the slow anisotropic requests
  tex_iso_phase = 2;
  u_mem.set_id_latency(1, TexIsoAnisoRead, TexIsoAnisoRead);
  for (int unsigned i = 0; i < TexIsoAnisoRequests; i++) begin
    tex_iso_send(tex_iso_aniso_request(1, real'(16 * (i % 4)) + 0.5, real'(8 * i) + 0.5));
  end
  wait_cycles(400);
  full_before = tex_iso_full_clocks;
  tex_iso_hits(0, 16, TexIsoMeasured, TexIsoAnisoHitGap);
  check(tex_iso_full_clocks - full_before >= TexIsoAnisoHitGap * TexIsoMeasured / 2,
        $sformatf("ctx 1's step queue was full for %0d of the %0d clocks of the measured hits",
                  tex_iso_full_clocks - full_before, TexIsoAnisoHitGap * TexIsoMeasured));
  tex_iso_wait_answers(TexIsoBudget / 2);
  tex_iso_finish();
  tex_iso_compare(0, 1, 2, 0, TexIsoMeasured, "beside slow anisotropic requests");
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic tex_isolation_test_names(output string names[$]);
  names = '{
    "isolation_tex_port",
    "isolation_tex_fills",
    "isolation_tex_age",
    "isolation_tex_lines",
    "isolation_tex_aniso"
  };
endtask

task automatic run_tex_isolation_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "isolation_tex_port": tex_iso_port(passed);
    "isolation_tex_fills": tex_iso_desc_fill(passed);
    "isolation_tex_age": tex_iso_age(passed);
    "isolation_tex_lines": tex_iso_lines(passed);
    "isolation_tex_aniso": tex_iso_aniso(passed);
    default: found = 1'b0;
  endcase
  tex_iso_watch = 1'b0;
  render_texel_check = 1'b0;
  u_mem.clear_latency_overrides();
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
