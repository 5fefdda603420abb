// Triangle setup: facing, culling, edges, attribute planes and the clipped box.
module chr_setup
  import chr_pkg::*;
  import chr_setup_pkg::*;
(
    input  logic  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  prim_valid_i,
    output logic  prim_ready_o,
    input  prim_t prim_i,
    output logic  tri_valid_o,
    input  logic  tri_ready_i,
    output tri_t  tri_o
);

  `include "chr_assert.svh"

  // ADVANCE AND STATE TABLE
  logic advance;
  logic accept;
  logic [LastStage:0] valid_d;
  logic [LastStage:0] valid_q;
  gen_t gen_d;
  gen_t gen_q;
  logic [GenWidth:0] states_d;  // PRIM_STATE items inside the pipeline
  logic [GenWidth:0] states_q;
  rstate_t [NumGens-1:0] table_d;
  rstate_t [NumGens-1:0] table_q;
  logic state_in;
  logic state_out;
  prim_kind_e last_kind;

  logic fifo_push_valid;
  logic fifo_push_ready;
  tri_t fifo_push_data;

  // The whole pipeline advances together whenever the output queue has room.
  assign advance = fifo_push_ready;

  // A new state may not reuse a table entry that an item in flight still reads.
  assign prim_ready_o = advance && (states_q < (GenWidth + 1)'(NumGens - 1));
  assign accept = prim_valid_i && prim_ready_o;
  assign state_in = accept && (prim_i.kind == PRIM_STATE);
  assign state_out = advance && valid_q[LastStage] && (last_kind == PRIM_STATE);

  always_comb begin
    gen_d   = gen_q;
    table_d = table_q;
    if (state_in) begin
      gen_d = gen_q + 1'b1;
      table_d[gen_d] = prim_i.state;
    end
  end

  always_comb begin
    states_d = states_q;
    if (state_in && !state_out) begin
      states_d = states_q + 1'b1;
    end else if (state_out && !state_in) begin
      states_d = states_q - 1'b1;
    end
  end

  assign valid_d = advance ? {valid_q[LastStage-1:0], accept} : valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      gen_q    <= '0;
      states_q <= '0;
      table_q  <= '0;
    end else begin
      valid_q  <= valid_d;
      gen_q    <= gen_d;
      states_q <= states_d;
      table_q  <= table_d;
    end
  end

  // GEOMETRY
  geom_t                       geom;
  product_t [NumWProducts-1:0] wprod;

  chr_setup_edge u_edge (
      .clk_i  (clk_i),
      .en_i   (advance),
      .prim_i (prim_i),
      .gen_i  (gen_d),
      .table_i(table_q),
      .geom_o (geom),
      .wprod_o(wprod)
  );

  // FACING, RECIPROCAL AND PLANES
  /* verilator lint_off UNUSEDSIGNAL */  // plane inputs are spent by now
  carry_t                 last;
  /* verilator lint_on UNUSEDSIGNAL */
  plane_t [NumPlanes-1:0] planes;

  chr_setup_face u_face (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .en_i         (advance),
      .issue_valid_i(valid_q[IssueStage]),
      .recip_valid_i(valid_q[RecipStage]),
      .table_i      (table_q),
      .geom_i       (geom),
      .wprod_i      (wprod),
      .last_o       (last),
      .planes_o     (planes)
  );

  // OUTPUT
  /* verilator lint_off UNUSEDSIGNAL */
  rstate_t last_state;  // scissor, cull and the unused face are spent too
  /* verilator lint_on UNUSEDSIGNAL */

  assign last_kind  = last.meta.kind;
  assign last_state = table_q[last.meta.gen];

  always_comb begin
    fifo_push_data = '0;
    fifo_push_data.slot = last.meta.slot;
    fifo_push_data.ctx = last.meta.ctx;
    fifo_push_data.kind = last.meta.kind;
    fifo_push_data.tx = last.meta.tx;
    fifo_push_data.ty = last.meta.ty;
    fifo_push_data.rec = last.meta.rec;
    fifo_push_data.first_block = last.meta.first_block;
    fifo_push_data.state_idx = last.meta.state_idx;
    fifo_push_data.cut = last.meta.cut;
    if (last.meta.kind == PRIM_TRI) begin
      fifo_push_data.prim_id = last.meta.prim_id;
      fifo_push_data.edges = last.edges;
      fifo_push_data.z = planes[0];
      fifo_push_data.iw = planes[1];
      fifo_push_data.p1 = planes[2];
      fifo_push_data.p2 = planes[3];
      fifo_push_data.iw_exp = last.e_max;
      fifo_push_data.bbox_x0 = last.bbx0;
      fifo_push_data.bbox_y0 = last.bby0;
      fifo_push_data.bbox_x1 = last.bbx1;
      fifo_push_data.bbox_y1 = last.bby1;
      fifo_push_data.clip_x0 = 16'(last.cx0);
      fifo_push_data.clip_y0 = 16'(last.cy0);
      fifo_push_data.clip_x1 = 16'(last.cx1);
      fifo_push_data.clip_y1 = 16'(last.cy1);
      fifo_push_data.st.zs.z_test = last_state.z_test;
      fifo_push_data.st.zs.z_write = last_state.z_write;
      fifo_push_data.st.zs.z_func = last_state.z_func;
      fifo_push_data.st.zs.stencil_test = last_state.stencil_test;
      fifo_push_data.st.zs.face = last.front ? last_state.front : last_state.back;
      fifo_push_data.st.blend = last_state.blend;
      fifo_push_data.st.shader = last_state.shader;
    end
  end

  assign fifo_push_valid = valid_q[LastStage] &&
      ((last.meta.kind == PRIM_END) || ((last.meta.kind == PRIM_TRI) && last.keep));

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  chr_fifo #(
      .Width($bits(tri_t)),
      .Depth(2)
  ) u_out_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fifo_push_valid),
      .push_ready_o(fifo_push_ready),
      .push_data_i (fifo_push_data),
      .pop_valid_o (tri_valid_o),
      .pop_ready_i (tri_ready_i),
      .pop_data_o  (tri_o),
      .count_o     (),
      .full_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
  `CHR_ASSERT_KNOWN(prim_valid_known, prim_valid_i)
  `CHR_ASSERT_KNOWN(tri_ready_known, tri_ready_i)
  `CHR_ASSERT(prim_payload_known, prim_valid_i |-> !$isunknown(prim_i.kind))
  `CHR_ASSERT(prim_held, prim_valid_i && !prim_ready_o |=> prim_valid_i && $stable(prim_i))
  `CHR_ASSERT(states_bounded, states_q <= (GenWidth + 1)'(NumGens - 1))
  `CHR_ASSERT(
      kept_triangle_has_box,
      fifo_push_valid && (last.meta.kind == PRIM_TRI) |-> (last.bbx0 <= last.bbx1) && (last.bby0 <= last.bby1))
  `CHR_COVER(culled_triangle, valid_q[LastStage] && (last.meta.kind == PRIM_TRI) && !last.keep)
  `CHR_COVER(stalled, valid_q[LastStage] && !advance)

endmodule
