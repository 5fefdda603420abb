// Scoreboard lane: position lists, return buffer and in-order retirement.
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
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned IssueDepth = 2;
  localparam int unsigned NumReadyPush = 3;
  localparam int unsigned IssueCountBits = $clog2(IssueDepth + 1);

  typedef logic [TagBits-1:0] ltag_t;
  typedef logic [PosBits-1:0] pos_t;

  // TAG SELECTS
  // Queued tags carry the decodes of their two halves, so the writes of a
  // pop to the per-entry flags start from one AND of registers instead of a
  // full decode behind the tag's fan-out.
  localparam int unsigned LoBits = TagBits / 2;
  localparam int unsigned HiBits = TagBits - LoBits;

  typedef struct packed {
    logic [(1 << HiBits)-1:0] hi;
    logic [(1 << LoBits)-1:0] lo;
  } tag_sel_t;

  function automatic tag_sel_t select_of(input ltag_t tag);
    tag_sel_t result;
    result.hi = '0;
    result.lo = '0;
    result.hi[tag[TagBits-1:LoBits]] = 1'b1;
    result.lo[tag[LoBits-1:0]] = 1'b1;
    return result;
  endfunction

  function automatic logic selects(input tag_sel_t sel, input int unsigned entry);
    return sel.hi[entry>>LoBits] && sel.lo[entry%(1<<LoBits)];
  endfunction

  typedef struct packed {
    slot_t       slot;
    ctx_t        ctx;
    logic [3:0]  qx;
    logic [3:0]  qy;
    logic        late;
    logic [15:0] coverage;
    plane_t      z;
    quad_state_t st;
  } meta_t;

  // A tag waiting to retire with the entry fields the retirement needs
  typedef struct packed {
    ltag_t    tag;
    tag_sel_t tag_sel;
    slot_t    slot;
    pos_t     pos;
    ltag_t    next;
    tag_sel_t next_sel;
    logic     next_valid;
    logic     noop;
    logic [15:0] cov;  // coverage left by the early test
  } issue_t;

  typedef struct packed {
    color_t [15:0]     color;
    logic [3:0][23:0]  depth;
    logic [15:0]       discard;
  } result_t;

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

  // LIST STATE PER (SLOT, POSITION)
  // Returns and retirement read the per-entry head flags. The head pointers
  // are only checked against them, so synthesis removes them.
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] head_d;
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] head_q;
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] tail_d;
  logic [NumSlots-1:0][PosPerLane-1:0][TagBits-1:0] tail_q;
  logic [NumSlots-1:0][PosPerLane-1:0] nonempty_d;
  logic [NumSlots-1:0][PosPerLane-1:0] nonempty_q;
  logic [NumSlots-1:0][PosPerLane-1:0][LateBits-1:0] late_count_d;  // pending late quads
  logic [NumSlots-1:0][PosPerLane-1:0][LateBits-1:0] late_count_q;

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
  logic [Depth-1:0][15:0] cov_q;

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
  logic ezs_noop_d;
  logic ezs_noop_q;

  // READY QUEUE
  logic [NumReadyPush-1:0] ready_push;  // successor, return, no-op
  logic [NumReadyPush-1:0][TagBits-1:0] ready_push_tag;
  logic [NumReadyPush-1:0] ready_store;
  logic issue_room;
  logic bypass_valid;
  ltag_t bypass_tag;
  logic [0:0][TagBits-1:0] ready_head;
  logic [TagBits:0] ready_count;
  logic ready_move;

  // RETIREMENT ISSUE
  logic fetch_valid_d;
  logic fetch_valid_q;
  ltag_t fetch_tag_d;
  ltag_t fetch_tag_q;
  issue_t fetch_entry;
  issue_t [IssueDepth-1:0] issue_d;
  issue_t [IssueDepth-1:0] issue_q;
  logic [IssueCountBits-1:0] issue_count_d;
  logic [IssueCountBits-1:0] issue_count_q;
  logic [IssueCountBits-1:0] issue_kept;
  issue_t issue_head;
  logic issue_valid;
  logic pop;
  ltag_t pop_tag;
  slot_t pop_slot;
  pos_t pop_pos;
  logic pop_noop;
  ltag_t succ_tag;
  logic succ_linked;

  // RETURNED SUCCESSOR, ONE CLOCK AFTER THE POP
  logic succ_valid_d;
  logic succ_valid_q;
  ltag_t succ_tag_d;
  ltag_t succ_tag_q;

  // RETIREMENT PIPELINE
  logic d1_valid_d;
  logic d1_valid_q;
  ltag_t d1_tag_d;
  ltag_t d1_tag_q;
  logic d1_noop_d;
  logic d1_noop_q;
  logic [15:0] d1_cov_d;
  logic [15:0] d1_cov_q;
  logic d2_valid_d;
  logic d2_valid_q;
  ltag_t d2_tag_d;
  ltag_t d2_tag_q;
  logic d2_noop_d;
  logic d2_noop_q;
  meta_t d2_meta_d;
  meta_t d2_meta_q;
  result_t d2_result_d;
  result_t d2_result_q;
  logic [15:0] d2_cov_d;
  logic [15:0] d2_cov_q;
  meta_t meta_wdata;
  meta_t meta_rdata;
  result_t result_wdata;
  result_t result_rdata;
  retire_t retire;
  logic [15:0] retire_cov;
  logic out_push_ready;
  logic [OutCountBits-1:0] out_count;
  logic ret_accept;

  // EARLY QUEUE
  logic early_push_ready;
  tagged_quad_t early_push;
  /* verilator lint_off UNUSEDSIGNAL */  // status outputs of the queues
  logic [1:0] early_count;
  logic early_full;
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENT DECODE
  pos_t done_pos;

  assign alloc_slot = alloc_quad_i.slot;
  assign alloc_pos = pos_of(alloc_quad_i.qx, alloc_quad_i.qy);
  assign alloc_late = quad_is_late_by_state(
      alloc_quad_i.st
  ) || (late_count_q[alloc_slot][alloc_pos] != '0);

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

  // RETIREMENT ISSUE
  // A ready tag is read out of the queue into a register, its entry fields
  // are looked up in the next clock, and it waits in a two-entry queue whose
  // head is the pop. The queue tags and fields are registers, so the pop does
  // not start with a wide read.
  assign issue_room = (32'(issue_kept) + 32'(fetch_valid_q)) < IssueDepth;
  assign ready_move = (ready_count != '0) && issue_room;

  // A tag pushed while the queue is empty goes straight to the lookup and
  // saves the clock through the queue.
  always_comb begin
    bypass_valid = 1'b0;
    bypass_tag   = ready_push_tag[0];
    ready_store  = ready_push;
    if (issue_room && (ready_count == '0)) begin
      for (int unsigned k = 0; k < NumReadyPush; k++) begin
        if (!bypass_valid && ready_push[k]) begin
          bypass_valid = 1'b1;
          bypass_tag = ready_push_tag[k];
          ready_store[k] = 1'b0;
        end
      end
    end
  end

  assign fetch_valid_d = ready_move || bypass_valid;
  assign fetch_tag_d = ready_move ? ready_head[0] : bypass_tag;

  // Looked-up fields hold every append up to the previous clock.
  assign fetch_entry.tag = fetch_tag_q;
  assign fetch_entry.slot = entry_slot_q[fetch_tag_q];
  assign fetch_entry.pos = entry_pos_q[fetch_tag_q];
  assign fetch_entry.tag_sel = select_of(fetch_tag_q);
  assign fetch_entry.next = next_q[fetch_tag_q];
  assign fetch_entry.next_sel = select_of(next_q[fetch_tag_q]);
  assign fetch_entry.next_valid = next_valid_q[fetch_tag_q];
  assign fetch_entry.noop = noop_q[fetch_tag_q];
  assign fetch_entry.cov = cov_q[fetch_tag_q];

  // A queued tag heads its list. While it is also the tail, an append to
  // its list becomes its successor. This clock's allocation is applied to
  // the entries as they are stored, so the head register needs no fix-up
  // and the pop starts from a register.
  function automatic issue_t with_append(input issue_t entry, input logic append_valid,
                                         input ltag_t append_tag, input slot_t append_slot,
                                         input pos_t append_pos);
    issue_t result;
    result = entry;
    if (append_valid && !entry.next_valid && (entry.slot == append_slot) &&
        (entry.pos == append_pos)) begin
      result.next = append_tag;
      result.next_sel = select_of(append_tag);
      result.next_valid = 1'b1;
    end
    return result;
  endfunction

  assign issue_valid = (issue_count_q != '0);
  assign issue_head = issue_q[0];
  assign pop = issue_valid && ((32'(out_count) + 32'(d1_valid_q) + 32'(d2_valid_q)) < OutDepth);
  assign issue_kept = issue_count_q - IssueCountBits'(pop);

  always_comb begin
    issue_d = issue_q;
    if (pop) begin
      for (int unsigned i = 0; i + 1 < IssueDepth; i++) begin
        issue_d[i] = issue_q[i+1];
      end
    end
    if (fetch_valid_q) begin
      issue_d[issue_kept[$clog2(IssueDepth)-1:0]] = fetch_entry;
    end
    for (int unsigned i = 0; i < IssueDepth; i++) begin
      issue_d[i] = with_append(issue_d[i], alloc_valid_i, alloc_tag_i, alloc_slot, alloc_pos);
    end
  end

  assign issue_count_d = issue_kept + IssueCountBits'(fetch_valid_q);

  assign pop_tag = issue_head.tag;
  assign pop_slot = issue_head.slot;
  assign pop_pos = issue_head.pos;
  assign pop_noop = issue_head.noop;
  assign succ_tag = issue_head.next;
  assign succ_linked = pop && issue_head.next_valid;

  // A successor that returned before the pop clock is queued in the next
  // clock. One that returns in the pop clock is queued by its own return.
  assign succ_valid_d = succ_linked && returned_q[succ_tag];
  assign succ_tag_d = succ_tag;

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
    ready_push = '0;
    ready_push[0] = succ_valid_q;
    ready_push_tag[0] = succ_tag_q;
    ready_push_tag[1] = ret_tag_q;
    ready_push_tag[2] = ezs_tag_q;

    // Append at the tail
    if (alloc_valid_i) begin
      if (nonempty_q[alloc_slot][alloc_pos]) begin
        next_d[tail_q[alloc_slot][alloc_pos]] = alloc_tag_i;
        next_valid_d[tail_q[alloc_slot][alloc_pos]] = 1'b1;
      end else begin
        head_d[alloc_slot][alloc_pos] = alloc_tag_i;
        nonempty_d[alloc_slot][alloc_pos] = 1'b1;
      end
      tail_d[alloc_slot][alloc_pos] = alloc_tag_i;
      next_valid_d[alloc_tag_i] = 1'b0;
      returned_d[alloc_tag_i] = 1'b0;
      noop_d[alloc_tag_i] = 1'b0;
      tested_d[alloc_tag_i] = 1'b0;
      late_d[alloc_tag_i] = alloc_late;
      live_d[alloc_tag_i] = 1'b1;
      listed_d[alloc_tag_i] = 1'b1;
      is_head_d[alloc_tag_i] = !nonempty_q[alloc_slot][alloc_pos];
      entry_slot_d[alloc_tag_i] = alloc_slot;
      entry_pos_d[alloc_tag_i] = alloc_pos;
    end

    // Retiring the head hands the list to its successor. An allocation into
    // the same list in this clock becomes the successor of a retiring tail.
    if (pop) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (selects(issue_head.tag_sel, i)) begin
          listed_d[i]  = 1'b0;
          is_head_d[i] = 1'b0;
        end
      end
      if (issue_head.next_valid) begin
        head_d[pop_slot][pop_pos] = succ_tag;
        for (int unsigned i = 0; i < Depth; i++) begin
          if (selects(issue_head.next_sel, i)) begin
            is_head_d[i] = 1'b1;
          end
        end
      end else if (alloc_valid_i && (alloc_slot == pop_slot) && (alloc_pos == pop_pos)) begin
        head_d[pop_slot][pop_pos] = alloc_tag_i;
        is_head_d[alloc_tag_i] = 1'b1;
      end else begin
        nonempty_d[pop_slot][pop_pos] = 1'b0;
      end
    end

    // A return queues the tag when it heads its list or becomes the head now.
    if (ret_event_q) begin
      returned_d[ret_tag_q] = 1'b1;
      ready_push[1] = is_head_q[ret_tag_q] || (succ_linked && (succ_tag == ret_tag_q));
    end

    if (ezs_event_q) begin
      tested_d[ezs_tag_q] = 1'b1;
      if (ezs_noop_q) begin
        returned_d[ezs_tag_q] = 1'b1;
        noop_d[ezs_tag_q] = 1'b1;
        ready_push[2] = is_head_q[ezs_tag_q] || (succ_linked && (succ_tag == ezs_tag_q));
      end
    end

    if (d2_valid_q) begin
      live_d[d2_tag_q] = 1'b0;
    end
  end

  chr_order_tagq #(
      .Depth   (Depth),
      .NumPush (NumReadyPush),
      .NumPop  (1),
      .InitFull(1'b0)
  ) u_ready (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ready_store),
      .push_tag_i  (ready_push_tag),
      .head_tag_o  (ready_head),
      .pop_num_i   (ready_move),
      .count_o     (ready_count)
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
      end
      late_total_d[s] = step_count(
        late_total_q[s],
        alloc_valid_i && alloc_late && (32'(alloc_slot) == s),
        late_done_valid_i && (32'(late_done_slot_i) == s)
      );
      entries_d[s] = EntryBits'(step_count(
        LateBits'(entries_q[s]),
        alloc_valid_i && (32'(alloc_slot) == s),
        d2_valid_q && (32'(d2_meta_q.slot) == s)
      ));
      uncommitted_d[s] = step_count(
        uncommitted_q[s],
        d2_valid_q && (32'(d2_meta_q.slot) == s),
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

  // ENTRY MEMORIES
  assign meta_wdata.slot = alloc_quad_i.slot;
  assign meta_wdata.ctx = alloc_quad_i.ctx;
  assign meta_wdata.qx = alloc_quad_i.qx;
  assign meta_wdata.qy = alloc_quad_i.qy;
  assign meta_wdata.late = alloc_late;
  assign meta_wdata.coverage = alloc_quad_i.coverage;
  assign meta_wdata.z = alloc_quad_i.z;
  assign meta_wdata.st = alloc_quad_i.st;

  chr_ram_1r1w #(
      .Width($bits(meta_t)),
      .Depth(Depth)
  ) u_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pop),
      .raddr_i(pop_tag),
      .rdata_o(meta_rdata),
      .we_i   (alloc_valid_i),
      .waddr_i(alloc_tag_i),
      .wdata_i(meta_wdata)
  );

  assign result_wdata.color   = ret_i.color;
  assign result_wdata.depth   = ret_i.depth;
  assign result_wdata.discard = ret_i.discard;

  chr_ram_1r1w #(
      .Width($bits(result_t)),
      .Depth(Depth)
  ) u_result (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pop),
      .raddr_i(pop_tag),
      .rdata_o(result_rdata),
      .we_i   (ret_accept),
      .waddr_i(ret_tag_d),
      .wdata_i(result_wdata)
  );

  // The early test of a quad reports before the quad is dispatched, so its
  // coverage is written before the tag can be fetched for retirement. It is
  // read at the fetch rather than at the pop to keep the wide read off the
  // pop tag.
  always_ff @(posedge clk_i) begin
    if (ezs_valid_i) begin
      cov_q[ezs_tag_d] <= ezs_cov_i;
    end
  end

  // RETIREMENT PIPELINE
  assign d1_valid_d = pop;
  assign d1_tag_d = pop_tag;
  assign d1_noop_d = pop_noop;
  assign d1_cov_d = issue_head.cov;
  assign d2_valid_d = d1_valid_q;
  assign d2_tag_d = d1_tag_q;
  assign d2_noop_d = d1_noop_q;
  assign d2_meta_d = d1_valid_q ? meta_rdata : d2_meta_q;
  assign d2_result_d = d1_valid_q ? result_rdata : d2_result_q;
  assign d2_cov_d = d1_valid_q ? d1_cov_q : d2_cov_q;

  // A no-op never returned, so its result entry holds stale data.
  always_comb begin
    retire_cov = d2_meta_q.late ? d2_meta_q.coverage : d2_cov_q;
    retire.slot = d2_meta_q.slot;
    retire.ctx = d2_meta_q.ctx;
    retire.qx = d2_meta_q.qx;
    retire.qy = d2_meta_q.qy;
    retire.late = d2_meta_q.late;
    retire.kill = ctx_halt_i[d2_meta_q.ctx];
    retire.coverage = d2_noop_q ? '0 : (retire_cov & ~d2_result_q.discard);
    retire.color = d2_noop_q ? '0 : d2_result_q.color;
    retire.depth = d2_noop_q ? '0 : d2_result_q.depth;
    retire.z = d2_meta_q.z;
    retire.st = d2_meta_q.st;
  end

  chr_fifo #(
      .Width($bits(retire_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(d2_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i (retire),
      .pop_valid_o (late_valid_o),
      .pop_ready_i (late_ready_i),
      .pop_data_o  (late_o),
      .count_o     (out_count),
      .full_o      (out_full)
  );

  assign free_valid_o = d2_valid_q;
  assign free_tag_o   = d2_tag_q;
  assign free_ctx_o   = d2_meta_q.ctx;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      late_count_q <= '0;
      next_valid_q <= '0;
      returned_q <= '0;
      noop_q <= '0;
      live_q <= '0;
      listed_q <= '0;
      is_head_q <= '0;
      succ_valid_q <= 1'b0;
      fetch_valid_q <= 1'b0;
      issue_count_q <= '0;
      late_q <= '0;
      tested_q <= '0;
      entries_q <= '0;
      late_total_q <= '0;
      uncommitted_q <= '0;
      ready_q <= 1'b0;
      ret_event_q <= 1'b0;
      ezs_event_q <= 1'b0;
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
    end else begin
      nonempty_q <= nonempty_d;
      late_count_q <= late_count_d;
      next_valid_q <= next_valid_d;
      returned_q <= returned_d;
      noop_q <= noop_d;
      live_q <= live_d;
      listed_q <= listed_d;
      is_head_q <= is_head_d;
      succ_valid_q <= succ_valid_d;
      fetch_valid_q <= fetch_valid_d;
      issue_count_q <= issue_count_d;
      late_q <= late_d;
      tested_q <= tested_d;
      entries_q <= entries_d;
      late_total_q <= late_total_d;
      uncommitted_q <= uncommitted_d;
      ready_q <= ready_d;
      ret_event_q <= ret_event_d;
      ezs_event_q <= ezs_event_d;
      d1_valid_q <= d1_valid_d;
      d2_valid_q <= d2_valid_d;
    end
  end

  // Pointers, tags and payload are qualified by the flags above and not reset
  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    tail_q <= tail_d;
    next_q <= next_d;
    entry_slot_q <= entry_slot_d;
    entry_pos_q <= entry_pos_d;
    ret_tag_q <= ret_tag_d;
    succ_tag_q <= succ_tag_d;
    fetch_tag_q <= fetch_tag_d;
    issue_q <= issue_d;
    ezs_tag_q <= ezs_tag_d;
    ezs_noop_q <= ezs_noop_d;
    d1_tag_q <= d1_tag_d;
    d1_noop_q <= d1_noop_d;
    d1_cov_q <= d1_cov_d;
    d2_tag_q <= d2_tag_d;
    d2_noop_q <= d2_noop_d;
    d2_meta_q <= d2_meta_d;
    d2_result_q <= d2_result_d;
    d2_cov_q <= d2_cov_d;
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

  // Allocation
  `CHR_ASSERT(alloc_tag_free, alloc_valid_i |-> !live_q[alloc_tag_i])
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

  // Early test and return
  `CHR_ASSERT(ezs_tag_in_range, ezs_valid_i |-> (32'(ezs_tag_i) < Depth))
  `CHR_ASSERT(ezs_of_live_early_quad,
              ezs_event_q |-> live_q[ezs_tag_q] && !late_q[ezs_tag_q] && !tested_q[ezs_tag_q])
  `CHR_ASSERT(ret_tag_in_range, ret_accept |-> (32'(ret_i.tag) < Depth))
  `CHR_ASSERT(ret_of_live_quad, ret_event_q |-> live_q[ret_tag_q] && !returned_q[ret_tag_q])
  `CHR_ASSERT(
      ret_after_early_test,
      ret_event_q |-> late_q[ret_tag_q] || (tested_q[ret_tag_q] && !noop_q[ret_tag_q]) || (ezs_event_q && !ezs_noop_q && (ezs_tag_q == ret_tag_q)))
  `CHR_ASSERT(ret_and_noop_differ,
              ret_event_q && ezs_event_q && ezs_noop_q |-> (ret_tag_q != ezs_tag_q))

  // Retirement
  `CHR_ASSERT(
      pop_is_returned_head,
      pop |-> listed_q[pop_tag] && returned_q[pop_tag] && nonempty_q[pop_slot][pop_pos] && (head_q[pop_slot][pop_pos] == pop_tag))
  `CHR_ASSERT(
      successor_heads_list,
      succ_valid_q |-> listed_q[succ_tag_q] && is_head_q[succ_tag_q] && returned_q[succ_tag_q])
  `CHR_ASSERT(issue_tag_listed, issue_valid |-> listed_q[pop_tag] && returned_q[pop_tag])
  `CHR_ASSERT(issue_head_heads_list, issue_valid |-> is_head_q[pop_tag])
  `CHR_ASSERT(issue_selects_match,
              issue_valid |-> (issue_head.tag_sel == select_of(pop_tag)) &&
                  (!issue_head.next_valid || (issue_head.next_sel == select_of(succ_tag))))
  `CHR_ASSERT(
      issue_fields_current,
      issue_valid |-> (pop_slot == entry_slot_q[pop_tag]) && (pop_pos == entry_pos_q[pop_tag]) && (pop_noop == noop_q[pop_tag]) && (issue_head.next_valid == next_valid_q[pop_tag]) && (!issue_head.next_valid || (succ_tag == next_q[pop_tag])))
  `CHR_ASSERT(issue_count_bounded, 32'(issue_count_q) <= IssueDepth)
  `CHR_ASSERT(out_never_full_at_push, d2_valid_q |-> out_push_ready)
  `CHR_ASSERT(entries_no_underflow, d2_valid_q |-> (entries_q[d2_meta_q.slot] != '0))
  `CHR_ASSERT(uncommitted_no_overflow, d2_valid_q |-> (uncommitted_q[d2_meta_q.slot] != '1))
  `CHR_ASSERT(free_tag_live, d2_valid_q |-> live_q[d2_tag_q])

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
  `CHR_COVER(cover_retire_chain, pop && succ_linked && returned_q[succ_tag])
  `CHR_COVER(
      cover_retire_tail_append,
      pop && !issue_head.next_valid && alloc_valid_i && (alloc_slot == pop_slot) && (alloc_pos == pop_pos))
  `CHR_COVER(cover_late_by_position, alloc_valid_i && !quad_is_late_by_state(alloc_quad_i.st
             ) && alloc_late)

endmodule
