// Quad scoreboard: tag allocation, early or late decision and in-order retirement per position.
module chr_order
  import chr_pkg::*;
#(
    parameter int unsigned Depth        = ScoreboardDepth,
    parameter int unsigned NumPositions = QuadsPerSide * QuadsPerSide  // per slot
) (
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumContexts-1:0] cfg_i,
    input logic     [NumContexts-1:0] ctx_halt_i,

    // QUADS FROM THE RASTERIZER
    input  logic  [NumLanes-1:0] quad_valid_i,
    output logic  [NumLanes-1:0] quad_ready_o,
    input  quad_t [NumLanes-1:0] quad_i,

    // EARLY DEPTH AND STENCIL
    output logic         [NumLanes-1:0]       early_valid_o,
    input  logic         [NumLanes-1:0]       early_ready_i,
    output tagged_quad_t [NumLanes-1:0]       early_o,
    input  logic         [NumLanes-1:0]       ezs_valid_i,
    input  tag_t         [NumLanes-1:0]       ezs_tag_i,
    input  logic         [NumLanes-1:0][15:0] ezs_cov_i,

    // SHADER RETURN
    input  logic        [NumLanes-1:0] ret_valid_i,
    output logic        [NumLanes-1:0] ret_ready_o,
    input  shader_ret_t [NumLanes-1:0] ret_i,

    // RETIREMENT
    output logic    [NumLanes-1:0]      late_valid_o,
    input  logic    [NumLanes-1:0]      late_ready_i,
    output retire_t [NumLanes-1:0]      late_o,
    input  logic    [NumLanes-1:0]      late_done_valid_i,
    input  slot_t   [NumLanes-1:0]      late_done_slot_i,
    input  logic    [NumLanes-1:0][3:0] late_done_qx_i,
    input  logic    [NumLanes-1:0][3:0] late_done_qy_i,
    input  logic    [NumLanes-1:0]      commit_valid_i,
    input  slot_t   [NumLanes-1:0]      commit_slot_i,

    output logic [NumSlots-1:0] slot_idle_o
);

  `include "chr_assert.svh"

  localparam int unsigned TagBits = $clog2(Depth);
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned LaneBits = $clog2(NumLanes + 1);
  localparam int unsigned InDepth = 2;
  localparam int unsigned QueuedBits = $clog2(InDepth * NumLanes + 1);

  // INPUT QUEUES
  logic [NumLanes-1:0] in_valid;
  quad_t [NumLanes-1:0] in_quad;
  logic [NumLanes-1:0] in_accept;
  /* verilator lint_off UNUSEDSIGNAL */  // status outputs of the queues
  logic [NumLanes-1:0][1:0] in_count;
  logic [NumLanes-1:0] in_full;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 0; l < NumLanes; l++) begin : g_in
    chr_fifo #(
        .Width($bits(quad_t)),
        .Depth(InDepth)
    ) u_in (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(quad_valid_i[l]),
        .push_ready_o(quad_ready_o[l]),
        .push_data_i (quad_i[l]),
        .pop_valid_o (in_valid[l]),
        .pop_ready_i (in_accept[l]),
        .pop_data_o  (in_quad[l]),
        .count_o     (in_count[l]),
        .full_o      (in_full[l])
    );
  end

  // FREE LIST
  logic [NumLanes-1:0][TagBits-1:0] free_head;
  logic [CountBits-1:0] free_count;
  logic [LaneBits-1:0] alloc_num;
  logic [NumLanes-1:0] lane_free_valid;
  logic [NumLanes-1:0][TagBits-1:0] lane_free_tag;
  ctx_t [NumLanes-1:0] lane_free_ctx;

  chr_order_tagq #(
      .Depth   (Depth),
      .NumPush (NumLanes),
      .NumPop  (NumLanes),
      .InitFull(1'b1)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lane_free_valid),
      .push_tag_i  (lane_free_tag),
      .head_tag_o  (free_head),
      .pop_num_i   (alloc_num),
      .count_o     (free_count)
  );

  // ALLOCATION
  // Lanes take free tags in lane order. The quota counts the quads in flight
  // per context, including those allocated by lower lanes in this clock.
  logic [NumLanes-1:0] lane_room;
  logic [NumLanes-1:0][TagBits-1:0] alloc_tag;
  logic [NumContexts-1:0][CountBits-1:0] in_flight_d;
  logic [NumContexts-1:0][CountBits-1:0] in_flight_q;
  logic [NumContexts-1:0][8:0] quota_q;

  // The quota is registered here because the allocation decision fans out to
  // both lanes and the free list in the same clock. A new value takes effect
  // one clock later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quota_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        quota_q[c] <= cfg_i[c].quad_quota;
      end
    end
  end

  always_comb begin
    logic [LaneBits-1:0] taken;
    logic [LaneBits-1:0] same_ctx;
    logic [9:0] quota;
    taken = '0;
    in_accept = '0;
    alloc_tag = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      same_ctx = '0;
      for (int unsigned j = 0; j < l; j++) begin
        if (in_accept[j] && (in_quad[j].ctx == in_quad[l].ctx)) begin
          same_ctx = same_ctx + 1'b1;
        end
      end
      quota = {1'b0, quota_q[in_quad[l].ctx]};
      alloc_tag[l] = free_head[taken];
      in_accept[l] = in_valid[l] && lane_room[l] && (32'(free_count) > 32'(taken)) &&
          ((32'(in_flight_q[in_quad[l].ctx]) + 32'(same_ctx)) < 32'(quota));
      taken = taken + LaneBits'(in_accept[l]);
    end
    alloc_num = taken;
  end

  // Each context's count moves by the sum of its events in one adder.
  always_comb begin
    logic signed [LaneBits:0] delta;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      delta = '0;
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (in_accept[l] && (32'(in_quad[l].ctx) == c)) begin
          delta = delta + 1'b1;
        end
        if (lane_free_valid[l] && (32'(lane_free_ctx[l]) == c)) begin
          delta = delta - 1'b1;
        end
      end
      in_flight_d[c] = in_flight_q[c] + CountBits'(delta);
    end
  end

  // LANES
  logic [NumLanes-1:0][NumSlots-1:0] lane_busy;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    chr_order_lane #(
        .Lane        (l),
        .Depth       (Depth),
        .NumPositions(NumPositions)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .ctx_halt_i       (ctx_halt_i),
        .room_o           (lane_room[l]),
        .alloc_valid_i    (in_accept[l]),
        .alloc_tag_i      (alloc_tag[l]),
        .alloc_quad_i     (in_quad[l]),
        .early_valid_o    (early_valid_o[l]),
        .early_ready_i    (early_ready_i[l]),
        .early_o          (early_o[l]),
        .ezs_valid_i      (ezs_valid_i[l]),
        .ezs_tag_i        (ezs_tag_i[l]),
        .ezs_cov_i        (ezs_cov_i[l]),
        .ret_valid_i      (ret_valid_i[l]),
        .ret_ready_o      (ret_ready_o[l]),
        .ret_i            (ret_i[l]),
        .late_valid_o     (late_valid_o[l]),
        .late_ready_i     (late_ready_i[l]),
        .late_o           (late_o[l]),
        .late_done_valid_i(late_done_valid_i[l]),
        .late_done_slot_i (late_done_slot_i[l]),
        .late_done_qx_i   (late_done_qx_i[l]),
        .late_done_qy_i   (late_done_qy_i[l]),
        .commit_valid_i   (commit_valid_i[l]),
        .commit_slot_i    (commit_slot_i[l]),
        .free_valid_o     (lane_free_valid[l]),
        .free_tag_o       (lane_free_tag[l]),
        .free_ctx_o       (lane_free_ctx[l]),
        .slot_busy_o      (lane_busy[l])
    );
  end

  // SLOT STATUS
  // Quads still in the input queues keep their slot busy too.
  logic [NumSlots-1:0][QueuedBits-1:0] queued_d;
  logic [NumSlots-1:0][QueuedBits-1:0] queued_q;

  always_comb begin
    queued_d = queued_q;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (quad_valid_i[l] && quad_ready_o[l]) begin
        queued_d[quad_i[l].slot] = queued_d[quad_i[l].slot] + 1'b1;
      end
      if (in_accept[l]) begin
        queued_d[in_quad[l].slot] = queued_d[in_quad[l].slot] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slot_idle_o[s] = (queued_q[s] == '0);
      for (int unsigned l = 0; l < NumLanes; l++) begin
        if (lane_busy[l][s]) begin
          slot_idle_o[s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      queued_q <= '0;
    end else begin
      in_flight_q <= in_flight_d;
      queued_q <= queued_d;
    end
  end

  // ASSERTIONS
  for (genvar c = 0; c < NumContexts; c++) begin : g_ctx_checks
    `CHR_ASSERT(in_flight_bounded, 32'(in_flight_q[c]) <= Depth)
  end

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_checks
    `CHR_ASSERT(quad_payload_stable,
                quad_valid_i[l] && !quad_ready_o[l] |=> quad_valid_i[l] && $stable(quad_i[l]))
    `CHR_ASSERT(ezs_on_valid_tag, ezs_valid_i[l] |-> !$isunknown(ezs_tag_i[l]))
    `CHR_ASSERT_KNOWN(quad_valid_known, quad_valid_i[l])
    `CHR_ASSERT_KNOWN(early_ready_known, early_ready_i[l])
    `CHR_ASSERT_KNOWN(late_ready_known, late_ready_i[l])
  end

  `CHR_ASSERT(free_count_bounded, 32'(free_count) <= Depth)
  `CHR_ASSERT(alloc_within_free, 32'(alloc_num) <= 32'(free_count))

endmodule
