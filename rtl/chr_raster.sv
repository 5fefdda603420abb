// Rasterizer: walks the blocks of each triangle, asks HiZ and sends covered quads per lane.
module chr_raster
  import chr_pkg::*;
  import chr_raster_pkg::*;
(
    input logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input global_cfg_t gcfg_i,

    // TRIANGLES
    input  logic tri_valid_i,
    output logic tri_ready_o,
    input  tri_t tri_i,

    // QUADS
    output logic  [NumLanes-1:0] quad_valid_o,
    input  logic  [NumLanes-1:0] quad_ready_i,
    output quad_t [NumLanes-1:0] quad_o,
    output logic                 raster_done_o,
    output slot_t                raster_done_slot_o,
    output logic                 raster_done_cut_o,
    output resume_t              raster_done_resume_o,
    output logic                 raster_block_o,
    output slot_t                raster_block_slot_o,
    input  logic                 preempt_valid_i,
    input  slot_t                preempt_slot_i,
    input  logic                 raster_go_i,    // tile fetch feeds raster_slot_i
    input  slot_t                raster_slot_i,

    // HIZ
    output logic                           hiz_qry_valid_o,
    output slot_t                          hiz_qry_slot_o,
    output block_t                         hiz_qry_block_o,
    output depth_t                         hiz_qry_zmin_o,
    output depth_t                         hiz_qry_zmax_o,
    output cmp_func_e                      hiz_qry_func_o,
    output logic                           hiz_qry_allow_o,
    output logic      [QuadCountWidth-1:0] hiz_qry_raise_o,
    output logic      [QuadCountWidth-1:0] hiz_qry_lower_o,
    input  logic                           hiz_reject_i
);

  `include "chr_assert.svh"

  localparam int unsigned IntakeDepth = 2;

  // INTAKE
  logic in_valid;
  logic in_ready;
  tri_t in_tri;
  logic in_is_end;
  logic in_room;

  chr_fifo #(
      .Width($bits(tri_t)),
      .Depth(IntakeDepth)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(tri_valid_i),
      .push_ready_o(tri_ready_o),
      .push_data_i (tri_i),
      .pop_valid_o (in_valid),
      .pop_ready_i (in_ready),
      .pop_data_o  (in_tri),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count_o     (),
      .full_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // TRIANGLE TABLE
  // Entries are taken in order at the intake and freed once the walk has passed the
  // triangle and every lane entry that names it has been sent.
  tri_attr_t [TriEntries-1:0] attr_q;
  logic [TriEntries-1:0] busy_d;
  logic [TriEntries-1:0] busy_q;
  logic [TriEntries-1:0] open_d;  // walk not finished
  logic [TriEntries-1:0] open_q;
  logic [TriEntries-1:0][TriRefWidth-1:0] refs_d;  // lane entries queued
  logic [TriEntries-1:0][TriRefWidth-1:0] refs_q;
  tri_idx_t wptr_d;
  tri_idx_t wptr_q;
  logic alloc;

  // STAGE CONTROL
  logic p1_valid_d;
  logic p1_valid_q;
  logic p2_valid_d;
  logic p2_valid_q;
  logic p3_valid_d;
  logic p3_valid_q;
  logic p3_load;
  logic p1_load;
  logic p2_load;
  logic w_valid_d;
  logic w_valid_q;
  logic w_load;
  logic w_emit;
  logic w_done;
  logic w_drop;  // triangle of a stopped slot, not walked
  logic w_cut;  // stop the walked triangle before its current block
  block_t w_cur_d;  // block the walk visits next
  block_t w_cur_q;
  logic w_has_d;  // current block not yet visited
  logic w_has_q;
  logic [NumBlocks-1:0] w_rem_d;  // blocks after the current one
  logic [NumBlocks-1:0] w_rem_q;
  block_step_t w_step_d;  // coefficient multiples of the current block
  block_step_t w_step_q;
  block_t first_block;
  block_t next_block;
  walk_tri_t walk_next;
  walk_tri_t w_q;
  walk_item_t item;
  logic b1_valid_d;
  logic b1_valid_q;
  logic b2_valid_d;
  logic b2_valid_q;
  logic b3_valid_d;
  logic b3_valid_q;
  logic b1_load;
  logic b2_load;
  logic b3_load;
  logic b3_adv;
  logic b3_free;  // b3 empties this clock, judged without the HiZ answer
  block_cov_t blk;

  // LANES
  logic [QuadsPerBlock-1:0] quad_nonzero;
  logic [NumLanes-1:0] lane_need;
  logic [NumLanes-1:0] lane_want;
  logic [NumLanes-1:0] lane_room_need;  // lane_want before a first-clock rejection
  logic [NumLanes-1:0] lane_push;
  logic [NumLanes-1:0] lane_room;
  lane_entry_t [NumLanes-1:0] lane_push_data;
  tri_idx_t [NumLanes-1:0] lane_head_idx;
  logic [NumLanes-1:0] lane_head_done;
  logic [NumLanes-1:0] lane_passed;  // every entry before the oldest end is sent and taken
  logic [NumLanes-1:0] pushed_d;  // parts of the push-stage block already queued
  logic [NumLanes-1:0] pushed_q;
  logic asked_d;  // HiZ answered for the push-stage block
  logic asked_q;
  logic rejected_d;
  logic rejected_q;
  logic is_block;
  logic is_end;
  logic reject;
  logic all_end;
  logic done_d;
  logic done_q;
  slot_t done_slot_q;
  logic done_cut_q;
  resume_t done_resume_q;
  logic end_slot_push;
  logic end_slot_ready;
  logic end_slot_valid;
  tile_end_t end_push_data;
  tile_end_t end_head;
  lane_count_t [NumLanes-1:0] pushed_total_q;  // entries pushed, per lane
  lane_count_t [NumLanes-1:0] sent_total_q;  // entries whose last quad was loaded
  logic [QuadCountWidth-1:0] quad_count;
  logic [TriEntries-1:0][TriRefWidth-1:0] ref_inc;
  logic [TriEntries-1:0][TriRefWidth-1:0] ref_dec;

  // PREEMPTION STATE
  logic in_push;
  logic [NumSlots-1:0] live;  // triangles of the slot held or still to come
  logic [NumSlots-1:0] streaming_d;  // a triangle of the slot arrived, its PRIM_END not yet
  logic [NumSlots-1:0] streaming_q;
  logic [NumSlots-1:0][2:0] held_d;  // items of the slot from the intake to the walk
  logic [NumSlots-1:0][2:0] held_q;
  logic [NumSlots-1:0] stop_d;
  logic [NumSlots-1:0] stop_q;
  logic [NumSlots-1:0] event_d;  // a triangle of the stopped slot was cut or dropped
  logic [NumSlots-1:0] event_q;
  resume_t [NumSlots-1:0] resume_d;  // first cut or dropped triangle
  resume_t [NumSlots-1:0] resume_q;
  tile_end_t [NumSlots-1:0] final_d;  // set as the PRIM_END leaves the walk
  tile_end_t [NumSlots-1:0] final_q;
  logic block_d;
  logic block_q;
  slot_t block_slot_q;

  // INTAKE TO THE PREPARATION STAGES
  assign in_is_end = (in_tri.kind == PRIM_END);
  assign in_room = in_is_end || !busy_q[wptr_q];
  assign p1_load = in_valid && in_room && (!p1_valid_q || p2_load);
  assign in_ready = p1_load;
  assign alloc = p1_load && !in_is_end;
  assign wptr_d = alloc ? wptr_q + 1'b1 : wptr_q;

  assign p2_load = p1_valid_q && (!p2_valid_q || p3_load);
  assign p3_load = p2_valid_q && (!p3_valid_q || w_load);
  assign p1_valid_d = p1_load || (p1_valid_q && !p2_load);
  assign p2_valid_d = p2_load || (p2_valid_q && !p3_load);
  assign p3_valid_d = p3_load || (p3_valid_q && !w_load);

  chr_raster_prep u_prep (
      .clk_i        (clk_i),
      .hiz_disable_i(gcfg_i.hiz_disable),
      .p1_load_i    (p1_load),
      .tri_i        (in_tri),
      .idx_i        (wptr_q),
      .p2_load_i    (p2_load),
      .p3_load_i    (p3_load),
      .walk_o       (walk_next)
  );

  // BLOCK WALK
  // The current block is held as an index, so the coverage stage reads it from a register
  // and the search for the next block runs one clock ahead.
  function automatic block_t lowest_block(input logic [NumBlocks-1:0] blocks);
    block_t index;
    index = '0;
    for (int k = NumBlocks - 1; k >= 0; k--) begin
      if (blocks[k]) begin
        index = block_t'(k);
      end
    end
    return index;
  endfunction

  assign w_cut = w_valid_q && !w_q.end_mark && w_has_q && stop_q[w_q.slot];

  always_comb begin
    item.slot = w_q.slot;
    item.idx  = w_q.idx;
    item.hiz  = w_q.hiz;
    item.bx   = w_cur_q[1:0];
    item.by   = w_cur_q[3:2];
    if (w_q.end_mark) begin
      item.kind = ITEM_END;
    end else if (w_has_q && !w_cut) begin
      item.kind = ITEM_BLOCK;
    end else begin
      item.kind = ITEM_NULL;
    end
    item.last = w_cut || (w_rem_q == '0);
  end

  assign w_emit = w_valid_q && (!b1_valid_q || b2_load);
  assign w_done = w_emit && item.last;
  assign w_load = p3_valid_q && (!w_valid_q || w_done);
  assign w_valid_d = w_load || (w_valid_q && !w_done);
  assign w_drop = !walk_next.end_mark && stop_q[walk_next.slot];

  /* verilator lint_off UNUSEDSIGNAL */  // only the slopes are read
  function automatic block_step_t block_steps(input walk_tri_t walk, input block_t block);
  /* verilator lint_on UNUSEDSIGNAL */
    block_step_t step;
    for (int e = 0; e < 3; e++) begin
      step.x[e] = coef_times(walk.edges[e].a.m1, walk.edges[e].a.m3, block[1:0]);
      step.y[e] = coef_times(walk.edges[e].b.m1, walk.edges[e].b.m3, block[3:2]);
    end
    step.zx = zcoef_times(walk.zx1, walk.zx3, block[1:0]);
    step.zy = zcoef_times(walk.zy1, walk.zy3, block[3:2]);
    return step;
  endfunction

  // Both candidates are formed before the select, which arrives late.
  assign first_block = lowest_block(walk_next.blocks);
  assign next_block = lowest_block(w_rem_q);

  always_comb begin
    w_cur_d  = w_cur_q;
    w_has_d  = w_has_q;
    w_rem_d  = w_rem_q;
    w_step_d = w_step_q;
    if (w_load) begin
      w_cur_d  = first_block;
      w_has_d  = (walk_next.blocks != '0) && !w_drop;
      w_rem_d  = w_drop ? '0 : (walk_next.blocks & (walk_next.blocks - 1'b1));
      w_step_d = block_steps(walk_next, first_block);
    end else if (w_emit) begin
      w_cur_d  = next_block;
      w_has_d  = (w_rem_q != '0);
      w_rem_d  = w_rem_q & (w_rem_q - 1'b1);
      w_step_d = block_steps(w_q, next_block);
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_q <= walk_next;
    end
    w_step_q <= w_step_d;
  end

  // COVERAGE
  assign b1_load = w_emit;
  assign b2_load = b1_valid_q && (!b2_valid_q || b3_load);
  assign b3_load = b2_valid_q && b3_free;
  assign b1_valid_d = b1_load || (b1_valid_q && !b2_load);
  assign b2_valid_d = b2_load || (b2_valid_q && !b3_load);
  assign b3_valid_d = b3_load || (b3_valid_q && !b3_adv);

  chr_raster_cover u_cover (
      .clk_i    (clk_i),
      .b1_load_i(b1_load),
      .walk_i   (w_q),
      .item_i   (item),
      .step_i   (w_step_q),
      .b2_load_i(b2_load),
      .b3_load_i(b3_load),
      .block_o  (blk)
  );

  // PUSH STAGE
  // The HiZ answer comes back in the same clock, and the block's pending writers are
  // counted in the clock of its query, so every later query sees them.
  always_comb begin
    for (int q = 0; q < QuadsPerBlock; q++) begin
      quad_nonzero[q] = |blk.coverage[q];
    end
    quad_count = QuadCountWidth'($countones(quad_nonzero));

    for (int l = 0; l < NumLanes; l++) begin
      lane_need[l] = 1'b0;
      lane_push_data[l].slot = blk.item.slot;
      lane_push_data[l].idx = blk.item.idx;
      lane_push_data[l].bx = blk.item.bx;
      lane_push_data[l].by = blk.item.by;
      for (int i = 0; i < CandPerLane; i++) begin
        int qx;
        int qy;
        qx = l + NumLanes * (i % ColsPerLane);
        qy = i / ColsPerLane;
        lane_push_data[l].coverage[i] = blk.coverage[4*qy+qx];
        lane_need[l] = lane_need[l] || quad_nonzero[4*qy+qx];
      end
    end
  end

  assign is_block = (blk.item.kind == ITEM_BLOCK);
  assign is_end = (blk.item.kind == ITEM_END);

  // The block is asked once, in its first clock here. Its lane parts then leave
  // independently, so one full lane queue does not starve the other.
  assign reject = is_block && (asked_q ? rejected_q : hiz_reject_i);
  assign lane_want = ((is_block && !reject) ? lane_need : '0) & ~pushed_q;
  assign lane_push = b3_valid_q ? (lane_want & lane_room) : '0;
  assign end_slot_push = b3_valid_q && is_end && end_slot_ready;
  assign b3_adv = b3_valid_q && ((lane_want & ~lane_room) == '0) &&
      (!is_end || end_slot_ready);
  assign pushed_d = b3_adv ? '0 : (pushed_q | lane_push);
  assign asked_d = b3_valid_q && !b3_adv;
  assign rejected_d = reject;

  // The stages behind b3 advance on b3_free, so the HiZ answer does not ripple through
  // their enables. A block rejected in its first clock while a lane queue it would have
  // needed is full leaves one empty clock behind it.
  assign lane_room_need = ((is_block && !(asked_q && rejected_q)) ? lane_need : '0) & ~pushed_q;
  assign b3_free = !b3_valid_q || (((lane_room_need & ~lane_room) == '0) &&
      (!is_end || end_slot_ready));

  assign hiz_qry_valid_o = b3_valid_q && is_block && !asked_q;
  assign hiz_qry_slot_o = blk.item.slot;
  assign hiz_qry_block_o = {blk.item.by, blk.item.bx};
  assign hiz_qry_zmin_o = blk.zmin;
  assign hiz_qry_zmax_o = blk.zmax;
  assign hiz_qry_func_o = blk.item.hiz.func;
  assign hiz_qry_allow_o = blk.item.hiz.allow;
  assign hiz_qry_raise_o = blk.item.hiz.may_raise ? quad_count : '0;
  assign hiz_qry_lower_o = blk.item.hiz.may_lower ? quad_count : '0;

  // LANE QUEUES AND OUTPUTS
  // The tile end takes no lane entry, so no lane loses a clock at a tile boundary. The end
  // records how many entries each lane had been given, and a lane has passed it once that
  // many entries are sent and its output holds none of their quads. An output that holds
  // the next tile's quad delays the end until that quad is taken, which is only late.
  always_comb begin
    all_end = end_slot_valid;
    for (int l = 0; l < NumLanes; l++) begin
      lane_count_t ahead;
      ahead = sent_total_q[l] - end_head.entries[l];
      lane_passed[l] = ((ahead != '0) && !ahead[LaneCountWidth-1]) ||
          ((ahead == '0) && (!quad_valid_o[l] || quad_ready_i[l]));
      all_end = all_end && lane_passed[l];
    end
  end

  always_comb begin
    end_push_data = final_q[blk.item.slot];
    end_push_data.entries = pushed_total_q;
  end

  chr_fifo #(
      .Width($bits(tile_end_t)),
      .Depth(LaneDepth)
  ) u_end_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(end_slot_push),
      .push_ready_o(end_slot_ready),
      .push_data_i (end_push_data),
      .pop_valid_o (end_slot_valid),
      .pop_ready_i (all_end),
      .pop_data_o  (end_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count_o     (),
      .full_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    chr_raster_lane #(
        .Lane(l)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .room_o      (lane_room[l]),
        .push_valid_i(lane_push[l]),
        .push_i      (lane_push_data[l]),
        .head_idx_o  (lane_head_idx[l]),
        .attr_i      (attr_q[lane_head_idx[l]]),
        .head_done_o (lane_head_done[l]),
        .quad_valid_o(quad_valid_o[l]),
        .quad_ready_i(quad_ready_i[l]),
        .quad_o      (quad_o[l])
    );
  end

  // TABLE BOOKKEEPING
  always_comb begin
    busy_d = busy_q;
    open_d = open_q;
    for (int e = 0; e < TriEntries; e++) begin
      ref_inc[e] = '0;
      ref_dec[e] = '0;
      if (is_block && (blk.item.idx == tri_idx_t'(e))) begin
        ref_inc[e] = TriRefWidth'($countones(lane_push));
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_head_done[l] && (lane_head_idx[l] == tri_idx_t'(e))) begin
          ref_dec[e] = ref_dec[e] + 1'b1;
        end
      end
      refs_d[e] = refs_q[e] + ref_inc[e] - ref_dec[e];

      if (b3_adv && !is_end && blk.item.last && (blk.item.idx == tri_idx_t'(e))) begin
        open_d[e] = 1'b0;
      end
      if (busy_q[e] && !open_q[e] && (refs_q[e] == '0)) begin
        busy_d[e] = 1'b0;
      end
      if (alloc && (wptr_q == tri_idx_t'(e))) begin
        busy_d[e] = 1'b1;
        open_d[e] = 1'b1;
        refs_d[e] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      attr_q[wptr_q].slot <= in_tri.slot;
      attr_q[wptr_q].ctx <= in_tri.ctx;
      attr_q[wptr_q].tx <= in_tri.tx;
      attr_q[wptr_q].ty <= in_tri.ty;
      attr_q[wptr_q].prim_id <= in_tri.prim_id;
      attr_q[wptr_q].z <= in_tri.z;
      attr_q[wptr_q].iw <= in_tri.iw;
      attr_q[wptr_q].p1 <= in_tri.p1;
      attr_q[wptr_q].p2 <= in_tri.p2;
      attr_q[wptr_q].iw_exp <= in_tri.iw_exp;
      attr_q[wptr_q].st <= in_tri.st;
    end
  end

  // TILE END
  assign done_d = all_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      open_q <= '0;
      refs_q <= '0;
      wptr_q <= '0;
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
      w_cur_q <= '0;
      w_has_q <= 1'b0;
      w_rem_q <= '0;
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      b3_valid_q <= 1'b0;
      done_q <= 1'b0;
      pushed_q <= '0;
      asked_q <= 1'b0;
      rejected_q <= 1'b0;
      pushed_total_q <= '0;
      sent_total_q <= '0;
    end else begin
      busy_q <= busy_d;
      open_q <= open_d;
      refs_q <= refs_d;
      wptr_q <= wptr_d;
      p1_valid_q <= p1_valid_d;
      p2_valid_q <= p2_valid_d;
      p3_valid_q <= p3_valid_d;
      w_valid_q <= w_valid_d;
      w_cur_q <= w_cur_d;
      w_has_q <= w_has_d;
      w_rem_q <= w_rem_d;
      b1_valid_q <= b1_valid_d;
      b2_valid_q <= b2_valid_d;
      b3_valid_q <= b3_valid_d;
      done_q <= done_d;
      pushed_q <= pushed_d;
      asked_q <= asked_d;
      rejected_q <= rejected_d;
      for (int l = 0; l < NumLanes; l++) begin
        pushed_total_q[l] <= pushed_total_q[l] + lane_count_t'(lane_push[l]);
        sent_total_q[l] <= sent_total_q[l] + lane_count_t'(lane_head_done[l]);
      end
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (all_end) begin
      done_slot_q <= end_head.slot;
      done_cut_q <= end_head.cut;
      done_resume_q <= end_head.resume;
    end
  end

  assign raster_done_o = done_q;
  assign raster_done_slot_o = done_slot_q;
  assign raster_done_cut_o = done_cut_q;
  assign raster_done_resume_o = done_resume_q;

  // ASSERTIONS
  `CHR_ASSERT(tri_kind_legal, tri_valid_i |-> tri_i.kind inside {PRIM_TRI, PRIM_END})
  `CHR_ASSERT(tri_stable, tri_valid_i && !tri_ready_o |=> tri_valid_i && $stable(tri_i))
  `CHR_ASSERT(alloc_free_entry, alloc |-> !busy_q[wptr_q])
  `CHR_ASSERT(end_slot_known, all_end |-> end_slot_valid)
  `CHR_ASSERT(hiz_asked_once, hiz_qry_valid_o |-> !asked_q)
  `CHR_ASSERT(free_implies_advance, b3_valid_q && b3_free |-> b3_adv)
  `CHR_ASSERT(push_once, (lane_push & pushed_q) == '0)
  `CHR_ASSERT(block_pushes_counted, (lane_push != '0) && is_block |-> open_q[blk.item.idx])
  `CHR_ASSERT_KNOWN(tri_valid_known, tri_valid_i)
  `CHR_ASSERT(hiz_reject_known, b3_valid_q && is_block |-> !$isunknown(hiz_reject_i))
  `CHR_ASSERT_KNOWN(done_known, raster_done_o)

  for (genvar l = 0; l < NumLanes; l++) begin : g_end_check
    `CHR_ASSERT(entries_bounded, lane_count_t'(pushed_total_q[l] - sent_total_q[l]) <=
                lane_count_t'(LaneDepth + 1))
  end

  for (genvar e = 0; e < TriEntries; e++) begin : g_table_check
    `CHR_ASSERT(refs_no_underflow, 32'(refs_q[e]) + 32'(ref_inc[e]) >= 32'(ref_dec[e]))
    `CHR_ASSERT(refs_no_overflow, 32'(refs_q[e]) + 32'(ref_inc[e]) < (1 << TriRefWidth))
    `CHR_ASSERT(refs_only_busy, !busy_q[e] |-> (refs_q[e] == '0) && (ref_inc[e] == '0))
  end

  // PREEMPTION
  // A stopped slot lets its blocks already in the coverage stages finish, closes the walked
  // triangle before its current block and walks none of its later triangles. A slot counts
  // as live from its first triangle to its PRIM_END leaving the walk. A pulse also stops the
  // fed slot while none of its triangles has arrived, because they may still be in setup.
  // Pulses for other slots are drops or next-tile moves and are ignored.
  assign in_push = tri_valid_i && tri_ready_o;

  always_comb begin
    streaming_d = streaming_q;
    held_d = held_q;
    stop_d = stop_q;
    event_d = event_q;
    resume_d = resume_q;
    final_d = final_q;

    for (int s = 0; s < NumSlots; s++) begin
      live[s] = streaming_q[s] || (held_q[s] != '0);
      if (in_push && (tri_i.slot == slot_t'(s))) begin
        streaming_d[s] = (tri_i.kind != PRIM_END);
      end
      held_d[s] = held_q[s] + 3'(in_push && (tri_i.slot == slot_t'(s))) -
          3'(w_done && (w_q.slot == slot_t'(s)));
      if (preempt_valid_i && (preempt_slot_i == slot_t'(s)) &&
          (live[s] || (raster_go_i && (raster_slot_i == slot_t'(s))))) begin
        stop_d[s] = 1'b1;
      end
    end

    // The cut comes before any dropped triangle in stream order.
    if (w_emit && w_cut && !event_q[w_q.slot]) begin
      event_d[w_q.slot] = 1'b1;
      resume_d[w_q.slot] = '{rec: w_q.rec, block: w_cur_q, state: w_q.state_idx};
    end
    if (w_load && w_drop && !event_d[walk_next.slot]) begin
      event_d[walk_next.slot] = 1'b1;
      resume_d[walk_next.slot] = '{
          rec: walk_next.rec,
          block: walk_next.first_block,
          state: walk_next.state_idx
      };
    end

    if (w_emit && w_q.end_mark) begin
      final_d[w_q.slot].slot = w_q.slot;
      final_d[w_q.slot].cut = event_q[w_q.slot] || w_q.cut;
      final_d[w_q.slot].resume = event_q[w_q.slot] ? resume_q[w_q.slot] :
          '{rec: w_q.rec, block: '0, state: w_q.state_idx};
      stop_d[w_q.slot] = 1'b0;
      event_d[w_q.slot] = 1'b0;
    end
  end

  assign block_d = b3_adv && is_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q <= '0;
      held_q <= '0;
      stop_q <= '0;
      event_q <= '0;
      block_q <= 1'b0;
    end else begin
      streaming_q <= streaming_d;
      held_q <= held_d;
      stop_q <= stop_d;
      event_q <= event_d;
      block_q <= block_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    resume_q <= resume_d;
    final_q <= final_d;
    if (block_d) begin
      block_slot_q <= blk.item.slot;
    end
  end

  assign raster_block_o = block_q;
  assign raster_block_slot_o = block_slot_q;

  `CHR_ASSERT(cut_closes, w_cut |-> (item.kind == ITEM_NULL) && item.last)

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    `CHR_ASSERT(held_no_overflow, held_q[s] != '1)
    `CHR_ASSERT(stop_only_live_or_fed,
                $rose(stop_q[s]) |-> $past(preempt_valid_i && (preempt_slot_i == s) &&
                                           (live[s] || (raster_go_i && (raster_slot_i == s)))))
  end

endmodule
