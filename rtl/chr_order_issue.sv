// Scoreboard lane retirement issue: ready queue, entry lookup and the issue queue whose head pops.
module chr_order_issue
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

    // EARLY TEST COVERAGE
    input logic               cov_valid_i,
    input logic [TagBits-1:0] cov_tag_i,
    input logic [       15:0] cov_i,

    // READY TAGS AND ENTRY FIELDS FROM THE LISTS
    input logic  [NumReadyPush-1:0]              ready_push_i,
    input logic  [NumReadyPush-1:0][TagBits-1:0] ready_push_tag_i,
    input slot_t [       Depth-1:0]              entry_slot_i,
    input logic  [       Depth-1:0][PosBits-1:0] entry_pos_i,
    input logic  [       Depth-1:0][TagBits-1:0] next_i,
    input logic  [       Depth-1:0]              next_valid_i,
    input logic  [       Depth-1:0]              noop_i,

    // POP
    input  logic                room_i,            // the retirement pipeline takes a pop
    output logic                issue_valid_o,
    output logic                pop_o,
    output logic  [TagBits-1:0] pop_tag_o,
    output logic  [  Depth-1:0] pop_sel_o,
    output slot_t               pop_slot_o,
    output logic  [PosBits-1:0] pop_pos_o,
    output logic                pop_noop_o,
    output logic  [       15:0] pop_cov_o,
    output logic                pop_next_valid_o,
    output logic  [TagBits-1:0] pop_next_o,
    output logic  [  Depth-1:0] pop_next_sel_o
);

  `include "chr_assert.svh"

  localparam int unsigned IssueDepth = 2;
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

  function automatic logic [Depth-1:0] entries_of(input tag_sel_t sel);
    logic [Depth-1:0] result;
    for (int unsigned i = 0; i < Depth; i++) begin
      result[i] = sel.hi[i>>LoBits] && sel.lo[i%(1<<LoBits)];
    end
    return result;
  endfunction

  // A tag waiting to retire with the entry fields the retirement needs
  typedef struct packed {
    ltag_t       tag;
    tag_sel_t    tag_sel;
    slot_t       slot;
    pos_t        pos;
    ltag_t       next;
    tag_sel_t    next_sel;
    logic        next_valid;
    logic        noop;
    logic [15:0] cov;         // coverage left by the early test
  } issue_t;

  // READY QUEUE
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
  logic [Depth-1:0][15:0] cov_q;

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
    bypass_tag   = ready_push_tag_i[0];
    ready_store  = ready_push_i;
    if (issue_room && (ready_count == '0)) begin
      for (int unsigned k = 0; k < NumReadyPush; k++) begin
        if (!bypass_valid && ready_push_i[k]) begin
          bypass_valid = 1'b1;
          bypass_tag = ready_push_tag_i[k];
          ready_store[k] = 1'b0;
        end
      end
    end
  end

  assign fetch_valid_d = ready_move || bypass_valid;
  assign fetch_tag_d   = ready_move ? ready_head[0] : bypass_tag;

  chr_order_tagq #(
      .Depth   (Depth),
      .NumPush (NumReadyPush),
      .NumPop  (1),
      .InitFull(1'b0)
  ) u_ready (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ready_store),
      .push_tag_i  (ready_push_tag_i),
      .head_tag_o  (ready_head),
      .pop_num_i   (ready_move),
      .count_o     (ready_count)
  );

  // Looked-up fields hold every append up to the previous clock.
  assign fetch_entry.tag = fetch_tag_q;
  assign fetch_entry.slot = entry_slot_i[fetch_tag_q];
  assign fetch_entry.pos = entry_pos_i[fetch_tag_q];
  assign fetch_entry.tag_sel = select_of(fetch_tag_q);
  assign fetch_entry.next = next_i[fetch_tag_q];
  assign fetch_entry.next_sel = select_of(next_i[fetch_tag_q]);
  assign fetch_entry.next_valid = next_valid_i[fetch_tag_q];
  assign fetch_entry.noop = noop_i[fetch_tag_q];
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

  assign issue_valid_o = (issue_count_q != '0);
  assign issue_head = issue_q[0];
  assign pop_o = issue_valid_o && room_i;
  assign issue_kept = issue_count_q - IssueCountBits'(pop_o);

  always_comb begin
    issue_d = issue_q;
    if (pop_o) begin
      for (int unsigned i = 0; i + 1 < IssueDepth; i++) begin
        issue_d[i] = issue_q[i+1];
      end
    end
    if (fetch_valid_q) begin
      issue_d[issue_kept[$clog2(IssueDepth)-1:0]] = fetch_entry;
    end
    for (int unsigned i = 0; i < IssueDepth; i++) begin
      issue_d[i] = with_append(issue_d[i], alloc_valid_i, alloc_tag_i, alloc_slot_i, alloc_pos_i);
    end
  end

  assign issue_count_d = issue_kept + IssueCountBits'(fetch_valid_q);

  assign pop_tag_o = issue_head.tag;
  assign pop_sel_o = entries_of(issue_head.tag_sel);
  assign pop_slot_o = issue_head.slot;
  assign pop_pos_o = issue_head.pos;
  assign pop_noop_o = issue_head.noop;
  assign pop_cov_o = issue_head.cov;
  assign pop_next_valid_o = issue_head.next_valid;
  assign pop_next_o = issue_head.next;
  assign pop_next_sel_o = entries_of(issue_head.next_sel);

  // The early test of a quad reports before the quad is dispatched, so its
  // coverage is written before the tag can be fetched for retirement. It is
  // read at the fetch rather than at the pop to keep the wide read off the
  // pop tag.
  always_ff @(posedge clk_i) begin
    if (cov_valid_i) begin
      cov_q[cov_tag_i] <= cov_i;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      issue_count_q <= '0;
    end else begin
      fetch_valid_q <= fetch_valid_d;
      issue_count_q <= issue_count_d;
    end
  end

  // Tags and payload are qualified by the flags above and not reset
  always_ff @(posedge clk_i) begin
    fetch_tag_q <= fetch_tag_d;
    issue_q <= issue_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(issue_selects_match,
              issue_valid_o |-> (issue_head.tag_sel == select_of(pop_tag_o
              )) && (!issue_head.next_valid || (issue_head.next_sel == select_of(pop_next_o))))
  `CHR_ASSERT(
      issue_fields_current,
      issue_valid_o |-> (pop_slot_o == entry_slot_i[pop_tag_o]) && (pop_pos_o == entry_pos_i[pop_tag_o]) && (pop_noop_o == noop_i[pop_tag_o]) && (issue_head.next_valid == next_valid_i[pop_tag_o]) && (!issue_head.next_valid || (pop_next_o == next_i[pop_tag_o])))
  `CHR_ASSERT(issue_count_bounded, 32'(issue_count_q) <= IssueDepth)

endmodule
