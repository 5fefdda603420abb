// Slot state machine of the scheduler, with each slot's job and next tile.
module chr_ctx_sched_slot
  import chr_pkg::*;
#(
    parameter int unsigned SeqWidth = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumContexts-1:0] halt_i,

    // Grant
    input logic                     take_i,
    input logic                     free_any_i,
    input slot_t                    free_slot_i,
    input slot_t                    pre_slot_i,    // slot that takes a next tile
    input slot_t                    target_i,
    input tile_job_t                grant_job_i,
    input logic      [SeqWidth-1:0] grant_seq_i,
    input logic                     grant_again_i, // the tile was dropped or saved before
    input logic                     grant_keep_i,  // restarted, protected until raster_done

    // Preemption and moves
    input logic                 drop_now_i,
    input logic                 pre_now_i,
    input logic                 stop_now_i,
    input logic                 stop_restart_i,  // the victim's context has no save area
    input logic                 move_now_i,
    input logic                 suspend_now_i,
    input slot_t                move_to_i,
    input slot_t                victim_i,
    input logic  [NumSlots-1:0] pre_drop_ok_i,

    // Choices of the next step
    input logic                 prep_load_i,
    input slot_t                prep_pick_i,
    input logic  [NumSlots-1:0] feed_ok_i,
    input logic  [NumSlots-1:0] refeed_ok_i,  // a suspended tile may be fed again
    input logic                 store_load_i,
    input slot_t                store_pick_i,

    // Handshakes and events of the other units
    input logic                   fetch_job_ready_i,
    input logic                   fetch_resume_ready_i,
    input logic                   fetch_done_i,
    input slot_t                  fetch_done_slot_i,
    input logic                   raster_done_i,
    input slot_t                  raster_done_slot_i,
    input logic                   raster_done_cut_i,
    input resume_t                raster_done_resume_i,
    input logic                   raster_block_i,
    input slot_t                  raster_block_slot_i,
    input logic                   prep_ready_i,
    input logic                   prep_done_i,
    input slot_t                  prep_done_slot_i,
    input logic                   store_ready_i,
    input logic                   store_sent_i,
    input slot_t                  store_sent_slot_i,
    input logic    [NumSlots-1:0] slot_idle_i,

    // Slots
    output slot_state_e [NumSlots-1:0] state_o,
    output tile_job_t [NumSlots-1:0] job_o,
    output logic [NumSlots-1:0][SeqWidth-1:0] seq_o,  // pass sequence number of the tile
    output logic [NumSlots-1:0] prep_sent_o,
    output logic [NumSlots-1:0] prepared_o,
    output logic [NumSlots-1:0] store_asked_o,  // store loaded into the output
    output logic [NumSlots-1:0] guard_o,  // protected until its first block
    output logic [NumSlots-1:0] keep_o,  // protected until raster_done
    output logic [NumSlots-1:0] stopped_o,  // preempted in RASTER
    output logic [NumSlots-1:0] restart_o,  // ... without a save area
    output logic [NumSlots-1:0] hold_o,  // suspended in place, not yet fed again
    output logic [NumSlots-1:0] progress_o,  // a block rasterized since its feed began
    output resume_t [NumSlots-1:0] resume_o,
    output slot_t last_grant_o,  // youngest granted slot
    output logic fed_o,
    output slot_t fed_slot_o,
    output logic fed_end_o,

    // Next tiles
    output logic      [NumSlots-1:0]               pre_valid_o,
    output tile_job_t [NumSlots-1:0]               pre_job_o,
    output logic      [NumSlots-1:0][SeqWidth-1:0] pre_seq_o,
    output logic      [NumSlots-1:0]               pre_guard_o,
    output logic      [NumSlots-1:0]               pre_keep_o,

    // Requests to the other units
    output logic  fetch_valid_o,
    output slot_t fetch_slot_o,
    output logic  fetch_pre_o,      // the job waiting for tile fetch is a next tile
    output logic  fetch_resume_valid_o,
    output slot_t fetch_resume_slot_o,
    output logic  prep_valid_o,
    output slot_t prep_slot_o,
    output logic  store_valid_o,
    output slot_t store_slot_o,
    output logic  store_discard_o,
    output logic  store_save_o,

    // Contexts
    input logic [NumContexts-1:0][SeqWidth-1:0] old_seq_i,  // oldest open pass
    output logic [NumContexts-1:0] slot_holds_o,  // a slot holds a tile of the context
    output logic [NumContexts-1:0] old_open_o,  // ... one of its oldest pass
    output logic [NumContexts-1:0] exempt_o  // drain or save under way
);

  // SLOT STATE
  slot_state_e [NumSlots-1:0] state_d, state_q;
  tile_job_t [NumSlots-1:0] job_d, job_q;
  logic [NumSlots-1:0][SeqWidth-1:0] seq_d, seq_q;
  logic [NumSlots-1:0] prep_sent_d, prep_sent_q;
  logic [NumSlots-1:0] prepared_d, prepared_q;
  logic [NumSlots-1:0] store_asked_d, store_asked_q;
  logic [NumSlots-1:0] guard_d, guard_q;
  logic [NumSlots-1:0] keep_d, keep_q;
  logic [NumSlots-1:0] stopped_d, stopped_q;
  logic [NumSlots-1:0] cut_d, cut_q;  // stopped with work left, store is a save
  logic [NumSlots-1:0] restart_d, restart_q;  // stopped without a save area
  logic [NumSlots-1:0] suspend_d, suspend_q;  // suspend pulse sent, raster_done not yet
  logic [NumSlots-1:0] parked_d, parked_q;  // suspended with work left
  logic [NumSlots-1:0] woken_d, woken_q;  // its resume point is at tile fetch
  logic [NumSlots-1:0] progress_d, progress_q;
  resume_t [NumSlots-1:0] resume_d, resume_q;
  slot_t last_grant_d, last_grant_q;
  ctx_t [NumSlots-1:0] slot_ctx;
  logic [NumSlots-1:0] in_prepare;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_ctx
    assign slot_ctx[s]   = job_q[s].pass.ctx;
    assign in_prepare[s] = state_q[s] == SLOT_PREPARE;
  end

  // Fed slot
  logic fed_d, fed_q;
  slot_t fed_slot_d, fed_slot_q;
  logic fed_end;

  // Feeding ends once the slot's PRIM_END has left tile fetch. A stop in that
  // same clock still reaches the rasterizer, which then saves the tile.
  assign fed_end = fed_q && ((fetch_done_i && (fetch_done_slot_i == fed_slot_q)) ||
      (raster_done_i && (raster_done_slot_i == fed_slot_q)));

  // Next tile of a slot, granted once the slot's own PRIM_END has left tile
  // fetch, so that its table entry and stream are read while the slot drains
  // and stores. It enters PREPARE when the slot is free.
  logic [NumSlots-1:0] pre_valid_d, pre_valid_q;
  tile_job_t [NumSlots-1:0] pre_job_d, pre_job_q;
  logic [NumSlots-1:0][SeqWidth-1:0] pre_seq_d, pre_seq_q;
  logic [NumSlots-1:0] pre_guard_d, pre_guard_q;
  logic [NumSlots-1:0] pre_keep_d, pre_keep_q;
  ctx_t [NumSlots-1:0] pre_ctx;

  for (genvar s = 0; s < NumSlots; s++) begin : g_pre_ctx
    assign pre_ctx[s] = pre_job_q[s].pass.ctx;
  end

  // OUTPUT REGISTERS
  logic fetch_valid_d, fetch_valid_q;
  slot_t fetch_slot_d, fetch_slot_q;
  logic fetch_pre_d, fetch_pre_q;
  logic prep_valid_d, prep_valid_q;
  slot_t prep_slot_d, prep_slot_q;
  logic store_valid_d, store_valid_q;
  slot_t store_slot_d, store_slot_q;
  logic store_discard_d, store_discard_q;
  logic store_save_d, store_save_q;
  logic resume_valid_d, resume_valid_q;
  slot_t resume_slot_d, resume_slot_q;

  // A free slot opens with a granted tile, with its own next tile once tile
  // fetch holds it, or with the other slot's next tile moved to it.
  logic [NumSlots-1:0] enter_grant;
  logic [NumSlots-1:0] enter_own;
  logic [NumSlots-1:0] enter_move;

  for (genvar s = 0; s < NumSlots; s++) begin : g_enter
    assign enter_grant[s] = take_i && free_any_i && (free_slot_i == slot_t'(s));
    assign enter_own[s] = (state_q[s] == SLOT_FREE) && pre_valid_q[s] && !pre_drop_ok_i[s] &&
        !(fetch_valid_q && fetch_pre_q && (fetch_slot_q == slot_t'(s)));
    assign enter_move[s] = move_now_i && (move_to_i == slot_t'(s));
  end

  // PREPARE to RASTER
  // The job must have reached tile fetch, which may still be closing a
  // dropped job of the same slot. A suspended tile is fed again only in a
  // clock in which no tile enters RASTER.
  logic [NumSlots-1:0] enter_raster;
  logic [NumSlots-1:0] refeed;

  for (genvar s = 0; s < NumSlots; s++) begin : g_feed
    assign enter_raster[s] = in_prepare[s] && prepared_q[s] && feed_ok_i[s] && (!fed_q || fed_end) &&
        !(fetch_valid_q && (fetch_slot_q == slot_t'(s))) &&
        !(drop_now_i && (victim_i == slot_t'(s)));
    assign refeed[s] = parked_q[s] && woken_q[s] && refeed_ok_i[s] && (!fed_q || fed_end) &&
        (enter_raster == '0);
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
    keep_d = keep_q;
    stopped_d = stopped_q;
    cut_d = cut_q;
    restart_d = restart_q;
    suspend_d = suspend_q;
    parked_d = parked_q;
    woken_d = woken_q;
    progress_d = progress_q;
    resume_valid_d = resume_valid_q && !fetch_resume_ready_i;
    resume_slot_d = resume_slot_q;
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
    pre_keep_d = pre_keep_q;
    prep_valid_d = prep_valid_q && !prep_ready_i;
    prep_slot_d = prep_slot_q;
    store_valid_d = store_valid_q && !store_ready_i;
    store_slot_d = store_slot_q;
    store_discard_d = store_discard_q;
    store_save_d = store_save_q;

    // next tile of a busy slot
    if (take_i && !free_any_i) begin
      pre_valid_d[pre_slot_i] = 1'b1;
      pre_job_d[pre_slot_i]   = grant_job_i;
      pre_seq_d[pre_slot_i]   = grant_seq_i;
      pre_guard_d[pre_slot_i] = grant_again_i;
      pre_keep_d[pre_slot_i]  = grant_keep_i;
    end

    if (take_i) begin
      last_grant_d  = target_i;
      fetch_valid_d = 1'b1;
      fetch_slot_d  = target_i;
      fetch_pre_d   = !free_any_i;
    end
    // A stop also drops the victim's next tile.
    if (pre_now_i || stop_now_i) begin
      pre_valid_d[victim_i] = 1'b0;
    end
    if (move_now_i) begin
      pre_valid_d[victim_i] = 1'b0;
      last_grant_d = move_to_i;
      fetch_valid_d = 1'b1;
      fetch_slot_d = move_to_i;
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
        restart_d[s] = 1'b0;
      end
      if (enter_grant[s]) begin
        job_d[s]   = grant_job_i;
        seq_d[s]   = grant_seq_i;
        guard_d[s] = grant_again_i;
        keep_d[s]  = grant_keep_i;
      end
      if (enter_own[s]) begin
        job_d[s] = pre_job_q[s];
        seq_d[s] = pre_seq_q[s];
        guard_d[s] = pre_guard_q[s];
        keep_d[s] = pre_keep_q[s];
        pre_valid_d[s] = 1'b0;
      end
      if (enter_move[s]) begin
        job_d[s] = pre_job_q[victim_i];
        job_d[s].slot = slot_t'(s);
        seq_d[s] = pre_seq_q[victim_i];
        guard_d[s] = 1'b1;
        keep_d[s] = pre_keep_q[victim_i];
      end
    end

    // preparation
    if (prep_load_i) begin
      prep_valid_d = 1'b1;
      prep_slot_d = prep_pick_i;
      prep_sent_d[prep_pick_i] = 1'b1;
    end
    if (prep_done_i) begin
      prepared_d[prep_done_slot_i] = 1'b1;
    end

    // Protection ends with the slot's first block, or for a restarted tile
    // with its raster_done, so that no tile is restarted twice.
    if (raster_block_i && !keep_q[raster_block_slot_i]) begin
      guard_d[raster_block_slot_i] = 1'b0;
    end
    if (raster_block_i) begin
      progress_d[raster_block_slot_i] = 1'b1;
    end

    // Feed order
    // A suspended tile goes back into its slot's job at tile fetch as soon as
    // the stopped job has closed, and is fed again in place of a new tile.
    if (resume_valid_q && fetch_resume_ready_i) begin
      woken_d[resume_slot_q] = 1'b1;
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (!resume_valid_q && parked_q[s] && !woken_q[s]) begin
        resume_valid_d = 1'b1;
        resume_slot_d  = slot_t'(s);
      end
    end

    for (int s = 0; s < NumSlots; s++) begin
      // A halted context's tile skips its preparation.
      if (in_prepare[s] && !prep_sent_q[s] && halt_i[slot_ctx[s]]) begin
        prep_sent_d[s] = 1'b1;
        prepared_d[s]  = 1'b1;
      end

      if (enter_raster[s]) begin
        state_d[s] = SLOT_RASTER;
        fed_d = 1'b1;
        fed_slot_d = slot_t'(s);
        progress_d[s] = 1'b0;
      end

      // A resumed tile is protected until its first block, because a stop
      // before its first triangle would resume that triangle at block 0.
      if (refeed[s]) begin
        guard_d[s] = 1'b1;
        fed_d = 1'b1;
        fed_slot_d = slot_t'(s);
        parked_d[s] = 1'b0;
        woken_d[s] = 1'b0;
        progress_d[s] = 1'b0;
      end

      // RASTER to DRAIN, or suspended in RASTER
      if (raster_done_i && (raster_done_slot_i == slot_t'(s)) && (state_q[s] == SLOT_RASTER)) begin
        if (suspend_q[s] && raster_done_cut_i) begin
          parked_d[s] = 1'b1;
          resume_d[s] = raster_done_resume_i;
        end else begin
          state_d[s] = SLOT_DRAIN;
          cut_d[s] = raster_done_cut_i;
          resume_d[s] = raster_done_resume_i;
          keep_d[s] = 1'b0;
        end
        suspend_d[s] = 1'b0;
      end

      // DRAIN to STORE
      if ((state_q[s] == SLOT_DRAIN) && slot_idle_i[s]) begin
        state_d[s] = SLOT_STORE;
      end

      // STORE to FREE
      if (store_sent_i && (store_sent_slot_i == slot_t'(s)) && (state_q[s] == SLOT_STORE) &&
          store_asked_q[s] && !(store_valid_q && (store_slot_q == slot_t'(s)))) begin
        state_d[s]   = SLOT_FREE;
        stopped_d[s] = 1'b0;
      end
    end

    // preemption
    if (drop_now_i) begin
      state_d[victim_i] = SLOT_FREE;
      guard_d[victim_i] = 1'b0;
    end
    if (stop_now_i) begin
      stopped_d[victim_i] = 1'b1;
      restart_d[victim_i] = stop_restart_i;
    end
    if (suspend_now_i) begin
      suspend_d[victim_i] = 1'b1;
    end

    // store request
    if (store_load_i) begin
      store_valid_d = 1'b1;
      store_slot_d = store_pick_i;
      store_discard_d = halt_i[slot_ctx[store_pick_i]] ||
          (cut_q[store_pick_i] && restart_q[store_pick_i]);
      store_save_d = cut_q[store_pick_i] && !restart_q[store_pick_i] &&
          !halt_i[slot_ctx[store_pick_i]];
      store_asked_d[store_pick_i] = 1'b1;
    end
  end

  // TILES OF THE OLDEST PASS
  // Tiles of a younger pass wait in PREPARE, so they cannot have stored yet.
  always_comb begin
    slot_holds_o = '0;
    old_open_o   = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (pre_valid_q[s]) begin
        slot_holds_o[pre_ctx[s]] = 1'b1;
        if (pre_seq_q[s] == old_seq_i[pre_ctx[s]]) begin
          old_open_o[pre_ctx[s]] = 1'b1;
        end
      end
      if (state_q[s] != SLOT_FREE) begin
        slot_holds_o[slot_ctx[s]] = 1'b1;
        if ((seq_q[s] == old_seq_i[slot_ctx[s]]) && !((state_q[s] == SLOT_STORE) &&
            store_asked_q[s] && !(store_valid_q && (store_slot_q == slot_t'(s))))) begin
          old_open_o[slot_ctx[s]] = 1'b1;
        end
      end
    end
  end

  // EXEMPT WINDOW
  // The exempt window ends when the save's last write beat is taken. Save
  // bursts still queued at the memory port carry their own exempt bit, and the
  // port lets the context's requests queued ahead of them go too, so later
  // requests of the context pay tokens again.
  logic [NumSlots-1:0] saving_d, saving_q;  // save taken, last beat not yet

  always_comb begin
    saving_d = saving_q;
    for (int s = 0; s < NumSlots; s++) begin
      if ((store_sent_i && (store_sent_slot_i == slot_t'(s))) || (state_q[s] == SLOT_FREE)) begin
        saving_d[s] = 1'b0;
      end
    end
    if (store_valid_q && store_ready_i && store_save_q) begin
      saving_d[store_slot_q] = 1'b1;
    end
  end

  always_comb begin
    exempt_o = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (stopped_q[s] || saving_q[s]) begin
        exempt_o[slot_ctx[s]] = 1'b1;
      end
    end
    if (stop_now_i) begin
      exempt_o[slot_ctx[victim_i]] = 1'b1;
    end
  end

  // OUTPUTS
  assign state_o = state_q;
  assign job_o = job_q;
  assign seq_o = seq_q;
  assign prep_sent_o = prep_sent_q;
  assign prepared_o = prepared_q;
  assign store_asked_o = store_asked_q;
  assign guard_o = guard_q;
  assign keep_o = keep_q;
  assign stopped_o = stopped_q;
  assign restart_o = restart_q;
  assign hold_o = suspend_q | parked_q;
  assign progress_o = progress_q;
  assign fetch_resume_valid_o = resume_valid_q;
  assign fetch_resume_slot_o = resume_slot_q;
  assign resume_o = resume_q;
  assign last_grant_o = last_grant_q;
  assign fed_o = fed_q;
  assign fed_slot_o = fed_slot_q;
  assign fed_end_o = fed_end;
  assign pre_valid_o = pre_valid_q;
  assign pre_job_o = pre_job_q;
  assign pre_seq_o = pre_seq_q;
  assign pre_guard_o = pre_guard_q;
  assign pre_keep_o = pre_keep_q;
  assign fetch_valid_o = fetch_valid_q;
  assign fetch_slot_o = fetch_slot_q;
  assign fetch_pre_o = fetch_pre_q;
  assign prep_valid_o = prep_valid_q;
  assign prep_slot_o = prep_slot_q;
  assign store_valid_o = store_valid_q;
  assign store_slot_o = store_slot_q;
  assign store_discard_o = store_discard_q;
  assign store_save_o = store_save_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumSlots{SLOT_FREE}};
      seq_q <= '0;
      prep_sent_q <= '0;
      prepared_q <= '0;
      store_asked_q <= '0;
      guard_q <= '0;
      keep_q <= '0;
      stopped_q <= '0;
      cut_q <= '0;
      restart_q <= '0;
      suspend_q <= '0;
      parked_q <= '0;
      woken_q <= '0;
      progress_q <= '0;
      resume_valid_q <= 1'b0;
      resume_slot_q <= '0;
      last_grant_q <= '0;
      fed_q <= 1'b0;
      fed_slot_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_slot_q <= '0;
      fetch_pre_q <= 1'b0;
      pre_valid_q <= '0;
      pre_seq_q <= '0;
      pre_guard_q <= '0;
      pre_keep_q <= '0;
      prep_valid_q <= 1'b0;
      prep_slot_q <= '0;
      store_valid_q <= 1'b0;
      store_slot_q <= '0;
      store_discard_q <= 1'b0;
      store_save_q <= 1'b0;
      saving_q <= '0;
    end else begin
      state_q <= state_d;
      seq_q <= seq_d;
      prep_sent_q <= prep_sent_d;
      prepared_q <= prepared_d;
      store_asked_q <= store_asked_d;
      guard_q <= guard_d;
      keep_q <= keep_d;
      stopped_q <= stopped_d;
      cut_q <= cut_d;
      restart_q <= restart_d;
      suspend_q <= suspend_d;
      parked_q <= parked_d;
      woken_q <= woken_d;
      progress_q <= progress_d;
      resume_valid_q <= resume_valid_d;
      resume_slot_q <= resume_slot_d;
      last_grant_q <= last_grant_d;
      fed_q <= fed_d;
      fed_slot_q <= fed_slot_d;
      fetch_valid_q <= fetch_valid_d;
      fetch_slot_q <= fetch_slot_d;
      fetch_pre_q <= fetch_pre_d;
      pre_valid_q <= pre_valid_d;
      pre_seq_q <= pre_seq_d;
      pre_guard_q <= pre_guard_d;
      pre_keep_q <= pre_keep_d;
      prep_valid_q <= prep_valid_d;
      prep_slot_q <= prep_slot_d;
      store_valid_q <= store_valid_d;
      store_slot_q <= store_slot_d;
      store_discard_q <= store_discard_d;
      store_save_q <= store_save_d;
      saving_q <= saving_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    job_q <= job_d;
    resume_q <= resume_d;
    pre_job_q <= pre_job_d;
  end

endmodule
