// Bilinear, level and probe filtering of the unorm channels of a texture unit.
module chr_tex_filter_unorm
  import chr_pkg::*;
  import chr_tex_pkg::*;
  import chr_tex_filter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // STEP
    input logic                            valid_i,
    input ctx_t                            ctx_i,
    input logic                            first_i,      // first step of the quad
    input logic                            two_level_i,
    input logic                            second_i,
    input logic           [           7:0] mip_w_i,
    input logic           [ProbeLogWidth-1:0] probe_log_i,
    input format_e                         format_i,
    input logic           [      3:0][7:0] fu_i,
    input logic           [      3:0][7:0] fv_i,
    input unorm_texel_t   [          15:0] texel_i,

    // RESULT, LATENCY CLOCKS LATER
    output color_t [3:0] color_o
);

  localparam int unsigned Latency = 8;

  typedef struct packed {
    ctx_t                      ctx;
    logic                      first;
    logic                      hold;     // first level of two, kept for the next step
    logic                      produce;  // a probe value leaves the level blend
    logic                      two_level;
    logic [7:0]                mip_w;
    logic [ProbeLogWidth-1:0] probe_log;
    format_e                   format;
  } info_t;

  function automatic logic [RedBits-1:0] channel(input unorm_texel_t texel, input int unsigned c);
    case (c)
      0: return texel.r;
      1: return RedBits'(texel.g);
      2: return RedBits'(texel.b);
      default: return RedBits'(texel.a);
    endcase
  endfunction

  function automatic int unsigned channel_bits(input int unsigned c);
    case (c)
      0: return RedBits;
      1: return GreenBits;
      2: return BlueBits;
      default: return AlphaBits;
    endcase
  endfunction

  // Precision of a channel's result for its format.
  function automatic int unsigned result_bits(input format_e format, input int unsigned c);
    if (c == 3) return 8;
    case (format)
      FMT_SRGB8_A8: return 12;
      FMT_RGB10A2: return 10;
      FMT_D24S8: return 24;
      default: return 8;
    endcase
  endfunction

  // STEP INFO
  info_t info;
  logic [6:1] valid_q;
  info_t [Latency:1] info_q;

  assign info.ctx = ctx_i;
  assign info.first = first_i;
  assign info.hold = two_level_i && !second_i;
  assign info.produce = !two_level_i || second_i;
  assign info.two_level = two_level_i;
  assign info.mip_w = mip_w_i;
  assign info.probe_log = probe_log_i;
  assign info.format = format_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[5:1], valid_i};
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    info_q <= {info_q[Latency-1:1], info};
  end

  // Row and level weights are registered beside the values that wait for them.
  logic [3:0][8:0] fu;
  logic [3:0][8:0] fu_inverse;
  logic [3:0][8:0] fv_q;
  logic [3:0][8:0] fv_inverse_q;
  logic [3:0][8:0] fv2_q;
  logic [3:0][8:0] fv_inverse2_q;
  logic [8:0]      mip_w_q;
  logic [8:0]      mip_w_inverse_q;
  logic [NumContexts-1:0] level_ctx_q;  // one-hot, so no decode sits before the level mux

  for (genvar p = 0; p < 4; p++) begin : g_fu
    assign fu[p] = {1'b0, fu_i[p]};
    assign fu_inverse[p] = 9'd256 - {1'b0, fu_i[p]};
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      fv_q[p] <= {1'b0, fv_i[p]};
      fv_inverse_q[p] <= 9'd256 - {1'b0, fv_i[p]};
    end
    fv2_q <= fv_q;
    fv_inverse2_q <= fv_inverse_q;
    mip_w_q <= {1'b0, info_q[3].mip_w};
    mip_w_inverse_q <= 9'd256 - {1'b0, info_q[3].mip_w};
    for (int k = 0; k < NumContexts; k++) begin
      level_ctx_q[k] <= (info_q[3].ctx == ctx_t'(k));
    end
  end

  for (genvar c = 0; c < 4; c++) begin : g_channel
    localparam int unsigned Bits = channel_bits(c);
    localparam int unsigned RowBits = Bits + 8;
    localparam int unsigned ColumnBits = RowBits + 9;
    localparam int unsigned LevelBits = Bits + 9;
    localparam int unsigned SumBits = Bits + MaxProbeLog;

    // U2: COLUMN PRODUCTS
    // Texel values wider than 12 bits are multiplied in two halves, for the same reason as
    // the row products below.
    localparam int unsigned TexelLowBits = (Bits > 12) ? 12 : Bits;
    localparam int unsigned TexelHighBits = (Bits > 12) ? Bits - 12 : 1;
    logic [3:0][3:0][TexelLowBits+8:0]  column_low_q;
    logic [3:0][3:0][TexelHighBits+8:0] column_high_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 4; k++) begin
          logic [RedBits-1:0] value;
          value = RedBits'(Bits'(channel(texel_i[4*p+k], c)));
          column_low_q[p][k] <= (TexelLowBits + 9)'(value[TexelLowBits-1:0]) *
              (TexelLowBits + 9)'((k % 2 == 1) ? fu[p] : fu_inverse[p]);
          column_high_q[p][k] <= (TexelHighBits + 9)'(value >> TexelLowBits) *
              (TexelHighBits + 9)'((k % 2 == 1) ? fu[p] : fu_inverse[p]);
        end
      end
    end

    // U3: COLUMN SUMS
    logic [3:0][RowBits-1:0] top_q;
    logic [3:0][RowBits-1:0] bottom_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        top_q[p] <= RowBits'(column_low_q[p][0]) + RowBits'(column_low_q[p][1]) +
            (RowBits'(column_high_q[p][0]) << TexelLowBits) +
            (RowBits'(column_high_q[p][1]) << TexelLowBits);
        bottom_q[p] <= RowBits'(column_low_q[p][2]) + RowBits'(column_low_q[p][3]) +
            (RowBits'(column_high_q[p][2]) << TexelLowBits) +
            (RowBits'(column_high_q[p][3]) << TexelLowBits);
      end
    end

    // U4: ROW PRODUCTS
    // Each row value is multiplied in two halves, so no product holds a carry chain across
    // the full width. U5 adds the four parts.
    localparam int unsigned LowBits = (RowBits > 16) ? 16 : RowBits;
    localparam int unsigned HighBits = (RowBits > 16) ? RowBits - 16 : 1;
    logic [3:0][1:0][LowBits+8:0]  low_product_q;   // top, bottom
    logic [3:0][1:0][HighBits+8:0] high_product_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        low_product_q[p][0] <= (LowBits + 9)'(top_q[p][LowBits-1:0]) *
            (LowBits + 9)'(fv_inverse2_q[p]);
        low_product_q[p][1] <= (LowBits + 9)'(bottom_q[p][LowBits-1:0]) *
            (LowBits + 9)'(fv2_q[p]);
        high_product_q[p][0] <= (HighBits + 9)'(ColumnBits'(top_q[p]) >> LowBits) *
            (HighBits + 9)'(fv_inverse2_q[p]);
        high_product_q[p][1] <= (HighBits + 9)'(ColumnBits'(bottom_q[p]) >> LowBits) *
            (HighBits + 9)'(fv2_q[p]);
      end
    end

    // U5: ROW SUMS
    logic [3:0][Bits-1:0] bilinear_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [ColumnBits-1:0] sum;
        sum = ColumnBits'(low_product_q[p][0]) + ColumnBits'(low_product_q[p][1]) +
            (ColumnBits'(high_product_q[p][0]) << LowBits) +
            (ColumnBits'(high_product_q[p][1]) << LowBits) + ColumnBits'(32768);
        bilinear_q[p] <= Bits'(sum >> 16);
      end
    end

    // U6: LEVEL PRODUCTS
    // The first level of two is held per context for the step after it, which may follow
    // on the next clock.
    logic [NumContexts-1:0][3:0][Bits-1:0] level_q;
    logic [3:0][Bits-1:0] held;
    logic [3:0][LevelBits-1:0] held_product_q;
    logic [3:0][LevelBits-1:0] bilinear_product_q;
    logic [3:0][Bits-1:0] bilinear2_q;

    always_comb begin
      held = '0;
      for (int k = 0; k < NumContexts; k++) begin
        held = held | (level_q[k] & {(4 * Bits){level_ctx_q[k]}});
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[4] && info_q[4].hold) begin
        level_q[info_q[4].ctx] <= bilinear_q;
      end
      for (int p = 0; p < 4; p++) begin
        held_product_q[p] <= LevelBits'(held[p]) * LevelBits'(mip_w_inverse_q);
        bilinear_product_q[p] <= LevelBits'(bilinear_q[p]) * LevelBits'(mip_w_q);
      end
      bilinear2_q <= bilinear_q;
    end

    // U7: LEVEL SUMS
    logic [3:0][Bits-1:0] blend_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [LevelBits-1:0] sum;
        sum = held_product_q[p] + bilinear_product_q[p] + LevelBits'(128);
        blend_q[p] <= info_q[5].two_level ? Bits'(sum >> 8) : bilinear2_q[p];
      end
    end

    // U8: PROBE SUM
    logic [NumContexts-1:0][3:0][SumBits-1:0] sum_q;
    logic [3:0][SumBits-1:0] sum_d;
    logic [3:0][SumBits-1:0] total_q;

    always_comb begin
      for (int p = 0; p < 4; p++) begin
        logic [SumBits-1:0] base;
        base = info_q[6].first ? '0 : sum_q[info_q[6].ctx][p];
        sum_d[p] = base + (info_q[6].produce ? SumBits'(blend_q[p]) : '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[6]) begin
        sum_q[info_q[6].ctx] <= sum_d;
      end
      total_q <= sum_d;
    end

    // U9: PROBE MEAN AND UNORM16
    localparam int unsigned FieldBits = (c == 0) ? RedBits : 16;
    logic [3:0][FieldBits-1:0] field_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [SumBits-1:0] round;
        logic [Bits-1:0] mean;
        round = SumBits'((1 << info_q[7].probe_log) >> 1);
        mean = Bits'((total_q[p] + round) >> info_q[7].probe_log);
        case (result_bits(info_q[7].format, c))
          8: field_q[p] <= FieldBits'(unorm_widen(16'(mean), 8, 16));
          10: field_q[p] <= FieldBits'(unorm_widen(16'(mean), 10, 16));
          12: field_q[p] <= FieldBits'(unorm_widen(16'(mean), 12, 16));
          default: field_q[p] <= FieldBits'(mean);
        endcase
      end
    end
  end

  // RESULT
  // D24S8 returns the depth in bits 23:0 and leaves bits 31:24 to the stencil.
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      color_o[p] = {g_channel[3].field_q[p], g_channel[2].field_q[p], g_channel[1].field_q[p],
                    g_channel[0].field_q[p][15:0]};
      if (info_q[Latency].format == FMT_D24S8) begin
        color_o[p] = 64'(g_channel[0].field_q[p]);
      end
    end
  end

endmodule
