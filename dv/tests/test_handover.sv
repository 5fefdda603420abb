// TILE HAND-OVER
// A tile's stream counts as ready from the clock its slot enters RASTER. From then until its
// first quad reaches chr_order, every clock must carry a quad of some tile.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

localparam int unsigned HandoverSkipTiles = 2;

bit              handover_watch;
slot_state_e     handover_state_q [NumSlots];
bit              handover_offered [NumSlots];  // the slot's tile has offered a quad
int unsigned     handover_tile [NumSlots];
longint unsigned handover_leave;               // clock a slot last left RASTER
longint unsigned handover_enter [int unsigned];
longint unsigned handover_first [int unsigned];
longint unsigned handover_gap [int unsigned];  // clocks without a quad before the first one
longint unsigned handover_late [int unsigned]; // clocks with no slot in RASTER before entry
longint unsigned handover_run;
longint unsigned handover_longest [int unsigned];  // longest run of such clocks
longint unsigned handover_idle_inside;         // clocks without a quad once a tile has begun
// Where the gap clocks stood: a PRIM_END or a triangle offered to the rasterizer, a primitive
// offered to setup only, or neither
longint unsigned handover_at_end;
longint unsigned handover_at_raster;
longint unsigned handover_at_setup;
longint unsigned handover_at_fetch;

task automatic handover_start();
  for (int slot = 0; slot < NumSlots; slot++) begin
    handover_state_q[slot] = SLOT_FREE;
    handover_offered[slot] = 1'b1;
    handover_tile[slot] = 0;
  end
  handover_leave = 0;
  handover_enter.delete();
  handover_first.delete();
  handover_gap.delete();
  handover_late.delete();
  handover_run = 0;
  handover_longest.delete();
  handover_idle_inside = 0;
  handover_at_end = 0;
  handover_at_raster = 0;
  handover_at_setup = 0;
  handover_at_fetch = 0;
  handover_watch = 1'b1;
endtask

// Tile index k of a job, from its position in the pass
function automatic int unsigned handover_job_tile(input tile_job_t job);
  return int'(job.ty) * int'(job.pass.tiles_x) + int'(job.tx);
endfunction

always @(posedge clk) begin
  if (rst_n && handover_watch) begin
    bit any;
    bit waiting;
    bit counted;
    bit busy;
    any = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (u_dut.u_order.quad_valid_i[lane]) begin
        int unsigned slot;
        any = 1'b1;
        slot = u_dut.u_order.quad_i[lane].slot;
        if (!handover_offered[slot]) begin
          handover_offered[slot] = 1'b1;
          handover_first[handover_tile[slot]] = cycle;
        end
      end
    end

    // Slots entering and leaving RASTER
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_state_e state;
      state = u_dut.u_ctx_sched.slot_state_o[slot];
      if (state == SLOT_RASTER && handover_state_q[slot] != SLOT_RASTER) begin
        bit overlap;
        int unsigned tile;
        tile = handover_job_tile(u_dut.u_ctx_sched.slot_job_o[slot]);
        overlap = 1'b0;
        for (int other = 0; other < NumSlots; other++) begin
          if (other != slot && handover_state_q[other] == SLOT_RASTER) overlap = 1'b1;
        end
        handover_tile[slot] = tile;
        handover_offered[slot] = 1'b0;
        handover_enter[tile] = cycle;
        handover_gap[tile] = 0;
        handover_longest[tile] = 0;
        handover_late[tile] = overlap ? 0 : cycle - handover_leave;
      end
      if (state != SLOT_RASTER && handover_state_q[slot] == SLOT_RASTER) handover_leave = cycle;
      handover_state_q[slot] = state;
    end

    // A clock without a quad while a ready tile waits for its first one
    waiting = 1'b0;
    counted = 1'b0;
    busy = 1'b0;
    if (!any) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (handover_state_q[slot] != SLOT_RASTER) continue;
        if (!handover_offered[slot]) begin
          int unsigned tile;
          tile = handover_tile[slot];
          waiting = 1'b1;
          if (tile >= HandoverSkipTiles) counted = 1'b1;
          handover_gap[tile]++;
          if (handover_run + 1 > handover_longest[tile]) handover_longest[tile] = handover_run + 1;
        end else begin
          busy = 1'b1;
        end
      end
    end
    if (busy && !waiting) handover_idle_inside++;
    if (counted) begin
      if (u_dut.u_setup.tri_valid_o && u_dut.u_setup.tri_o.kind == PRIM_END) handover_at_end++;
      else if (u_dut.u_setup.tri_valid_o) handover_at_raster++;
      else if (u_dut.u_tile_fetch.prim_valid_o) handover_at_setup++;
      else handover_at_fetch++;
    end
    handover_run = waiting ? handover_run + 1 : 0;
  end
