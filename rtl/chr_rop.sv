// Color blending of one lane into the color plane of the tile buffer.
module chr_rop
  import chr_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // RETIRED QUADS
    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  retire_t in_i,

    // COLOR PLANE
    output logic      crd_valid_o,
    output plane_rd_t crd_o,
    input  word_t     crd_data_i,
    output logic      cwr_valid_o,
    output plane_wr_t cwr_o,

    // COMMIT
    output logic  commit_valid_o,
    output slot_t commit_slot_o,

    input format_e [NumSlots-1:0] slot_fmt_i
);

  `include "chr_assert.svh"

  typedef logic [8:0] key_t;

  typedef struct packed {
    logic access;                 // reads the plane and may write it
    slot_t             slot;
    key_t              key;
    word_addr_t        word;
    logic [15:0]       coverage;
    blend_t            blend;
    logic [15:0][31:0] color;
  } op_t;

  typedef struct packed {
    logic               arith;  // take the weighted sum, else the fixed value
    logic signed [17:0] sum;
    logic [7:0]         fixed;
  } channel_t;

  // HELPERS
  function automatic logic [7:0] factor(input blend_factor_e code, input int unsigned channel,
                                        input logic [31:0] src, input logic [31:0] dst,
                                        input logic [31:0] konst);
    logic [7:0] s;
    logic [7:0] d;
    logic [7:0] k;
    logic [7:0] sa;
    logic [7:0] da;
    logic [7:0] ka;
    s  = src[8*channel+:8];
    d  = dst[8*channel+:8];
    k  = konst[8*channel+:8];
    sa = src[31:24];
    da = dst[31:24];
    ka = konst[31:24];
    case (code)
      BF_ZERO:                     return 8'd0;
      BF_ONE:                      return 8'd255;
      BF_SRC_COLOR:                return s;
      BF_ONE_MINUS_SRC_COLOR:      return ~s;
      BF_DST_COLOR:                return d;
      BF_ONE_MINUS_DST_COLOR:      return ~d;
      BF_SRC_ALPHA:                return sa;
      BF_ONE_MINUS_SRC_ALPHA:      return ~sa;
      BF_DST_ALPHA:                return da;
      BF_ONE_MINUS_DST_ALPHA:      return ~da;
      BF_CONSTANT_COLOR:           return k;
      BF_ONE_MINUS_CONSTANT_COLOR: return ~k;
      BF_CONSTANT_ALPHA:           return ka;
      BF_ONE_MINUS_CONSTANT_ALPHA: return ~ka;
      BF_SRC_ALPHA_SATURATE: begin
        if (channel == 3) begin
          return 8'd255;
        end
        return (sa < ~da) ? sa : ~da;
      end
      default:                     return 8'd0;
    endcase
  endfunction

  function automatic logic [7:0] div255_clamped(input logic signed [17:0] value);
    logic [16:0] biased;
    logic [ 9:0] scaled;
    biased = (value < 0) ? 17'd128 : 17'(value) + 17'd128;
    scaled = 10'(({1'b0, biased} + 18'(biased >> 8)) >> 8);
    return (scaled > 10'd255) ? 8'd255 : scaled[7:0];
  endfunction

  // ADMISSION
  // A quad right behind another at its word waits one clock, because the
  // blend needs the older result one stage before that result is ready.
  op_t  entry_op;
  logic s1_valid_q;
  op_t  s1_op_q;
  logic hazard;

  assign entry_op.access = !in_i.kill && (in_i.coverage != '0) && (in_i.st.blend.write_mask != '0);
  assign entry_op.slot = in_i.slot;
  assign entry_op.key = 9'({in_i.slot, in_i.qy, in_i.qx});
  assign entry_op.word = quad_word(in_i.qx, in_i.qy);
  assign entry_op.coverage = in_i.coverage;
  assign entry_op.blend = in_i.st.blend;
  for (genvar sample = 0; sample < SamplesPerQuad; sample++) begin : g_src
    for (genvar channel = 0; channel < 4; channel++) begin : g_channel
      assign entry_op.color[sample][8*channel+:8] = in_i.color[sample][16*channel+8+:8];
    end
  end

  assign hazard = in_valid_i && s1_valid_q && s1_op_q.access && entry_op.access &&
      (s1_op_q.key == entry_op.key);
  assign in_ready_o = !hazard;

  // PIPELINE
  localparam int unsigned LastStage = 6;

  logic [LastStage:1] valid_d;
  logic [LastStage:1] valid_q;
  op_t                s2_op_q;
  op_t                s3_op_q;
  op_t                s4_op_q;

  assign valid_d = {valid_q[LastStage-1:1], in_valid_i && in_ready_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  assign s1_valid_q = valid_q[1];

  always_ff @(posedge clk_i) begin
    s1_op_q <= entry_op;
    s2_op_q <= s1_op_q;
    s3_op_q <= s2_op_q;
    s4_op_q <= s3_op_q;
  end

  // STAGE 1: PLANE READ
  assign crd_valid_o = valid_q[1] && s1_op_q.access;
  assign crd_o.slot  = s1_op_q.slot;
  assign crd_o.word  = s1_op_q.word;

  // FORWARDING
  // Writes leave in stage 6, so the results of ops two to five ahead are
  // taken from stages 6 to 8 in place of the plane data.
  logic             s5_access_q;
  key_t             s5_key_q;
  logic             s6_access_q;
  key_t             s6_key_q;
  slot_t            s6_slot_q;
  word_addr_t       s6_word_q;
  word_t            s6_data_q;
  logic             s6_changed_q;
  logic             s7_fwd_q;
  key_t             s7_key_q;
  word_t            s7_data_q;
  word_t            s8_data_q;
  logic       [3:1] s3_hit_d;
  logic       [3:1] s3_hit_q;
  logic             s4_hit_d;
  logic             s4_hit_q;
  logic             s2_look;

  assign s2_look = valid_q[2] && s2_op_q.access;
  assign s3_hit_d[1] = s2_look && valid_q[5] && s5_access_q && (s5_key_q == s2_op_q.key);
  assign s3_hit_d[2] = s2_look && valid_q[6] && s6_access_q && (s6_key_q == s2_op_q.key);
  assign s3_hit_d[3] = s2_look && s7_fwd_q && (s7_key_q == s2_op_q.key);
  assign s4_hit_d = valid_q[3] && s3_op_q.access && valid_q[5] && s5_access_q &&
      (s5_key_q == s3_op_q.key);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_hit_q <= '0;
      s4_hit_q <= 1'b0;
    end else begin
      s3_hit_q <= s3_hit_d;
      s4_hit_q <= s4_hit_d;
    end
  end

  // STAGE 3: STORED WORD
  word_t s4_old_d;
  word_t s4_old_q;

  always_comb begin
    if (s3_hit_q[1]) begin
      s4_old_d = s6_data_q;
    end else if (s3_hit_q[2]) begin
      s4_old_d = s7_data_q;
    end else if (s3_hit_q[3]) begin
      s4_old_d = s8_data_q;
    end else begin
      s4_old_d = crd_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_old_q <= s4_old_d;
  end

  // STAGE 4: FACTORS AND PRODUCTS
  word_t                  dst;
  channel_t   [15:0][3:0] s5_channel_d;
  channel_t   [15:0][3:0] s5_channel_q;
  word_t                  s5_old_q;
  slot_t                  s5_slot_q;
  word_addr_t             s5_word_q;
  blend_t                 blend;

  assign dst   = s4_hit_q ? s6_data_q : s4_old_q;
  assign blend = s4_op_q.blend;

  // Dither has no effect on RGBA8.
  logic unused_dither;
  assign unused_dither = blend.dither;

  for (genvar sample = 0; sample < SamplesPerQuad; sample ++) begin : g_sample
    logic [31:0] src_pixel;
    logic [31:0] dst_pixel;

    assign src_pixel = s4_op_q.color[sample];
    assign dst_pixel = dst[32*sample+:32];

    for (genvar channel = 0; channel < 4; channel++) begin : g_channel
      blend_factor_e        src_code;
      blend_factor_e        dst_code;
      blend_eq_e            equation;
      logic          [ 7:0] s;
      logic          [ 7:0] d;
      logic          [15:0] src_product;
      logic          [15:0] dst_product;
      logic                 keep;

      assign src_code = (channel == 3) ? blend.src_alpha : blend.src_rgb;
      assign dst_code = (channel == 3) ? blend.dst_alpha : blend.dst_rgb;
      assign equation = (channel == 3) ? blend.eq_alpha : blend.eq_rgb;
      assign s = src_pixel[8*channel+:8];
      assign d = dst_pixel[8*channel+:8];
      assign src_product = s * factor(src_code, channel, src_pixel, dst_pixel, blend.constant);
      assign dst_product = d * factor(dst_code, channel, src_pixel, dst_pixel, blend.constant);
      assign keep = !s4_op_q.coverage[sample] || !blend.write_mask[channel];

      always_comb begin
        s5_channel_d[sample][channel] = '0;
        if (keep) begin
          s5_channel_d[sample][channel].fixed = d;
        end else if (!blend.enable) begin
          s5_channel_d[sample][channel].fixed = s;
        end else begin
          case (equation)
            BEQ_ADD: begin
              s5_channel_d[sample][channel].arith = 1'b1;
              s5_channel_d[sample][channel].sum   = 18'(src_product) + 18'(dst_product);
            end
            BEQ_SUB: begin
              s5_channel_d[sample][channel].arith = 1'b1;
              s5_channel_d[sample][channel].sum   = 18'(src_product) - 18'(dst_product);
            end
            BEQ_REV_SUB: begin
              s5_channel_d[sample][channel].arith = 1'b1;
              s5_channel_d[sample][channel].sum   = 18'(dst_product) - 18'(src_product);
            end
            BEQ_MIN: s5_channel_d[sample][channel].fixed = (s < d) ? s : d;
            default: s5_channel_d[sample][channel].fixed = (s > d) ? s : d;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s5_channel_q <= s5_channel_d;
    s5_old_q     <= dst;
    s5_access_q  <= s4_op_q.access;
    s5_key_q     <= s4_op_q.key;
    s5_slot_q    <= s4_op_q.slot;
    s5_word_q    <= s4_op_q.word;
  end

  // STAGE 5: SCALING AND MERGE
  word_t        s6_data_d;
  logic  [15:0] sample_changed;

  for (genvar sample = 0; sample < SamplesPerQuad; sample ++) begin : g_merge
    for (genvar channel = 0; channel < 4; channel++) begin : g_channel
      channel_t value;
      assign value = s5_channel_q[sample][channel];
      assign s6_data_d[32*sample+8*channel+:8] = value.arith ? div255_clamped(
          value.sum
      ) : value.fixed;
    end
    assign sample_changed[sample] = (s6_data_d[32*sample+:32] != s5_old_q[32*sample+:32]);
  end

  always_ff @(posedge clk_i) begin
    s6_access_q  <= s5_access_q;
    s6_key_q     <= s5_key_q;
    s6_slot_q    <= s5_slot_q;
    s6_word_q    <= s5_word_q;
    s6_data_q    <= s6_data_d;
    s6_changed_q <= |sample_changed;
  end

  // STAGE 6: PLANE WRITE AND COMMIT
  assign cwr_valid_o = valid_q[6] && s6_access_q && s6_changed_q;
  assign cwr_o.slot = s6_slot_q;
  assign cwr_o.word = s6_word_q;
  assign cwr_o.data = s6_data_q;

  assign commit_valid_o = valid_q[6];
  assign commit_slot_o = s6_slot_q;

  logic s7_fwd_d;

  assign s7_fwd_d = valid_q[6] && s6_access_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_fwd_q <= 1'b0;
    end else begin
      s7_fwd_q <= s7_fwd_d;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_key_q  <= s6_key_q;
    s7_data_q <= s6_data_q;
    s8_data_q <= s7_data_q;
  end

  // ASSERTIONS
  `CHR_ASSERT(in_payload_stable, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `CHR_ASSERT(only_rgba8, crd_valid_o |-> (slot_fmt_i[crd_o.slot] == FMT_RGBA8))
  `CHR_ASSERT(
      no_back_to_back_word,
      valid_q[1] && valid_q[2] && s1_op_q.access && s2_op_q.access |-> (s1_op_q.key != s2_op_q.key))
  `CHR_ASSERT(write_needs_access, cwr_valid_o |-> s6_access_q && valid_q[6])
  `CHR_ASSERT(plane_data_known, valid_q[3] && s3_op_q.access && !(|s3_hit_q) |-> !$isunknown
                                (crd_data_i))
  `CHR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `CHR_COVER(hazard_wait, in_valid_i && hazard)
  `CHR_COVER(forward_two_ahead, valid_q[4] && s4_hit_q)
  `CHR_COVER(forward_five_ahead, valid_q[3] && s3_hit_q[3] && !s3_hit_q[1] && !s3_hit_q[2])

endmodule
