// TILE HAND-OVER
// The fill scene with fixed shader and memory latencies. A tile's stream counts as ready from
// the clock its slot enters RASTER (slot_state_o of chr_ctx_sched). From then until the tile's
// first quad is offered to chr_order (quad_valid_i on any lane), every clock must carry a quad
// of some tile. A tile whose slot enters RASTER only after the previous tile has left it is a
// late hand-over, and both count as failures after the first two tiles.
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
    busy = 1'b0;
    if (!any) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (handover_state_q[slot] != SLOT_RASTER) continue;
        if (!handover_offered[slot]) begin
          int unsigned tile;
          tile = handover_tile[slot];
          waiting = 1'b1;
          handover_gap[tile]++;
          if (handover_run + 1 > handover_longest[tile]) handover_longest[tile] = handover_run + 1;
        end else begin
          busy = 1'b1;
        end
      end
    end
    if (busy && !waiting) handover_idle_inside++;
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
  check(measured == tiles - HandoverSkipTiles, "not every hand-over was measured");
  check(gap_tiles == 0, $sformatf("%0d hand-overs left %0d clocks without a quad while the next tile was in RASTER",
                                  gap_tiles, gap_total));
  check(late_tiles == 0, $sformatf("%0d tiles entered RASTER only after the previous tile had left it",
                                   late_tiles));
endtask

task automatic handover_no_bubble(output bit passed);
  render_setup_t setup;
  setup = render_setup_new();
  fill_scene(setup);
  setup.benchmark = 1'b1;
  handover_start();
  render_execute(setup, passed);
  handover_watch = 1'b0;
  handover_report((FillSize / TileSize) * (FillSize / TileSize));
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
