// SCHEDULING TESTS
// Every context gets passes of a few empty tiles, with weights, and the grant order is read from
// the color stores at the memory port. A tile's first write burst names its context (the ID)
// and the tile (the address), and tiles are stored in grant order per slot.

localparam int unsigned SchedWindow = 64;
localparam addr_t SchedTargetStride = 32'h0000_4000;

typedef struct {
  int unsigned ctx;
  int unsigned pass;
  addr_t       color_base;
  addr_t       color_pitch;
  int unsigned tiles_x;
  int unsigned tiles_y;
} sched_target_t;

sched_target_t   sched_targets[$];
bit              sched_watch;
int unsigned     sched_order_ctx[$];     // context of each stored tile, in store order
int unsigned     sched_order_target[$];  // its pass, as an index into sched_targets
int unsigned     sched_order_tile[$];    // its tile index in the pass
bit              sched_seen [longint unsigned];
int unsigned     sched_stray;            // write bursts outside every color target

always @(posedge clk) begin
  if (rst_n && sched_watch && m_axi_awvalid && m_axi_awready) begin
    bit matched;
    matched = 1'b0;
    foreach (sched_targets[t]) begin
      longint offset;
      longint pitch;
      if (matched || sched_targets[t].ctx != int'(m_axi_awid)) continue;
      offset = longint'(m_axi_awaddr) - longint'(sched_targets[t].color_base);
      pitch = longint'(sched_targets[t].color_pitch);
      if (offset >= 0 && offset < pitch * 32 * sched_targets[t].tiles_y) begin
        int unsigned tile;
        longint unsigned key;
        tile = int'(offset / pitch) / 32 * sched_targets[t].tiles_x + int'(offset % pitch) / 128;
        key = 64'(t) * 65536 + 64'(tile);
        matched = 1'b1;
        if (!sched_seen.exists(key)) begin
          sched_seen[key] = 1'b1;
          sched_order_ctx.push_back(sched_targets[t].ctx);
          sched_order_target.push_back(t);
          sched_order_tile.push_back(tile);
        end
      end
    end
    if (!matched) sched_stray++;
  end
end

// Whether the stored tiles at k and k+1 may have been granted the other way round: tile k+1
// is the first of a pass, held in PREPARE until its context's previous pass ended, and
// tile k-1 is that previous pass's last tile, still being stored when k+1 was granted.
function automatic bit sched_may_swap(input int k);
  int unsigned held;
  if (k < 1 || k + 1 >= sched_order_ctx.size()) return 1'b0;
  held = sched_order_target[k+1];
  return sched_order_ctx[k] != sched_order_ctx[k+1] && sched_order_tile[k+1] == 0 &&
         sched_order_ctx[k-1] == sched_order_ctx[k+1] && sched_order_target[k-1] + 1 == held;
endfunction

// Checks every window of 64 grants between the point where every context has been granted
// once and the last grant of the first context to run out of tiles.
task automatic sched_check_windows(input int unsigned weights[NumContexts],
                                   input bit active[NumContexts]);
  int first[NumContexts];
  int last[NumContexts];
  int start;
  int stop;
  int windows;
  int total_weight;
  int violations;
  int swaps;
  int swapped_windows;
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
  windows = stop - start + 1 - int'(SchedWindow) + 1;
  if (windows < 32) begin
    fail($sformatf("only %0d windows of %0d grants while every context had tiles (grants %0d to %0d)",
                   windows, SchedWindow, start, stop));
    return;
  end

  violations = 0;
  swaps = 0;
  swapped_windows = 0;
  for (int k = start; k <= stop; k++) begin
    overall[sched_order_ctx[k]]++;
    if (sched_may_swap(k)) swaps++;
  end
  for (int i = start; i + int'(SchedWindow) - 1 <= stop; i++) begin
    int count[NumContexts];
    bit fits;
    int best[NumContexts];
    int end_index;
    end_index = i + int'(SchedWindow) - 1;
    for (int c = 0; c < NumContexts; c++) count[c] = 0;
    for (int k = i; k <= end_index; k++) count[sched_order_ctx[k]]++;

    // A tile held in PREPARE may stand on either side of a window edge.
    fits = 1'b0;
    for (int variant = 0; variant < 4 && !fits; variant++) begin
      int trial[NumContexts];
      bit ok;
      trial = count;
      if (variant[0]) begin
        if (!sched_may_swap(i - 1)) continue;
        trial[sched_order_ctx[i-1]]++;
        trial[sched_order_ctx[i]]--;
      end
      if (variant[1]) begin
        if (!sched_may_swap(end_index)) continue;
        trial[sched_order_ctx[end_index+1]]++;
        trial[sched_order_ctx[end_index]]--;
      end
      ok = 1'b1;
      for (int c = 0; c < NumContexts; c++) begin
        real deviation;
        if (!active[c]) continue;
        deviation = real'(trial[c]) - share[c];
        if (deviation < 0.0) deviation = -deviation;
        if (deviation > allowed[c] + 1.0e-9) ok = 1'b0;
      end
      if (ok) begin
        fits = 1'b1;
        best = trial;
        if (variant != 0) swapped_windows++;
      end
    end
    if (!fits) begin
      best = count;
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
      if (best[c] < low[c]) low[c] = best[c];
      if (best[c] > high[c]) high[c] = best[c];
    end
  end

  for (int c = 0; c < NumContexts; c++) begin
    if (!active[c]) continue;
    note($sformatf("ctx %0d weight %0d: %0.1f%% of %0d grants (share %0.1f%%), %0d to %0d per window of %0d (share %0.1f)",
                   c, weights[c], 100.0 * real'(overall[c]) / real'(stop - start + 1),
                   stop - start + 1, 100.0 * real'(weights[c]) / real'(total_weight), low[c],
                   high[c], SchedWindow, share[c]));
  end
  note($sformatf("%0d windows from grant %0d, %0d tiles held in PREPARE may have been overtaken, %0d windows fit only with one of them moved",
                 windows, start, swaps, swapped_windows));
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
  sched_seen.delete();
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
        $sformatf("%0d tiles stored, %0d expected", sched_order_ctx.size(), total));
  check(sched_stray == 0, $sformatf("%0d write bursts outside the color targets", sched_stray));
  for (int c = 0; c < NumContexts; c++) begin
    int previous;
    if (!active[c]) continue;
    render_expect_list('{ctx_reg(c, IRQ_STATUS), ctx_reg(c, FAULT_CAUSE), ctx_reg(c, TILE_COUNT)},
                       '{32'h1, 32'h0, 32'(tiles[c])}, '{32'h3, 32'hF, 32'hFFFF_FFFF});
    previous = -1;
    foreach (sched_order_ctx[k]) begin
      int position;
      if (sched_order_ctx[k] != c) continue;
      position = int'(sched_order_target[k]) * 65536 + int'(sched_order_tile[k]);
      if (position <= previous) begin
        fail($sformatf("ctx %0d: pass %0d tile %0d stored out of ring or tile order", c,
                       sched_targets[sched_order_target[k]].pass, sched_order_tile[k]));
        break;
      end
      previous = position;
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
        wanted[0] = 104;
        wanted[1] = 54;
        wanted[NumContexts-2] = 29;
        wanted[NumContexts-1] = 29;
      end else begin
        weights[0] = 3;
        wanted[0] = 154;
        wanted[1] = 54;
      end
      sched_run(weights, wanted, 4, passed);
    end
    // 3:1 on two contexts, every pass a single tile
    "sched_weights_small": begin
      weights[0] = 3;
      wanted[0] = 154;
      wanted[1] = 54;
      sched_run(weights, wanted, 1, passed);
    end
    default: found = 1'b0;
  endcase
endtask
