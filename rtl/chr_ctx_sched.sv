// Tile slot owner: pass bookkeeping, tile grants, fault and context-reset sequencing.
module chr_ctx_sched
  import chr_pkg::*;
(
    input logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // grant fields only
    input ctx_cfg_t [NumContexts-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // PASSES
    input  logic  [NumContexts-1:0] pass_valid_i,
    output logic  [NumContexts-1:0] pass_ready_o,
    input  pass_t [NumContexts-1:0] pass_i,
    output logic  [NumContexts-1:0] pass_done_o,

    // CONTEXT CONTROL
    input  logic       [    NumContexts-1:0] ctx_reset_i,
    output logic       [    NumContexts-1:0] ctx_reset_done_o,
    input  logic       [    NumContexts-1:0] ctx_busy_i,
    input  fault_evt_t [NumFaultSources-1:0] fault_i,
    output fault_evt_t [    NumContexts-1:0] fault_rec_o,
    output logic       [    NumContexts-1:0] ctx_halt_o,
    output logic       [    NumContexts-1:0] tile_cnt_o,

    // TILE FETCH AND RASTER
    output logic      fetch_job_valid_o,
    input  logic      fetch_job_ready_i,
    output tile_job_t fetch_job_o,
    output logic      fetch_resume_valid_o,
    input  logic      fetch_resume_ready_i,
    output slot_t     fetch_resume_slot_o,
    output resume_t   fetch_resume_o,
    output logic      raster_go_o,
    output slot_t     raster_slot_o,
    input  logic      raster_done_i,
    input  slot_t     raster_done_slot_i,
    input  logic      raster_done_cut_i,
    input  resume_t   raster_done_resume_i,
    input  logic      raster_block_i,
    input  slot_t     raster_block_slot_i,
    output logic      preempt_valid_o,
    output slot_t     preempt_slot_o,
    input  logic      fetch_done_i,
    input  slot_t     fetch_done_slot_i,

    // TILE BUFFER
    output logic                       prep_valid_o,
    input  logic                       prep_ready_i,
    output tile_job_t                  prep_o,
    input  logic                       prep_done_i,
    input  slot_t                      prep_done_slot_i,
    output logic                       prep_drop_o,
    output slot_t                      prep_drop_slot_o,
    output logic                       store_valid_o,
    input  logic                       store_ready_i,
    output slot_t                      store_o,
    output logic                       store_discard_o,
    output logic                       store_save_o,
    output resume_t                    store_resume_o,
    input  logic                       store_sent_i,
    input  slot_t                      store_sent_slot_i,
    input  logic                       store_acked_i,
    input  ctx_t                       store_acked_ctx_i,
    input  logic        [NumSlots-1:0] slot_idle_i,
    output slot_state_e [NumSlots-1:0] slot_state_o,
    output tile_job_t   [NumSlots-1:0] slot_job_o,

    // TEXTURE UNITS
    output logic tex_pass_valid_o,
    output ctx_t tex_pass_ctx_o,
    output addr_t tex_pass_desc_o,
    output logic [NumContexts-1:0] ctx_exempt_o
);

  `include "chr_assert.svh"

  localparam int unsigned MaxOpen = 3;  // passes accepted and not ended, per context
  localparam int unsigned SeqWidth = $clog2(MaxOpen);  // sequence numbers count modulo MaxOpen
  // A context holds at most a tile in each slot and one next tile, and takes no new tile
  // while one waits, so the waiting store never overflows.
  localparam int unsigned Waiting = NumSlots + 1;

  // Ready outputs stay low until the first clock after reset.
  logic active_d, active_q;

  assign active_d = 1'b1;

  // SLOTS
  slot_state_e [NumSlots-1:0] state;
  tile_job_t [NumSlots-1:0] job;
  logic [NumSlots-1:0][SeqWidth-1:0] seq;  // pass sequence number of the tile
  logic [NumSlots-1:0] prep_sent;
  logic [NumSlots-1:0] prepared;
  logic [NumSlots-1:0] store_asked;  // store loaded into the output
  logic [NumSlots-1:0] guard;  // protected until its first block
  logic [NumSlots-1:0] keep;  // restarted, protected until raster_done
  logic [NumSlots-1:0] stopped;  // preempted in RASTER
  logic [NumSlots-1:0] restart;  // stopped without a save area, granted again from its start
  logic [NumSlots-1:0] hold;  // suspended in place
  logic [NumSlots-1:0] progress;  // a block rasterized since its feed began
  logic [NumSlots-1:0] suspend_want;  // ahead of a priority tile, suspended unless stopped
  logic [NumSlots-1:0] suspend_ok;
  slot_t fetch_resume_slot;
  resume_t [NumSlots-1:0] resume;
  slot_t last_grant;  // youngest granted slot
  logic fed;
  slot_t fed_slot;
  logic fed_end;
  logic [NumSlots-1:0] pre_valid;  // next tile of a busy slot
  tile_job_t [NumSlots-1:0] pre_job;
  logic [NumSlots-1:0][SeqWidth-1:0] pre_seq;
  logic [NumSlots-1:0] pre_guard;
  logic [NumSlots-1:0] pre_keep;
  logic fetch_valid;
  slot_t fetch_slot;
  logic fetch_pre;  // the job waiting for tile fetch is a next tile
  logic prep_valid;
  slot_t prep_slot;
  logic store_valid;
  slot_t store_slot;
  logic store_discard;
  logic store_save;
  ctx_t [NumSlots-1:0] slot_ctx;
  ctx_t [NumSlots-1:0] pre_ctx;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_ctx
    assign slot_ctx[s] = job[s].pass.ctx;
    assign pre_ctx[s]  = pre_job[s].pass.ctx;
  end

  // CONTEXTS
  logic [NumContexts-1:0] iter_valid;
  logic [NumContexts-1:0][SeqWidth-1:0] iter_seq;
  logic [NumContexts-1:0][SeqWidth-1:0] old_seq;  // oldest open pass
  logic [NumContexts-1:0] open_any;  // passes accepted, not ended
  logic [NumContexts-1:0] tex_pend;
  logic [NumContexts-1:0] stores_idle;  // every store acknowledged
  logic [NumContexts-1:0] halt;
  tile_job_t iter_job;

  // Tiles taken back from their slots, granted again before the context's other tiles.
  // Entry 0 is granted first.
  logic [NumContexts-1:0][Waiting-1:0] wait_valid;
  logic [NumContexts-1:0] wait_head_restore;
  logic [NumContexts-1:0] wait_held;  // a restore waits
  logic [NumContexts-1:0] behind;  // tiles of the oldest pass wait to be granted again
  logic [SeqWidth-1:0] wait_seq;  // of the granted context's entry 0
  tile_job_t wait_job;
  logic wait_keep;  // of the granted context's entry 0
  pass_t wait_pass;

  // RASTER SLOTS
  logic [NumSlots-1:0] in_raster;
  logic [NumContexts-1:0] raster_mask;

  always_comb begin
    raster_mask = '0;
    for (int s = 0; s < NumSlots; s++) begin
      in_raster[s] = state[s] == SLOT_RASTER;
      if (in_raster[s]) begin
        raster_mask[slot_ctx[s]] = 1'b1;
      end
    end
  end

  assign raster_go_o   = fed;
  assign raster_slot_o = fed_slot;

  // REGISTERED CONFIGURATION
  // The register file drives these fields from far away. A write takes
  // effect one clock later.
  ctx_cfg_t [NumContexts-1:0] grant_cfg_d;
  /* verilator lint_off UNUSEDSIGNAL */  // weight, priority and burst fields only
  ctx_cfg_t [NumContexts-1:0] grant_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumContexts-1:0] prio_d, prio_q;
  logic [NumContexts-1:0] can_save_d, can_save_q;  // SAVE_SIZE holds a saved tile

  always_comb begin
    grant_cfg_d = '0;
    for (int c = 0; c < NumContexts; c++) begin
      grant_cfg_d[c].enable = cfg_i[c].enable;
      grant_cfg_d[c].priority_ctx = cfg_i[c].priority_ctx;
      grant_cfg_d[c].weight = cfg_i[c].weight;
      grant_cfg_d[c].prio_burst = cfg_i[c].prio_burst;
      prio_d[c] = cfg_i[c].priority_ctx;
      can_save_d[c] = cfg_i[c].save_size >= addr_t'(SaveAreaBytes);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_cfg_q <= '0;
      prio_q <= '0;
      can_save_q <= '0;
    end else begin
      grant_cfg_q <= grant_cfg_d;
      prio_q <= prio_d;
      can_save_q <= can_save_d;
    end
  end

  // GRANT
  logic [NumContexts-1:0] stopping;  // a preempted tile has not finished its save
  logic [NumContexts-1:0] wait_ready;
  logic [NumContexts-1:0] eligible;
  logic [NumContexts-1:0] prio_ready;
  logic [NumContexts-1:0] grant_set;
  logic owed_d, owed_q;  // the next grant goes to a priority context
  logic  grant_valid;
  ctx_t  grant_ctx;
  logic  free_any;
  slot_t free_slot;
  logic  take;
  logic  take_wait;
  logic  move_now;  // a next tile moves to the other slot
  slot_t move_to;

  always_comb begin
    stopping = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (stopped[s] && (state[s] != SLOT_FREE)) begin
        stopping[slot_ctx[s]] = 1'b1;
      end
    end
  end

  // A context is not stopped twice while its save area still holds a tile,
  // which lasts until the restore has been prepared.
  logic [NumContexts-1:0] saved_held;

  always_comb begin
    saved_held = wait_held;
    for (int s = 0; s < NumSlots; s++) begin
      if ((state[s] == SLOT_PREPARE) && job[s].restore) begin
        saved_held[slot_ctx[s]] = 1'b1;
      end
      if (pre_valid[s] && pre_job[s].restore) begin
        saved_held[pre_ctx[s]] = 1'b1;
      end
    end
  end

  // A context holds one protected tile of its oldest pass at a time, so that
  // a priority tile finds a slot whose tile can be dropped, stopped or
  // suspended. A protected tile of a younger pass waits for the older pass,
  // so it holds nothing back. A restarted tile is suspended rather than
  // stopped and keeps its slot, so until its raster_done no tile taken back
  // from any context is granted beside it.
  logic [NumContexts-1:0] running;  // a tile of the context is past PREPARE
  logic [NumContexts-1:0] guarded;  // the context holds a protected tile
  logic restarted;  // a restarted tile holds a slot or waits as a next tile

  always_comb begin
    running = '0;
    guarded = '0;
    restarted = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if ((state[s] != SLOT_FREE) && (state[s] != SLOT_PREPARE)) begin
        running[slot_ctx[s]] = 1'b1;
      end
      if (((state[s] != SLOT_FREE) && keep[s]) || (pre_valid[s] && pre_keep[s])) begin
        restarted = 1'b1;
      end
      if ((state[s] != SLOT_FREE) && guard[s] && !keep[s] && (seq[s] == old_seq[slot_ctx[s]])) begin
        guarded[slot_ctx[s]] = 1'b1;
      end
      if (pre_valid[s] && pre_guard[s] && (pre_seq[s] == old_seq[pre_ctx[s]])) begin
        guarded[pre_ctx[s]] = 1'b1;
      end
    end
  end

  // A restore waits for every write response of its save, and for the other
  // tiles of its context to leave the slots, so that the slot beside it stays
  // free for a priority tile while the restore reads.
  for (genvar c = 0; c < NumContexts; c++) begin : g_eligible
    assign wait_ready[c] = !guarded[c] && !restarted &&
        (!wait_head_restore[c] || (stores_idle[c] && !running[c]));
    assign eligible[c] = !halt[c] && !ctx_reset_i[c] && !stopping[c] &&
        (wait_valid[c][0] ? wait_ready[c] : iter_valid[c]);
  end

  assign prio_ready = eligible & prio_q;

  // Only the slot that the feed left last takes a next tile, and only one
  // next tile waits at a time. The older slot can be held in DRAIN or STORE
  // by its own context for as long as that context is regulated or stalled.
  // No next tile is given while a priority tile waits in PREPARE, even in the
  // clock before the need is registered, because a tile with a next tile is
  // never suspended for it.
  logic need_feed_d, need_feed_q;  // a priority tile waits in PREPARE
  logic [NumSlots-1:0] pre_open;  // can take a next tile
  logic pre_any;
  slot_t pre_slot;
  slot_t unfed_slot;
  slot_t target;

  // A priority tile goes to the slot that is likely to free first, and never
  // to a slot whose tile can still be stopped or suspended for it, restarted
  // tiles included. The stop comes first, because its pulse would also drop
  // the next tile at tile fetch, and a tile with a next tile is not
  // suspended. The rasterizer's lanes pass quads in feed order, so of two
  // slots in the same state the older tile frees first, stopped or not.
  logic [NumSlots-1:0] victim_ctx;  // holds a tile of a context that can be preempted
  logic [NumSlots-1:0] prio_open;
  logic [NumSlots-1:0][1:0] prio_rank;
  logic prio_pre_any;
  slot_t prio_pre_slot;
  slot_t older_slot;
  logic grant_prio;
  logic next_any;  // the granted context's tile can be a next tile
  slot_t next_slot;

  assign unfed_slot = fed ? (slot_t'(NumSlots - 1) - fed_slot) : fed_slot;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    pre_any   = 1'b0;
    pre_slot  = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      pre_open[s] = (pre_valid == '0) && (unfed_slot == slot_t'(s)) && !hold[s] &&
          !suspend_want[s] && !need_feed_d &&
          ((state[s] == SLOT_RASTER) || (state[s] == SLOT_DRAIN) ||
           (state[s] == SLOT_STORE));
      if ((state[s] == SLOT_FREE) && !pre_valid[s]) begin
        free_any  = 1'b1;
        free_slot = slot_t'(s);
      end
      if (pre_open[s]) begin
        pre_any  = 1'b1;
        pre_slot = slot_t'(s);
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_prio_open
    assign victim_ctx[s] = !prio_q[slot_ctx[s]] && !halt[slot_ctx[s]] &&
        !ctx_reset_i[slot_ctx[s]];
    assign prio_open[s] = (pre_valid == '0) && !(fed && (fed_slot == slot_t'(s))) && !hold[s] &&
        !suspend_want[s] &&
        ((stopped[s] && (state[s] != SLOT_FREE)) || (state[s] == SLOT_DRAIN) ||
         (state[s] == SLOT_STORE) || ((state[s] == SLOT_RASTER) && !victim_ctx[s]));
    assign prio_rank[s] = (state[s] == SLOT_STORE) ? 2'd2 : (state[s] == SLOT_DRAIN) ? 2'd1 :
        2'd0;
  end

  assign older_slot = slot_t'(NumSlots - 1) - fed_slot;

  always_comb begin
    prio_pre_any  = prio_open != '0;
    prio_pre_slot = older_slot;
    if (!prio_open[older_slot] || (prio_open[fed_slot] &&
        (prio_rank[fed_slot] > prio_rank[older_slot]))) begin
      prio_pre_slot = fed_slot;
    end
  end

  assign grant_prio = prio_q[grant_ctx];
  assign next_any = grant_prio ? prio_pre_any : pre_any;
  assign next_slot = grant_prio ? prio_pre_slot : pre_slot;
  assign target = free_any ? free_slot : next_slot;

  // While no slot is free, a ready priority tile takes the next tile, which
  // would otherwise go to another context and be taken back at once.
  assign grant_set = ((owed_q || !free_any) && (prio_ready != '0)) ? prio_ready : eligible;

  // The grant's choice is a clock old, so it is checked against the current set.
  assign take = active_q && grant_valid && grant_set[grant_ctx] && (free_any || next_any) &&
      !fetch_valid && !move_now;
  assign take_wait = wait_valid[grant_ctx][0];

  chr_ctx_sched_grant u_grant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (grant_cfg_q),
      .eligible_i   (grant_set),
      .raster_mask_i(raster_mask),
      .grant_valid_o(grant_valid),
      .grant_ctx_o  (grant_ctx),
      .take_i       (take)
  );

  // Tile of the granted context
  tile_job_t grant_job;

  always_comb begin
    grant_job = iter_job;
    if (take_wait) begin
      grant_job = wait_job;
    end
    grant_job.slot = target;
  end

  // PREPARE ORDER
  // Tiles enter RASTER in grant order, a next tile still waiting for its
  // slot included. With two slots the older of two waiting tiles is the one
  // not granted last.
  // An older tile held for its previous pass is passed only by a priority
  // tile, by a tile of its own context, or while its context has dropped or
  // saved tiles of that previous pass to grant again. Those need this slot
  // before the held tile can start.
  logic [NumSlots-1:0] in_prepare;
  logic [NumSlots-1:0] waiting;  // granted, not yet in RASTER
  logic [NumSlots-1:0] blocked;  // held until an older pass of its context ends
  ctx_t [NumSlots-1:0] waiting_ctx;
  logic [NumSlots-1:0] oldest_prepare;
  logic [NumSlots-1:0] feed_ok;

  logic [NumSlots-1:0] refeed_ok;

  for (genvar s = 0; s < NumSlots; s++) begin : g_prepare
    assign in_prepare[s] = state[s] == SLOT_PREPARE;
    assign waiting[s] = in_prepare[s] || pre_valid[s];
    assign waiting_ctx[s] = pre_valid[s] ? pre_ctx[s] : slot_ctx[s];
    assign blocked[s] = waiting[s] && (pre_valid[s] ? (pre_seq[s] != old_seq[pre_ctx[s]]) :
        (seq[s] != old_seq[slot_ctx[s]]));
    assign oldest_prepare[s] = in_prepare[s] && !hold[NumSlots-1-s] &&
        (!waiting[NumSlots-1-s] || (slot_t'(s) != last_grant));
    assign feed_ok[s] = oldest_prepare[s] || (in_prepare[s] && blocked[NumSlots-1-s] &&
        (prio_q[slot_ctx[s]] || (waiting_ctx[NumSlots-1-s] == slot_ctx[s]) ||
         behind[waiting_ctx[NumSlots-1-s]])) ||
        (in_prepare[s] && prio_q[slot_ctx[s]] && pre_valid[NumSlots-1-s] &&
         !prio_q[pre_ctx[NumSlots-1-s]]) ||
        (in_prepare[s] && hold[NumSlots-1-s] && (prio_q[slot_ctx[s]] || halt[slot_ctx[s]]));

    // A suspended tile resumes after the priority tile beside it has been fed.
    assign refeed_ok[s] = halt[slot_ctx[s]] || !((in_prepare[NumSlots-1-s] &&
        prio_q[slot_ctx[NumSlots-1-s]] && !halt[slot_ctx[NumSlots-1-s]]) ||
        (pre_valid[NumSlots-1-s] && prio_q[pre_ctx[NumSlots-1-s]] &&
         !halt[pre_ctx[NumSlots-1-s]]));
  end

  // PREEMPTION
  // The need of a priority context is registered, so a victim is chosen one
  // clock after it arises. A slot is dropped only once its job has been
  // handed to tile fetch and no preparation request for it is waiting.
  logic need_slot_d, need_slot_q;  // a priority tile is ready and no slot is free
  logic need_pass_d, need_pass_q;  // ... or was fed last and has no block yet
  logic need_next_d, need_next_q;  // ... or waits as the next tile of the slot fed last
  logic [NumSlots-1:0] doomed_d, doomed_q;  // to be dropped once it can be
  logic [NumSlots-1:0] exposed;
  logic [NumSlots-1:0] drop_ok;
  logic [NumSlots-1:0] pre_drop_ok;
  logic [NumSlots-1:0] stop_ok;
  logic suspend_now;
  logic drop_now;
  logic pre_now;
  logic stop_now;
  logic short;  // a priority tile needs a slot and none is free
  slot_t victim;

  assign short = need_slot_q && !free_any && !prio_pre_any;

  always_comb begin
    need_feed_d = 1'b0;
    need_pass_d = 1'b0;
    need_next_d = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (in_prepare[s] && prio_q[slot_ctx[s]] && !halt[slot_ctx[s]]) begin
        need_feed_d = 1'b1;
      end
      if ((in_prepare[s] || (in_raster[s] && !progress[s] && (fed_slot == slot_t'(s)))) &&
          prio_q[slot_ctx[s]] && !halt[slot_ctx[s]]) begin
        need_pass_d = 1'b1;
      end
      if (pre_valid[s] && in_raster[s] && (fed_slot == slot_t'(s)) && prio_q[pre_ctx[s]] &&
          !halt[pre_ctx[s]]) begin
        need_next_d = 1'b1;
      end
    end
  end

  assign need_slot_d = (prio_ready != '0) && !free_any && !prio_pre_any;

  // A protected tile that waits in PREPARE for an older pass of its context
  // has loaded nothing, so it can be dropped again.
  for (genvar s = 0; s < NumSlots; s++) begin : g_victim
    assign exposed[s] = !prio_q[slot_ctx[s]] && !halt[slot_ctx[s]] && !ctx_reset_i[slot_ctx[s]] &&
        (!guard[s] || (in_prepare[s] && (seq[s] != old_seq[slot_ctx[s]])));
    assign drop_ok[s] = exposed[s] && in_prepare[s] && !(fetch_valid && (fetch_slot == slot_t'(s))) &&
        !(prep_valid && (prep_slot == slot_t'(s))) &&
        (short || (need_feed_q && oldest_prepare[s]) || doomed_q[s]);

    // A tile whose PRIM_END has been sent stops only in the rasterizer, and
    // only to free its slot. The pulse also drops its next tile at tile fetch,
    // which must hold that job already. A context with a save area holds one
    // saved tile at a time.
    assign stop_ok[s] = exposed[s] && in_raster[s] && !stopped[s] && !hold[s] &&
        ((fed && (fed_slot == slot_t'(s)) && (short || need_feed_q)) ||
         (!(fed && (fed_slot == slot_t'(s))) && short && !(fetch_valid && (fetch_slot == slot_t'(s))) &&
          !(pre_valid[s] && (prio_q[pre_ctx[s]] || pre_guard[s])))) &&
        (!can_save_q[slot_ctx[s]] || (!stopping[slot_ctx[s]] && !saved_held[slot_ctx[s]]));

    // A next tile is taken back only once the rasterizer is done with its
    // slot, because the preempt pulse also reaches the rasterizer.
    // It is also taken back, whatever the need, when its context has since
    // had an older tile stopped or dropped, so that tile is granted first.
    assign pre_drop_ok[s] = pre_valid[s] && !halt[pre_ctx[s]] && !ctx_reset_i[pre_ctx[s]] &&
        ((state[s] == SLOT_DRAIN) || (state[s] == SLOT_STORE) || (state[s] == SLOT_FREE)) &&
        !(fetch_valid && fetch_pre && (fetch_slot == slot_t'(s))) &&
        ((short && !prio_q[pre_ctx[s]] && !pre_guard[s]) || stopping[pre_ctx[s]] ||
         (wait_valid[pre_ctx[s]][0] && !pre_guard[s]));
  end

  // SUSPENSION
  // A victim tile in RASTER ahead of a waiting priority tile that cannot be
  // stopped is suspended in place instead. It keeps its slot and bank, and
  // resumes at its resume point once the priority tile has been fed. It must
  // have rasterized a block since it was last fed, so that every suspension
  // follows progress. A tile with a next tile or with a job waiting for tile
  // fetch is left alone, because the pulse would drop that job. A priority
  // tile already fed is waited for only by a tile fed before it, whose
  // triangles are ahead of its own in the rasterizer. So is a priority next
  // tile of a slot still in RASTER, which frees only once the older tile's
  // triangles have passed.
  for (genvar s = 0; s < NumSlots; s++) begin : g_suspend
    assign suspend_want[s] = in_raster[s] && !stopped[s] && !hold[s] && progress[s] &&
        (need_feed_q || ((need_pass_q || need_next_q) && (fed_slot != slot_t'(s)))) &&
        !prio_q[slot_ctx[s]] && !halt[slot_ctx[s]] &&
        !ctx_reset_i[slot_ctx[s]] && !pre_valid[s] && !(fetch_valid && (fetch_slot == slot_t'(s)));
    assign suspend_ok[s] = suspend_want[s] && !stop_ok[s];
  end

  // NEXT TILE MOVE
  // A next tile moves to the other slot when that one frees first. Tile
  // fetch drops the job on the preempt pulse and takes it again for the new
  // slot. The pulse is safe only once the rasterizer is done with the old slot
  // or has stopped it already.
  // Restores wait for their own slot. A ready priority tile takes the free
  // slot first, unless the waiting next tile is a priority tile itself, which
  // is the older one. A moved tile is protected like a dropped one.
  logic [NumSlots-1:0] move_ok;

  for (genvar s = 0; s < NumSlots; s++) begin : g_move
    assign move_ok[s] = pre_valid[s] && !pre_drop_ok[s] &&
        ((state[s] == SLOT_DRAIN) || (state[s] == SLOT_STORE) || (in_raster[s] && stopped[s])) &&
        (state[NumSlots-1-s] == SLOT_FREE) && !pre_valid[NumSlots-1-s] && !fetch_valid &&
        !pre_job[s].restore && (prio_q[pre_ctx[s]] || (prio_ready == '0));
  end

  assign drop_now = active_q && (drop_ok != '0);
  assign pre_now = active_q && !drop_now && (pre_drop_ok != '0);
  assign stop_now = active_q && !drop_now && !pre_now && (stop_ok != '0);
  assign move_now = active_q && !drop_now && !pre_now && !stop_now && (move_ok != '0);
  assign suspend_now = active_q && !drop_now && !pre_now && !stop_now && !move_now &&
      (suspend_ok != '0);
  assign move_to = move_ok[0] ? slot_t'(1) : slot_t'(0);

  // A tile whose PRIM_END has been sent is stopped first, because its
  // triangles are ahead of the fed tile's in the rasterizer. The fed tile is
  // then suspended if its context cannot be stopped again.
  slot_t stop_slot;

  assign stop_slot = fed ? (stop_ok[unfed_slot] ? unfed_slot : fed_slot) :
      (stop_ok[0] && (!stop_ok[1] || !pre_valid[0])) ? slot_t'(0) : slot_t'(1);

  // The older tile goes first, so a context's waiting tiles stay in grant order.
  assign victim = drop_now ? ((drop_ok[0] && (!drop_ok[1] || oldest_prepare[0])) ? slot_t'(0) :
      slot_t'(1)) : pre_now ? (pre_drop_ok[0] ? slot_t'(0) : slot_t'(1)) :
      stop_now ? stop_slot : move_now ? (move_ok[0] ? slot_t'(0) : slot_t'(1)) :
      (suspend_ok[0] ? slot_t'(0) : slot_t'(1));

  // A drop for a slot dooms every other exposed tile in PREPARE as well, and
  // a stop dooms the younger tiles of its context, which must not rasterize
  // ahead of the saved one.
  // Otherwise a context could keep a younger tile in a slot while its older
  // one waits for a slot, and two such contexts would hold both slots.
  always_comb begin
    doomed_d = doomed_q;
    for (int s = 0; s < NumSlots; s++) begin
      if (drop_now && need_slot_q && exposed[s] && in_prepare[s]) begin
        doomed_d[s] = 1'b1;
      end
      if (stop_now && exposed[s] && in_prepare[s] && (slot_ctx[s] == slot_ctx[victim])) begin
        doomed_d[s] = 1'b1;
      end
      if (!in_prepare[s] || !exposed[s] || (drop_now && (victim == slot_t'(s)))) begin
        doomed_d[s] = 1'b0;
      end
    end
  end

  always_comb begin
    owed_d = owed_q;
    if ((drop_now || pre_now || stop_now) && need_slot_q) begin
      owed_d = 1'b1;
    end
    if ((take && prio_q[grant_ctx]) || (prio_ready == '0)) begin
      owed_d = 1'b0;
    end
  end

  // A tile may be prepared once its pass is the oldest open pass of its
  // context and the texture units have been told of that pass.
  logic [NumSlots-1:0] prep_want;
  logic prep_load;
  slot_t prep_pick;

  for (genvar s = 0; s < NumSlots; s++) begin : g_prep_want
    assign prep_want[s] = in_prepare[s] && !prep_sent[s] && !halt[slot_ctx[s]] &&
        open_any[slot_ctx[s]] && (seq[s] == old_seq[slot_ctx[s]]) &&
        !tex_pend[slot_ctx[s]] && !(drop_now && (victim == slot_t'(s)));
  end

  assign prep_load = active_q && (|prep_want) && !prep_valid;
  assign prep_pick = (prep_want[0] && (oldest_prepare[0] || !prep_want[1])) ? slot_t'(0) :
      slot_t'(1);

  // STORE CHOICE
  logic [NumSlots-1:0] store_want;
  logic store_load;
  slot_t store_pick;
  logic store_take;

  for (genvar s = 0; s < NumSlots; s++) begin : g_store_want
    assign store_want[s] = (state[s] == SLOT_STORE) && !store_asked[s];
  end

  assign store_load = active_q && (|store_want) && !store_valid;
  // The slot fed last holds the younger tile.
  assign store_pick = (store_want[0] && (!store_want[1] || (fed_slot != slot_t'(0)))) ?
      slot_t'(0) : slot_t'(1);
  assign store_take = store_valid && store_ready_i;

  // PASS END
  // The oldest open pass ends once all its tiles are granted, none of them
  // is still ahead of its store handshake or waiting to be granted again,
  // and every store of the context has been acknowledged.
  logic [NumContexts-1:0] slot_holds;  // a slot holds a tile of the context
  logic [NumContexts-1:0] slot_old_open;  // a slot holds a tile of the oldest pass
  logic [NumContexts-1:0] old_tile_open;

  assign old_tile_open = slot_old_open | behind;

  // TILES TAKEN BACK
  // A stopped tile that left work is restored later.
  // The push waits a clock, because the slot's job is chosen by an input.
  // The context is stopping meanwhile, so it takes no grant before the push.
  logic save_push;
  logic save_cut_d, save_cut_q;
  slot_t save_slot_q;
  resume_t save_resume_q;

  assign save_cut_d = raster_done_i && raster_done_cut_i && !hold[raster_done_slot_i];
  assign save_push = save_cut_q && !halt[slot_ctx[save_slot_q]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      save_cut_q <= 1'b0;
    end else begin
      save_cut_q <= save_cut_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (save_cut_d) begin
      save_slot_q   <= raster_done_slot_i;
      save_resume_q <= raster_done_resume_i;
    end
  end

  // SLOT STATE MACHINE
  chr_ctx_sched_slot #(
      .SeqWidth(SeqWidth)
  ) u_slot (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .halt_i              (halt),
      .take_i              (take),
      .free_any_i          (free_any),
      .free_slot_i         (free_slot),
      .pre_slot_i          (next_slot),
      .target_i            (target),
      .grant_job_i         (grant_job),
      .grant_seq_i         (take_wait ? wait_seq : iter_seq[grant_ctx]),
      .grant_again_i       (take_wait),
      .grant_keep_i        (take_wait && wait_keep),
      .drop_now_i          (drop_now),
      .pre_now_i           (pre_now),
      .stop_now_i          (stop_now),
      .stop_restart_i      (!can_save_q[slot_ctx[victim]]),
      .move_now_i          (move_now),
      .move_to_i           (move_to),
      .suspend_now_i       (suspend_now),
      .victim_i            (victim),
      .pre_drop_ok_i       (pre_drop_ok),
      .prep_load_i         (prep_load),
      .prep_pick_i         (prep_pick),
      .feed_ok_i           (feed_ok),
      .refeed_ok_i         (refeed_ok),
      .store_load_i        (store_load),
      .store_pick_i        (store_pick),
      .fetch_job_ready_i   (fetch_job_ready_i),
      .fetch_resume_ready_i(fetch_resume_ready_i),
      .fetch_done_i        (fetch_done_i),
      .fetch_done_slot_i   (fetch_done_slot_i),
      .raster_done_i       (raster_done_i),
      .raster_done_slot_i  (raster_done_slot_i),
      .raster_done_cut_i   (raster_done_cut_i),
      .raster_done_resume_i(raster_done_resume_i),
      .raster_block_i      (raster_block_i),
      .raster_block_slot_i (raster_block_slot_i),
      .prep_ready_i        (prep_ready_i),
      .prep_done_i         (prep_done_i),
      .prep_done_slot_i    (prep_done_slot_i),
      .store_ready_i       (store_ready_i),
      .store_sent_i        (store_sent_i),
      .store_sent_slot_i   (store_sent_slot_i),
      .slot_idle_i         (slot_idle_i),
      .state_o             (state),
      .job_o               (job),
      .seq_o               (seq),
      .prep_sent_o         (prep_sent),
      .prepared_o          (prepared),
      .store_asked_o       (store_asked),
      .guard_o             (guard),
      .keep_o              (keep),
      .stopped_o           (stopped),
      .restart_o           (restart),
      .hold_o              (hold),
      .progress_o          (progress),
      .resume_o            (resume),
      .last_grant_o        (last_grant),
      .fed_o               (fed),
      .fed_slot_o          (fed_slot),
      .fed_end_o           (fed_end),
      .pre_valid_o         (pre_valid),
      .pre_job_o           (pre_job),
      .pre_seq_o           (pre_seq),
      .pre_guard_o         (pre_guard),
      .pre_keep_o          (pre_keep),
      .fetch_valid_o       (fetch_valid),
      .fetch_slot_o        (fetch_slot),
      .fetch_pre_o         (fetch_pre),
      .fetch_resume_valid_o(fetch_resume_valid_o),
      .fetch_resume_slot_o (fetch_resume_slot),
      .prep_valid_o        (prep_valid),
      .prep_slot_o         (prep_slot),
      .store_valid_o       (store_valid),
      .store_slot_o        (store_slot),
      .store_discard_o     (store_discard),
      .store_save_o        (store_save),
      .old_seq_i           (old_seq),
      .slot_holds_o        (slot_holds),
      .old_open_o          (slot_old_open),
      .exempt_o            (ctx_exempt_o)
  );

  // PASS BOOKKEEPING
  chr_ctx_sched_pass #(
      .SeqWidth(SeqWidth),
      .MaxOpen (MaxOpen)
  ) u_pass (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (active_q),
      .cfg_i            (cfg_i),
      .pass_valid_i     (pass_valid_i),
      .pass_ready_o     (pass_ready_o),
      .pass_i           (pass_i),
      .pass_done_o      (pass_done_o),
      .ctx_reset_i      (ctx_reset_i),
      .ctx_reset_done_o (ctx_reset_done_o),
      .ctx_busy_i       (ctx_busy_i),
      .fault_i          (fault_i),
      .fault_rec_o      (fault_rec_o),
      .halt_o           (halt),
      .tile_cnt_o       (tile_cnt_o),
      .grant_ctx_i      (grant_ctx),
      .advance_i        (take && !take_wait),
      .iter_valid_o     (iter_valid),
      .iter_seq_o       (iter_seq),
      .iter_job_o       (iter_job),
      .wait_seq_i       (wait_seq),
      .wait_pass_o      (wait_pass),
      .old_seq_o        (old_seq),
      .open_any_o       (open_any),
      .tex_pend_o       (tex_pend),
      .old_tile_open_i  (old_tile_open),
      .slot_holds_i     (slot_holds),
      .store_take_i     (store_take),
      .store_ctx_i      (slot_ctx[store_slot]),
      .store_counted_i  (!store_discard && !store_save),
      .store_acked_i    (store_acked_i),
      .store_acked_ctx_i(store_acked_ctx_i),
      .stores_idle_o    (stores_idle),
      .tex_pass_valid_o (tex_pass_valid_o),
      .tex_pass_ctx_o   (tex_pass_ctx_o),
      .tex_pass_desc_o  (tex_pass_desc_o)
  );

  // WAITING TILES
  chr_ctx_sched_wait #(
      .SeqWidth(SeqWidth),
      .Waiting (Waiting)
  ) u_wait (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (halt | ctx_reset_i),
      .head_ctx_i    (grant_ctx),
      .head_pass_i   (wait_pass),
      .head_job_o    (wait_job),
      .head_keep_o   (wait_keep),
      .pop_i         (take && take_wait),
      .save_i        (save_push),
      .save_restart_i(restart[save_slot_q]),
      .save_job_i    (job[save_slot_q]),
      .save_seq_i    (seq[save_slot_q]),
      .save_resume_i (save_resume_q),
      .drop_i        (drop_now || pre_now || (stop_now && pre_valid[victim])),
      .drop_job_i    (drop_now ? job[victim] : pre_job[victim]),
      .drop_seq_i    (drop_now ? seq[victim] : pre_seq[victim]),
      .drop_keep_i   (drop_now ? keep[victim] : pre_keep[victim]),
      .old_seq_i     (old_seq),
      .valid_o       (wait_valid),
      .head_seq_o    (wait_seq),
      .head_restore_o(wait_head_restore),
      .held_o        (wait_held),
      .behind_o      (behind)
  );


  // OUTPUTS
  assign fetch_job_valid_o = fetch_valid;
  assign fetch_job_o = fetch_pre ? pre_job[fetch_slot] : job[fetch_slot];
  assign fetch_resume_slot_o = fetch_resume_slot;
  assign fetch_resume_o = resume[fetch_resume_slot];
  assign prep_valid_o = prep_valid;
  assign prep_o = job[prep_slot];
  assign store_valid_o = store_valid;
  assign store_o = store_slot;
  assign store_discard_o = store_discard;
  assign store_save_o = store_save;
  assign store_resume_o = resume[store_slot];
  assign slot_state_o = state;
  assign slot_job_o = job;
  assign ctx_halt_o = halt;
  assign preempt_valid_o = drop_now || pre_now || stop_now || move_now || suspend_now;
  assign preempt_slot_o = victim;
  assign prep_drop_o = drop_now;
  assign prep_drop_slot_o = victim;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      owed_q <= 1'b0;
      need_slot_q <= 1'b0;
      need_feed_q <= 1'b0;
      need_pass_q <= 1'b0;
      need_next_q <= 1'b0;
      doomed_q <= '0;
    end else begin
      active_q <= active_d;
      owed_q <= owed_d;
      need_slot_q <= need_slot_d;
      need_feed_q <= need_feed_d;
      need_pass_q <= need_pass_d;
      need_next_q <= need_next_d;
      doomed_q <= doomed_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(fed_in_raster, fed |-> in_raster[fed_slot])
  `CHR_ASSERT(fed_not_done, fed && raster_done_i |-> (raster_done_slot_i != fed_slot) || fed_end)
  `CHR_ASSERT(fetch_done_fed, fetch_done_i |-> fed && (fetch_done_slot_i == fed_slot))
  `CHR_ASSERT(raster_done_in_raster, raster_done_i |-> (state[raster_done_slot_i] == SLOT_RASTER))
  `CHR_ASSERT(
      prep_done_expected,
      prep_done_i && !(drop_now && (victim == prep_done_slot_i)) |-> (in_prepare[prep_done_slot_i] && prep_sent[prep_done_slot_i] && !prepared[prep_done_slot_i]))
  `CHR_ASSERT(
      store_sent_expected,
      store_sent_i |-> ((state[store_sent_slot_i] == SLOT_STORE) && store_asked[store_sent_slot_i]))
  `CHR_ASSERT(fetch_job_stable,
              fetch_job_valid_o && !fetch_job_ready_i |=> fetch_job_valid_o && $stable(fetch_job_o))
  `CHR_ASSERT(prep_stable, prep_valid_o && !prep_ready_i |=> prep_valid_o && $stable(prep_o))
  `CHR_ASSERT(store_stable, store_valid_o && !store_ready_i |=> store_valid_o && $stable
                            ({store_o, store_discard_o, store_save_o, store_resume_o}))
  `CHR_ASSERT(victim_exposed, drop_now || stop_now |-> exposed[victim])
  `CHR_ASSERT(next_tile_not_rasterized, pre_now |-> !in_raster[victim])
  `CHR_ASSERT(one_saved_tile, stop_now && can_save_q[slot_ctx[victim]] |->
              !saved_held[slot_ctx[victim]] && !stopping[slot_ctx[victim]])
  `CHR_ASSERT(stop_in_raster, stop_now |-> in_raster[victim] && !stopped[victim])
  `CHR_ASSERT(stop_unfed_short, stop_now && !(fed && (victim == fed_slot)) |-> short)
  `CHR_ASSERT(stop_next_tile_sent, stop_now && pre_valid[victim] |->
              !(fetch_valid && (fetch_slot == victim)) && !prio_q[pre_ctx[victim]])
  `CHR_ASSERT(prio_next_tile_kept, take && !free_any && grant_prio |-> !stop_ok[target])
  `CHR_ASSERT(next_tile_sent_held, fetch_valid && fetch_pre |-> pre_valid[fetch_slot])
  `CHR_ASSERT(
      restore_after_ack,
      take && take_wait && grant_job.restore |-> stores_idle[grant_ctx] && !stopping[grant_ctx])
  `CHR_ASSERT(save_is_cut, store_valid_o && store_save_o |-> !store_discard_o)
  `CHR_ASSERT(save_push_stopping, save_push |-> stopping[slot_ctx[save_slot_q]] &&
              (state[save_slot_q] != SLOT_PREPARE))
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    `CHR_ASSERT(state_legal,
                state[s] inside {SLOT_FREE, SLOT_PREPARE, SLOT_RASTER, SLOT_DRAIN, SLOT_STORE})
    `CHR_ASSERT(step_legal,
                (state[s] != $past(
                    state[s]
                )) |-> ((($past(
                    state[s]
                ) == SLOT_FREE) && (state[s] == SLOT_PREPARE)) || (($past(
                    state[s]
                ) == SLOT_PREPARE) && (state[s] inside {SLOT_RASTER, SLOT_FREE})) || (($past(
                    state[s]
                ) == SLOT_RASTER) && (state[s] == SLOT_DRAIN)) || (($past(
                    state[s]
                ) == SLOT_DRAIN) && (state[s] == SLOT_STORE)) || (($past(
                    state[s]
                ) == SLOT_STORE) && (state[s] == SLOT_FREE))))
    `CHR_ASSERT(raster_prepared, (state[s] == SLOT_RASTER) |-> prepared[s])
    // A halted context's tile is never dropped, so a slot whose load has started stays in
    // PREPARE until the tile buffer has every beat of it, and none can reach the next job.
    `CHR_ASSERT(prepare_freed_by_drop, (state[s] == SLOT_FREE) && ($past(state[s]) == SLOT_PREPARE)
                |-> $past(drop_now && (victim == slot_t'(s))))
    `CHR_ASSERT(guard_held, guard[s] && (seq[s] == old_seq[slot_ctx[s]]) |->
                !((drop_now || stop_now) && (victim == slot_t'(s))))
    `CHR_ASSERT(next_tile_busy_slot, pre_valid[s] |-> (state[s] != SLOT_PREPARE))
    `CHR_ASSERT(held_without_next_tile, hold[s] |-> !pre_valid[s])
  end
  `CHR_ASSERT_KNOWN(raster_done_known, raster_done_i)
  `CHR_ASSERT_KNOWN(store_sent_known, store_sent_i)
  `CHR_ASSERT_KNOWN(fetch_done_known, fetch_done_i)
  `CHR_COVER(both_slots_busy, (state[0] != SLOT_FREE) && (state[NumSlots-1] != SLOT_FREE))
  `CHR_COVER(next_pass_waits, |(in_prepare & ~prep_sent))
  `CHR_COVER(two_in_raster, in_raster == '1)
  `CHR_COVER(slot_dropped, drop_now)
  `CHR_COVER(next_tile_dropped, pre_now)
  `CHR_COVER(next_tile_granted, take && !free_any)
  `CHR_COVER(slot_stopped, stop_now)
  `CHR_COVER(unfed_slot_stopped, stop_now && !(fed && (victim == fed_slot)))
  `CHR_COVER(stop_drops_next_tile, stop_now && pre_valid[victim])
  `CHR_COVER(tile_restarted, save_push && restart[save_slot_q])
  `CHR_COVER(priority_next_tile_moved, move_now && prio_q[pre_ctx[victim]])
  `CHR_COVER(tile_saved, store_take && store_save)
  `CHR_COVER(tile_restored, take && take_wait && grant_job.restore)

endmodule
