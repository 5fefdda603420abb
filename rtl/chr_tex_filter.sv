// Texture filter of a texture unit: RGBA8 bilinear and trilinear filtering.
module chr_tex_filter
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [NumContexts-1:0] ctx_halt_i,

    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  tex_data_t in_i,

    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output tex_rsp_t rsp_o
);

  `include "chr_assert.svh"

  // Steps of one context arrive in request order, so the first level of a
  // two-level request is always the step just before its second level.
  typedef struct packed {
    ctx_t                   ctx;
    logic [TexTagWidth-1:0] tag;
    logic                   zero;
    logic                   two_level;
    logic                   second;
    logic [7:0]             mip_w;
  } info_t;

  // PIPELINE CONTROL
  logic  valid0_q;
  logic  valid1_q;
  logic  valid2_q;
  logic  valid3_q;
  logic  first2;  // a first level leaves no response
  logic  leave2;
  logic  load0;
  logic  load1;
  logic  load2;
  logic  load3;
  info_t info1_q;
  info_t info2_q;

  assign load3 = !valid3_q || rsp_ready_i;
  assign first2 = info2_q.two_level && !info2_q.second;
  assign leave2 = valid2_q && (first2 || load3);
  assign load2 = !valid2_q || leave2;
  assign load1 = !valid1_q || load2;
  assign load0 = !valid0_q || load1;
  assign in_ready_o = load0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
    end else begin
      if (load0) valid0_q <= in_valid_i;
      if (load1) valid1_q <= valid0_q;
      if (load2) valid2_q <= valid1_q;
      if (load3) valid3_q <= leave2 && !first2;
    end
  end

  // R0: INPUT REGISTER
  // The texels leave the cache's output queue through its read multiplexer,
  // so they are registered before the first multiply.
  tex_data_t in0_q;

  always_ff @(posedge clk_i) begin
    if (load0) begin
      in0_q <= in_i;
    end
  end

  // R1: HORIZONTAL WEIGHTS
  // Texel 4p+k of pixel p: k = 0 (x0, y0), 1 (x1, y0), 2 (x0, y1), 3 (x1, y1).
  info_t info0;
  logic [3:0][3:0][16:0] top1_q;
  logic [3:0][3:0][16:0] bottom1_q;
  logic [3:0][7:0] fv1_q;

  assign info0.ctx = in0_q.ctx;
  assign info0.tag = in0_q.meta.tag;
  assign info0.zero = in0_q.meta.zero;
  assign info0.two_level = in0_q.meta.two_level;
  assign info0.second = in0_q.meta.second;
  assign info0.mip_w = in0_q.meta.mip_w;

  always_ff @(posedge clk_i) begin
    if (load1) begin
      info1_q <= info0;
      fv1_q   <= in0_q.meta.fv;
      for (int p = 0; p < 4; p++) begin
        for (int ch = 0; ch < 4; ch++) begin
          logic [8:0] fu;
          logic [8:0] fu_inv;
          fu = {1'b0, in0_q.meta.fu[p]};
          fu_inv = 9'd256 - fu;
          top1_q[p][ch] <= 17'(in0_q.texel[4*p+0][8*ch+:8]) * 17'(fu_inv) +
              17'(in0_q.texel[4*p+1][8*ch+:8]) * 17'(fu);
          bottom1_q[p][ch] <= 17'(in0_q.texel[4*p+2][8*ch+:8]) * 17'(fu_inv) +
              17'(in0_q.texel[4*p+3][8*ch+:8]) * 17'(fu);
        end
      end
    end
  end

  // R2: VERTICAL WEIGHTS
  logic [3:0][3:0][7:0] bilinear2_q;

  always_ff @(posedge clk_i) begin
    if (load2) begin
      info2_q <= info1_q;
      for (int p = 0; p < 4; p++) begin
        for (int ch = 0; ch < 4; ch++) begin
          logic [ 8:0] fv;
          logic [ 8:0] fv_inv;
          logic [25:0] sum;
          fv = {1'b0, fv1_q[p]};
          fv_inv = 9'd256 - fv;
          sum = 26'(top1_q[p][ch]) * 26'(fv_inv) + 26'(bottom1_q[p][ch]) * 26'(fv) + 26'd32768;
          bilinear2_q[p][ch] <= 8'(sum >> 16);
        end
      end
    end
  end

  // R3: LEVEL BLEND AND RESPONSE
  logic [NumContexts-1:0][3:0][3:0][7:0] first_d;
  logic [NumContexts-1:0][3:0][3:0][7:0] first_q;
  logic [3:0][3:0][7:0] blended;
  tex_rsp_t rsp_d;
  tex_rsp_t rsp_q;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int ch = 0; ch < 4; ch++) begin
        logic [ 8:0] w;
        logic [ 8:0] w_inv;
        logic [16:0] sum;
        w = {1'b0, info2_q.mip_w};
        w_inv = 9'd256 - w;
        sum = 17'(first_q[info2_q.ctx][p][ch]) * 17'(w_inv) +
            17'(bilinear2_q[p][ch]) * 17'(w) + 17'd128;
        blended[p][ch] = info2_q.two_level ? 8'(sum >> 8) : bilinear2_q[p][ch];
      end
    end
  end

  always_comb begin
    first_d = first_q;
    if (leave2 && first2) begin
      first_d[info2_q.ctx] = bilinear2_q;
    end
  end

  always_comb begin
    rsp_d.tag = info2_q.tag;
    for (int p = 0; p < 4; p++) begin
      for (int ch = 0; ch < 4; ch++) begin
        rsp_d.texel[p][16*ch+:16] = {2{blended[p][ch]}};
      end
    end
    if (info2_q.zero || ctx_halt_i[info2_q.ctx]) begin
      rsp_d.texel = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    first_q <= first_d;
    if (load3) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = valid3_q;
  assign rsp_o = rsp_q;

  // ASSERTIONS
  `CHR_ASSERT(rsp_stable, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `CHR_ASSERT(in_stable, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `CHR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `CHR_ASSERT_KNOWN(rsp_ready_known, rsp_ready_i)

endmodule
