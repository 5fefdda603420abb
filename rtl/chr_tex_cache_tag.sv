// Tag stage of the texture cache: lookup, allocation and pinning of split steps.
module chr_tex_cache_tag
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input way_mask_t   [NumContexts-1:0] way_mask_i,
    input miss_share_t [NumContexts-1:0] miss_share_i,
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
    output tex_age_t                   age_now_o,
    input  logic                       age_hold_i,        // stop the major count
    input  logic                       age_minor_hold_i,  // stop the minor count too

    // MISS TRACKER
    input  logic        [    TexBanks-1:0]                     bank_free_i,
    input  logic        [ NumContexts-1:0][MissCountWidth-1:0] miss_count_i,
    input  bank_count_t [ NumContexts-1:0]                     miss_bank_count_i,
    output logic        [    TexBanks-1:0]                     alloc_valid_o,
    output ctx_t                                               alloc_ctx_o,
    output line_addr_t  [    TexBanks-1:0]                     alloc_line_o,
    output logic        [    TexBanks-1:0][  LineIdxWidth-1:0] alloc_slot_o,
    input  logic                                               done_valid_i,
    input  logic        [   BankWidth-1:0]                     done_bank_i,
    input  logic        [LineIdxWidth-1:0]                     done_slot_i,
    input  ctx_t                                               done_ctx_i,
    input  logic                                               done_err_i,

    // DATA STAGE
    input  logic [TexBanks-1:0]                      unpin_valid_i,
    input  logic [TexBanks-1:0][   LineIdxWidth-1:0] unpin_slot_i,
    output logic [TexBanks-1:0][TexLinesPerBank-1:0] present_o,
    output logic [TexBanks-1:0]                      alloc_pend_o,  // not present yet
    output logic [TexBanks-1:0][   LineIdxWidth-1:0] alloc_pend_slot_o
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
  logic [TexBanks-1:0][TexLinesPerBank-1:0] pinned_d;
  logic [TexBanks-1:0][TexLinesPerBank-1:0] pending_alloc;  // written in this clock
  logic [TexBanks-1:0][WayWidth-1:0] victim_ptr_d;
  logic [TexBanks-1:0][WayWidth-1:0] victim_ptr_q;
  logic [NumContexts-1:0][TexBanks-1:0] served_d;  // lines of the head already tagged
  logic [NumContexts-1:0][TexBanks-1:0] served_q;
  logic [NumContexts-1:0] blocked_d;
  logic [NumContexts-1:0] blocked_q;
  tex_block_cause_t [NumContexts-1:0] cause_d;
  tex_block_cause_t [NumContexts-1:0] cause_q;
  way_mask_t   [NumContexts-1:0] way_mask_q;  // to see a change of the configuration
  miss_share_t [NumContexts-1:0] miss_share_q;
  tex_age_t age_d;
  tex_age_t age_q;

  // WINDOW
  // The two oldest parts of each context sit in a small ring, so the read
  // stage can fetch the part after the one being tagged.
  localparam int unsigned WinDepth = 2;

  tex_sub_t [NumContexts-1:0][WinDepth-1:0] win_d;
  tex_sub_t [NumContexts-1:0][WinDepth-1:0] win_q;
  logic [NumContexts-1:0] win_head_d;
  logic [NumContexts-1:0] win_head_q;
  logic [NumContexts-1:0][1:0] win_count_d;
  logic [NumContexts-1:0][1:0] win_count_q;
  logic [NumContexts-1:0] consume;

  // READ STAGE
  // A context whose part is being tagged may read its next part. That read
  // is dropped when the tagged part does not finish.
  logic t2_valid_d;
  logic t2_valid_q;
  logic [NumContexts-1:0] t2_in_tag_d;  // one-hot t2_ctx_q while t2_valid_q
  logic [NumContexts-1:0] t2_in_tag_q;
  ctx_t t2_ctx_d;
  ctx_t t2_ctx_q;
  logic [TexBanks-1:0][SetHiWidth-1:0] t2_set_d;
  logic [TexBanks-1:0][SetHiWidth-1:0] t2_set_q;
  logic [TexBanks-1:0] t2_same_set_d;  // the set of the part in the tag stage
  logic [TexBanks-1:0] t2_same_set_q;
  tex_sub_t t2_head_d;
  tex_sub_t t2_head_q;
  logic [TexBanks-1:0] t2_todo_d;
  logic [TexBanks-1:0] t2_todo_q;
  logic [TexWays-1:0] t2_way_mask_d;
  logic [TexWays-1:0] t2_way_mask_q;
  line_addr_t [TexBanks-1:0][TexWays-1:0] t2_tag_d;
  line_addr_t [TexBanks-1:0][TexWays-1:0] t2_tag_q;
  ctx_t [TexBanks-1:0][TexWays-1:0] t2_owner_d;
  ctx_t [TexBanks-1:0][TexWays-1:0] t2_owner_q;
  logic [TexBanks-1:0][TexWays-1:0] t2_line_valid_d;
  logic [TexBanks-1:0][TexWays-1:0] t2_line_valid_q;
  logic [TexBanks-1:0][TexWays-1:0] t2_pinned_d;
  logic [TexBanks-1:0][TexWays-1:0] t2_pinned_q;

  logic [NumContexts-1:0] in_tag;
  logic [NumContexts-1:0] eligible;
  logic [NumContexts-1:0] gnt;
  logic [CtxWidth-1:0] gnt_idx;
  logic granted;
  tex_sub_t [NumContexts-1:0] cand;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      logic entry;
      in_tag[c] = t2_in_tag_q[c];
      entry = win_head_q[c] ^ in_tag[c];
      eligible[c] = step_room_i[c] && !blocked_q[c] &&
          (in_tag[c] ? (win_count_q[c] == 2'd2) : (win_count_q[c] != 2'd0));
      cand[c] = win_q[c][entry];
    end
  end

  assign granted = (eligible != '0);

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

  always_comb begin
    t2_ctx_d = ctx_t'(gnt_idx);
    t2_head_d = cand[gnt_idx];
    t2_way_mask_d = way_mask_i[gnt_idx];
    for (int b = 0; b < TexBanks; b++) begin
      // A part read behind its own context's finishing part starts afresh.
      t2_set_d[b]  = t2_head_d.lines[b].set_hi;
      t2_same_set_d[b] = (t2_set_d[b] == t2_set_q[b]);
      t2_todo_d[b] = t2_head_d.lines[b].valid && (in_tag[gnt_idx] || !served_q[gnt_idx][b]);
    end
    // The set is read as the line update of this clock leaves it.
    for (int b = 0; b < TexBanks; b++) begin
      for (int w = 0; w < TexWays; w++) begin
        t2_tag_d[b][w]        = tag_d[b][{t2_set_d[b], WayWidth'(w)}];
        t2_owner_d[b][w]      = owner_d[b][{t2_set_d[b], WayWidth'(w)}];
        t2_line_valid_d[b][w] = valid_d[b][{t2_set_d[b], WayWidth'(w)}];
        t2_pinned_d[b][w]     = pinned_d[b][{t2_set_d[b], WayWidth'(w)}];
      end
    end
  end

  // TAG STAGE
  // The part is still the head of its context's window. The previous clock's
  // allocation and steps are written into the lines only in this clock, a
  // clock after their lookup, so the lookup does not drive every line's
  // update. The read missed them and they are patched in here.
  logic [TexBanks-1:0] last_alloc_q;
  logic [TexBanks-1:0] last_served_q;
  logic [TexBanks-1:0][LineIdxWidth-1:0] last_slot_q;
  line_addr_t [TexBanks-1:0] last_line_q;
  logic [TexBanks-1:0][TexWays-1:0] last_way_q;  // one-hot way of last_slot_q
  ctx_t last_ctx_q;
  logic [NumContexts-1:0] last_invalidate_q;
  logic [TexBanks-1:0] unpin_valid_q;
  logic [TexBanks-1:0][LineIdxWidth-1:0] unpin_slot_q;
  logic [TexBanks-1:0][TexWays-1:0] set_valid;
  logic [TexBanks-1:0][TexWays-1:0] set_pinned;
  logic active;
  ctx_t ctx;
  logic [CtxWidth-1:0] ctx_idx;
  tex_sub_t head;

  assign ctx = t2_ctx_q;
  assign ctx_idx = CtxWidth'(t2_ctx_q);
  assign head = t2_head_q;
  assign active = t2_valid_q && step_room_i[ctx_idx];

  // SET FLAGS
  // The read saw every other update of the previous clock. The previous lookup's lines lie in
  // the set it tagged, which the read compared with its own.
  logic [TexBanks-1:0][TexWays-1:0] last_way;
  logic [TexBanks-1:0][TexWays-1:0] patch;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      for (int w = 0; w < TexWays; w++) begin
        last_way[b][w] = t2_same_set_q[b] && last_way_q[b][w];
        patch[b][w] = last_alloc_q[b] && last_way[b][w];
        set_valid[b][w] = patch[b][w] ? !last_invalidate_q[last_ctx_q] : t2_line_valid_q[b][w];
        set_pinned[b][w] = (last_served_q[b] && last_way[b][w]) || t2_pinned_q[b][w];
      end
    end
  end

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
      logic last_match;

      // The patched way is compared apart, so the patch picks a result rather than a tag.
      todo[b] = t2_todo_q[b];
      last_match = (last_ctx_q == ctx) && (last_line_q[b] == head.lines[b].line);
      for (int w = 0; w < TexWays; w++) begin
        hit_vec[w] = set_valid[b][w] && (patch[b][w] ? last_match :
            (t2_owner_q[b][w] == ctx) && (t2_tag_q[b][w] == head.lines[b].line));
        way_free[b][w] = t2_way_mask_q[w] && !set_pinned[b][w];
        empty_vec[w] = way_free[b][w] && !set_valid[b][w];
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

  // The room left in the share is compared with the allocations of the
  // lower banks, so no adder sits behind the lookup.
  logic [NumContexts-1:0][TexBanks-1:0] room_above_all;
  logic [TexBanks-1:0] room_above;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      logic signed [MissCountWidth+1:0] room;
      room = $signed((MissCountWidth + 2)'(miss_share_i[c])) -
          $signed((MissCountWidth + 2)'(miss_count_i[c]));
      for (int k = 0; k < TexBanks; k++) begin
        room_above_all[c][k] = (room > $signed((MissCountWidth + 2)'(k)));
      end
    end
  end

  assign room_above = room_above_all[ctx_idx];

  // A context holds at most a quarter of its share, rounded up, of each bank's
  // entries, so misses that fall in one bank never take another context's
  // entries there.
  logic [NumContexts-1:0][TexBanks-1:0] bank_room_all;
  logic [TexBanks-1:0] bank_room;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      logic [MissBankCountWidth-1:0] limit;
      limit = MissBankCountWidth'((8'(miss_share_i[c]) + 8'd3) >> 2);
      for (int b = 0; b < TexBanks; b++) begin
        bank_room_all[c][b] = (miss_bank_count_i[c][b] < limit);
      end
    end
  end

  assign bank_room = bank_room_all[ctx_idx];

  logic [TexBanks-1:0] can_alloc;

  assign can_alloc = todo & ~hit & victim_ok & bank_free_i & bank_room;

  always_comb begin
    logic [BankWidth-1:0] taken;
    taken = '0;
    for (int b = 0; b < TexBanks; b++) begin
      alloc[b] = active && can_alloc[b] && room_above[taken];
      taken = taken + BankWidth'(alloc[b]);
      served[b] = active && todo[b] && (hit[b] || alloc[b]);
      way[b] = hit[b] ? hit_way[b] : victim_way[b];
    end
  end

  assign any_todo = (todo != '0);
  assign remaining = todo & ~served;

  // Some bank is served if one hits, or if one can allocate while the share has room for
  // one line. This is the allocation order above without its count.
  assign push = active && (((todo & hit) != '0) || ((can_alloc != '0) && room_above[0]) ||
      !any_todo);
  assign finish = push && (remaining == '0);

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      consume[c] = finish && (ctx_idx == CtxWidth'(c));
    end
  end

  assign t2_valid_d = granted && !(in_tag[gnt_idx] && !finish);
  assign t2_in_tag_d = t2_valid_d ? gnt : '0;

  // WINDOW UPDATE
  // The free entry does not depend on this clock's finish, only whether it
  // can be filled does.
  always_comb begin
    win_d = win_q;
    win_head_d = win_head_q;
    win_count_d = win_count_q;
    for (int c = 0; c < NumContexts; c++) begin
      logic free_entry;
      free_entry = win_head_q[c] ^ (win_count_q[c] == 2'd1);
      head_pop_o[c] = head_valid_i[c] && ((win_count_q[c] != 2'd2) || consume[c]);
      if (head_pop_o[c]) begin
        win_d[c][free_entry] = head_i[c];
      end
      if (consume[c]) begin
        win_head_d[c] = !win_head_q[c];
      end
      win_count_d[c] = win_count_q[c] + 2'(head_pop_o[c]) - 2'(consume[c]);
    end
  end

  assign alloc_valid_o = alloc;
  assign alloc_ctx_o   = ctx;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      alloc_line_o[b] = head.lines[b].line;
      alloc_slot_o[b] = {t2_set_q[b], way[b]};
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

  // AGE COUNT
  // Outside a pause every step has a major count of its own and a minor count of zero. The
  // first step after a pause takes the paused major count with the next minor count.
  always_comb begin
    age_d = age_q;
    if (push && !age_hold_i) begin
      age_d.major = age_q.major + 1'b1;
      age_d.minor = '0;
    end else if (push && !age_minor_hold_i) begin
      age_d.minor = age_q.minor + 1'b1;
    end
  end

  // BLOCKING
  // A context whose lookup served nothing takes no turn until an event that can supply what it
  // lacked. Waking it on every release let it retry on another context's lines, and each
  // retry cost that context a turn and a gap that released its line again.
  logic [TexBanks-1:0] unpin_last;
  logic [NumContexts-1:0] unpin_in_ways;
  logic [NumContexts-1:0] fill_own;
  logic [NumContexts-1:0] cfg_changed;
  logic [NumContexts-1:0] wake;
  tex_block_cause_t cause;
  logic wake_tagged;

  always_comb begin
    // A step of the previous clock on the same line holds it pinned.
    for (int b = 0; b < TexBanks; b++) begin
      unpin_last[b] = unpin_valid_q[b] && (pin_q[b][unpin_slot_q[b]] == PinWidth'(1)) &&
          !(last_served_q[b] && (last_slot_q[b] == unpin_slot_q[b]));
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      unpin_in_ways[c] = 1'b0;
      for (int b = 0; b < TexBanks; b++) begin
        if (unpin_last[b] && way_mask_i[c][unpin_slot_q[b][WayWidth-1:0]]) begin
          unpin_in_ways[c] = 1'b1;
        end
      end
      fill_own[c] = done_valid_i && (done_ctx_i == ctx_t'(c));
      cfg_changed[c] = (way_mask_i[c] != way_mask_q[c]) || (miss_share_i[c] != miss_share_q[c]);
    end
  end

  function automatic logic wakes(input tex_block_cause_t lack, input logic any_event,
                                 input logic way_event, input logic entry_event,
                                 input logic share_event);
    return any_event || (lack.way && way_event) || (lack.entry && entry_event) ||
        (lack.share && share_event);
  endfunction

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      wake[c] = blocked_q[c] && wakes(
        cause_q[c],
        (invalidate_i != '0) || cfg_changed[c],
        unpin_in_ways[c],
        done_valid_i,
        fill_own[c]
      );
    end
  end

  // Causes of the banks to tag. A bank with a free entry lacked a way.
  always_comb begin
    cause = '0;
    for (int b = 0; b < TexBanks; b++) begin
      if (todo[b]) begin
        if (!bank_room[b] || !room_above[0]) begin
          cause.share = 1'b1;
        end else if (!bank_free_i[b]) begin
          cause.entry = 1'b1;
        end else begin
          cause.way = 1'b1;
        end
      end
    end
  end

  assign wake_tagged = wakes(
      cause,
      (invalidate_i != '0) || cfg_changed[ctx_idx],
      unpin_in_ways[ctx_idx],
      done_valid_i,
      fill_own[ctx_idx]
  );

  always_comb begin
    blocked_d = blocked_q & ~wake;
    cause_d   = cause_q;
    served_d  = served_q;
    // A release in this clock came too late for this lookup, so it wins.
    if (active && any_todo && (served == '0) && !wake_tagged) begin
      blocked_d[ctx_idx] = 1'b1;
      cause_d[ctx_idx]   = cause;
    end
    if (push) begin
      served_d[ctx_idx] = finish ? '0 : (served_q[ctx_idx] | served);
    end
  end

  // LINE UPDATE
  // The allocation and steps are those of the previous clock's lookup.
  // Invalidation applies after the allocation, so a line tagged for a request
  // still in flight is not left valid for the next pass, and an allocation
  // also takes the invalidation of its own clock. Lines stay pinned and
  // readable until their steps have read them.
  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      victim_ptr_d[b] = alloc[b] ? victim_ptr_q[b] + 1'b1 : victim_ptr_q[b];
      for (int l = 0; l < TexLinesPerBank; l++) begin
        logic alloc_here;
        logic serve_here;
        logic unpin_here;
        logic done_here;
        alloc_here = pending_alloc[b][l];
        serve_here = last_served_q[b] && (last_slot_q[b] == LineIdxWidth'(l));
        unpin_here = unpin_valid_q[b] && (unpin_slot_q[b] == LineIdxWidth'(l));
        done_here = done_valid_i && (done_bank_i == BankWidth'(b)) &&
            (done_slot_i == LineIdxWidth'(l));

        valid_d[b][l] = valid_q[b][l];
        present_d[b][l] = present_q[b][l];
        owner_d[b][l] = owner_q[b][l];
        tag_d[b][l] = tag_q[b][l];
        if (alloc_here) begin
          valid_d[b][l] = 1'b1;
          present_d[b][l] = 1'b0;
          owner_d[b][l] = last_ctx_q;
          tag_d[b][l] = last_line_q[b];
        end

        pin_d[b][l] = pin_q[b][l];
        if (serve_here && !unpin_here) begin
          pin_d[b][l] = pin_q[b][l] + 1'b1;
        end
        if (unpin_here && !serve_here) begin
          pin_d[b][l] = pin_q[b][l] - 1'b1;
        end

        if (done_here) begin
          present_d[b][l] = 1'b1;
          if (done_err_i) begin
            valid_d[b][l] = 1'b0;
          end
        end

        if (alloc_here ? (invalidate_i[last_ctx_q] || last_invalidate_q[last_ctx_q]) :
                         invalidate_i[owner_q[b][l]]) begin
          valid_d[b][l] = 1'b0;
        end
        pinned_d[b][l] = (pin_d[b][l] != '0);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      for (int l = 0; l < TexLinesPerBank; l++) begin
        pending_alloc[b][l] = last_alloc_q[b] && (last_slot_q[b] == LineIdxWidth'(l));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q            <= '0;
      present_q          <= '1;
      pin_q              <= '0;
      victim_ptr_q       <= '0;
      served_q           <= '0;
      blocked_q          <= '0;
      cause_q            <= '0;
      way_mask_q         <= '0;
      miss_share_q       <= '0;
      age_q              <= '0;
      win_head_q         <= '0;
      win_count_q        <= '0;
      t2_valid_q         <= 1'b0;
      t2_in_tag_q        <= '0;
      last_alloc_q       <= '0;
      last_served_q      <= '0;
      unpin_valid_q      <= '0;
      last_invalidate_q  <= '0;
    end else begin
      valid_q            <= valid_d;
      present_q          <= present_d;
      pin_q              <= pin_d;
      victim_ptr_q       <= victim_ptr_d;
      served_q           <= served_d;
      blocked_q          <= blocked_d;
      cause_q            <= cause_d;
      way_mask_q         <= way_mask_i;
      miss_share_q       <= miss_share_i;
      age_q              <= age_d;
      win_head_q         <= win_head_d;
      win_count_q        <= win_count_d;
      t2_valid_q         <= t2_valid_d;
      t2_in_tag_q        <= t2_in_tag_d;
      last_alloc_q       <= alloc;
      last_served_q      <= served;
      unpin_valid_q      <= unpin_valid_i;
      last_invalidate_q  <= invalidate_i;
    end
  end

  // Owner and tag are read only while the line is valid.
  always_ff @(posedge clk_i) begin
    owner_q <= owner_d;
    tag_q   <= tag_d;
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    win_q             <= win_d;
    t2_ctx_q          <= t2_ctx_d;
    t2_set_q          <= t2_set_d;
    t2_same_set_q     <= t2_same_set_d;
    t2_head_q         <= t2_head_d;
    t2_todo_q         <= t2_todo_d;
    t2_way_mask_q     <= t2_way_mask_d;
    t2_tag_q          <= t2_tag_d;
    t2_owner_q        <= t2_owner_d;
    t2_line_valid_q   <= t2_line_valid_d;
    t2_pinned_q       <= t2_pinned_d;
    last_slot_q       <= alloc_slot_o;
    last_line_q       <= alloc_line_o;
    for (int b = 0; b < TexBanks; b++) begin
      last_way_q[b] <= TexWays'(1) << way[b];
    end
    last_ctx_q        <= ctx;
    unpin_slot_q      <= unpin_slot_i;
  end

  // A line allocated in the previous clock is not present yet. The data stage
  // compares its heads' lines with it, instead of a mask of every line here.
  assign present_o = present_q;
  assign alloc_pend_o = last_alloc_q;
  assign alloc_pend_slot_o = last_slot_q;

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

  logic [NumContexts-1:0] blocked_causeless;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      blocked_causeless[c] = blocked_q[c] && (cause_q[c] == '0);
    end
  end

  logic [TexBanks-1:0] victim_pinned;
  logic [TexBanks-1:0] victim_outside_mask;
  logic [TexBanks-1:0] unpin_of_unpinned;
  logic [TexBanks-1:0] served_foreign;
  logic [TexBanks-1:0][SetHiWidth-1:0] part_set;
  logic [TexBanks-1:0] stale_way;
  logic [TexBanks-1:0] stale_flags;
  logic [TexBanks-1:0] double_alloc;

  // The lines as they stand once the previous clock's lookup is written
  logic [TexBanks-1:0][TexLinesPerBank-1:0] line_valid;
  logic [TexBanks-1:0][TexLinesPerBank-1:0] line_pinned;
  ctx_t [TexBanks-1:0][TexLinesPerBank-1:0] line_owner;
  line_addr_t [TexBanks-1:0][TexLinesPerBank-1:0] line_tag;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      for (int l = 0; l < TexLinesPerBank; l++) begin
        line_valid[b][l] = pending_alloc[b][l] ? !last_invalidate_q[last_ctx_q] : valid_q[b][l];
        line_owner[b][l] = pending_alloc[b][l] ? last_ctx_q : owner_q[b][l];
        line_tag[b][l] = pending_alloc[b][l] ? last_line_q[b] : tag_q[b][l];
        line_pinned[b][l] = (pin_q[b][l] != '0) ||
            (last_served_q[b] && (last_slot_q[b] == LineIdxWidth'(l)));
      end
    end
  end

  // The patched read must agree with the lines, and a miss must not have a
  // copy of its line in the set.
  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      part_set[b] = win_q[ctx_idx][win_head_q[ctx_idx]].lines[b].set_hi;
      stale_way[b] = 1'b0;
      stale_flags[b] = 1'b0;
      double_alloc[b] = 1'b0;
      for (int w = 0; w < TexWays; w++) begin
        logic [LineIdxWidth-1:0] idx;
        logic pending;
        idx   = {t2_set_q[b], WayWidth'(w)};
        pending = last_alloc_q[b] && (last_slot_q[b] == idx);
        if (t2_valid_q && line_valid[b][idx] && ((pending ? last_line_q[b] : t2_tag_q[b][w]) !=
            line_tag[b][idx] || (pending ? last_ctx_q : t2_owner_q[b][w]) != line_owner[b][idx]))
        begin
          stale_way[b] = 1'b1;
        end
        if (t2_valid_q && ((set_valid[b][w] != line_valid[b][idx]) ||
            (set_pinned[b][w] != line_pinned[b][idx]))) begin
          stale_flags[b] = 1'b1;
        end
        if (alloc[b] && line_valid[b][idx] && (line_owner[b][idx] == ctx) &&
            (line_tag[b][idx] == head.lines[b].line)) begin
          double_alloc[b] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      served_foreign[b] = served[b] && !alloc[b] && (line_owner[b][alloc_slot_o[b]] != ctx);
      victim_pinned[b] = alloc[b] && line_pinned[b][alloc_slot_o[b]];
      victim_outside_mask[b] = alloc[b] && !t2_way_mask_q[way[b]];
      unpin_of_unpinned[b] = unpin_valid_q[b] && (pin_q[b][unpin_slot_q[b]] == '0);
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
  `CHR_ASSERT(push_has_room, push |-> step_room_i[ctx_idx])
  `CHR_ASSERT(push_when_served, push == (active && ((served != '0) || !any_todo)))
  `CHR_ASSERT(one_context_granted, $onehot0(gnt))
  `CHR_ASSERT(tagged_context_not_blocked, t2_valid_q |-> !blocked_q[ctx_idx])
  `CHR_ASSERT(blocked_for_a_cause, blocked_causeless == '0)
  `CHR_ASSERT(tagged_part_in_window, t2_valid_q |-> (win_count_q[ctx_idx] != 2'd0))
  `CHR_ASSERT(
      read_matches_part,
      t2_valid_q |-> (t2_set_q == part_set) && (t2_head_q == win_q[ctx_idx][win_head_q[ctx_idx]]))
  `CHR_ASSERT(read_matches_lines, stale_way == '0)
  `CHR_ASSERT(flags_match_lines, stale_flags == '0)
  `CHR_ASSERT(tagged_context_one_hot,
              t2_in_tag_q == (t2_valid_q ? (NumContexts'(1) << t2_ctx_q) : '0))
  `CHR_ASSERT(line_allocated_once, double_alloc == '0)
  `CHR_ASSERT_KNOWN(head_valid_known, head_valid_i)
  `CHR_ASSERT_KNOWN(invalidate_known, invalidate_i)

endmodule
