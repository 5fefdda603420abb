// TEXTURE FORMAT AND ANISOTROPY TESTS
// Scenes pass small counts to wide arguments, and the request driver keeps its bookkeeping
// with blocking assignments.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam logic [TexTagWidth-1:0] TexDirectTagBase = 16'h8000;
localparam longint unsigned TexFormatBudget = 150_000;  // clocks, about ten times a pass

// What the model's traces of the checked returns show.
typedef struct {
  int unsigned requests;
  int unsigned nearest;
  int unsigned linear;
  int unsigned trilinear;
  int unsigned magnified;
  int unsigned minified;
  int unsigned last_level;    // minified onto the 1x1 level of a chain
  int unsigned probes[5];     // by log2 of the probe count
  int unsigned limited;       // fewer probes than the footprint's ratio asks for
  int unsigned diagonal;      // several probes on a footprint with both s and t changing
  longint unsigned texels;    // TEXEL_COUNT increment
} tex_seen_t;

function automatic tex_seen_t tex_seen_new();
  tex_seen_t seen;
  seen.requests = 0;
  seen.nearest = 0;
  seen.linear = 0;
  seen.trilinear = 0;
  seen.magnified = 0;
  seen.minified = 0;
  seen.last_level = 0;
  foreach (seen.probes[i]) seen.probes[i] = 0;
  seen.limited = 0;
  seen.diagonal = 0;
  seen.texels = 0;
  return seen;
endfunction

