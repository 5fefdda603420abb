// Directed tests for planted faults that the other tests let through.

// BAD SOURCE FACTOR
// A STATE record whose color source factor is 15 must fault the pass, like any other
// factor of 15.
task automatic test_mutants_bad_src_factor(output bit passed);
  render_setup_t setup;
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  setup = render_setup_new();
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_FF00));
  state = chr_scene_pkg::state_default(32'hFFFF_0000);
  state.blend.src_rgb = blend_factor_e'(4'hF);
  pass.states.push_back(state);
  chr_scene_pkg::add_rect(pass, 2, 2, 20, 20, 1, 0);
  chr_scene_pkg::add_rect(pass, 40, 40, 60, 60, 1, 1);
  render_add_pass(setup, pass);
  setup.expect_fault = 1'b1;
  render_execute(setup, passed);
endtask

// SLOPED DEPTH
// Triangles whose vertices all have different depths, with a nonzero depth at vertex 0,
// drawn under a LESS test with depth writes, so a wrong z plane shows in both images.
task automatic test_mutants_depth_slope(output bit passed);
  render_setup_t setup;
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_tri_t shape;
  setup = render_setup_new();
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF20_4060, CMP_LESS, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF60_4020, CMP_LESS, 1'b1));

  shape = render_tri(256 * 2, 256 * 2, 256 * 60, 256 * 6, 256 * 10, 256 * 58, 0, 0);
  shape.v[0].z = 24'h20_0000;
  shape.v[1].z = 24'hC0_0000;
  shape.v[2].z = 24'h70_0000;
  chr_scene_pkg::add_triangle(pass, shape);

  // A flat triangle across the slope, in front of part of it only
  shape = render_tri(256 * 4, 256 * 40, 256 * 62, 256 * 30, 256 * 50, 256 * 62, 24'h60_0000, 1);
  chr_scene_pkg::add_triangle(pass, shape);

  shape = render_tri(256 * 62, 256 * 62, 256 * 3, 256 * 50, 256 * 40, 256 * 3, 0, 1);
  shape.v[0].z = 24'h10_0000;
  shape.v[1].z = 24'hE0_0000;
  shape.v[2].z = 24'h50_0000;
  chr_scene_pkg::add_triangle(pass, shape);
  render_add_pass(setup, pass);
  render_execute(setup, passed);
endtask

// TIED HIZ MINIMA
// The HiZ check of the save records, on a victim whose target is cleared to the farthest depth,
// so that the lowest depth a block has held is one drawn into it. Each block's two rectangles
// share one flat depth, so the quads of both lanes write the same minimum to a block in the
// same clock, and the fold of those updates must keep that minimum.
function automatic chr_scene_pkg::scene_pass_t mutants_hiz_tie_pass(input int unsigned seed,
                                                                    input int unsigned layers);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rstate_t state;
  rng_t rng;
  rng = rng_seed(seed, 32'h4113);
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.seed = seed;
  pass.clear_depth = 24'hFF_FFFF;

  // Depth states: always, lower only, late always
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF40_2010, CMP_ALWAYS, 1'b1));
  pass.states.push_back(chr_scene_pkg::state_depth(32'hFF20_1040, CMP_LESS, 1'b1));
  state = chr_scene_pkg::state_depth(32'hFF70_3050, CMP_ALWAYS, 1'b1);
  state.shader.early_z_off = 1'b1;
  pass.states.push_back(state);

  for (int unsigned layer = 0; layer < layers; layer++) begin
    for (int ty = 0; ty < 2; ty++) begin
      for (int tx = 0; tx < 2; tx++) begin
        for (int block = 0; block < 16; block++) begin
          int x;
          int y;
          int unsigned band;
          int unsigned z;
          x = 32 * tx + 8 * (block % 4);
          y = 32 * ty + 8 * (block / 4);
          band = 16 * (2 * ty + tx) + block;
          z = band * HizBand + rng_range(rng, 32'h1000, HizBand - 32'h1000);
          chr_scene_pkg::add_triangle(pass, render_tri(256 * x + HizInset, 256 * y + HizInset,
                                                       256 * (x + 8) - HizInset,
                                                       256 * y + HizInset,
                                                       256 * (x + 8) - HizInset,
                                                       256 * (y + 8) - HizInset, z,
                                                       layer % 3));
          chr_scene_pkg::add_triangle(pass, render_tri(256 * x + HizInset, 256 * y + HizInset,
                                                       256 * (x + 8) - HizInset,
                                                       256 * (y + 8) - HizInset,
                                                       256 * x + HizInset,
                                                       256 * (y + 8) - HizInset, z,
                                                       layer % 3));
        end
      end
    end
  end
  return pass;
endfunction

// One priority doorbell once the fed victim tile has rasterized base and lo to hi more blocks,
// and the wait for its pass
task automatic mutants_doorbell_after_blocks(input int unsigned base, input int unsigned lo,
                                             input int unsigned hi);
  longint unsigned start;
  int unsigned slot;
  int unsigned blocks;
  bit ok;
  preempt_wait_fed(PreemptVictim, 50, 200_000, ok);
  if (!ok) return;
  slot = u_dut.u_ctx_sched.raster_slot_o;
  blocks = base + tb_random(lo, hi);
  start = cycle;
  while (preempt_blocks[slot] < blocks && cycle - start < 50_000) @(posedge clk);
  note($sformatf("doorbell after %0d blocks of slot %0d", preempt_blocks[slot], slot));
  preempt_ring_now(1, ok);
  wait_ring_tail(PreemptPriority, 1, 200_000, ok);
endtask

task automatic test_mutants_hiz_tie(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  logic [31:0] words[16];
  pass_t pass;
  int unsigned widened;
  int unsigned total;

  preempt_timing(800_000, 10, 200, 10, 50, 500);
  victim_passes.push_back(mutants_hiz_tie_pass(561 + test_seed % 1000, 12));
  priority_passes.push_back(random_scene_pass(562, 32, 32, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);

  // One doorbell once the fed victim tile has rasterized some of its blocks
  mutants_doorbell_after_blocks(0, 24, 150);
  ring_finish(PreemptVictim, setup.victim, 400_000);
  render_check_context(PreemptPriority, setup.preemptor.ring, setup.preemptor.result, 1'b0);
  preempt_check_restored(setup, 1'b0, 1'b0);

  chr_ref_pkg::image_read_record(setup.image, setup.victim.ring.ring_base +
                                 addr_t'(64 * setup.victim.ring.ring_tail), words);
  check(chr_ref_pkg::pass_decode(words, PreemptVictim, pass), "the victim's pass does not decode");
  total = 0;
  foreach (preempt_records[i]) begin
    hiz_check_record(setup, preempt_records[i], pass, widened);
    total += widened;
  end
  note($sformatf("%0d save records read back, %0d block bounds outside the model's spans",
                 preempt_records.size(), total));
  check(preempt_records.size() != 0, "no save record was read back");
  check(total == 0, $sformatf("%0d HiZ bounds in the save records lie outside the depths their blocks held",
                              total));
  passed = (test_failures == 0);

  preempt_watch = 1'b0;
  preempt_skip_first = 1'b1;
  render_texel_check = 1'b0;
  u_mem.clear_latency_overrides();
endtask

// HIZ FOLD OF ONE CLOCK
// Each 8x8 block of the victim's target is written first by a large triangle scissored to the
// block, whose depth rises or falls with x, so each pair of quads that the lanes carry in one
// clock brings two depths to the block. The target is cleared to the middle depth, and a
// block's depths lie all above it, where its maximum is the farthest update, or all below, where
// its minimum is. Every tile has four blocks of each of the four kinds, so the farthest depth
// reaches the fold on the early port of lane 0 in some blocks and of lane 1 in others. Flat
// rectangles without a depth test then keep the tile in RASTER until the cut. The bounds of a
// record whose cut lies past the slopes must equal the model's depth span of each block,
// because a write widens the bounds to its depth and no further. The records number their
// blocks by quad_block, so both sides are compared sorted.
localparam int unsigned HizFoldSlope = 32'h2_0000;  // depth per pixel
localparam int unsigned HizFoldReach = 18;          // triangle legs, in pixels

function automatic chr_scene_pkg::scene_pass_t mutants_hiz_fold_pass(input int unsigned seed,
                                                                     input int unsigned layers);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  rng_t rng;
  rng = rng_seed(seed, 32'h4114);
  pass = chr_scene_pkg::pass_default(64, 64);
  pass.seed = seed;
  pass.clear_depth = 24'h80_0000;
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF60_2040));

  // Slopes, one state and one triangle per block
  for (int ty = 0; ty < 2; ty++) begin
    for (int tx = 0; tx < 2; tx++) begin
      for (int block = 0; block < 16; block++) begin
        chr_scene_pkg::scene_tri_t shape;
        rstate_t state;
        int x;
        int y;
        bit rising;
        int unsigned low;
        int unsigned high;
        x = 32 * tx + 8 * (block % 4);
        y = 32 * ty + 8 * (block / 4);
        rising = block[0];
        low = block[1] ? 32'h90_0000 : 32'h20_0000;
        low += rng_range(rng, 0, 32'h10_0000);
        high = low + HizFoldSlope * HizFoldReach;
        state = chr_scene_pkg::state_depth(32'hFF30_5070 ^ 32'(block), CMP_ALWAYS, 1'b1);
        state.scissor_en = 1'b1;
        state.scissor_x0 = 16'(x);
        state.scissor_y0 = 16'(y);
        state.scissor_x1 = 16'(x + 8);
        state.scissor_y1 = 16'(y + 8);
        pass.states.push_back(state);
        shape = render_tri(256 * (x - 1), 256 * (y - 1), 256 * (x - 1 + HizFoldReach),
                           256 * (y - 1), 256 * (x - 1), 256 * (y - 1 + HizFoldReach), 0,
                           pass.states.size() - 1);
        shape.v[0].z = 24'(rising ? low : high);
        shape.v[1].z = 24'(rising ? high : low);
        shape.v[2].z = 24'(rising ? low : high);
        chr_scene_pkg::add_triangle(pass, shape);
      end
    end
  end

  // Layers of color only, one rectangle per block
  for (int unsigned layer = 0; layer < layers; layer++) begin
    for (int ty = 0; ty < 2; ty++) begin
      for (int tx = 0; tx < 2; tx++) begin
        for (int block = 0; block < 16; block++) begin
          int x;
          int y;
          x = 32 * tx + 8 * (block % 4);
          y = 32 * ty + 8 * (block / 4);
          chr_scene_pkg::add_rect(pass, x, y, x + 8, y + 8, rng_range(rng, 0, 32'hFF_FFFF), 0);
        end
      end
    end
  end
  return pass;
endfunction

// The bounds of one record against the model's spans at its cut. A record cut inside a
// triangle that writes depth is not compared, because the model draws the cut triangle whole.
task automatic mutants_hiz_fold_record(const ref preempt_setup_t setup,
                                       input preempt_record_t record, input pass_t pass,
                                       output bit compared, output int unsigned differ);
  chr_ref_pkg::image_t image;
  logic [23:0] span_lo[16];
  logic [23:0] span_hi[16];
  logic [23:0] before_lo[16];
  logic [23:0] before_hi[16];
  logic [23:0] saved_lo[16];
  logic [23:0] saved_hi[16];
  bit depth_written;
  int rec;
  compared = 1'b0;
  depth_written = 1'b0;
  differ = 0;
  rec = int'(record.cut.resume.rec);
  image = setup.image;
  if (!chr_ref_pkg::tile_depth_span(image, pass, record.cut.tile, rec, span_lo, span_hi)) begin
    fail($sformatf("the model faults on tile %0d up to record %0d", record.cut.tile, rec));
    return;
  end
  image = setup.image;
  if (rec == 0 || !chr_ref_pkg::tile_depth_span(image, pass, record.cut.tile, rec - 1, before_lo,
                                                before_hi)) begin
    return;
  end
  for (int b = 0; b < 16; b++) begin
    if (before_lo[b] != span_lo[b] || before_hi[b] != span_hi[b]) depth_written = 1'b1;
  end
  if (depth_written) begin
    note($sformatf("tile %0d cut at record %0d, inside a depth write, not compared",
                   record.cut.tile, rec));
    return;
  end
  compared = 1'b1;
  for (int b = 0; b < 16; b++) begin
    saved_lo[b] = record.words[24+2*b][23:0];
    saved_hi[b] = record.words[25+2*b][23:0];
  end
  hiz_sort(span_hi, 1'b1);
  hiz_sort(saved_hi, 1'b1);
  hiz_sort(span_lo, 1'b0);
  hiz_sort(saved_lo, 1'b0);
  for (int k = 0; k < 16; k++) begin
    if (saved_hi[k] != span_hi[k] || saved_lo[k] != span_lo[k]) begin
      differ++;
      if (differ <= 4) begin
        note($sformatf("tile %0d cut at record %0d: rank %0d saved bounds 0x%06h to 0x%06h, the model's block span 0x%06h to 0x%06h",
                       record.cut.tile, rec, k, saved_lo[k], saved_hi[k], span_lo[k],
                       span_hi[k]));
      end
    end
  end
endtask

task automatic test_mutants_hiz_fold(output bit passed);
  preempt_setup_t setup;
  chr_scene_pkg::scene_pass_t victim_passes[$];
  chr_scene_pkg::scene_pass_t priority_passes[$];
  logic [31:0] words[16];
  pass_t pass;
  int unsigned differ;
  int unsigned total;
  int unsigned compared;
  bit checked;

  preempt_timing(800_000, 10, 200, 10, 50, 500);
  victim_passes.push_back(mutants_hiz_fold_pass(563 + test_seed % 1000, 20));
  priority_passes.push_back(random_scene_pass(564, 32, 32, 20, 1'b0));
  preempt_start(setup, victim_passes, priority_passes, 256, 1'b1);

  // Lanes in step: no dispatch stall
  u_shader.set_handshakes(100, 0, 0, 100);

  // One doorbell once the fed victim tile has rasterized the slopes and some rectangles. The
  // count allows for a rasterizer that visits all 16 blocks of each scissored slope.
  mutants_doorbell_after_blocks(16 * 16, 8, 40);
  ring_finish(PreemptVictim, setup.victim, 400_000);
  render_check_context(PreemptPriority, setup.preemptor.ring, setup.preemptor.result, 1'b0);
  preempt_check_restored(setup, 1'b0, 1'b0);

  chr_ref_pkg::image_read_record(setup.image, setup.victim.ring.ring_base +
                                 addr_t'(64 * setup.victim.ring.ring_tail), words);
  check(chr_ref_pkg::pass_decode(words, PreemptVictim, pass), "the victim's pass does not decode");
  total = 0;
  compared = 0;
  foreach (preempt_records[i]) begin
    mutants_hiz_fold_record(setup, preempt_records[i], pass, checked, differ);
    if (checked) compared++;
    total += differ;
  end
  note($sformatf("%0d save records read back, %0d compared, %0d block bounds differ from the model's spans",
                 preempt_records.size(), compared, total));
  check(compared != 0, "no save record was cut past the sloped triangle");
  check(total == 0, $sformatf("%0d HiZ bounds in the save records differ from the depths their blocks held",
                              total));
  passed = (test_failures == 0);

  preempt_watch = 1'b0;
  preempt_skip_first = 1'b1;
  render_texel_check = 1'b0;
  u_mem.clear_latency_overrides();
endtask

// FAULTS IN THE SAME CLOCKS
// Half of the contexts read their rings outside their windows and the other half get SLVERR
// on their ring reads, with the doorbells rung back to back in context order. The read
// latency steps by one clock a round, so that every error response lands once in each clock
// around the other contexts' window faults, whatever the order the port reports them in.
// Each context must keep its own first fault.
localparam int unsigned FaultPairRounds = 24;

task automatic test_mutants_fault_pairs(output bit passed);
  addr_t ring_base[NumContexts];
  fault_cause_e cause[NumContexts];
  bit ok;

  set_budget(2_000_000);
  for (int round = 0; round < 2 * FaultPairRounds; round++) begin
    int unsigned latency;
    if (round > 0) hw_reset(tb_random(3, 20));
    latency = 1 + round % FaultPairRounds;
    u_mem.set_latency(latency, latency, latency, latency);
    u_mem.set_backpressure(0, 0, 0, 0, 0);
    u_axil.set_fast();
    for (int c = 0; c < NumContexts; c++) begin
      cause[c] = ((c + round / FaultPairRounds) % 2 == 0) ? FAULT_WIN_READ : FAULT_AXI_READ;
      closure_fault_ring(c, round, cause[c], ring_base[c]);
    end
    for (int c = 0; c < NumContexts; c++) ring_doorbell(c, 1);

    for (int c = 0; c < NumContexts; c++) begin
      wait_irq(c, 20_000, ok);
      expect_fault(c, cause[c], 0);
      expect_reg(ctx_reg(c, FAULT_ADDR), ring_base[c], 32'hFFFF_FFFF);
    end
    u_mem.clear_errors();
    u_axil.set_timing(3, 0, 70, 70);
  end
  passed = (test_failures == 0);
endtask

// BLOCKED LOOKUPS
// Context 0 has a miss share of one entry and line reads that take TexBlockRead clocks, so its
// lookups of further cold lines allocate nothing until that read ends. Context 1 reads one
// warm texel over and over, trilinear between levels 0 and 1, from its own ways, offering a
// request every gap clocks for TexBlockClocks clocks, alone and then beside context 0. Beside
// it, context 1 must keep at least 90% of the requests it was served alone, the isolation
// figure of the requirements. mutants_tex_blocked offers a request every clock, the rate of
// the request port, and mutants_tex_blocked_half every other clock.
localparam int unsigned TexBlockClocks = 4000;
localparam int unsigned TexBlockDepth = 16;  // requests of context 1 kept queued
localparam int unsigned TexBlockCold = 3;    // requests of context 0, one cold line each
localparam int unsigned TexBlockRead = 4000;

function automatic tex_req_t mutants_tex_block_request();
  tex_req_t request;
  request = tex_iso_request(1, 0, 16, 1.5, 1.5);
  request.lod = 16'sh0080;
  return request;
endfunction

task automatic mutants_tex_block_flood(input int unsigned clocks, input int unsigned gap,
                                       output int unsigned sent);
  sent = 0;
  for (int unsigned i = 0; i < clocks; i++) begin
    @(negedge clk);
    if (i % gap == 0 && u_shader.tex_issue_q[TexIsoUnit][1].size() < TexBlockDepth) begin
      tex_iso_send(mutants_tex_block_request());
      sent++;
    end
  end
endtask

task automatic mutants_tex_blocked(input int unsigned gap, output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  chr_scene_pkg::scene_texture_t texture;
  bit active[NumContexts];
  int unsigned sent[3];
  for (int c = 0; c < NumContexts; c++) active[c] = (c < 2);
  textures[0].push_back(chr_scene_pkg::texture_default(256, 256));
  texture = chr_scene_pkg::texture_default(16, 16);
  texture.mip_mode = MIP_LINEAR;
  texture.levels = 0;
  textures[1].push_back(texture);
  tex_iso_start(textures, active, 571);
  render_write_list('{ctx_reg(0, TEX_WAYS), ctx_reg(1, TEX_WAYS), ctx_reg(0, MISS_SHARE)},
                    '{32'h0F, 32'hF0, 32'd1});

  // Descriptors of both contexts and the warm lines of context 1
  tex_iso_send(tex_iso_request(0, 0, 256, 1.5, 1.5));
  tex_iso_send(mutants_tex_block_request());
  tex_iso_wait_answers(20_000);

  for (int phase = 1; phase <= 2; phase++) begin
    tex_iso_phase = phase;
    if (phase == 2) begin
      u_mem.set_id_latency(0, TexBlockRead, TexBlockRead);
      for (int unsigned i = 0; i < TexBlockCold; i++) begin
        tex_iso_send(tex_iso_request(0, 0, 256, real'(8 * i) + 1.5, 201.5));
      end
      wait_cycles(200);
    end
    mutants_tex_block_flood(TexBlockClocks, gap, sent[phase]);
    tex_iso_wait_answers((TexBlockCold + 2) * TexBlockRead);
  end
  tex_iso_finish();
  note($sformatf("context 1 was served %0d requests in %0d clocks alone and %0d beside context 0",
                 sent[1], TexBlockClocks, sent[2]));
  check(10 * sent[2] >= 9 * sent[1],
        $sformatf("context 1 kept %0d of its %0d requests beside context 0", sent[2], sent[1]));
  u_mem.clear_latency_overrides();
  passed = (test_failures == 0);
endtask

task automatic test_mutants_tex_blocked(output bit passed);
  mutants_tex_blocked(1, passed);
endtask

task automatic test_mutants_tex_blocked_half(output bit passed);
  mutants_tex_blocked(2, passed);
endtask
