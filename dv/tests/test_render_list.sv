// RENDER TESTS
// Scenes pass 24-bit depths and small counts to 32-bit arguments and pick bits of loop
// counters, and the monitors keep their own bookkeeping with blocking assignments.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam addr_t RenderHeapOffset = 32'h0001_0000;

typedef struct {
  bit              active[NumContexts];
  chr_scene_pkg::scene_t scenes[NumContexts];
  int unsigned     weights[NumContexts];
  int unsigned     quad_quota[NumContexts];
  bit              hiz_both;       // render with HiZ on, then again with it off
  bit              hiz_disable;
  bit              check_texels;
  bit              benchmark;      // fixed latencies of the fill measurement
  int unsigned     shader_latency_min;
  int unsigned     shader_latency_max;
  bit              memory_gentle;  // short memory latency, no backpressure
  bit              expect_fault;
  longint unsigned budget;         // 0: derived from the scene
} render_setup_t;

// Geometry of one pass's targets, for the image compare.
typedef struct {
  int unsigned ctx;
  int unsigned index;
  addr_t       color_base;
  addr_t       color_pitch;
  addr_t       depth_base;
  int unsigned width;
  int unsigned height;
  int unsigned tiles_x;
  int unsigned tiles_y;
} render_target_t;

render_target_t         render_current_targets[$];  // targets of the scene being rendered

// TEXEL MONITOR
bit                     render_texel_check;
bit                     render_texel_zero_ok;  // a faulted context gets zero texels
chr_ref_pkg::image_t    render_texel_image;
addr_t                  render_texel_desc [NumContexts][$];  // passes that have textures
tex_req_t               render_texel_req [NumTexUnits][logic [TexTagWidth-1:0]];
int unsigned            render_texel_checked;
int unsigned            render_texel_errors;

