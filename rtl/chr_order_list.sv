// Scoreboard lane lists: per-position order, per-entry flags and the tags that become ready.
module chr_order_list
  import chr_pkg::*;
#(
    parameter  int unsigned Depth        = ScoreboardDepth,
    parameter  int unsigned NumPositions = QuadsPerSide * QuadsPerSide,                // per slot
    localparam int unsigned TagBits      = $clog2(Depth),
    localparam int unsigned PosPerLane   = NumPositions / NumLanes,
    localparam int unsigned PosBits      = (PosPerLane > 1) ? $clog2(PosPerLane) : 1,
    localparam int unsigned NumReadyPush = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // ALLOCATION
    input logic                alloc_valid_i,
    input logic  [TagBits-1:0] alloc_tag_i,
    input slot_t               alloc_slot_i,
    input logic  [PosBits-1:0] alloc_pos_i,
    input logic                alloc_late_i,

    // RETIREMENT ISSUE
    input logic                issue_valid_i,     // an issue queue head waits
    input logic                pop_i,
    input logic  [TagBits-1:0] pop_tag_i,
    input logic  [  Depth-1:0] pop_sel_i,         // pop tag, one-hot
    input slot_t               pop_slot_i,
    input logic  [PosBits-1:0] pop_pos_i,
    input logic                pop_next_valid_i,
    input logic  [TagBits-1:0] pop_next_i,
    input logic  [  Depth-1:0] pop_next_sel_i,    // successor, one-hot

    // REGISTERED EVENTS
    input logic               ret_event_i,
    input logic [TagBits-1:0] ret_tag_i,
    input logic [  Depth-1:0] ret_sel_i,     // return tag, one-hot
    input logic               ezs_event_i,
    input logic [TagBits-1:0] ezs_tag_i,
    input logic [  Depth-1:0] ezs_sel_i,     // early test tag, one-hot
    input logic               ezs_noop_i,
    input logic               free_valid_i,
    input logic [TagBits-1:0] free_tag_i,

    // READY TAGS: SUCCESSOR, RETURN, NO-OP
    output logic [NumReadyPush-1:0]              ready_push_o,
    output logic [NumReadyPush-1:0][TagBits-1:0] ready_push_tag_o,

    // ENTRY FIELDS FOR THE RETIREMENT LOOKUP
    output slot_t [Depth-1:0]              entry_slot_o,
    output logic  [Depth-1:0][PosBits-1:0] entry_pos_o,
    output logic  [Depth-1:0][TagBits-1:0] next_o,
    output logic  [Depth-1:0]              next_valid_o,
    output logic  [Depth-1:0]              noop_o
);

  `include "chr_assert.svh"

  typedef logic [TagBits-1:0] ltag_t;

  // LIST STATE PER (SLOT, POSITION)
  // Returns and retirement read the per-entry head flags. The head pointers
  // are only checked against them, so synthesis removes them.
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] head_d;
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] head_q;
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] tail_d;
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] tail_q;
  logic [NumSlots-1:0][PosPerLane-1:0] nonempty_d;
  logic [NumSlots-1:0][PosPerLane-1:0] nonempty_q;

  // STATE PER ENTRY
  logic [Depth-1:0][TagBits-1:0] next_d;
  logic [Depth-1:0][TagBits-1:0] next_q;
  logic [Depth-1:0] next_valid_d;
  logic [Depth-1:0] next_valid_q;
  logic [Depth-1:0] returned_d;
  logic [Depth-1:0] returned_q;
  logic [Depth-1:0] noop_d;  // early test left no coverage
  logic [Depth-1:0] noop_q;
  logic [Depth-1:0] live_d;  // allocated and not yet freed
  logic [Depth-1:0] live_q;
  logic [Depth-1:0] listed_d;  // in its position's list
  logic [Depth-1:0] listed_q;
  logic [Depth-1:0] is_head_d;  // heads its position's list
  logic [Depth-1:0] is_head_q;
  logic [Depth-1:0] late_d;
  logic [Depth-1:0] late_q;
  logic [Depth-1:0] tested_d;  // early test reported
  logic [Depth-1:0] tested_q;
  slot_t [Depth-1:0] entry_slot_d;
  slot_t [Depth-1:0] entry_slot_q;
  logic [Depth-1:0][PosBits-1:0] entry_pos_d;
  logic [Depth-1:0][PosBits-1:0] entry_pos_q;

  // RETURNED SUCCESSOR, ONE CLOCK AFTER THE POP
  logic succ_linked;
  logic succ_valid_d;
  logic succ_valid_q;
  ltag_t succ_tag_q;

  assign succ_linked  = pop_i && pop_next_valid_i;

  // A successor that returned before the pop clock is queued in the next
  // clock. One that returns in the pop clock is queued by its own return.
  assign succ_valid_d = succ_linked && returned_q[pop_next_i];

  // LIST STAGE
  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    nonempty_d = nonempty_q;
    next_d = next_q;
    next_valid_d = next_valid_q;
    returned_d = returned_q;
    noop_d = noop_q;
    live_d = live_q;
    listed_d = listed_q;
    is_head_d = is_head_q;
    late_d = late_q;
    tested_d = tested_q;
    entry_slot_d = entry_slot_q;
    entry_pos_d = entry_pos_q;
    ready_push_o = '0;
    ready_push_o[0] = succ_valid_q;
    ready_push_tag_o[0] = succ_tag_q;
    ready_push_tag_o[1] = ret_tag_i;
    ready_push_tag_o[2] = ezs_tag_i;

    // Append at the tail
    if (alloc_valid_i) begin
      if (nonempty_q[alloc_slot_i][alloc_pos_i]) begin
        next_d[tail_q[alloc_slot_i][alloc_pos_i]] = alloc_tag_i;
        next_valid_d[tail_q[alloc_slot_i][alloc_pos_i]] = 1'b1;
      end else begin
        head_d[alloc_slot_i][alloc_pos_i] = alloc_tag_i;
        nonempty_d[alloc_slot_i][alloc_pos_i] = 1'b1;
      end
      tail_d[alloc_slot_i][alloc_pos_i] = alloc_tag_i;
      next_valid_d[alloc_tag_i] = 1'b0;
      returned_d[alloc_tag_i] = 1'b0;
      noop_d[alloc_tag_i] = 1'b0;
      tested_d[alloc_tag_i] = 1'b0;
      late_d[alloc_tag_i] = alloc_late_i;
      live_d[alloc_tag_i] = 1'b1;
      listed_d[alloc_tag_i] = 1'b1;
      is_head_d[alloc_tag_i] = !nonempty_q[alloc_slot_i][alloc_pos_i];
      entry_slot_d[alloc_tag_i] = alloc_slot_i;
      entry_pos_d[alloc_tag_i] = alloc_pos_i;
    end

    // Retiring the head hands the list to its successor. An allocation into
    // the same list in this clock becomes the successor of a retiring tail.
    if (pop_i) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (pop_sel_i[i]) begin
          listed_d[i]  = 1'b0;
          is_head_d[i] = 1'b0;
        end
      end
      if (pop_next_valid_i) begin
        head_d[pop_slot_i][pop_pos_i] = pop_next_i;
        for (int unsigned i = 0; i < Depth; i++) begin
          if (pop_next_sel_i[i]) begin
            is_head_d[i] = 1'b1;
          end
        end
      end else if (alloc_valid_i && (alloc_slot_i == pop_slot_i) && (alloc_pos_i == pop_pos_i)) begin
        head_d[pop_slot_i][pop_pos_i] = alloc_tag_i;
        is_head_d[alloc_tag_i] = 1'b1;
      end else begin
        nonempty_d[pop_slot_i][pop_pos_i] = 1'b0;
      end
    end

    // A return queues the tag when it heads its list or becomes the head now.
    // The head flag is read through the one-hot tag, because a read mux
    // behind the tag's fan-out is too slow to reach the ready queue.
    if (ret_event_i) begin
      returned_d[ret_tag_i] = 1'b1;
      ready_push_o[1] = |(is_head_q & ret_sel_i) || (succ_linked && (pop_next_i == ret_tag_i));
    end

    if (ezs_event_i) begin
      tested_d[ezs_tag_i] = 1'b1;
      if (ezs_noop_i) begin
        returned_d[ezs_tag_i] = 1'b1;
        noop_d[ezs_tag_i] = 1'b1;
        ready_push_o[2] = |(is_head_q & ezs_sel_i) || (succ_linked && (pop_next_i == ezs_tag_i));
      end
    end

    if (free_valid_i) begin
      live_d[free_tag_i] = 1'b0;
    end
  end

  assign entry_slot_o = entry_slot_q;
  assign entry_pos_o = entry_pos_q;
  assign next_o = next_q;
  assign next_valid_o = next_valid_q;
  assign noop_o = noop_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      next_valid_q <= '0;
      returned_q <= '0;
      noop_q <= '0;
      live_q <= '0;
      listed_q <= '0;
      is_head_q <= '0;
      succ_valid_q <= 1'b0;
      late_q <= '0;
      tested_q <= '0;
    end else begin
      nonempty_q <= nonempty_d;
      next_valid_q <= next_valid_d;
      returned_q <= returned_d;
      noop_q <= noop_d;
      live_q <= live_d;
      listed_q <= listed_d;
      is_head_q <= is_head_d;
      succ_valid_q <= succ_valid_d;
      late_q <= late_d;
      tested_q <= tested_d;
    end
  end

  // Pointers and tags are qualified by the flags above and not reset
  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    tail_q <= tail_d;
    next_q <= next_d;
    entry_slot_q <= entry_slot_d;
    entry_pos_q <= entry_pos_d;
    succ_tag_q <= pop_next_i;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // List invariants, checked over every list and entry each clock
  logic list_heads_live;
  logic list_heads_placed;
  logic list_tails_end;
  logic links_live;
  logic heads_unlinked;
  logic head_flags_match;

  always_comb begin
    list_heads_live = 1'b1;
    list_heads_placed = 1'b1;
    list_tails_end = 1'b1;
    links_live = 1'b1;
    heads_unlinked = 1'b1;
    head_flags_match = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      for (int unsigned p = 0; p < PosPerLane; p++) begin
        if (nonempty_q[s][p]) begin
          if (!listed_q[head_q[s][p]] || !listed_q[tail_q[s][p]]) begin
            list_heads_live = 1'b0;
          end
          if ((32'(entry_slot_q[head_q[s][p]]) != s) || (32'(entry_pos_q[head_q[s][p]]) != p) ||
              (32'(entry_slot_q[tail_q[s][p]]) != s) || (32'(entry_pos_q[tail_q[s][p]]) != p)) begin
            list_heads_placed = 1'b0;
          end
          if (next_valid_q[tail_q[s][p]]) begin
            list_tails_end = 1'b0;
          end
          if ((head_q[s][p] == tail_q[s][p]) && next_valid_q[head_q[s][p]]) begin
            list_tails_end = 1'b0;
          end
        end
      end
    end
    for (int unsigned t = 0; t < Depth; t++) begin
      if (listed_q[t] && next_valid_q[t]) begin
        if (!listed_q[next_q[t]] || (entry_slot_q[next_q[t]] != entry_slot_q[t]) ||
            (entry_pos_q[next_q[t]] != entry_pos_q[t])) begin
          links_live = 1'b0;
        end
        if (nonempty_q[entry_slot_q[t]][entry_pos_q[t]] &&
            (head_q[entry_slot_q[t]][entry_pos_q[t]] == next_q[t])) begin
          heads_unlinked = 1'b0;
        end
      end
      if (listed_q[t] && !nonempty_q[entry_slot_q[t]][entry_pos_q[t]]) begin
        list_heads_live = 1'b0;
      end
      if (listed_q[t] && !live_q[t]) begin
        list_heads_live = 1'b0;
      end
      if (listed_q[t] && (is_head_q[t] != (32'(head_q[entry_slot_q[t]][entry_pos_q[t]]) == t))) begin
        head_flags_match = 1'b0;
      end
      if (!listed_q[t] && is_head_q[t]) begin
        head_flags_match = 1'b0;
      end
    end
  end

  `CHR_ASSERT(lists_hold_live_tags, list_heads_live)
  `CHR_ASSERT(lists_heads_tails_placed, list_heads_placed)
  `CHR_ASSERT(lists_tail_has_no_next, list_tails_end)
  `CHR_ASSERT(lists_links_live, links_live)
  `CHR_ASSERT(lists_head_has_no_predecessor, heads_unlinked)
  `CHR_ASSERT(lists_head_flags_match, head_flags_match)
`endif

  // Allocation and free
  `CHR_ASSERT(alloc_tag_free, alloc_valid_i |-> !live_q[alloc_tag_i])
  `CHR_ASSERT(free_tag_live, free_valid_i |-> live_q[free_tag_i])

  // Early test and return
  `CHR_ASSERT(ezs_of_live_early_quad,
              ezs_event_i |-> live_q[ezs_tag_i] && !late_q[ezs_tag_i] && !tested_q[ezs_tag_i])
  `CHR_ASSERT(ret_of_live_quad, ret_event_i |-> live_q[ret_tag_i] && !returned_q[ret_tag_i])
  `CHR_ASSERT(
      ret_after_early_test,
      ret_event_i |-> late_q[ret_tag_i] || (tested_q[ret_tag_i] && !noop_q[ret_tag_i]) || (ezs_event_i && !ezs_noop_i && (ezs_tag_i == ret_tag_i)))
  `CHR_ASSERT(ret_select_matches, ret_event_i |-> (ret_sel_i == (Depth'(1) << ret_tag_i)))
  `CHR_ASSERT(ezs_select_matches, ezs_event_i |-> (ezs_sel_i == (Depth'(1) << ezs_tag_i)))
  `CHR_ASSERT(ret_and_noop_differ,
              ret_event_i && ezs_event_i && ezs_noop_i |-> (ret_tag_i != ezs_tag_i))

  // Retirement
  `CHR_ASSERT(
      pop_is_returned_head,
      pop_i |-> listed_q[pop_tag_i] && returned_q[pop_tag_i] && nonempty_q[pop_slot_i][pop_pos_i] && (head_q[pop_slot_i][pop_pos_i] == pop_tag_i))
  `CHR_ASSERT(
      successor_heads_list,
      succ_valid_q |-> listed_q[succ_tag_q] && is_head_q[succ_tag_q] && returned_q[succ_tag_q])
  `CHR_ASSERT(issue_tag_listed, issue_valid_i |-> listed_q[pop_tag_i] && returned_q[pop_tag_i])
  `CHR_ASSERT(issue_head_heads_list, issue_valid_i |-> is_head_q[pop_tag_i])
  `CHR_ASSERT(
      pop_selects_match,
      pop_i |-> (pop_sel_i == (Depth'(1) << pop_tag_i)) && (!pop_next_valid_i || (pop_next_sel_i == (Depth'(1) << pop_next_i))))

  `CHR_COVER(cover_retire_chain, succ_linked && returned_q[pop_next_i])
  `CHR_COVER(
      cover_retire_tail_append,
      pop_i && !pop_next_valid_i && alloc_valid_i && (alloc_slot_i == pop_slot_i) && (alloc_pos_i == pop_pos_i))

endmodule
