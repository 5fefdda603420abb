// SHARED CLIENT ISOLATION TESTS
// One context fills its own queue at a shared texture or memory-port client while the waits
// of another context there are checked against the same context's figures alone.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned ShrAcceptLimit = 4;       // clocks to accept a read while its room is high
localparam real ShrMeanSlack = 8.0;               // clocks over the mean wait alone
localparam longint unsigned ShrWorstSlack = 64;   // clocks over the worst wait alone
localparam logic [31:0] ShrSlowRate = 32'h0010;   // 1/16 byte per clock
localparam logic [31:0] ShrByteRate = 32'h0100;   // 1 byte per clock
localparam int unsigned ShrDrops = 16;            // drops of one slot that wrap a 4-bit generation

typedef struct {
  longint unsigned answered;
  longint unsigned wait_sum;    // offer to first beat
  longint unsigned wait_worst;
} shr_client_t;

// MEMORY-PORT CLIENT MONITOR
// Taken at the read and write client ports of chr_mem_port. A client presents a context's
// request only while that context's room is high, and the port takes it within
// ShrAcceptLimit clocks. Each read's wait runs from its first offer to its first data beat.
bit              shr_watch;
longint unsigned shr_low_room [NumRdClients][NumContexts];    // clocks offered with the room low
longint unsigned shr_slow_accept [NumRdClients][NumContexts]; // reads not taken in time
longint unsigned shr_room_low [NumRdClients][NumContexts];    // clocks with the room low
longint unsigned shr_wr_low_room [NumWrClients][NumContexts];
longint unsigned shr_wr_room_low [NumWrClients][NumContexts];
bit              shr_offering [NumRdClients];
longint unsigned shr_offer_start [NumRdClients];
int unsigned     shr_offer_high [NumRdClients];  // clocks offered with the room high, not taken
longint unsigned shr_accepts [NumRdClients][NumContexts][$];
bit              shr_in_burst [NumRdClients][NumContexts];
shr_client_t     shr_stats [NumRdClients][NumContexts];
longint unsigned shr_drops [NumSlots];           // PREPARE drops since the last clear
longint unsigned shr_ctx0_drops [NumSlots];      // the same, of context 0's tiles
slot_state_e     shr_slot_q [NumSlots];
longint unsigned shr_prep_start [NumSlots];
shr_client_t     shr_prep [NumContexts];         // grant to RASTER of each tile

task automatic shr_watch_start();
  for (int k = 0; k < NumRdClients; k++) begin
    shr_offering[k] = 1'b0;
    shr_offer_high[k] = 0;
    for (int c = 0; c < NumContexts; c++) begin
      shr_low_room[k][c] = 0;
      shr_slow_accept[k][c] = 0;
      shr_room_low[k][c] = 0;
      shr_accepts[k][c].delete();
      shr_in_burst[k][c] = 1'b0;
      shr_stats[k][c] = '{0, 0, 0};
    end
  end
  for (int w = 0; w < NumWrClients; w++) begin
    for (int c = 0; c < NumContexts; c++) begin
      shr_wr_low_room[w][c] = 0;
      shr_wr_room_low[w][c] = 0;
    end
  end
  for (int s = 0; s < NumSlots; s++) begin
    shr_drops[s] = 0;
    shr_ctx0_drops[s] = 0;
    shr_slot_q[s] = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
    shr_prep_start[s] = cycle;
  end
  for (int c = 0; c < NumContexts; c++) shr_prep[c] = '{0, 0, 0};
  shr_watch = 1'b1;
endtask

// Wait statistics only, for a new phase
task automatic shr_stats_clear();
  for (int k = 0; k < NumRdClients; k++) begin
    for (int c = 0; c < NumContexts; c++) shr_stats[k][c] = '{0, 0, 0};
  end
endtask

always @(posedge clk) begin
  if (rst_n && shr_watch) begin
    for (int k = 0; k < NumRdClients; k++) begin
      int unsigned ctx;
      for (int c = 0; c < NumContexts; c++) begin
        if (!u_dut.u_mem_port.rd_room_o[k][c]) shr_room_low[k][c]++;
      end

      // Requests
      ctx = u_dut.u_mem_port.rd_req_i[k].ctx;
      if (u_dut.u_mem_port.rd_req_valid_i[k]) begin
        if (!shr_offering[k]) begin
          shr_offering[k] = 1'b1;
          shr_offer_start[k] = cycle;
          shr_offer_high[k] = 0;
        end
        if (!u_dut.u_mem_port.rd_room_o[k][ctx]) begin
          shr_low_room[k][ctx]++;
        end else if (!u_dut.u_mem_port.rd_req_ready_o[k]) begin
          shr_offer_high[k]++;
          if (shr_offer_high[k] == ShrAcceptLimit + 1) shr_slow_accept[k][ctx]++;
        end
        if (u_dut.u_mem_port.rd_req_ready_o[k]) begin
          shr_accepts[k][ctx].push_back(shr_offer_start[k]);
          shr_offering[k] = 1'b0;
        end
      end

      // First beat of each answer, in request order within the context
      if (u_dut.u_mem_port.rd_rsp_valid_o[k] && u_dut.u_mem_port.rd_rsp_ready_i[k]) begin
        ctx = u_dut.u_mem_port.rd_rsp_o[k].ctx;
        if (!shr_in_burst[k][ctx] && shr_accepts[k][ctx].size() != 0) begin
          longint unsigned wait_clocks;
          wait_clocks = cycle - shr_accepts[k][ctx].pop_front();
          shr_stats[k][ctx].answered++;
          shr_stats[k][ctx].wait_sum += wait_clocks;
          if (wait_clocks > shr_stats[k][ctx].wait_worst) shr_stats[k][ctx].wait_worst = wait_clocks;
        end
        shr_in_burst[k][ctx] = !u_dut.u_mem_port.rd_rsp_o[k].last;
      end
    end
    for (int w = 0; w < NumWrClients; w++) begin
      for (int c = 0; c < NumContexts; c++) begin
        if (!u_dut.u_mem_port.wr_room_o[w][c]) shr_wr_room_low[w][c]++;
      end
      if (u_dut.u_mem_port.wr_req_valid_i[w] &&
          !u_dut.u_mem_port.wr_room_o[w][u_dut.u_mem_port.wr_req_i[w].ctx]) begin
        shr_wr_low_room[w][u_dut.u_mem_port.wr_req_i[w].ctx]++;
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      slot_state_e state;
      state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
      if (state == SLOT_PREPARE && shr_slot_q[s] != SLOT_PREPARE) shr_prep_start[s] = cycle;
      if (state == SLOT_RASTER && shr_slot_q[s] == SLOT_PREPARE) begin
        int unsigned ctx;
        ctx = u_dut.u_ctx_sched.slot_job_o[s].pass.ctx;
        shr_prep[ctx].answered++;
        shr_prep[ctx].wait_sum += cycle - shr_prep_start[s];
        if (cycle - shr_prep_start[s] > shr_prep[ctx].wait_worst) begin
          shr_prep[ctx].wait_worst = cycle - shr_prep_start[s];
        end
      end
      shr_slot_q[s] = state;
    end
    if (u_dut.u_ctx_sched.prep_drop_o) begin
      shr_drops[u_dut.u_ctx_sched.prep_drop_slot_o]++;
      if (u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.prep_drop_slot_o].pass.ctx == 0) begin
        shr_ctx0_drops[u_dut.u_ctx_sched.prep_drop_slot_o]++;
      end
    end
  end
