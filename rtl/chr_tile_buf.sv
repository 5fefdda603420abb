// Tile buffer: two banks of color and depth planes with clear flags, load, store, save and restore.
module chr_tile_buf
  import chr_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // PREPARE
    input  logic      prep_valid_i,
    output logic      prep_ready_o,
    input  tile_job_t prep_i,
    output logic      prep_done_o,
    output slot_t     prep_done_slot_o,
    input  logic      prep_drop_i,
    input  slot_t     prep_drop_slot_i,

    // STORE
    input  logic  store_valid_i,
    output logic  store_ready_o,
    input  slot_t store_slot_i,
    input  ctx_t  store_ctx_i,  // context of the slot's job, prepared or not
    input  logic  store_discard_i,
    input  logic  store_save_i,
    input  resume_t store_resume_i,
    output logic  store_sent_o,
    output slot_t store_sent_slot_o,
    output logic  store_acked_o,
    output ctx_t  store_acked_ctx_o,

    // DEPTH PLANE, PER LANE
    input  logic      [NumLanes-1:0] zrd_valid_i,
    input  plane_rd_t [NumLanes-1:0] zrd_i,
    output word_t     [NumLanes-1:0] zrd_data_o,
    input  logic      [NumLanes-1:0] zwr_valid_i,
    input  plane_wr_t [NumLanes-1:0] zwr_i,

    // COLOR PLANE, PER LANE
    input  logic      [NumLanes-1:0] crd_valid_i,
    input  plane_rd_t [NumLanes-1:0] crd_i,
    output word_t     [NumLanes-1:0] crd_data_o,
    input  logic      [NumLanes-1:0] cwr_valid_i,
    input  plane_wr_t [NumLanes-1:0] cwr_i,

    // MEMORY READ CLIENT
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic [NumContexts-1:0] rd_room_i,
    output logic [NumContexts-1:0] rd_drop_o,
    input  logic        rd_rsp_valid_i,
    output logic        rd_rsp_ready_o,
    input  mem_rd_rsp_t rd_rsp_i,

    // MEMORY WRITE CLIENT
    output logic        wr_req_valid_o,
    input  logic        wr_req_ready_i,
    output mem_wr_req_t wr_req_o,
    output logic        wr_dat_valid_o,
    input  logic        wr_dat_ready_i,
    output mem_wr_dat_t wr_dat_o,
    input  logic        wr_rsp_valid_i,
    output logic        wr_rsp_ready_o,
    input  mem_wr_rsp_t wr_rsp_i,

    // HIZ
    output logic     hiz_clr_valid_o,
    output slot_t    hiz_clr_slot_o,
    output depth_t   hiz_clr_z_o,
    output logic     hiz_set_valid_o,
    output hiz_set_t hiz_set_o,
    input  hiz_bound_t [NumSlots-1:0][NumBlocks-1:0] hiz_bounds_i,

    // WRITE ROOM
    input  logic [NumContexts-1:0] wr_room_i
);

  `include "chr_assert.svh"

  localparam int unsigned NumPlanes = 2;
  localparam int unsigned PlaneColor = 0;
  localparam int unsigned PlaneDepth = 1;

  typedef logic [WordsPerLane-1:0] flags_t;

  // UNIT PORTS BY PLANE
  logic      [NumPlanes-1:0][NumLanes-1:0] unit_rd_valid;
  plane_rd_t [NumPlanes-1:0][NumLanes-1:0] unit_rd;
  logic      [NumPlanes-1:0][NumLanes-1:0] unit_wr_valid;
  plane_wr_t [NumPlanes-1:0][NumLanes-1:0] unit_wr;
  word_t     [NumPlanes-1:0][NumLanes-1:0] unit_data_q;

  assign unit_rd_valid[PlaneColor] = crd_valid_i;
  assign unit_rd_valid[PlaneDepth] = zrd_valid_i;
  assign unit_rd[PlaneColor] = crd_i;
  assign unit_rd[PlaneDepth] = zrd_i;
  assign unit_wr_valid[PlaneColor] = cwr_valid_i;
  assign unit_wr_valid[PlaneDepth] = zwr_valid_i;
  assign unit_wr[PlaneColor] = cwr_i;
  assign unit_wr[PlaneDepth] = zwr_i;
  assign crd_data_o = unit_data_q[PlaneColor];
  assign zrd_data_o = unit_data_q[PlaneDepth];

  // PREPARE ENGINES
  logic       [NumSlots-1:0]               load_busy;
  logic                                    load_done;
  slot_t                                   load_done_slot;
  logic       [NumSlots-1:0]               info_valid;
  ctx_t       [NumSlots-1:0]               info_ctx;
  format_e    [NumSlots-1:0]               info_fmt;
  logic       [NumSlots-1:0]               info_half;
  addr_t      [NumSlots-1:0]               info_color_row;
  addr_t      [NumSlots-1:0]               info_pitch;
  addr_t      [NumSlots-1:0]               info_depth_tile;
  logic       [NumSlots-1:0][         5:0] info_rows;
  logic       [NumSlots-1:0][         5:0] info_cols;
  logic       [NumSlots-1:0]               info_color_store;
  logic       [NumSlots-1:0]               info_depth_store;
  logic       [NumSlots-1:0][        15:0] info_index;
  addr_t      [NumSlots-1:0]               info_save_base;
  logic       [NumSlots-1:0]               flag_set;
  logic       [NumSlots-1:0]               flag_load;
  flags_t     [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] flag_value;
  logic       [NumSlots-1:0][NumLanes-1:0] load_wr_valid;
  logic       [NumSlots-1:0][NumLanes-1:0] load_wr_depth;
  word_addr_t [NumSlots-1:0][NumLanes-1:0] load_wr_word;
  word_t      [NumSlots-1:0][NumLanes-1:0] load_wr_data;

  chr_tile_buf_load u_load (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_valid_i       (prep_valid_i),
      .job_ready_o       (prep_ready_o),
      .job_i             (prep_i),
      .done_o            (load_done),
      .done_slot_o       (load_done_slot),
      .busy_o            (load_busy),
      .drop_i            (prep_drop_i),
      .drop_slot_i       (prep_drop_slot_i),
      .info_valid_o      (info_valid),
      .info_ctx_o        (info_ctx),
      .info_fmt_o        (info_fmt),
      .info_half_o       (info_half),
      .info_color_row_o  (info_color_row),
      .info_pitch_o      (info_pitch),
      .info_depth_tile_o (info_depth_tile),
      .info_rows_o       (info_rows),
      .info_cols_o       (info_cols),
      .info_color_store_o(info_color_store),
      .info_depth_store_o(info_depth_store),
      .info_index_o      (info_index),
      .info_save_base_o  (info_save_base),
      .flag_set_o        (flag_set),
      .flag_load_o       (flag_load),
      .flag_value_o      (flag_value),
      .wr_valid_o        (load_wr_valid),
      .wr_depth_o        (load_wr_depth),
      .wr_word_o         (load_wr_word),
      .wr_data_o         (load_wr_data),
      .rd_req_valid_o    (rd_req_valid_o),
      .rd_req_ready_i    (rd_req_ready_i),
      .rd_req_o          (rd_req_o),
      .rd_room_i         (rd_room_i),
      .rd_drop_o         (rd_drop_o),
      .rd_rsp_valid_i    (rd_rsp_valid_i),
      .rd_rsp_ready_o    (rd_rsp_ready_o),
      .rd_rsp_i          (rd_rsp_i),
      .hiz_clr_valid_o   (hiz_clr_valid_o),
      .hiz_clr_slot_o    (hiz_clr_slot_o),
      .hiz_clr_z_o       (hiz_clr_z_o),
      .hiz_set_valid_o   (hiz_set_valid_o),
      .hiz_set_o         (hiz_set_o)
  );

  assign prep_done_o = load_done;
  assign prep_done_slot_o = load_done_slot;

  // SLOT DESCRIPTIONS
  ctx_t    [NumSlots-1:0]       slot_ctx_q;
  format_e [NumSlots-1:0]       slot_fmt_q;
  logic    [NumSlots-1:0]       slot_half_q;
  addr_t   [NumSlots-1:0]       slot_color_row_q;
  addr_t   [NumSlots-1:0]       slot_pitch_q;
  addr_t   [NumSlots-1:0]       slot_depth_tile_q;
  logic    [NumSlots-1:0][ 5:0] slot_rows_q;
  logic    [NumSlots-1:0][ 5:0] slot_cols_q;
  logic    [NumSlots-1:0]       slot_color_store_q;
  logic    [NumSlots-1:0]       slot_depth_store_q;
  logic    [NumSlots-1:0][15:0] slot_index_q;
  addr_t   [NumSlots-1:0]       slot_save_base_q;
  logic    [NumSlots-1:0][63:0] clear_color_q;  // one RGBA16F sample or two 32-bit fields
  logic    [NumSlots-1:0][31:0] clear_depth_q;
  logic                         prep_take;
  logic    [           63:0]    clear_pattern;

  assign prep_take = prep_valid_i && prep_ready_o;

  // Clear pattern
  // Narrow formats keep the stored bits in the low end of each field and zeros above.
  always_comb begin
    case (prep_i.pass.color_fmt)
      FMT_RGBA16F: clear_pattern = prep_i.pass.clear_color;
      FMT_R8:      clear_pattern = {2{24'd0, prep_i.pass.clear_color[7:0]}};
      FMT_RGB565, FMT_RGBA4, FMT_RG8: clear_pattern = {2{16'd0, prep_i.pass.clear_color[15:0]}};
      default:     clear_pattern = {2{prep_i.pass.clear_color[31:0]}};
    endcase
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NumSlots; s++) begin
      if (info_valid[s]) begin
        slot_ctx_q[s]         <= info_ctx[s];
        slot_fmt_q[s]         <= info_fmt[s];
        slot_half_q[s]        <= info_half[s];
        slot_color_row_q[s]   <= info_color_row[s];
        slot_pitch_q[s]       <= info_pitch[s];
        slot_depth_tile_q[s]  <= info_depth_tile[s];
        slot_rows_q[s]        <= info_rows[s];
        slot_cols_q[s]        <= info_cols[s];
        slot_color_store_q[s] <= info_color_store[s];
        slot_depth_store_q[s] <= info_depth_store[s];
        slot_index_q[s]       <= info_index[s];
        slot_save_base_q[s]   <= info_save_base[s];
      end
    end
    if (prep_take) begin
      clear_color_q[prep_i.slot] <= clear_pattern;
      clear_depth_q[prep_i.slot] <= {prep_i.pass.clear_stencil, prep_i.pass.clear_depth};
    end
  end

  // STORE ENGINES
  // Each bank has its own store engine, so a store whose context waits for
  // write room never holds the other slot's store.
  logic       [NumSlots-1:0]                              store_busy;
  logic       [NumSlots-1:0]                              engine_ready;
  logic       [NumSlots-1:0]                              engine_sent;
  logic       [NumSlots-1:0]                              engine_empty;
  ctx_t       [NumSlots-1:0]                              engine_ctx;
  logic       [NumSlots-1:0]                              engine_done;
  logic       [NumSlots-1:0][NumLanes-1:0]                store_rd_valid;
  logic       [NumSlots-1:0]                              store_rd_depth;
  word_addr_t [NumSlots-1:0][NumLanes-1:0]                store_rd_word;
  word_t      [NumSlots-1:0][NumLanes-1:0]                store_data_q;
  flags_t     [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] store_flags;
  logic       [NumSlots-1:0]                              engine_req_valid;
  logic       [NumSlots-1:0]                              engine_req_ready;
  mem_wr_req_t [NumSlots-1:0]                             engine_req;
  logic       [NumSlots-1:0]                              engine_dat_valid;
  logic       [NumSlots-1:0]                              engine_dat_ready;
  mem_wr_dat_t [NumSlots-1:0]                             engine_dat;
  logic                                                   track_free;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_store
    chr_tile_buf_store u_store (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .store_valid_i     (store_valid_i && (store_slot_i == slot_t'(slot)) && track_free),
        .store_ready_o     (engine_ready[slot]),
        .store_slot_i      (store_slot_i),
        .store_discard_i   (store_discard_i),
        .store_save_i      (store_save_i),
        .store_resume_i    (store_resume_i),
        .store_sent_o      (engine_sent[slot]),
        .empty_o           (engine_empty[slot]),
        .ctx_o             (engine_ctx[slot]),
        .requests_done_o   (engine_done[slot]),
        .busy_o            (store_busy[slot]),
        .info_ctx_i        (slot_ctx_q),
        .info_fmt_i        (slot_fmt_q),
        .info_half_i       (slot_half_q),
        .info_color_row_i  (slot_color_row_q),
        .info_pitch_i      (slot_pitch_q),
        .info_depth_tile_i (slot_depth_tile_q),
        .info_rows_i       (slot_rows_q),
        .info_cols_i       (slot_cols_q),
        .info_color_store_i(slot_color_store_q),
        .info_depth_store_i(slot_depth_store_q),
        .info_index_i      (slot_index_q),
        .info_save_base_i  (slot_save_base_q),
        .flags_i           (store_flags[slot]),
        .bounds_i          (hiz_bounds_i[slot]),
        .rd_valid_o        (store_rd_valid[slot]),
        .rd_depth_o        (store_rd_depth[slot]),
        .rd_word_o         (store_rd_word[slot]),
        .rd_data_i         (store_data_q[slot]),
        .wr_req_valid_o    (engine_req_valid[slot]),
        .wr_req_ready_i    (engine_req_ready[slot]),
        .wr_req_o          (engine_req[slot]),
        .wr_dat_valid_o    (engine_dat_valid[slot]),
        .wr_dat_ready_i    (engine_dat_ready[slot]),
        .wr_dat_o          (engine_dat[slot])
    );
  end

  logic store_take;

  assign store_ready_o = engine_ready[store_slot_i] && track_free;
  assign store_take = store_valid_i && store_ready_o;

  // Write channel
  // The channel is held by one engine from its request to the last beat of
  // that request's data, so the engines switch at request boundaries. Only a
  // request whose context has write room is offered, and an offer stays with
  // its engine until the port takes it. Room falls only when the port takes a
  // request of the context, so an offered request keeps its room. A save goes
  // ahead of a store, so that the preempted context's save does not alternate
  // with its own regulated store of the other slot.
  logic  [NumSlots-1:0] engine_eligible;
  logic  [NumSlots-1:0] engine_urgent;
  logic  write_locked_q;
  slot_t write_owner_q;
  logic  offer_held_q;
  slot_t offer_q;
  slot_t offer;
  logic  request_take;
  logic  data_take;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_eligible
    assign engine_eligible[slot] = engine_req_valid[slot] && wr_room_i[engine_req[slot].ctx];
    assign engine_urgent[slot] = engine_eligible[slot] && engine_req[slot].exempt;
  end

  always_comb begin
    offer = write_owner_q;
    if (offer_held_q) begin
      offer = offer_q;
    end else if (|engine_urgent) begin
      for (int slot = NumSlots - 1; slot >= 0; slot--) begin
        if (engine_urgent[slot]) begin
          offer = slot_t'(slot);
        end
      end
    end else if (!engine_eligible[write_owner_q]) begin
      for (int slot = NumSlots - 1; slot >= 0; slot--) begin
        if (engine_eligible[slot]) begin
          offer = slot_t'(slot);
        end
      end
    end else begin
      // The last owner yields to a waiting engine
      for (int slot = NumSlots - 1; slot >= 0; slot--) begin
        if (engine_eligible[slot] && (slot_t'(slot) != write_owner_q)) begin
          offer = slot_t'(slot);
        end
      end
    end
  end

  assign wr_req_valid_o = !write_locked_q && engine_eligible[offer];
  assign wr_req_o = engine_req[offer];
  assign request_take = wr_req_valid_o && wr_req_ready_i;
  assign wr_dat_valid_o = write_locked_q && engine_dat_valid[write_owner_q];
  assign wr_dat_o = engine_dat[write_owner_q];
  assign data_take = wr_dat_valid_o && wr_dat_ready_i;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_grant
    assign engine_req_ready[slot] = request_take && (offer == slot_t'(slot));
    assign engine_dat_ready[slot] = write_locked_q && (write_owner_q == slot_t'(slot)) &&
        wr_dat_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_locked_q <= 1'b0;
      write_owner_q  <= '0;
      offer_held_q   <= 1'b0;
      offer_q        <= '0;
    end else begin
      if (request_take) begin
        write_locked_q <= 1'b1;
        write_owner_q  <= offer;
      end else if (data_take && wr_dat_o.last) begin
        write_locked_q <= 1'b0;
      end
      offer_held_q <= wr_req_valid_o && !wr_req_ready_i;
      offer_q      <= offer;
    end
  end

  // Responses and acknowledges
  // A request is counted a clock after the port takes it, which keeps the
  // room and offer logic out of the counters. Its response comes after its
  // data, so never within that clock.
  logic  issue_q;
  slot_t issue_engine_q;
  ctx_t  issue_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= request_take;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_engine_q <= offer;
    issue_ctx_q    <= wr_req_o.ctx;
  end

  assign wr_rsp_ready_o = 1'b1;

  // A store is tracked under the context given with it, not the slot's
  // description, because a halted context's tile that skipped its preparation
  // is released from a slot last prepared for another context.
  chr_tile_buf_track u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .open_i        (store_take),
      .open_engine_i (store_slot_i),
      .open_ctx_i    (store_ctx_i),
      .open_empty_i  (engine_empty[store_slot_i]),
      .free_o        (track_free),
      .issue_i       (issue_q),
      .issue_engine_i(issue_engine_q),
      .issue_ctx_i   (issue_ctx_q),
      .close_i       (engine_done),
      .acked_o       (store_acked_o),
      .acked_ctx_o   (store_acked_ctx_o),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i      (wr_rsp_i)
  );

  // Sent pulses
  // Two engines can finish in one clock (an empty store beside a last beat),
  // so a pulse waits a clock when the other engine's goes out.
  logic  [NumSlots-1:0] sent_wait_d;
  logic  [NumSlots-1:0] sent_wait_q;
  logic                 sent_d;
  slot_t                sent_slot_d;

  always_comb begin
    sent_wait_d = sent_wait_q | engine_sent;
    sent_d = 1'b0;
    sent_slot_d = '0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (sent_wait_d[slot]) begin
        sent_d = 1'b1;
        sent_slot_d = slot_t'(slot);
      end
    end
    if (sent_d) begin
      sent_wait_d[sent_slot_d] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_wait_q <= '0;
    end else begin
      sent_wait_q <= sent_wait_d;
    end
  end

  assign store_sent_o = sent_d;
  assign store_sent_slot_o = sent_slot_d;

  // BANKS
  // Bank b belongs to slot b. The prepare and store engines own their slot's
  // bank, and the lane ports reach only banks of slots that are rendering.
  word_t [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] ram_rdata;
  logic [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] ram_we;
  word_addr_t [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] ram_waddr;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_plane
      for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
        logic       store_read;
        logic       unit_read;
        logic       load_write;
        logic       unit_write;
        logic       re;
        word_addr_t raddr;
        word_t      wdata;

        assign store_read = store_rd_valid[slot][lane] &&
            (store_rd_depth[slot] == (plane == PlaneDepth));
        assign unit_read = unit_rd_valid[plane][lane] &&
            (unit_rd[plane][lane].slot == slot_t'(slot));
        assign load_write = load_wr_valid[slot][lane] &&
            (load_wr_depth[slot][lane] == (plane == PlaneDepth));
        assign unit_write = unit_wr_valid[plane][lane] &&
            (unit_wr[plane][lane].slot == slot_t'(slot));

        assign re = store_read || unit_read;
        assign raddr = store_read ? store_rd_word[slot][lane] : unit_rd[plane][lane].word;
        assign ram_we[slot][plane][lane] = load_write || unit_write;
        assign ram_waddr[slot][plane][lane] = load_write ? load_wr_word[slot][lane] :
            unit_wr[plane][lane].word;
        assign wdata = load_write ? load_wr_data[slot][lane] : unit_wr[plane][lane].data;

        chr_ram_1r1w #(
            .Width(WordBits),
            .Depth(WordsPerLane)
        ) u_ram (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .re_i   (re),
            .raddr_i(raddr),
            .rdata_o(ram_rdata[slot][plane][lane]),
            .we_i   (ram_we[slot][plane][lane]),
            .waddr_i(ram_waddr[slot][plane][lane]),
            .wdata_i(wdata)
        );

        `CHR_ASSERT(one_reader, !(store_read && unit_read))
        `CHR_ASSERT(one_writer, !(load_write && unit_write))
      end
    end
  end

  // CLEAR FLAGS
  // A set flag makes a word read as the clear value, and writing the word
  // clears it. Prepare sets every flag of the slot.
  // Load writes and flag loads reach the flags a clock late. They are gated
  // by the scheduler's drop, which arrives late in the clock, and would
  // otherwise pass on through the word decode of every flag. A slot's flags
  // are read only once it is live, clocks after its last load write.
  flags_t [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] flag_d;
  flags_t [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] flag_q;
  logic       [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] load_clear_q;
  word_addr_t [NumSlots-1:0][NumLanes-1:0]                load_clear_word_q;
  logic       [NumSlots-1:0]                              flag_load_q;
  flags_t     [NumSlots-1:0][NumPlanes-1:0][NumLanes-1:0] flag_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_clear_q <= '0;
      flag_load_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          load_clear_q[slot][PlaneColor][lane] <= load_wr_valid[slot][lane] &&
              !load_wr_depth[slot][lane];
          load_clear_q[slot][PlaneDepth][lane] <= load_wr_valid[slot][lane] &&
              load_wr_depth[slot][lane];
        end
      end
      flag_load_q <= flag_load;
    end
  end

  always_ff @(posedge clk_i) begin
    load_clear_word_q <= load_wr_word;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (flag_load[slot]) begin
        flag_value_q[slot] <= flag_value[slot];
      end
    end
  end

  always_comb begin
    flag_d = flag_q;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (load_clear_q[slot][plane][lane]) begin
            flag_d[slot][plane][lane][load_clear_word_q[slot][lane]] = 1'b0;
          end
        end
      end
      if (flag_set[slot]) begin
        flag_d[slot] = '1;
      end
      if (flag_load_q[slot]) begin
        flag_d[slot] = flag_value_q[slot];
      end
    end

    // Lane writes
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned plane = 0; plane < NumPlanes; plane++) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (unit_wr_valid[plane][lane] && (unit_wr[plane][lane].slot == slot_t'(slot))) begin
            flag_d[slot][plane][lane][unit_wr[plane][lane].word] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '1;
    end else begin
      flag_q <= flag_d;
    end
  end

  assign store_flags = flag_q;

  // READ DATA
  // Stage 1 samples the flag beside the RAM read, stage 2 picks the bank and
  // the clear value.
  word_t [NumSlots-1:0][NumPlanes-1:0] clear_word;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_clear_word
    assign clear_word[slot][PlaneColor] = {(WordBits / 64) {clear_color_q[slot]}};
    assign clear_word[slot][PlaneDepth] = {(WordBits / 32) {clear_depth_q[slot]}};
  end

  logic  [NumPlanes-1:0][NumLanes-1:0] unit_flag_q;
  slot_t [NumPlanes-1:0][NumLanes-1:0] unit_slot_q;
  logic  [ NumSlots-1:0][NumLanes-1:0] store_flag_q;
  logic  [ NumSlots-1:0]               store_depth_q;

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_unit_out
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      plane_rd_t request;
      word_t     data;

      assign request = unit_rd[plane][lane];
      assign data = unit_flag_q[plane][lane] ? clear_word[unit_slot_q[plane][lane]][plane] :
          ram_rdata[unit_slot_q[plane][lane]][plane][lane];

      always_ff @(posedge clk_i) begin
        if (unit_rd_valid[plane][lane]) begin
          unit_flag_q[plane][lane] <= flag_q[request.slot][plane][lane][request.word];
          unit_slot_q[plane][lane] <= request.slot;
        end
        unit_data_q[plane][lane] <= data;
      end
    end
  end

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_store_out
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      word_t data;

      assign data = store_flag_q[slot][lane] ? clear_word[slot][store_depth_q[slot]] :
          ram_rdata[slot][store_depth_q[slot]][lane];

      always_ff @(posedge clk_i) begin
        if (store_rd_valid[slot][lane]) begin
          store_flag_q[slot][lane] <=
              flag_q[slot][store_rd_depth[slot]][lane][store_rd_word[slot][lane]];
        end
        store_data_q[slot][lane] <= data;
      end
    end

    always_ff @(posedge clk_i) begin
      if (store_rd_valid[slot] != '0) begin
        store_depth_q[slot] <= store_rd_depth[slot];
      end
    end
  end

  // SLOT OWNERSHIP
  logic [NumSlots-1:0] live_d;
  logic [NumSlots-1:0] live_q;

  always_comb begin
    live_d = live_q;
    if (load_done) begin
      live_d[load_done_slot] = 1'b1;
    end
    if (store_take) begin
      live_d[store_slot_i] = 1'b0;
    end
    if (prep_drop_i) begin
      live_d[prep_drop_slot_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(read_latency_is_two, PlaneRdLatency == 2)
  `CHR_ASSERT(prep_payload_stable, prep_valid_i && !prep_ready_o |=> prep_valid_i && $stable(prep_i
                                                                                                ))
  `CHR_ASSERT(store_payload_stable, store_valid_i && !store_ready_o |=> store_valid_i &&
                                    $stable(store_slot_i) && $stable(store_ctx_i) &&
                                    $stable(store_discard_i))
  `CHR_ASSERT(prep_of_idle_slot, prep_take |-> !live_q[prep_i.slot])
  // A halted context's tile that skipped its preparation is released by a
  // discarding store, which touches no bank.
  `CHR_ASSERT(store_of_live_slot, store_take && !store_discard_i |-> live_q[store_slot_i])
  `CHR_ASSERT(store_ctx_of_live_slot,
              store_take && live_q[store_slot_i] |-> (engine_ctx[store_slot_i] == store_ctx_i))
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_engine_checks
    `CHR_ASSERT(flags_set_off_line, flag_set[slot] |-> !live_q[slot])
    `CHR_ASSERT(flags_loaded_off_line, flag_load[slot] |-> !live_q[slot])
    `CHR_ASSERT(flag_load_after_writes, flag_load[slot] |-> (load_wr_valid[slot] == '0))
    `CHR_ASSERT(late_clears_off_line, (load_clear_q[slot] != '0) |-> !live_q[slot])
    `CHR_ASSERT(late_flag_load_off_line, flag_load_q[slot] |-> !live_q[slot] && !flag_set[slot])
    `CHR_ASSERT(late_clears_before_set, (load_clear_q[slot] != '0) |-> !flag_set[slot])
    `CHR_ASSERT(store_keeps_flags, flag_set[slot] |-> !store_busy[slot])
    `CHR_ASSERT(load_writes_own_slot, (load_wr_valid[slot] != '0) |-> load_busy[slot] &&
                !live_q[slot])
    `CHR_ASSERT(engines_on_different_banks, load_busy[slot] |-> !store_busy[slot])
  end
  `CHR_ASSERT(drop_of_preparing_slot,
              prep_drop_i |-> !store_busy[prep_drop_slot_i])
  `CHR_ASSERT_KNOWN(known_drop, prep_drop_i)
  `CHR_ASSERT(write_data_after_request, wr_dat_valid_o |-> write_locked_q)
  `CHR_ASSERT(write_request_stable,
              wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  `CHR_ASSERT_KNOWN(known_prep_valid, prep_valid_i)
  `CHR_ASSERT_KNOWN(known_store_valid, store_valid_i)

  for (genvar plane = 0; plane < NumPlanes; plane++) begin : g_owner
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      `CHR_ASSERT(read_of_live_slot,
                  unit_rd_valid[plane][lane] |-> live_q[unit_rd[plane][lane].slot])
      `CHR_ASSERT(write_of_live_slot,
                  unit_wr_valid[plane][lane] |-> live_q[unit_wr[plane][lane].slot])
      `CHR_ASSERT(read_not_loading,
                  unit_rd_valid[plane][lane] |-> !load_busy[unit_rd[plane][lane].slot])
      `CHR_ASSERT(
          read_not_storing,
          unit_rd_valid[plane][lane] |-> !store_busy[unit_rd[plane][lane].slot])
      `CHR_ASSERT(write_not_loading,
                  unit_wr_valid[plane][lane] |-> !load_busy[unit_wr[plane][lane].slot])
      `CHR_ASSERT(
          write_not_storing,
          unit_wr_valid[plane][lane] |-> !store_busy[unit_wr[plane][lane].slot])
      `CHR_ASSERT_KNOWN(known_read_valid, unit_rd_valid[plane][lane])
      `CHR_ASSERT_KNOWN(known_write_valid, unit_wr_valid[plane][lane])
    end
  end

endmodule
