// Unit test of chr_hiz against a model of the block bounds and pending writers.
module tb_chr_hiz;
  import chr_pkg::*;
  import chr_tb_pkg::*;

  localparam int NumUpdates = 2 * NumLanes;
  localparam int MaxCount = 16;
  localparam int MaxWriters = 256;  // quads in flight, as the scoreboard allows
  localparam int MinDelay = 4;  // commit to release, clocks
  localparam int Settle = 6;  // clocks from an update to an exact answer
  localparam int DepthTop = 24'hFF_FFFF;

  typedef enum int {
    SL_IDLE,
    SL_RESTORE,
    SL_RASTER,
    SL_DRAIN
  } slot_phase_e;

  typedef struct {
    int slot;
    int block;
    bit raise;
    bit lower;
    longint due;
  } writer_t;

  typedef struct {
    int bmin;
    int bmax;
    int raise;
    int lower;
  } entry_t;

  typedef struct {
    bit valid;
    int slot;
    int block;
    int zmin;
    int zmax;
    cmp_func_e func;
    bit allow;
    int raise;
    int lower;
  } query_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT PORTS
  logic qry_valid;
  slot_t qry_slot;
  block_t qry_block;
  depth_t qry_zmin;
  depth_t qry_zmax;
  cmp_func_e qry_func;
  logic qry_allow;
  logic [4:0] qry_raise;
  logic [4:0] qry_lower;
  logic reject;
  logic [NumUpdates-1:0] upd_valid;
  hiz_upd_t [NumUpdates-1:0] upd;
  logic clr_valid;
  slot_t clr_slot;
  depth_t clr_z;
  logic set_valid;
  hiz_set_t set;
  hiz_bound_t [NumSlots-1:0][NumBlocks-1:0] bounds;

  chr_hiz u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hiz_qry_valid_i(qry_valid),
      .hiz_qry_slot_i (qry_slot),
      .hiz_qry_block_i(qry_block),
      .hiz_qry_zmin_i (qry_zmin),
      .hiz_qry_zmax_i (qry_zmax),
      .hiz_qry_func_i (qry_func),
      .hiz_qry_allow_i(qry_allow),
      .hiz_qry_raise_i(qry_raise),
      .hiz_qry_lower_i(qry_lower),
      .hiz_reject_o   (reject),
      .hiz_upd_valid_i(upd_valid),
      .hiz_upd_i      (upd),
      .hiz_clr_valid_i(clr_valid),
      .hiz_clr_slot_i (clr_slot),
      .hiz_clr_z_i    (clr_z),
      .hiz_set_valid_i(set_valid),
      .hiz_set_i      (set),
      .bounds_o       (bounds)
  );

  // REFERENCE MODEL
  entry_t model[NumSlots][NumBlocks];
  longint last_change[NumSlots][NumBlocks];  // last update, clear or set of the entry
  longint last_load[NumSlots][NumBlocks];  // last clear or set
  writer_t writers[$];
  slot_phase_e slot_phase[NumSlots];
  longint phase_end[NumSlots];
  int restore_next[NumSlots];
  int focus_blocks;

  longint now = 0;
  int errors = 0;
  int checks = 0;
  int queries = 0;
  int rejects = 0;
  int exact_checks = 0;
  int held_by_pending = 0;  // queries the bounds alone would reject
  int held_by_commit = 0;  // ... of those, with a commit to the entry in the clock before
  int releases = 0;
  int last_commit_slot = -1;
  int last_commit_block = -1;
  rng_t rng;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  function automatic int draw(input int low, input int high);
    return int'(rng_range(rng, low, high));
  endfunction

  function automatic bit chance(input int percent);
    return rng_percent(rng, percent);
  endfunction

  function automatic int clamp_depth(input int value);
    if (value < 0) return 0;
    if (value > DepthTop) return DepthTop;
    return value;
  endfunction

  // A depth near the interesting values of an entry
  function automatic int pick_depth(input entry_t e);
    case (draw(0, 9))
      0: return 0;
      1: return DepthTop;
      2: return clamp_depth(e.bmin + draw(0, 2) - 1);
      3: return clamp_depth(e.bmax + draw(0, 2) - 1);
      4: return e.bmin;
      5: return e.bmax;
      6: return draw(e.bmin, e.bmax);
      7: return draw(0, 3) * 24'h40_0000 + draw(0, 3);
      default: return int'(rng_next(rng) & DepthTop);
    endcase
  endfunction

  // Whether every depth the entry can hold when the query's quads are tested fails the
  // function over the whole range, so that a reject is safe. A pending writer that can raise
  // (lower) depth leaves the stored depth unbounded above (below).
  function automatic bit all_fail(input entry_t e, input query_t q);
    int top;
    int bottom;
    top = (e.raise > 0) ? DepthTop : e.bmax;
    bottom = (e.lower > 0) ? 0 : e.bmin;
    case (q.func)
      CMP_NEVER:    return 1'b1;
      CMP_LESS:     return q.zmin >= top;
      CMP_LEQUAL:   return q.zmin > top;
      CMP_GREATER:  return q.zmax <= bottom;
      CMP_GEQUAL:   return q.zmax < bottom;
      CMP_EQUAL:    return (q.zmax < bottom) || (q.zmin > top);
      CMP_NOTEQUAL: return (q.zmin == q.zmax) && (top == bottom) && (q.zmin == top);
      default:      return 1'b0;
    endcase
  endfunction

  // The entry's pending writers that matter to the function
  function automatic bit direction_idle(input entry_t e, input cmp_func_e func);
    case (func)
      CMP_LESS, CMP_LEQUAL:     return e.raise == 0;
      CMP_GREATER, CMP_GEQUAL:  return e.lower == 0;
      CMP_EQUAL:                return (e.raise == 0) && (e.lower == 0);
      default:                  return 1'b1;
    endcase
  endfunction

  function automatic entry_t apply_update(input entry_t e, input hiz_upd_t u);
    entry_t next;
    next = e;
    if (u.written) begin
      if (int'(u.zmin) < next.bmin) next.bmin = int'(u.zmin);
      if (int'(u.zmax) > next.bmax) next.bmax = int'(u.zmax);
    end
    if (u.rel_raise) next.raise--;
    if (u.rel_lower) next.lower--;
    return next;
  endfunction

  // STIMULUS
  query_t q_now;

  task automatic idle_inputs();
    qry_valid = 1'b0;
    qry_slot = '0;
    qry_block = '0;
    qry_zmin = '0;
    qry_zmax = '0;
    qry_func = CMP_ALWAYS;
    qry_allow = 1'b0;
    qry_raise = '0;
    qry_lower = '0;
    upd_valid = '0;
    upd = '0;
    clr_valid = 1'b0;
    clr_slot = '0;
    clr_z = '0;
    set_valid = 1'b0;
    set = '0;
    q_now = '{default: 0, func: CMP_ALWAYS};
  endtask

  task automatic drive_query(input query_t q);
    q_now = q;
    qry_valid = q.valid;
    qry_slot = slot_t'(q.slot);
    qry_block = block_t'(q.block);
    qry_zmin = depth_t'(q.zmin);
    qry_zmax = depth_t'(q.zmax);
    qry_func = q.func;
    qry_allow = q.allow;
    qry_raise = 5'(q.raise);
    qry_lower = 5'(q.lower);
  endtask

  // Releases of writers that are due, at most one per update port
  task automatic drive_releases(input int percent);
    int port;
    port = 0;
    for (int i = 0; i < writers.size() && port < NumUpdates; i++) begin
      if (writers[i].due <= now && chance(percent)) begin
        entry_t e;
        hiz_upd_t u;
        int a;
        int b;
        e = model[writers[i].slot][writers[i].block];
        u = '0;
        u.slot = slot_t'(writers[i].slot);
        u.block = block_t'(writers[i].block);
        u.rel_raise = writers[i].raise;
        u.rel_lower = writers[i].lower;
        // A writer that can only raise leaves every sample above its old depth, and one that
        // can only lower leaves it below.
        if (chance(70)) begin
          u.written = 1'b1;
          a = pick_depth(e);
          b = pick_depth(e);
          if (writers[i].raise && !writers[i].lower) begin
            if (a < e.bmin) a = e.bmin;
            if (b < e.bmin) b = e.bmin;
          end else if (writers[i].lower && !writers[i].raise) begin
            if (a > e.bmax) a = e.bmax;
            if (b > e.bmax) b = e.bmax;
          end
          u.zmin = depth_t'((a < b) ? a : b);
          u.zmax = depth_t'((a < b) ? b : a);
        end
        upd_valid[port] = 1'b1;
        upd[port] = u;
        port++;
        writers.delete(i);
        i--;
      end
    end
    // Quads that test EQUAL write the depth already held, inside the bounds
    if (port < NumUpdates && chance(5)) begin
      int s;
      int bl;
      hiz_upd_t u;
      s = draw(0, NumSlots - 1);
      bl = draw(0, NumBlocks - 1);
      if ((slot_phase[s] == SL_RASTER || slot_phase[s] == SL_DRAIN) &&
          now - last_load[s][bl] >= Settle && !(clr_valid && int'(clr_slot) == s) &&
          !(set_valid && int'(set.slot) == s)) begin
        u = '0;
        u.slot = slot_t'(s);
        u.block = block_t'(bl);
        u.written = 1'b1;
        u.zmin = depth_t'(draw(model[s][bl].bmin, model[s][bl].bmax));
        u.zmax = u.zmin;
        upd_valid[port] = 1'b1;
        upd[port] = u;
      end
    end
  endtask

  function automatic query_t random_query(input int slot);
    query_t q;
    int a;
    int b;
    int kind;
    int count;
    q.valid = 1'b1;
    q.slot = slot;
    q.block = chance(80) ? draw(0, focus_blocks - 1) : draw(0, NumBlocks - 1);
    q.func = cmp_func_e'(draw(0, 7));
    q.allow = chance(90);
    a = pick_depth(model[slot][q.block]);
    b = chance(40) ? a : pick_depth(model[slot][q.block]);
    q.zmin = (a < b) ? a : b;
    q.zmax = (a < b) ? b : a;
    q.raise = 0;
    q.lower = 0;
    count = chance(20) ? 0 : (chance(70) ? draw(1, 3) : draw(1, MaxCount));
    if (writers.size() + count > MaxWriters) count = 0;
    kind = draw(0, 9);
    if (kind < 3) begin
      // no depth write
    end else if (kind < 8) begin
      if (q.func inside {CMP_LESS, CMP_LEQUAL, CMP_NOTEQUAL, CMP_ALWAYS}) q.lower = count;
      if (q.func inside {CMP_GREATER, CMP_GEQUAL, CMP_NOTEQUAL, CMP_ALWAYS}) q.raise = count;
    end else begin
      // shader depth
      q.raise = count;
      q.lower = count;
    end
    return q;
  endfunction

  // CHECK AND MODEL UPDATE OF ONE CLOCK
  // Called once the inputs are driven, before the rising edge.
  task automatic evaluate();
    entry_t prior;
    entry_t later;
    bit safe;
    bit rejected;

    // Answer
    rejected = reject;
    check(!$isunknown(reject), "reject unknown");
    if (q_now.valid) begin
      queries++;
      prior = model[q_now.slot][q_now.block];
      later = prior;
      for (int u = 0; u < NumUpdates; u++) begin
        if (upd_valid[u] && int'(upd[u].slot) == q_now.slot && int'(upd[u].block) == q_now.block)
          later = apply_update(later, upd[u]);
      end
      // An update in the clock of the query may or may not be seen by it
      safe = q_now.allow && (all_fail(prior, q_now) || all_fail(later, q_now));
      if (rejected) rejects++;
      check(!rejected || safe, $sformatf(
            "slot %0d block %0d rejected with bounds %06h..%06h, %0d raising and %0d lowering writers pending: %s %06h..%06h",
            q_now.slot, q_now.block, prior.bmin, prior.bmax, prior.raise, prior.lower,
            q_now.func.name(), q_now.zmin, q_now.zmax));
      if (!all_fail(prior, q_now) && all_fail('{prior.bmin, prior.bmax, 0, 0}, q_now)) begin
        held_by_pending++;
        if (last_commit_slot == q_now.slot && last_commit_block == q_now.block) held_by_commit++;
      end

      // Settled entries give the exact answer in the directions without pending writers
      if (q_now.func inside {CMP_NEVER, CMP_LESS, CMP_LEQUAL, CMP_GREATER, CMP_GEQUAL, CMP_EQUAL} &&
          direction_idle(prior, q_now.func) &&
          now - last_change[q_now.slot][q_now.block] >= Settle &&
          !(last_commit_slot == q_now.slot && last_commit_block == q_now.block)) begin
        exact_checks++;
        check(rejected == (q_now.allow && all_fail(prior, q_now)), $sformatf(
              "slot %0d block %0d answered %0d with bounds %06h..%06h settled: %s %06h..%06h allow %0d",
              q_now.slot, q_now.block, rejected, prior.bmin, prior.bmax, q_now.func.name(),
              q_now.zmin, q_now.zmax, q_now.allow));
      end
    end

    // Commit of the query's counts
    last_commit_slot = -1;
    last_commit_block = -1;
    if (q_now.valid && !rejected) begin
      model[q_now.slot][q_now.block].raise += q_now.raise;
      model[q_now.slot][q_now.block].lower += q_now.lower;
      if (q_now.raise != 0 || q_now.lower != 0) begin
        last_commit_slot = q_now.slot;
        last_commit_block = q_now.block;
      end
      for (int n = 0; n < MaxCount; n++) begin
        writer_t w;
        bit raises;
        bit lowers;
        raises = n < q_now.raise;
        lowers = n < q_now.lower;
        if (raises || lowers) begin
          w.slot = q_now.slot;
          w.block = q_now.block;
          w.raise = raises;
          w.lower = lowers;
          w.due = now + MinDelay + (chance(50) ? draw(0, 4) : draw(0, 60));
          writers.push_back(w);
        end
      end
    end

    // Updates, clears and sets
    for (int u = 0; u < NumUpdates; u++) begin
      if (upd_valid[u]) begin
        model[upd[u].slot][upd[u].block] = apply_update(model[upd[u].slot][upd[u].block], upd[u]);
        last_change[upd[u].slot][upd[u].block] = now;
        if (upd[u].rel_raise || upd[u].rel_lower) releases++;
      end
    end
    if (clr_valid) begin
      for (int bl = 0; bl < NumBlocks; bl++) begin
        model[clr_slot][bl].bmin = int'(clr_z);
        model[clr_slot][bl].bmax = int'(clr_z);
        last_change[clr_slot][bl] = now;
        last_load[clr_slot][bl] = now;
      end
    end
    if (set_valid) begin
      model[set.slot][set.block].bmin = int'(set.zmin);
      model[set.slot][set.block].bmax = int'(set.zmax);
      last_change[set.slot][set.block] = now;
      last_load[set.slot][set.block] = now;
    end
  endtask

  // Bounds of the entries that have settled
  task automatic check_bounds();
    for (int s = 0; s < NumSlots; s++) begin
      for (int bl = 0; bl < NumBlocks; bl++) begin
        if (now - last_change[s][bl] >= Settle) begin
          check(int'(bounds[s][bl].zmin) == model[s][bl].bmin &&
                int'(bounds[s][bl].zmax) == model[s][bl].bmax, $sformatf(
                "slot %0d block %0d bounds %06h..%06h, expected %06h..%06h", s, bl,
                bounds[s][bl].zmin, bounds[s][bl].zmax, model[s][bl].bmin, model[s][bl].bmax));
        end
      end
    end
  endtask

  // One clock: the caller has driven the inputs
  task automatic finish_clock();
    #3;
    evaluate();
    @(posedge clk_i);
    now++;
    @(negedge clk_i);
    idle_inputs();
    check_bounds();
  endtask

  function automatic int slot_writers(input int slot);
    int n;
    n = 0;
    foreach (writers[i]) if (writers[i].slot == slot) n++;
    return n;
  endfunction

  // A slot is prepared again only once its last release has settled, as the store between
  // its tiles takes far longer than that.
  function automatic bit slot_settled(input int slot);
    if (slot_writers(slot) != 0) return 1'b0;
    for (int bl = 0; bl < NumBlocks; bl++) begin
      if (now - last_change[slot][bl] < Settle) return 1'b0;
    end
    return 1'b1;
  endfunction

  // RANDOM TRAFFIC
  // Each slot is cleared or restored, rasterized and drained in turn, as the tile buffer and
  // the rasterizer use it.
  task automatic random_clock(input bit before_load);
    bit set_taken;
    bit clr_taken;
    int raster_slots[$];
    set_taken = 1'b0;
    clr_taken = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      case (slot_phase[s])
        SL_IDLE: begin
          if (!before_load && chance(20)) begin
            if (chance(50) && !clr_taken) begin
              clr_valid = 1'b1;
              clr_slot = slot_t'(s);
              clr_z = depth_t'(chance(30) ? DepthTop : (chance(30) ? 0 : pick_depth(model[s][0])));
              clr_taken = 1'b1;
              slot_phase[s] = SL_RASTER;
              phase_end[s] = now + draw(20, 400);
            end else begin
              slot_phase[s] = SL_RESTORE;
              restore_next[s] = 0;
            end
          end
        end
        SL_RESTORE: begin
          if (!set_taken && chance(70)) begin
            int a;
            int b;
            a = pick_depth(model[s][restore_next[s]]);
            b = pick_depth(model[s][restore_next[s]]);
            set_valid = 1'b1;
            set.slot = slot_t'(s);
            set.block = block_t'(restore_next[s]);
            set.zmin = depth_t'((a < b) ? a : b);
            set.zmax = depth_t'((a < b) ? b : a);
            set_taken = 1'b1;
            restore_next[s]++;
            if (restore_next[s] == NumBlocks) begin
              slot_phase[s] = SL_RASTER;
              phase_end[s] = now + draw(20, 400);
            end
          end
        end
        SL_RASTER: begin
          raster_slots.push_back(s);
          if (!before_load && now >= phase_end[s]) slot_phase[s] = SL_DRAIN;
        end
        default: begin
          if (slot_settled(s)) slot_phase[s] = SL_IDLE;
        end
      endcase
    end
    if (raster_slots.size() > 0 && chance(75)) begin
      drive_query(random_query(raster_slots[draw(0, raster_slots.size() - 1)]));
    end
    drive_releases(40);
  endtask

  // DIRECTED SWEEP
  // A query that commits writers of one direction to a block, then k clocks later a query of
  // a function that only those writers can let pass, with their release before, with or
  // after it.
  task automatic sweep(input int slot, input bit lowering, input int gap, input int release_shift);
    query_t first;
    query_t second;
    int block;
    longint start;
    int low;
    int high;

    // Known bounds, nothing pending
    while (!slot_settled(slot)) begin
      drive_releases(100);
      finish_clock();
    end
    block = draw(0, NumBlocks - 1);
    low = draw(24'h10_0000, 24'h20_0000);
    high = low + draw(0, 24'h10_0000);
    set_valid = 1'b1;
    set.slot = slot_t'(slot);
    set.block = block_t'(block);
    set.zmin = depth_t'(low);
    set.zmax = depth_t'(high);
    finish_clock();
    repeat (Settle) finish_clock();

    // The committing query, which nothing rejects
    first = '{default: 0, func: CMP_ALWAYS};
    first.valid = 1'b1;
    first.slot = slot;
    first.block = block;
    first.func = CMP_ALWAYS;
    first.allow = 1'b1;
    first.zmin = low;
    first.zmax = high;
    if (lowering) first.lower = draw(1, 2);
    else first.raise = draw(1, 2);
    drive_query(first);
    start = now;
    #3;
    evaluate();
    foreach (writers[i]) begin
      if (writers[i].slot == slot && writers[i].block == block) begin
        writers[i].due = start + ((gap + release_shift < MinDelay) ? MinDelay : gap + release_shift);
      end
    end
    @(posedge clk_i);
    now++;
    @(negedge clk_i);
    idle_inputs();
    check_bounds();

    // Other blocks in between
    while (now < start + gap) begin
      if (chance(50)) begin
        query_t other;
        other = random_query(slot);
        other.block = (block + draw(1, NumBlocks - 1)) % NumBlocks;
        other.raise = 0;
        other.lower = 0;
        drive_query(other);
      end
      drive_releases(100);
      finish_clock();
    end

    // The query that the bounds alone would reject
    second = '{default: 0, func: CMP_ALWAYS};
    second.valid = 1'b1;
    second.slot = slot;
    second.block = block;
    second.allow = 1'b1;
    if (lowering) begin
      second.func = cmp_func_e'(chance(50) ? CMP_GREATER : (chance(50) ? CMP_GEQUAL : CMP_EQUAL));
      second.zmax = low - draw(1, 4);
      second.zmin = second.zmax - draw(0, 100);
      if (second.func == CMP_GREATER && chance(50)) second.zmax = low;
    end else begin
      second.func = cmp_func_e'(chance(50) ? CMP_LESS : (chance(50) ? CMP_LEQUAL : CMP_EQUAL));
      second.zmin = high + draw(1, 4);
      second.zmax = second.zmin + draw(0, 100);
      if (second.func == CMP_LESS && chance(50)) second.zmin = high;
    end
    drive_query(second);
    drive_releases(100);
    finish_clock();

    // Drained and settled: the same query is exact again
    while (slot_writers(slot) != 0) begin
      drive_releases(100);
      finish_clock();
    end
    repeat (Settle) finish_clock();
    drive_query(second);
    finish_clock();
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    seed = run_seed();
    rng  = rng_seed(seed, 32'h0417);
    $display("tb_chr_hiz: seed %0d, %0d update ports", seed, NumUpdates);

    idle_inputs();
    for (int s = 0; s < NumSlots; s++) begin
      slot_phase[s] = SL_RASTER;
      phase_end[s] = 0;
      restore_next[s] = 0;
      for (int bl = 0; bl < NumBlocks; bl++) begin
        model[s][bl] = '{bmin: 0, bmax: DepthTop, raise: 0, lower: 0};
        last_change[s][bl] = 0;
        last_load[s][bl] = 0;
      end
    end
    focus_blocks = 2;
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    // Full range after reset: only NEVER and the extreme depths can be rejected
    check_bounds();
    repeat (200) begin
      random_clock(1'b1);
      finish_clock();
    end
    $display("tb_chr_hiz: before any clear, %0d queries, %0d rejected", queries, rejects);

    // Random traffic, few blocks and then all of them
    for (int round = 0; round < 3; round++) begin
      focus_blocks = (round == 0) ? 1 : (round == 1) ? 3 : NumBlocks;
      repeat (20000) begin
        random_clock(1'b0);
        finish_clock();
      end
    end

    // Directed sweep
    for (int s = 0; s < NumSlots; s++) slot_phase[s] = SL_DRAIN;
    for (int gap = 1; gap <= 8; gap++) begin
      for (int shift = -3; shift <= 3; shift++) begin
        for (int dir = 0; dir < 2; dir++) begin
          sweep(draw(0, NumSlots - 1), dir == 0, gap, shift);
        end
      end
    end

    // Drain every writer
    while (writers.size() != 0) begin
      drive_releases(100);
      finish_clock();
    end
    repeat (Settle) finish_clock();
    for (int s = 0; s < NumSlots; s++) begin
      for (int bl = 0; bl < NumBlocks; bl++) begin
        check(model[s][bl].raise == 0 && model[s][bl].lower == 0, "model left with pending writers");
      end
    end

    check(queries > 10000, "too few queries");
    check(rejects > 500, "too few rejects");
    check(held_by_commit > 50, "too few queries held by a commit in the clock before");
    check(exact_checks > 2000, "too few settled queries");
    $display(
        "tb_chr_hiz: %0d queries, %0d rejected, %0d held by pending writers (%0d by the commit of the clock before), %0d settled, %0d releases",
        queries, rejects, held_by_pending, held_by_commit, exact_checks, releases);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_chr_hiz failed");
    $finish;
  end

endmodule
