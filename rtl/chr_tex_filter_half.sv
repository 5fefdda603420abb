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

  localparam int unsigned Latency = 13;
  localparam int unsigned WeightPieceBits = 7;
  localparam int unsigned WeightPieces = (WeightBits + WeightPieceBits - 1) / WeightPieceBits;
  localparam int unsigned PartBits = HalfMantBits + WeightPieceBits;

  typedef struct packed {
    ctx_t                      ctx;
    logic                      first;
    logic [ProbeLogWidth-1:0] probe_log;
  } info_t;

  // STEP INFO
  info_t info;
  logic [5:1] valid_q;
  info_t [11:1] info_q;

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
    info_q <= {info_q[10:1], info};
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

  // H3: PARTIAL PRODUCTS
  // The weight is multiplied in 7-bit pieces. Each weight bit fans out to four channels,
  // which leaves each product time for a carry chain of about 18 bits only.
  logic [15:0][3:0][WeightPieces-1:0][PartBits-1:0] part_q;
  logic [15:0][3:0] sign2_q;
  logic [15:0][3:0][HalfShiftBits-1:0] shift2_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 16; t++) begin
      for (int c = 0; c < 4; c++) begin
        for (int i = 0; i < WeightPieces; i++) begin
          part_q[t][c][i] <= PartBits'(term1_q[t][c].mant) *
              PartBits'(WeightPieceBits'(weight_q[t] >> (WeightPieceBits * i)));
        end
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
        logic [ProductBits-1:0] product;
        product = '0;
        for (int i = 0; i < WeightPieces; i++) begin
          product = product + (ProductBits'(part_q[t][c][i]) << (WeightPieceBits * i));
        end
        product_q[t][c] <= product;
      end
    end
    sign3_q <= sign2_q;
    shift3_q <= shift2_q;
  end

  // H5: ALIGNED TERMS
  // From here on a sum is kept in three parts, each with the carry into it held apart,
  // so that no carry chain runs across more than one part in a clock. A negative term
  // is kept as its ones' complement, with its +1 as the carry into the lowest part.
  split_sum_t [15:0][3:0] aligned_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < 16; t++) begin
      for (int c = 0; c < 4; c++) begin
        logic [TermBits-1:0] shifted;
        shifted = TermBits'(product_q[t][c]) << shift3_q[t][c];
        aligned_q[t][c].part <= SumWidth'($signed(sign3_q[t][c] ? ~shifted : shifted));
        aligned_q[t][c].carry <= {4'd0, 1'b0, sign3_q[t][c]};
      end
    end
  end

  // H6: PAIR SUMS PER PIXEL
  split_sum_t [3:0][3:0][1:0] pair_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        for (int half = 0; half < 2; half++) begin
          pair_q[p][c][half] <= split_add(aligned_q[4*p+2*half][c], aligned_q[4*p+2*half+1][c]);
        end
      end
    end
  end

  // H7: STEP SUM PER PIXEL
  split_sum_t [3:0][3:0] step_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        step_q[p][c] <= split_add(pair_q[p][c][0], pair_q[p][c][1]);
      end
    end
  end

  // H8: QUAD SUM
  // The context selects are decoded a stage early, so the accumulation loop of one step
  // per clock holds only the select and one part's adder.
  logic [NumContexts-1:0] read_ctx_q;
  logic [NumContexts-1:0] write_ctx_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumContexts; k++) begin
      read_ctx_q[k] <= !info_q[5].first && (info_q[5].ctx == ctx_t'(k));
      write_ctx_q[k] <= valid_q[5] && (info_q[5].ctx == ctx_t'(k));
    end
  end

  split_sum_t [NumContexts-1:0][3:0][3:0] acc_q;
  split_sum_t [3:0][3:0] sum_d;
  split_sum_t [3:0][3:0] sum_q;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        split_sum_t base;
        base = '0;
        for (int k = 0; k < NumContexts; k++) begin
          base = base | (acc_q[k][p][c] & {$bits(split_sum_t){read_ctx_q[k]}});
        end
        sum_d[p][c] = split_add(base, step_q[p][c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < NumContexts; k++) begin
      if (write_ctx_q[k]) begin
        acc_q[k] <= sum_d;
      end
    end
    sum_q <= sum_d;
  end

  // H9: CARRY INTO THE MIDDLE PART
  // The lowest part never has a pending carry after an add.
  logic [3:0][3:0][2*SumPartBits-1:0] low_q;
  logic [3:0][3:0][SumPartBits-1:0] top_q;
  logic [3:0][3:0][2:0] top_carry_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic [SumPartBits:0] middle;
        middle = (SumPartBits + 1)'(sum_q[p][c].part[1]) + (SumPartBits + 1)'(sum_q[p][c].carry[1]);
        low_q[p][c] <= {middle[SumPartBits-1:0], sum_q[p][c].part[0]};
        top_q[p][c] <= sum_q[p][c].part[2];
        top_carry_q[p][c] <= 3'(sum_q[p][c].carry[2]) + 3'(middle[SumPartBits]);
      end
    end
  end

  // H10: CARRY INTO THE TOP PART
  logic [3:0][3:0][AccWidth-1:0] total_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        total_q[p][c] <= AccWidth'({top_q[p][c] + SumPartBits'(top_carry_q[p][c]), low_q[p][c]});
      end
    end
  end

  // H11: MAGNITUDE
  // A negative total is negated part by part. The +1 enters the lowest part, and a part
  // takes a carry only where every part below it is zero.
  logic [3:0][3:0][MagWidth-1:0] mag_q;
  logic [3:0][3:0] sign6_q;

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 4; c++) begin
        logic [SumWidth-1:0] value;
        /* verilator lint_off UNUSEDSIGNAL */  // the top bits of a magnitude are zero
        logic [2:0][SumPartBits-1:0] magnitude;
        /* verilator lint_on UNUSEDSIGNAL */
        logic negative;
        logic below_zero;
        value = SumWidth'($signed(total_q[p][c]));
        negative = total_q[p][c][AccWidth-1];
        below_zero = 1'b1;
        for (int k = 0; k < 3; k++) begin
          logic [SumPartBits-1:0] part;
          part = value[SumPartBits*k+:SumPartBits];
          magnitude[k] = negative ? ~part + SumPartBits'(below_zero) : part;
          below_zero = below_zero && (part == '0);
        end
        mag_q[p][c] <= MagWidth'(magnitude);
        sign6_q[p][c] <= negative;
      end
    end
  end

  // H12: POSITION OF THE RESULT LSB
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
        denormal_lsb = MagIdxWidth'(24) + MagIdxWidth'(info_q[10].probe_log);
        lsb_q[p][c] <= (lead >= denormal_lsb + MagIdxWidth'(10)) ? lead - MagIdxWidth'(10) :
            denormal_lsb;
      end
    end
  end

  // H13: SIGNIFICAND, ROUND AND STICKY BITS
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
                              MagIdxWidth'(info_q[11].probe_log));
      end
    end
  end

  // H14: ROUNDING TO NEAREST EVEN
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
        unique case (special_q[12][p][c])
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