end

function automatic string shr_client_name(input int unsigned client);
  if (client == RdCmd) return "ring";
  if (client == RdFetch) return "tile fetch";
  if (client == RdTileBuf) return "tile loads";
  return $sformatf("texture unit %0d %s", (client - RdTexBase) / 2,
                   ((client - RdTexBase) % 2 == 0) ? "descriptors" : "lines");
endfunction

function automatic real shr_mean(input shr_client_t stats);
  return (stats.answered == 0) ? 0.0 : real'(stats.wait_sum) / real'(stats.answered);
endfunction

// The port rules at every read and write client, for every context, over the whole test.
// With texture clear, breaches at the texture clients are reported and not checked, because
// the test is about another client.
task automatic shr_port_rules(input bit texture);
  for (int k = 0; k < NumRdClients; k++) begin
    for (int c = 0; c < NumContexts; c++) begin
      string low;
      string slow;
      low = $sformatf("%s offered a read of ctx %0d for %0d clocks while its room was low",
                      shr_client_name(k), c, shr_low_room[k][c]);
      slow = $sformatf("%0d reads of ctx %0d at %s waited over %0d clocks with the room high",
                       shr_slow_accept[k][c], c, shr_client_name(k), ShrAcceptLimit);
      if (k >= RdTexBase && !texture) begin
        if (shr_low_room[k][c] != 0) note(low);
        if (shr_slow_accept[k][c] != 0) note(slow);
      end else begin
        check(shr_low_room[k][c] == 0, low);
        check(shr_slow_accept[k][c] == 0, slow);
      end
    end
  end
  for (int w = 0; w < NumWrClients; w++) begin
    for (int c = 0; c < NumContexts; c++) begin
      check(shr_wr_low_room[w][c] == 0,
            $sformatf("write client %0d offered a write of ctx %0d for %0d clocks while its room was low",
                      w, c, shr_wr_low_room[w][c]));
    end
  end
endtask

// One context's waits at a client beside the flood against its waits alone
task automatic shr_client_compare(input int unsigned client, input int unsigned ctx,
                                  input shr_client_t solo, input shr_client_t shared);
  note($sformatf("ctx %0d at %s: alone %0d reads, wait mean %0.1f, worst %0d; beside %0d reads, mean %0.1f, worst %0d",
                 ctx, shr_client_name(client), solo.answered, shr_mean(solo), solo.wait_worst,
                 shared.answered, shr_mean(shared), shared.wait_worst));
  check(solo.answered != 0 && shared.answered != 0,
        $sformatf("ctx %0d read nothing at %s in one of the runs", ctx, shr_client_name(client)));
  check(shr_mean(shared) <= shr_mean(solo) + ShrMeanSlack,
        $sformatf("ctx %0d at %s: mean wait %0.1f beside the flood, %0.1f alone", ctx,
                  shr_client_name(client), shr_mean(shared), shr_mean(solo)));
  check(shared.wait_worst <= solo.wait_worst + ShrWorstSlack,
        $sformatf("ctx %0d at %s: worst wait %0d beside the flood, %0d alone", ctx,
                  shr_client_name(client), shared.wait_worst, solo.wait_worst));
endtask

// TEXTURE CLIENTS
// Requests on texture unit 0 directly, as the texture isolation tests send them. Context 1
// takes the upper cache ways and context 0 the lower ones.
localparam int unsigned ShrTexMisses = 32;
localparam int unsigned ShrTexGap = 40;
localparam int unsigned ShrTexSize = 128;

task automatic shr_tex_ways();
  render_write_list('{ctx_reg(0, TEX_WAYS), ctx_reg(1, TEX_WAYS)}, '{32'h0F, 32'hF0});
endtask

