// Level of detail of a texture request: derivatives, LOD, probe count and level choice.
module chr_tex_addr_lod
  import chr_pkg::*;
  import chr_tex_pkg::*;
#(
    localparam int unsigned Latency = 12 + Log2Latency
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
    /* verilator lint_off UNUSEDSIGNAL */  // base, format and wrap modes are not needed here
    input tex_desc_t                desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0][DiffWidth-1:0] ds_i,  // pixel 1 - pixel 0, pixel 2 - pixel 0, 16.16
    input logic [1:0][DiffWidth-1:0] dt_i,

    output logic           valid_o,
    output ctx_t           ctx_o,
    output tex_lod_t       lod_o,
    output logic           cnt_valid_o,
    output ctx_t           cnt_ctx_o,
    output logic     [TexelCntWidth-1:0] cnt_o
);

  `include "chr_assert.svh"

  localparam int unsigned RWidth = 48;
  localparam int unsigned LogWidth = $clog2(RWidth) + 9;

  typedef struct packed {
    ctx_t                     ctx;
    logic                     zero;
    logic                     explicit_lod;
    logic signed [15:0]       lod;
    logic [3:0]               levels;
    logic                     mag_linear;
    logic                     min_linear;
    mip_mode_e                mip;
    logic [7:0]               min_lod;
    logic [7:0]               max_lod;
    logic [ProbeLogWidth-1:0] aniso_log;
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
    side_in.aniso_log = desc_i.aniso_log;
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
  // each derivative needs one product instead of two. They are registered
  // here again so the multipliers have inputs of their own. The size is
  // registered with its multiples up to three for S2.
  logic [3:0][32:0] s1_ds_d;  // dux, dvx, duy, dvy
  logic [3:0][32:0] s1_ds_q;
  logic [1:0][3:0][14:0] s1_size_d;  // width, height, times 0 to 3
  logic [1:0][3:0][14:0] s1_size_q;

  always_comb begin
    s1_ds_d[0] = ds_i[0];
    s1_ds_d[1] = dt_i[0];
    s1_ds_d[2] = ds_i[1];
    s1_ds_d[3] = dt_i[1];
    for (int a = 0; a < 2; a++) begin
      logic [14:0] size;
      size = 15'((a == 0) ? desc_i.width : desc_i.height);
      s1_size_d[a] = {size + (size << 1), size << 1, size, 15'd0};
    end
  end

  // S2: PARTIAL PRODUCTS OF THE DIFFERENCES
  // Each difference is multiplied in 11-bit pieces, the top one signed. A piece picks one
  // of the registered size multiples per bit pair, so the wide size fan-out drives the
  // selects directly and no product holds a carry chain beyond 24 bits.
  localparam int unsigned PieceBits = 11;

  function automatic logic [23:0] times_piece(input logic [PieceBits-1:0] value,
                                              input logic [3:0][14:0] multiples);
    logic [PieceBits:0] pairs;
    logic [23:0] sum;
    pairs = {1'b0, value};
    sum = '0;
    for (int d = 0; d < (PieceBits + 1) / 2; d++) begin
      sum = sum + (24'(multiples[pairs[2*d+:2]]) << (2 * d));
    end
    return sum;
  endfunction

  logic [3:0][2:0][23:0] s2_part_d;  // signed top piece
  logic [3:0][2:0][23:0] s2_part_q;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      s2_part_d[k][0] = times_piece(s1_ds_q[k][PieceBits-1:0], s1_size_q[k%2]);
      s2_part_d[k][1] = times_piece(s1_ds_q[k][2*PieceBits-1:PieceBits], s1_size_q[k%2]);
      s2_part_d[k][2] = times_piece({1'b0, s1_ds_q[k][31:2*PieceBits]}, s1_size_q[k%2]);
      if (s1_ds_q[k][32]) begin
        s2_part_d[k][2] = s2_part_d[k][2] - (24'(s1_size_q[k%2][1]) << (PieceBits - 1));
      end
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
      logic [46:0] product;
      product = (47'($signed(s2_part_q[k][2])) <<< (2 * PieceBits)) +
          (47'(s2_part_q[k][1]) << PieceBits) + 47'(s2_part_q[k][0]);
      s3_d_d[k] = sat24(product);
    end
  end

  // S4: PARTIAL PRODUCTS OF THE SQUARES
  // With d = h * 2^12 + l, d^2 = h^2 * 2^24 + 2hl * 2^12 + l^2, so each
  // product is at most 12 by 12 bits.
  logic [3:0][22:0] s4_hh_d;
  logic [3:0][22:0] s4_hh_q;
  logic [3:0][23:0] s4_hl_d;  // signed
  logic [3:0][23:0] s4_hl_q;
  logic [3:0][23:0] s4_ll_d;
  logic [3:0][23:0] s4_ll_q;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      logic signed [11:0] high;
      logic [11:0] low;
      high = $signed(s3_d_q[k][23:12]);
      low = s3_d_q[k][11:0];
      s4_hh_d[k] = 23'(24'($signed(high) * $signed(high)));
      s4_hl_d[k] = 24'($signed(high) * $signed({1'b0, low}));
      s4_ll_d[k] = 24'(low) * 24'(low);
    end
  end

  // S5: SUMS OF THE PARTIAL PRODUCTS, PER AXIS
  logic [1:0][23:0] s5_hh_d;  // x, y
  logic [1:0][23:0] s5_hh_q;
  logic [1:0][24:0] s5_hl_d;
  logic [1:0][24:0] s5_hl_q;
  logic [1:0][24:0] s5_ll_d;
  logic [1:0][24:0] s5_ll_q;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      s5_hh_d[a] = 24'(s4_hh_q[2*a]) + 24'(s4_hh_q[2*a+1]);
      s5_hl_d[a] = 25'($signed(s4_hl_q[2*a])) + 25'($signed(s4_hl_q[2*a+1]));
      s5_ll_d[a] = 25'(s4_ll_q[2*a]) + 25'(s4_ll_q[2*a+1]);
    end
  end

  // S6: LOW AND MIDDLE TERMS
  logic [1:0][38:0] s6_low_d;  // signed
  logic [1:0][38:0] s6_low_q;
  logic [1:0][23:0] s6_hh_q;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      s6_low_d[a] = (39'($signed(s5_hl_q[a])) <<< 13) + 39'(s5_ll_q[a]);
    end
  end

  // S7: RX AND RY
  logic [1:0][RWidth-1:0] s7_r_d;
  logic [1:0][RWidth-1:0] s7_r_q;

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      s7_r_d[a] = RWidth'((49'(s6_hh_q[a]) << 24) + 49'($signed(s6_low_q[a])));
    end
  end

  // S8: RMAX AND RMIN INTO THE LOG2 UNITS
  logic s8_major_y_d;
  logic s8_major_y_q;
  logic [RWidth-1:0] s8_rmax_q;
  logic [RWidth-1:0] s8_rmin_q;

  assign s8_major_y_d = (s7_r_q[0] < s7_r_q[1]);

  always_ff @(posedge clk_i) begin
    s8_major_y_q <= s8_major_y_d;
    s8_rmax_q <= s8_major_y_d ? s7_r_q[1] : s7_r_q[0];
    s8_rmin_q <= s8_major_y_d ? s7_r_q[0] : s7_r_q[1];
  end

  localparam int unsigned AtLog = 7 + Log2Latency;

  logic log_max_valid;
  logic log_max_zero;
  logic [LogWidth-1:0] log_max;
  /* verilator lint_off UNUSEDSIGNAL */  // the two units run in step
  logic log_min_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic log_min_zero;
  logic [LogWidth-1:0] log_min;

  chr_log2 #(
      .InWidth(RWidth)
  ) u_log_max (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[7]),
      .value_i(s8_rmax_q),
      .valid_o(log_max_valid),
      .zero_o (log_max_zero),
      .log_o  (log_max)
  );

  chr_log2 #(
      .InWidth(RWidth)
  ) u_log_min (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_q[7]),
      .value_i(s8_rmin_q),
      .valid_o(log_min_valid),
      .zero_o (log_min_zero),
      .log_o  (log_min)
  );

  // The axis choice waits beside the log2 units.
  logic [Log2Latency-1:0] major_y_q;

  always_ff @(posedge clk_i) begin
    major_y_q <= {major_y_q[Log2Latency-2:0], s8_major_y_q};
  end

  // S11: ISOTROPIC LOD AND ANISOTROPY RATIO, SIGNED 8.8
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads its own fields
  side_t log_side;
  side_t probe_side;
  side_t bias_side;
  side_t lod_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [17:0] s11_lambda_d;
  logic signed [17:0] s11_lambda_q;
  logic [4:0] s11_ratio_d;
  logic [4:0] s11_ratio_q;
  logic s11_aniso_d;
  logic s11_aniso_q;
  logic s11_major_y_q;

  assign log_side = side_q[AtLog];
  assign s11_lambda_d = log_max_zero ? -18'sd32768 :
      ((18'($signed({1'b0, log_max})) - 18'sd4096) >>> 1);
  assign s11_ratio_d = 5'((16'(log_max) - 16'(log_min) + 16'd511) >> 9);
  assign s11_aniso_d = !log_min_zero && !log_side.explicit_lod && (log_side.aniso_log != '0);

  always_ff @(posedge clk_i) begin
    s11_lambda_q  <= s11_lambda_d;
    s11_ratio_q   <= s11_ratio_d;
    s11_aniso_q   <= s11_aniso_d;
    s11_major_y_q <= major_y_q[Log2Latency-1];
  end

  // S12: PROBE COUNT
  logic [ProbeLogWidth-1:0] s12_probe_log_d;
  logic [ProbeLogWidth-1:0] s12_probe_log_q;
  logic signed [17:0] s12_lambda_d;
  logic signed [17:0] s12_lambda_q;
  logic s12_major_y_q;

  assign probe_side = side_q[AtLog+1];

  always_comb begin
    s12_probe_log_d = '0;
    if (s11_aniso_q) begin
      s12_probe_log_d = (s11_ratio_q < 5'(probe_side.aniso_log)) ? ProbeLogWidth'(s11_ratio_q) :
          probe_side.aniso_log;
    end
    s12_lambda_d = s11_lambda_q - $signed({7'd0, s12_probe_log_d, 8'd0});
  end

  always_ff @(posedge clk_i) begin
    s12_probe_log_q <= s12_probe_log_d;
    s12_lambda_q    <= s12_lambda_d;
    s12_major_y_q   <= s11_major_y_q;
  end

  // S13: BIASED OR EXPLICIT LOD
  logic signed [17:0] s13_lod_d;
  logic signed [17:0] s13_lod_q;
  logic [ProbeLogWidth-1:0] s13_probe_log_q;
  logic s13_major_y_q;

  assign bias_side = side_q[AtLog+2];
  assign s13_lod_d = bias_side.explicit_lod ? 18'(bias_side.lod) :
      s12_lambda_q + 18'(bias_side.lod);

  always_ff @(posedge clk_i) begin
    s13_lod_q       <= s13_lod_d;
    s13_probe_log_q <= s12_probe_log_q;
    s13_major_y_q   <= s12_major_y_q;
  end

  // S14: CLAMP
  logic signed [17:0] low;
  logic signed [17:0] high;
  logic signed [17:0] clamped;
  logic signed [17:0] s14_lod_q;
  logic [ProbeLogWidth-1:0] s14_probe_log_q;
  logic s14_major_y_q;

  assign lod_side = side_q[AtLog+3];
  assign low = 18'(16 * int'(lod_side.min_lod));
  assign high = 18'(16 * int'(lod_side.max_lod));

  always_comb begin
    clamped = s13_lod_q;
    if (clamped < low) clamped = low;
    if (clamped > high) clamped = high;
  end

  always_ff @(posedge clk_i) begin
    s14_lod_q       <= clamped;
    s14_probe_log_q <= s13_probe_log_q;
    s14_major_y_q   <= s13_major_y_q;
  end

  // S15: LEVEL CHOICE AND TEXEL COUNT
  /* verilator lint_off UNUSEDSIGNAL */  // each stage reads its own fields
  side_t level_side;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [11:0] lod;
  logic [3:0] last_level;
  logic [4:0] nearest;
  logic [3:0] floor_level;
  logic magnify;
  tex_lod_t s15_lod_d;
  tex_lod_t s15_lod_q;
  logic [TexelCntWidth-1:0] s15_cnt_d;
  logic [TexelCntWidth-1:0] s15_cnt_q;

  assign level_side = side_q[AtLog+4];
  assign lod = s14_lod_q[11:0];
  assign magnify = (s14_lod_q <= 18'sd0);
  assign last_level = level_side.levels - 1'b1;
  assign nearest = 5'((13'(lod) + 13'd128) >> 8);
  assign floor_level = lod[11:8];

  always_comb begin
    s15_lod_d = '0;
    s15_lod_d.linear = magnify ? level_side.mag_linear : level_side.min_linear;
    s15_lod_d.probe_log = s14_probe_log_q;
    s15_lod_d.major_y = s14_major_y_q;
    if (!magnify) begin
      unique case (level_side.mip)
        MIP_NEAREST: begin
          s15_lod_d.l0 = (nearest > 5'(last_level)) ? last_level : nearest[3:0];
        end
        MIP_LINEAR: begin
          s15_lod_d.two_level = 1'b1;
          s15_lod_d.l0 = (floor_level > last_level) ? last_level : floor_level;
          s15_lod_d.l1 = (s15_lod_d.l0 == last_level) ? last_level : s15_lod_d.l0 + 1'b1;
          s15_lod_d.mip_w = (s15_lod_d.l0 == last_level) ? 8'd0 : lod[7:0];
        end
        default: ;
      endcase
    end
    s15_cnt_d = TexelCntWidth'(4);
    if (s15_lod_d.linear) s15_cnt_d = TexelCntWidth'(16);
    if (s15_lod_d.two_level) s15_cnt_d = s15_cnt_d << 1;
    s15_cnt_d = s15_cnt_d << s14_probe_log_q;
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    s1_ds_q   <= s1_ds_d;
    s1_size_q <= s1_size_d;
    s2_part_q <= s2_part_d;
    s3_d_q    <= s3_d_d;
    s4_hh_q   <= s4_hh_d;
    s4_hl_q   <= s4_hl_d;
    s4_ll_q   <= s4_ll_d;
    s5_hh_q   <= s5_hh_d;
    s5_hl_q   <= s5_hl_d;
    s5_ll_q   <= s5_ll_d;
    s6_low_q  <= s6_low_d;
    s6_hh_q   <= s5_hh_q;
    s7_r_q    <= s7_r_d;
    s15_lod_q <= s15_lod_d;
    s15_cnt_q <= s15_cnt_d;
  end

  assign valid_o = valid_q[Latency];
  assign ctx_o = side_q[Latency].ctx;
  assign lod_o = s15_lod_q;
  assign cnt_valid_o = valid_q[Latency] && !side_q[Latency].zero;
  assign cnt_ctx_o = side_q[Latency].ctx;
  assign cnt_o = s15_cnt_q;

  // ASSERTIONS
  `CHR_ASSERT(log_in_step, log_max_valid == valid_q[AtLog])
  `CHR_ASSERT(rmin_below_rmax, log_max_valid |-> (log_min <= log_max))
  `CHR_ASSERT(probes_in_build, valid_o |-> (32'(lod_o.probe_log) <= MaxProbeLog))
  `CHR_ASSERT(
      level_in_chain,
      valid_o && !side_q[Latency].zero |-> (lod_o.l0 < side_q[Latency].levels) && (lod_o.l1 < side_q[Latency].levels))
  `CHR_ASSERT_KNOWN(valid_known, valid_i)

endmodule
