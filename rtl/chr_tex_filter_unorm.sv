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

  localparam int unsigned Latency = 5;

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
  logic [3:1] valid_q;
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
      valid_q <= {valid_q[2:1], valid_i};
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    info_q <= {info_q[Latency-1:1], info};
  end

  logic [3:0][7:0] fv_q;

  always_ff @(posedge clk_i) begin
    fv_q <= fv_i;
  end

  for (genvar c = 0; c < 4; c++) begin : g_channel
    localparam int unsigned Bits = channel_bits(c);
    localparam int unsigned RowBits = Bits + 8;
    localparam int unsigned SumBits = Bits + MaxProbeLog;

    // U2: COLUMN WEIGHTS
    logic [3:0][RowBits-1:0] top_q;
    logic [3:0][RowBits-1:0] bottom_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [8:0] fu;
        logic [8:0] fu_inv;
        fu = {1'b0, fu_i[p]};
        fu_inv = 9'd256 - fu;
        top_q[p] <= RowBits'(Bits'(channel(texel_i[4*p+0], c))) * RowBits'(fu_inv) +
            RowBits'(Bits'(channel(texel_i[4*p+1], c))) * RowBits'(fu);
        bottom_q[p] <= RowBits'(Bits'(channel(texel_i[4*p+2], c))) * RowBits'(fu_inv) +
            RowBits'(Bits'(channel(texel_i[4*p+3], c))) * RowBits'(fu);
      end
    end

    // U3: ROW WEIGHTS
    logic [3:0][Bits-1:0] bilinear_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [8:0] fv;
        logic [8:0] fv_inv;
        logic [RowBits+8:0] sum;
        fv = {1'b0, fv_q[p]};
        fv_inv = 9'd256 - fv;
        sum = (RowBits + 9)'(top_q[p]) * (RowBits + 9)'(fv_inv) +
            (RowBits + 9)'(bottom_q[p]) * (RowBits + 9)'(fv) + (RowBits + 9)'(32768);
        bilinear_q[p] <= Bits'(sum >> 16);
      end
    end

    // U4: LEVEL BLEND
    logic [NumContexts-1:0][3:0][Bits-1:0] level_q;
    logic [3:0][Bits-1:0] blend;
    logic [3:0][Bits-1:0] blend_q;

    always_comb begin
      for (int p = 0; p < 4; p++) begin
        logic [8:0] w;
        logic [8:0] w_inv;
        logic [Bits+8:0] sum;
        w = {1'b0, info_q[2].mip_w};
        w_inv = 9'd256 - w;
        sum = (Bits + 9)'(level_q[info_q[2].ctx][p]) * (Bits + 9)'(w_inv) +
            (Bits + 9)'(bilinear_q[p]) * (Bits + 9)'(w) + (Bits + 9)'(128);
        blend[p] = info_q[2].two_level ? Bits'(sum >> 8) : bilinear_q[p];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[2] && info_q[2].hold) begin
        level_q[info_q[2].ctx] <= bilinear_q;
      end
      blend_q <= blend;
    end

    // U5: PROBE SUM
    logic [NumContexts-1:0][3:0][SumBits-1:0] sum_q;
    logic [3:0][SumBits-1:0] sum_d;
    logic [3:0][SumBits-1:0] total_q;

    always_comb begin
      for (int p = 0; p < 4; p++) begin
        logic [SumBits-1:0] base;
        base = info_q[3].first ? '0 : sum_q[info_q[3].ctx][p];
        sum_d[p] = base + (info_q[3].produce ? SumBits'(blend_q[p]) : '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[3]) begin
        sum_q[info_q[3].ctx] <= sum_d;
      end
      total_q <= sum_d;
    end

    // U6: PROBE MEAN AND UNORM16
    localparam int unsigned FieldBits = (c == 0) ? RedBits : 16;
    logic [3:0][FieldBits-1:0] field_q;

    always_ff @(posedge clk_i) begin
      for (int p = 0; p < 4; p++) begin
        logic [SumBits-1:0] round;
        logic [Bits-1:0] mean;
        round = SumBits'((1 << info_q[4].probe_log) >> 1);
        mean = Bits'((total_q[p] + round) >> info_q[4].probe_log);
        case (result_bits(info_q[4].format, c))
          8: field_q[p] <= FieldBits'(widen_to_16(12'(mean), 8));
          10: field_q[p] <= FieldBits'(widen_to_16(12'(mean), 10));
          12: field_q[p] <= FieldBits'(widen_to_16(12'(mean), 12));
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
