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
    input logic           [     15:0][8:0] column_weight_i,  // of texel 4p+k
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
  logic [3:0][8:0] fv_q;
  logic [3:0][8:0] fv_inverse_q;
  logic [3:0][8:0] fv2_q;
  logic [3:0][8:0] fv_inverse2_q;
  logic [8:0]      mip_w_q;
  logic [8:0]      mip_w_inverse_q;
  logic [NumContexts-1:0] level_ctx_q;  // one-hot, so no decode sits before the level mux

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
    // Texel values are multiplied by bytes. Every column weight bit fans out to two
    // texels of all channels, which leaves each product time for a carry chain of about
    // 17 bits only. The weights come registered, with no subtract or select ahead of the
    // multipliers.
    localparam int unsigned TexelPieces = (Bits + 7) / 8;
    logic [3:0][3:0][TexelPieces-1:0][16:0] column_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 4; k++) begin
          logic [RedBits-1:0] value;
          value = RedBits'(Bits'(channel(texel_i[4*p+k], c)));
          for (int i = 0; i < TexelPieces; i++) begin
            column_q[p][k][i] <= 17'(value[8*i+:8]) * 17'(column_weight_i[4*p+k]);
          end
        end
      end
    end

    // U3: COLUMN SUMS
    logic [3:0][RowBits-1:0] top_q;
    logic [3:0][RowBits-1:0] bottom_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [RowBits-1:0] top;
        logic [RowBits-1:0] bottom;
        top = '0;
        bottom = '0;
        for (int i = 0; i < TexelPieces; i++) begin
          top = top + (RowBits'(column_q[p][0][i]) << (8 * i)) +
              (RowBits'(column_q[p][1][i]) << (8 * i));
          bottom = bottom + (RowBits'(column_q[p][2][i]) << (8 * i)) +
              (RowBits'(column_q[p][3][i]) << (8 * i));
        end
        top_q[p] <= top;
        bottom_q[p] <= bottom;
      end
    end

    // U4: ROW PRODUCTS
    // Each row value is multiplied by bytes. Every row weight bit fans out to all channels,
    // which leaves each product time for a carry chain of about 17 bits only. U5 adds the
    // parts.
    localparam int unsigned PieceBits = 8;
    localparam int unsigned Pieces = (RowBits + PieceBits - 1) / PieceBits;
    logic [3:0][1:0][Pieces-1:0][PieceBits+8:0] row_product_q;  // top, bottom

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        for (int i = 0; i < Pieces; i++) begin
          row_product_q[p][0][i] <= (PieceBits + 9)'(PieceBits'(top_q[p] >> (PieceBits * i))) *
              (PieceBits + 9)'(fv_inverse2_q[p]);
          row_product_q[p][1][i] <= (PieceBits + 9)'(PieceBits'(bottom_q[p] >> (PieceBits * i))) *
              (PieceBits + 9)'(fv2_q[p]);
        end
      end
    end

    // U5: ROW SUMS
    logic [3:0][Bits-1:0] bilinear_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [ColumnBits-1:0] sum;
        sum = ColumnBits'(32768);
        for (int row = 0; row < 2; row++) begin
          for (int i = 0; i < Pieces; i++) begin
            sum = sum + (ColumnBits'(row_product_q[p][row][i]) << (PieceBits * i));
          end
        end
        bilinear_q[p] <= Bits'(sum >> 16);
      end
    end

    // U6: LEVEL PRODUCTS
    // The first level of two is held per context for the step after it, which may follow
    // on the next clock. Values are multiplied by bytes, as in U4.
    localparam int unsigned LevelPieces = (Bits + PieceBits - 1) / PieceBits;
    logic [NumContexts-1:0][3:0][Bits-1:0] level_q;
    logic [3:0][Bits-1:0] held;
    logic [3:0][LevelPieces-1:0][PieceBits+8:0] held_product_q;
    logic [3:0][LevelPieces-1:0][PieceBits+8:0] bilinear_product_q;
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
        for (int i = 0; i < LevelPieces; i++) begin
          held_product_q[p][i] <= (PieceBits + 9)'(PieceBits'(held[p] >> (PieceBits * i))) *
              (PieceBits + 9)'(mip_w_inverse_q);
          bilinear_product_q[p][i] <=
              (PieceBits + 9)'(PieceBits'(bilinear_q[p] >> (PieceBits * i))) *
              (PieceBits + 9)'(mip_w_q);
        end
      end
      bilinear2_q <= bilinear_q;
    end

    // U7: LEVEL SUMS
    logic [3:0][Bits-1:0] blend_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [LevelBits-1:0] sum;
        sum = LevelBits'(128);
        for (int i = 0; i < LevelPieces; i++) begin
          sum = sum + (LevelBits'(held_product_q[p][i]) << (PieceBits * i)) +
              (LevelBits'(bilinear_product_q[p][i]) << (PieceBits * i));
        end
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