// Adds one request to the tally, traced through the model.
function automatic void tex_seen_add(inout tex_seen_t seen, const ref chr_ref_pkg::image_t image,
                                     input addr_t desc_base, input tex_req_t request);
  /* verilator no_inline_task */
  chr_ref_pkg::tex_desc_t desc;
  chr_ref_pkg::tex_trace_t trace;
  texels_t texel;
  longint rmax;
  longint rmin;
  if (!chr_ref_pkg::tex_desc_decode(image, desc_base, int'(request.desc), desc)) return;
  chr_ref_pkg::tex_filter(image, desc, request.explicit_lod, request.lod, request.s, request.t,
                          texel, trace);
  seen.requests++;
  seen.texels += longint'(trace.texels);
  if (trace.linear) seen.linear++;
  else seen.nearest++;
  if (trace.minify) seen.minified++;
  else seen.magnified++;
  if (trace.minify && desc.mip_mode == MIP_LINEAR) seen.trilinear++;
  if (trace.minify && desc.levels > 1 && trace.level0 == desc.levels - 1) seen.last_level++;
  seen.probes[$clog2(trace.probes)]++;
  rmax = (trace.rx > trace.ry) ? trace.rx : trace.ry;
  rmin = (trace.rx > trace.ry) ? trace.ry : trace.rx;
  if (rmin != 0 && !request.explicit_lod) begin
    longint k;
    k = (chr_ref_pkg::log2_fixed(64'(rmax)) - chr_ref_pkg::log2_fixed(64'(rmin)) + 511) >> 9;
    if (k > longint'($clog2(trace.probes))) seen.limited++;
  end
  if (trace.probes > 1 && trace.s_fixed[1] != trace.s_fixed[0] &&
      trace.t_fixed[1] != trace.t_fixed[0]) begin
    seen.diagonal++;
  end
endfunction

// Tally of the recorded returns of a context.
function automatic tex_seen_t tex_seen_pairs(input int unsigned ctx, input addr_t desc_base);
  tex_seen_t seen;
  seen = tex_seen_new();
  foreach (texture_pairs[i]) begin
    if (int'(texture_pairs[i].request.ctx) != ctx) continue;
    tex_seen_add(seen, render_texel_image, desc_base, texture_pairs[i].request);
  end
  return seen;
endfunction

function automatic string tex_seen_text(input tex_seen_t seen);
  return $sformatf("%0d requests: %0d nearest, %0d linear, %0d trilinear, %0d magnified, %0d minified, %0d on the last level, probes 1/2/4/8/16 %0d/%0d/%0d/%0d/%0d, %0d limited, %0d diagonal",
                   seen.requests, seen.nearest, seen.linear, seen.trilinear, seen.magnified,
                   seen.minified, seen.last_level, seen.probes[0], seen.probes[1],
                   seen.probes[2], seen.probes[3], seen.probes[4], seen.limited, seen.diagonal);
endfunction

// Every channel value of the returns of a context, counted.
function automatic void tex_channel_values(input int unsigned ctx, input int channel,
                                           output int unsigned counts[logic [15:0]]);
  counts.delete();
  foreach (texture_pairs[i]) begin
    if (int'(texture_pairs[i].request.ctx) != ctx) continue;
    for (int p = 0; p < 4; p++) begin
      logic [15:0] value;
      value = texture_pairs[i].texel[p][16*channel+:16];
      if (counts.exists(value)) counts[value]++;
      else counts[value] = 1;
    end
  end
endfunction

// SCENES
// Six descriptors of one format: nearest, bilinear, nearest and linear mip selection,
// trilinear, non-power-of-two chains and every wrap mode. Cells of one quad each magnify and
// minify, negate coordinates, bias the LOD and push an explicit LOD past the 1x1 level.
function automatic void tex_scene_format(inout render_setup_t setup, input logic [3:0] format,
                                         input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(32, 4);
  pass.seed = seed;

  texture = chr_scene_pkg::texture_of_format(16, 16, format, seed + 1);
  texture.mag_linear = 1'b0;
  texture.min_linear = 1'b0;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_of_format(16, 16, format, seed + 2);
  texture.wrap_s = WRAP_MIRROR;
  texture.wrap_t = WRAP_CLAMP;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_of_format(64, 64, format, seed + 3);
  texture.levels = 0;
  texture.mip_mode = MIP_NEAREST;
  texture.wrap_s = WRAP_CLAMP;
  texture.wrap_t = WRAP_MIRROR;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_of_format(64, 64, format, seed + 4);
  texture.levels = 0;
  texture.mip_mode = MIP_LINEAR;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_of_format(37, 23, format, seed + 5);
  texture.levels = 0;
  texture.mip_mode = MIP_LINEAR;
  texture.min_linear = 1'b0;
  texture.wrap_s = WRAP_MIRROR;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_of_format(20, 12, format, seed + 6);
  texture.levels = 0;
  texture.mip_mode = MIP_NEAREST;
  texture.max_lod = 40;
  texture.wrap_t = WRAP_CLAMP;
  pass.textures.push_back(texture);

  for (int s = 0; s < 24; s++) begin
    int lod;
    bit explicit_lod;
    lod = (s % 4 == 1) ? 16 : ((s % 4 == 3) ? -12 : 0);
    explicit_lod = s >= 18;
    if (s >= 18) lod = (s >= 21) ? 127 : 24;
    pass.states.push_back(texture_state(texture_constant(s % 6, 2 + s / 6 + s % 2,
                                                         3 + s / 6 - s % 2, lod, explicit_lod,
                                                         s % 3 == 1, s % 5 == 2)));
  end
  texture_cells(pass, 2);
  render_add_pass(setup, pass, 0);
endfunction

// A 16x16 sRGB texture read one texel per pixel, so all 256 codes, then bilinear at half
// scale and trilinear on a chain.
function automatic void tex_scene_srgb_codes(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.seed = seed;
  texture = chr_scene_pkg::texture_of_format(16, 16, FMT_SRGB8_A8, seed + 1);
  texture.pattern = 3;
  texture.mag_linear = 1'b0;
  pass.textures.push_back(texture);
  texture.mag_linear = 1'b1;
  pass.textures.push_back(texture);
  texture = chr_scene_pkg::texture_of_format(32, 32, FMT_SRGB8_A8, seed + 2);
  texture.levels = 0;
  texture.mip_mode = MIP_LINEAR;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 4, 4, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(1, 5, 5, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(2, 3, 2, 8, 1'b0, 1'b0, 1'b0)));
  chr_scene_pkg::add_rect(pass, 0, 0, 16, 16, 1, 0);
  chr_scene_pkg::add_rect(pass, 16, 0, 32, 16, 1, 1);
  chr_scene_pkg::add_rect(pass, 0, 16, 32, 32, 1, 2);
  render_add_pass(setup, pass, 0);
endfunction

// RGBA16F textures full of NaN, infinities, zeros of both signs and denormals, read nearest,
// bilinear, trilinear and with probes.
function automatic void tex_scene_fp16_specials(inout render_setup_t setup,
                                                input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(32, 8);
  pass.seed = seed;
  for (int i = 0; i < 4; i++) begin
    texture = chr_scene_pkg::texture_of_format(16 << (i / 2), 16, FMT_RGBA16F, seed + i);
    texture.pattern = 2;
    texture.mag_linear = i % 2;
    texture.levels = 0;
    texture.mip_mode = (i >= 2) ? MIP_LINEAR : MIP_NEAREST;
    texture.max_aniso = (i == 3) ? 4 : 1;
    pass.textures.push_back(texture);
  end
  for (int s = 0; s < 16; s++) begin
    pass.states.push_back(texture_state(texture_constant(s % 4, 3 + s / 4, 4 + (s % 3), 0,
                                                         1'b0, s % 2 == 1, 1'b0)));
  end
  texture_cells(pass, 4);
  render_add_pass(setup, pass, 0);
endfunction

// RGB10A2 fields at 0, 1, 1022 and 1023 and every alpha, returned as they are by nearest
// filtering at one texel per pixel or less, and mixed by bilinear and trilinear filtering.
function automatic void tex_scene_rgb10a2_extremes(inout render_setup_t setup,
                                                   input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(32, 4);
  pass.seed = seed;
  for (int i = 0; i < 3; i++) begin
    texture = chr_scene_pkg::texture_of_format(16, 16, FMT_RGB10A2, seed + i);
    texture.pattern = 4;
    texture.mag_linear = i != 0;
    texture.min_linear = i != 0;
    texture.levels = (i == 2) ? 0 : 1;
    texture.mip_mode = (i == 2) ? MIP_LINEAR : MIP_NONE;
    pass.textures.push_back(texture);
  end
  for (int s = 0; s < 8; s++) begin
    pass.states.push_back(texture_state(texture_constant(s % 3, 4 + (s / 3) % 2, 4 + s % 2, 0,
                                                         1'b0, s >= 4, 1'b0)));
  end
  texture_cells(pass, 4);
  render_add_pass(setup, pass, 0);
endfunction

// A D24S8 descriptor that is valid beside one of format 9.
function automatic void tex_scene_bad_format(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(64, 32);
  pass.seed = seed;
  texture = chr_scene_pkg::texture_of_format(16, 16, FMT_D24S8, seed + 1);
  pass.textures.push_back(texture);
  texture.format = 4'd9;
  pass.textures.push_back(texture);
  pass.states.push_back(texture_state(texture_constant(0, 4, 4, 0, 1'b0, 1'b0, 1'b0)));
  pass.states.push_back(texture_state(texture_constant(1, 4, 4, 0, 1'b0, 1'b0, 1'b0)));
  chr_scene_pkg::add_rect(pass, 0, 0, 8, 8, 1, 0);
  chr_scene_pkg::add_rect(pass, 40, 10, 44, 14, 1, 1);
  render_add_pass(setup, pass, 0);
endfunction

// Two contexts at once: RGBA16F and RGBA8 chains on context 0, RGB565, sRGB and R8 on
// context 1, each larger than its share of the cache.
function automatic void tex_scene_two_contexts(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  logic [3:0] formats[2][3];
  formats = '{'{FMT_RGBA16F, FMT_RGBA8, FMT_RGBA16F}, '{FMT_RGB565, FMT_SRGB8_A8, FMT_R8}};
  for (int c = 0; c < 2; c++) begin
    pass = chr_scene_pkg::pass_default(96, 16);
    pass.seed = seed + 10 * c;
    for (int i = 0; i < 3; i++) begin
      texture = chr_scene_pkg::texture_of_format(128 >> i, 128, formats[c][i], seed + 10 * c + i);
      texture.levels = 0;
      texture.mip_mode = MIP_LINEAR;
      texture.wrap_s = 2'(i);
      pass.textures.push_back(texture);
    end
    for (int s = 0; s < 24; s++) begin
      pass.states.push_back(texture_state(texture_constant(s % 3, 1 + (s + c) % 5, 2 + s % 4, 0,
                                                           1'b0, s % 7 == 3, 1'b0)));
    end
    texture_cells(pass, 8);
    render_add_pass(setup, pass, c);
  end
endfunction

// Footprints along both axes on a 64x64 chain: s steps 2^(6 - shift_s) texels per pixel and
// t likewise, for ratios from 1 to 32 on descriptors of MAX_ANISO 1 to 16.
function automatic void tex_scene_aniso_axes(inout render_setup_t setup, input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_texture_t texture;
  pass = chr_scene_pkg::pass_default(32, 4);
  pass.seed = seed;
  for (int i = 0; i < 5; i++) begin
    texture = chr_scene_pkg::texture_of_format(64, 64, (i == 4) ? FMT_RGBA16F : FMT_RGBA8,
                                               seed + i);
    texture.levels = 0;
    texture.mip_mode = (i % 2) ? MIP_NEAREST : MIP_LINEAR;
    texture.max_aniso = 1 << i;
    pass.textures.push_back(texture);
  end
  for (int s = 0; s < 24; s++) begin
    int major;
    int minor;
    major = 1 + s % 5;
    minor = major + 1 + (s / 5) % 5;
    if (minor > 9) minor = 9;
    if (s % 2 == 0) begin
      pass.states.push_back(texture_state(texture_constant(s % 5, major, minor, 0, 1'b0,
                                                           s % 3 == 0, 1'b0)));
    end else begin
      pass.states.push_back(texture_state(texture_constant(s % 5, minor, major, 0, 1'b0, 1'b0,
                                                           s % 3 == 0)));
    end
  end
  texture_cells(pass, 2);
  render_add_pass(setup, pass, 0);
endfunction

// DIRECT REQUESTS
// Footprints that the TEXTURE program cannot make (diagonal ones) are sent on the request
// port through the shader-core model's own queue while a context renders flat quads, so the
// model keeps the handshakes. Their tags lie above TexDirectTagBase and belong to no quad.
function automatic tex_req_t tex_direct_request(input int unsigned index, input int unsigned desc,
                                                input real width, input real height,
                                                input real center_u, input real center_v,
                                                input real major, input real minor,
                                                input real angle, input bit major_down,
                                                input int lod, input bit explicit_lod);
  /* verilator no_inline_task */
  tex_req_t request;
  real ax;
  real ay;
  real bx;
  real by;
  ax = major * $cos(angle);
  ay = major * $sin(angle);
  bx = -minor * $sin(angle);
  by = minor * $cos(angle);
  request.tag = TexDirectTagBase + 16'(index);
  request.ctx = '0;
  request.desc = 8'(desc);
  request.explicit_lod = explicit_lod;
  request.lod = 16'(lod);
  for (int p = 0; p < 4; p++) begin
    real u;
    real v;
    int across;
    int down;
    across = major_down ? (p >> 1) : (p & 1);
    down = major_down ? (p & 1) : (p >> 1);
    u = center_u + across * ax + down * bx;
    v = center_v + across * ay + down * by;
    request.s[p] = chr_ref_tex_pkg::tex_real_to_fp32(u / width);
    request.t[p] = chr_ref_tex_pkg::tex_real_to_fp32(v / height);
  end
  return request;
endfunction

// Footprints of every ratio in the list, turned through angles from 0 to 165 degrees, with
// the major axis across or down the quad, plus explicit-LOD and zero-area ones.
function automatic void tex_direct_requests(input int unsigned desc_count, input int unsigned seed,
                                            output tex_req_t requests[$]);
  /* verilator no_inline_task */
  real ratios[11];
  real angles[8];
  rng_t rng;
  int unsigned index;
  ratios = '{1.0, 1.5, 2.0, 3.0, 4.0, 6.0, 8.0, 11.0, 16.0, 24.0, 40.0};
  angles = '{0.0, 0.7853981634, 1.5707963268, 2.3561944902, 0.4636476090, 1.1071487178,
             2.6779450446, 2.0344439358};
  rng = rng_seed(seed, 32'h414E_4953);
  requests.delete();
  index = 0;
  foreach (angles[a]) begin
    foreach (ratios[r]) begin
      real minor;
      real center_u;
      real center_v;
      minor = (r % 3 == 0) ? 0.75 : ((r % 3 == 1) ? 1.0 : 2.5);
      center_u = real'(rng_range(rng, 0, 8191)) / 64.0 - 32.0;
      center_v = real'(rng_range(rng, 0, 8191)) / 64.0 - 32.0;
      requests.push_back(tex_direct_request(index, index % desc_count, 128.0, 128.0, center_u,
                                            center_v, ratios[r] * minor, minor, angles[a],
                                            (index / 3) % 2 == 1, int'(rng_range(rng, 0, 96)) - 48,
                                            1'b0));
      index++;
    end
  end
  for (int i = 0; i < 6; i++) begin
    requests.push_back(tex_direct_request(index, index % desc_count, 128.0, 128.0, 17.25 * i,
                                          40.5, 8.0, (i < 3) ? 0.0 : 1.0, 0.5 * i, i % 2 == 1,
                                          (i < 3) ? 0 : 64 * i, i >= 3));
    index++;
  end
endfunction

// Hands the requests to the shader-core model, split over the texture units.
task automatic tex_direct_send(input tex_req_t requests[$]);
  foreach (requests[i]) begin
    int unsigned unit;
    unit = i % NumTexUnits;
    @(negedge clk);
    u_shader.tex_owner[unit][requests[i].tag] = '{0, 64'hFFFF_FFFF_FFFF_FFFF};
    u_shader.tex_issue_q[unit][requests[i].ctx].push_back(requests[i]);
  end
endtask

// Renders a flat pass on context 0 with the given textures and sends the requests during
// it. Every return is checked against the model, and TEXEL_COUNT must grow by the model's
// texels of the requests alone.
task automatic tex_direct_run(input chr_scene_pkg::scene_texture_t textures[$],
                              input int unsigned seed, input tex_req_t requests[$],
                              output tex_seen_t seen);
  render_setup_t setup;
  chr_scene_pkg::scene_pass_t pass;
  chr_ref_pkg::image_t input_image;
  chr_ref_pkg::image_t expected;
  chr_ref_pkg::ref_ctx_t rings[NumContexts];
  chr_ref_pkg::ref_result_t result;
  render_target_t targets[$];
  logic [31:0] texels;
  int unsigned answered;
  int unsigned mismatches;
  longint unsigned start;
  bit ok;

  setup = render_setup_new();
  pass = chr_scene_pkg::pass_default(128, 64);
  pass.seed = seed;
  foreach (textures[i]) pass.textures.push_back(textures[i]);
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF30_6090));
  chr_scene_pkg::add_rect(pass, 0, 0, 128, 64, 1, 0);
  render_add_pass(setup, pass, 0);
  rings[0] = chr_scene_pkg::build_scene(input_image, setup.scenes[0], 0);
  expected = input_image;
  result = chr_ref_pkg::run_context(expected, rings[0]);
  check(result.fault_cause == FAULT_NONE && result.texel_count_max == 0,
        "the flat pass faults or samples in the model");
  render_targets(setup, targets);
  set_budget(TexFormatBudget);

  u_shader.set_latency(200, 400);
  render_load(input_image);
  render_texel_image = input_image;
  for (int c = 0; c < NumContexts; c++) render_texel_desc[c].delete();
  render_texel_desc[0].push_back(setup.scenes[0].passes[0].tex_desc_base);
  render_texel_checked = 0;
  render_texel_errors = 0;
  render_texel_check = 1'b1;
  render_texel_zero_ok = 1'b0;
  render_current_targets = targets;
  texture_watch_start();
  render_program(setup, rings);

  // Send once the pass has started dispatching, and wait for every answer
  start = cycle;
  while (texture_disp_first[0][0] == 64'hFFFF_FFFF_FFFF_FFFF && cycle - start < 20_000) begin
    @(posedge clk);
  end
  check(texture_disp_first[0][0] != 64'hFFFF_FFFF_FFFF_FFFF, "the flat pass never dispatched");
  tex_direct_send(requests);
  start = cycle;
  answered = 0;
  while (answered < requests.size() && cycle - start < 50_000) begin
    @(posedge clk);
    answered = texture_pairs.size();
  end
  check(answered == requests.size(), $sformatf("%0d of %0d requests answered", answered,
                                                requests.size()));
  note($sformatf("requests sent by clock %0d and answered by %0d, flat quads dispatched until %0d",
                 start, cycle, texture_disp_last[0][0]));
  wait_ring_tail(0, rings[0].ring_head, 50_000, ok);
  render_texel_check = 1'b0;
  texture_watch = 1'b0;

  seen = tex_seen_pairs(0, setup.scenes[0].passes[0].tex_desc_base);
  note(tex_seen_text(seen));
  read_reg(ctx_reg(0, TEXEL_COUNT), texels);
  check(longint'(texels) == seen.texels,
        $sformatf("TEXEL_COUNT is %0d, the model fetches %0d texels for the requests", texels,
                  seen.texels));
  render_compare(expected, targets, test_name, mismatches);
  if (mismatches != 0) fail($sformatf("%0d bytes differ from the model", mismatches));
  if (render_texel_errors != 0 || render_texel_checked != requests.size()) begin
    fail($sformatf("%0d of %0d texel returns differ from the model", render_texel_errors,
                   render_texel_checked));
  end
endtask

// TESTS
task automatic tex_format_test(input logic [3:0] format, input int unsigned seed,
                               output bit passed);
  render_setup_t setup;
  tex_seen_t seen;
  int unsigned count;
  setup = render_setup_new();
  tex_scene_format(setup, format, seed);
  setup.budget = TexFormatBudget;
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  texture_check_pairs(0, setup.scenes[0].passes[0].tex_desc_base, 2, "ctx 0", count);
  seen = tex_seen_pairs(0, setup.scenes[0].passes[0].tex_desc_base);
  note(tex_seen_text(seen));
  check(seen.nearest != 0 && seen.linear != 0 && seen.trilinear != 0,
        "the returns miss nearest, bilinear or trilinear filtering");
  check(seen.magnified != 0 && seen.minified != 0 && seen.last_level != 0,
        "the returns miss magnification, minification or the last level");
  if (format == FMT_D24S8) begin
    int unsigned stencils[logic [15:0]];
    tex_channel_values(0, 1, stencils);
    check(stencils.num() > 16, $sformatf("only %0d stencil and depth values returned",
                                         stencils.num()));
  end
  passed = (test_failures == 0);
endtask

task automatic texture_fmt_srgb_codes(output bit passed);
  render_setup_t setup;
  int unsigned counts[logic [15:0]];
  int unsigned missing;
  setup = render_setup_new();
  tex_scene_srgb_codes(setup, 111);
  setup.budget = TexFormatBudget;
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;

  // Each code's decoded red, widened, must be among the returns
  tex_channel_values(0, 0, counts);
  missing = 0;
  for (int code = 0; code < 256; code++) begin
    if (!counts.exists(16'(chr_ref_tex_pkg::tex_widen(chr_ref_tex_pkg::tex_srgb(code), 12, 16))))
    begin
      missing++;
    end
  end
  note($sformatf("%0d red values returned, %0d of the 256 codes missing", counts.num(), missing));
  check(missing == 0, $sformatf("%0d sRGB codes were not returned", missing));
  passed = (test_failures == 0);
endtask

task automatic texture_fmt_fp16_specials(output bit passed);
  render_setup_t setup;
  tex_seen_t seen;
  int unsigned nan;
  int unsigned pos_inf;
  int unsigned neg_inf;
  int unsigned denormal;
  int unsigned zero;
  setup = render_setup_new();
  tex_scene_fp16_specials(setup, 121);
  setup.budget = TexFormatBudget;
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  seen = tex_seen_pairs(0, setup.scenes[0].passes[0].tex_desc_base);
  note(tex_seen_text(seen));
  nan = 0;
  pos_inf = 0;
  neg_inf = 0;
  denormal = 0;
  zero = 0;
  for (int c = 0; c < 4; c++) begin
    int unsigned counts[logic [15:0]];
    tex_channel_values(0, c, counts);
    foreach (counts[value]) begin
      if (value == 16'h7E00) nan += counts[value];
      if (value == 16'h7C00) pos_inf += counts[value];
      if (value == 16'hFC00) neg_inf += counts[value];
      if (value == 16'h0000) zero += counts[value];
      if (value[14:10] == 0 && value[9:0] != 0) denormal += counts[value];
    end
  end
  note($sformatf("channel results: %0d NaN, %0d +inf, %0d -inf, %0d zero, %0d denormal", nan,
                 pos_inf, neg_inf, zero, denormal));
  check(nan != 0 && pos_inf != 0 && neg_inf != 0 && zero != 0 && denormal != 0,
        "the returns miss NaN, an infinity, zero or a denormal result");
  check(seen.nearest != 0 && seen.linear != 0 && seen.trilinear != 0 && seen.probes[2] != 0,
        "the returns miss a filter mode or four probes");
  passed = (test_failures == 0);
endtask

task automatic texture_fmt_rgb10a2_extremes(output bit passed);
  render_setup_t setup;
  int unsigned counts[logic [15:0]];
  logic [15:0] wanted[8];
  setup = render_setup_new();
  tex_scene_rgb10a2_extremes(setup, 131);
  setup.budget = TexFormatBudget;
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  tex_channel_values(0, 0, counts);
  wanted = '{16'h0000, 16'hFFFF, 16'h0040, 16'hFFBF, 16'h0000, 16'h5555, 16'hAAAA, 16'hFFFF};
  for (int i = 0; i < 8; i++) begin
    if (i == 4) tex_channel_values(0, 3, counts);
    check(counts.exists(wanted[i]), $sformatf("no %s return of %04h", (i < 4) ? "red" : "alpha",
                                              wanted[i]));
  end
  passed = (test_failures == 0);
endtask

task automatic texture_fmt_bad_format(output bit passed);
  render_setup_t setup;
  setup = render_setup_new();
  tex_scene_bad_format(setup, 141);
  setup.budget = TexFormatBudget;
  setup.expect_fault = 1'b1;
  render_execute(setup, passed);
  passed = (test_failures == 0);
endtask

task automatic texture_fmt_two_contexts(output bit passed);
  render_setup_t setup;
  int unsigned checked[2];
  setup = render_setup_new();
  tex_scene_two_contexts(setup, 151);
  setup.budget = 600_000;
  texture_cache_regs(0, 8'h0F, 7'd16);
  texture_cache_regs(1, 8'hF0, 7'd8);
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  for (int c = 0; c < 2; c++) begin
    texture_check_pairs(c, setup.scenes[c].passes[0].tex_desc_base, 2, $sformatf("ctx %0d", c),
                        checked[c]);
  end
  note($sformatf("texel returns: ctx 0 %0d, ctx 1 %0d", checked[0], checked[1]));
  check(checked[0] != 0 && checked[1] != 0, "a context issued no texture request");
  check(texture_contexts_overlap(0, 1), "the two contexts' texture requests did not overlap");
  passed = (test_failures == 0);
endtask

task automatic texture_aniso_axes(output bit passed);
  render_setup_t setup;
  tex_seen_t seen;
  int unsigned count;
  setup = render_setup_new();
  tex_scene_aniso_axes(setup, 161);
  setup.budget = TexFormatBudget;
  texture_watch_start();
  render_execute(setup, passed);
  texture_watch = 1'b0;
  texture_check_pairs(0, setup.scenes[0].passes[0].tex_desc_base, 2, "ctx 0", count);
  seen = tex_seen_pairs(0, setup.scenes[0].passes[0].tex_desc_base);
  note(tex_seen_text(seen));
  for (int i = 1; i <= $clog2(MaxAniso); i++) begin
    check(seen.probes[i] != 0, $sformatf("no request took %0d probes", 1 << i));
  end
  for (int i = $clog2(MaxAniso) + 1; i < 5; i++) begin
    check(seen.probes[i] == 0, $sformatf("%0d requests took %0d probes, above the build's limit",
                                         seen.probes[i], 1 << i));
  end
  check(seen.limited != 0, "no footprint was limited by MAX_ANISO");
  passed = (test_failures == 0);
endtask

// Diagonal and axis footprints sent directly on a chain with MAX_ANISO = max_aniso, on an
// RGBA8 descriptor and one of the second format.
task automatic tex_aniso_test(input int unsigned max_aniso, input logic [3:0] format,
                              input int unsigned seed, output bit passed);
  chr_scene_pkg::scene_texture_t textures[$];
  tex_req_t requests[$];
  tex_seen_t seen;
  int limit;
  for (int i = 0; i < 2; i++) begin
    chr_scene_pkg::scene_texture_t texture;
    texture = chr_scene_pkg::texture_of_format(128, 128, (i == 0) ? FMT_RGBA8 : format, seed + i);
    texture.levels = 0;
    texture.mip_mode = (i == 0) ? MIP_LINEAR : MIP_NEAREST;
    texture.wrap_s = (i == 0) ? WRAP_REPEAT : WRAP_MIRROR;
    texture.wrap_t = (i == 0) ? WRAP_CLAMP : WRAP_REPEAT;
    texture.max_aniso = max_aniso;
    textures.push_back(texture);
  end
  tex_direct_requests(2, seed, requests);
  tex_direct_run(textures, seed, requests, seen);
  limit = $clog2((max_aniso < MaxAniso) ? max_aniso : MaxAniso);
  check(seen.requests == requests.size(), $sformatf("%0d of %0d requests traced", seen.requests,
                                                    requests.size()));
  for (int i = 0; i < 5; i++) begin
    if (i <= limit) check(seen.probes[i] != 0, $sformatf("no request took %0d probes", 1 << i));
    else check(seen.probes[i] == 0, $sformatf("%0d requests took %0d probes, above the limit",
                                              seen.probes[i], 1 << i));
  end
  check(seen.limited != 0, "no footprint was limited");
  if (limit > 0) check(seen.diagonal != 0, "no diagonal footprint took several probes");
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic tex_format_test_names(output string names[$]);
  names = '{
    "texture_fmt_rgba8",
    "texture_fmt_srgb8_a8",
    "texture_fmt_rgb565",
    "texture_fmt_rgba4",
    "texture_fmt_rgb10a2",
    "texture_fmt_r8",
    "texture_fmt_rg8",
    "texture_fmt_rgba16f",
    "texture_fmt_d24s8",
    "texture_fmt_srgb_codes",
    "texture_fmt_fp16_specials",
    "texture_fmt_rgb10a2_extremes",
    "texture_fmt_bad_format",
    "texture_fmt_two_contexts",
    "texture_aniso_axes",
    "texture_aniso_1",
    "texture_aniso_2",
    "texture_aniso_4",
    "texture_aniso_8",
    "texture_aniso_16"
  };
endtask

task automatic run_tex_format_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "texture_fmt_rgba8": tex_format_test(FMT_RGBA8, 201, passed);
    "texture_fmt_srgb8_a8": tex_format_test(FMT_SRGB8_A8, 211, passed);
    "texture_fmt_rgb565": tex_format_test(FMT_RGB565, 221, passed);
    "texture_fmt_rgba4": tex_format_test(FMT_RGBA4, 231, passed);
    "texture_fmt_rgb10a2": tex_format_test(FMT_RGB10A2, 241, passed);
    "texture_fmt_r8": tex_format_test(FMT_R8, 251, passed);
    "texture_fmt_rg8": tex_format_test(FMT_RG8, 261, passed);
    "texture_fmt_rgba16f": tex_format_test(FMT_RGBA16F, 271, passed);
    "texture_fmt_d24s8": tex_format_test(FMT_D24S8, 281, passed);
    "texture_fmt_srgb_codes": texture_fmt_srgb_codes(passed);
    "texture_fmt_fp16_specials": texture_fmt_fp16_specials(passed);
    "texture_fmt_rgb10a2_extremes": texture_fmt_rgb10a2_extremes(passed);
    "texture_fmt_bad_format": texture_fmt_bad_format(passed);
    "texture_fmt_two_contexts": texture_fmt_two_contexts(passed);
    "texture_aniso_axes": texture_aniso_axes(passed);
    "texture_aniso_1": tex_aniso_test(1, FMT_RG8, 301, passed);
    "texture_aniso_2": tex_aniso_test(2, FMT_RGB565, 311, passed);
    "texture_aniso_4": tex_aniso_test(4, FMT_RGBA16F, 321, passed);
    "texture_aniso_8": tex_aniso_test(8, FMT_SRGB8_A8, 331, passed);
    "texture_aniso_16": tex_aniso_test(16, FMT_D24S8, 341, passed);
    default: found = 1'b0;
  endcase
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
