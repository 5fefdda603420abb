// Scoreboard lane: allocation fields, late and slot counts, and the list, issue and retirement parts.
module chr_order_lane
  import chr_pkg::*;
#(
    parameter  int unsigned Lane         = 0,
    parameter  int unsigned Depth        = ScoreboardDepth,
    parameter  int unsigned NumPositions = QuadsPerSide * QuadsPerSide,  // per slot
    localparam int unsigned TagBits      = $clog2(Depth)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NumContexts-1:0] ctx_halt_i,

    // ALLOCATION
    output logic                room_o,
    input  logic                alloc_valid_i,
    input  logic  [TagBits-1:0] alloc_tag_i,
    input  quad_t               alloc_quad_i,

    // EARLY PATH
    output logic                early_valid_o,
    input  logic                early_ready_i,
    output tagged_quad_t        early_o,
    input  logic                ezs_valid_i,
    input  tag_t                ezs_tag_i,
    input  logic         [15:0] ezs_cov_i,

    // RETURN
    input  logic        ret_valid_i,
    output logic        ret_ready_o,
    input  shader_ret_t ret_i,

    // RETIREMENT
    output logic          late_valid_o,
    input  logic          late_ready_i,
    output retire_t       late_o,
    input  logic          late_done_valid_i,
    input  slot_t         late_done_slot_i,
    input  logic    [3:0] late_done_qx_i,
    input  logic    [3:0] late_done_qy_i,
    input  logic          commit_valid_i,
    input  slot_t         commit_slot_i,

    // FREED ENTRIES AND SLOT STATUS
    output logic                free_valid_o,
    output logic [ TagBits-1:0] free_tag_o,
    output ctx_t                free_ctx_o,
    output logic [NumSlots-1:0] slot_busy_o
);

  `include "chr_assert.svh"

  localparam int unsigned LaneShift = $clog2(NumLanes);
  localparam int unsigned PosPerLane = NumPositions / NumLanes;
  localparam int unsigned PosBits = (PosPerLane > 1) ? $clog2(PosPerLane) : 1;
  localparam int unsigned LateBits = TagBits + 2;  // late quads stay pending past their entry
  localparam int unsigned EntryBits = TagBits + 1;
  localparam int unsigned NumReadyPush = 3;

  typedef logic [TagBits-1:0] ltag_t;
  typedef logic [PosBits-1:0] pos_t;

  function automatic pos_t pos_of(input logic [3:0] qx, input logic [3:0] qy);
    /* verilator lint_off UNUSEDSIGNAL */  // the top bits are zero with several lanes
    logic [7:0] linear;
    /* verilator lint_on UNUSEDSIGNAL */
    linear = {qy, qx} >> LaneShift;
    return pos_t'(linear);
  endfunction

  // ALLOCATION FIELDS
  slot_t alloc_slot;
  pos_t alloc_pos;
  logic alloc_late;

  // PENDING LATE QUADS PER (SLOT, POSITION)
  logic [NumSlots-1:0][PosPerLane-1:0][LateBits-1:0] late_count_d;
  logic [NumSlots-1:0][PosPerLane-1:0][LateBits-1:0] late_count_q;
  // A nonzero flag per counter, so that an allocation reads one bit of its position and
  // not a whole count. This keeps the allocation off the counters' critical path.
  logic [NumSlots-1:0][PosPerLane-1:0] late_pending_d;
  logic [NumSlots-1:0][PosPerLane-1:0] late_pending_q;

  // SLOT COUNTS
  logic [NumSlots-1:0][EntryBits-1:0] entries_d;
  logic [NumSlots-1:0][EntryBits-1:0] entries_q;
  logic [NumSlots-1:0][LateBits-1:0] late_total_d;
  logic [NumSlots-1:0][LateBits-1:0] late_total_q;
  logic [NumSlots-1:0][LateBits-1:0] uncommitted_d;
  logic [NumSlots-1:0][LateBits-1:0] uncommitted_q;

  // REGISTERED EVENTS
  logic ready_d;
  logic ready_q;
  logic ret_event_d;
  logic ret_event_q;
  ltag_t ret_tag_d;
  ltag_t ret_tag_q;
  logic ezs_event_d;
  logic ezs_event_q;
  ltag_t ezs_tag_d;
  ltag_t ezs_tag_q;
  logic [Depth-1:0] ret_sel_q;  // the tags, one-hot
  logic [Depth-1:0] ezs_sel_q;
  logic ezs_noop_d;
  logic ezs_noop_q;
  logic ret_accept;

  // LISTS TO ISSUE
  logic [NumReadyPush-1:0] ready_push;  // successor, return, no-op
  logic [NumReadyPush-1:0][TagBits-1:0] ready_push_tag;
  slot_t [Depth-1:0] entry_slot;
  logic [Depth-1:0][PosBits-1:0] entry_pos;
  logic [Depth-1:0][TagBits-1:0] entry_next;
  logic [Depth-1:0] entry_next_valid;
  logic [Depth-1:0] entry_noop;

  // POP
  logic retire_room;
  logic issue_valid;
  logic pop;
  ltag_t pop_tag;
  logic [Depth-1:0] pop_sel;
  slot_t pop_slot;
  pos_t pop_pos;
  logic pop_noop;
  logic [15:0] pop_cov;
  logic pop_next_valid;
  ltag_t pop_next;
  logic [Depth-1:0] pop_next_sel;

  // FREED ENTRY
  slot_t free_slot;

  // EARLY QUEUE
  logic early_push_ready;
  tagged_quad_t early_push;
  /* verilator lint_off UNUSEDSIGNAL */  // status outputs of the queue
  logic [1:0] early_count;
  logic early_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENT DECODE
  pos_t done_pos;

  assign alloc_slot = alloc_quad_i.slot;
  assign alloc_pos = pos_of(alloc_quad_i.qx, alloc_quad_i.qy);
  assign alloc_late = quad_is_late_by_state(
      alloc_quad_i.st
  ) || late_pending_q[alloc_slot][alloc_pos];

  assign done_pos = pos_of(late_done_qx_i, late_done_qy_i);

  // INPUT EVENTS
  assign ret_accept = ret_valid_i && ret_ready_o;
  assign ready_d = 1'b1;
  assign ret_ready_o = ready_q;
  assign ret_event_d = ret_accept;
  assign ret_tag_d = ltag_t'(ret_i.tag);
  assign ezs_event_d = ezs_valid_i;
  assign ezs_tag_d = ltag_t'(ezs_tag_i);
  assign ezs_noop_d = (ezs_cov_i == '0);

  // LISTS
  chr_order_list #(
      .Depth       (Depth),
      .NumPositions(NumPositions)
  ) u_list (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_tag_i     (alloc_tag_i),
      .alloc_slot_i    (alloc_slot),
      .alloc_pos_i     (alloc_pos),
      .alloc_late_i    (alloc_late),
      .issue_valid_i   (issue_valid),
      .pop_i           (pop),
      .pop_tag_i       (pop_tag),
      .pop_sel_i       (pop_sel),
      .pop_slot_i      (pop_slot),
      .pop_pos_i       (pop_pos),
      .pop_next_valid_i(pop_next_valid),
      .pop_next_i      (pop_next),
      .pop_next_sel_i  (pop_next_sel),
      .ret_event_i     (ret_event_q),
      .ret_tag_i       (ret_tag_q),
      .ret_sel_i       (ret_sel_q),
      .ezs_event_i     (ezs_event_q),
      .ezs_tag_i       (ezs_tag_q),
      .ezs_sel_i       (ezs_sel_q),
      .ezs_noop_i      (ezs_noop_q),
      .free_valid_i    (free_valid_o),
      .free_tag_i      (free_tag_o),
      .ready_push_o    (ready_push),
      .ready_push_tag_o(ready_push_tag),
      .entry_slot_o    (entry_slot),
      .entry_pos_o     (entry_pos),
      .next_o          (entry_next),
      .next_valid_o    (entry_next_valid),
      .noop_o          (entry_noop)
  );

  // RETIREMENT ISSUE
  chr_order_issue #(
      .Depth       (Depth),
      .NumPositions(NumPositions)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_tag_i     (alloc_tag_i),
      .alloc_slot_i    (alloc_slot),
      .alloc_pos_i     (alloc_pos),
      .cov_valid_i     (ezs_valid_i),
      .cov_tag_i       (ezs_tag_d),
      .cov_i           (ezs_cov_i),
      .ready_push_i    (ready_push),
      .ready_push_tag_i(ready_push_tag),
      .entry_slot_i    (entry_slot),
      .entry_pos_i     (entry_pos),
      .next_i          (entry_next),
      .next_valid_i    (entry_next_valid),
      .noop_i          (entry_noop),
      .room_i          (retire_room),
      .issue_valid_o   (issue_valid),
      .pop_o           (pop),
      .pop_tag_o       (pop_tag),
      .pop_sel_o       (pop_sel),
      .pop_slot_o      (pop_slot),
      .pop_pos_o       (pop_pos),
      .pop_noop_o      (pop_noop),
      .pop_cov_o       (pop_cov),
      .pop_next_valid_o(pop_next_valid),
      .pop_next_o      (pop_next),
      .pop_next_sel_o  (pop_next_sel)
  );

  // RETIREMENT
  chr_order_retire #(
      .Depth(Depth)
  ) u_retire (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_halt_i   (ctx_halt_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_tag_i  (alloc_tag_i),
      .alloc_quad_i (alloc_quad_i),
      .alloc_late_i (alloc_late),
      .ret_valid_i  (ret_accept),
      .ret_tag_i    (ret_tag_d),
      .ret_i        (ret_i),
      .room_o       (retire_room),
      .pop_i        (pop),
      .pop_tag_i    (pop_tag),
      .pop_noop_i   (pop_noop),
      .pop_cov_i    (pop_cov),
      .late_valid_o (late_valid_o),
      .late_ready_i (late_ready_i),
      .late_o       (late_o),
      .free_valid_o (free_valid_o),
      .free_tag_o   (free_tag_o),
      .free_ctx_o   (free_ctx_o),
      .free_slot_o  (free_slot)
  );

  // PENDING LATE QUADS AND SLOT COUNTS
  // Every counter takes its own increment and decrement, so an allocation
  // and a release of one counter in a clock do not chain two adders.
  function automatic logic [LateBits-1:0] step_count(input logic [LateBits-1:0] count,
                                                     input logic up, input logic down);
    if (up && !down) begin
      return count + 1'b1;
    end else if (down && !up) begin
      return count - 1'b1;
    end
    return count;
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned p = 0; p < PosPerLane; p++) begin
        late_count_d[s][p] = step_count(
          late_count_q[s][p],
          alloc_valid_i && alloc_late && (32'(alloc_slot) == s) && (32'(alloc_pos) == p),
          late_done_valid_i && (32'(late_done_slot_i) == s) && (32'(done_pos) == p)
        );
        late_pending_d[s][p] = (late_count_d[s][p] != '0);
      end
      late_total_d[s] = step_count(
        late_total_q[s],
        alloc_valid_i && alloc_late && (32'(alloc_slot) == s),
        late_done_valid_i && (32'(late_done_slot_i) == s)
      );
      entries_d[s] = EntryBits'(step_count(
        LateBits'(entries_q[s]),
        alloc_valid_i && (32'(alloc_slot) == s),
        free_valid_o && (32'(free_slot) == s)
      ));
      uncommitted_d[s] = step_count(
        uncommitted_q[s],
        free_valid_o && (32'(free_slot) == s),
        commit_valid_i && (32'(commit_slot_i) == s)
      );
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_busy
    assign slot_busy_o[s] = (entries_q[s] != '0) || (late_total_q[s] != '0) ||
        (uncommitted_q[s] != '0);
  end

  // EARLY QUEUE
  assign early_push.tag = tag_t'(alloc_tag_i);
  assign early_push.late = alloc_late;
  assign early_push.q = alloc_quad_i;
  assign room_o = early_push_ready;

  chr_fifo #(
      .Width($bits(tagged_quad_t)),
      .Depth(2)
  ) u_early (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc_valid_i),
      .push_ready_o(early_push_ready),
      .push_data_i (early_push),
      .pop_valid_o (early_valid_o),
      .pop_ready_i (early_ready_i),
      .pop_data_o  (early_o),
      .count_o     (early_count),
      .full_o      (early_full)
  );

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_count_q <= '0;
      late_pending_q <= '0;
      entries_q <= '0;
      late_total_q <= '0;
      uncommitted_q <= '0;
      ready_q <= 1'b0;
      ret_event_q <= 1'b0;
      ezs_event_q <= 1'b0;
    end else begin
      late_count_q <= late_count_d;
      late_pending_q <= late_pending_d;
      entries_q <= entries_d;
      late_total_q <= late_total_d;
      uncommitted_q <= uncommitted_d;
      ready_q <= ready_d;
      ret_event_q <= ret_event_d;
      ezs_event_q <= ezs_event_d;
    end
  end

  // Tags are qualified by the flags above and not reset
  always_ff @(posedge clk_i) begin
    ret_tag_q <= ret_tag_d;
    ezs_tag_q <= ezs_tag_d;
    ret_sel_q <= Depth'(1) << ret_tag_d;
    ezs_sel_q <= Depth'(1) << ezs_tag_d;
    ezs_noop_q <= ezs_noop_d;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Each flag follows its counter
  logic [NumSlots-1:0][PosPerLane-1:0] late_count_nonzero;

  for (genvar s = 0; s < NumSlots; s++) begin : g_nonzero_slot
    for (genvar p = 0; p < PosPerLane; p++) begin : g_nonzero_pos
      assign late_count_nonzero[s][p] = (late_count_q[s][p] != '0);
    end
  end

  `CHR_ASSERT(late_pending_flag, late_pending_q == late_count_nonzero)

  // Retirement order. Each allocation takes the next sequence number of its
  // position, and each freed entry, in the order of the retirement queue, must
  // carry the oldest number not yet retired there.
  localparam int unsigned SeqBits = 16;  // above the quads one position can hold

  logic [NumSlots-1:0][PosPerLane-1:0][SeqBits-1:0] submit_seq_q;
  logic [NumSlots-1:0][PosPerLane-1:0][SeqBits-1:0] retire_seq_q;
  logic [Depth-1:0][SeqBits-1:0] tag_seq_q;
  slot_t [Depth-1:0] tag_slot_q;
  pos_t [Depth-1:0] tag_pos_q;
  logic [SeqBits-1:0] free_seq;
  logic [SeqBits-1:0] free_oldest;
  logic [SeqBits-1:0] free_submitted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NumSlots; s++) begin
        for (int unsigned p = 0; p < PosPerLane; p++) begin
          submit_seq_q[s][p] <= '0;
          retire_seq_q[s][p] <= '0;
        end
      end
    end else begin
      if (alloc_valid_i) begin
        submit_seq_q[alloc_slot][alloc_pos] <= submit_seq_q[alloc_slot][alloc_pos] + 1'b1;
      end
      if (free_valid_o) begin
        retire_seq_q[tag_slot_q[free_tag_o]][tag_pos_q[free_tag_o]] <= free_oldest + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      tag_seq_q[alloc_tag_i] <= submit_seq_q[alloc_slot][alloc_pos];
      tag_slot_q[alloc_tag_i] <= alloc_slot;
      tag_pos_q[alloc_tag_i] <= alloc_pos;
    end
  end

  assign free_seq = tag_seq_q[free_tag_o];
  assign free_oldest = retire_seq_q[tag_slot_q[free_tag_o]][tag_pos_q[free_tag_o]];
  assign free_submitted = submit_seq_q[tag_slot_q[free_tag_o]][tag_pos_q[free_tag_o]];

  `CHR_ASSERT(retire_oldest_of_position, free_valid_o |-> (free_seq == free_oldest))
  `CHR_ASSERT(retire_has_unretired, free_valid_o |-> (free_oldest != free_submitted))
  `CHR_ASSERT(retire_in_place, free_valid_o |-> (free_slot == tag_slot_q[free_tag_o]))
`endif

  // Allocation
  `CHR_ASSERT(alloc_has_room, alloc_valid_i |-> early_push_ready)
  `CHR_ASSERT(alloc_on_own_lane, alloc_valid_i |-> (32'(alloc_quad_i.qx) % NumLanes == Lane))
  `CHR_ASSERT(alloc_position_in_range,
              alloc_valid_i |-> (32'({alloc_quad_i.qy, alloc_quad_i.qx}) < NumPositions))
  `CHR_ASSERT(late_count_no_overflow,
              alloc_valid_i && alloc_late |-> (late_count_q[alloc_slot][alloc_pos] != '1))
  `CHR_ASSERT(late_by_state, alloc_valid_i && quad_is_late_by_state(alloc_quad_i.st) |-> alloc_late)
  `CHR_ASSERT(late_while_pending,
              alloc_valid_i && (late_count_q[alloc_slot][alloc_pos] != '0) |-> alloc_late)
  `CHR_ASSERT(entries_no_overflow, alloc_valid_i |-> (32'(entries_q[alloc_slot]) < Depth))
  `CHR_ASSERT(early_late_by_state,
              early_valid_o && quad_is_late_by_state(early_o.q.st) |-> early_o.late)

  // Early test and return
  `CHR_ASSERT(ezs_tag_in_range, ezs_valid_i |-> (32'(ezs_tag_i) < Depth))
  `CHR_ASSERT(ret_tag_in_range, ret_accept |-> (32'(ret_i.tag) < Depth))

  // Retirement
  `CHR_ASSERT(entries_no_underflow, free_valid_o |-> (entries_q[free_slot] != '0))
  `CHR_ASSERT(uncommitted_no_overflow, free_valid_o |-> (uncommitted_q[free_slot] != '1))

  // Late completion and commit
  `CHR_ASSERT(late_done_on_own_lane, late_done_valid_i |-> (32'(late_done_qx_i) % NumLanes == Lane))
  `CHR_ASSERT(late_count_no_underflow,
              late_done_valid_i |-> (late_count_q[late_done_slot_i][done_pos] != '0))
  `CHR_ASSERT(late_total_no_underflow, late_done_valid_i |-> (late_total_q[late_done_slot_i] != '0))
  `CHR_ASSERT(commit_no_underflow, commit_valid_i |-> (uncommitted_q[commit_slot_i] != '0))

  `CHR_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i)
  `CHR_ASSERT_KNOWN(ret_valid_known, ret_valid_i)
  `CHR_ASSERT_KNOWN(ezs_valid_known, ezs_valid_i)
  `CHR_ASSERT_KNOWN(late_done_known, late_done_valid_i)
  `CHR_ASSERT_KNOWN(commit_known, commit_valid_i)
  `CHR_ASSERT(ret_payload_stable, ret_valid_i && !ret_ready_o |=> $stable(ret_i))
  `CHR_COVER(cover_late_by_position, alloc_valid_i && !quad_is_late_by_state(alloc_quad_i.st
             ) && alloc_late)

endmodule
