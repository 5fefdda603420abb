// TEXTURE TESTS
// The monitors keep their bookkeeping with blocking assignments, and scenes pass small counts
// to wide arguments.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam logic [23:0] TextureLaterPass = 24'h80_0000;  // prim_id mark of a second pass
localparam int unsigned TextureOverlapRequests = 64;  // per context, while both texture

typedef struct {
  tex_req_t         request;
  texels_t texel;
  int unsigned      unit;
  longint unsigned  cycle;  // request accepted
} texture_pair_t;

typedef struct {
  longint unsigned cycle;
  addr_t           addr;
  int unsigned     id;
} texture_bus_event_t;

// PORT MONITOR
bit                  texture_watch;
tex_req_t            texture_open [NumTexUnits][logic [TexTagWidth-1:0]];
longint unsigned     texture_open_cycle [NumTexUnits][logic [TexTagWidth-1:0]];
texture_pair_t       texture_pairs[$];
texture_bus_event_t  texture_reads[$];   // read addresses
texture_bus_event_t  texture_writes[$];  // write addresses, at their response
addr_t               texture_aw_open [NumContexts][$];
longint unsigned     texture_disp_first [NumContexts][2];  // by the later-pass mark
longint unsigned     texture_disp_last [NumContexts][2];

task automatic texture_watch_start();
  for (int unit = 0; unit < NumTexUnits; unit++) begin
    texture_open[unit].delete();
    texture_open_cycle[unit].delete();
  end
  texture_pairs.delete();
  texture_reads.delete();
  texture_writes.delete();
  for (int c = 0; c < NumContexts; c++) begin
    texture_aw_open[c].delete();
    texture_disp_first[c] = '{64'hFFFF_FFFF_FFFF_FFFF, 64'hFFFF_FFFF_FFFF_FFFF};
    texture_disp_last[c] = '{0, 0};
  end
  texture_watch = 1'b1;
endtask

