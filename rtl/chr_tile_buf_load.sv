// Tile preparation: one engine per slot, sharing the load read client and the HiZ ports.
module chr_tile_buf_load
  import chr_pkg::*;
  import chr_tile_buf_load_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // JOBS
    input  logic                job_valid_i,
    output logic                job_ready_o,
    input  tile_job_t           job_i,
    output logic                done_o,
    output slot_t               done_slot_o,
    output logic [NumSlots-1:0] busy_o,
    input  logic                drop_i,
    input  slot_t               drop_slot_i,

    // SLOT DESCRIPTIONS FOR THE STORE
    output logic    [NumSlots-1:0]       info_valid_o,
    output ctx_t    [NumSlots-1:0]       info_ctx_o,
    output format_e [NumSlots-1:0]       info_fmt_o,
    output logic    [NumSlots-1:0]       info_half_o,
    output addr_t   [NumSlots-1:0]       info_color_row_o,
    output addr_t   [NumSlots-1:0]       info_pitch_o,
    output addr_t   [NumSlots-1:0]       info_depth_tile_o,
    output logic    [NumSlots-1:0][ 5:0] info_rows_o,
    output logic    [NumSlots-1:0][ 5:0] info_cols_o,
    output logic    [NumSlots-1:0]       info_color_store_o,
    output logic    [NumSlots-1:0]       info_depth_store_o,
    output logic    [NumSlots-1:0][15:0] info_index_o,
    output addr_t   [NumSlots-1:0]       info_save_base_o,

    // PLANES, each slot's engine writing its own bank
    output logic [NumSlots-1:0] flag_set_o,
    output logic [NumSlots-1:0] flag_load_o,
    output logic [NumSlots-1:0][1:0][NumLanes-1:0][WordsPerLane-1:0] flag_value_o,
    output logic       [NumSlots-1:0][NumLanes-1:0] wr_valid_o,
    output logic       [NumSlots-1:0][NumLanes-1:0] wr_depth_o,
    output word_addr_t [NumSlots-1:0][NumLanes-1:0] wr_word_o,
    output word_t      [NumSlots-1:0][NumLanes-1:0] wr_data_o,

    // MEMORY READS
    output logic                   rd_req_valid_o,
    input  logic                   rd_req_ready_i,
    output mem_rd_req_t            rd_req_o,
    input  logic [NumContexts-1:0] rd_room_i,
    output logic [NumContexts-1:0] rd_drop_o,
    input  logic                   rd_rsp_valid_i,
    output logic                   rd_rsp_ready_o,
    input  mem_rd_rsp_t            rd_rsp_i,

    // HIZ
    output logic     hiz_clr_valid_o,
    output slot_t    hiz_clr_slot_o,
    output depth_t   hiz_clr_z_o,
    output logic     hiz_set_valid_o,
    output hiz_set_t hiz_set_o
);

  `include "chr_assert.svh"

  // ENGINES
  // Each slot prepares on its own, so a job whose reads wait for tokens
  // holds back only its own slot.
  logic        [NumSlots-1:0]                   job_valid;
  logic        [NumSlots-1:0]                   job_ready;
  logic        [NumSlots-1:0]                   done;
  logic        [NumSlots-1:0]                   done_ready;
  logic        [NumSlots-1:0]                   req_valid;
  logic        [NumSlots-1:0]                   req_present;
  logic        [NumSlots-1:0]                   req_ready;
  mem_rd_req_t [NumSlots-1:0]                   req;
  logic        [NumSlots-1:0][NumContexts-1:0] drop;
  logic        [NumSlots-1:0]                   rsp_valid;
  logic        [NumSlots-1:0]                   rsp_ready;
  logic        [NumSlots-1:0]                   clr_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // each engine clears its own slot
  slot_t       [NumSlots-1:0]                   clr_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  depth_t      [NumSlots-1:0]                   clr_z;
  logic        [NumSlots-1:0]                   set_valid;
  logic        [NumSlots-1:0]                   set_ready;
  hiz_set_t    [NumSlots-1:0]                   set;
  /* verilator lint_off UNUSEDSIGNAL */  // beats go by slot
  read_tag_t                                    rsp_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_tag = read_tag_t'(rd_rsp_i.tag);

  for (genvar s = 0; s < NumSlots; s++) begin : g_engine
    assign job_valid[s] = job_valid_i && (job_i.slot == slot_t'(s));
    assign rsp_valid[s] = rd_rsp_valid_i && (rsp_tag.slot == slot_t'(s));

    chr_tile_buf_load_slot #(
        .Slot(slot_t'(s))
    ) u_slot (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .job_valid_i       (job_valid[s]),
        .job_ready_o       (job_ready[s]),
        .job_i             (job_i),
        .done_o            (done[s]),
        .done_ready_i      (done_ready[s]),
        .busy_o            (busy_o[s]),
        .drop_i            (drop_i),
        .drop_slot_i       (drop_slot_i),
        .info_valid_o      (info_valid_o[s]),
        .info_ctx_o        (info_ctx_o[s]),
        .info_fmt_o        (info_fmt_o[s]),
        .info_half_o       (info_half_o[s]),
        .info_color_row_o  (info_color_row_o[s]),
        .info_pitch_o      (info_pitch_o[s]),
        .info_depth_tile_o (info_depth_tile_o[s]),
        .info_rows_o       (info_rows_o[s]),
        .info_cols_o       (info_cols_o[s]),
        .info_color_store_o(info_color_store_o[s]),
        .info_depth_store_o(info_depth_store_o[s]),
        .info_index_o      (info_index_o[s]),
        .info_save_base_o  (info_save_base_o[s]),
        .flag_set_o        (flag_set_o[s]),
        .flag_load_o       (flag_load_o[s]),
        .flag_value_o      (flag_value_o[s]),
        .wr_valid_o        (wr_valid_o[s]),
        .wr_depth_o        (wr_depth_o[s]),
        .wr_word_o         (wr_word_o[s]),
        .wr_data_o         (wr_data_o[s]),
        .rd_req_valid_o    (req_valid[s]),
        .rd_req_present_i  (req_present[s]),
        .rd_req_ready_i    (req_ready[s]),
        .rd_req_o          (req[s]),
        .rd_room_i         (rd_room_i),
        .rd_drop_o         (drop[s]),
        .rd_rsp_valid_i    (rsp_valid[s]),
        .rd_rsp_ready_o    (rsp_ready[s]),
        .rd_rsp_i          (rd_rsp_i),
        .hiz_clr_valid_o   (clr_valid[s]),
        .hiz_clr_slot_o    (clr_slot[s]),
        .hiz_clr_z_o       (clr_z[s]),
        .hiz_set_valid_o   (set_valid[s]),
        .hiz_set_ready_i   (set_ready[s]),
        .hiz_set_o         (set[s])
    );
  end

  assign job_ready_o = job_ready[job_i.slot];
  assign rd_rsp_ready_o = !rd_rsp_valid_i || rsp_ready[rsp_tag.slot];

  // DONE
  // One done a clock, the slots taking turns when both finish together
  slot_t done_turn_d, done_turn_q;

  always_comb begin
    done_slot_o = done_turn_q;
    if (!done[done_turn_q]) begin
      done_slot_o = slot_t'(NumSlots - 1) - done_turn_q;
    end
  end

  assign done_o = |done;
  assign done_ready = done_o ? (NumSlots'(1) << done_slot_o) : '0;
  assign done_turn_d = done_o ? slot_t'(NumSlots - 1) - done_slot_o : done_turn_q;

  // READ CLIENT
  // The client offers one slot's read at a time, in turns, and keeps an
  // offered read before the port until the port takes it. Each engine offers
  // its read only while its context has room, so a slot whose context waits
  // for tokens holds none of the other slot's reads. A drop pulse goes out in
  // a clock with no read offered, and waits while one is offered.
  logic                   locked_d, locked_q;  // a read offered and not yet taken
  slot_t                  owner_d, owner_q;
  slot_t                  req_turn_d, req_turn_q;
  slot_t                  pick;
  logic [NumContexts-1:0] drop_due;
  logic [NumContexts-1:0] drop_pend_d, drop_pend_q;

  always_comb begin
    drop_due = drop_pend_q;
    for (int s = 0; s < NumSlots; s++) begin
      drop_due = drop_due | drop[s];
    end
  end

  always_comb begin
    pick = owner_q;
    if (!locked_q) begin
      pick = req_valid[req_turn_q] ? req_turn_q : slot_t'(NumSlots - 1) - req_turn_q;
    end
  end

  always_comb begin
    req_present = '0;
    rd_drop_o = '0;
    drop_pend_d = drop_due;
    if (locked_q) begin
      req_present[owner_q] = 1'b1;
    end else if (drop_due != '0) begin
      rd_drop_o = drop_due;
      drop_pend_d = '0;
    end else begin
      req_present[pick] = 1'b1;
    end
  end

  assign rd_req_valid_o = req_valid[pick] && req_present[pick];
  assign rd_req_o = req[pick];
  assign req_ready = rd_req_ready_i ? req_present : '0;
  assign locked_d = rd_req_valid_o && !rd_req_ready_i;
  assign owner_d = pick;
  assign req_turn_d = (rd_req_valid_o && rd_req_ready_i) ? slot_t'(NumSlots - 1) - pick :
      req_turn_q;

  // HIZ PORTS
  // A clear waits a clock when the other slot clears in the same clock.
  // Bounds are taken one a clock, the slots taking turns, and an engine
  // holds its bound until it is taken.
  logic   clr_pend_d, clr_pend_q;  // the last slot's clear waits
  depth_t clr_pend_z_q;
  slot_t  set_turn_d, set_turn_q;
  slot_t  set_pick;

  assign hiz_clr_valid_o = clr_pend_q || (clr_valid != '0);
  assign hiz_clr_slot_o = (clr_pend_q || !clr_valid[0]) ? slot_t'(NumSlots - 1) : '0;
  assign hiz_clr_z_o = clr_pend_q ? clr_pend_z_q : clr_valid[0] ? clr_z[0] : clr_z[NumSlots-1];
  assign clr_pend_d = &clr_valid;

  always_ff @(posedge clk_i) begin
    if (clr_pend_d) begin
      clr_pend_z_q <= clr_z[NumSlots-1];
    end
  end

  assign set_pick = set_valid[set_turn_q] ? set_turn_q : slot_t'(NumSlots - 1) - set_turn_q;
  assign hiz_set_valid_o = |set_valid;
  assign hiz_set_o = set[set_pick];
  assign set_ready = hiz_set_valid_o ? (NumSlots'(1) << set_pick) : '0;
  assign set_turn_d = hiz_set_valid_o ? slot_t'(NumSlots - 1) - set_pick : set_turn_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_turn_q <= '0;
      locked_q <= 1'b0;
      owner_q <= '0;
      req_turn_q <= '0;
      drop_pend_q <= '0;
      clr_pend_q <= 1'b0;
      set_turn_q <= '0;
    end else begin
      done_turn_q <= done_turn_d;
      locked_q <= locked_d;
      owner_q <= owner_d;
      req_turn_q <= req_turn_d;
      drop_pend_q <= drop_pend_d;
      clr_pend_q <= clr_pend_d;
      set_turn_q <= set_turn_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(two_slots, NumSlots == 2)
  `CHR_ASSERT(offered_read_kept, locked_q |-> req_valid[owner_q])
  `CHR_ASSERT(offered_read_stable, rd_req_valid_o && !rd_req_ready_i |=>
              rd_req_valid_o && $stable(rd_req_o))
  `CHR_ASSERT(no_offer_at_drop_pulse, (rd_drop_o != '0) |-> !rd_req_valid_o)
  `CHR_ASSERT(offer_has_room, rd_req_valid_o |-> rd_room_i[rd_req_o.ctx])
  `CHR_ASSERT(clear_waits_once, clr_pend_q |-> (clr_valid == '0))
  `CHR_COVER(both_slots_loading, &busy_o)
  `CHR_COVER(drop_pulse_waits, locked_q && (drop_due != '0))
  `CHR_COVER(both_done, &done)
  `CHR_COVER(both_bounds, &set_valid)
  `CHR_COVER(both_clears, &clr_valid)

endmodule
