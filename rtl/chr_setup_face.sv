// Facing, culling and edge orientation of triangle setup, then recip(|A|) and the planes.
module chr_setup_face
  import chr_pkg::*;
  import chr_setup_pkg::*;
(
    input  logic                        clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                        en_i,
    input  logic                        issue_valid_i,  // an item in the issue stage
    input  logic                        recip_valid_i,  // an item in the reciprocal stage
    input  rstate_t  [     NumGens-1:0] table_i,
    input  geom_t                       geom_i,
    input  product_t [NumWProducts-1:0] wprod_i,
    output carry_t                      last_o,
    output plane_t   [   NumPlanes-1:0] planes_o
);

  `include "chr_assert.svh"

  localparam int unsigned RecipQueueDepth = 2 ** $clog2(RecipStage - IssueStage);  // power of two

  typedef struct packed {
    logic                zero;
    logic [23:0]         mant;
    logic [ExpWidth-1:0] n;
  } recip_t;

  // STAGE 5: FACING, CULLING, EDGE ORIENTATION
  carry_t carry_d[IssueStage:LastStage];
  carry_t carry_q[IssueStage:LastStage];
  logic [AbsWidth-1:0] abs_d;
  logic [AbsWidth-1:0] abs_q;
  area_t nzx_q;
  area_t nzy_q;
  cull_e s4_cull;
  logic s4_front_ccw;
  logic s4_neg;
  logic s4_zero;
  logic s4_front;
  logic s4_culled;

  assign s4_cull = table_i[geom_i.meta.gen].cull;
  assign s4_front_ccw = table_i[geom_i.meta.gen].front_ccw;
  assign s4_neg = geom_i.area < 0;
  assign s4_zero = geom_i.area == '0;
  assign s4_front = s4_front_ccw ? s4_neg : !s4_neg && !s4_zero;

  always_comb begin
    unique case (s4_cull)
      CULL_NONE:  s4_culled = 1'b0;
      CULL_BACK:  s4_culled = !s4_front;
      CULL_FRONT: s4_culled = s4_front;
      default:    s4_culled = 1'b1;
    endcase
  end

  assign abs_d = AbsWidth'(s4_neg ? -geom_i.area : geom_i.area);

  carry_t issue_carry;

  always_comb begin
    issue_carry.meta = geom_i.meta;
    issue_carry.x0   = geom_i.x0;
    issue_carry.y0   = geom_i.y0;
    for (int k = 0; k < 3; k++) begin
      issue_carry.edges[k].a = s4_neg ? -26'(geom_i.ea[k]) : 26'(geom_i.ea[k]);
      issue_carry.edges[k].b = s4_neg ? -26'(geom_i.eb[k]) : 26'(geom_i.eb[k]);
      issue_carry.edges[k].c = s4_neg ? -52'(geom_i.ec[k]) : 52'(geom_i.ec[k]);
      // Top-left: a > 0, or a = 0 and b > 0, after orientation
      issue_carry.edges[k].top_left =
          s4_neg ? ((geom_i.ea[k] < 0) || ((geom_i.ea[k] == '0) && (geom_i.eb[k] < 0)))
                 : ((geom_i.ea[k] > 0) || ((geom_i.ea[k] == '0) && (geom_i.eb[k] > 0)));
    end
    issue_carry.z0 = geom_i.z0;
    issue_carry.m0 = geom_i.m0;
    issue_carry.e_max = geom_i.e_max;
    issue_carry.bbx0 = geom_i.bbx0;
    issue_carry.bbx1 = geom_i.bbx1;
    issue_carry.bby0 = geom_i.bby0;
    issue_carry.bby1 = geom_i.bby1;
    issue_carry.cx0 = geom_i.cx0;
    issue_carry.cx1 = geom_i.cx1;
    issue_carry.cy0 = geom_i.cy0;
    issue_carry.cy1 = geom_i.cy1;
    issue_carry.keep = (geom_i.meta.kind == PRIM_TRI) && !s4_zero && !s4_culled && !geom_i.empty;
    issue_carry.front = s4_front;
    issue_carry.neg = s4_neg;
  end

  // RECIPROCAL OF |A|
  logic   recip_valid;
  recip_t recip_out;
  logic   recip_push_ready;
  logic   recip_pop_valid;
  logic   recip_pop;
  recip_t recip_head;

  chr_recip #(
      .InWidth(AbsWidth)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(en_i && issue_valid_i),
      .value_i(abs_q),
      .valid_o(recip_valid),
      .zero_o (recip_out.zero),
      .mant_o (recip_out.mant),
      .exp_o  (recip_out.n)
  );

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  chr_fifo #(
      .Width($bits(recip_t)),
      .Depth(RecipQueueDepth)
  ) u_recip_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(recip_valid),
      .push_ready_o(recip_push_ready),
      .push_data_i (recip_out),
      .pop_valid_o (recip_pop_valid),
      .pop_ready_i (recip_pop),
      .pop_data_o  (recip_head),
      .count_o     (),
      .full_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign recip_pop = en_i && recip_valid_i;

  // STAGE 6: 1/W NUMERATORS
  area_t [NumSlopes-1:0] wait_num;
  area_t [NumSlopes-1:0] num_d[WaitStage:RecipStage];
  area_t [NumSlopes-1:0] num_q[WaitStage:RecipStage];

  // Slopes are ordered z, 1/w, P1, P2 with x before y
  always_comb begin
    wait_num[0] = nzx_q;
    wait_num[1] = nzy_q;
    wait_num[2] = area_t'(wprod_i[0]) - area_t'(wprod_i[1]);
    wait_num[3] = area_t'(wprod_i[2]) - area_t'(wprod_i[3]);
    wait_num[4] = area_t'(wprod_i[4]);
    wait_num[5] = -area_t'(wprod_i[5]);
    wait_num[6] = -area_t'(wprod_i[6]);
    wait_num[7] = area_t'(wprod_i[7]);
  end

  for (genvar k = WaitStage; k <= RecipStage; k++) begin : g_wait
    if (k == WaitStage) begin : g_first_wait
      assign num_d[k] = wait_num;
    end else begin : g_next_wait
      assign num_d[k] = num_q[k-1];
    end
  end

  // Carried fields move on unchanged except where a stage fills them
  for (genvar k = IssueStage; k <= LastStage; k++) begin : g_carry
    if (k == IssueStage) begin : g_issue
      assign carry_d[k] = issue_carry;
    end else begin : g_move
      assign carry_d[k] = carry_q[k-1];
    end
  end

  // PLANES
  chr_setup_plane #(
      .NumPlanes(NumPlanes),
      .NumWidth (AreaWidth),
      .ExpWidth (ExpWidth)
  ) u_plane (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .num_i  (num_q[RecipStage]),
      .mant_i (recip_head.mant),
      .n_i    (recip_head.n),
      .neg_i  (carry_q[RecipStage].neg),
      .x0_i   (carry_q[RecipStage].x0),
      .y0_i   (carry_q[RecipStage].y0),
      .a0_i   ({24'd0, 24'd0, carry_q[RecipStage].m0, carry_q[RecipStage].z0}),
      .plane_o(planes_o)
  );

  assign last_o = carry_q[LastStage];

  // REGISTERS
  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      abs_q <= abs_d;
      nzx_q <= geom_i.nzx;
      nzy_q <= geom_i.nzy;
    end
  end

  for (genvar k = IssueStage; k <= LastStage; k++) begin : g_carry_ff
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        carry_q[k] <= carry_d[k];
      end
    end
  end

  for (genvar k = WaitStage; k <= RecipStage; k++) begin : g_num_ff
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        num_q[k] <= num_d[k];
      end
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(recip_queue_room, recip_valid |-> recip_push_ready)
  `CHR_ASSERT(recip_ready_in_time, recip_pop |-> recip_pop_valid)
  `CHR_ASSERT(zero_area_dropped, recip_pop && recip_head.zero |-> !carry_q[RecipStage].keep)

endmodule