end

task automatic handover_report(input int unsigned tiles);
  string gaps;
  string lates;
  int unsigned measured;
  int unsigned gap_tiles;
  int unsigned late_tiles;
  longint unsigned gap_total;
  longint unsigned longest;
  gaps = "";
  lates = "";
  measured = 0;
  gap_tiles = 0;
  late_tiles = 0;
  gap_total = 0;
  longest = 0;
  for (int unsigned tile = HandoverSkipTiles; tile < tiles; tile++) begin
    if (!handover_enter.exists(tile) || !handover_first.exists(tile)) begin
      fail($sformatf("tile %0d never entered RASTER or never offered a quad", tile));
      continue;
    end
    measured++;
    gaps = {gaps, $sformatf(" %0d", handover_gap[tile])};
    gap_total += handover_gap[tile];
    if (handover_longest[tile] > longest) longest = handover_longest[tile];
    if (handover_gap[tile] != 0) gap_tiles++;
    if (handover_late[tile] != 0) begin
      late_tiles++;
      if (late_tiles <= 8) lates = {lates, $sformatf(" %0d:%0d", tile, handover_late[tile])};
    end
  end
  note($sformatf("clocks without a quad while the tile waited in RASTER for its first quad, tiles %0d to %0d:%s",
                 HandoverSkipTiles, tiles - 1, gaps));
  note($sformatf("%0d hand-overs measured: %0d gap clocks in %0d of them, longest gap %0d clocks, %0d late (entered RASTER after the previous tile left it)%s; %0d clocks without a quad inside tiles",
                 measured, gap_total, gap_tiles, longest, late_tiles,
                 (late_tiles != 0) ? {", tile:clocks", lates} : "", handover_idle_inside));
  if (gap_total != 0) begin
    note($sformatf("in the gap clocks setup offered a PRIM_END %0d times and a triangle %0d times, tile fetch a primitive only %0d times, neither %0d times",
                   handover_at_end, handover_at_raster, handover_at_setup, handover_at_fetch));
  end
  check(measured == tiles - HandoverSkipTiles, "not every hand-over was measured");
  check(gap_tiles == 0, $sformatf("%0d hand-overs left %0d clocks without a quad while the next tile was in RASTER",
                                  gap_tiles, gap_total));
  check(late_tiles == 0, $sformatf("%0d tiles entered RASTER only after the previous tile had left it",
                                   late_tiles));
endtask

// The upper half of the fill scene, 32 tiles at the full load of the benchmark.
task automatic handover_no_bubble(output bit passed);
  render_setup_t setup;
  setup = render_setup_new();
  fill_scene(setup);
  setup.scenes[0].passes[0].height = FillSize / 2;
  setup.benchmark = 1'b1;
  handover_start();
  render_execute(setup, passed);
  handover_watch = 1'b0;
  handover_report((FillSize / TileSize) * (FillSize / 2 / TileSize));
  passed = (test_failures == 0);
endtask

// TEST LIST
task automatic handover_test_names(output string names[$]);
  names = '{
    "handover_no_bubble"
  };
endtask

task automatic run_handover_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "handover_no_bubble": handover_no_bubble(passed);
    default: found = 1'b0;
  endcase
  handover_watch = 1'b0;
  if (found) passed = passed && (test_failures == 0);
endtask

/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
