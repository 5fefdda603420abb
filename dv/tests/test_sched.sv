// SCHEDULING TESTS
// Every context gets passes of a few empty tiles, with weights. The grant order is read from
// the jobs chr_ctx_sched hands to tile fetch, which takes its tiles in grant order. Stores of
// the two slots can overlap, so the color stores at the memory port only show which tiles were
// written and when each pass's writes were answered.

localparam int unsigned SchedWindow = 64;
localparam addr_t SchedTargetStride = 32'h0000_4000;

typedef struct {
  int unsigned ctx;
  int unsigned pass;
  addr_t       tile_table;
  addr_t       color_base;
  addr_t       color_pitch;
  int unsigned tiles_x;
  int unsigned tiles_y;
} sched_target_t;

sched_target_t   sched_targets[$];
bit              sched_watch;
int unsigned     sched_order_ctx[$];     // context of each granted tile, in grant order
int unsigned     sched_order_target[$];  // its pass, as an index into sched_targets
int unsigned     sched_order_tile[$];    // its tile index in the pass
bit              sched_granted [longint unsigned];
int unsigned     sched_moves;            // jobs sent again for a tile moved to the other slot
int unsigned     sched_stray_grants;     // jobs of no pass of the test
bit              sched_stored [longint unsigned];
longint unsigned sched_first_store [int unsigned];     // per pass, first write burst
longint unsigned sched_last_response [int unsigned];   // per pass, last write response
int              sched_open_writes [NumContexts][$];   // pass of each unanswered burst, or -1
int unsigned     sched_stray;            // write bursts outside every color target

function automatic longint unsigned sched_key(input int unsigned target, input int unsigned tile);
  return 64'(target) * 65536 + 64'(tile);
endfunction

// Grants
always @(posedge clk) begin
  if (rst_n && sched_watch && u_dut.u_ctx_sched.fetch_job_valid_o &&
      u_dut.u_ctx_sched.fetch_job_ready_i) begin
    tile_job_t job;
    int match;
    job = u_dut.u_ctx_sched.fetch_job_o;
    match = -1;
    foreach (sched_targets[t]) begin
      if (match < 0 && sched_targets[t].ctx == int'(job.pass.ctx) &&
          sched_targets[t].tile_table == job.pass.tile_table) begin
        match = t;
      end
    end
    if (match < 0) begin
      sched_stray_grants++;
    end else if (sched_granted.exists(sched_key(match, job.index))) begin
      // A next tile that moves to the other slot is sent again and keeps its first place
      sched_moves++;
    end else begin
      sched_granted[sched_key(match, job.index)] = 1'b1;
      sched_order_ctx.push_back(sched_targets[match].ctx);
      sched_order_target.push_back(match);
      sched_order_tile.push_back(job.index);
    end
  end
end

