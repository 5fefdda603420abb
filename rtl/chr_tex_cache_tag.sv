// Tag stage of the texture cache: lookup, allocation and pinning of split steps.
module chr_tex_cache_tag
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumContexts-1:0][7:0] way_mask_i,
    input logic [NumContexts-1:0][6:0] miss_share_i,
    input logic [NumContexts-1:0]      invalidate_i,

    // SPLIT STEPS, PER CONTEXT
    input  logic     [NumContexts-1:0] head_valid_i,
    input  tex_sub_t [NumContexts-1:0] head_i,
    output logic     [NumContexts-1:0] head_pop_o,

    // TAGGED STEPS
    input  logic     [NumContexts-1:0] step_room_i,
    output logic                       push_valid_o,
    output ctx_t                       push_ctx_o,
    output tex_ref_t                   push_o,
    output logic     [   AgeWidth-1:0] age_now_o,

    // MISS TRACKER
    input  logic       [    TexBanks-1:0]                     bank_free_i,
    input  logic       [ NumContexts-1:0][MissCountWidth-1:0] miss_count_i,
    output logic       [    TexBanks-1:0]                     alloc_valid_o,
    output ctx_t                                              alloc_ctx_o,
    output line_addr_t [    TexBanks-1:0]                     alloc_line_o,
    output logic       [    TexBanks-1:0][  LineIdxWidth-1:0] alloc_slot_o,
    input  logic                                              done_valid_i,
    input  logic       [   BankWidth-1:0]                     done_bank_i,
    input  logic       [LineIdxWidth-1:0]                     done_slot_i,
    input  logic                                              done_err_i,

    // DATA STAGE
    input  logic [TexBanks-1:0]                      unpin_valid_i,
    input  logic [TexBanks-1:0][   LineIdxWidth-1:0] unpin_slot_i,
    output logic [TexBanks-1:0][TexLinesPerBank-1:0] present_o
);

  `include "chr_assert.svh"

  // LINE STATE
  logic [TexBanks-1:0][TexLinesPerBank-1:0] valid_d;
  logic [TexBanks-1:0][TexLinesPerBank-1:0] valid_q;
  logic [TexBanks-1:0][TexLinesPerBank-1:0] present_d;
  logic [TexBanks-1:0][TexLinesPerBank-1:0] present_q;
  ctx_t [TexBanks-1:0][TexLinesPerBank-1:0] owner_d;
  ctx_t [TexBanks-1:0][TexLinesPerBank-1:0] owner_q;
  line_addr_t [TexBanks-1:0][TexLinesPerBank-1:0] tag_d;
  line_addr_t [TexBanks-1:0][TexLinesPerBank-1:0] tag_q;
  logic [TexBanks-1:0][TexLinesPerBank-1:0][PinWidth-1:0] pin_d;
  logic [TexBanks-1:0][TexLinesPerBank-1:0][PinWidth-1:0] pin_q;
  logic [TexBanks-1:0][WayWidth-1:0] victim_ptr_d;
  logic [TexBanks-1:0][WayWidth-1:0] victim_ptr_q;
  logic [NumContexts-1:0][TexBanks-1:0] served_d;  // lines of the head already tagged
  logic [NumContexts-1:0][TexBanks-1:0] served_q;
  logic [NumContexts-1:0] blocked_d;
  logic [NumContexts-1:0] blocked_q;
  logic [AgeWidth-1:0] age_d;
  logic [AgeWidth-1:0] age_q;

  // ARBITRATION
  // A context that found nothing it could tag sits out until a fill
  // completes or a line is released, so it never takes the stage from
  // contexts that hit.
  logic [NumContexts-1:0] eligible;
  logic [NumContexts-1:0] gnt;
  logic [CtxWidth-1:0] gnt_idx;
  logic granted;
  ctx_t ctx;
  tex_sub_t head;

  assign eligible = head_valid_i & step_room_i & ~blocked_q;
  assign granted  = (eligible != '0);

  chr_rr_arb #(
      .N(NumContexts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .accept_i (granted),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx)
  );

  assign ctx  = ctx_t'(gnt_idx);
  assign head = head_i[gnt_idx];

  // LOOKUP
  logic [TexBanks-1:0] todo;
  logic [TexBanks-1:0] hit;
  logic [TexBanks-1:0][WayWidth-1:0] hit_way;
  logic [TexBanks-1:0] victim_ok;
  logic [TexBanks-1:0][WayWidth-1:0] victim_way;
  logic [TexBanks-1:0][TexWays-1:0] way_free;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      logic [TexWays-1:0] hit_vec;
      logic [TexWays-1:0] empty_vec;
      logic [2*TexWays-1:0] rotated;
      logic [LineIdxWidth-1:0] idx;

      todo[b] = head.lines[b].valid && !served_q[gnt_idx][b];
      for (int w = 0; w < TexWays; w++) begin
        idx = {head.lines[b].set_hi, WayWidth'(w)};
        hit_vec[w] = valid_q[b][idx] && (owner_q[b][idx] == ctx) &&
            (tag_q[b][idx] == head.lines[b].line);
        way_free[b][w] = way_mask_i[gnt_idx][w] && (pin_q[b][idx] == '0);
        empty_vec[w] = way_free[b][w] && !valid_q[b][idx];
      end

      hit[b] = (hit_vec != '0);
      hit_way[b] = '0;
      for (int w = TexWays - 1; w >= 0; w--) begin
        if (hit_vec[w]) begin
          hit_way[b] = WayWidth'(w);
        end
      end

      // An empty way first, else the first free way from the pointer on
      victim_ok[b] = (way_free[b] != '0);
      victim_way[b] = '0;
      rotated = {way_free[b], way_free[b]} >> victim_ptr_q[b];
      for (int w = TexWays - 1; w >= 0; w--) begin
        if (rotated[w]) begin
          victim_way[b] = WayWidth'(w) + victim_ptr_q[b];
        end
      end
      if (empty_vec != '0) begin
        for (int w = TexWays - 1; w >= 0; w--) begin
          if (empty_vec[w]) begin
            victim_way[b] = WayWidth'(w);
          end
        end
      end
    end
  end

  // ALLOCATION
  // Banks allocate in order while the context stays within its share.
  logic [TexBanks-1:0] alloc;
  logic [TexBanks-1:0] served;
  logic [TexBanks-1:0][WayWidth-1:0] way;
  logic [TexBanks-1:0] remaining;
  logic any_todo;
  logic push;
  logic finish;

  always_comb begin
    logic [MissCountWidth:0] used;
    used = (MissCountWidth + 1)'(miss_count_i[gnt_idx]);
    for (int b = 0; b < TexBanks; b++) begin
      alloc[b] = granted && todo[b] && !hit[b] && victim_ok[b] && bank_free_i[b] &&
          (used < (MissCountWidth + 1)'(miss_share_i[gnt_idx]));
      used = used + (MissCountWidth + 1)'(alloc[b]);
      served[b] = granted && todo[b] && (hit[b] || alloc[b]);
      way[b] = hit[b] ? hit_way[b] : victim_way[b];
    end
  end

  assign any_todo = (todo != '0);
  assign remaining = todo & ~served;
  assign push = granted && ((served != '0) || !any_todo);
  assign finish = push && (remaining == '0);

  always_comb begin
    head_pop_o = '0;
    head_pop_o[gnt_idx] = finish;
  end

  assign alloc_valid_o = alloc;
  assign alloc_ctx_o   = ctx;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      alloc_line_o[b] = head.lines[b].line;
      alloc_slot_o[b] = {head.lines[b].set_hi, way[b]};
    end
  end

  // TAGGED STEP
  always_comb begin
    push_o.last = head.last && finish;
    push_o.line_valid = served;
    push_o.use_texel = '0;
    push_o.texel_bank = '0;
    for (int b = 0; b < TexBanks; b++) begin
      push_o.set_hi[b] = head.lines[b].set_hi;
      push_o.way[b] = way[b];
      if (served[b]) begin
        push_o.use_texel = push_o.use_texel | head.lines[b].mask;
        for (int i = 0; i < TexTexels; i++) begin
          if (head.lines[b].mask[i]) begin
            push_o.texel_bank[i] = BankWidth'(b);
          end
        end
      end
    end
    push_o.offset = head.offset;
    push_o.age = age_q;
    push_o.meta = head.meta;
  end

  assign push_valid_o = push;
  assign push_ctx_o = ctx;
  assign age_now_o = age_q;
  assign age_d = push ? age_q + 1'b1 : age_q;

  // BLOCKING
  logic wake;
  logic [TexBanks-1:0] unpin_last;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      unpin_last[b] = unpin_valid_i[b] && (pin_q[b][unpin_slot_i[b]] == PinWidth'(1));
    end
  end

  assign wake = done_valid_i || (unpin_last != '0) || (invalidate_i != '0);

  always_comb begin
    blocked_d = wake ? '0 : blocked_q;
    served_d  = served_q;
    // A release in this clock came too late for this lookup, so it wins.
    if (granted && any_todo && (served == '0) && !wake) begin
      blocked_d[gnt_idx] = 1'b1;
    end
    if (push) begin
      served_d[gnt_idx] = finish ? '0 : (served_q[gnt_idx] | served);
    end
  end

  // LINE UPDATE
  // Invalidation applies after this clock's allocation, so a line tagged for
  // a request still in flight is not left valid for the next pass. Lines
  // stay pinned and readable until their steps have read them.
  always_comb begin
    valid_d = valid_q;
    present_d = present_q;
    owner_d = owner_q;
    tag_d = tag_q;
    pin_d = pin_q;
    victim_ptr_d = victim_ptr_q;

    for (int b = 0; b < TexBanks; b++) begin
      if (alloc[b]) begin
        valid_d[b][alloc_slot_o[b]] = 1'b1;
        present_d[b][alloc_slot_o[b]] = 1'b0;
        owner_d[b][alloc_slot_o[b]] = ctx;
        tag_d[b][alloc_slot_o[b]] = head.lines[b].line;
        victim_ptr_d[b] = victim_ptr_q[b] + 1'b1;
      end
    end

    for (int b = 0; b < TexBanks; b++) begin
      if (served[b] && !(unpin_valid_i[b] && (unpin_slot_i[b] == alloc_slot_o[b]))) begin
        pin_d[b][alloc_slot_o[b]] = pin_q[b][alloc_slot_o[b]] + 1'b1;
      end
      if (unpin_valid_i[b] && !(served[b] && (unpin_slot_i[b] == alloc_slot_o[b]))) begin
        pin_d[b][unpin_slot_i[b]] = pin_q[b][unpin_slot_i[b]] - 1'b1;
      end
    end

    if (done_valid_i) begin
      present_d[done_bank_i][done_slot_i] = 1'b1;
      if (done_err_i) begin
        valid_d[done_bank_i][done_slot_i] = 1'b0;
      end
    end

    for (int b = 0; b < TexBanks; b++) begin
      for (int l = 0; l < TexLinesPerBank; l++) begin
        if (invalidate_i[owner_d[b][l]]) begin
          valid_d[b][l] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      present_q    <= '1;
      pin_q        <= '0;
      victim_ptr_q <= '0;
      served_q     <= '0;
      blocked_q    <= '0;
      age_q        <= '0;
    end else begin
      valid_q      <= valid_d;
      present_q    <= present_d;
      pin_q        <= pin_d;
      victim_ptr_q <= victim_ptr_d;
      served_q     <= served_d;
      blocked_q    <= blocked_d;
      age_q        <= age_d;
    end
  end

  // Owner and tag are read only while the line is valid.
  always_ff @(posedge clk_i) begin
    owner_q <= owner_d;
    tag_q   <= tag_d;
  end

  assign present_o = present_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic waiting_unpinned;
  logic pin_at_limit;

  always_comb begin
    waiting_unpinned = 1'b0;
    pin_at_limit = 1'b0;
    for (int b = 0; b < TexBanks; b++) begin
      for (int l = 0; l < TexLinesPerBank; l++) begin
        if (!present_q[b][l] && (pin_q[b][l] == '0)) begin
          waiting_unpinned = 1'b1;
        end
        if (pin_q[b][l] == '1) begin
          pin_at_limit = 1'b1;
        end
      end
    end
  end

  logic [TexBanks-1:0] victim_pinned;
  logic [TexBanks-1:0] victim_outside_mask;
  logic [TexBanks-1:0] unpin_of_unpinned;
  logic [TexBanks-1:0] served_foreign;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      served_foreign[b] = served[b] && (owner_d[b][alloc_slot_o[b]] != ctx);
      victim_pinned[b] = alloc[b] && (pin_q[b][alloc_slot_o[b]] != '0);
      victim_outside_mask[b] = alloc[b] && !way_mask_i[gnt_idx][way[b]];
      unpin_of_unpinned[b] = unpin_valid_i[b] && (pin_q[b][unpin_slot_i[b]] == '0);
    end
  end
`endif

  `CHR_ASSERT(pinned_line_never_replaced, victim_pinned == '0)
  `CHR_ASSERT(allocation_inside_way_mask, victim_outside_mask == '0)
  `CHR_ASSERT(unpin_of_pinned_line, unpin_of_unpinned == '0)
  `CHR_ASSERT(pending_line_pinned, !waiting_unpinned)
  `CHR_ASSERT(pin_below_limit, !pin_at_limit)
  `CHR_ASSERT(fill_of_pending_line, done_valid_i |-> !present_q[done_bank_i][done_slot_i])
  `CHR_ASSERT(served_line_owned, served_foreign == '0)
  `CHR_ASSERT(push_has_room, push |-> step_room_i[gnt_idx])
  `CHR_ASSERT(one_context_granted, $onehot0(gnt))
  `CHR_ASSERT_KNOWN(head_valid_known, head_valid_i)
  `CHR_ASSERT_KNOWN(invalidate_known, invalidate_i)

endmodule