always @(posedge clk) begin
  if (rst_n && render_texel_check) begin
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      if (tex_req_take[unit]) begin
        render_texel_req[unit][tex_req[unit].tag] = tex_req[unit];
      end
      if (tex_rsp_valid[unit] && tex_rsp_ready[unit]) begin
        tex_req_t request;
        texels_t texel;
        int texels;
        bit valid;
        if (!render_texel_req[unit].exists(tex_rsp[unit].tag)) begin
          render_texel_errors++;
          $display("[%0t] texel monitor: unit %0d response tag %0d without a request", $time,
                   unit, tex_rsp[unit].tag);
        end else begin
          request = render_texel_req[unit][tex_rsp[unit].tag];
          render_texel_req[unit].delete(tex_rsp[unit].tag);
          texel = '0;
          // The request does not name its pass, so any textured pass of the context may match.
          for (int p = 0; p < render_texel_desc[request.ctx].size(); p++) begin
            chr_ref_pkg::tex_lookup(render_texel_image, render_texel_desc[request.ctx][p],
                                    request, texel, texels, valid);
            if (tex_rsp[unit].texel === texel) break;
          end
          render_texel_checked++;
          if (render_texel_zero_ok && tex_rsp[unit].texel === '0) texel = '0;
          if (tex_rsp[unit].texel !== texel) begin
            if (render_texel_errors < 8) begin
              $display("[%0t] texel monitor: unit %0d ctx %0d desc %0d s %08h t %08h: texels %h, expected %h",
                       $time, unit, request.ctx, request.desc, request.s[0], request.t[0],
                       tex_rsp[unit].texel, texel);
            end
            render_texel_errors++;
          end
        end
      end
    end
  end
end

// SETUP
function automatic render_setup_t render_setup_new();
  render_setup_t setup;
  for (int c = 0; c < NumContexts; c++) begin
    setup.active[c] = 1'b0;
    setup.scenes[c] = chr_scene_pkg::scene_new(region(c) + RenderHeapOffset, 4);
    setup.weights[c] = 1;
    setup.quad_quota[c] = 256;
  end
  setup.hiz_both = 1'b0;
  setup.hiz_disable = 1'b0;
  setup.check_texels = 1'b1;
  setup.benchmark = 1'b0;
  setup.shader_latency_min = 0;
  setup.shader_latency_max = 500;
  setup.memory_gentle = 1'b0;
  setup.expect_fault = 1'b0;
  setup.budget = 0;
  return setup;
endfunction

// Adds a pass to context 0, or to another context.
function automatic void render_add_pass(inout render_setup_t setup,
                                        input chr_scene_pkg::scene_pass_t pass,
                                        input int unsigned ctx = 0);
  setup.active[ctx] = 1'b1;
  setup.scenes[ctx].passes.push_back(pass);
endfunction

// IMAGE COMPARE
function automatic void render_targets(input render_setup_t setup,
                                       output render_target_t targets[$]);
  targets.delete();
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    foreach (setup.scenes[c].passes[p]) begin
      render_target_t target;
      target.ctx = c;
      target.index = p;
      target.color_base = setup.scenes[c].passes[p].color_base;
      target.color_pitch = setup.scenes[c].passes[p].color_pitch;
      target.depth_base = setup.scenes[c].passes[p].depth_base;
      target.width = setup.scenes[c].passes[p].width;
      target.height = setup.scenes[c].passes[p].height;
      target.tiles_x = (target.width + 31) / 32;
      target.tiles_y = (target.height + 31) / 32;
      targets.push_back(target);
    end
  end
endfunction

// Where an address falls in a pass's targets: 0 elsewhere, 1 color, 2 depth. Pixels outside
// the render area are reported as 3, since the block may leave or rewrite them.
function automatic int render_locate(input render_target_t targets[$], input addr_t addr,
                                     output string where);
  where = "";
  foreach (targets[i]) begin
    longint offset;
    offset = longint'(addr) - longint'(targets[i].color_base);
    if (offset >= 0 && offset < longint'(targets[i].color_pitch) * 32 * targets[i].tiles_y) begin
      int unsigned x;
      int unsigned y;
      y = int'(offset / longint'(targets[i].color_pitch));
      x = int'((offset % longint'(targets[i].color_pitch)) / 4);
      where = $sformatf("ctx %0d pass %0d color pixel (%0d, %0d) channel %0d", targets[i].ctx,
                        targets[i].index, x, y, offset % 4);
      return (x < targets[i].width && y < targets[i].height) ? 1 : 3;
    end
    offset = longint'(addr) - longint'(targets[i].depth_base);
    if (offset >= 0 && offset < 64'd16384 * targets[i].tiles_x * targets[i].tiles_y) begin
      int unsigned tile;
      int unsigned quad;
      int unsigned x;
      int unsigned y;
      int unsigned sample;
      tile = int'(offset / 16384);
      quad = int'((offset % 16384) / 64);
      sample = int'((offset % 64) / 4);
      x = 32 * (tile % targets[i].tiles_x) + 2 * (quad % 16) + (sample >> 2) % 2;
      y = 32 * (tile / targets[i].tiles_x) + 2 * (quad / 16) + (sample >> 3);
      where = $sformatf("ctx %0d pass %0d depth pixel (%0d, %0d) sample %0d byte %0d",
                        targets[i].ctx, targets[i].index, x, y, sample % 4, offset % 4);
      return (x < targets[i].width && y < targets[i].height) ? 2 : 3;
    end
  end
  return 0;
endfunction

// Compares memory with the expected image byte for byte, except pixels outside the render
// areas, which are counted apart.
task automatic render_compare_bytes(const ref chr_ref_pkg::image_t expected,
                                    input render_target_t targets[$], input string name,
                                    output int unsigned mismatches, output int unsigned outside);
  string where;
  mismatches = 0;
  outside = 0;
  foreach (expected[addr]) begin
    byte_t actual;
    int kind;
    actual = u_mem.read_byte(addr);
    if (actual === expected[addr]) continue;
    kind = render_locate(targets, addr, where);
    if (kind == 3) begin
      outside++;
      continue;
    end
    if (mismatches < 12) begin
      $display("[%0t] %s: byte %08h (%s) is %02h, expected %02h", $time, name, addr,
               (kind == 0) ? "not a target" : where, actual, expected[addr]);
    end
    mismatches++;
  end
endtask

// Every write burst in the memory log must lie in a target of its own context. With first_only
// set, only the first burst outside fails the test.
task automatic render_check_bursts(input render_target_t targets[$], input string name,
                                   input string allowed, input bit first_only);
  foreach (u_mem.log_q[i]) begin
    bit contained;
    addr_t first;
    addr_t last;
    if (!u_mem.log_q[i].write) continue;
    first = u_mem.log_q[i].addr;
    last = first + addr_t'((u_mem.log_q[i].len + 1) * AxiBeatBytes - 1);
    contained = 1'b0;
    foreach (targets[t]) begin
      if (int'(u_mem.log_q[i].id) != int'(targets[t].ctx)) continue;
      if (first >= targets[t].color_base &&
          last < targets[t].color_base + targets[t].color_pitch * 32 * targets[t].tiles_y) begin
        contained = 1'b1;
      end
      if (first >= targets[t].depth_base &&
          last < targets[t].depth_base + 16384 * targets[t].tiles_x * targets[t].tiles_y) begin
        contained = 1'b1;
      end
    end
    if (!contained) begin
      fail($sformatf("%s: write burst of ID %0d at %08h, %0d beats, outside %s", name,
                     u_mem.log_q[i].id, first, u_mem.log_q[i].len + 1, allowed));
      if (first_only) break;
    end
  end
endtask

task automatic render_compare(const ref chr_ref_pkg::image_t expected,
                              input render_target_t targets[$], input string name,
                              output int unsigned mismatches);
  int unsigned outside;
  render_compare_bytes(expected, targets, name, mismatches, outside);
  if (outside != 0) note($sformatf("%0d bytes outside the render areas were rewritten", outside));
  render_check_bursts(targets, name, "every target", 1'b0);
endtask

// Copies the input image into the memory model.
task automatic render_load(const ref chr_ref_pkg::image_t image);
  u_mem.clear_image();
  foreach (image[addr]) u_mem.write_byte(addr, image[addr]);
endtask

// RUN
// Register accesses go through one call site each, which keeps the inlined code small.
task automatic render_write_list(input logic [11:0] addrs[$], input logic [31:0] values[$]);
  foreach (addrs[i]) write_reg(addrs[i], values[i]);
endtask

task automatic render_expect_list(input logic [11:0] addrs[$], input logic [31:0] values[$],
                                  input logic [31:0] masks[$]);
  foreach (addrs[i]) expect_reg(addrs[i], values[i], masks[i]);
endtask

task automatic render_program(input render_setup_t setup,
                              input chr_ref_pkg::ref_ctx_t rings[NumContexts]);
  logic [11:0] addrs[$];
  logic [31:0] values[$];
  addrs.push_back(GCTRL);
  values.push_back({31'b0, setup.hiz_disable});
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    addrs = {addrs, win_reg(c, 0, WIN_BASE0), win_reg(c, 0, WIN_LIMIT0),
             win_reg(c, 0, WIN_PERM0), ctx_reg(c, RING_BASE), ctx_reg(c, RING_SIZE),
             ctx_reg(c, WEIGHT), ctx_reg(c, QUAD_QUOTA), ctx_reg(c, IRQ_ENABLE), ctx_reg(c, CTRL)};
    values = {values, region(c), region(c) + RegionSize - 1, 32'h3, rings[c].ring_base,
              32'(rings[c].ring_log2size), 32'(setup.weights[c]), 32'(setup.quad_quota[c]),
              32'h3, 32'h1};
    u_mem.set_window(c, 0, region(c), region(c) + RegionSize - 1, 1'b1, 1'b1);
  end
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    addrs.push_back(ctx_reg(c, RING_HEAD));
    values.push_back(32'(rings[c].ring_head));
  end
  render_write_list(addrs, values);
endtask

task automatic render_check_context(input int unsigned c, input chr_ref_pkg::ref_ctx_t ring,
                                    input chr_ref_pkg::ref_result_t result,
                                    input bit hiz_disable);
  logic [31:0] quads;
  logic [31:0] texels;
  longint unsigned dispatched;
  if (hiz_disable) begin
    result.quad_count_min = result.quad_count_no_hiz;
    result.texel_count_min = result.texel_count_no_hiz;
  end
  if (result.fault_cause != FAULT_NONE) begin
    render_expect_list('{ctx_reg(c, FAULT_CAUSE), ctx_reg(c, FAULT_ADDR), ctx_reg(c, IRQ_STATUS)},
                       '{32'(result.fault_cause), result.fault_addr, 32'h2},
                       '{32'hF, 32'hFFFF_FFFF, 32'h2});
    check(irq[c] === 1'b1, $sformatf("ctx %0d: irq_o low after its fault", c));
    return;
  end
  render_expect_list('{ctx_reg(c, RING_TAIL), ctx_reg(c, IRQ_STATUS), ctx_reg(c, FAULT_CAUSE),
                       ctx_reg(c, TILE_COUNT)},
                     '{32'(ring.ring_head), 32'(result.irq_status), 32'h0, result.tile_count},
                     '{32'hFFFF, 32'h3, 32'hF, 32'hFFFF_FFFF});
  check(irq[c] === (result.irq_status != 0), $sformatf("ctx %0d: irq_o is %b", c, irq[c]));
  render_read_pair(ctx_reg(c, QUAD_COUNT), ctx_reg(c, TEXEL_COUNT), quads, texels);
  check(quads >= result.quad_count_min && quads <= result.quad_count_max,
        $sformatf("ctx %0d: QUAD_COUNT %0d, the model gives %0d to %0d", c, quads,
                  result.quad_count_min, result.quad_count_max));
  dispatched = u_shader.dispatched_ctx[c];
  check(dispatched == longint'(quads), $sformatf("ctx %0d: QUAD_COUNT %0d, %0d quads dispatched",
                                                 c, quads, dispatched));
  check(texels >= result.texel_count_min && texels <= result.texel_count_max,
        $sformatf("ctx %0d: TEXEL_COUNT %0d, the model gives %0d to %0d", c, texels,
                  result.texel_count_min, result.texel_count_max));
endtask

task automatic render_read_pair(input logic [11:0] first_addr, input logic [11:0] second_addr,
                                output logic [31:0] first, output logic [31:0] second);
  logic [11:0] addrs[2];
  logic [31:0] values[2];
  addrs = '{first_addr, second_addr};
  foreach (addrs[i]) read_reg(addrs[i], values[i]);
  first = values[0];
  second = values[1];
endtask

task automatic render_execute(inout render_setup_t setup, output bit passed);
  chr_ref_pkg::image_t input_image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::ref_ctx_t rings[NumContexts];
  chr_ref_pkg::ref_result_t results[NumContexts];
  render_target_t targets[$];
  longint unsigned work;
  longint unsigned samples;

  // Build and model
  work = 0;
  samples = 0;
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    rings[c] = chr_scene_pkg::build_scene(input_image, setup.scenes[c], c);
  end
  expected = input_image;
  for (int c = 0; c < NumContexts; c++) begin
    if (!setup.active[c]) continue;
    results[c] = chr_ref_pkg::run_context(expected, rings[c]);
    work += 2000 * results[c].tile_count + 40 * results[c].quad_count_max;
    samples += results[c].samples_blended;
    note($sformatf("ctx %0d: %0d passes, %0d tiles, %0d triangles drawn, %0d culled, %0d to %0d quads, %0d samples blended, fault %0d",
                   c, results[c].passes, results[c].tile_count, results[c].triangles_drawn,
                   results[c].triangles_culled, results[c].quad_count_min,
                   results[c].quad_count_max, results[c].samples_blended,
                   results[c].fault_cause));
    if ((results[c].fault_cause != FAULT_NONE) != setup.expect_fault) begin
      fail($sformatf("ctx %0d: the scene %s", c, setup.expect_fault ? "does not fault"
                                                                    : "faults in the model"));
    end
  end
  render_targets(setup, targets);
  set_budget((setup.budget != 0) ? setup.budget : 100_000 + 2 * work);

  // Harness check without the block: memory takes the expected image, then one flipped
  // byte of the first target must be found.
  if ($test$plusargs("render_loopback")) begin
    addr_t probe;
    int unsigned mismatches;
    render_load(expected);
    render_compare(expected, targets, {test_name, " loopback"}, mismatches);
    check(mismatches == 0, $sformatf("loopback: %0d bytes differ", mismatches));
    probe = targets[0].color_base + targets[0].color_pitch * (targets[0].height - 1) + 1;
    u_mem.write_byte(probe, ~expected[probe]);
    render_compare(expected, targets, {test_name, " loopback with a flipped byte"}, mismatches);
    check(mismatches == 1, "loopback: the flipped byte was not found");
    passed = (test_failures == 0);
    return;
  end

  for (int run = 0; run < (setup.hiz_both ? 2 : 1); run++) begin
    bit ok;
    if (run > 0) begin
      hw_reset(tb_random(3, 20));
      setup.hiz_disable = !setup.hiz_disable;
      u_mem.clear_log();
      u_shader.clear_stats();
    end
    if (setup.benchmark) models_benchmark_mode(256, 100);
    else begin
      u_shader.set_latency(setup.shader_latency_min, setup.shader_latency_max);
      if (setup.memory_gentle) begin
        u_mem.set_latency(1, 20, 1, 20);
        u_mem.set_backpressure(0, 0, 0, 0, 0);
      end
    end
    render_load(input_image);
    render_texel_image = input_image;
    for (int c = 0; c < NumContexts; c++) begin
      render_texel_desc[c].delete();
      if (!setup.active[c]) continue;
      foreach (setup.scenes[c].passes[p]) begin
        if (setup.scenes[c].passes[p].textures.size() != 0) begin
          render_texel_desc[c].push_back(setup.scenes[c].passes[p].tex_desc_base);
        end
      end
    end
    render_texel_checked = 0;
    render_texel_errors = 0;
    render_texel_check = setup.check_texels;
    render_texel_zero_ok = setup.expect_fault;
    render_current_targets = targets;
    render_program(setup, rings);

    // Completion of every context
    for (int c = 0; c < NumContexts; c++) begin
      if (!setup.active[c]) continue;
      if (results[c].fault_cause != FAULT_NONE) begin
        wait_reg(ctx_reg(c, IRQ_STATUS), 32'h2, 32'h2, test_budget, ok);
        if (!ok) fail($sformatf("ctx %0d: no fault reported", c));
      end else begin
        wait_ring_tail(c, rings[c].ring_head, test_budget, ok);
      end
    end
    render_texel_check = 1'b0;

    // Results
    for (int c = 0; c < NumContexts; c++) begin
      if (setup.active[c]) render_check_context(c, rings[c], results[c], setup.hiz_disable);
    end
    if (!setup.expect_fault) begin
      int unsigned mismatches;
      render_compare(expected, targets, $sformatf("%s (HiZ %s)", test_name,
                                                  setup.hiz_disable ? "off" : "on"), mismatches);
      if (mismatches != 0) fail($sformatf("%0d bytes differ from the model", mismatches));
    end
    if (render_texel_errors != 0) begin
      fail($sformatf("%0d of %0d texel returns differ from the model", render_texel_errors,
                     render_texel_checked));
    end
    note($sformatf("%0d samples blended by the model, %0d texel returns checked", samples,
                   render_texel_checked));
  end
  passed = (test_failures == 0);
endtask

`include "test_render_scenes.sv"
`include "test_fill.sv"

// TEST LIST
task automatic render_test_names(output string names[$]);
  names = '{
    "render_flat_one_tile",
    "render_shared_edges",
    "render_sample_edges",
    "render_cull",
    "render_scissor",
    "render_large_negative",
    "render_depth_funcs",
    "render_stencil",
    "render_state_changes",
    "render_odd_sizes",
    "render_load_store",
    "render_blend",
    "render_late_early_mix",
    "render_shader_latency",
    "render_random_1",
    "render_random_2",
    "render_random_3",
    "render_multi_context",
    "render_back_to_back",
    "render_empty_tiles",
    "render_hiz_both",
    "render_bad_record",
    "render_bad_state",
    "render_bad_desc",
    "render_texture_mag",
    "render_texture_min",
    "render_texture_wrap",
    "render_texture_npot",
    "render_texture_lod",
    "render_texture_random",
    "render_cases",
    "fill_rate"
  };
endtask

task automatic run_render_test(input string name, output bit found, output bit passed);
  render_setup_t setup;
  found = 1'b1;
  passed = 1'b0;
  setup = render_setup_new();
  if (!render_scene_for(name, tb_random(0, 32'h7FFF_FFFF), setup)) begin
    found = 1'b0;
    return;
  end
  fill_measure = setup.benchmark;
  fill_start();
  render_execute(setup, passed);
  fill_measure = 1'b0;
  if (setup.benchmark) fill_report(passed);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
