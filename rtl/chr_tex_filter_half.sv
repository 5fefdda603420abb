// Exact weighted mean of the FP16 texels of a quad, rounded once to FP16.
module chr_tex_filter_half
  import chr_pkg::*;
  import chr_tex_pkg::*;
  import chr_tex_filter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // STEP
    input logic                                            valid_i,
    input ctx_t                                            ctx_i,
    input logic                                            first_i,       // first step of the quad
    input logic        [ProbeLogWidth-1:0]                probe_log_i,
    input logic        [          8:0]                     level_weight_i,
    input logic        [         15:0][PairWeightBits-1:0] pair_weight_i,
    input half_term_t  [         15:0][3:0]                term_i,
    input half_flags_t [         15:0][3:0]                flags_i,

    // RESULT, LATENCY CLOCKS LATER
    output color_t [3:0] color_o
);

  localparam int unsigned Latency = 12;
  localparam int unsigned LowWeightBits = 13;
  localparam int unsigned LowBits = 35;  // accumulator bits below the deferred carry
  localparam int unsigned HighBits = AccWidth - LowBits;

  typedef struct packed {
    ctx_t                      ctx;
    logic                      first;
    logic [ProbeLogWidth-1:0] probe_log;
  } info_t;

  // STEP INFO
  info_t info;
  logic [5:1] valid_q;
  info_t [10:1] info_q;

  assign info.ctx = ctx_i;
  assign info.first = first_i;
  assign info.probe_log = probe_log_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[4:1], valid_i};
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    info_q <= {info_q[9:1], info};
  end

  // SPECIAL VALUES
  // Every texel read for the pixel counts, whatever its weight.
  logic [NumContexts-1:0][3:0][3:0] nan_q;
  logic [NumContexts-1:0][3:0][3:0] pos_inf_q;
  logic [NumContexts-1:0][3:0][3:0] neg_inf_q;
  logic [3:0][3:0] nan_d;
  logic [3:0][3:0] pos_inf_d;
  logic [3:0][3:0] neg_inf_d;
  special_e [Latency-1:1][3:0][3:0] special_q;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        nan_d[p][c] = !first_i && nan_q[ctx_i][p][c];
        pos_inf_d[p][c] = !first_i && pos_inf_q[ctx_i][p][c];
        neg_inf_d[p][c] = !first_i && neg_inf_q[ctx_i][p][c];
        for (int k = 0; k < 4; k++) begin
          nan_d[p][c] = nan_d[p][c] || flags_i[4*p+k][c].nan;
          pos_inf_d[p][c] = pos_inf_d[p][c] || flags_i[4*p+k][c].pos_inf;
          neg_inf_d[p][c] = neg_inf_d[p][c] || flags_i[4*p+k][c].neg_inf;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      nan_q[ctx_i] <= nan_d;
      pos_inf_q[ctx_i] <= pos_inf_d;
      neg_inf_q[ctx_i] <= neg_inf_d;
    end
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        if (nan_d[p][c] || (pos_inf_d[p][c] && neg_inf_d[p][c])) begin
          special_q[1][p][c] <= SPECIAL_NAN;
        end else if (pos_inf_d[p][c]) begin
          special_q[1][p][c] <= SPECIAL_POS_INF;
        end else if (neg_inf_d[p][c]) begin
          special_q[1][p][c] <= SPECIAL_NEG_INF;
        end else begin
          special_q[1][p][c] <= SPECIAL_NONE;
        end
      end
    end
    special_q[Latency-1:2] <= special_q[Latency-2:1];
  end

  // H2: WEIGHTS WITH THE LEVEL
  logic [15:0][WeightBits-1:0] weight_q;
  half_term_t [15:0][3:0] term1_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 16; t++) begin
      weight_q[t] <= WeightBits'(pair_weight_i[t]) * WeightBits'(level_weight_i);
    end
    term1_q <= term_i;
  end

  // H3: PRODUCT HALVES
  logic [15:0][3:0][HalfMantBits+LowWeightBits-1:0] low_q;
  logic [15:0][3:0][ProductBits-LowWeightBits-1:0] high_q;
  logic [15:0][3:0] sign2_q;
  logic [15:0][3:0][HalfShiftBits-1:0] shift2_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 16; t++) begin
      for (int c = 0; c < 4; c++) begin
        low_q[t][c] <= (HalfMantBits + LowWeightBits)'(term1_q[t][c].mant) *
            (HalfMantBits + LowWeightBits)'(weight_q[t][LowWeightBits-1:0]);
        high_q[t][c] <= (ProductBits - LowWeightBits)'(term1_q[t][c].mant) *
            (ProductBits - LowWeightBits)'(weight_q[t][WeightBits-1:LowWeightBits]);
        sign2_q[t][c] <= term1_q[t][c].sign;
        shift2_q[t][c] <= term1_q[t][c].shift;
      end
    end
  end

  // H4: PRODUCTS
  logic [15:0][3:0][ProductBits-1:0] product_q;
  logic [15:0][3:0] sign3_q;
  logic [15:0][3:0][HalfShiftBits-1:0] shift3_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 16; t++) begin
      for (int c = 0; c < 4; c++) begin
        product_q[t][c] <= ProductBits'(low_q[t][c]) +
            (ProductBits'(high_q[t][c]) << LowWeightBits);
      end
    end
    sign3_q <= sign2_q;
    shift3_q <= shift2_q;
  end

  // H5: ALIGNED TERMS
  // A negative term is kept as its ones' complement and its +1 is added with
  // the sums of the pixel's terms.
  logic [15:0][3:0][TermBits-1:0] aligned_q;
  logic [15:0][3:0] negative_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 16; t++) begin
      for (int c = 0; c < 4; c++) begin
        logic [TermBits-1:0] shifted;
        shifted = TermBits'(product_q[t][c]) << shift3_q[t][c];
        aligned_q[t][c] <= sign3_q[t][c] ? ~shifted : shifted;
        negative_q[t][c] <= sign3_q[t][c];
      end
    end
  end

  // H6: PAIR SUMS PER PIXEL
  logic [3:0][3:0][1:0][StepSumBits-1:0] pair_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        for (int half = 0; half < 2; half++) begin
          logic [1:0] ones;
          ones = 2'(negative_q[4*p+2*half][c]) + 2'(negative_q[4*p+2*half+1][c]);
          pair_q[p][c][half] <= StepSumBits'($signed(aligned_q[4*p+2*half][c])) +
              StepSumBits'($signed(aligned_q[4*p+2*half+1][c])) + StepSumBits'(ones);
        end
      end
    end
  end

  // H7: STEP SUM PER PIXEL
  logic [3:0][3:0][StepSumBits-1:0] step_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        step_q[p][c] <= pair_q[p][c][0] + pair_q[p][c][1];
      end
    end
  end

  // H8: QUAD SUM
  // The sum is kept as two halves with the carry between them held apart, so the
  // accumulation loop of one step per clock holds only the narrower adder. The
  // context selects are decoded a stage early for the same reason.
  logic [NumContexts-1:0] read_ctx_q;
  logic [NumContexts-1:0] write_ctx_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumContexts; k++) begin
      read_ctx_q[k] <= !info_q[5].first && (info_q[5].ctx == ctx_t'(k));
      write_ctx_q[k] <= valid_q[5] && (info_q[5].ctx == ctx_t'(k));
    end
  end

  logic [NumContexts-1:0][3:0][3:0][LowBits-1:0] acc_low_q;
  logic [NumContexts-1:0][3:0][3:0][HighBits-1:0] acc_high_q;
  logic [NumContexts-1:0][3:0][3:0] acc_carry_q;
  logic [3:0][3:0][LowBits-1:0] low_d;
  logic [3:0][3:0][HighBits-1:0] high_d;
  logic [3:0][3:0] carry_d;
  logic [3:0][3:0][LowBits-1:0] total_low_q;
  logic [3:0][3:0][HighBits-1:0] total_high_q;
  logic [3:0][3:0] total_carry_q;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic [LowBits-1:0] base_low;
        logic [HighBits-1:0] base_high;
        logic base_carry;
        logic [AccWidth-1:0] step;
        base_low = '0;
        base_high = '0;
        base_carry = 1'b0;
        for (int k = 0; k < NumContexts; k++) begin
          base_low = base_low | (acc_low_q[k][p][c] & {LowBits{read_ctx_q[k]}});
          base_high = base_high | (acc_high_q[k][p][c] & {HighBits{read_ctx_q[k]}});
          base_carry = base_carry | (acc_carry_q[k][p][c] & read_ctx_q[k]);
        end
        step = AccWidth'($signed(step_q[p][c]));
        {carry_d[p][c], low_d[p][c]} = (LowBits + 1)'(base_low) +
            (LowBits + 1)'(step[LowBits-1:0]);
        high_d[p][c] = base_high + step[AccWidth-1:LowBits] + HighBits'(base_carry);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumContexts; k++) begin
      if (write_ctx_q[k]) begin
        acc_low_q[k] <= low_d;
        acc_high_q[k] <= high_d;
        acc_carry_q[k] <= carry_d;
      end
    end
    total_low_q <= low_d;
    total_high_q <= high_d;
    total_carry_q <= carry_d;
  end

  // H9: CARRY INTO THE HIGH HALF
  logic [3:0][3:0][AccWidth-1:0] total_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        total_q[p][c] <= {total_high_q[p][c] + HighBits'(total_carry_q[p][c]),
                          total_low_q[p][c]};
      end
    end
  end

  // H10: MAGNITUDE
  logic [3:0][3:0][MagWidth-1:0] mag_q;
  logic [3:0][3:0] sign6_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic negative;
        negative = total_q[p][c][AccWidth-1];
        mag_q[p][c] <= MagWidth'(negative ? -total_q[p][c] : total_q[p][c]);
        sign6_q[p][c] <= negative;
      end
    end
  end

  // H11: POSITION OF THE RESULT LSB
  // The value is mag * 2^-(48 + log2 N). A normal result keeps eleven bits
  // below the leading one, a denormal result its bits down to 2^-24.
  logic [3:0][3:0][MagWidth-1:0] mag7_q;
  logic [3:0][3:0][MagIdxWidth-1:0] lsb_q;
  logic [3:0][3:0] sign7_q;

  always_ff @(posedge clk_i) begin
    sign7_q <= sign6_q;
    mag7_q <= mag_q;
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic [MagIdxWidth-1:0] lead;
        logic [MagIdxWidth-1:0] denormal_lsb;
        lead = '0;
        for (int i = 0; i < MagWidth; i++) begin
          if (mag_q[p][c][i]) begin
            lead = MagIdxWidth'(i);
          end
        end
        denormal_lsb = MagIdxWidth'(24) + MagIdxWidth'(info_q[9].probe_log);
        lsb_q[p][c] <= (lead >= denormal_lsb + MagIdxWidth'(10)) ? lead - MagIdxWidth'(10) :
            denormal_lsb;
      end
    end
  end

  // H12: SIGNIFICAND, ROUND AND STICKY BITS
  logic [3:0][3:0][HalfMantBits-1:0] mant_q;
  logic [3:0][3:0] round_q;
  logic [3:0][3:0] sticky_q;
  logic [3:0][3:0][4:0] exponent_q;
  logic [3:0][3:0] sign8_q;

  always_ff @(posedge clk_i) begin
    sign8_q <= sign7_q;
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic [MagWidth-1:0] below;
        logic [HalfMantBits:0] kept;  // significand and round bit
        below = (MagWidth'(1) << (lsb_q[p][c] - MagIdxWidth'(1))) - MagWidth'(1);
        kept = (HalfMantBits + 1)'(mag7_q[p][c] >> (lsb_q[p][c] - MagIdxWidth'(1)));
        mant_q[p][c] <= kept[HalfMantBits:1];
        round_q[p][c] <= kept[0];
        sticky_q[p][c] <= (mag7_q[p][c] & below) != '0;
        exponent_q[p][c] <= 5'(lsb_q[p][c] - MagIdxWidth'(24) -
                              MagIdxWidth'(info_q[10].probe_log));
      end
    end
  end

  // H13: ROUNDING TO NEAREST EVEN
  // The rounded significand may carry into the next binade, which the add
  // into the exponent field absorbs. A negative mean that rounds to zero
  // returns +0.
  logic [3:0][3:0][15:0] result_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic [HalfMantBits:0] rounded;
        logic [14:0] magnitude;
        rounded = (HalfMantBits + 1)'(mant_q[p][c]) +
            (HalfMantBits + 1)'(round_q[p][c] && (sticky_q[p][c] || mant_q[p][c][0]));
        magnitude = {exponent_q[p][c], 10'd0} + 15'(rounded);
        unique case (special_q[11][p][c])
          SPECIAL_NAN: result_q[p][c] <= HalfNan;
          SPECIAL_POS_INF: result_q[p][c] <= HalfPosInf;
          SPECIAL_NEG_INF: result_q[p][c] <= HalfNegInf;
          default: result_q[p][c] <= {sign8_q[p][c] && (magnitude != '0), magnitude};
        endcase
      end
    end
  end

  assign color_o = result_q;

endmodule
