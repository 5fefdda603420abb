// Texture filter of a texture unit: texel decode, filtering of every format and the returns.
module chr_tex_filter
  import chr_pkg::*;
  import chr_tex_pkg::*;
  import chr_tex_filter_pkg::*;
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

  localparam int unsigned UnormLatency = 8;
  localparam int unsigned HalfLatency = 13;
  localparam int unsigned RspDepth = 24;  // above the pipeline depth, so single steps go at full rate
  localparam int unsigned RspCountWidth = $clog2(RspDepth + 1);

  // Fields that ride from the decode stage to the return.
  typedef struct packed {
    ctx_t                   ctx;
    logic [TexTagWidth-1:0] tag;
    logic                   zero;
    logic                   last;
    format_e                format;
    logic [3:0][7:0]        stencil;
  } info_t;

  // CREDIT
  // A step is taken only while the return queue has room for every return
  // in the pipeline, so the pipeline never stalls.
  logic [RspCountWidth-1:0] owed_q;
  logic [RspCountWidth-1:0] owed_d;
  logic take;
  logic rsp_pop;

  assign in_ready_o = (owed_q < RspCountWidth'(RspDepth));
  assign take = in_valid_i && in_ready_o;
  assign rsp_pop = rsp_valid_o && rsp_ready_i;

  always_comb begin
    owed_d = owed_q;
    if (take && in_i.meta.last) begin
      owed_d = owed_d + 1'b1;
    end
    if (rsp_pop) begin
      owed_d = owed_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  // S0: INPUT REGISTER
  // The texels leave the cache's output queue through its read multiplexer,
  // so they are registered before decode.
  logic valid0_q;
  tex_data_t in0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid0_q <= 1'b0;
    end else begin
      valid0_q <= take;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (take) begin
      in0_q <= in_i;
    end
  end

  // S1: DECODE
  unorm_texel_t [15:0] unorm;
  half_term_t [15:0][3:0] term;
  half_flags_t [15:0][3:0] flags;

  for (genvar t = 0; t < 16; t++) begin : g_decode
    chr_tex_decode u_decode (
        .format_i(in0_q.meta.fmt),
        .texel_i (64'(in0_q.texel[t])),
        .unorm_o (unorm[t]),
        .half_o  (term[t]),
        .flags_o (flags[t])
    );
  end

  // Stencil of the texel that nearest filtering reads at the quad's first step.
  logic [NumContexts-1:0][3:0][7:0] stencil_q;
  logic [3:0][7:0] stencil;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      logic [1:0] k;
      k = {in0_q.meta.fv[p][7], in0_q.meta.fu[p][7]};
      stencil[p] = in0_q.meta.first ? in0_q.texel[4*p+int'(k)][31:24] :
          stencil_q[in0_q.ctx][p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid0_q) begin
      stencil_q[in0_q.ctx] <= stencil;
    end
  end

  // FP16 weights of the level and of each texel's column and row.
  logic [8:0] level_weight;
  logic [15:0][PairWeightBits-1:0] pair_weight;

  always_comb begin
    level_weight = 9'd256;
    if (in0_q.meta.two_level) begin
      level_weight = in0_q.meta.second ? {1'b0, in0_q.meta.mip_w} :
          9'd256 - {1'b0, in0_q.meta.mip_w};
    end
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < 4; k++) begin
        pair_weight[4*p+k] = PairWeightBits'(column_weight(in0_q.meta.fu[p], k)) *
            PairWeightBits'(row_weight(in0_q.meta.fv[p], k));
      end
    end
  end

  logic valid1_q;
  info_t info;
  ctx_t ctx1_q;
  logic first1_q;
  logic two_level1_q;
  logic second1_q;
  logic [7:0] mip_w1_q;
  logic [ProbeLogWidth-1:0] probe_log1_q;
  format_e format1_q;
  logic [15:0][8:0] column_weight1_q;
  logic [3:0][7:0] fv1_q;
  unorm_texel_t [15:0] unorm1_q;
  half_term_t [15:0][3:0] term1_q;
  half_flags_t [15:0][3:0] flags1_q;
  logic [8:0] level_weight1_q;
  logic [15:0][PairWeightBits-1:0] pair_weight1_q;

  assign info.ctx = in0_q.ctx;
  assign info.tag = in0_q.meta.tag;
  assign info.zero = in0_q.meta.zero;
  assign info.last = in0_q.meta.last;
  assign info.format = in0_q.meta.fmt;
  assign info.stencil = stencil;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid0_q;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    ctx1_q          <= in0_q.ctx;
    first1_q        <= in0_q.meta.first;
    two_level1_q    <= in0_q.meta.two_level;
    second1_q       <= in0_q.meta.second;
    mip_w1_q        <= in0_q.meta.mip_w;
    probe_log1_q  <= ProbeLogWidth'(in0_q.meta.probe_log);
    format1_q       <= in0_q.meta.fmt;
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < 4; k++) begin
        column_weight1_q[4*p+k] <= column_weight(in0_q.meta.fu[p], k);
      end
    end
    fv1_q           <= in0_q.meta.fv;
    unorm1_q        <= unorm;
    term1_q         <= term;
    flags1_q        <= flags;
    level_weight1_q <= level_weight;
    pair_weight1_q  <= pair_weight;
  end

  // FILTERS
  color_t [3:0] unorm_color;
  color_t [3:0] half_color;

  chr_tex_filter_unorm u_unorm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid1_q),
      .ctx_i          (ctx1_q),
      .first_i        (first1_q),
      .two_level_i    (two_level1_q),
      .second_i       (second1_q),
      .mip_w_i        (mip_w1_q),
      .probe_log_i    (probe_log1_q),
      .format_i       (format1_q),
      .column_weight_i(column_weight1_q),
      .fv_i           (fv1_q),
      .texel_i        (unorm1_q),
      .color_o        (unorm_color)
  );

  chr_tex_filter_half u_half (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (valid1_q),
      .ctx_i         (ctx1_q),
      .first_i       (first1_q),
      .probe_log_i  (probe_log1_q),
      .level_weight_i(level_weight1_q),
      .pair_weight_i (pair_weight1_q),
      .term_i        (term1_q),
      .flags_i       (flags1_q),
      .color_o       (half_color)
  );

  // ALIGNMENT
  // The unorm results wait for the FP16 path, and the step's own fields ride
  // alongside from the decode stage.
  logic [HalfLatency+1:1] valid_q;
  info_t [HalfLatency+1:1] info_q;
  color_t [HalfLatency+1:UnormLatency+2][3:0] unorm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[HalfLatency:1], valid0_q};
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    info_q <= {info_q[HalfLatency:1], info};
    unorm_q <= {unorm_q[HalfLatency:UnormLatency+2], unorm_color};
  end

  // RETURN
  logic rsp_push;
  logic rsp_push_ready;
  tex_rsp_t rsp;
  info_t done;

  assign done = info_q[HalfLatency+1];
  assign rsp_push = valid_q[HalfLatency+1] && done.last;

  always_comb begin
    rsp.tag = done.tag;
    for (int p = 0; p < 4; p++) begin
      case (done.format)
        FMT_RGBA16F: rsp.texel[p] = half_color[p];
        FMT_D24S8: rsp.texel[p] = unorm_q[HalfLatency+1][p] | {32'd0, done.stencil[p], 24'd0};
        default: rsp.texel[p] = unorm_q[HalfLatency+1][p];
      endcase
    end
    if (done.zero || ctx_halt_i[done.ctx]) begin
      rsp.texel = '0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // occupancy is tracked by credit
  logic [RspCountWidth-1:0] rsp_count;
  logic rsp_full;
  /* verilator lint_on UNUSEDSIGNAL */

  chr_fifo #(
      .Width ($bits(tex_rsp_t)),
      .Depth (RspDepth),
      .UseRam(1'b1)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rsp_push),
      .push_ready_o(rsp_push_ready),
      .push_data_i (rsp),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_ready_i),
      .pop_data_o  (rsp_o),
      .count_o     (rsp_count),
      .full_o      (rsp_full)
  );

  // ASSERTIONS
  `CHR_ASSERT(rsp_push_has_room, rsp_push |-> rsp_push_ready)
  `CHR_ASSERT(owed_covers_queue, owed_q >= rsp_count)
  `CHR_ASSERT(rsp_stable, rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(rsp_o))
  `CHR_ASSERT(in_stable, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `CHR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `CHR_ASSERT_KNOWN(rsp_ready_known, rsp_ready_i)

endmodule
