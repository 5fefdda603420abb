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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      raster_done_cut_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  resume_t   raster_done_resume_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      raster_block_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t     raster_block_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      preempt_valid_o,
    output slot_t     preempt_slot_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      fetch_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t     fetch_done_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */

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
  slot_t last_grant_d, last_grant_q;  // youngest granted slot
  ctx_t [NumSlots-1:0] slot_ctx;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_ctx
    assign slot_ctx[s] = job_q[s].pass.ctx;
  end

  // CONTEXT STATE
  logic [NumContexts-1:0] iter_valid_d, iter_valid_q;
  pass_t [NumContexts-1:0] iter_pass_d, iter_pass_q;
  logic [NumContexts-1:0][7:0] tx_d, tx_q;
  logic [NumContexts-1:0][7:0] ty_d, ty_q;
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

  // OUTPUT REGISTERS
  logic fetch_valid_d, fetch_valid_q;
  slot_t fetch_slot_d, fetch_slot_q;
  logic prep_valid_d, prep_valid_q;
  slot_t prep_slot_d, prep_slot_q;
  logic store_valid_d, store_valid_q;
  slot_t store_slot_d, store_slot_q;
  logic store_discard_d, store_discard_q;
  logic tex_valid_d, tex_valid_q;
  ctx_t tex_ctx_d, tex_ctx_q;
  addr_t tex_desc_d, tex_desc_q;
  logic [NumContexts-1:0] pass_done_d, pass_done_q;
  logic [NumContexts-1:0] reset_pulse_d, reset_pulse_q;
  logic [NumContexts-1:0] tile_cnt_d, tile_cnt_q;
  fault_evt_t [NumContexts-1:0] fault_rec_d, fault_rec_q;

  // RASTER SLOT
  logic  raster_any;
  slot_t raster_slot;

  always_comb begin
    raster_any  = 1'b0;
    raster_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (state_q[s] == SLOT_RASTER) begin
        raster_any  = 1'b1;
        raster_slot = slot_t'(s);
      end
    end
  end

  assign raster_go_o   = raster_any;
  assign raster_slot_o = raster_slot;

  // GRANT
  logic [NumContexts-1:0] eligible;
  logic grant_valid;
  ctx_t grant_ctx;
  logic free_any;
  slot_t free_slot;
  logic take;

  assign eligible = iter_valid_q & ~halt_q & ~ctx_reset_i;

  always_comb begin
    free_any  = 1'b0;
    free_slot = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (state_q[s] == SLOT_FREE) begin
        free_any  = 1'b1;
        free_slot = slot_t'(s);
      end
    end
  end

  assign take = active_q && grant_valid && free_any && !fetch_valid_q;

  // Register the grant's configuration fields, because the register file
  // drives them from far away. A write takes effect one clock later.
  ctx_cfg_t [NumContexts-1:0] grant_cfg_d;
  /* verilator lint_off UNUSEDSIGNAL */  // weight, priority and burst fields only
  ctx_cfg_t [NumContexts-1:0] grant_cfg_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    grant_cfg_d = '0;
    for (int c = 0; c < NumContexts; c++) begin
      grant_cfg_d[c].enable = cfg_i[c].enable;
      grant_cfg_d[c].priority_ctx = cfg_i[c].priority_ctx;
      grant_cfg_d[c].weight = cfg_i[c].weight;
      grant_cfg_d[c].prio_burst = cfg_i[c].prio_burst;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_cfg_q <= '0;
    end else begin
      grant_cfg_q <= grant_cfg_d;
    end
  end

  chr_ctx_sched_grant u_grant (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (grant_cfg_q),
      .eligible_i    (eligible),
      .raster_valid_i(raster_any),
      .raster_ctx_i  (slot_ctx[raster_slot]),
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
    grant_job.slot = free_slot;
    grant_job.tx = tx_q[grant_ctx];
    grant_job.ty = ty_q[grant_ctx];
    grant_job.half = half_q[grant_ctx];
    grant_job.first_of_pass = (tx_q[grant_ctx] == '0) && (ty_q[grant_ctx] == '0) &&
        !half_q[grant_ctx];
    grant_job.last_of_pass = grant_last;
    grant_job.pass = iter_pass_q[grant_ctx];
  end

  // PREPARE ORDER
  // Slots leave PREPARE in grant order because tile_fetch serves its jobs in
  // that order. With two slots the older one is the one not granted last.
  logic [NumSlots-1:0] in_prepare;
  logic [NumSlots-1:0] oldest_prepare;

  for (genvar s = 0; s < NumSlots; s++) begin : g_prepare
    assign in_prepare[s] = state_q[s] == SLOT_PREPARE;
    assign oldest_prepare[s] = in_prepare[s] &&
        (!in_prepare[NumSlots-1-s] || (slot_t'(s) != last_grant_q));
  end

  // A tile may be prepared once its pass is the oldest open pass of its
  // context and the texture units have been told of that pass.
  logic [NumSlots-1:0] prep_want;
  logic prep_load;
  slot_t prep_pick;

  for (genvar s = 0; s < NumSlots; s++) begin : g_prep_want
    assign prep_want[s] = in_prepare[s] && !prep_sent_q[s] && !halt_q[slot_ctx[s]] &&
        (open_q[slot_ctx[s]] != '0) && (seq_q[s] == old_seq_q[slot_ctx[s]]) &&
        !tex_pend_q[slot_ctx[s]];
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
  assign store_pick = store_want[0] ? slot_t'(0) : slot_t'(1);
  assign store_take = store_valid_q && store_ready_i;

  // PASS END
  // The oldest open pass ends once all its tiles are granted, none of them
  // is still ahead of its store handshake, and every store of the context
  // has been acknowledged. Tiles of a younger pass wait in PREPARE, so they
  // cannot have stored yet.
  logic [NumContexts-1:0] pass_end;
  logic [NumContexts-1:0] slot_holds;  // a slot holds a tile of the context
  logic [NumContexts-1:0] old_tile_open;

  always_comb begin
    slot_holds = '0;
    old_tile_open = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (state_q[s] != SLOT_FREE) begin
        slot_holds[slot_ctx[s]] = 1'b1;
        if ((seq_q[s] == old_seq_q[slot_ctx[s]]) && !((state_q[s] == SLOT_STORE) &&
            store_asked_q[s] && !(store_valid_q && (store_slot_q == slot_t'(s))))) begin
          old_tile_open[slot_ctx[s]] = 1'b1;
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
  always_comb begin
    iter_valid_d = iter_valid_q;
    iter_pass_d = iter_pass_q;
    tx_d = tx_q;
    ty_d = ty_q;
    half_d = half_q;
    iter_seq_d = iter_seq_q;
    open_d = open_q;
    old_seq_d = old_seq_q;
    desc_d = desc_q;
    tex_pend_d = tex_pend_q;
    stores_d = stores_q;
    faulted_d = faulted_q | fault_new;
    reset_done_d = reset_done_q;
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
    if (take) begin
      half_d[grant_ctx] = !grant_tile_done;
      if (grant_last) begin
        iter_valid_d[grant_ctx] = 1'b0;
      end else if (grant_tile_done) begin
        if (tx_q[grant_ctx] == iter_pass_q[grant_ctx].tiles_x - 1'b1) begin
          tx_d[grant_ctx] = '0;
          ty_d[grant_ctx] = ty_q[grant_ctx] + 1'b1;
        end else begin
          tx_d[grant_ctx] = tx_q[grant_ctx] + 1'b1;
        end
      end
    end

    // store counts
    // Every store handshake, a discarding one included, is acknowledged once.
    if (store_take) begin
      stores_d[slot_ctx[store_slot_q]]   = stores_d[slot_ctx[store_slot_q]] + 1'b1;
      tile_cnt_d[slot_ctx[store_slot_q]] = !store_discard_q;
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
        half_d[c] = 1'b0;
        iter_seq_d[c] = new_seq;
        desc_d[c][new_seq] = pass_i[c].tex_desc_base;
        open_d[c] = open_left + 1'b1;
        if (open_left == '0) begin
          tex_pend_d[c] = 1'b1;
        end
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
        (!iter_valid_q[c] || (take && (grant_ctx == ctx_t'(c)) && grant_last));
  end

  // SLOT UPDATE
  always_comb begin
    state_d = state_q;
    job_d = job_q;
    seq_d = seq_q;
    prep_sent_d = prep_sent_q;
    prepared_d = prepared_q;
    store_asked_d = store_asked_q;
    last_grant_d = last_grant_q;
    fetch_valid_d = fetch_valid_q && !fetch_job_ready_i;
    fetch_slot_d = fetch_slot_q;
    prep_valid_d = prep_valid_q && !prep_ready_i;
    prep_slot_d = prep_slot_q;
    store_valid_d = store_valid_q && !store_ready_i;
    store_slot_d = store_slot_q;
    store_discard_d = store_discard_q;

    // FREE to PREPARE
    if (take) begin
      state_d[free_slot] = SLOT_PREPARE;
      job_d[free_slot] = grant_job;
      seq_d[free_slot] = iter_seq_q[grant_ctx];
      prep_sent_d[free_slot] = 1'b0;
      prepared_d[free_slot] = 1'b0;
      store_asked_d[free_slot] = 1'b0;
      last_grant_d = free_slot;
      fetch_valid_d = 1'b1;
      fetch_slot_d = free_slot;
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

    for (int s = 0; s < NumSlots; s++) begin
      // A halted context's tile skips its preparation.
      if (in_prepare[s] && !prep_sent_q[s] && halt_q[slot_ctx[s]]) begin
        prep_sent_d[s] = 1'b1;
        prepared_d[s]  = 1'b1;
      end

      // PREPARE to RASTER
      if (in_prepare[s] && prepared_q[s] && oldest_prepare[s] && !raster_any) begin
        state_d[s] = SLOT_RASTER;
      end

      // RASTER to DRAIN
      if (raster_done_i && (raster_done_slot_i == slot_t'(s)) && (state_q[s] == SLOT_RASTER)) begin
        state_d[s] = SLOT_DRAIN;
      end

      // DRAIN to STORE
      if ((state_q[s] == SLOT_DRAIN) && slot_idle_i[s]) begin
        state_d[s] = SLOT_STORE;
      end

      // STORE to FREE
      if (store_sent_i && (store_sent_slot_i == slot_t'(s)) && (state_q[s] == SLOT_STORE) &&
          store_asked_q[s] && !(store_valid_q && (store_slot_q == slot_t'(s)))) begin
        state_d[s] = SLOT_FREE;
      end
    end

    // store request
    if (store_load) begin
      store_valid_d = 1'b1;
      store_slot_d = store_pick;
      store_discard_d = halt_q[slot_ctx[store_pick]];
      store_asked_d[store_pick] = 1'b1;
    end
  end

  // OUTPUTS
  assign fetch_job_valid_o = fetch_valid_q;
  assign fetch_job_o = job_q[fetch_slot_q];
  assign prep_valid_o = prep_valid_q;
  assign prep_o = job_q[prep_slot_q];
  assign store_valid_o = store_valid_q;
  assign store_o = store_slot_q;
  assign store_discard_o = store_discard_q;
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

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      state_q <= {NumSlots{SLOT_FREE}};
      seq_q <= '0;
      prep_sent_q <= '0;
      prepared_q <= '0;
      store_asked_q <= '0;
      last_grant_q <= '0;
      iter_valid_q <= '0;
      tx_q <= '0;
      ty_q <= '0;
      half_q <= '0;
      iter_seq_q <= '0;
      open_q <= '0;
      old_seq_q <= '0;
      tex_pend_q <= '0;
      stores_q <= '0;
      faulted_q <= '0;
      reset_done_q <= '0;
      halt_q <= '0;
      fetch_valid_q <= 1'b0;
      fetch_slot_q <= '0;
      prep_valid_q <= 1'b0;
      prep_slot_q <= '0;
      store_valid_q <= 1'b0;
      store_slot_q <= '0;
      store_discard_q <= 1'b0;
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
      last_grant_q <= last_grant_d;
      iter_valid_q <= iter_valid_d;
      tx_q <= tx_d;
      ty_q <= ty_d;
      half_q <= half_d;
      iter_seq_q <= iter_seq_d;
      open_q <= open_d;
      old_seq_q <= old_seq_d;
      tex_pend_q <= tex_pend_d;
      stores_q <= stores_d;
      faulted_q <= faulted_d;
      reset_done_q <= reset_done_d;
      halt_q <= halt_d;
      fetch_valid_q <= fetch_valid_d;
      fetch_slot_q <= fetch_slot_d;
      prep_valid_q <= prep_valid_d;
      prep_slot_q <= prep_slot_d;
      store_valid_q <= store_valid_d;
      store_slot_q <= store_slot_d;
      store_discard_q <= store_discard_d;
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
    iter_pass_q <= iter_pass_d;
    desc_q <= desc_d;
  end

  // ASSERTIONS
  logic [NumSlots-1:0] in_raster;

  for (genvar s = 0; s < NumSlots; s++) begin : g_in_raster
    assign in_raster[s] = state_q[s] == SLOT_RASTER;
  end

  `CHR_ASSERT(one_raster, $onehot0(in_raster))
  `CHR_ASSERT(raster_done_in_raster, raster_done_i |-> (state_q[raster_done_slot_i] == SLOT_RASTER))
  `CHR_ASSERT(
      prep_done_expected,
      prep_done_i |-> (in_prepare[prep_done_slot_i] && prep_sent_q[prep_done_slot_i] && !prepared_q[prep_done_slot_i]))
  `CHR_ASSERT(
      store_sent_expected,
      store_sent_i |-> ((state_q[store_sent_slot_i] == SLOT_STORE) && store_asked_q[store_sent_slot_i]))
  `CHR_ASSERT(store_ack_expected, store_acked_i |-> (stores_q[store_acked_ctx_i] != '0))
  `CHR_ASSERT(fetch_job_stable,
              fetch_job_valid_o && !fetch_job_ready_i |=> fetch_job_valid_o && $stable(fetch_job_o))
  `CHR_ASSERT(prep_stable, prep_valid_o && !prep_ready_i |=> prep_valid_o && $stable(prep_o))
  `CHR_ASSERT(store_stable, store_valid_o && !store_ready_i |=> store_valid_o && $stable
                            ({store_o, store_discard_o}))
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
                ) == SLOT_PREPARE) && (state_q[s] == SLOT_RASTER)) || (($past(
                    state_q[s]
                ) == SLOT_RASTER) && (state_q[s] == SLOT_DRAIN)) || (($past(
                    state_q[s]
                ) == SLOT_DRAIN) && (state_q[s] == SLOT_STORE)) || (($past(
                    state_q[s]
                ) == SLOT_STORE) && (state_q[s] == SLOT_FREE))))
    `CHR_ASSERT(raster_prepared, (state_q[s] == SLOT_RASTER) |-> prepared_q[s])
  end
  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx_check
    `CHR_ASSERT(open_no_wrap, (open_q[c] == OpenWidth'(MaxOpen)) |=> (open_q[c] != '0))
    `CHR_ASSERT(stores_no_wrap, stores_q[c] != '1)
    `CHR_ASSERT(fault_once, fault_rec_o[c].valid |-> faulted_q[c])
  end
  `CHR_ASSERT_KNOWN(raster_done_known, raster_done_i)
  `CHR_ASSERT_KNOWN(store_sent_known, store_sent_i)
  `CHR_COVER(both_slots_busy, (state_q[0] != SLOT_FREE) && (state_q[NumSlots-1] != SLOT_FREE))
  `CHR_COVER(next_pass_waits, |(in_prepare & ~prep_sent_q))

  // PREEMPTION
  assign preempt_valid_o = 1'b0;
  assign preempt_slot_o = '0;
  assign prep_drop_o = 1'b0;
  assign prep_drop_slot_o = '0;
  assign store_save_o = 1'b0;
  assign store_resume_o = '0;
  assign ctx_exempt_o = '0;

endmodule