// A request of one line: the quad's bilinear footprint covers texels x-0.5 to x+1.5, which
// lie in one 4x4 block when x is 1.5 past a multiple of 4.
task automatic shr_tex_misses(input int unsigned ctx, input int unsigned row,
                              input int unsigned count, input int unsigned gap);
  for (int unsigned i = 0; i < count; i++) begin
    tex_iso_send(tex_iso_request(ctx, 0, ShrTexSize, real'(8 * (i % 16)) + 1.5,
                                 real'(row + 8 * (i / 16)) + 1.5));
    if (gap > 1) wait_cycles(gap - 1);
  end
endtask

// Context 1, regulated to 1 byte per clock with a 64-byte bucket, raises 32 misses, so that
// its burst queue at the line client fills. Context 0's misses are timed alone and beside it.
task automatic shared_tex_lines(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  bit active[NumContexts];
  int unsigned line_client;
  set_budget(300_000);
  line_client = RdTexBase + 2 * TexIsoUnit + 1;
  for (int c = 0; c < NumContexts; c++) active[c] = (c < 2);
  textures[0].push_back(chr_scene_pkg::texture_default(ShrTexSize, ShrTexSize));
  textures[1].push_back(chr_scene_pkg::texture_default(ShrTexSize, ShrTexSize));
  textures[1][0].seed = 17;
  bucket_reset();
  tex_iso_start(textures, active, 611);
  shr_tex_ways();
  shr_watch_start();

  // Descriptors of both contexts, on lines the test does not time
  tex_iso_send(tex_iso_request(0, 0, ShrTexSize, 1.5, 121.5));
  tex_iso_send(tex_iso_request(1, 0, ShrTexSize, 1.5, 121.5));
  tex_iso_wait_answers(20_000);

  // Alone, then beside the flood, each on cold lines
  tex_iso_phase = 1;
  shr_tex_misses(0, 0, ShrTexMisses, ShrTexGap);
  tex_iso_wait_answers(20_000);
  regulator_set(1, ShrByteRate, 64);
  tex_iso_phase = 2;
  shr_tex_misses(1, 0, ShrTexMisses, 1);
  wait_cycles(300);
  check(shr_room_low[line_client][1] != 0, "ctx 1 never filled its burst queue at the line client");
  shr_tex_misses(0, 64, ShrTexMisses, ShrTexGap);
  tex_iso_wait_answers(100_000);
  regulator_set(1, 0, 64);
  tex_iso_finish();
  tex_iso_compare(0, 1, 2, 0, ShrTexMisses, "beside a regulated context's misses");
  shr_port_rules(1'b1);
  bucket_report();
  passed = (test_failures == 0);
endtask

// Context 1, regulated to 1/16 byte per clock with a 32-byte bucket, fills its request queue
// with requests on 16 descriptors whose lines it has read once, more than the entries it
// owns, so that its descriptor reads wait for tokens one after another. Context 0 cycles
// over 16 descriptors whose lines it has read once, more than the entries it owns, so each
// of its requests waits for a descriptor read of its own.
localparam int unsigned ShrDescs = 16;
localparam int unsigned ShrDescMeasured = 48;
localparam int unsigned ShrDescGap = 160;

// Context 1's lines are read once before it is regulated. Its later descriptor fills may
// read them again, and those line reads then wait for tokens beside its descriptor reads.
task automatic shared_tex_desc(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  bit active[NumContexts];
  int unsigned desc_client;
  set_budget(400_000);
  desc_client = RdTexBase + 2 * TexIsoUnit;
  for (int c = 0; c < NumContexts; c++) active[c] = (c < 2);
  for (int unsigned d = 0; d < ShrDescs; d++) begin
    chr_scene_pkg::scene_texture_t texture;
    texture = chr_scene_pkg::texture_default(8, 8);
    texture.seed = 620 + d;
    textures[0].push_back(texture);
    texture.seed = 640 + d;
    textures[1].push_back(texture);
  end
  bucket_reset();
  tex_iso_start(textures, active, 621);
  shr_tex_ways();
  shr_watch_start();

  // The lines of both contexts' textures, so that context 1 later reads only descriptors
  for (int unsigned d = 0; d < ShrDescs; d++) begin
    tex_iso_send(tex_iso_request(0, d, 8, 3.5, 3.5));
    tex_iso_send(tex_iso_request(1, d, 8, 3.5, 3.5));
    wait_cycles(ShrDescGap - 1);
  end
  tex_iso_wait_answers(20_000);

  for (int phase = 1; phase <= 2; phase++) begin
    tex_iso_phase = phase;
    if (phase == 2) begin
      shr_stats_clear();
      regulator_set(1, ShrSlowRate, 32);
      for (int unsigned d = 0; d < ShrDescs; d++) begin
        tex_iso_send(tex_iso_request(1, d, 8, 2.5, 2.5));
      end
      wait_cycles(300);
      check(shr_accepts[desc_client][1].size() != 0,
            "ctx 1 has no descriptor read waiting at the port");
    end
    for (int unsigned i = 0; i < ShrDescMeasured; i++) begin
      tex_iso_send(tex_iso_request(0, i % ShrDescs, 8, real'(i % 7) + 0.5, 3.5));
      wait_cycles(ShrDescGap - 1);
    end
    if (phase == 1) tex_iso_wait_answers(40_000);
  end

  // Context 0's answers while context 1 still waits for tokens
  begin
    longint unsigned start;
    start = cycle;
    while ((tex_iso_order[0].size() != 0 || u_shader.tex_issue_q[TexIsoUnit][0].size() != 0) &&
           cycle - start < 40_000) begin
      @(posedge clk);
    end
  end
  regulator_set(1, 0, 32);
  tex_iso_wait_answers(100_000);
  tex_iso_finish();
  note($sformatf("ctx 1's room at the descriptor client was low for %0d clocks, and it read %0d descriptors and %0d lines beside ctx 0",
                 shr_room_low[desc_client][1], shr_stats[desc_client][1].answered,
                 shr_stats[desc_client + 1][1].answered));
  tex_iso_compare(0, 1, 2, 0, ShrDescMeasured, "beside a regulated context's descriptor reads");
  shr_port_rules(1'b1);
  bucket_report();
  passed = (test_failures == 0);
endtask

// STEP QUEUE
// Context 1 sends anisotropic trilinear requests, one every ShrStepGap clocks, whose line
// reads take ShrStepRead clocks at the memory. Its major axis spans MaxAniso texels and its
// minor one texel, so each request takes MaxAniso probes at level 0 and level 1 (LOD 0 plus a
// bias of 0.5). Its step queue fills while its request queue stays short. Context 0's hits,
// one every ShrStepHitGap clocks, are timed alone and over the whole time context 1 waits.
localparam int unsigned ShrStepGap = 32;
localparam int unsigned ShrStepRequests = 48;
localparam int unsigned ShrStepRead = 1500;
localparam int unsigned ShrStepMeasured = 400;
localparam int unsigned ShrStepHitGap = 16;

function automatic tex_req_t shr_aniso_request(input int unsigned ctx, input int unsigned size,
                                               input real x, input real y);
  tex_req_t request;
  request.tag = '0;
  request.ctx = ctx_t'(ctx);
  request.desc = 8'd0;
  request.explicit_lod = 1'b0;
  request.lod = 16'sh0080;
  for (int p = 0; p < 4; p++) begin
    request.s[p] = chr_ref_tex_pkg::tex_real_to_fp32((x + real'(MaxAniso * (p & 1))) / real'(size));
    request.t[p] = chr_ref_tex_pkg::tex_real_to_fp32((y + real'(p >> 1)) / real'(size));
  end
  return request;
endfunction

task automatic shared_tex_steps(output bit passed);
  chr_scene_pkg::scene_texture_t textures[NumContexts][$];
  chr_scene_pkg::scene_texture_t aniso;
  bit active[NumContexts];
  set_budget(700_000);
  for (int c = 0; c < NumContexts; c++) active[c] = (c < 2);
  textures[0].push_back(chr_scene_pkg::texture_default(16, 16));
  aniso = chr_scene_pkg::texture_default(ShrTexSize, ShrTexSize);
  aniso.mip_mode = MIP_LINEAR;
  aniso.levels = 0;
  aniso.max_aniso = 16;
  aniso.seed = 29;
  textures[1].push_back(aniso);
  tex_iso_start(textures, active, 631);
  shr_tex_ways();
  shr_watch_start();

  // Context 0's lines and context 1's descriptor
  tex_iso_hits(0, 16, 256, 1);
  tex_iso_send(tex_iso_request(1, 0, ShrTexSize, 1.5, 121.5));
  tex_iso_wait_answers(20_000);

  tex_iso_phase = 1;
  tex_iso_hits(0, 16, ShrStepMeasured, ShrStepHitGap);
  tex_iso_wait_answers(20_000);

  u_mem.set_id_latency(1, ShrStepRead, ShrStepRead);
  tex_iso_phase = 2;
  fork
    for (int unsigned i = 0; i < ShrStepRequests; i++) begin
      tex_iso_send(shr_aniso_request(1, ShrTexSize, real'(24 * (i % 5)) + 0.5,
                                     real'(4 * (i / 5)) + 1.5));
      wait_cycles(ShrStepGap - 1);
    end
    begin
      wait_cycles(600);
      tex_iso_hits(0, 16, ShrStepMeasured, ShrStepHitGap);
    end
  join
  tex_iso_wait_answers(400_000);
  tex_iso_finish();
  tex_iso_compare(0, 1, 2, 0, ShrStepMeasured, "beside a context's anisotropic misses");
  shr_port_rules(1'b1);
  passed = (test_failures == 0);
endtask

// PASS SCENES
// Context 0 loads both planes of a 64x64 target, samples a small texture over it and stores
// both planes, so that it reads at every client. Its ring repeats the pass.
function automatic chr_scene_pkg::scene_pass_t shr_probe_pass(input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = chr_scene_iso_pkg::hit_pass(64, 64, 1, seed);
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pass.depth_store = 1'b1;
  return pass;
endfunction

// Tiles whose streams hold one flat cell and many triangles of zero area, which setup culls,
// so that a tile's records take long to read at a low rate and little time to rasterize.
function automatic chr_scene_pkg::scene_pass_t shr_stream_pass(input int unsigned width,
                                                                input int unsigned height,
                                                                input int unsigned culled,
                                                                input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = chr_scene_pkg::pass_default(width, height);
  pass.seed = seed;
  pass.color_store = 1'b1;
  pass.depth_store = 1'b0;
  pass.states.push_back(chr_scene_pkg::state_default(chr_scene_pkg::mix32(seed, 32'h57AE)));
  for (int unsigned tile = 0; tile < (width / 32) * (height / 32); tile++) begin
    int x;
    int y;
    x = 32 * int'(tile % (width / 32));
    y = 32 * int'(tile / (width / 32));
    chr_scene_iso_pkg::add_cell(pass, x + 4, y + 4, x + 12, y + 12, 24'h30_0000, 0);
    for (int unsigned i = 0; i < culled; i++) begin
      int px;
      int py;
      px = 256 * (x + 8 + int'(i % 16));
      py = 256 * (y + 16 + int'(i / 16));
      chr_scene_pkg::add_triangle(pass, chr_scene_pkg::triangle(px, py, px, py, px, py,
                                                                24'h20_0000, 0));
    end
  end
  return pass;
endfunction

// Empty tiles whose planes are loaded and not stored
function automatic chr_scene_pkg::scene_pass_t shr_load_pass(input int unsigned width,
                                                              input int unsigned height,
                                                              input int unsigned seed);
  /* verilator no_inline_task */
  chr_scene_pkg::scene_pass_t pass;
  pass = chr_scene_pkg::pass_default(width, height);
  pass.seed = seed;
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pass.color_store = 1'b0;
  pass.depth_store = 1'b0;
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_FF00));
  return pass;
endfunction

// MEMORY-PORT CLIENTS
// Context 0 (priority, weight 3) runs the probe pass alone, then again once context 1,
// regulated, has filled its own queue at the flooded client. Context 0's waits at that client
// are compared, and every client keeps the port rules throughout.
localparam int unsigned ShrRingEntries = 16;

// Context 1 has no save area, so a tile of it that context 0 stops is restarted, and the quads
// and texels of the first attempt stay counted. Every tile is restarted at most once and its
// first attempt sends at most what the whole tile sends, so the counts may reach twice the
// model's (Preemption).
function automatic chr_ref_pkg::ref_result_t shr_restart_bounds(
    input chr_ref_pkg::ref_result_t result);
  result.quad_count_max = 2 * result.quad_count_max;
  result.texel_count_max = 2 * result.texel_count_max;
  return result;
endfunction

task automatic shr_client_run(input int unsigned client,
                              input chr_scene_pkg::scene_pass_t flood_pass,
                              input logic [31:0] rate, input int unsigned bucket,
                              input longint unsigned timeout);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t probe;
  reg_ctx_t flood;
  render_target_t targets[$];
  shr_client_t solo [NumRdClients];
  shr_client_t shared [NumRdClients];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned times[2];
  bit ok;

  passes.push_back(shr_probe_pass(651));
  reg_build(0, passes, RenderHeapOffset, image, expected, probe);
  passes.delete();
  passes.push_back(flood_pass);
  reg_build(1, passes, RenderHeapOffset, image, expected, flood);
  iso_repeat_ring(image, probe.ring);
  iso_repeat_ring(expected, probe.ring);
  probe.result = chr_ref_pkg::run_context(expected, probe.ring);
  flood.result = chr_ref_pkg::run_context(expected, flood.ring);
  reg_targets(0, probe, targets);
  reg_targets(1, flood, targets);

  bucket_reset();
  models_benchmark_mode(60, 100);
  reg_load(image, '{probe, flood}, '{0, 1});
  render_write_list('{ctx_reg(0, WEIGHT), ctx_reg(0, PRIO_BURST)}, '{32'd3, 32'd16384});
  reg_program(0, probe.ring, 32'h3, 1'b0);
  reg_program(1, flood.ring, 32'h1, 1'b0);
  shr_watch_start();

  // Alone
  ring_doorbell(0, 1);
  start = cycle;
  pass_done_wait(0, 1, timeout, finish, ok);
  times[0] = finish - start;
  for (int k = 0; k < NumRdClients; k++) solo[k] = shr_stats[k][0];

  // Beside the flood
  regulator_set(1, rate, bucket);
  ring_doorbell(1, flood.ring.ring_head);
  start = cycle;
  while (shr_room_low[client][1] < 200 && cycle - start < 100_000) @(posedge clk);
  check(shr_room_low[client][1] >= 200,
        $sformatf("ctx 1 did not fill its queue at %s", shr_client_name(client)));
  shr_stats_clear();
  ring_doorbell(0, 2);
  start = cycle;
  pass_done_wait(0, 2, timeout, finish, ok);
  times[1] = finish - start;
  for (int k = 0; k < NumRdClients; k++) shared[k] = shr_stats[k][0];
  note($sformatf("ctx 0 pass: %0d clocks alone, %0d beside the flood", times[0], times[1]));
  note($sformatf("ctx 1's room at %s was low for %0d clocks", shr_client_name(client),
                 shr_room_low[client][1]));

  // Context 1 unregulated to the end
  regulator_change(1, 0, bucket);
  pass_done_wait(1, 1, timeout, finish, ok);
  shr_watch = 1'b0;
  shr_client_compare(client, 0, solo[client], shared[client]);
  for (int k = 0; k < NumRdClients; k++) begin
    if (k != int'(client) && solo[k].answered != 0) begin
      note($sformatf("ctx 0 at %s: mean wait %0.1f alone and %0.1f beside, worst %0d and %0d",
                     shr_client_name(k), shr_mean(solo[k]), shr_mean(shared[k]),
                     solo[k].wait_worst, shared[k].wait_worst));
    end
  end
  shr_port_rules(1'b0);
  reg_check_context(1, flood.ring, shr_restart_bounds(flood.result));
  reg_texel_report();
  reg_compare(expected, targets, test_name);

  // Context 0's doorbells drop context 1's tiles in PREPARE, and the reads of a dropped tile
  // may then go without tokens, so the bucket is checked only where no tile was dropped.
  if (shr_drops[0] + shr_drops[1] == 0) begin
    bucket_report();
  end else begin
    bucket_classify();
    note($sformatf("%0d tiles dropped, %0d bursts beyond their tokens not checked",
                   shr_drops[0] + shr_drops[1], bucket_violations));
  end
endtask

// Tile table and stream reads: context 1's tiles each hold 96 culled triangles
task automatic shared_port_fetch(output bit passed);
  set_budget(1_500_000);
  shr_client_run(RdFetch, shr_stream_pass(128, 32, 96, 661), 32'h0040, 64, 600_000);
  passed = (test_failures == 0);
endtask

// Load reads: context 1's empty tiles load both planes
task automatic shared_port_loads(output bit passed);
  set_budget(1_500_000);
  shr_client_run(RdTileBuf, shr_load_pass(128, 64, 671), ShrSlowRate, 64, 600_000);
  passed = (test_failures == 0);
endtask

// SLOT FEED
// Context 0 (priority, weight 3) renders a flat pass of eight tiles alone, then twice while
// context 1 is fed a tile whose stream arrives at 1/4 byte per clock. Context 1 has no save
// area, so its tile in RASTER cannot be stopped. Context 0 must keep the isolation target.
localparam int unsigned ShrFeedPasses = 2;

function automatic bit shr_ctx_fed(input int unsigned ctx);
  tile_job_t job;
  if (!u_dut.u_ctx_sched.raster_go_o) return 1'b0;
  job = u_dut.u_ctx_sched.slot_job_o[u_dut.u_ctx_sched.raster_slot_o];
  return int'(job.pass.ctx) == ctx;
endfunction

task automatic shared_slot_stream(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  reg_ctx_t cluster;
  reg_ctx_t guest;
  render_target_t targets[$];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned solo;
  longint unsigned shared_sum;
  real ratio;
  bit ok;

  set_budget(1_500_000);
  passes.push_back(chr_scene_iso_pkg::store_pass(128, 64, 681));
  reg_build(0, passes, RenderHeapOffset, image, expected, cluster);
  passes.delete();
  passes.push_back(shr_stream_pass(128, 64, 64, 682));
  reg_build(1, passes, RenderHeapOffset, image, expected, guest);
  iso_repeat_ring(image, cluster.ring);
  iso_repeat_ring(expected, cluster.ring);
  cluster.result = chr_ref_pkg::run_context(expected, cluster.ring);
  guest.result = chr_ref_pkg::run_context(expected, guest.ring);
  reg_targets(0, cluster, targets);
  reg_targets(1, guest, targets);

  bucket_reset();
  models_benchmark_mode(60, 100);
  reg_load(image, '{cluster, guest}, '{0, 1});
  render_write_list('{ctx_reg(0, WEIGHT), ctx_reg(0, PRIO_BURST)}, '{32'd3, 32'd16384});
  reg_program(0, cluster.ring, 32'h3, 1'b0);
  reg_program(1, guest.ring, 32'h1, 1'b0);

  ring_doorbell(0, 1);
  start = cycle;
  pass_done_wait(0, 1, 200_000, finish, ok);
  solo = finish - start;
  note($sformatf("ctx 0 alone: %0d clocks", solo));

  regulator_set(1, 32'h0040, 256);
  ring_doorbell(1, guest.ring.ring_head);
  shared_sum = 0;
  for (int k = 0; k < ShrFeedPasses; k++) begin
    start = cycle;
    while (!shr_ctx_fed(1) && cycle - start < 200_000) @(posedge clk);
    check(shr_ctx_fed(1), "ctx 1 was never fed");
    wait_cycles(200);
    ring_doorbell(0, 2 + k);
    start = cycle;
    pass_done_wait(0, 2 + k, 400_000, finish, ok);
    shared_sum += finish - start;
    note($sformatf("ctx 0 beside ctx 1, pass %0d: %0d clocks", k, finish - start));
  end
  ratio = real'(solo) * real'(ShrFeedPasses) / real'(shared_sum);
  note($sformatf("ctx 0 keeps %0.3f of its solo throughput beside ctx 1's regulated streams", ratio));
  check(ratio >= IsolationTarget, $sformatf("ctx 0 keeps %0.3f of its solo throughput, below %0.2f",
                                            ratio, IsolationTarget));

  regulator_change(1, 0, 256);
  pass_done_wait(1, 1, 400_000, finish, ok);
  reg_check_context(1, guest.ring, guest.result);
  reg_texel_report();
  reg_compare(expected, targets, test_name);
  bucket_report();
  passed = (test_failures == 0);
endtask

// DROPPED LOADS
// Context 0 loads and stores both planes of one empty tile. Once its stream is read and its
// first load read is taken by the port, it is regulated to 1/256 byte per clock, so its
// further load reads wait for tokens. One-tile priority passes of context 1 drop the tiles
// held in PREPARE, context 0's among them. Contexts 2 and 3 (weight 15 against context 0's 1)
// keep loading tiles unregulated, so that the slot of context 0's dropped tile is dropped
// again while those reads wait. Either context 0's dropped reads are answered within
// ShrDropAnswer clocks of the drop, or that slot is dropped ShrDrops more times while they
// wait. Every image is then compared with the model. The small build has no third context,
// so the test runs on the large build alone.
localparam int unsigned ShrDropBells = 96;
localparam logic [31:0] ShrCrawlRate = 32'h0001;  // 1/256 byte per clock
localparam longint unsigned ShrDropAnswer = 4000;

function automatic bit shr_droppable();
  bit prepare;
  prepare = 1'b0;
  for (int s = 0; s < NumSlots; s++) begin
    slot_state_e state;
    state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
    if (state == SLOT_FREE) return 1'b0;
    if (state == SLOT_PREPARE && int'(u_dut.u_ctx_sched.slot_job_o[s].pass.ctx) != PrePriority) begin
      prepare = 1'b1;
    end
  end
  return prepare;
endfunction

task automatic shared_drop_generation(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  reg_ctx_t contexts[NumContexts];
  reg_ctx_t loaded[$];
  int unsigned ids[$];
  render_target_t targets[$];
  longint unsigned start;
  longint unsigned finish;
  longint unsigned first_drop;
  longint unsigned answered;
  longint unsigned slot_drops;
  int first_slot;
  int unsigned bells;
  bit ok;

  set_budget(3_000_000);
  for (int c = 0; c < NumContexts; c++) begin
    passes.delete();
    if (c == PrePriority) begin
      passes.push_back(pre_priority_pass(690, 1, 1'b0));
    end else if (c == 0) begin
      pass = chr_scene_pkg::pass_default(32, 32);
      pass.seed = 690;
      pass.color_load = LOAD_LOAD;
      pass.depth_load = LOAD_LOAD;
      pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_00FF));
      passes.push_back(pass);
    end else begin
      pass = chr_scene_pkg::random_pass(691 + c, 128, 128, chr_scene_pkg::random_options_default());
      pass.color_load = LOAD_LOAD;
      pass.depth_load = LOAD_LOAD;
      passes.push_back(pass);
    end
    reg_build(c, passes, RenderHeapOffset, image, expected, contexts[c]);
  end
  iso_repeat_ring(image, contexts[PrePriority].ring);
  iso_repeat_ring(expected, contexts[PrePriority].ring);
  for (int c = 0; c < NumContexts; c++) begin
    contexts[c].result = chr_ref_pkg::run_context(expected, contexts[c].ring);
    reg_targets(c, contexts[c], targets);
    loaded.push_back(contexts[c]);
    ids.push_back(c);
  end

  bucket_reset();
  models_benchmark_mode(60, 100);
  reg_load(image, loaded, ids);
  render_write_list('{ctx_reg(PrePriority, WEIGHT), ctx_reg(PrePriority, PRIO_BURST)},
                    '{32'd3, 32'hFFFF});
  for (int c = 2; c < NumContexts; c++) write_reg(ctx_reg(c, WEIGHT), 32'd15);
  reg_program(PrePriority, contexts[PrePriority].ring, 32'h3, 1'b0);
  for (int c = 0; c < NumContexts; c++) begin
    if (c != PrePriority) reg_program(c, contexts[c].ring, 32'h1, 1'b0);
  end
  shr_watch_start();
  ring_doorbell(0, contexts[0].ring.ring_head);

  // Context 0 crawls from its first load read on
  start = cycle;
  while ((shr_accepts[RdTileBuf][0].size() == 0 || shr_accepts[RdFetch][0].size() != 0) &&
         cycle - start < 20_000) begin
    @(posedge clk);
  end
  check(shr_accepts[RdTileBuf][0].size() != 0, "ctx 0 issued no load read");
  regulator_set(0, ShrCrawlRate, 64);
  for (int c = 2; c < NumContexts; c++) ring_doorbell(c, contexts[c].ring.ring_head);

  // Priority passes while a non-priority tile is in PREPARE and no slot is free
  first_drop = 0;
  first_slot = -1;
  answered = 0;
  slot_drops = 0;
  bells = 0;
  for (int k = 1; k <= ShrDropBells; k++) begin
    longint unsigned drops_before [NumSlots];
    longint unsigned ctx0_before [NumSlots];
    start = cycle;
    while (!shr_droppable() && cycle - start < 50_000) @(posedge clk);
    if (!shr_droppable()) begin
      note($sformatf("no tile to drop for 50,000 clocks after doorbell %0d", bells));
      break;
    end
    for (int s = 0; s < NumSlots; s++) begin
      drops_before[s] = shr_drops[s];
      ctx0_before[s] = shr_ctx0_drops[s];
    end
    ring_doorbell(PrePriority, k % ShrRingEntries);
    bells++;
    while (pass_done_count[PrePriority] < k && cycle - start < 100_000) begin
      @(posedge clk);
      if (first_slot < 0) begin
        for (int s = 0; s < NumSlots; s++) begin
          if (shr_ctx0_drops[s] != ctx0_before[s] && first_slot < 0) begin
            first_slot = s;
            first_drop = cycle;
          end
        end
      end
      if (first_slot >= 0 && answered == 0 && shr_accepts[RdTileBuf][0].size() == 0) begin
        answered = cycle;
      end
    end
    if (pass_done_count[PrePriority] < k) begin
      note($sformatf("priority pass %0d did not end within 100,000 clocks", k));
      for (int s = 0; s < NumSlots; s++) begin
        slot_state_e state;
        state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
        note($sformatf("slot %0d: %s, ctx %0d, tile %0d, restore %0d", s, state.name(),
                       u_dut.u_ctx_sched.slot_job_o[s].pass.ctx,
                       u_dut.u_ctx_sched.slot_job_o[s].index,
                       u_dut.u_ctx_sched.slot_job_o[s].restore));
      end
      break;
    end
    clear_irq(PrePriority, 2'b01);
    if (first_slot >= 0 && answered == 0) begin
      slot_drops += shr_drops[first_slot] - drops_before[first_slot];
    end
    if (first_slot >= 0 && (answered != 0 || slot_drops >= ShrDrops)) break;
  end
  note($sformatf("%0d priority doorbells; ctx 0's tile dropped from slot %0d at clock %0d, its load reads answered %0d clocks later, and that slot dropped %0d times more meanwhile",
                 bells, first_slot, first_drop, (answered == 0) ? 0 : answered - first_drop,
                 slot_drops));
  check(first_slot >= 0, "no tile of ctx 0 was dropped");
  check((answered != 0 && answered - first_drop <= ShrDropAnswer) || slot_drops >= ShrDrops,
        $sformatf("ctx 0's dropped load reads were neither answered within %0d clocks nor outlived %0d drops of the slot",
                  ShrDropAnswer, ShrDrops));

  // Everything unregulated to the end, then the images
  regulator_change(0, 0, 64);
  for (int c = 0; c < NumContexts; c++) begin
    wait_ring_tail(c, (c == PrePriority) ? bells % ShrRingEntries : contexts[c].ring.ring_head,
                   1_000_000, ok);
  end
  shr_watch = 1'b0;
  shr_port_rules(1'b0);
  reg_texel_report();
  reg_compare(expected, targets, test_name);
  passed = (test_failures == 0);
endtask

// PREPARATION BESIDE A CRAWLING CONTEXT
// Context 1 loads and stores both planes of eight empty tiles, alone and then while context
// 0, regulated to 1/256 byte per clock from its first load read on, holds the other slot in
// PREPARE with its one tile. Neither has priority. Each tile's time from its grant to RASTER
// is compared, since context 1's loads have a path of their own up to the port.
task automatic shared_prepare_loads(output bit passed);
  chr_ref_pkg::image_t image;
  chr_ref_pkg::image_t expected;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  reg_ctx_t crawler;
  reg_ctx_t loader;
  render_target_t targets[$];
  shr_client_t solo;
  shr_client_t shared;
  longint unsigned start;
  longint unsigned finish;
  longint unsigned solo_time;
  bit ok;

  set_budget(1_000_000);
  pass = chr_scene_pkg::pass_default(32, 32);
  pass.seed = 741;
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_00FF));
  passes.push_back(pass);
  reg_build(0, passes, RenderHeapOffset, image, expected, crawler);
  passes.delete();
  pass = chr_scene_pkg::pass_default(128, 64);
  pass.seed = 742;
  pass.color_load = LOAD_LOAD;
  pass.depth_load = LOAD_LOAD;
  pass.states.push_back(chr_scene_pkg::state_default(32'hFF00_FF00));
  passes.push_back(pass);
  reg_build(1, passes, RenderHeapOffset, image, expected, loader);
  iso_repeat_ring(image, loader.ring);
  iso_repeat_ring(expected, loader.ring);
  crawler.result = chr_ref_pkg::run_context(expected, crawler.ring);
  loader.result = chr_ref_pkg::run_context(expected, loader.ring);
  reg_targets(0, crawler, targets);
  reg_targets(1, loader, targets);

  bucket_reset();
  models_benchmark_mode(60, 100);
  reg_load(image, '{crawler, loader}, '{0, 1});
  reg_program(0, crawler.ring, 32'h1, 1'b0);
  reg_program(1, loader.ring, 32'h1, 1'b0);
  shr_watch_start();

  // Alone
  ring_doorbell(1, 1);
  start = cycle;
  pass_done_wait(1, 1, 200_000, finish, ok);
  solo = shr_prep[1];
  solo_time = finish - start;

  // Beside context 0's tile in PREPARE
  ring_doorbell(0, crawler.ring.ring_head);
  start = cycle;
  while ((shr_accepts[RdTileBuf][0].size() == 0 || shr_accepts[RdFetch][0].size() != 0) &&
         cycle - start < 20_000) begin
    @(posedge clk);
  end
  check(shr_accepts[RdTileBuf][0].size() != 0, "ctx 0 issued no load read");
  regulator_set(0, ShrCrawlRate, 64);
  wait_cycles(200);
  shr_prep[1] = '{0, 0, 0};
  ring_doorbell(1, 2);

  // Context 1's loads have a path of their own up to the port, so its pass beside the held
  // tile needs about its time alone. Four times that is given before the pass counts as stuck.
  pass_done_wait(1, 2, 4 * solo_time + 10_000, finish, ok);
  shared = shr_prep[1];
  for (int s = 0; s < NumSlots; s++) begin
    slot_state_e state;
    state = slot_state_e'(u_dut.u_ctx_sched.slot_state_o[s]);
    note($sformatf("slot %0d: %s, ctx %0d, tile %0d", s, state.name(),
                   u_dut.u_ctx_sched.slot_job_o[s].pass.ctx, u_dut.u_ctx_sched.slot_job_o[s].index));
  end
  note($sformatf("load reads taken by the port and not answered: ctx 0 %0d, ctx 1 %0d; ctx 1 answered %0d",
                 shr_accepts[RdTileBuf][0].size(), shr_accepts[RdTileBuf][1].size(),
                 shr_stats[RdTileBuf][1].answered));
  check(slot_state_e'(u_dut.u_ctx_sched.slot_state_o[0]) == SLOT_PREPARE ||
        slot_state_e'(u_dut.u_ctx_sched.slot_state_o[1]) == SLOT_PREPARE,
        "ctx 0's tile left PREPARE while ctx 1 rendered beside it");
  note($sformatf("ctx 1 grant to RASTER: alone %0d tiles, mean %0.1f, worst %0d; beside %0d tiles, mean %0.1f, worst %0d",
                 solo.answered, shr_mean(solo), solo.wait_worst, shared.answered,
                 shr_mean(shared), shared.wait_worst));
  check(solo.answered != 0 && shared.answered != 0, "ctx 1 prepared no tile in one of the runs");
  check(shr_mean(shared) <= shr_mean(solo) + ShrMeanSlack,
        $sformatf("ctx 1's tiles took %0.1f clocks from grant to RASTER beside ctx 0, %0.1f alone",
                  shr_mean(shared), shr_mean(solo)));
  check(shared.wait_worst <= solo.wait_worst + ShrWorstSlack,
        $sformatf("a tile of ctx 1 took %0d clocks from grant to RASTER beside ctx 0, at most %0d alone",
                  shared.wait_worst, solo.wait_worst));

  regulator_change(0, 0, 64);
  pass_done_wait(0, 1, 200_000, finish, ok);
  shr_watch = 1'b0;
  shr_port_rules(1'b0);
  reg_check_context(0, crawler.ring, crawler.result);
  reg_texel_report();
  reg_compare(expected, targets, test_name);
  passed = (test_failures == 0);
endtask

// RESTORE FROM AN UNALIGNED SAVE AREA
// The victim's save area starts 64 bytes short of a 4 KiB boundary, so each 16 KiB plane of a
// restore spans five 4 KiB pages. The priority passes load their color, so that their load
// reads share the tile buffer's client with the restores. The victim must be saved and
// restored, end, and match the model. With regulated set the victim's restore reads wait
// for tokens at 1 byte per clock.
localparam addr_t ShrSaveSkew = 32'h0000_0FC0;

task automatic shared_restore_unaligned(input bit regulated, output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_pass_t priority_passes[$];
  addr_t save_base;
  bit ok;

  set_budget(2_000_000);
  pass = pre_layered_pass(701);
  passes.push_back(pass);
  for (int i = 0; i < 4; i++) begin
    priority_passes.push_back(pre_priority_pass(710 + i, 1, 1'b0));
    priority_passes[i].color_load = LOAD_LOAD;
  end
  pre_scenes(setup, passes, 2, priority_passes, 4);
  save_base = region(PreVictim) + SaveOffset + ShrSaveSkew;

  u_mem.set_latency(20, 200, 20, 200);
  u_shader.set_latency(50, 300);
  pre_start(setup, 1'b0, 1'b1);
  pre_watch_start(save_base, '0, '0);
  write_reg(ctx_reg(PreVictim, SAVE_BASE), save_base);
  if (regulated) begin
    bucket_reset();
    regulator_set(PreVictim, ShrByteRate, 4096);
  end
  shr_watch_start();
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);

  for (int k = 1; k <= 4; k++) begin
    longint unsigned answered;
    pre_wait_victim_raster(100_000, 1'b1);
    if (!irq[PreVictim]) wait_cycles(tb_random(50, 300));
    pre_priority_pass_run(k, 16, 400_000, answered, ok);
    if (!ok) break;
  end

  // Once the last restore has put its tile back in RASTER, the victim runs unregulated, so that
  // its remaining stores at 1 byte per clock do not set the length of the run.
  if (regulated) begin
    pre_wait_victim_raster(100_000, 1'b1);
    regulator_change(PreVictim, 0, 4096);
  end
  pre_victim_end(setup.victim.ring.ring_head, 1_000_000);
  shr_watch = 1'b0;

  pre_summary(test_name);
  check(pre_saves != 0, "the victim was never saved");
  check(pre_restore_reads != 0, "no restore read was issued");
  note($sformatf("ctx %0d at tile loads: %0d reads, wait mean %0.1f, worst %0d", PrePriority,
                 shr_stats[RdTileBuf][PrePriority].answered,
                 shr_mean(shr_stats[RdTileBuf][PrePriority]),
                 shr_stats[RdTileBuf][PrePriority].wait_worst));
  shr_port_rules(1'b0);
  pre_check_both(setup);
  passed = (test_failures == 0);
endtask

// RESTORE READ TIME
// The scene of shared_restore_unaligned at a fixed read latency of 256 clocks, with priority
// passes that clear their color, so that a restore has the tile buffer's read client to itself.
// Each restore is timed from the read address of its first plane chunk to the last beat of its
// record. The bound is the save or restore figure of Preemption (the save area at one bus beat
// per clock) plus 400 clocks, the usual memory latency. With shared set, the beats of the
// victim's other reads that return during the restore are added to the bound, because reads
// of one context return in order on their AXI ID and the restored tile's stream is read
// beside it, so the check is then that the restore holds the bus at one beat per clock.
localparam int unsigned ShrRestoreLatency = 256;
localparam longint unsigned ShrRestoreAllowance = 400;

typedef struct {
  longint unsigned clocks;
  longint unsigned other_beats;  // victim beats of other reads meanwhile
} shr_restore_t;

bit              shr_restore_watch;
bit              shr_restore_open;
longint unsigned shr_restore_start;
longint unsigned shr_restore_other;
shr_restore_t    shr_restore_times[$];
addr_t           shr_restore_base;
addr_t           shr_restore_reads[$];  // victim read bursts on AR, by address

function automatic bit shr_in_restore(input addr_t addr);
  return addr >= shr_restore_base && addr < shr_restore_base + addr_t'(SaveAreaBytes);
endfunction

always @(posedge clk) begin
  if (rst_n && shr_restore_watch) begin
    if (m_axi_rvalid && m_axi_rready && int'(m_axi_rid) == PreVictim &&
        shr_restore_reads.size() != 0) begin
      if (shr_restore_open && !shr_in_restore(shr_restore_reads[0])) shr_restore_other++;
      if (m_axi_rlast) begin
        if (shr_restore_open &&
            shr_restore_reads[0] == shr_restore_base + addr_t'(SaveRecordOffset)) begin
          shr_restore_times.push_back('{cycle - shr_restore_start, shr_restore_other});
          shr_restore_open = 1'b0;
        end
        void'(shr_restore_reads.pop_front());
      end
    end
    if (m_axi_arvalid && m_axi_arready && int'(m_axi_arid) == PreVictim) begin
      shr_restore_reads.push_back(m_axi_araddr);
      if (m_axi_araddr == shr_restore_base) begin
        shr_restore_open = 1'b1;
        shr_restore_start = cycle;
        shr_restore_other = 0;
      end
    end
  end
end

task automatic shared_restore_time(input bit shared, output bit passed);
  pre_setup_t setup;
  chr_scene_pkg::scene_pass_t passes[$];
  chr_scene_pkg::scene_pass_t pass;
  chr_scene_pkg::scene_pass_t priority_passes[$];
  longint unsigned bound;
  bit ok;

  set_budget(2_000_000);
  pass = pre_layered_pass(701);
  passes.push_back(pass);
  for (int i = 0; i < 4; i++) priority_passes.push_back(pre_priority_pass(710 + i, 1, 1'b0));
  pre_scenes(setup, passes, 2, priority_passes, 4);
  shr_restore_base = region(PreVictim) + SaveOffset + ShrSaveSkew;

  u_mem.set_benchmark_mode(ShrRestoreLatency);
  u_shader.set_latency(50, 300);
  pre_start(setup, 1'b0, 1'b1);
  pre_watch_start(shr_restore_base, '0, '0);
  write_reg(ctx_reg(PreVictim, SAVE_BASE), shr_restore_base);
  shr_restore_open = 1'b0;
  shr_restore_times.delete();
  shr_restore_reads.delete();
  shr_restore_watch = 1'b1;
  ring_doorbell(PreVictim, setup.victim.ring.ring_head);

  for (int k = 1; k <= 4; k++) begin
    longint unsigned answered;
    pre_wait_victim_raster(100_000, 1'b1);
    if (!irq[PreVictim]) wait_cycles(tb_random(50, 300));
    pre_priority_pass_run(k, 16, 400_000, answered, ok);
    if (!ok) break;
  end
  pre_victim_end(setup.victim.ring.ring_head, 1_000_000);
  shr_restore_watch = 1'b0;

  pre_summary(test_name);
  check(shr_restore_times.size() != 0, "no restore was timed");
  foreach (shr_restore_times[i]) begin
    bound = longint'(SaveAreaBytes / AxiBeatBytes) + ShrRestoreAllowance;
    if (shared) bound += shr_restore_times[i].other_beats;
    note($sformatf("restore %0d read the save area in %0d clocks beside %0d beats of other reads, bound %0d",
                   i, shr_restore_times[i].clocks, shr_restore_times[i].other_beats, bound));
    check(shr_restore_times[i].clocks <= bound,
          $sformatf("restore %0d read the save area in %0d clocks, more than %0d", i,
                    shr_restore_times[i].clocks, bound));
  end
  pre_check_both(setup);
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic shared_iso_test_names(output string names[$]);
  names = '{
    "shared_tex_lines",
    "shared_tex_desc",
    "shared_tex_steps",
    "shared_port_fetch",
    "shared_port_loads",
    "shared_slot_stream",
    "shared_drop_generation",
    "shared_prepare_loads",
    "shared_restore_unaligned",
    "shared_restore_regulated",
    "shared_restore_time",
    "shared_restore_bus"
  };
endtask

task automatic run_shared_iso_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  pass_done_reset();
  case (name)
    "shared_tex_lines": shared_tex_lines(passed);
    "shared_tex_desc": shared_tex_desc(passed);
    "shared_tex_steps": shared_tex_steps(passed);
    "shared_port_fetch": shared_port_fetch(passed);
    "shared_port_loads": shared_port_loads(passed);
    "shared_slot_stream": shared_slot_stream(passed);
    "shared_drop_generation": shared_drop_generation(passed);
    "shared_prepare_loads": shared_prepare_loads(passed);
    "shared_restore_unaligned": shared_restore_unaligned(1'b0, passed);
    "shared_restore_regulated": shared_restore_unaligned(1'b1, passed);
    "shared_restore_time": shared_restore_time(1'b0, passed);
    "shared_restore_bus": shared_restore_time(1'b1, passed);
    default: found = 1'b0;
  endcase
  shr_watch = 1'b0;
  tex_iso_watch = 1'b0;
  render_texel_check = 1'b0;
  bucket_check = 1'b0;
  u_mem.clear_latency_overrides();
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