// Color stores and their responses
always @(posedge clk) begin
  if (rst_n && sched_watch && m_axi_bvalid && m_axi_bready && int'(m_axi_bid) < NumContexts &&
      sched_open_writes[m_axi_bid].size() != 0) begin
    int target;
    target = sched_open_writes[m_axi_bid].pop_front();
    if (target >= 0) sched_last_response[target] = cycle;
  end
  if (rst_n && sched_watch && m_axi_awvalid && m_axi_awready) begin
    int match;
    match = -1;
    foreach (sched_targets[t]) begin
      longint offset;
      longint pitch;
      if (match >= 0 || sched_targets[t].ctx != int'(m_axi_awid)) continue;
      offset = longint'(m_axi_awaddr) - longint'(sched_targets[t].color_base);
      pitch = longint'(sched_targets[t].color_pitch);
      if (offset >= 0 && offset < pitch * 32 * sched_targets[t].tiles_y) begin
        int unsigned tile;
        tile = int'(offset / pitch) / 32 * sched_targets[t].tiles_x + int'(offset % pitch) / 128;
        match = t;
        sched_stored[sched_key(t, tile)] = 1'b1;
        if (!sched_first_store.exists(t)) sched_first_store[t] = cycle;
      end
    end
    if (match < 0) sched_stray++;
    if (int'(m_axi_awid) < NumContexts) sched_open_writes[m_axi_awid].push_back(match);
  end
end

// Checks every window of 64 grants between one round after the point where every context has
// been granted once and the last grant of the first context to run out of tiles.
task automatic sched_check_windows(input int unsigned weights[NumContexts],
                                   input bit active[NumContexts]);
  int first[NumContexts];
  int last[NumContexts];
  int start;
  int stop;
  int windows;
  int total_weight;
  int violations;
  int low[NumContexts];
  int high[NumContexts];
  int overall[NumContexts];
  real share[NumContexts];
  real allowed[NumContexts];

  total_weight = 0;
  for (int c = 0; c < NumContexts; c++) begin
    first[c] = -1;
    last[c] = -1;
    low[c] = SchedWindow;
    high[c] = 0;
    overall[c] = 0;
    if (active[c]) total_weight += int'(weights[c]);
  end
  foreach (sched_order_ctx[k]) begin
    if (first[sched_order_ctx[k]] < 0) first[sched_order_ctx[k]] = k;
    last[sched_order_ctx[k]] = k;
  end
  start = 0;
  stop = sched_order_ctx.size() - 1;
  for (int c = 0; c < NumContexts; c++) begin
    if (!active[c]) continue;
    if (first[c] > start) start = first[c];
    if (last[c] < stop) stop = last[c];
    share[c] = real'(SchedWindow * weights[c]) / real'(total_weight);
    allowed[c] = 0.05 * share[c];
  end

  // Skip one round of grants after the start. A context whose next pass is still being fetched
  // then is not eligible and keeps its credit, which can shift the first round legally.
  start += total_weight;
  windows = stop - start + 1 - int'(SchedWindow) + 1;
  if (windows < 32) begin
    fail($sformatf("only %0d windows of %0d grants while every context had tiles (grants %0d to %0d)",
                   windows, SchedWindow, start, stop));
    return;
  end

  violations = 0;
  for (int k = start; k <= stop; k++) overall[sched_order_ctx[k]]++;
  for (int i = start; i + int'(SchedWindow) - 1 <= stop; i++) begin
    int count[NumContexts];
    bit fits;
    int end_index;
    end_index = i + int'(SchedWindow) - 1;
    for (int c = 0; c < NumContexts; c++) count[c] = 0;
    for (int k = i; k <= end_index; k++) count[sched_order_ctx[k]]++;

    fits = 1'b1;
    for (int c = 0; c < NumContexts; c++) begin
      real deviation;
      if (!active[c]) continue;
      deviation = real'(count[c]) - share[c];
      if (deviation < 0.0) deviation = -deviation;
      if (deviation > allowed[c] + 1.0e-9) fits = 1'b0;
    end
    if (!fits) begin
      violations++;
      if (violations <= 6) begin
        string counts;
        counts = "";
        for (int c = 0; c < NumContexts; c++) begin
          if (active[c]) counts = {counts, $sformatf(" ctx %0d: %0d", c, count[c])};
        end
        $display("[%0t] %s: grants %0d to %0d:%s", $time, test_name, i, end_index, counts);
      end
    end
    for (int c = 0; c < NumContexts; c++) begin
      if (count[c] < low[c]) low[c] = count[c];
      if (count[c] > high[c]) high[c] = count[c];
    end
  end

  for (int c = 0; c < NumContexts; c++) begin
    if (!active[c]) continue;
    note($sformatf("ctx %0d weight %0d: %0.1f%% of %0d grants (share %0.1f%%), %0d to %0d per window of %0d (share %0.1f)",
                   c, weights[c], 100.0 * real'(overall[c]) / real'(stop - start + 1),
                   stop - start + 1, 100.0 * real'(weights[c]) / real'(total_weight), low[c],
                   high[c], SchedWindow, share[c]));
  end
  note($sformatf("%0d windows from grant %0d", windows, start));

  if (violations != 0) begin
    fail($sformatf("%0d of %0d windows miss a context's share by more than 5%%", violations,
                   windows));
  end
endtask

// Passes of 1 to max_tiles empty tiles, at least tiles_wanted[c] tiles per active context.
task automatic sched_run(input int unsigned weights[NumContexts],
                         input int unsigned tiles_wanted[NumContexts],
                         input int unsigned max_tiles, output bit passed);
  pass_t passes[NumContexts][$];
  bit active[NumContexts];
  int unsigned tiles[NumContexts];
  int unsigned total;
  bit ok;

  set_budget(2_500_000);
  u_mem.set_latency(8, 24, 8, 24);
  u_mem.set_backpressure(0, 0, 0, 0, 0);
  sched_targets.delete();
  sched_order_ctx.delete();
  sched_order_target.delete();
  sched_order_tile.delete();
  sched_granted.delete();
  sched_moves = 0;
  sched_stray_grants = 0;
  sched_stored.delete();
  sched_first_store.delete();
  sched_last_response.delete();
  for (int c = 0; c < NumContexts; c++) sched_open_writes[c].delete();
  sched_stray = 0;
  total = 0;

  // Passes, rings and weights
  for (int c = 0; c < NumContexts; c++) begin
    addr_t color_next;
    active[c] = tiles_wanted[c] != 0;
    tiles[c] = 0;
    passes[c].delete();
    if (!active[c]) continue;
    color_next = region(c) + ColorOffset;
    while (tiles[c] < tiles_wanted[c]) begin
      pass_t pass;
      sched_target_t target;
      int unsigned count;
      int unsigned across;
      count = tb_random(1, max_tiles);
      across = (count == 4) ? 2 : count;
      pass = default_pass(c, 32 * (across - 1) + tb_random(1, 32),
                          32 * (count / across - 1) + tb_random(1, 32));
      pass.depth_store = 1'b0;
      pass.color_base = color_next;
      pass.tile_table = region(c) + TileTableOffset + addr_t'(64 * passes[c].size());
      color_next += SchedTargetStride;
      put_empty_tiles(pass, passes[c].size() % 3 != 0);
      target.ctx = c;
      target.pass = passes[c].size();
      target.tile_table = pass.tile_table;
      target.color_base = pass.color_base;
      target.color_pitch = pass.color_pitch;
      target.tiles_x = pass.tiles_x;
      target.tiles_y = pass.tiles_y;
      sched_targets.push_back(target);
      passes[c].push_back(pass);
      tiles[c] += count;
    end
    total += tiles[c];
    setup_context(c, 8);
    write_reg(ctx_reg(c, WEIGHT), weights[c]);
    for (int p = 0; p < passes[c].size(); p++) ring_put(c, p, pass_words(passes[c][p]));
    note($sformatf("ctx %0d weight %0d: %0d passes, %0d tiles", c, weights[c], passes[c].size(),
                   tiles[c]));
  end

  // All doorbells close together
  sched_watch = 1'b1;
  for (int c = 0; c < NumContexts; c++) begin
    if (active[c]) ring_doorbell(c, passes[c].size());
  end
  for (int c = 0; c < NumContexts; c++) begin
    if (active[c]) wait_ring_tail(c, passes[c].size(), test_budget, ok);
  end
  wait_cycles(200);
  sched_watch = 1'b0;

  // Completion, counters and images
  check(sched_order_ctx.size() == total,
        $sformatf("%0d tiles granted, %0d expected", sched_order_ctx.size(), total));
  note($sformatf("%0d jobs sent again to tile fetch for a tile that moved to the other slot",
                 sched_moves));
  check(sched_stray_grants == 0, $sformatf("%0d jobs of no pass sent to tile fetch",
                                           sched_stray_grants));
  check(sched_stored.size() == total,
        $sformatf("%0d tiles stored, %0d expected", sched_stored.size(), total));
  check(sched_stray == 0, $sformatf("%0d write bursts outside the color targets", sched_stray));
  for (int c = 0; c < NumContexts; c++) begin
    int previous;
    int previous_target;
    if (!active[c]) continue;
    render_expect_list('{ctx_reg(c, IRQ_STATUS), ctx_reg(c, FAULT_CAUSE), ctx_reg(c, TILE_COUNT)},
                       '{32'h1, 32'h0, 32'(tiles[c])}, '{32'h3, 32'hF, 32'hFFFF_FFFF});

    // Grants in ring and tile order
    previous = -1;
    foreach (sched_order_ctx[k]) begin
      int position;
      if (sched_order_ctx[k] != c) continue;
      position = int'(sched_order_target[k]) * 65536 + int'(sched_order_tile[k]);
      if (position <= previous) begin
        fail($sformatf("ctx %0d: pass %0d tile %0d granted out of ring or tile order", c,
                       sched_targets[sched_order_target[k]].pass, sched_order_tile[k]));
        break;
      end
      previous = position;
    end

    // No store of a pass before every write of the previous pass was answered
    previous_target = -1;
    foreach (sched_targets[t]) begin
      if (sched_targets[t].ctx != c) continue;
      if (previous_target >= 0 && sched_first_store.exists(t) &&
          sched_last_response.exists(previous_target) &&
          sched_first_store[t] <= sched_last_response[previous_target]) begin
        fail($sformatf("ctx %0d: pass %0d stored from clock %0d, before pass %0d ended at clock %0d",
                       c, sched_targets[t].pass, sched_first_store[t],
                       sched_targets[previous_target].pass, sched_last_response[previous_target]));
        break;
      end
      previous_target = t;
    end

    for (int p = 0; p < passes[c].size(); p++) begin
      bit image_ok;
      check_cleared_pass($sformatf("ctx %0d pass %0d", c, p), passes[c][p], image_ok);
    end
  end

  if (sched_order_ctx.size() == total) sched_check_windows(weights, active);
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic sched_test_names(output string names[$]);
  names = '{
    "sched_fairness",
    "sched_weights_small"
  };
endtask

task automatic run_sched_test(input string name, output bit found, output bit passed);
  int unsigned weights[NumContexts];
  int unsigned wanted[NumContexts];
  found = 1'b1;
  passed = 1'b0;
  for (int c = 0; c < NumContexts; c++) begin
    weights[c] = 1;
    wanted[c] = 0;
  end
  case (name)
    // 4:2:1:1, or 3:1 on the small build, passes of one to four tiles
    "sched_fairness": begin
      if (NumContexts == 4) begin
        weights[0] = 4;
        weights[1] = 2;
        wanted[0] = 64;
        wanted[1] = 33;
        wanted[NumContexts-2] = 18;
        wanted[NumContexts-1] = 18;
      end else begin
        weights[0] = 3;
        wanted[0] = 96;
        wanted[1] = 34;
      end
      sched_run(weights, wanted, 4, passed);
    end
    // 3:1 on two contexts, every pass a single tile
    "sched_weights_small": begin
      weights[0] = 3;
      wanted[0] = 96;
      wanted[1] = 34;
      sched_run(weights, wanted, 1, passed);
    end
    default: found = 1'b0;
  endcase
endtask
