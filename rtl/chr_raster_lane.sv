// One lane: a push register, the queue of block entries and the output of covered quads.
module chr_raster_lane
  import chr_pkg::*;
  import chr_raster_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic        room_o,        // the push register takes an entry this clock
    input  logic        push_valid_i,
    input  lane_entry_t push_i,
    output tri_idx_t    head_idx_o,    // triangle of the head entry
    input  tri_attr_t   attr_i,        // attributes of the head's triangle
    output logic        head_done_o,   // last quad of the head taken
    output logic        quad_valid_o,
    input  logic        quad_ready_i,
    output quad_t       quad_o
);

  `include "chr_assert.svh"

  logic stage_valid_d;
  logic stage_valid_q;
  lane_entry_t stage_q;
  logic queue_ready;
  logic head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the slot is not read here
  lane_entry_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CandPerLane-1:0] done_d;
  logic [CandPerLane-1:0] done_q;
  logic [CandPerLane-1:0] occupied;
  logic [CandPerLane-1:0] remaining;
  logic [CandPerLane-1:0] pick;
  logic [CandIdxWidth-1:0] pick_idx;
  logic last;
  logic out_free;
  logic load;
  logic out_valid_d;
  logic out_valid_q;
  quad_t out_d;
  quad_t out_q;

  // PUSH REGISTER
  // The push stage's HiZ answer only sets the valid bit here, so it does not reach the
  // queue. The room depends on registers alone, and the payload loads whenever the
  // register is free.
  assign room_o = !stage_valid_q || queue_ready;
  assign stage_valid_d = push_valid_i || (stage_valid_q && !queue_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= stage_valid_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (room_o) begin
      stage_q <= push_i;
    end
  end

  // QUEUE
  chr_fifo #(
      .Width ($bits(lane_entry_t)),
      .Depth (LaneDepth),
      .UseRam(1'b1)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stage_valid_q),
      .push_ready_o(queue_ready),
      .push_data_i (stage_q),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_done_o),
      .pop_data_o  (head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count_o     (),
      .full_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head_idx_o = head.idx;

  // CANDIDATE SELECTION
  always_comb begin
    for (int i = 0; i < CandPerLane; i++) begin
      occupied[i] = |head.coverage[i];
    end
    remaining = occupied & ~done_q;

    pick = '0;
    pick_idx = '0;
    for (int i = CandPerLane - 1; i >= 0; i--) begin
      if (remaining[i]) begin
        pick = '0;
        pick[i] = 1'b1;
        pick_idx = CandIdxWidth'(i);
      end
    end
    last = ((remaining & ~pick) == '0);
  end

  assign out_free = !out_valid_q || quad_ready_i;
  assign load = head_valid && out_free && (remaining != '0);
  assign head_done_o = load && last;

  always_comb begin
    done_d = done_q;
    if (head_done_o) begin
      done_d = '0;
    end else if (load) begin
      done_d = done_q | pick;
    end
  end

  // QUAD
  always_comb begin
    logic [1:0] qx;
    logic [1:0] qy;
    qx = 2'(Lane + NumLanes * (32'(pick_idx) % ColsPerLane));
    qy = 2'(32'(pick_idx) / ColsPerLane);

    out_d.slot = attr_i.slot;
    out_d.ctx = attr_i.ctx;
    out_d.tx = attr_i.tx;
    out_d.ty = attr_i.ty;
    out_d.qx = {head.bx, qx};
    out_d.qy = {head.by, qy};
    out_d.coverage = head.coverage[pick_idx];
    out_d.prim_id = attr_i.prim_id;
    out_d.z = attr_i.z;
    out_d.iw = attr_i.iw;
    out_d.p1 = attr_i.p1;
    out_d.p2 = attr_i.p2;
    out_d.iw_exp = attr_i.iw_exp;
    out_d.st = attr_i.st;
  end

  assign out_valid_d = load || (out_valid_q && !quad_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      done_q <= done_d;
      out_valid_q <= out_valid_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= out_d;
    end
  end

  assign quad_valid_o = out_valid_q;
  assign quad_o = out_q;

  // ASSERTIONS
  `CHR_ASSERT(push_has_room, push_valid_i |-> room_o)
  `CHR_ASSERT(entry_not_empty, head_valid |-> remaining != '0)
  `CHR_ASSERT(quad_covered, quad_valid_o |-> quad_o.coverage != '0)
  `CHR_ASSERT(quad_on_lane, quad_valid_o |-> (32'(quad_o.qx) % NumLanes) == Lane)
  `CHR_ASSERT(quad_stable, quad_valid_o && !quad_ready_i |=> quad_valid_o && $stable(quad_o))
  `CHR_ASSERT_KNOWN(quad_valid_known, quad_valid_o)
  `CHR_ASSERT_KNOWN(quad_ready_known, quad_ready_i)

endmodule
