// Per-pixel 1/w and perspective-correct barycentrics for quads sent to the shader cores.
module chr_dispatch
  import chr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // QUADS FROM DEPTH AND STENCIL
    input  logic         in_valid_i,
    output logic         in_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // slot, z plane and most of the state stay behind
    input  tagged_quad_t in_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // SHADER DISPATCH
    output logic         disp_valid_o,
    input  logic         disp_ready_i,
    output shader_quad_t disp_o,

    // QUAD_COUNT
    output logic cnt_valid_o,
    output ctx_t cnt_ctx_o
);

  `include "chr_assert.svh"

  localparam int unsigned NumPlanes = 3;  // IW, P1, P2
  localparam int unsigned PlaneIw = 0;
  localparam int unsigned PlaneP1 = 1;
  localparam int unsigned PlaneP2 = 2;
  localparam int unsigned SumBits = 56;
  localparam int unsigned LowBits = SumBits / 2;  // wide sums are split over two stages
  localparam int unsigned SlopeLowBits = 20;
  localparam int unsigned SlopeHighBits = 40 - SlopeLowBits;
  localparam int unsigned BaseTerms = 5;
  localparam int unsigned BaseCarryBits = 3;
  localparam int unsigned ValueBits = 24;
  localparam int unsigned RecipExpBits = $clog2(ValueBits);
  localparam int unsigned NumParts = 3;  // bytes of the reciprocal's mantissa
  localparam int unsigned PartMantBits = ValueBits / NumParts;
  localparam int unsigned PartBits = ValueBits + PartMantBits;
  localparam int unsigned HalfBits = ValueBits / 2;
  localparam int unsigned PieceBits = HalfBits + PartMantBits;
  localparam int unsigned FullBits = 2 * ValueBits;
  localparam int unsigned OutDepth = 20;  // covers every stage from input to output queue
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned SideDepth = 8;  // above the reciprocal latency
  localparam int unsigned SideCountBits = $clog2(SideDepth + 1);
  localparam logic [16:0] BaryOne = 17'd65536;
  localparam logic [ValueBits-1:0] ValueMax = '1;

  typedef logic signed [SumBits-1:0] sum_t;
  typedef logic [ValueBits-1:0] value_t;

  // Fields that travel beside the arithmetic
  typedef struct packed {
    tag_t        tag;
    ctx_t        ctx;
    logic [7:0]  program_id;
    logic [31:0] constant;
    logic [23:0] prim_id;
    logic [15:0] x;
    logic [15:0] y;
    logic [15:0] coverage;
    logic [7:0]  iw_exp;
  } side_t;

  typedef struct packed {
    side_t            side;
    logic [3:0][23:0] iw;
    logic [3:0][23:0] p1;
    logic [3:0][23:0] p2;
  } recip_side_t;

  function automatic value_t clamp_value(input sum_t sum);
    logic signed [SumBits-17:0] shifted;
    shifted = (SumBits - 16)'(sum >>> 16);
    if (shifted < 0) begin
      return '0;
    end else if (shifted > $signed((SumBits - 16)'(ValueMax))) begin
      return ValueMax;
    end
    return value_t'(shifted);
  endfunction

  // FLOW CONTROL
  // The arithmetic never stalls. A quad enters only when the output queue
  // has room for it and for every quad ahead of it.
  logic accept;
  logic [OutCountBits-1:0] in_flight_d;
  logic [OutCountBits-1:0] in_flight_q;
  logic [OutCountBits-1:0] out_count;
  logic out_push;
  logic out_push_ready;
  logic ready_q;
  /* verilator lint_off UNUSEDSIGNAL */  // status output of the queue
  logic out_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign in_ready_o = ready_q && ((32'(in_flight_q) + 32'(out_count)) < OutDepth);
  assign accept = in_valid_i && in_ready_o;
  assign in_flight_d = in_flight_q + OutCountBits'(accept) - OutCountBits'(out_push);

  // STAGE 0: INPUT
  logic s0_valid_q;
  side_t s0_side_d;
  side_t s0_side_q;
  logic [5:0] s0_kx_d;  // pixel center of the quad's first pixel is 8 * k
  logic [5:0] s0_kx_q;
  logic [5:0] s0_ky_d;
  logic [5:0] s0_ky_q;
  plane_t [NumPlanes-1:0] s0_plane_d;
  plane_t [NumPlanes-1:0] s0_plane_q;

  assign s0_side_d.tag = in_i.tag;
  assign s0_side_d.ctx = in_i.q.ctx;
  assign s0_side_d.program_id = in_i.q.st.shader.program_id;
  assign s0_side_d.constant = in_i.q.st.shader.constant;
  assign s0_side_d.prim_id = in_i.q.prim_id;
  assign s0_side_d.x = 16'({in_i.q.tx, in_i.q.qx, 1'b0});
  assign s0_side_d.y = 16'({in_i.q.ty, in_i.q.qy, 1'b0});
  assign s0_side_d.coverage = in_i.q.coverage;
  assign s0_side_d.iw_exp = in_i.q.iw_exp;
  assign s0_kx_d = {in_i.q.qx, 2'b01};
  assign s0_ky_d = {in_i.q.qy, 2'b01};
  assign s0_plane_d[PlaneIw] = in_i.q.iw;
  assign s0_plane_d[PlaneP1] = in_i.q.p1;
  assign s0_plane_d[PlaneP2] = in_i.q.p2;

  // STAGE 1: SLOPE PRODUCTS
  // Slopes are multiplied in a signed high and an unsigned low piece.
  logic s1_valid_q;
  side_t s1_side_q;
  plane_t [NumPlanes-1:0] s1_plane_q;
  logic [NumPlanes-1:0][SlopeLowBits+6-1:0] s1_x_low_d;
  logic [NumPlanes-1:0][SlopeLowBits+6-1:0] s1_x_low_q;
  logic [NumPlanes-1:0][SlopeHighBits+6:0] s1_x_high_d;
  logic [NumPlanes-1:0][SlopeHighBits+6:0] s1_x_high_q;
  logic [NumPlanes-1:0][SlopeLowBits+6-1:0] s1_y_low_d;
  logic [NumPlanes-1:0][SlopeLowBits+6-1:0] s1_y_low_q;
  logic [NumPlanes-1:0][SlopeHighBits+6:0] s1_y_high_d;
  logic [NumPlanes-1:0][SlopeHighBits+6:0] s1_y_high_q;

  for (genvar k = 0; k < NumPlanes; k++) begin : g_products
    assign s1_x_low_d[k] = (SlopeLowBits + 6)'(s0_plane_q[k].x[SlopeLowBits-1:0]) *
        (SlopeLowBits + 6)'(s0_kx_q);
    assign s1_x_high_d[k] = $signed(s0_plane_q[k].x[39:SlopeLowBits]) * $signed({1'b0, s0_kx_q});
    assign s1_y_low_d[k] = (SlopeLowBits + 6)'(s0_plane_q[k].y[SlopeLowBits-1:0]) *
        (SlopeLowBits + 6)'(s0_ky_q);
    assign s1_y_high_d[k] = $signed(s0_plane_q[k].y[39:SlopeLowBits]) * $signed({1'b0, s0_ky_q});
  end

  // FIRST PIXEL TERMS
  // The first pixel is c + 8 kx x + 8 ky y + 2^15, summed as five terms, the
  // low half in stage 2 and the high half with its carry in stage 3.
  function automatic logic [BaseTerms-1:0][SumBits-1:0] base_terms(
      input logic signed [47:0] c, input logic [SlopeLowBits+6-1:0] x_low,
      input logic [SlopeHighBits+6:0] x_high, input logic [SlopeLowBits+6-1:0] y_low,
      input logic [SlopeHighBits+6:0] y_high);
    logic [BaseTerms-1:0][SumBits-1:0] terms;
    terms[0] = sum_t'(c);
    terms[1] = sum_t'(x_low) << 3;
    terms[2] = sum_t'($signed(x_high)) <<< (SlopeLowBits + 3);
    terms[3] = sum_t'(y_low) << 3;
    terms[4] = sum_t'($signed(y_high)) <<< (SlopeLowBits + 3);
    return terms;
  endfunction

  // STAGE 2: LOW HALF OF THE FIRST PIXEL
  logic s2_valid_q;
  side_t s2_side_q;
  plane_t [NumPlanes-1:0] s2_plane_q;
  logic [NumPlanes-1:0][SlopeLowBits+6-1:0] s2_x_low_q;
  logic [NumPlanes-1:0][SlopeHighBits+6:0] s2_x_high_q;
  logic [NumPlanes-1:0][SlopeLowBits+6-1:0] s2_y_low_q;
  logic [NumPlanes-1:0][SlopeHighBits+6:0] s2_y_high_q;
  logic [NumPlanes-1:0][LowBits+BaseCarryBits-1:0] s2_low_d;
  logic [NumPlanes-1:0][LowBits+BaseCarryBits-1:0] s2_low_q;
  logic [NumPlanes-1:0][SlopeLowBits:0] s2_xy_low_d;  // low halves of x + y
  logic [NumPlanes-1:0][SlopeLowBits:0] s2_xy_low_q;

  for (genvar k = 0; k < NumPlanes; k++) begin : g_base_low
    logic [BaseTerms-1:0][SumBits-1:0] terms;

    assign terms = base_terms(
        s1_plane_q[k].c, s1_x_low_q[k], s1_x_high_q[k], s1_y_low_q[k], s1_y_high_q[k]
    );

    // Rounding by 2^15 is added once here for all four pixels.
    always_comb begin
      s2_low_d[k] = (LowBits + BaseCarryBits)'(1 << 15);
      for (int unsigned t = 0; t < BaseTerms; t++) begin
        s2_low_d[k] = s2_low_d[k] + (LowBits + BaseCarryBits)'(terms[t][LowBits-1:0]);
      end
    end

    assign s2_xy_low_d[k] = (SlopeLowBits + 1)'(s1_plane_q[k].x[SlopeLowBits-1:0]) +
        (SlopeLowBits + 1)'(s1_plane_q[k].y[SlopeLowBits-1:0]);
  end

  // STAGE 3: HIGH HALF OF THE FIRST PIXEL AND PIXEL STEPS
  logic s3_valid_q;
  side_t s3_side_q;
  logic [NumPlanes-1:0][SumBits-1:0] s3_base_d;
  logic [NumPlanes-1:0][SumBits-1:0] s3_base_q;
  logic [NumPlanes-1:0][SumBits-1:0] s3_step_x_d;
  logic [NumPlanes-1:0][SumBits-1:0] s3_step_x_q;
  logic [NumPlanes-1:0][SumBits-1:0] s3_step_y_d;
  logic [NumPlanes-1:0][SumBits-1:0] s3_step_y_q;
  logic [NumPlanes-1:0][SumBits-1:0] s3_step_xy_d;
  logic [NumPlanes-1:0][SumBits-1:0] s3_step_xy_q;

  for (genvar k = 0; k < NumPlanes; k++) begin : g_base_high
    logic [BaseTerms-1:0][SumBits-1:0] terms;
    logic [SumBits-LowBits-1:0] high;
    logic [SumBits-SlopeLowBits-4-1:0] xy_high;

    assign terms = base_terms(
        s2_plane_q[k].c, s2_x_low_q[k], s2_x_high_q[k], s2_y_low_q[k], s2_y_high_q[k]
    );

    always_comb begin
      high = (SumBits - LowBits)'(s2_low_q[k][LowBits+:BaseCarryBits]);
      for (int unsigned t = 0; t < BaseTerms; t++) begin
        high = high + terms[t][SumBits-1:LowBits];
      end
    end

    assign s3_base_d[k] = {high, s2_low_q[k][LowBits-1:0]};
    assign s3_step_x_d[k] = sum_t'(s2_plane_q[k].x) <<< 4;
    assign s3_step_y_d[k] = sum_t'(s2_plane_q[k].y) <<< 4;
    assign xy_high = (SumBits - SlopeLowBits - 4)'($signed(
        s2_plane_q[k].x[39:SlopeLowBits]
    )) + (SumBits - SlopeLowBits - 4)'($signed(
        s2_plane_q[k].y[39:SlopeLowBits]
    )) + (SumBits - SlopeLowBits - 4)'(s2_xy_low_q[k][SlopeLowBits]);
    assign s3_step_xy_d[k] = {xy_high, s2_xy_low_q[k][SlopeLowBits-1:0], 4'b0000};
  end

  // STAGE 4: LOW HALVES OF THE FOUR PIXELS
  logic s4_valid_q;
  side_t s4_side_q;
  logic [NumPlanes-1:0][SumBits-1:0] s4_base_q;
  logic [NumPlanes-1:0][3:0][SumBits-1:0] s4_step_d;
  logic [NumPlanes-1:0][3:0][SumBits-1:0] s4_step_q;
  logic [NumPlanes-1:0][3:0][LowBits:0] s4_low_d;
  logic [NumPlanes-1:0][3:0][LowBits:0] s4_low_q;

  for (genvar k = 0; k < NumPlanes; k++) begin : g_pixels_low
    assign s4_step_d[k][0] = '0;
    assign s4_step_d[k][1] = s3_step_x_q[k];
    assign s4_step_d[k][2] = s3_step_y_q[k];
    assign s4_step_d[k][3] = s3_step_xy_q[k];

    for (genvar p = 0; p < 4; p++) begin : g_pixel
      assign s4_low_d[k][p] = (LowBits + 1)'(s3_base_q[k][LowBits-1:0]) +
          (LowBits + 1)'(s4_step_d[k][p][LowBits-1:0]);
    end
  end

  // STAGE 5: HIGH HALVES OF THE FOUR PIXELS
  logic s5_valid_q;
  side_t s5_side_q;
  logic [NumPlanes-1:0][3:0][SumBits-1:0] s5_sum_d;
  logic [NumPlanes-1:0][3:0][SumBits-1:0] s5_sum_q;

  for (genvar k = 0; k < NumPlanes; k++) begin : g_pixels_high
    for (genvar p = 0; p < 4; p++) begin : g_pixel
      assign s5_sum_d[k][p][SumBits-1:LowBits] = s4_base_q[k][SumBits-1:LowBits] +
          s4_step_q[k][p][SumBits-1:LowBits] + (SumBits - LowBits)'(s4_low_q[k][p][LowBits]);
      assign s5_sum_d[k][p][LowBits-1:0] = s4_low_q[k][p][LowBits-1:0];
    end
  end

  // STAGE 6: CLAMP
  logic s6_valid_q;
  side_t s6_side_q;
  logic [NumPlanes-1:0][3:0][ValueBits-1:0] s6_value_d;
  logic [NumPlanes-1:0][3:0][ValueBits-1:0] s6_value_q;

  for (genvar k = 0; k < NumPlanes; k++) begin : g_clamp
    for (genvar p = 0; p < 4; p++) begin : g_pixel
      assign s6_value_d[k][p] = clamp_value(s5_sum_q[k][p]);
    end
  end

  // RECIPROCAL OF IW
  logic [3:0] recip_valid;
  logic [3:0] recip_zero;
  logic [3:0][23:0] recip_mant;
  logic [3:0][RecipExpBits-1:0] recip_exp;

  for (genvar p = 0; p < 4; p++) begin : g_recip
    chr_recip #(
        .InWidth(ValueBits)
    ) u_recip (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(s6_valid_q),
        .value_i(s6_value_q[PlaneIw][p]),
        .valid_o(recip_valid[p]),
        .zero_o (recip_zero[p]),
        .mant_o (recip_mant[p]),
        .exp_o  (recip_exp[p])
    );
  end

  // The side queue pairs each result with its quad whatever the unit's latency.
  // Its read data comes from a register, so the products start at a flop.
  recip_side_t side_push;
  recip_side_t side_pop;
  logic side_push_ready;
  logic side_pop_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // status outputs of the queue
  logic [SideCountBits-1:0] side_count;
  logic side_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign side_push.side = s6_side_q;
  assign side_push.iw   = s6_value_q[PlaneIw];
  assign side_push.p1   = s6_value_q[PlaneP1];
  assign side_push.p2   = s6_value_q[PlaneP2];

  chr_fifo #(
      .Width ($bits(recip_side_t)),
      .Depth (SideDepth),
      .UseRam(1'b1)
  ) u_side (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s6_valid_q),
      .push_ready_o(side_push_ready),
      .push_data_i (side_push),
      .pop_valid_o (side_pop_valid),
      .pop_ready_i (recip_valid[0]),
      .pop_data_o  (side_pop),
      .count_o     (side_count),
      .full_o      (side_full)
  );

  // STAGE 7: BARYCENTRIC PRODUCTS AND 1/W
  // Each 24x24 product is split in six 12x8 pieces, summed over the next two
  // stages.
  logic s7_valid_q;
  side_t s7_side_d;
  side_t s7_side_q;
  logic [3:0] s7_zero_d;
  logic [3:0] s7_zero_q;
  logic [3:0][RecipExpBits-1:0] s7_exp_d;
  logic [3:0][RecipExpBits-1:0] s7_exp_q;
  logic [1:0][3:0][NumParts-1:0][1:0][PieceBits-1:0] s7_piece_d;
  logic [1:0][3:0][NumParts-1:0][1:0][PieceBits-1:0] s7_piece_q;
  logic [3:0][31:0] s7_inv_w_d;
  logic [3:0][31:0] s7_inv_w_q;
  logic [1:0][3:0][ValueBits-1:0] s7_bary_in;

  assign s7_side_d = side_pop.side;
  assign s7_zero_d = recip_zero;
  assign s7_exp_d = recip_exp;
  assign s7_bary_in[0] = side_pop.p1;
  assign s7_bary_in[1] = side_pop.p2;

  for (genvar b = 0; b < 2; b++) begin : g_bary_products
    for (genvar p = 0; p < 4; p++) begin : g_pixel
      for (genvar k = 0; k < NumParts; k++) begin : g_part
        for (genvar h = 0; h < 2; h++) begin : g_half
          assign s7_piece_d[b][p][k][h] = PieceBits'(s7_bary_in[b][p][h*HalfBits+:HalfBits]) *
              PieceBits'(recip_mant[p][k*PartMantBits+:PartMantBits]);
        end
      end
    end
  end

  // The leading one of iw sits at the reciprocal's exponent.
  for (genvar p = 0; p < 4; p++) begin : g_inv_w
    logic signed [9:0] biased;
    logic [22:0] fraction;

    assign biased = $signed(
        {2'b00, side_pop.side.iw_exp}
    ) + $signed(
        {5'b00000, recip_exp[p]}
    ) - 10'sd23;
    assign fraction = 23'(side_pop.iw[p] << (5'd23 - 5'(recip_exp[p])));
    assign s7_inv_w_d[p] = (recip_zero[p] || (biased <= 0)) ? 32'd0 : {1'b0, biased[7:0], fraction};
  end

  // STAGE 8: PRODUCT PARTS
  logic s8_valid_q;
  side_t s8_side_q;
  logic [3:0] s8_zero_q;
  logic [3:0][RecipExpBits-1:0] s8_exp_q;
  logic [3:0][31:0] s8_inv_w_q;
  logic [1:0][3:0][NumParts-1:0][PartBits-1:0] s8_part_d;
  logic [1:0][3:0][NumParts-1:0][PartBits-1:0] s8_part_q;

  for (genvar b = 0; b < 2; b++) begin : g_parts
    for (genvar p = 0; p < 4; p++) begin : g_pixel
      for (genvar k = 0; k < NumParts; k++) begin : g_part
        assign s8_part_d[b][p][k] = (PartBits'(s7_piece_q[b][p][k][1]) << HalfBits) +
            PartBits'(s7_piece_q[b][p][k][0]);
      end
    end
  end

  // STAGE 9: FULL PRODUCTS
  logic s9_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the exponent was used in stage 7
  side_t s9_side_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] s9_zero_q;
  logic [3:0][RecipExpBits-1:0] s9_exp_q;
  logic [3:0][31:0] s9_inv_w_q;
  logic [1:0][3:0][FullBits-1:0] s9_full_d;
  logic [1:0][3:0][FullBits-1:0] s9_full_q;

  for (genvar b = 0; b < 2; b++) begin : g_full
    for (genvar p = 0; p < 4; p++) begin : g_pixel
      assign s9_full_d[b][p] = (FullBits'(s8_part_q[b][p][2]) << (2 * PartMantBits)) +
          (FullBits'(s8_part_q[b][p][1]) << PartMantBits) + FullBits'(s8_part_q[b][p][0]);
    end
  end

  // STAGE 10: SHIFT, LIMIT AND SEND
  shader_quad_t out_quad;
  logic [1:0][3:0][16:0] bary;

  for (genvar b = 0; b < 2; b++) begin : g_bary
    for (genvar p = 0; p < 4; p++) begin : g_pixel
      logic [FullBits-1:0] shifted;

      assign shifted = s9_full_q[b][p] >> (6'(s9_exp_q[p]) + 6'd8);
      assign bary[b][p] = s9_zero_q[p] ? '0 :
          ((shifted > FullBits'(BaryOne)) ? BaryOne : shifted[16:0]);
    end
  end

  assign out_quad.tag = s9_side_q.tag;
  assign out_quad.ctx = s9_side_q.ctx;
  assign out_quad.program_id = s9_side_q.program_id;
  assign out_quad.constant = s9_side_q.constant;
  assign out_quad.prim_id = s9_side_q.prim_id;
  assign out_quad.x = s9_side_q.x;
  assign out_quad.y = s9_side_q.y;
  assign out_quad.coverage = s9_side_q.coverage;
  assign out_quad.b1 = bary[0];
  assign out_quad.b2 = bary[1];
  assign out_quad.inv_w = s9_inv_w_q;
  assign out_push = s9_valid_q;

  chr_fifo #(
      .Width ($bits(shader_quad_t)),
      .Depth (OutDepth),
      .UseRam(1'b1)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_quad),
      .pop_valid_o (disp_valid_o),
      .pop_ready_i (disp_ready_i),
      .pop_data_o  (disp_o),
      .count_o     (out_count),
      .full_o      (out_full)
  );

  // QUAD COUNT
  logic cnt_valid_d;
  logic cnt_valid_q;
  ctx_t cnt_ctx_d;
  ctx_t cnt_ctx_q;

  assign cnt_valid_d = disp_valid_o && disp_ready_i;
  assign cnt_ctx_d   = disp_o.ctx;
  assign cnt_valid_o = cnt_valid_q;
  assign cnt_ctx_o   = cnt_ctx_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      in_flight_q <= '0;
      s0_valid_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      s7_valid_q <= 1'b0;
      s8_valid_q <= 1'b0;
      s9_valid_q <= 1'b0;
      cnt_valid_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      in_flight_q <= in_flight_d;
      s0_valid_q <= accept;
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
      s7_valid_q <= recip_valid[0];
      s8_valid_q <= s7_valid_q;
      s9_valid_q <= s8_valid_q;
      cnt_valid_q <= cnt_valid_d;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    s0_side_q <= s0_side_d;
    s0_kx_q <= s0_kx_d;
    s0_ky_q <= s0_ky_d;
    s0_plane_q <= s0_plane_d;
    s1_side_q <= s0_side_q;
    s1_plane_q <= s0_plane_q;
    s1_x_low_q <= s1_x_low_d;
    s1_x_high_q <= s1_x_high_d;
    s1_y_low_q <= s1_y_low_d;
    s1_y_high_q <= s1_y_high_d;
    s2_side_q <= s1_side_q;
    s2_plane_q <= s1_plane_q;
    s2_x_low_q <= s1_x_low_q;
    s2_x_high_q <= s1_x_high_q;
    s2_y_low_q <= s1_y_low_q;
    s2_y_high_q <= s1_y_high_q;
    s2_low_q <= s2_low_d;
    s2_xy_low_q <= s2_xy_low_d;
    s3_side_q <= s2_side_q;
    s3_base_q <= s3_base_d;
    s3_step_x_q <= s3_step_x_d;
    s3_step_y_q <= s3_step_y_d;
    s3_step_xy_q <= s3_step_xy_d;
    s4_side_q <= s3_side_q;
    s4_base_q <= s3_base_q;
    s4_step_q <= s4_step_d;
    s4_low_q <= s4_low_d;
    s5_side_q <= s4_side_q;
    s5_sum_q <= s5_sum_d;
    s6_side_q <= s5_side_q;
    s6_value_q <= s6_value_d;
    s7_side_q <= s7_side_d;
    s7_zero_q <= s7_zero_d;
    s7_exp_q <= s7_exp_d;
    s7_piece_q <= s7_piece_d;
    s8_side_q <= s7_side_q;
    s8_zero_q <= s7_zero_q;
    s8_exp_q <= s7_exp_q;
    s8_inv_w_q <= s7_inv_w_q;
    s8_part_q <= s8_part_d;
    s7_inv_w_q <= s7_inv_w_d;
    s9_side_q <= s8_side_q;
    s9_zero_q <= s8_zero_q;
    s9_exp_q <= s8_exp_q;
    s9_inv_w_q <= s8_inv_w_q;
    s9_full_q <= s9_full_d;
    cnt_ctx_q <= cnt_ctx_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(side_has_room, s6_valid_q |-> side_push_ready)
  `CHR_ASSERT(side_has_quad, recip_valid[0] |-> side_pop_valid)
  `CHR_ASSERT(recip_lanes_aligned, (recip_valid == '0) || (recip_valid == '1))
  `CHR_ASSERT(out_has_room, out_push |-> out_push_ready)
  `CHR_ASSERT(in_flight_bounded, 32'(in_flight_q) + 32'(out_count) <= OutDepth)
  `CHR_ASSERT(in_payload_stable, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `CHR_ASSERT(disp_payload_stable, disp_valid_o && !disp_ready_i |=> disp_valid_o && $stable(disp_o
                                                                                                ))
  `CHR_ASSERT(bary_in_range,
              out_push |-> (out_quad.b1[0] <= BaryOne) && (out_quad.b2[3] <= BaryOne))
  `CHR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `CHR_ASSERT_KNOWN(disp_ready_known, disp_ready_i)

endmodule