always @(posedge clk) begin
  if (rst_n && texture_watch) begin
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      if (tex_req_take[unit]) begin
        texture_open[unit][tex_req[unit].tag] = tex_req[unit];
        texture_open_cycle[unit][tex_req[unit].tag] = cycle;
      end
      if (tex_rsp_valid[unit] && tex_rsp_ready[unit] &&
          texture_open[unit].exists(tex_rsp[unit].tag)) begin
        texture_pair_t pair;
        pair.request = texture_open[unit][tex_rsp[unit].tag];
        pair.cycle = texture_open_cycle[unit][tex_rsp[unit].tag];
        pair.texel = tex_rsp[unit].texel;
        pair.unit = unit;
        texture_open[unit].delete(tex_rsp[unit].tag);
        texture_pairs.push_back(pair);
      end
    end

    for (int lane = 0; lane < NumLanes; lane++) begin
      if (disp_valid[lane] && disp_ready[lane]) begin
        int mark;
        mark = disp[lane].prim_id[23];
        if (cycle < texture_disp_first[disp[lane].ctx][mark]) begin
          texture_disp_first[disp[lane].ctx][mark] = cycle;
        end
        texture_disp_last[disp[lane].ctx][mark] = cycle;
      end
    end

    if (m_axi_arvalid && m_axi_arready) begin
      texture_bus_event_t event_read;
      event_read.cycle = cycle;
      event_read.addr = m_axi_araddr;
      event_read.id = int'(m_axi_arid);
      texture_reads.push_back(event_read);
    end
    if (m_axi_awvalid && m_axi_awready) texture_aw_open[int'(m_axi_awid)].push_back(m_axi_awaddr);
    if (m_axi_bvalid && m_axi_bready && texture_aw_open[int'(m_axi_bid)].size() != 0) begin
      texture_bus_event_t event_write;
      event_write.cycle = cycle;
      event_write.addr = texture_aw_open[int'(m_axi_bid)].pop_front();
      event_write.id = int'(m_axi_bid);
      texture_writes.push_back(event_write);
    end
  end
end

// HELPERS
task automatic texture_cache_regs(input int unsigned ctx, input logic [7:0] ways,
                                  input logic [6:0] share);
  write_reg(ctx_reg(ctx, TEX_WAYS), 32'(ways));
  write_reg(ctx_reg(ctx, MISS_SHARE), 32'(share));
  expect_reg(ctx_reg(ctx, TEX_WAYS), 32'(ways), 32'hFF);
  expect_reg(ctx_reg(ctx, MISS_SHARE), 32'(share), 32'h7F);
endtask

function automatic void texture_marked_rect(inout chr_scene_pkg::scene_pass_t pass,
                                            input int x0, input int y0, input int x1,
                                            input int y1, input int unsigned state,
                                            input logic [23:0] mark);
  chr_scene_pkg::scene_tri_t shape;
  shape = render_tri(256 * x0, 256 * y0, 256 * x1, 256 * y0, 256 * x1, 256 * y1, 1, state);
  shape.prim_id = mark | 24'(pass.tris.size() + 1);
  chr_scene_pkg::add_triangle(pass, shape);
  shape = render_tri(256 * x0, 256 * y0, 256 * x1, 256 * y1, 256 * x0, 256 * y1, 1, state);
  shape.prim_id = mark | 24'(pass.tris.size() + 1);
  chr_scene_pkg::add_triangle(pass, shape);
endfunction

// Checks the recorded returns of a context against one descriptor table and counts them. The
// sign selects requests by the sign of s: 0 positive, 1 negative, 2 both.
task automatic texture_check_pairs(input int unsigned ctx, input addr_t desc_base,
                                   input int unsigned sign, input string what,
                                   output int unsigned count);
  int unsigned errors;
  count = 0;
  errors = 0;
  foreach (texture_pairs[i]) begin
    texels_t texel;
    int texels;
    bit valid;
    if (int'(texture_pairs[i].request.ctx) != ctx) continue;
    if (sign < 2 && texture_pairs[i].request.s[0][31] != sign[0]) continue;
    count++;
    chr_ref_pkg::tex_lookup(render_texel_image, desc_base, texture_pairs[i].request, texel,
                            texels, valid);
    if (texture_pairs[i].texel !== texel) begin
      if (errors < 6) begin
        $display("[%0t] %s: ctx %0d unit %0d desc %0d s %08h t %08h: texels %h, expected %h",
                 $time, what, ctx, texture_pairs[i].unit, texture_pairs[i].request.desc,
                 texture_pairs[i].request.s[0], texture_pairs[i].request.t[0],
                 texture_pairs[i].texel, texel);
      end
      errors++;
    end
  end
  if (errors != 0) fail($sformatf("%s: %0d of %0d texel returns differ from the model", what,
                                  errors, count));
endtask

// Clocks of the first and last texture request of a context, or 0 and 0 when it has none.
function automatic void texture_request_span(input int unsigned ctx, output longint unsigned first,
                                             output longint unsigned last);
  first = 64'hFFFF_FFFF_FFFF_FFFF;
  last = 0;
  foreach (texture_pairs[i]) begin
    if (int'(texture_pairs[i].request.ctx) != ctx) continue;
    if (texture_pairs[i].cycle < first) first = texture_pairs[i].cycle;
    if (texture_pairs[i].cycle > last) last = texture_pairs[i].cycle;
  end
  if (last == 0) first = 0;
endfunction

// Clocks in which both contexts had texture requests behind them and ahead of them.
function automatic longint unsigned texture_overlap_clocks(input int unsigned first,
                                                           input int unsigned second);
  longint unsigned start[2];
  longint unsigned stop[2];
  longint unsigned from;
  longint unsigned to;
  texture_request_span(first, start[0], stop[0]);
  texture_request_span(second, start[1], stop[1]);
  from = (start[0] > start[1]) ? start[0] : start[1];
  to = (stop[0] < stop[1]) ? stop[0] : stop[1];
  return (to > from) ? to - from : 0;
endfunction

// Texture requests of a context accepted inside the overlap of both contexts' spans.
function automatic int unsigned texture_requests_in_overlap(input int unsigned ctx,
                                                            input int unsigned other);
  longint unsigned start[2];
  longint unsigned stop[2];
  int unsigned count;
  texture_request_span(ctx, start[0], stop[0]);
  texture_request_span(other, start[1], stop[1]);
  count = 0;
  foreach (texture_pairs[i]) begin
    if (int'(texture_pairs[i].request.ctx) != ctx) continue;
    if (texture_pairs[i].cycle >= start[1] && texture_pairs[i].cycle <= stop[1]) count++;
  end
  return count;
endfunction

function automatic bit texture_contexts_overlap(input int unsigned first, input int unsigned second);
  return texture_overlap_clocks(first, second) != 0;
endfunction

// SCENES
// Context 0 samples mipmapped and plain textures over a row of six tiles of cells. Context 1
// walks one block column of a 1024-texel-wide level (256 KiB), 1, 2 or 4 rows per pixel and
// both ways, in each of its two tile columns. Each context has more tiles than there are slots,
// because either pass can be ready first and take both slots before the other has a tile ready.
function automatic void texture_scene_multi(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;

  pass = chr_scene_pkg::pass_default(192, 16);
  pass.seed = seed;
  texture = chr_scene_pkg::texture_default(64, 64);
  texture.levels = 0;
  texture.mip_mode = MIP_LINEAR;
  texture.seed = seed + 1;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_default(37, 23);
  texture.levels = 0;
  texture.mip_mode = MIP_NEAREST;
  texture.wrap_s = WRAP_MIRROR;
  texture.seed = seed + 2;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_default(16, 16);
  texture.wrap_t = WRAP_CLAMP;
  texture.seed = seed + 3;
  pass.textures.push_back(texture);
  for (int s = 0; s < 48; s++) begin
    pass.states.push_back(texture_state(texture_constant(s % 3, 1 + s % 5, 2 + (s / 3) % 4,
                                                         6 * (s % 4) - 4, 1'b0, s % 7 == 3,
                                                         s % 5 == 2)));
  end
  texture_cells(pass, 8);
  render_add_pass(setup, pass, 0);

  pass = chr_scene_pkg::pass_default(64, 64);
  pass.seed = seed + 10;
  texture = chr_scene_pkg::texture_default(1024, 64);
  texture.wrap_s = WRAP_CLAMP;
  texture.seed = seed + 11;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 15, 6, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(0, 15, 6, 0, 1'b0, 1'b0, 1'b1)));
  pass.states.push_back(texture_state(texture_constant(0, 15, 5, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(0, 14, 4, 0, 1'b0, 1'b0, 1'b1)));
  for (int column = 0; column < 2; column++) begin
    for (int s = 0; s < 4; s++) begin
      chr_scene_pkg::add_rect(pass, 32 * column + 8 * s, 0, 32 * column + 8 * s + 4, 64, 1, s);
    end
  end
  render_add_pass(setup, pass, 1);
endfunction

// Half a tile over a 128x128 texture at two texels per pixel with a bias of +0.5, so LOD 1.5
// everywhere. The triangle leaves partly covered quads.
function automatic chr_scene_pkg::scene_pass_t texture_count_pass(input int unsigned seed,
                                                                  input mip_mode_e mode);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(32, 16);
  pass.seed = seed;
  texture = chr_scene_pkg::texture_default(128, 128);
  texture.levels = 0;
  texture.mip_mode = mode;
  texture.min_linear = 1'b1;
  texture.seed = seed + 1;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 6, 6, 8, 1'b0, 1'b0, 1'b0)));
  chr_scene_pkg::add_rect(pass, 0, 0, 32, 16, 1, 0);
  chr_scene_pkg::add_triangle(pass, render_tri(256 * 1 + 167, 256 * 1 + 67, 256 * 30 + 100,
                                               256 * 2 + 74, 256 * 10 + 3, 256 * 14 + 175, 1, 0));
  return pass;
endfunction

// The same pass with footprints of 8 texels across by 1 down and MAX_ANISO 16, so 8 probes, or
// the build's MaxAniso, at LOD 0.5.
function automatic chr_scene_pkg::scene_pass_t texture_count_pass_aniso(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = texture_count_pass(seed, MIP_NEAREST);
  pass.textures[0].max_aniso = 16;
  pass.states[0] = texture_state(texture_constant(0, 4, 7, 8, 1'b0, 1'b0, 1'b0));
  return pass;
endfunction

// Pass 0 spans four tiles and has a slow drain. Pass 1 loads its target, marks its triangles
// and negates s, so that its quads and requests are told apart at the ports.
function automatic void texture_scene_back_to_back(inout render_setup_t setup,
                                                   input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;

  pass = chr_scene_pkg::pass_default(64, 64);
  pass.seed = seed;
  texture = chr_scene_pkg::texture_default(16, 16);
  texture.seed = seed + 1;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 4, 4, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(0, 3, 5, 0, 1'b0, 1'b0, 1'b1)));
  chr_scene_pkg::add_rect(pass, 0, 0, 64, 64, 1, 0);
  chr_scene_pkg::add_rect(pass, 28, 36, 64, 64, 1, 1);
  render_add_pass(setup, pass, 0);

  pass = chr_scene_pkg::pass_default(64, 32);
  pass.seed = seed + 10;
  pass.color_load = LOAD_LOAD;
  texture = chr_scene_pkg::texture_default(32, 8);
  texture.wrap_t = WRAP_MIRROR;
  texture.seed = seed + 11;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 4, 4, 0, 1'b0, 1'b1, 1'b0)));
  texture_marked_rect(pass, 0, 0, 64, 20, 0, TextureLaterPass);
  texture_marked_rect(pass, 8, 20, 56, 32, 0, TextureLaterPass);
  render_add_pass(setup, pass, 0);
endfunction

// A 260x8 repeat-wrapped texture. Each band of 8 rows walks all its rows with s just above or
// below 0, so the footprints join columns 259 and 0 (block columns 64 and 0), and rows 7 and 0.
function automatic void texture_scene_wrap_260(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(8, 32);
  pass.seed = seed;
  texture = chr_scene_pkg::texture_default(260, 8);
  texture.seed = seed + 1;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 15, 3, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(0, 15, 3, 0, 1'b0, 1'b1, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(0, 12, 3, 0, 1'b0, 1'b0, 1'b1)));
  pass.states.push_back(texture_state(texture_constant(0, 9, 3, 0, 1'b0, 1'b1, 1'b1)));
  for (int band = 0; band < 4; band++) begin
    chr_scene_pkg::add_rect(pass, 0, 8 * band, 8, 8 * band + 8, 1, band);
  end
  render_add_pass(setup, pass, 0);
endfunction

// One 64x32 pass per context over a 64x64 RGBA8 bilinear texture at one texel per pixel, one
// TEXTURE request per quad.
function automatic void texture_scene_ways_zero(inout render_setup_t setup,
                                                input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  for (int c = 0; c < 2; c++) begin
    pass = chr_scene_pkg::pass_default(64, 32);
    pass.seed = seed + 10 * c;
    texture = chr_scene_pkg::texture_default(64, 64);
    texture.seed = seed + 10 * c + 1;
    pass.textures.push_back(texture);
    pass.states.push_back(texture_state(texture_constant(0, 6, 6, 0, 1'b0, 1'b0, 1'b0)));
    chr_scene_pkg::add_rect(pass, 0, 0, 64, 32, 1, 0);
    render_add_pass(setup, pass, c);
    setup.quad_quota[c] = 64;
  end
endfunction

// TESTS
task automatic texture_multi_context(output bit passed);
  render_setup_t setup;
  int unsigned checked[2];
  int unsigned counted[2];
  longint unsigned overlap;
  setup = render_setup_new();
  texture_scene_multi(setup, 61);
  setup.budget = 1_500_000;
  texture_cache_regs(0, 8'h3C, 7'd9);
  texture_cache_regs(1, 8'h04, 7'd1);
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  for (int c = 0; c < 2; c++) begin
    texture_check_pairs(c, setup.scenes[c].passes[0].tex_desc_base, 2, $sformatf("ctx %0d", c),
                        checked[c]);
  end
  note($sformatf("texel returns: ctx 0 %0d, ctx 1 %0d", checked[0], checked[1]));
  check(checked[0] != 0 && checked[1] != 0, "a context issued no texture request");
  for (int c = 0; c < 2; c++) begin
    longint unsigned first;
    longint unsigned last;
    texture_request_span(c, first, last);
    note($sformatf("ctx %0d texture requests from clock %0d to %0d", c, first, last));
  end
  overlap = texture_overlap_clocks(0, 1);
  counted[0] = texture_requests_in_overlap(0, 1);
  counted[1] = texture_requests_in_overlap(1, 0);
  note($sformatf("texture requests of both contexts overlap for %0d clocks, with %0d requests of ctx 0 and %0d of ctx 1 in that time",
                 overlap, counted[0], counted[1]));
  check(counted[0] >= TextureOverlapRequests && counted[1] >= TextureOverlapRequests,
        $sformatf("the two contexts' texture requests overlapped for %0d clocks only, with %0d and %0d requests in that time",
                  overlap, counted[0], counted[1]));
  passed = (test_failures == 0);
endtask

task automatic texture_texel_count(output bit passed);
  render_setup_t setup;
  chr_ref_pkg::image_t input_image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::image_t scratch;
  chr_ref_pkg::ref_ctx_t rings[NumContexts];
  chr_ref_pkg::ref_ctx_t phase_rings[3];
  chr_ref_pkg::ref_result_t results[3];
  chr_ref_pkg::ref_result_t total;
  render_target_t targets[$];
  logic [31:0] counter[3];
  logic [31:0] previous;
  int unsigned entries;
  int unsigned mismatches;
  string names[3];
  bit ok;

  setup = render_setup_new();
  render_add_pass(setup, texture_count_pass(71, MIP_NEAREST), 0);
  render_add_pass(setup, texture_count_pass(71, MIP_LINEAR), 0);
  render_add_pass(setup, texture_count_pass_aniso(71), 0);
  names = '{"bilinear", "trilinear", "anisotropic"};

  // Model each pass on its own ring range, and the whole ring for the final counters
  rings[0] = chr_scene_pkg::build_scene(input_image, setup.scenes[0], 0);
  entries = 1 << rings[0].ring_log2size;
  phase_rings[0] = rings[0];
  phase_rings[0].ring_head = (rings[0].ring_tail + 1) % entries;
  for (int p = 1; p < 3; p++) begin
    phase_rings[p] = rings[0];
    phase_rings[p].ring_tail = phase_rings[p - 1].ring_head;
    phase_rings[p].ring_head = (phase_rings[p].ring_tail + 1) % entries;
  end
  expected = input_image;
  for (int p = 0; p < 3; p++) results[p] = chr_ref_pkg::run_context(expected, phase_rings[p]);
  scratch = input_image;
  total = chr_ref_pkg::run_context(scratch, rings[0]);
  scratch.delete();
  for (int p = 0; p < 3; p++) begin
    check(results[p].fault_cause == FAULT_NONE, $sformatf("%s pass faults in the model",
                                                          names[p]));
    check(results[p].texel_count_min == results[p].texel_count_max,
          $sformatf("%s pass: the model's TEXEL_COUNT is a range", names[p]));
  end
  render_targets(setup, targets);
  set_budget(600_000);

  // Run the passes one doorbell at a time
  u_shader.set_latency(0, 300);
  render_load(input_image);
  render_texel_image = input_image;
  for (int c = 0; c < NumContexts; c++) render_texel_desc[c].delete();
  for (int p = 0; p < 3; p++) render_texel_desc[0].push_back(setup.scenes[0].passes[p].tex_desc_base);
  render_texel_checked = 0;
  render_texel_errors = 0;
  render_texel_check = 1'b1;
  render_texel_zero_ok = 1'b0;
  render_current_targets = targets;
  texture_watch_start();
  begin
    chr_ref_pkg::ref_ctx_t first_rings[NumContexts];
    first_rings = rings;
    first_rings[0] = phase_rings[0];
    render_program(setup, first_rings);
  end
  previous = 0;
  for (int p = 0; p < 3; p++) begin
    longint unsigned predicted;
    int unsigned requests;
    int unsigned per_pixel;
    int unsigned pixels;
    logic [31:0] count;
    if (p > 0) ring_doorbell(0, phase_rings[p].ring_head);
    wait_ring_tail(0, phase_rings[p].ring_head, 300_000, ok);
    read_reg(ctx_reg(0, TEXEL_COUNT), count);
    counter[p] = count - previous;
    previous = count;

    requests = 0;
    predicted = 0;
    foreach (texture_pairs[i]) begin
      texels_t texel;
      int texels;
      bit valid;
      if (texture_pairs[i].request.ctx != 0) continue;
      requests++;
      chr_ref_pkg::tex_lookup(render_texel_image, setup.scenes[0].passes[p].tex_desc_base,
                              texture_pairs[i].request, texel, texels, valid);
      predicted += longint'(texels);
    end
    texture_pairs.delete();
    per_pixel = (p == 0) ? 4 : ((p == 1) ? 8 : 4 * ((MaxAniso < 8) ? MaxAniso : 8));
    pixels = (requests == 0) ? 1 : 4 * requests;
    note($sformatf("%s: %0d requests of 4 pixels, TEXEL_COUNT %0d, %0d.%02d texels per pixel",
                   names[p], requests, counter[p], counter[p] / pixels,
                   100 * (counter[p] % pixels) / pixels));
    check(requests != 0 && requests == results[p].tex_requests,
          $sformatf("%s: %0d texture requests, the model gives %0d", names[p], requests,
                    results[p].tex_requests));
    check(longint'(counter[p]) == longint'(4 * per_pixel) * requests,
          $sformatf("%s: TEXEL_COUNT grew by %0d for %0d requests, expected %0d per pixel",
                    names[p], counter[p], requests, per_pixel));
    check(longint'(counter[p]) == predicted,
          $sformatf("%s: TEXEL_COUNT grew by %0d, the model's filter fetches %0d", names[p],
                    counter[p], predicted));
    check(longint'(counter[p]) == results[p].texel_count_min,
          $sformatf("%s: TEXEL_COUNT grew by %0d, the model's pass gives %0d", names[p],
                    counter[p], results[p].texel_count_min));
  end
  render_texel_check = 1'b0;
  texture_watch = 1'b0;

  render_check_context(0, rings[0], total, 1'b0);
  render_compare(expected, targets, test_name, mismatches);
  if (mismatches != 0) fail($sformatf("%0d bytes differ from the model", mismatches));
  if (render_texel_errors != 0) begin
    fail($sformatf("%0d of %0d texel returns differ from the model", render_texel_errors,
                   render_texel_checked));
  end
  passed = (test_failures == 0);
endtask

task automatic texture_back_to_back(output bit passed);
  render_setup_t setup;
  chr_scene_pkg::scene_pass_t first;
  chr_scene_pkg::scene_pass_t second;
  longint unsigned first_end;
  longint unsigned table_read;
  longint unsigned load_read;
  longint unsigned request_first;
  longint unsigned request_last;
  int unsigned first_rows;
  int unsigned first_tiles;
  int unsigned tiles;
  int unsigned count;

  setup = render_setup_new();
  texture_scene_back_to_back(setup, 81);
  setup.shader_latency_min = 150;
  setup.shader_latency_max = 600;
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  first = setup.scenes[0].passes[0];
  second = setup.scenes[0].passes[1];

  // Each pass's returns against its own descriptor table
  texture_check_pairs(0, first.tex_desc_base, 0, "pass 0", count);
  check(count != 0, "pass 0 issued no texture request");
  texture_check_pairs(0, second.tex_desc_base, 1, "pass 1", count);
  check(count != 0, "pass 1 issued no texture request");

  // Pass 0 ends at the last response to a write into its targets
  first_rows = (first.height + 31) / 32;
  first_tiles = first_rows * ((first.width + 31) / 32);
  first_end = 0;
  foreach (texture_writes[i]) begin
    if (texture_writes[i].id != 0) continue;
    if ((texture_writes[i].addr >= first.color_base &&
         texture_writes[i].addr < first.color_base + first.color_pitch * 32 * first_rows) ||
        (texture_writes[i].addr >= first.depth_base &&
         texture_writes[i].addr < first.depth_base + 16384 * first_tiles)) begin
      if (texture_writes[i].cycle > first_end) first_end = texture_writes[i].cycle;
    end
  end

  // Pass 1's tile table is read for a granted tile, and its loads wait for pass 0's end
  tiles = ((second.height + 31) / 32) * ((second.width + 31) / 32);
  table_read = 64'hFFFF_FFFF_FFFF_FFFF;
  load_read = 64'hFFFF_FFFF_FFFF_FFFF;
  foreach (texture_reads[i]) begin
    if (texture_reads[i].id != 0) continue;
    if (texture_reads[i].addr + AxiBeatBytes > second.tile_table &&
        texture_reads[i].addr < second.tile_table + 8 * tiles &&
        texture_reads[i].cycle < table_read) begin
      table_read = texture_reads[i].cycle;
    end
    if (texture_reads[i].addr >= second.color_base &&
        texture_reads[i].addr < second.color_base + second.color_pitch * 32 * ((second.height + 31) / 32) &&
        texture_reads[i].cycle < load_read) begin
      load_read = texture_reads[i].cycle;
    end
  end
  request_first = 64'hFFFF_FFFF_FFFF_FFFF;
  request_last = 0;
  foreach (texture_pairs[i]) begin
    if (texture_pairs[i].request.ctx != 0) continue;
    if (texture_pairs[i].request.s[0][31] && texture_pairs[i].cycle < request_first) begin
      request_first = texture_pairs[i].cycle;
    end
    if (!texture_pairs[i].request.s[0][31] && texture_pairs[i].cycle > request_last) begin
      request_last = texture_pairs[i].cycle;
    end
  end
  note($sformatf("pass 0: last dispatch %0d, last request %0d, ended %0d; pass 1: table read %0d, first load read %0d, first dispatch %0d, first request %0d",
                 texture_disp_last[0][0], request_last, first_end, table_read, load_read,
                 texture_disp_first[0][1], request_first));
  check(first_end != 0, "no write response of pass 0 was seen");
  check(table_read < first_end,
        "pass 1's tile table was first read after pass 0 ended, so no tile waited in PREPARE");
  check(texture_disp_last[0][0] < first_end && request_last < first_end,
        "pass 0 still dispatched or sampled after its end");
  check(load_read > first_end, $sformatf("pass 1 loaded its target at cycle %0d, before pass 0 ended at %0d",
                                         load_read, first_end));
  check(texture_disp_first[0][1] > first_end,
        $sformatf("pass 1 dispatched at cycle %0d, before pass 0 ended at %0d",
                  texture_disp_first[0][1], first_end));
  check(request_first > first_end,
        $sformatf("pass 1 sampled at cycle %0d, before pass 0 ended at %0d", request_first,
                  first_end));
  passed = (test_failures == 0);
endtask

task automatic texture_wrap_260(output bit passed);
  render_setup_t setup;
  chr_ref_pkg::tex_desc_t desc;
  int unsigned count;
  int unsigned joined;
  bit valid;
  setup = render_setup_new();
  texture_scene_wrap_260(setup, 91);
  setup.budget = 600_000;
  texture_cache_regs(0, 8'h10, 7'd64);
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  texture_check_pairs(0, setup.scenes[0].passes[0].tex_desc_base, 2, "ctx 0", joined);

  // Requests whose footprint takes column 259 and column 0 of level 0
  count = 0;
  valid = chr_ref_pkg::tex_desc_decode(render_texel_image,
                                       setup.scenes[0].passes[0].tex_desc_base, 0, desc);
  check(valid, "the descriptor does not decode");
  foreach (texture_pairs[i]) begin
    for (int p = 0; p < 4; p++) begin
      int x0;
      int x1;
      int weight;
      chr_ref_pkg::wrap_axis(desc.wrap_s, chr_ref_pkg::fp32_to_fixed(texture_pairs[i].request.s[p]),
                             desc.width, 1'b1, x0, x1, weight);
      if (x0 == 259 && x1 == 0) begin
        count++;
        break;
      end
    end
  end
  note($sformatf("%0d texel returns, %0d with a footprint across columns 259 and 0", joined,
                 count));
  check(count != 0, "no footprint joined columns 259 and 0");
  passed = (test_failures == 0);
endtask

// A TEX_WAYS write of zero is refused and the context keeps its earlier mask, so its texture
// requests are answered. Context 0 is rung first and context 1 200 clocks later.
task automatic texture_ways_zero(output bit passed);
  render_setup_t setup;
  chr_ref_pkg::image_t input_image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::ref_ctx_t rings[NumContexts];
  chr_ref_pkg::ref_ctx_t idle_rings[NumContexts];
  chr_ref_pkg::ref_result_t results[NumContexts];
  render_target_t targets[$];
  logic [7:0] ways;
  longint unsigned deadline;
  int unsigned answered[2];
  int unsigned open_requests;
  int unsigned mismatches;
  bit ok;

  // Build and model
  setup = render_setup_new();
  texture_scene_ways_zero(setup, 101);
  for (int c = 0; c < 2; c++) begin
    rings[c] = chr_scene_pkg::build_scene(input_image, setup.scenes[c], c);
  end
  expected = input_image;
  for (int c = 0; c < 2; c++) begin
    results[c] = chr_ref_pkg::run_context(expected, rings[c]);
    check(results[c].fault_cause == FAULT_NONE && results[c].tex_requests != 0,
          $sformatf("ctx %0d: the model faults or samples nothing", c));
    note($sformatf("ctx %0d: %0d tiles, %0d to %0d quads, %0d texture requests", c,
                   results[c].tile_count, results[c].quad_count_min, results[c].quad_count_max,
                   results[c].tex_requests));
  end
  render_targets(setup, targets);
  set_budget(400_000);

  // Memory within 60 clocks, shader cores within 60
  u_mem.set_latency(1, 60, 1, 60);
  u_mem.set_backpressure(0, 0, 0, 0, 0);
  u_shader.set_latency(0, 60);
  render_load(input_image);
  render_texel_image = input_image;

  // Way mask, then the refused zero
  ways = 8'(tb_random(1, 255));
  note($sformatf("ctx 0 TEX_WAYS 0x%02h, then 0", ways));
  write_reg(ctx_reg(0, TEX_WAYS), 32'(ways));
  write_reg_expect(ctx_reg(0, TEX_WAYS), 32'h0, 4'hF, RespSlvErr);
  expect_reg(ctx_reg(0, TEX_WAYS), 32'(ways), 32'hFFFF_FFFF);

  // Program both contexts with empty rings, then ring them apart
  idle_rings = rings;
  for (int c = 0; c < 2; c++) idle_rings[c].ring_head = rings[c].ring_tail;
  texture_watch_start();
  render_program(setup, idle_rings);
  ring_doorbell(0, rings[0].ring_head);
  wait_cycles(200);
  ring_doorbell(1, rings[1].ring_head);

  // Both passes end
  deadline = cycle + 200_000;
  for (int c = 0; c < 2; c++) begin
    wait_ring_tail(c, rings[c].ring_head, (deadline > cycle) ? deadline - cycle : 1, ok);
  end
  texture_watch = 1'b0;

  // Every accepted request answered with the model's texels
  open_requests = 0;
  for (int unit = 0; unit < NumTexUnits; unit++) open_requests += texture_open[unit].size();
  check(open_requests == 0, $sformatf("%0d accepted texture requests were not answered",
                                      open_requests));
  for (int c = 0; c < 2; c++) begin
    texture_check_pairs(c, setup.scenes[c].passes[0].tex_desc_base, 2, $sformatf("ctx %0d", c),
                        answered[c]);
    check(answered[c] == results[c].tex_requests,
          $sformatf("ctx %0d: %0d texture requests answered, the model gives %0d", c,
                    answered[c], results[c].tex_requests));
  end
  note($sformatf("texture requests answered: ctx 0 %0d, ctx 1 %0d, %0d left open", answered[0],
                 answered[1], open_requests));

  // Counters, images and the kept mask
  for (int c = 0; c < 2; c++) render_check_context(c, rings[c], results[c], 1'b0);
  render_compare(expected, targets, test_name, mismatches);
  if (mismatches != 0) fail($sformatf("%0d bytes differ from the model", mismatches));
  expect_reg(ctx_reg(0, TEX_WAYS), 32'(ways), 32'hFFFF_FFFF);
  expect_reg(ctx_reg(1, TEX_WAYS), 32'hFF, 32'hFFFF_FFFF);
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic texture_test_names(output string names[$]);
  names = '{
    "texture_multi_context",
    "texture_texel_count",
    "texture_back_to_back",
    "texture_wrap_260",
    "texture_ways_zero"
  };
endtask

task automatic run_texture_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "texture_multi_context": texture_multi_context(passed);
    "texture_texel_count": texture_texel_count(passed);
    "texture_back_to_back": texture_back_to_back(passed);
    "texture_wrap_260": texture_wrap_260(passed);
    "texture_ways_zero": texture_ways_zero(passed);
    default: found = 1'b0;
  endcase
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
