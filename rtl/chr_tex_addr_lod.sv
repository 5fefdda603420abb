// Level of detail of a texture request: derivatives, isotropic LOD and level choice.
module chr_tex_addr_lod
  import chr_pkg::*;
  import chr_tex_pkg::*;
#(
    localparam int unsigned Latency = 8 + Log2Latency
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     valid_i,
    input ctx_t                     ctx_i,
    input logic                     zero_i,
    input logic                     explicit_i,
    input logic signed [15:0]       lod_i,
    /* verilator lint_off UNUSEDSIGNAL */  // base and wrap modes are not needed here
    input tex_desc_t                desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [ 2:0][31:0] s_i,         // pixels 0 to 2, signed 16.16
    input logic        [ 2:0][31:0] t_i,

    output logic           valid_o,
    output tex_lod_t       lod_o,
    output logic           cnt_valid_o,
    output ctx_t           cnt_ctx_o,
    output logic     [TexelCntWidth-1:0] cnt_o
);

  `include "chr_assert.svh"

  localparam int unsigned LogWidth = $clog2(48) + 9;

  typedef struct packed {
    ctx_t               ctx;
    logic               zero;
    logic               explicit_lod;
    logic signed [15:0] lod;
    logic [3:0]         levels;
    logic               mag_linear;
    logic               min_linear;
    mip_mode_e          mip;
    logic [7:0]         min_lod;
    logic [7:0]         max_lod;
  } side_t;

  // SIDE BAND
  logic [Latency:0] valid_q;
  side_t [Latency:0] side_q;
  side_t side_in;

  always_comb begin
    side_in.ctx = ctx_i;
    side_in.zero = zero_i;
    side_in.explicit_lod = explicit_i;
    side_in.lod = lod_i;
    side_in.levels = desc_i.levels;
    side_in.mag_linear = desc_i.mag_linear;
    side_in.min_linear = desc_i.min_linear;
    side_in.mip = desc_i.mip;
    side_in.min_lod = desc_i.min_lod;
    side_in.max_lod = desc_i.max_lod;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-1:0], valid_i};
    end
  end

  // Side band is not reset
  always_ff @(posedge clk_i) begin
    side_q <= {side_q[Latency-1:0], side_in};
  end

  // S1: COORDINATE DIFFERENCES
  // The differences are taken before the scale by the level-0 size, so
  // each derivative needs one product instead of two.
  logic [3:0][32:0] s1_ds_d;  // dux, dvx, duy, dvy
  logic [3:0][32:0] s1_ds_q;
  logic [1:0][12:0] s1_size_d;  // width, height
  logic [1:0][12:0] s1_size_q;

  always_comb begin
    s1_ds_d[0]   = 33'($signed(s_i[1])) - 33'($signed(s_i[0]));
    s1_ds_d[1]   = 33'($signed(t_i[1])) - 33'($signed(t_i[0]));
    s1_ds_d[2]   = 33'($signed(s_i[2])) - 33'($signed(s_i[0]));
    s1_ds_d[3]   = 33'($signed(t_i[2])) - 33'($signed(t_i[0]));
    s1_size_d[0] = desc_i.width;
    s1_size_d[1] = desc_i.height;
  end

  // S2: HALF PRODUCTS OF THE DIFFERENCES
  logic [3:0][30:0] s2_hi_d;
  logic [3:0][30:0] s2_hi_q;
  logic [3:0][28:0] s2_lo_d;
  logic [3:0][28:0] s2_lo_q;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      s2_lo_d[k] = 29'(s1_ds_q[k][15:0]) * 29'(s1_size_q[k%2]);
      s2_hi_d[k] = 31'($signed(s1_ds_q[k][32:16])) * $signed({18'd0, s1_size_q[k%2]});
    end
  end

  // S3: DERIVATIVES IN 1/256 TEXEL
  function automatic logic signed [23:0] sat24(input logic signed [46:0] value);
    logic signed [46:0] shifted;
    shifted = value >>> 8;
    if (shifted > 47'sd8388607) return 24'sh7FFFFF;
    if (shifted < -47'sd8388608) return 24'sh800000;
    return shifted[23:0];
  endfunction

  logic [3:0][23:0] s3_d_d;  // dux, dvx, duy, dvy
  logic [3:0][23:0] s3_d_q;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      s3_d_d[k] = sat24((47'($signed(s2_hi_q[k])) <<< 16) + 47'(s2_lo_q[k]));
    end
  end

  // S4: HALF PRODUCTS OF THE SQUARES
  logic [3:0][36:0] s4_lo_d;
  logic [3:0][36:0] s4_lo_q;
  logic [3:0][35:0] s4_hi_d;
  logic [3:0][35:0] s4_hi_q;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      s4_lo_d[k] = 37'($signed(s3_d_q[k])) * $signed({25'd0, s3_d_q[k][11:0]});
      s4_hi_d[k] = 36'($signed(s3_d_q[k])) * 36'($signed(s3_d_q[k][23:12]));
    end
  end

  // S5: SUMS OF THE HALF PRODUCTS
  // The halves of both squares are added first, so each stage carries over
  // at most 38 bits.
  logic [1:0][37:0] s5_lo_d;  // x, y
  logic [1:0][37:0] s5_lo_q;
  logic [1:0][36:0] s5_hi_d;
  logic [1:0][36:0] s5_hi_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      s5_lo_d[k] = 38'($signed(s4_lo_q[2*k])) + 38'($signed(s4_lo_q[2*k+1]));
      s5_hi_d[k] = 37'($signed(s4_hi_q[2*k])) + 37'($signed(s4_hi_q[2*k+1]));
    end
  end

  // S6: RX AND RY
  logic [47:0] s6_rx_d;
  logic [47:0] s6_rx_q;
  logic [47:0] s6_ry_d;
  logic [47:0] s6_ry_q;

  assign s6_rx_d = 48'((49'($signed(s5_hi_q[0])) <<< 12) + 49'($signed(s5_lo_q[0])));
  assign s6_ry_d = 48'((49'($signed(s5_hi_q[1])) <<< 12) + 49'($signed(s5_lo_q[1])));

  // S7: RMAX INTO THE LOG2 UNIT
  logic [47:0] s7_rmax_d;
  logic [47:0] s7_rmax_q;

  assign s7_rmax_d = (s6_rx_q > s6_ry_q) ? s6_rx_q : s6_ry_q;

  logic log_valid;
  logic log_zero;
  logic [LogWidth-1:0] log_value;

  chr_log2 #(
      .InWidth(48)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[6]),
      .value_i(s7_rmax_q),
      .valid_o(log_valid),
      .zero_o (log_zero),
      .log_o  (log_value)
  );

  // S10: BIASED OR EXPLICIT LOD, SIGNED 8.8
  localparam int unsigned AtLog = 6 + Log2Latency;
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads its own fields
  side_t log_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [17:0] lambda;
  logic signed [17:0] s10_lod_d;
  logic signed [17:0] s10_lod_q;

  assign log_side = side_q[AtLog];
  assign lambda = log_zero ? -18'sd32768 : ((18'sd0 + $signed(
      {3'd0, log_value}
  ) - 18'sd4096) >>> 1);
  assign s10_lod_d = log_side.explicit_lod ? 18'(log_side.lod) : lambda + 18'(log_side.lod);

  // S11: CLAMP AND LEVEL CHOICE
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads its own fields
  side_t lod_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [17:0] low;
  logic signed [17:0] high;
  logic signed [17:0] clamped;
  logic [11:0] lod;
  logic [3:0] last_level;
  logic [4:0] nearest;
  logic [3:0] floor_level;
  logic magnify;
  tex_lod_t s11_lod_d;
  tex_lod_t s11_lod_q;
  logic [7:0] s11_cnt_d;
  logic [7:0] s11_cnt_q;

  assign lod_side = side_q[AtLog+1];
  assign low = 18'(16 * int'(lod_side.min_lod));
  assign high = 18'(16 * int'(lod_side.max_lod));

  always_comb begin
    clamped = s10_lod_q;
    if (clamped < low) clamped = low;
    if (clamped > high) clamped = high;
  end

  assign lod = clamped[11:0];
  assign magnify = (clamped <= 18'sd0);
  assign last_level = lod_side.levels - 1'b1;
  assign nearest = 5'((13'(lod) + 13'd128) >> 8);
  assign floor_level = lod[11:8];

  always_comb begin
    s11_lod_d = '0;
    s11_lod_d.linear = magnify ? lod_side.mag_linear : lod_side.min_linear;
    if (!magnify) begin
      unique case (lod_side.mip)
        MIP_NEAREST: begin
          s11_lod_d.l0 = (nearest > 5'(last_level)) ? last_level : nearest[3:0];
        end
        MIP_LINEAR: begin
          s11_lod_d.two_level = 1'b1;
          s11_lod_d.l0 = (floor_level > last_level) ? last_level : floor_level;
          s11_lod_d.l1 = (s11_lod_d.l0 == last_level) ? last_level : s11_lod_d.l0 + 1'b1;
          s11_lod_d.mip_w = (s11_lod_d.l0 == last_level) ? 8'd0 : lod[7:0];
        end
        default: ;
      endcase
    end
    s11_cnt_d = 8'd4;
    if (s11_lod_d.linear) s11_cnt_d = 8'd16;
    if (s11_lod_d.two_level) s11_cnt_d = s11_cnt_d << 1;
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    s1_ds_q   <= s1_ds_d;
    s1_size_q <= s1_size_d;
    s2_hi_q   <= s2_hi_d;
    s2_lo_q   <= s2_lo_d;
    s3_d_q    <= s3_d_d;
    s4_lo_q   <= s4_lo_d;
    s4_hi_q   <= s4_hi_d;
    s5_lo_q   <= s5_lo_d;
    s5_hi_q   <= s5_hi_d;
    s6_rx_q   <= s6_rx_d;
    s6_ry_q   <= s6_ry_d;
    s7_rmax_q <= s7_rmax_d;
    s10_lod_q <= s10_lod_d;
    s11_lod_q <= s11_lod_d;
    s11_cnt_q <= s11_cnt_d;
  end

  assign valid_o = valid_q[Latency];
  assign lod_o = s11_lod_q;
  assign cnt_valid_o = valid_q[Latency] && !side_q[Latency].zero;
  assign cnt_ctx_o = side_q[Latency].ctx;
  assign cnt_o = TexelCntWidth'(s11_cnt_q);

  // ASSERTIONS
  `CHR_ASSERT(log_in_step, log_valid == valid_q[AtLog])
  `CHR_ASSERT(
      level_in_chain,
      valid_o && !side_q[Latency].zero |-> (lod_o.l0 < side_q[Latency].levels) && (lod_o.l1 < side_q[Latency].levels))
  `CHR_ASSERT_KNOWN(valid_known, valid_i)

endmodule
