// Loss split of context 0 in the isolation run, switched on with +iso_split.
// Each clock of a pass of context 0 goes to one cause, taken at unit ports or from the
// scheduler's slot states. Stage times are summed occupancies, so a sum divided by the
// requests that passed the stage is their mean wait there. The monitor is a module of its
// own, so that its processes leave the seeds of the testbench's processes as they are.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module chr_iso_split_mon
  import chr_pkg::*;
;

  // Clock buckets of the pass, one per clock
  localparam int unsigned SplitFed = 0;       // a context 0 tile is fed
  localparam int unsigned SplitReadyFed1 = 1; // a prepared context 0 tile waits, context 1 fed
  localparam int unsigned SplitReadyIdle = 2; // a prepared context 0 tile waits, nothing fed
  localparam int unsigned SplitPrepare = 3;   // a context 0 tile is prepared
  localparam int unsigned SplitHeldFed1 = 4;  // context 0 needs a slot, context 1 holds both, one fed
  localparam int unsigned SplitHeldIdle = 5;  // the same with nothing fed
  localparam int unsigned SplitGrant = 6;     // context 0 needs a slot, one is free
  localparam int unsigned SplitTail = 7;      // every tile granted, the last ones finish
  localparam int unsigned SplitSchedCount = 8;

  // Clocks with a context 0 tile in RASTER
  localparam int unsigned SplitQuad = 0;      // a context 0 quad taken by chr_order
  localparam int unsigned SplitFullRop = 1;   // scoreboard full, ROP or late queue stalled
  localparam int unsigned SplitFullDisp = 2;  // scoreboard full, early test or dispatch stalled
  localparam int unsigned SplitFullTex = 3;   // scoreboard full, due quads wait for texels
  localparam int unsigned SplitFullShade = 4; // scoreboard full, quads within the shader latency
  localparam int unsigned SplitOrder = 5;     // chr_order lane room or quota
  localparam int unsigned SplitOther = 6;     // the rasterizer works on a context 1 tile
  localparam int unsigned SplitStream = 7;    // no quad, tile fetch waits for a read
  localparam int unsigned SplitFront = 8;     // no quad, setup or the rasterizer busy
  localparam int unsigned SplitRasterCount = 9;

  // Memory-port clients of context 0
  localparam int unsigned SplitTable = 0;
  localparam int unsigned SplitStreamRd = 1;
  localparam int unsigned SplitCmd = 2;
  localparam int unsigned SplitLoad = 3;
  localparam int unsigned SplitDesc = 4;
  localparam int unsigned SplitLine = 5;
  localparam int unsigned SplitStore = 6;
  localparam int unsigned SplitClientCount = 7;

  // Texture stages of context 0
  localparam int unsigned SplitShaderQ = 0;   // in the shader model's queue
  localparam int unsigned SplitPort = 1;      // offered, not accepted
  localparam int unsigned SplitAddr = 2;      // address and descriptor stage
  localparam int unsigned SplitTag = 3;       // split and tag stage
  localparam int unsigned SplitMiss = 4;      // behind misses, and the data stage
  localparam int unsigned SplitFilter = 5;    // filter to the return
  localparam int unsigned SplitStageCount = 6;

  typedef struct {
    longint unsigned clocks;
    longint unsigned sched [SplitSchedCount];
    longint unsigned first [SplitSchedCount];    // the same before the first quad on dispatch
    longint unsigned preempts;
    longint unsigned drops;
    longint unsigned cuts;
    longint unsigned raster [SplitRasterCount];
    longint unsigned req [SplitClientCount];     // requests accepted
    longint unsigned offer [SplitClientCount];   // clocks offered and not accepted
    longint unsigned queued [SplitClientCount];  // accepted, not yet on AR or AW
    longint unsigned flight [SplitClientCount];  // accepted, not yet answered
    longint unsigned held [SplitClientCount];    // a context 1 request waits at the client
    longint unsigned tex_req;
    longint unsigned stage [SplitStageCount];
    longint unsigned quads0;                     // context 0 quads taken by chr_order
    longint unsigned tags0;                      // scoreboard tags of context 0, summed
    longint unsigned tags1;
    longint unsigned texel_wait0;                // due context 0 quads waiting for texels
  } split_t;

  bit              iso_split;
  bit              split_on;
  split_t          split_now;
  split_t          split_solo;
  split_t          split_shared;
  int unsigned     split_shared_passes;
  bit              split_started;               // a context 0 quad was offered on dispatch
  bit              split_left;                  // tiles of the pass not yet granted
  bit              split_prepared [NumSlots];
  addr_t           split_table_first;
  addr_t           split_table_last;
  longint unsigned split_tex_count [SplitStageCount];
  int unsigned     split_tex_state [NumTexUnits][logic [TexTagWidth-1:0]];
  int unsigned     split_rd_kind [addr_t][$];   // accepted reads of context 0, by address
  int unsigned     split_wr_pending [addr_t];
  longint unsigned split_rd_open [SplitClientCount];
  longint unsigned split_wr_open;
  longint unsigned split_queued_now [SplitClientCount];
  int unsigned     split_fetch_kinds[$];       // RdFetch reads of context 0 in flight, in order

  initial begin
    iso_split = $test$plusargs("iso_split");
    split_on = 1'b0;
  end

  function automatic split_t split_zero();
    split_t zero;
    zero.clocks = 0;
    foreach (zero.sched[i]) zero.sched[i] = 0;
    foreach (zero.first[i]) zero.first[i] = 0;
    zero.preempts = 0;
    zero.drops = 0;
    zero.cuts = 0;
    foreach (zero.raster[i]) zero.raster[i] = 0;
    for (int k = 0; k < SplitClientCount; k++) begin
      zero.req[k] = 0;
      zero.offer[k] = 0;
      zero.queued[k] = 0;
      zero.flight[k] = 0;
      zero.held[k] = 0;
    end
    zero.tex_req = 0;
    foreach (zero.stage[i]) zero.stage[i] = 0;
    zero.quads0 = 0;
    zero.tags0 = 0;
    zero.tags1 = 0;
    zero.texel_wait0 = 0;
    return zero;
  endfunction

  function automatic split_t split_add(input split_t a, input split_t b);
    split_t sum;
    sum = a;
    sum.clocks += b.clocks;
    foreach (sum.sched[i]) sum.sched[i] += b.sched[i];
    foreach (sum.first[i]) sum.first[i] += b.first[i];
    sum.preempts += b.preempts;
    sum.drops += b.drops;
    sum.cuts += b.cuts;
    foreach (sum.raster[i]) sum.raster[i] += b.raster[i];
    for (int k = 0; k < SplitClientCount; k++) begin
      sum.req[k] += b.req[k];
      sum.offer[k] += b.offer[k];
      sum.queued[k] += b.queued[k];
      sum.flight[k] += b.flight[k];
      sum.held[k] += b.held[k];
    end
    sum.tex_req += b.tex_req;
    foreach (sum.stage[i]) sum.stage[i] += b.stage[i];
    sum.quads0 += b.quads0;
    sum.tags0 += b.tags0;
    sum.tags1 += b.tags1;
    sum.texel_wait0 += b.texel_wait0;
    return sum;
  endfunction

  // Memory-port client of a context 0 read
  function automatic int split_rd_client(input int unsigned client, input addr_t addr);
    if (client == RdCmd) return SplitCmd;
    if (client == RdTileBuf) return SplitLoad;
    if (client == RdFetch) begin
      return (addr >= split_table_first && addr <= split_table_last) ? SplitTable : SplitStreamRd;
    end
    return ((client - RdTexBase) % 2 == 0) ? SplitDesc : SplitLine;
  endfunction

  task automatic iso_split_start(input bit solo);
    if (!iso_split) return;
    if (solo) begin
      split_shared = split_zero();
      split_shared_passes = 0;
    end
    split_now = split_zero();
    split_started = 1'b0;
    split_left = 1'b1;
    split_table_first = '1;
    split_table_last = '0;
    split_on = 1'b1;
  endtask

  function automatic string split_row(input string name, input real solo, input real shared);
    return $sformatf("  %12.1f %12.1f %12.1f  %s", solo, shared, shared - solo, name);
  endfunction

  function automatic real split_mean(input longint unsigned sum, input longint unsigned count);
    return (count == 0) ? 0.0 : real'(sum) / real'(count);
  endfunction

  task automatic iso_split_stop(input bit solo);
    real n;
    string names_sched [SplitSchedCount];
    string names_raster [SplitRasterCount];
    string names_client [SplitClientCount];
    string names_stage [SplitStageCount];
    split_t s;
    split_t m;
    if (!iso_split) return;
    split_on = 1'b0;
    if (solo) begin
      split_solo = split_now;
      return;
    end
    split_shared = split_add(split_shared, split_now);
    split_shared_passes++;

    names_sched = '{"a context 0 tile fed", "prepared tile waits, context 1 fed",
                    "prepared tile waits, none fed", "context 0 tile in preparation",
                    "needs a slot, context 1 holds both, one fed",
                    "needs a slot, context 1 holds both, none fed", "needs a slot, one free",
                    "all granted, last tiles finish"};
    names_raster = '{"quad taken by chr_order", "scoreboard full, ROP or late queue",
                     "scoreboard full, early test or dispatch", "scoreboard full, texels late",
                     "scoreboard full, shader latency", "chr_order lane room or quota",
                     "rasterizer on a context 1 tile", "no quad, tile fetch waits for a read",
                     "no quad, setup or rasterizer"};
    names_client = '{"tile table", "stream", "command ring", "tile buffer loads",
                     "texture descriptors", "texture lines", "tile buffer stores"};
    names_stage = '{"shader model queue", "request port", "address and descriptor",
                    "split and tag", "misses and data stage", "filter"};

    s = split_solo;
    m = split_shared;
    n = real'(split_shared_passes);
    $display("isolation split: build=%s, solo pass against the mean of %0d shared passes",
             (NumLanes == 1) ? "small" : "large", split_shared_passes);
    $display("  %12s %12s %12s  %s", "solo", "shared", "extra", "clocks of the pass");
    $display(split_row("total", s.clocks, m.clocks / n));
    $display("  before the first context 0 quad is offered on quad dispatch");
    foreach (names_sched[i]) $display(split_row(names_sched[i], s.first[i], m.first[i] / n));
    $display("  from then on");
    foreach (names_sched[i]) $display(split_row(names_sched[i], s.sched[i], m.sched[i] / n));
    $display(split_row("preemptions", s.preempts, m.preempts / n));
    $display(split_row("PREPARE tiles dropped", s.drops, m.drops / n));
    $display(split_row("tiles stopped with work left", s.cuts, m.cuts / n));
    $display("  clocks with a context 0 tile in RASTER");
    foreach (names_raster[i]) $display(split_row(names_raster[i], s.raster[i], m.raster[i] / n));
    $display(split_row("mean scoreboard tags of context 0", split_mean(s.tags0, s.clocks),
                       split_mean(m.tags0, m.clocks)));
    $display(split_row("mean scoreboard tags of context 1", split_mean(s.tags1, s.clocks),
                       split_mean(m.tags1, m.clocks)));
    $display(split_row("quad life in the scoreboard, clocks", split_mean(s.tags0, s.quads0),
                       split_mean(m.tags0, m.quads0)));
    $display(split_row("due quads waiting for texels, mean", split_mean(s.texel_wait0, s.clocks),
                       split_mean(m.texel_wait0, m.clocks)));
    $display("  memory-port requests of context 0: count, then mean clocks per request");
    foreach (names_client[k]) begin
      $display(split_row({names_client[k], ", requests"}, s.req[k], m.req[k] / n));
      $display(split_row({names_client[k], ", offered at the port"}, split_mean(s.offer[k], s.req[k]),
                         split_mean(m.offer[k], m.req[k])));
      $display(split_row({names_client[k], ", accepted to AR or AW"},
                         split_mean(s.queued[k], s.req[k]), split_mean(m.queued[k], m.req[k])));
      $display(split_row({names_client[k], ", accepted to the answer"},
                         split_mean(s.flight[k], s.req[k]), split_mean(m.flight[k], m.req[k])));
      $display(split_row({names_client[k], ", clocks held by context 1"}, s.held[k],
                         m.held[k] / n));
    end
    $display("  texture requests of context 0: count, then mean clocks per request");
    $display(split_row("texture requests", s.tex_req, m.tex_req / n));
    foreach (names_stage[i]) begin
      $display(split_row(names_stage[i], split_mean(s.stage[i], s.tex_req),
                         split_mean(m.stage[i], m.tex_req)));
    end
  endtask

  // Per-unit views of the texture pipeline
  logic [NumTexUnits-1:0]                  split_step_take;
  logic [NumTexUnits-1:0]                  split_step_last;
  logic [NumTexUnits-1:0][TexTagWidth-1:0] split_step_tag;
  ctx_t [NumTexUnits-1:0]                  split_step_ctx;
  logic [NumTexUnits-1:0]                  split_push_take;
  logic [NumTexUnits-1:0][TexTagWidth-1:0] split_push_tag;
  ctx_t [NumTexUnits-1:0]                  split_push_ctx;
  logic [NumTexUnits-1:0]                  split_data_take;
  logic [NumTexUnits-1:0][TexTagWidth-1:0] split_data_tag;
  ctx_t [NumTexUnits-1:0]                  split_data_ctx;

  for (genvar u = 0; u < NumTexUnits; u++) begin : g_split_tex
    assign split_step_take[u] = tb_top.u_dut.g_tex[u].u_tex_unit.step_valid &&
                                tb_top.u_dut.g_tex[u].u_tex_unit.step_ready;
    assign split_step_last[u] = tb_top.u_dut.g_tex[u].u_tex_unit.step.meta.last;
    assign split_step_tag[u] = tb_top.u_dut.g_tex[u].u_tex_unit.step.meta.tag;
    assign split_step_ctx[u] = tb_top.u_dut.g_tex[u].u_tex_unit.step.ctx;
    assign split_push_take[u] = tb_top.u_dut.g_tex[u].u_tex_unit.u_cache.push_valid &&
                                tb_top.u_dut.g_tex[u].u_tex_unit.u_cache.push.meta.last;
    assign split_push_tag[u] = tb_top.u_dut.g_tex[u].u_tex_unit.u_cache.push.meta.tag;
    assign split_push_ctx[u] = tb_top.u_dut.g_tex[u].u_tex_unit.u_cache.push_ctx;
    assign split_data_take[u] = tb_top.u_dut.g_tex[u].u_tex_unit.data_valid &&
                                tb_top.u_dut.g_tex[u].u_tex_unit.data_ready &&
                                tb_top.u_dut.g_tex[u].u_tex_unit.data.meta.last;
    assign split_data_tag[u] = tb_top.u_dut.g_tex[u].u_tex_unit.data.meta.tag;
    assign split_data_ctx[u] = tb_top.u_dut.g_tex[u].u_tex_unit.data.ctx;
  end

  function automatic void split_tex_move(input int unsigned unit, input logic [TexTagWidth-1:0] tag,
                                         input int unsigned from, input int unsigned to);
    if (!split_tex_state[unit].exists(tag) || split_tex_state[unit][tag] != from) return;
    split_tex_count[from]--;
    if (to < SplitStageCount) begin
      split_tex_state[unit][tag] = to;
      split_tex_count[to]++;
    end else begin
      split_tex_state[unit].delete(tag);
    end
  endfunction

  // Texture state is kept across passes, so that requests that straddle a pass end still leave.
  initial begin
    foreach (split_tex_count[i]) split_tex_count[i] = 0;
    foreach (split_rd_open[k]) split_rd_open[k] = 0;
    foreach (split_queued_now[k]) split_queued_now[k] = 0;
    split_wr_open = 0;
  end

  always @(posedge tb_top.clk) begin
    if (tb_top.rst_n && iso_split) begin
      slot_state_e state [NumSlots];
      tile_job_t job [NumSlots];
      bit fed0;
      bit fed1;
      bit ready0;
      bit prepare0;
      bit raster0;
      bit raster1;
      bit free_slot;
      bit slot1;
      bit quad0;
      bit offered0;
      bit offered1;
      bit full;
      bit order_block;
      bit rop_stall;
      bit disp_stall;
      int unsigned tags;

      for (int s = 0; s < NumSlots; s++) begin
        state[s] = slot_state_e'(tb_top.u_dut.u_ctx_sched.slot_state_o[s]);
        job[s] = tb_top.u_dut.u_ctx_sched.slot_job_o[s];
      end

      // SLOT STATES
      fed0 = 1'b0;
      fed1 = 1'b0;
      if (tb_top.u_dut.u_ctx_sched.raster_go_o) begin
        if (job[tb_top.u_dut.u_ctx_sched.raster_slot_o].pass.ctx == 0) fed0 = 1'b1;
        else fed1 = 1'b1;
      end
      ready0 = 1'b0;
      prepare0 = 1'b0;
      raster0 = 1'b0;
      raster1 = 1'b0;
      free_slot = 1'b0;
      slot1 = 1'b0;
      for (int s = 0; s < NumSlots; s++) begin
        if (state[s] != SLOT_PREPARE) split_prepared[s] = 1'b0;
        if (state[s] == SLOT_FREE) free_slot = 1'b1;
        else if (job[s].pass.ctx != 0) slot1 = 1'b1;
        if (state[s] == SLOT_PREPARE && job[s].pass.ctx == 0) begin
          if (split_prepared[s]) ready0 = 1'b1;
          else prepare0 = 1'b1;
        end
        if (state[s] == SLOT_RASTER && job[s].pass.ctx == 0) raster0 = 1'b1;
        if (state[s] == SLOT_RASTER && job[s].pass.ctx != 0) raster1 = 1'b1;
      end
      if (tb_top.u_dut.u_ctx_sched.prep_done_i) split_prepared[tb_top.u_dut.u_ctx_sched.prep_done_slot_i] = 1'b1;

      // ORDER AND DOWNSTREAM
      quad0 = 1'b0;
      offered0 = 1'b0;
      offered1 = 1'b0;
      order_block = 1'b0;
      full = (tb_top.u_dut.u_order.free_count == 0);
      rop_stall = 1'b0;
      disp_stall = 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        bit mine;
        mine = (job[tb_top.u_dut.u_order.quad_i[l].slot].pass.ctx == 0);
        if (tb_top.u_dut.u_order.quad_valid_i[l]) begin
          if (mine) offered0 = 1'b1;
          else offered1 = 1'b1;
          if (mine && tb_top.u_dut.u_order.quad_ready_o[l]) quad0 = 1'b1;
          if (mine && !tb_top.u_dut.u_order.quad_ready_o[l]) order_block = 1'b1;
        end
        if ((tb_top.u_dut.late_valid[l] && !tb_top.u_dut.late_ready[l]) ||
            (tb_top.u_dut.rop_valid[l] && !tb_top.u_dut.rop_ready[l])) begin
          rop_stall = 1'b1;
        end
        if ((tb_top.u_dut.early_valid[l] && !tb_top.u_dut.early_ready[l]) ||
            (tb_top.u_dut.zs_disp_valid[l] && !tb_top.u_dut.zs_disp_ready[l]) ||
            (tb_top.disp_valid[l] && !tb_top.disp_ready[l])) begin
          disp_stall = 1'b1;
        end
      end

      if (split_on) begin
        int unsigned waiting;
        split_now.clocks++;
        split_now.tags0 += tb_top.u_dut.u_order.in_flight_q[0];
        for (int c = 1; c < NumContexts; c++) split_now.tags1 += tb_top.u_dut.u_order.in_flight_q[c];
        for (int l = 0; l < NumLanes; l++) begin
          if (tb_top.u_dut.u_order.quad_valid_i[l] && tb_top.u_dut.u_order.quad_ready_o[l] &&
              job[tb_top.u_dut.u_order.quad_i[l].slot].pass.ctx == 0) begin
            split_now.quads0++;
          end
        end
        waiting = 0;
        for (int l = 0; l < NumLanes; l++) begin
          for (int i = 0; i < tb_top.u_shader.jobs[l].size(); i++) begin
            if (tb_top.u_shader.jobs[l][i].quad.ctx == 0 && tb_top.u_shader.jobs[l][i].needs_texels &&
                !tb_top.u_shader.jobs[l][i].has_texels && tb_top.u_shader.jobs[l][i].due <= tb_top.u_shader.cycle_q) begin
              waiting++;
            end
          end
        end
        split_now.texel_wait0 += waiting;

        // Tile table of the pass
        if (tb_top.u_dut.u_ctx_sched.fetch_job_valid_o && tb_top.u_dut.u_ctx_sched.fetch_job_ready_i &&
            tb_top.u_dut.u_ctx_sched.fetch_job_o.pass.ctx == 0) begin
          tile_job_t granted;
          granted = tb_top.u_dut.u_ctx_sched.fetch_job_o;
          split_table_first = granted.pass.tile_table;
          split_table_last = granted.pass.tile_table +
                             8 * granted.pass.tiles_x * granted.pass.tiles_y - 1;
          if (granted.last_of_pass && !granted.restore) split_left = 1'b0;
        end

        // Clock bucket
        begin
          int unsigned bucket;
          if (fed0) bucket = SplitFed;
          else if (ready0) bucket = fed1 ? SplitReadyFed1 : SplitReadyIdle;
          else if (prepare0) bucket = SplitPrepare;
          else if (split_left && !free_slot && slot1) bucket = fed1 ? SplitHeldFed1 : SplitHeldIdle;
          else if (split_left) bucket = SplitGrant;
          else bucket = SplitTail;
          for (int l = 0; l < NumLanes; l++) begin
            if (tb_top.disp_valid[l] && tb_top.disp[l].ctx == 0) split_started = 1'b1;
          end
          if (split_started) split_now.sched[bucket]++;
          else split_now.first[bucket]++;
        end
        if (tb_top.u_dut.u_ctx_sched.preempt_valid_o) split_now.preempts++;
        if (tb_top.u_dut.u_ctx_sched.prep_drop_o) split_now.drops++;
        if (tb_top.u_dut.u_ctx_sched.raster_done_i && tb_top.u_dut.u_ctx_sched.raster_done_cut_i) split_now.cuts++;

        // Raster bucket
        if (raster0) begin
          if (quad0) split_now.raster[SplitQuad]++;
          else if (order_block && full) begin
            if (rop_stall) split_now.raster[SplitFullRop]++;
            else if (disp_stall) split_now.raster[SplitFullDisp]++;
            else if (waiting != 0) split_now.raster[SplitFullTex]++;
            else split_now.raster[SplitFullShade]++;
          end else if (order_block) split_now.raster[SplitOrder]++;
          else if (offered1 || raster1) split_now.raster[SplitOther]++;
          else if (!tb_top.u_dut.u_tile_fetch.prim_valid_o && split_rd_open[SplitStreamRd] +
                   split_rd_open[SplitTable] != 0) begin
            split_now.raster[SplitStream]++;
          end else split_now.raster[SplitFront]++;
        end
      end

      // MEMORY PORT
      for (int k = 0; k < NumRdClients; k++) begin
        mem_rd_req_t req;
        req = tb_top.u_dut.u_mem_port.rd_req_i[k];
        if (tb_top.u_dut.u_mem_port.rd_req_valid_i[k]) begin
          int kind;
          kind = split_rd_client(k, req.addr);
          if (req.ctx == 0 && split_on) begin
            if (tb_top.u_dut.u_mem_port.rd_req_ready_o[k]) split_now.req[kind]++;
            else split_now.offer[kind]++;
          end
          if (req.ctx != 0 && !tb_top.u_dut.u_mem_port.rd_req_ready_o[k] && split_on) split_now.held[kind]++;
          if (req.ctx == 0 && tb_top.u_dut.u_mem_port.rd_req_ready_o[k]) begin
            split_rd_kind[req.addr].push_back(kind);
            split_queued_now[kind]++;
            split_rd_open[kind]++;
            if (k == RdFetch) split_fetch_kinds.push_back(kind);
          end
        end
        if (tb_top.u_dut.u_mem_port.rd_rsp_valid_o[k] && tb_top.u_dut.u_mem_port.rd_rsp_ready_i[k] &&
            tb_top.u_dut.u_mem_port.rd_rsp_o[k].last && tb_top.u_dut.u_mem_port.rd_rsp_o[k].ctx == 0) begin
          int kind;
          if (k == RdFetch) kind = (split_fetch_kinds.size() != 0) ? split_fetch_kinds.pop_front() :
                                                                   SplitStreamRd;
          else kind = split_rd_client(k, '0);
          if (split_rd_open[kind] != 0) split_rd_open[kind]--;
        end
      end
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready && tb_top.m_axi_arid == 0 && split_rd_kind.exists(tb_top.m_axi_araddr)) begin
        int kind;
        kind = split_rd_kind[tb_top.m_axi_araddr].pop_front();
        if (split_rd_kind[tb_top.m_axi_araddr].size() == 0) split_rd_kind.delete(tb_top.m_axi_araddr);
        if (split_queued_now[kind] != 0) split_queued_now[kind]--;
      end
      if (tb_top.u_dut.u_mem_port.wr_req_valid_i[WrTileBuf]) begin
        mem_wr_req_t req;
        req = tb_top.u_dut.u_mem_port.wr_req_i[WrTileBuf];
        if (split_on && req.ctx == 0) begin
          if (tb_top.u_dut.u_mem_port.wr_req_ready_o[WrTileBuf]) split_now.req[SplitStore]++;
          else split_now.offer[SplitStore]++;
        end
        if (split_on && req.ctx != 0 && !tb_top.u_dut.u_mem_port.wr_req_ready_o[WrTileBuf]) begin
          split_now.held[SplitStore]++;
        end
        if (req.ctx == 0 && tb_top.u_dut.u_mem_port.wr_req_ready_o[WrTileBuf]) begin
          split_wr_pending[req.addr]++;
          split_queued_now[SplitStore]++;
          split_wr_open++;
        end
      end
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready && tb_top.m_axi_awid == 0 && split_wr_pending.exists(tb_top.m_axi_awaddr)) begin
        split_wr_pending[tb_top.m_axi_awaddr]--;
        if (split_wr_pending[tb_top.m_axi_awaddr] == 0) split_wr_pending.delete(tb_top.m_axi_awaddr);
        if (split_queued_now[SplitStore] != 0) split_queued_now[SplitStore]--;
      end
      if (tb_top.u_dut.u_mem_port.wr_rsp_valid_o[WrTileBuf] && tb_top.u_dut.u_mem_port.wr_rsp_ready_i[WrTileBuf] &&
          tb_top.u_dut.u_mem_port.wr_rsp_o[WrTileBuf].ctx == 0 && split_wr_open != 0) begin
        split_wr_open--;
      end
      if (split_on) begin
        for (int k = 0; k < SplitClientCount; k++) begin
          split_now.queued[k] += split_queued_now[k];
          split_now.flight[k] += (k == SplitStore) ? split_wr_open : split_rd_open[k];
        end
      end

      // TEXTURE
      for (int u = 0; u < NumTexUnits; u++) begin
        int unsigned queued;
        // The offered request is still the head of its context's queue
        queued = tb_top.u_shader.tex_issue_q[u][0].size();
        if (tb_top.tex_req_valid[u] && tb_top.tex_req[u].ctx == 0 && queued != 0) queued--;
        if (split_on) begin
          split_now.stage[SplitShaderQ] += queued;
          if (tb_top.tex_req_valid[u] && !tb_top.tex_req_take[u] && tb_top.tex_req[u].ctx == 0) begin
            split_now.stage[SplitPort]++;
          end
        end
        if (tb_top.tex_req_take[u] && tb_top.tex_req[u].ctx == 0) begin
          if (split_on) split_now.tex_req++;
          split_tex_state[u][tb_top.tex_req[u].tag] = SplitAddr;
          split_tex_count[SplitAddr]++;
        end
        if (split_step_take[u] && split_step_last[u] && split_step_ctx[u] == 0) begin
          split_tex_move(u, split_step_tag[u], SplitAddr, SplitTag);
        end
        if (split_push_take[u] && split_push_ctx[u] == 0) begin
          split_tex_move(u, split_push_tag[u], SplitTag, SplitMiss);
        end
        if (split_data_take[u] && split_data_ctx[u] == 0) begin
          split_tex_move(u, split_data_tag[u], SplitMiss, SplitFilter);
        end
        if (tb_top.tex_rsp_valid[u] && tb_top.tex_rsp_ready[u]) begin
          split_tex_move(u, tb_top.tex_rsp[u].tag, SplitFilter, SplitStageCount);
        end
      end
      if (split_on) begin
        for (int i = SplitAddr; i < SplitStageCount; i++) split_now.stage[i] += split_tex_count[i];
      end
    end
  end

endmodule

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
