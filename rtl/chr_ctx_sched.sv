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
    output logic  tex_pass_valid_o,
    output ctx_t  tex_pass_ctx_o,
    output addr_t tex_pass_desc_o,
    output logic  [NumContexts-1:0] ctx_exempt_o
);

  `include "chr_assert.svh"


  localparam int unsigned OpenWidth = 2;
  localparam int unsigned MaxOpen = 3;  // passes accepted and not ended, per context
  localparam int unsigned SeqWidth = 2;
  localparam int unsigned StoreCountWidth = 4;
  localparam int unsigned Waiting = 2;  // dropped or saved tiles per context

  // Ready outputs stay low until the first clock after reset.
  logic active_d, active_q;

  assign active_d = 1'b1;

  // SLOT STATE
  slot_state_e [NumSlots-1:0] state_d, state_q;
  tile_job_t [NumSlots-1:0] job_d, job_q;
  logic [NumSlots-1:0][SeqWidth-1:0] seq_d, seq_q;  // pass sequence number of the tile
  logic [NumSlots-1:0] prep_sent_d, prep_sent_q;
  logic [NumSlots-1:0] prepared_d, prepared_q;
  logic [NumSlots-1:0] store_asked_d, store_asked_q;  // store loaded into the output
  logic [NumSlots-1:0] guard_d, guard_q;  // protected until its first block
  logic [NumSlots-1:0] stopped_d, stopped_q;  // preempted in RASTER
  logic [NumSlots-1:0] cut_d, cut_q;  // stopped with work left, store is a save
  resume_t [NumSlots-1:0] resume_d, resume_q;
  slot_t last_grant_d, last_grant_q;  // youngest granted slot
  ctx_t [NumSlots-1:0] slot_ctx;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_ctx
    assign slot_ctx[s] = job_q[s].pass.ctx;
  end

  // Fed slot
  logic fed_d, fed_q;
  slot_t fed_slot_d, fed_slot_q;

  // Next tile of a slot, granted once the slot's own PRIM_END has left tile
  // fetch, so that its table entry and stream are read while the slot drains
  // and stores. It enters PREPARE when the slot is free.
  logic [NumSlots-1:0] pre_valid_d, pre_valid_q;
  tile_job_t [NumSlots-1:0] pre_job_d, pre_job_q;
  logic [NumSlots-1:0][SeqWidth-1:0] pre_seq_d, pre_seq_q;
  logic [NumSlots-1:0] pre_guard_d, pre_guard_q;
  ctx_t [NumSlots-1:0] pre_ctx;

  for (genvar s = 0; s < NumSlots; s++) begin : g_pre_ctx
    assign pre_ctx[s] = pre_job_q[s].pass.ctx;
  end

  // CONTEXT STATE
  logic [NumContexts-1:0] iter_valid_d, iter_valid_q;
  pass_t [NumContexts-1:0] iter_pass_d, iter_pass_q;
  logic [NumContexts-1:0][7:0] tx_d, tx_q;
  logic [NumContexts-1:0][7:0] ty_d, ty_q;
  logic [NumContexts-1:0][15:0] index_d, index_q;  // tile index k of the next tile
  logic [NumContexts-1:0] half_d, half_q;  // second half of an RGBA16F tile next
  logic [NumContexts-1:0][SeqWidth-1:0] iter_seq_d, iter_seq_q;
  logic [NumContexts-1:0][OpenWidth-1:0] open_d, open_q;  // passes accepted, not ended
  logic [NumContexts-1:0][SeqWidth-1:0] old_seq_d, old_seq_q;  // oldest open pass
  addr_t [NumContexts-1:0][MaxOpen:0] desc_d, desc_q;  // TEX_DESC_BASE by sequence number
  logic [NumContexts-1:0] tex_pend_d, tex_pend_q;
  logic [NumContexts-1:0][StoreCountWidth-1:0] stores_d, stores_q;  // stores not acked
  logic [NumContexts-1:0] faulted_d, faulted_q;
  logic [NumContexts-1:0] reset_done_d, reset_done_q;
  logic [NumContexts-1:0] halt_d, halt_q;

  // Tiles taken back from their slots, granted again before the context's other tiles.
  // Entry 0 is granted first.
  logic [NumContexts-1:0][Waiting-1:0] wait_valid_d, wait_valid_q;
  tile_job_t [NumContexts-1:0][Waiting-1:0] wait_job_d, wait_job_q;
  logic [NumContexts-1:0][Waiting-1:0][SeqWidth-1:0] wait_seq_d, wait_seq_q;

  // OUTPUT REGISTERS
  logic fetch_valid_d, fetch_valid_q;
  slot_t fetch_slot_d, fetch_slot_q;
  logic fetch_pre_d, fetch_pre_q;  // the job waiting for tile fetch is a next tile
  logic prep_valid_d, prep_valid_q;
  slot_t prep_slot_d, prep_slot_q;
  logic store_valid_d, store_valid_q;
  slot_t store_slot_d, store_slot_q;
  logic store_discard_d, store_discard_q;
  logic store_save_d, store_save_q;
  logic tex_valid_d, tex_valid_q;
  ctx_t tex_ctx_d, tex_ctx_q;
  addr_t tex_desc_d, tex_desc_q;
  logic [NumContexts-1:0] pass_done_d, pass_done_q;
  logic [NumContexts-1:0] reset_pulse_d, reset_pulse_q;
  logic [NumContexts-1:0] tile_cnt_d, tile_cnt_q;
  fault_evt_t [NumContexts-1:0] fault_rec_d, fault_rec_q;

  // RASTER SLOTS
  logic [NumSlots-1:0] in_raster;
  logic [NumContexts-1:0] raster_mask;
  logic fed_end;

  always_comb begin
    raster_mask = '0;
    for (int s = 0; s < NumSlots; s++) begin
      in_raster[s] = state_q[s] == SLOT_RASTER;
      if (in_raster[s]) begin
        raster_mask[slot_ctx[s]] = 1'b1;
      end
    end
  end

  // Feeding ends once the slot's PRIM_END has left tile fetch. A stop in that
  // same clock still reaches the rasterizer, which then saves the tile.
  assign fed_end = fed_q && ((fetch_done_i && (fetch_done_slot_i == fed_slot_q)) ||
      (raster_done_i && (raster_done_slot_i == fed_slot_q)));

  assign raster_go_o   = fed_q;
  assign raster_slot_o = fed_slot_q;

  // REGISTERED CONFIGURATION
  // The register file drives these fields from far away. A write takes
  // effect one clock later.
  ctx_cfg_t [NumContexts-1:0] grant_cfg_d;
  /* verilator lint_off UNUSEDSIGNAL */  // weight, priority and burst fields only
  ctx_cfg_t [NumContexts-1:0] grant_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumContexts-1:0] prio_d, prio_q;
  logic [NumContexts-1:0] can_save_d, can_save_q;  // SAVE_SIZE holds a saved tile
  addr_t [NumContexts-1:0] save_base_d, save_base_q;

  always_comb begin
    grant_cfg_d = '0;
    for (int c = 0; c < NumContexts; c++) begin
      grant_cfg_d[c].enable = cfg_i[c].enable;
      grant_cfg_d[c].priority_ctx = cfg_i[c].priority_ctx;
      grant_cfg_d[c].weight = cfg_i[c].weight;
      grant_cfg_d[c].prio_burst = cfg_i[c].prio_burst;
      prio_d[c] = cfg_i[c].priority_ctx;
      can_save_d[c] = cfg_i[c].save_size >= addr_t'(SaveAreaBytes);
      save_base_d[c] = cfg_i[c].save_base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_cfg_q <= '0;
      prio_q <= '0;
      can_save_q <= '0;
      save_base_q <= '0;
    end else begin
      grant_cfg_q <= grant_cfg_d;
      prio_q <= prio_d;
      can_save_q <= can_save_d;
      save_base_q <= save_base_d;
    end
  end

  // GRANT
  logic [NumContexts-1:0] stopping;  // a preempted tile has not finished its save
  logic [NumContexts-1:0] wait_ready;
  logic [NumContexts-1:0] eligible;
  logic [NumContexts-1:0] prio_ready;
  logic [NumContexts-1:0] grant_set;
  logic owed_d, owed_q;  // the next grant goes to a priority context
  logic grant_valid;
  ctx_t grant_ctx;
  logic free_any;
  slot_t free_slot;
  logic take;
  logic take_wait;
  logic move_now;  // a next tile moves to the other slot
  slot_t move_to;

  always_comb begin
    stopping = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (stopped_q[s] && (state_q[s] != SLOT_FREE)) begin
        stopping[slot_ctx[s]] = 1'b1;
      end
    end
  end

  // A context is not stopped twice while its save area still holds a tile,
  // which lasts until the restore has been prepared.
  logic [NumContexts-1:0] saved_held;

  always_comb begin
    saved_held = '0;
    for (int c = 0; c < NumContexts; c++) begin
      for (int w = 0; w < Waiting; w++) begin
        if (wait_valid_q[c][w] && wait_job_q[c][w].restore) begin
          saved_held[c] = 1'b1;
        end
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if ((state_q[s] == SLOT_PREPARE) && job_q[s].restore) begin
        saved_held[slot_ctx[s]] = 1'b1;
      end
      if (pre_valid_q[s] && pre_job_q[s].restore) begin
        saved_held[pre_ctx[s]] = 1'b1;
      end
    end
  end

  // A restore waits for every write response of its save.
  for (genvar c = 0; c < NumContexts; c++) begin : g_eligible
    assign wait_ready[c] = !wait_job_q[c][0].restore || (stores_q[c] == '0);
    assign eligible[c] = !halt_q[c] && !ctx_reset_i[c] && !stopping[c] &&
        (wait_valid_q[c][0] ? wait_ready[c] : iter_valid_q[c]);
  end

  assign prio_ready = eligible & prio_q;

  // Only the slot that the feed left last takes a next tile, and only one
  // next tile waits at a time. The older slot can be held in DRAIN or STORE
  // by its own context for as long as that context is regulated or stalled.
  logic [NumSlots-1:0] pre_open;  // can take a next tile
  logic pre_any;
  slot_t pre_slot;
  slot_t unfed_slot;
  slot_t target;

  assign unfed_slot = fed_q ? (slot_t'(NumSlots - 1) - fed_slot_q) : fed_slot_q;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    pre_any   = 1'b0;
    pre_slot  = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      pre_open[s] = (pre_valid_q == '0) && (unfed_slot == slot_t'(s)) &&
          ((state_q[s] == SLOT_RASTER) || (state_q[s] == SLOT_DRAIN) ||
           (state_q[s] == SLOT_STORE));
      if ((state_q[s] == SLOT_FREE) && !pre_valid_q[s]) begin
        free_any  = 1'b1;
        free_slot = slot_t'(s);
      end
      if (pre_open[s]) begin
        pre_any  = 1'b1;
        pre_slot = slot_t'(s);
      end
    end
  end

  assign target = free_any ? free_slot : pre_slot;

  // While no slot is free, a ready priority tile takes the next tile, which
  // would otherwise go to another context and be taken back at once.
  assign grant_set = ((owed_q || !free_any) && (prio_ready != '0)) ? prio_ready : eligible;

  // The grant's choice is a clock old, so it is checked against the current set.
  assign take = active_q && grant_valid && grant_set[grant_ctx] && (free_any || pre_any) &&
      !fetch_valid_q && !move_now;
  assign take_wait = wait_valid_q[grant_ctx][0];

  chr_ctx_sched_grant u_grant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (grant_cfg_q),
      .eligible_i    (grant_set),
      .raster_mask_i (raster_mask),
      .grant_valid_o (grant_valid),
      .grant_ctx_o   (grant_ctx),
      .take_i        (take)
  );

  // Tile of the granted context
  // An RGBA16F pass grants every tile twice, once per half.
  tile_job_t grant_job;
  logic grant_halves;
  logic grant_tile_done;
  logic grant_last;

  assign grant_halves = (iter_pass_q[grant_ctx].color_fmt == FMT_RGBA16F);
  assign grant_tile_done = !grant_halves || half_q[grant_ctx];
  assign grant_last = grant_tile_done &&
      (tx_q[grant_ctx] == iter_pass_q[grant_ctx].tiles_x - 1'b1) &&
      (ty_q[grant_ctx] == iter_pass_q[grant_ctx].tiles_y - 1'b1);

  always_comb begin
    grant_job = '0;
    grant_job.tx = tx_q[grant_ctx];
    grant_job.ty = ty_q[grant_ctx];
    grant_job.index = index_q[grant_ctx];
    grant_job.half = half_q[grant_ctx];
    grant_job.first_of_pass = (tx_q[grant_ctx] == '0) && (ty_q[grant_ctx] == '0) &&
        !half_q[grant_ctx];
    grant_job.last_of_pass = grant_last;
    grant_job.save_base = save_base_q[grant_ctx];
    grant_job.pass = iter_pass_q[grant_ctx];
    if (take_wait) begin
      grant_job = wait_job_q[grant_ctx][0];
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
  logic [NumContexts-1:0] behind;  // tiles of the oldest pass wait to be granted again
  logic [NumSlots-1:0] oldest_prepare;
  logic [NumSlots-1:0] feed_ok;

  always_comb begin
    behind = '0;
    for (int c = 0; c < NumContexts; c++) begin
      for (int w = 0; w < Waiting; w++) begin
        if (wait_valid_q[c][w] && (wait_seq_q[c][w] == old_seq_q[c])) begin
          behind[c] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_prepare
    assign in_prepare[s] = state_q[s] == SLOT_PREPARE;
    assign waiting[s] = in_prepare[s] || pre_valid_q[s];
    assign waiting_ctx[s] = pre_valid_q[s] ? pre_ctx[s] : slot_ctx[s];
    assign blocked[s] = waiting[s] && (pre_valid_q[s] ? (pre_seq_q[s] != old_seq_q[pre_ctx[s]]) :
        (seq_q[s] != old_seq_q[slot_ctx[s]]));
    assign oldest_prepare[s] = in_prepare[s] &&
        (!waiting[NumSlots-1-s] || (slot_t'(s) != last_grant_q));
    assign feed_ok[s] = oldest_prepare[s] || (in_prepare[s] && blocked[NumSlots-1-s] &&
        (prio_q[slot_ctx[s]] || (waiting_ctx[NumSlots-1-s] == slot_ctx[s]) ||
         behind[waiting_ctx[NumSlots-1-s]])) ||
        (in_prepare[s] && prio_q[slot_ctx[s]] && pre_valid_q[NumSlots-1-s] &&
         !prio_q[pre_ctx[NumSlots-1-s]]);
  end

  // PREEMPTION
  // The need of a priority context is registered, so a victim is chosen one
  // clock after it arises. A slot is dropped only once its job has been
  // handed to tile fetch and no preparation request for it is waiting.
  logic need_slot_d, need_slot_q;  // a priority tile is ready and no slot is free
  logic need_feed_d, need_feed_q;  // a priority tile waits in PREPARE
  logic [NumSlots-1:0] doomed_d, doomed_q;  // to be dropped once it can be
  logic [NumSlots-1:0] exposed;
  logic [NumSlots-1:0] drop_ok;
  logic [NumSlots-1:0] pre_drop_ok;
  logic [NumSlots-1:0] stop_ok;
  logic drop_now;
  logic pre_now;
  logic stop_now;
  logic short;  // a priority tile needs a slot and none is free
  slot_t victim;

  assign short = need_slot_q && !free_any && !pre_any;

  always_comb begin
    need_feed_d = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (in_prepare[s] && prio_q[slot_ctx[s]] && !halt_q[slot_ctx[s]]) begin
        need_feed_d = 1'b1;
      end
    end
  end

  assign need_slot_d = (prio_ready != '0) && !free_any && !pre_any;

  for (genvar s = 0; s < NumSlots; s++) begin : g_victim
    assign exposed[s] = !prio_q[slot_ctx[s]] && !halt_q[slot_ctx[s]] && !ctx_reset_i[slot_ctx[s]] &&
        !guard_q[s];
    assign drop_ok[s] = exposed[s] && in_prepare[s] && !(fetch_valid_q && (fetch_slot_q == slot_t'(s))) &&
        !(prep_valid_q && (prep_slot_q == slot_t'(s))) &&
        (short || (need_feed_q && oldest_prepare[s]) || doomed_q[s]);
    assign stop_ok[s] = exposed[s] && in_raster[s] && fed_q && (fed_slot_q == slot_t'(s)) &&
        !stopping[slot_ctx[s]] && !saved_held[slot_ctx[s]] &&
        can_save_q[slot_ctx[s]] && (short || need_feed_q);

    // A next tile is taken back only once the rasterizer is done with its
    // slot, because the preempt pulse also reaches the rasterizer.
    // It is also taken back, whatever the need, when its context has since
    // had an older tile stopped or dropped, so that tile is granted first.
    assign pre_drop_ok[s] = pre_valid_q[s] && !halt_q[pre_ctx[s]] && !ctx_reset_i[pre_ctx[s]] &&
        ((state_q[s] == SLOT_DRAIN) || (state_q[s] == SLOT_STORE) || (state_q[s] == SLOT_FREE)) &&
        !(fetch_valid_q && fetch_pre_q && (fetch_slot_q == slot_t'(s))) &&
        ((short && !prio_q[pre_ctx[s]] && !pre_guard_q[s]) || stopping[pre_ctx[s]] ||
         (wait_valid_q[pre_ctx[s]][0] && !pre_guard_q[s]));
  end

  // NEXT TILE MOVE
  // A next tile moves to the other slot when that one frees first. Tile
  // fetch drops the job on the preempt pulse and takes it again for the new
  // slot. The pulse is safe only once the rasterizer is done with the old slot.
  // Restores and priority tiles wait for their own slot, and a ready priority
  // tile takes the free slot first. A moved tile is protected like a dropped one.
  logic [NumSlots-1:0] move_ok;

  for (genvar s = 0; s < NumSlots; s++) begin : g_move
    assign move_ok[s] = pre_valid_q[s] && !pre_drop_ok[s] &&
        ((state_q[s] == SLOT_DRAIN) || (state_q[s] == SLOT_STORE)) &&
        (state_q[NumSlots-1-s] == SLOT_FREE) && !pre_valid_q[NumSlots-1-s] && !fetch_valid_q &&
        !prio_q[pre_ctx[s]] && !pre_job_q[s].restore && (prio_ready == '0);
  end

  assign drop_now = active_q && (drop_ok != '0);
  assign pre_now = active_q && !drop_now && (pre_drop_ok != '0);
  assign stop_now = active_q && !drop_now && !pre_now && (stop_ok != '0);
  assign move_now = active_q && !drop_now && !pre_now && !stop_now && (move_ok != '0);
  assign move_to = move_ok[0] ? slot_t'(1) : slot_t'(0);
  // The older tile goes first, so a context's waiting tiles stay in grant order.
  assign victim = drop_now ? ((drop_ok[0] && (!drop_ok[1] || oldest_prepare[0])) ? slot_t'(0) :
      slot_t'(1)) : pre_now ? (pre_drop_ok[0] ? slot_t'(0) : slot_t'(1)) :
      stop_now ? fed_slot_q : (move_ok[0] ? slot_t'(0) : slot_t'(1));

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
    assign prep_want[s] = in_prepare[s] && !prep_sent_q[s] && !halt_q[slot_ctx[s]] &&
        (open_q[slot_ctx[s]] != '0) && (seq_q[s] == old_seq_q[slot_ctx[s]]) &&
        !tex_pend_q[slot_ctx[s]] && !(drop_now && (victim == slot_t'(s)));
  end

  assign prep_load = active_q && (|prep_want) && !prep_valid_q;
  assign prep_pick = (prep_want[0] && (oldest_prepare[0] || !prep_want[1])) ? slot_t'(0) :
      slot_t'(1);

  // STORE CHOICE
  logic [NumSlots-1:0] store_want;
  logic store_load;
  slot_t store_pick;
  logic store_take;

  for (genvar s = 0; s < NumSlots; s++) begin : g_store_want
    assign store_want[s] = (state_q[s] == SLOT_STORE) && !store_asked_q[s];
  end

  assign store_load = active_q && (|store_want) && !store_valid_q;
  // The slot fed last holds the younger tile.
  assign store_pick = (store_want[0] && (!store_want[1] || (fed_slot_q != slot_t'(0)))) ?
      slot_t'(0) : slot_t'(1);
  assign store_take = store_valid_q && store_ready_i;

  // PASS END
  // The oldest open pass ends once all its tiles are granted, none of them
  // is still ahead of its store handshake or waiting to be granted again,
  // and every store of the context has been acknowledged. Tiles of a
  // younger pass wait in PREPARE, so they cannot have stored yet.
  logic [NumContexts-1:0] pass_end;
  logic [NumContexts-1:0] slot_holds;  // a slot holds a tile of the context
  logic [NumContexts-1:0] old_tile_open;

  always_comb begin
    slot_holds = '0;
    old_tile_open = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (pre_valid_q[s]) begin
        slot_holds[pre_ctx[s]] = 1'b1;
        if (pre_seq_q[s] == old_seq_q[pre_ctx[s]]) begin
          old_tile_open[pre_ctx[s]] = 1'b1;
        end
      end
      if (state_q[s] != SLOT_FREE) begin
        slot_holds[slot_ctx[s]] = 1'b1;
        if ((seq_q[s] == old_seq_q[slot_ctx[s]]) && !((state_q[s] == SLOT_STORE) &&
            store_asked_q[s] && !(store_valid_q && (store_slot_q == slot_t'(s))))) begin
          old_tile_open[slot_ctx[s]] = 1'b1;
        end
      end
    end
    for (int c = 0; c < NumContexts; c++) begin
      for (int w = 0; w < Waiting; w++) begin
        if (wait_valid_q[c][w] && (wait_seq_q[c][w] == old_seq_q[c])) begin
          old_tile_open[c] = 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_pass_end
    assign pass_end[c] = (open_q[c] != '0) && !halt_q[c] && !ctx_reset_i[c] &&
        !(iter_valid_q[c] && (iter_seq_q[c] == old_seq_q[c])) && !old_tile_open[c] &&
        (stores_q[c] == '0);
  end

  // FAULT RECORD
  logic [NumContexts-1:0] fault_new;

  always_comb begin
    fault_new   = '0;
    fault_rec_d = '0;
    for (int c = 0; c < NumContexts; c++) begin
      for (int f = NumFaultSources - 1; f >= 0; f--) begin
        if (fault_i[f].valid && (fault_i[f].ctx == ctx_t'(c)) && !faulted_q[c] &&
            !ctx_reset_i[c]) begin
          fault_new[c]   = 1'b1;
          fault_rec_d[c] = fault_i[f];
        end
      end
    end
  end

  // CONTEXT RESET
  logic [NumContexts-1:0] reset_done;

  for (genvar c = 0; c < NumContexts; c++) begin : g_reset_done
    assign reset_done[c] = ctx_reset_i[c] && !reset_done_q[c] && halt_q[c] && !slot_holds[c] &&
        !ctx_busy_i[c] && (stores_q[c] == '0) && !tex_pend_q[c];
  end

  // TEXTURE PASS NOTICE
  logic tex_any;
  ctx_t tex_pick;

  always_comb begin
    tex_any  = 1'b0;
    tex_pick = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (tex_pend_q[c]) begin
        tex_any  = 1'b1;
        tex_pick = ctx_t'(c);
      end
    end
  end

  // CONTEXT UPDATE
  logic save_push;  // a stopped tile left work, so it will be restored
  ctx_t save_ctx;
  tile_job_t save_job;

  assign save_push = raster_done_i && raster_done_cut_i && !halt_q[slot_ctx[raster_done_slot_i]];
  assign save_ctx = slot_ctx[raster_done_slot_i];

  always_comb begin
    save_job = job_q[raster_done_slot_i];
    save_job.first_of_pass = 1'b0;
    save_job.restore = 1'b1;
    save_job.resume = raster_done_resume_i;
  end

  // Tile fetch has seen the pass's first tile already, so a job granted
  // again is never first of its pass.
  tile_job_t drop_job;
  ctx_t drop_ctx;
  logic [SeqWidth-1:0] drop_seq;

  always_comb begin
    drop_job = pre_now ? pre_job_q[victim] : job_q[victim];
    drop_job.first_of_pass = 1'b0;
  end

  assign drop_ctx = drop_job.pass.ctx;
  assign drop_seq = pre_now ? pre_seq_q[victim] : seq_q[victim];

  always_comb begin
    iter_valid_d = iter_valid_q;
    iter_pass_d = iter_pass_q;
    tx_d = tx_q;
    ty_d = ty_q;
    index_d = index_q;
    half_d = half_q;
    iter_seq_d = iter_seq_q;
    open_d = open_q;
    old_seq_d = old_seq_q;
    desc_d = desc_q;
    tex_pend_d = tex_pend_q;
    stores_d = stores_q;
    faulted_d = faulted_q | fault_new;
    reset_done_d = reset_done_q;
    wait_valid_d = wait_valid_q;
    wait_job_d = wait_job_q;
    wait_seq_d = wait_seq_q;
    pass_done_d = '0;
    reset_pulse_d = '0;
    tile_cnt_d = '0;
    tex_valid_d = 1'b0;
    tex_ctx_d = tex_ctx_q;
    tex_desc_d = tex_desc_q;

    // texture notice
    if (tex_any) begin
      tex_valid_d = 1'b1;
      tex_ctx_d = tex_pick;
      tex_desc_d = desc_q[tex_pick][old_seq_q[tex_pick]];
      tex_pend_d[tex_pick] = 1'b0;
    end

    // tile iterator
    if (take && !take_wait) begin
      half_d[grant_ctx] = !grant_tile_done;
      if (grant_last) begin
        iter_valid_d[grant_ctx] = 1'b0;
      end else if (grant_tile_done) begin
        index_d[grant_ctx] = index_q[grant_ctx] + 1'b1;
        if (tx_q[grant_ctx] == iter_pass_q[grant_ctx].tiles_x - 1'b1) begin
          tx_d[grant_ctx] = '0;
          ty_d[grant_ctx] = ty_q[grant_ctx] + 1'b1;
        end else begin
          tx_d[grant_ctx] = tx_q[grant_ctx] + 1'b1;
        end
      end
    end

    // waiting tiles
    if (take && take_wait) begin
      wait_valid_d[grant_ctx][0] = wait_valid_q[grant_ctx][1];
      wait_job_d[grant_ctx][0] = wait_job_q[grant_ctx][1];
      wait_seq_d[grant_ctx][0] = wait_seq_q[grant_ctx][1];
      wait_valid_d[grant_ctx][1] = 1'b0;
    end
    if (save_push) begin
      wait_valid_d[save_ctx][1] = wait_valid_d[save_ctx][0];
      wait_job_d[save_ctx][1] = wait_job_d[save_ctx][0];
      wait_seq_d[save_ctx][1] = wait_seq_d[save_ctx][0];
      wait_valid_d[save_ctx][0] = 1'b1;
      wait_job_d[save_ctx][0] = save_job;
      wait_seq_d[save_ctx][0] = seq_q[raster_done_slot_i];
    end
    if (drop_now || pre_now) begin
      if (wait_valid_d[drop_ctx][0]) begin
        wait_valid_d[drop_ctx][1] = 1'b1;
        wait_job_d[drop_ctx][1] = drop_job;
        wait_seq_d[drop_ctx][1] = drop_seq;
      end else begin
        wait_valid_d[drop_ctx][0] = 1'b1;
        wait_job_d[drop_ctx][0] = drop_job;
        wait_seq_d[drop_ctx][0] = drop_seq;
      end
    end

    // store counts
    // Every store handshake, a discarding one included, is acknowledged once.
    if (store_take) begin
      stores_d[slot_ctx[store_slot_q]]   = stores_d[slot_ctx[store_slot_q]] + 1'b1;
      tile_cnt_d[slot_ctx[store_slot_q]] = !store_discard_q && !store_save_q;
    end
    if (store_acked_i) begin
      stores_d[store_acked_ctx_i] = stores_d[store_acked_ctx_i] - 1'b1;
    end

    for (int c = 0; c < NumContexts; c++) begin
      logic [OpenWidth-1:0] open_left;
      logic [ SeqWidth-1:0] new_seq;

      // pass end
      open_left = open_q[c];
      if (pass_end[c]) begin
        pass_done_d[c] = 1'b1;
        open_left = open_q[c] - 1'b1;
        old_seq_d[c] = old_seq_q[c] + 1'b1;
        if (open_left != '0) begin
          tex_pend_d[c] = 1'b1;
        end
      end

      // pass accept
      new_seq   = old_seq_d[c] + SeqWidth'(open_left);
      open_d[c] = open_left;
      if (pass_valid_i[c] && pass_ready_o[c]) begin
        iter_valid_d[c] = 1'b1;
        iter_pass_d[c] = pass_i[c];
        tx_d[c] = '0;
        ty_d[c] = '0;
        index_d[c] = '0;
        half_d[c] = 1'b0;
        iter_seq_d[c] = new_seq;
        desc_d[c][new_seq] = pass_i[c].tex_desc_base;
        open_d[c] = open_left + 1'b1;
        if (open_left == '0) begin
          tex_pend_d[c] = 1'b1;
        end
      end

      // A fault or reset forgets the context's dropped and saved tiles.
      if (halt_q[c] || ctx_reset_i[c]) begin
        wait_valid_d[c] = '0;
      end

      // context reset
      if (ctx_reset_i[c]) begin
        iter_valid_d[c] = 1'b0;
        open_d[c] = '0;
        tex_pend_d[c] = 1'b0;
        if (reset_done[c]) begin
          reset_pulse_d[c] = 1'b1;
          reset_done_d[c] = 1'b1;
          faulted_d[c] = 1'b0;
        end
      end else begin
        reset_done_d[c] = 1'b0;
      end
    end

    halt_d = faulted_d | (ctx_reset_i & ~reset_done_d);
  end

  // The next pass is taken from chr_cmd in the clock that grants the last tile
  // of the current one, so the context stays eligible across the boundary.
  for (genvar c = 0; c < NumContexts; c++) begin : g_pass_ready
    assign pass_ready_o[c] = active_q && (open_q[c] < OpenWidth'(MaxOpen)) && !halt_q[c] &&
        !ctx_reset_i[c] &&
        (!iter_valid_q[c] || (take && !take_wait && (grant_ctx == ctx_t'(c)) && grant_last));
  end

  // A free slot opens with a granted tile, with its own next tile once tile
  // fetch holds it, or with the other slot's next tile moved to it.
  logic [NumSlots-1:0] enter_grant;
  logic [NumSlots-1:0] enter_own;
  logic [NumSlots-1:0] enter_move;

  for (genvar s = 0; s < NumSlots; s++) begin : g_enter
    assign enter_grant[s] = take && free_any && (free_slot == slot_t'(s));
    assign enter_own[s] = (state_q[s] == SLOT_FREE) && pre_valid_q[s] && !pre_drop_ok[s] &&
        !(fetch_valid_q && fetch_pre_q && (fetch_slot_q == slot_t'(s)));
    assign enter_move[s] = move_now && (move_to == slot_t'(s));
  end

  // SLOT UPDATE
  always_comb begin
    state_d = state_q;
    job_d = job_q;
    seq_d = seq_q;
    prep_sent_d = prep_sent_q;
    prepared_d = prepared_q;
    store_asked_d = store_asked_q;
    guard_d = guard_q;
    stopped_d = stopped_q;
    cut_d = cut_q;
    resume_d = resume_q;
    last_grant_d = last_grant_q;
    fed_d = fed_q && !fed_end;
    fed_slot_d = fed_slot_q;
    fetch_valid_d = fetch_valid_q && !fetch_job_ready_i;
    fetch_slot_d = fetch_slot_q;
    fetch_pre_d = fetch_pre_q;
    pre_valid_d = pre_valid_q;
    pre_job_d = pre_job_q;
    pre_seq_d = pre_seq_q;
    pre_guard_d = pre_guard_q;
    prep_valid_d = prep_valid_q && !prep_ready_i;
    prep_slot_d = prep_slot_q;
    store_valid_d = store_valid_q && !store_ready_i;
    store_slot_d = store_slot_q;
    store_discard_d = store_discard_q;
    store_save_d = store_save_q;

    // next tile of a busy slot
    if (take && !free_any) begin
      pre_valid_d[pre_slot] = 1'b1;
      pre_job_d[pre_slot] = grant_job;
      pre_seq_d[pre_slot] = take_wait ? wait_seq_q[grant_ctx][0] : iter_seq_q[grant_ctx];
      pre_guard_d[pre_slot] = take_wait;
    end

    if (take) begin
      last_grant_d = target;
      fetch_valid_d = 1'b1;
      fetch_slot_d = target;
      fetch_pre_d = !free_any;
    end
    if (pre_now) begin
      pre_valid_d[victim] = 1'b0;
    end
    if (move_now) begin
      pre_valid_d[victim] = 1'b0;
      last_grant_d = move_to;
      fetch_valid_d = 1'b1;
      fetch_slot_d = move_to;
      fetch_pre_d = 1'b0;
    end

    // FREE to PREPARE
    for (int s = 0; s < NumSlots; s++) begin
      if (enter_grant[s] || enter_own[s] || enter_move[s]) begin
        state_d[s] = SLOT_PREPARE;
        prep_sent_d[s] = 1'b0;
        prepared_d[s] = 1'b0;
        store_asked_d[s] = 1'b0;
        stopped_d[s] = 1'b0;
        cut_d[s] = 1'b0;
      end
      if (enter_grant[s]) begin
        job_d[s] = grant_job;
        seq_d[s] = take_wait ? wait_seq_q[grant_ctx][0] : iter_seq_q[grant_ctx];
        guard_d[s] = take_wait;
      end
      if (enter_own[s]) begin
        job_d[s] = pre_job_q[s];
        seq_d[s] = pre_seq_q[s];
        guard_d[s] = pre_guard_q[s];
        pre_valid_d[s] = 1'b0;
      end
      if (enter_move[s]) begin
        job_d[s] = pre_job_q[victim];
        job_d[s].slot = slot_t'(s);
        seq_d[s] = pre_seq_q[victim];
        guard_d[s] = 1'b1;
      end
    end

    // preparation
    if (prep_load) begin
      prep_valid_d = 1'b1;
      prep_slot_d = prep_pick;
      prep_sent_d[prep_pick] = 1'b1;
    end
    if (prep_done_i) begin
      prepared_d[prep_done_slot_i] = 1'b1;
    end

    // protection ends with the slot's first block
    if (raster_block_i) begin
      guard_d[raster_block_slot_i] = 1'b0;
    end

    for (int s = 0; s < NumSlots; s++) begin
      // A halted context's tile skips its preparation.
      if (in_prepare[s] && !prep_sent_q[s] && halt_q[slot_ctx[s]]) begin
        prep_sent_d[s] = 1'b1;
        prepared_d[s]  = 1'b1;
      end

      // PREPARE to RASTER
      // The job must have reached tile fetch, which may still be closing
      // a dropped job of the same slot.
      if (in_prepare[s] && prepared_q[s] && feed_ok[s] && (!fed_q || fed_end) &&
          !(fetch_valid_q && (fetch_slot_q == slot_t'(s))) &&
          !(drop_now && (victim == slot_t'(s)))) begin
        state_d[s] = SLOT_RASTER;
        fed_d = 1'b1;
        fed_slot_d = slot_t'(s);
      end

      // RASTER to DRAIN
      if (raster_done_i && (raster_done_slot_i == slot_t'(s)) && (state_q[s] == SLOT_RASTER)) begin
        state_d[s] = SLOT_DRAIN;
        cut_d[s] = raster_done_cut_i;
        resume_d[s] = raster_done_resume_i;
      end

      // DRAIN to STORE
      if ((state_q[s] == SLOT_DRAIN) && slot_idle_i[s]) begin
        state_d[s] = SLOT_STORE;
      end

      // STORE to FREE
      if (store_sent_i && (store_sent_slot_i == slot_t'(s)) && (state_q[s] == SLOT_STORE) &&
          store_asked_q[s] && !(store_valid_q && (store_slot_q == slot_t'(s)))) begin
        state_d[s] = SLOT_FREE;
        stopped_d[s] = 1'b0;
      end
    end

    // preemption
    if (drop_now) begin
      state_d[victim] = SLOT_FREE;
      guard_d[victim] = 1'b0;
    end
    if (stop_now) begin
      stopped_d[victim] = 1'b1;
    end

    // store request
    if (store_load) begin
      store_valid_d = 1'b1;
      store_slot_d = store_pick;
      store_discard_d = halt_q[slot_ctx[store_pick]];
      store_save_d = cut_q[store_pick] && !halt_q[slot_ctx[store_pick]];
      store_asked_d[store_pick] = 1'b1;
    end
  end

  // OUTPUTS
  // The exempt window ends when the save's last write beat is taken. Save
  // bursts still queued at the memory port carry their own exempt bit, and the
  // port lets the context's requests queued ahead of them go too, so later
  // requests of the context pay tokens again.
  logic [NumContexts-1:0] exempt;
  logic [NumSlots-1:0]    saving_d, saving_q;  // save taken, last beat not yet

  always_comb begin
    saving_d = saving_q;
    for (int s = 0; s < NumSlots; s++) begin
      if ((store_sent_i && (store_sent_slot_i == slot_t'(s))) || (state_q[s] == SLOT_FREE)) begin
        saving_d[s] = 1'b0;
      end
    end
    if (store_take && store_save_q) begin
      saving_d[store_slot_q] = 1'b1;
    end
  end

  always_comb begin
    exempt = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (stopped_q[s] || saving_q[s]) begin
        exempt[slot_ctx[s]] = 1'b1;
      end
    end
    if (stop_now) begin
      exempt[slot_ctx[victim]] = 1'b1;
    end
  end

  assign fetch_job_valid_o = fetch_valid_q;
  assign fetch_job_o = fetch_pre_q ? pre_job_q[fetch_slot_q] : job_q[fetch_slot_q];
  assign prep_valid_o = prep_valid_q;
  assign prep_o = job_q[prep_slot_q];
  assign store_valid_o = store_valid_q;
  assign store_o = store_slot_q;
  assign store_discard_o = store_discard_q;
  assign store_save_o = store_save_q;
  assign store_resume_o = resume_q[store_slot_q];
  assign slot_state_o = state_q;
  assign slot_job_o = job_q;
  assign tex_pass_valid_o = tex_valid_q;
  assign tex_pass_ctx_o = tex_ctx_q;
  assign tex_pass_desc_o = tex_desc_q;
  assign pass_done_o = pass_done_q;
  assign ctx_reset_done_o = reset_pulse_q;
  assign tile_cnt_o = tile_cnt_q;
  assign fault_rec_o = fault_rec_q;
  assign ctx_halt_o = halt_q;
  assign preempt_valid_o = drop_now || pre_now || stop_now || move_now;
  assign preempt_slot_o = victim;
  assign prep_drop_o = drop_now;
  assign prep_drop_slot_o = victim;
  assign ctx_exempt_o = exempt;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      state_q <= {NumSlots{SLOT_FREE}};
      seq_q <= '0;
      prep_sent_q <= '0;
      prepared_q <= '0;
      store_asked_q <= '0;
      guard_q <= '0;
      stopped_q <= '0;
      cut_q <= '0;
      last_grant_q <= '0;
      fed_q <= 1'b0;
      fed_slot_q <= '0;
      iter_valid_q <= '0;
      tx_q <= '0;
      ty_q <= '0;
      index_q <= '0;
      half_q <= '0;
      iter_seq_q <= '0;
      open_q <= '0;
      old_seq_q <= '0;
      tex_pend_q <= '0;
      stores_q <= '0;
      faulted_q <= '0;
      reset_done_q <= '0;
      halt_q <= '0;
      wait_valid_q <= '0;
      wait_seq_q <= '0;
      owed_q <= 1'b0;
      need_slot_q <= 1'b0;
      need_feed_q <= 1'b0;
      doomed_q <= '0;
      saving_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_slot_q <= '0;
      fetch_pre_q <= 1'b0;
      pre_valid_q <= '0;
      pre_seq_q <= '0;
      pre_guard_q <= '0;
      prep_valid_q <= 1'b0;
      prep_slot_q <= '0;
      store_valid_q <= 1'b0;
      store_slot_q <= '0;
      store_discard_q <= 1'b0;
      store_save_q <= 1'b0;
      tex_valid_q <= 1'b0;
      tex_ctx_q <= '0;
      tex_desc_q <= '0;
      pass_done_q <= '0;
      reset_pulse_q <= '0;
      tile_cnt_q <= '0;
      fault_rec_q <= '0;
    end else begin
      active_q <= active_d;
      state_q <= state_d;
      seq_q <= seq_d;
      prep_sent_q <= prep_sent_d;
      prepared_q <= prepared_d;
      store_asked_q <= store_asked_d;
      guard_q <= guard_d;
      stopped_q <= stopped_d;
      cut_q <= cut_d;
      last_grant_q <= last_grant_d;
      fed_q <= fed_d;
      fed_slot_q <= fed_slot_d;
      iter_valid_q <= iter_valid_d;
      tx_q <= tx_d;
      ty_q <= ty_d;
      index_q <= index_d;
      half_q <= half_d;
      iter_seq_q <= iter_seq_d;
      open_q <= open_d;
      old_seq_q <= old_seq_d;
      tex_pend_q <= tex_pend_d;
      stores_q <= stores_d;
      faulted_q <= faulted_d;
      reset_done_q <= reset_done_d;
      halt_q <= halt_d;
      wait_valid_q <= wait_valid_d;
      wait_seq_q <= wait_seq_d;
      owed_q <= owed_d;
      need_slot_q <= need_slot_d;
      need_feed_q <= need_feed_d;
      doomed_q <= doomed_d;
      saving_q <= saving_d;
      fetch_valid_q <= fetch_valid_d;
      fetch_slot_q <= fetch_slot_d;
      fetch_pre_q <= fetch_pre_d;
      pre_valid_q <= pre_valid_d;
      pre_seq_q <= pre_seq_d;
      pre_guard_q <= pre_guard_d;
      prep_valid_q <= prep_valid_d;
      prep_slot_q <= prep_slot_d;
      store_valid_q <= store_valid_d;
      store_slot_q <= store_slot_d;
      store_discard_q <= store_discard_d;
      store_save_q <= store_save_d;
      tex_valid_q <= tex_valid_d;
      tex_ctx_q <= tex_ctx_d;
      tex_desc_q <= tex_desc_d;
      pass_done_q <= pass_done_d;
      reset_pulse_q <= reset_pulse_d;
      tile_cnt_q <= tile_cnt_d;
      fault_rec_q <= fault_rec_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    job_q <= job_d;
    resume_q <= resume_d;
    iter_pass_q <= iter_pass_d;
    desc_q <= desc_d;
    wait_job_q <= wait_job_d;
    pre_job_q <= pre_job_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(fed_in_raster, fed_q |-> in_raster[fed_slot_q])
  `CHR_ASSERT(fed_not_done, fed_q && raster_done_i |-> (raster_done_slot_i != fed_slot_q) || fed_end)
  `CHR_ASSERT(fetch_done_fed, fetch_done_i |-> fed_q && (fetch_done_slot_i == fed_slot_q))
  `CHR_ASSERT(raster_done_in_raster, raster_done_i |-> (state_q[raster_done_slot_i] == SLOT_RASTER))
  `CHR_ASSERT(
      prep_done_expected,
      prep_done_i && !(drop_now && (victim == prep_done_slot_i)) |-> (in_prepare[prep_done_slot_i] && prep_sent_q[prep_done_slot_i] && !prepared_q[prep_done_slot_i]))
  `CHR_ASSERT(
      store_sent_expected,
      store_sent_i |-> ((state_q[store_sent_slot_i] == SLOT_STORE) && store_asked_q[store_sent_slot_i]))
  `CHR_ASSERT(store_ack_expected, store_acked_i |-> (stores_q[store_acked_ctx_i] != '0))
  `CHR_ASSERT(fetch_job_stable,
              fetch_job_valid_o && !fetch_job_ready_i |=> fetch_job_valid_o && $stable(fetch_job_o))
  `CHR_ASSERT(prep_stable, prep_valid_o && !prep_ready_i |=> prep_valid_o && $stable(prep_o))
  `CHR_ASSERT(store_stable, store_valid_o && !store_ready_i |=> store_valid_o && $stable
                            ({store_o, store_discard_o, store_save_o, store_resume_o}))
  `CHR_ASSERT(victim_exposed, drop_now || stop_now |-> exposed[victim])
  `CHR_ASSERT(next_tile_not_rasterized, pre_now |-> !in_raster[victim])
  `CHR_ASSERT(one_saved_tile, stop_now |-> !saved_held[slot_ctx[victim]] && !stopping[slot_ctx[victim]])
  `CHR_ASSERT(stop_fed, stop_now |-> fed_q && (victim == fed_slot_q) && can_save_q[slot_ctx[victim]])
  `CHR_ASSERT(restore_after_ack, take && take_wait && grant_job.restore |->
              (stores_q[grant_ctx] == '0) && !stopping[grant_ctx])
  `CHR_ASSERT(save_is_cut, store_valid_o && store_save_o |-> !store_discard_o)
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_check
    `CHR_ASSERT(state_legal,
                state_q[s] inside {SLOT_FREE, SLOT_PREPARE, SLOT_RASTER, SLOT_DRAIN, SLOT_STORE})
    `CHR_ASSERT(step_legal,
                (state_q[s] != $past(
                    state_q[s]
                )) |-> ((($past(
                    state_q[s]
                ) == SLOT_FREE) && (state_q[s] == SLOT_PREPARE)) || (($past(
                    state_q[s]
                ) == SLOT_PREPARE) && (state_q[s] inside {SLOT_RASTER, SLOT_FREE})) || (($past(
                    state_q[s]
                ) == SLOT_RASTER) && (state_q[s] == SLOT_DRAIN)) || (($past(
                    state_q[s]
                ) == SLOT_DRAIN) && (state_q[s] == SLOT_STORE)) || (($past(
                    state_q[s]
                ) == SLOT_STORE) && (state_q[s] == SLOT_FREE))))
    `CHR_ASSERT(raster_prepared, (state_q[s] == SLOT_RASTER) |-> prepared_q[s])
    `CHR_ASSERT(guard_held, guard_q[s] |-> !((drop_now || stop_now) && (victim == slot_t'(s))))
    `CHR_ASSERT(next_tile_busy_slot, pre_valid_q[s] |-> (state_q[s] != SLOT_PREPARE))
  end
  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx_check
    `CHR_ASSERT(open_no_wrap, (open_q[c] == OpenWidth'(MaxOpen)) |=> (open_q[c] != '0))
    `CHR_ASSERT(stores_no_wrap, stores_q[c] != '1)
    `CHR_ASSERT(fault_once, fault_rec_o[c].valid |-> faulted_q[c])
    `CHR_ASSERT(wait_in_order, wait_valid_q[c][1] |-> wait_valid_q[c][0])
    `CHR_ASSERT(wait_room, !(wait_valid_q[c][1] && ((save_push && (save_ctx == ctx_t'(c))) ||
                ((drop_now || pre_now) && (drop_ctx == ctx_t'(c)))) &&
                !(take && take_wait && (grant_ctx == ctx_t'(c)))))
  end
  `CHR_ASSERT_KNOWN(raster_done_known, raster_done_i)
  `CHR_ASSERT_KNOWN(store_sent_known, store_sent_i)
  `CHR_ASSERT_KNOWN(fetch_done_known, fetch_done_i)
  `CHR_COVER(both_slots_busy, (state_q[0] != SLOT_FREE) && (state_q[NumSlots-1] != SLOT_FREE))
  `CHR_COVER(next_pass_waits, |(in_prepare & ~prep_sent_q))
  `CHR_COVER(two_in_raster, in_raster == '1)
  `CHR_COVER(slot_dropped, drop_now)
  `CHR_COVER(next_tile_dropped, pre_now)
  `CHR_COVER(next_tile_granted, take && !free_any)
  `CHR_COVER(slot_stopped, stop_now)
  `CHR_COVER(tile_saved, store_take && store_save_q)
  `CHR_COVER(tile_restored, take && take_wait && grant_job.restore)

endmodule
