// Pipelined reciprocal by table lookup and linear interpolation.
module chr_recip #(
    parameter  int unsigned InWidth   = 32,
    localparam int unsigned ExpWidth  = $clog2(InWidth),
    localparam int unsigned MantWidth = 24,
    localparam int unsigned Latency   = chr_pkg::RecipLatency
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 valid_i,
    input  logic [  InWidth-1:0] value_i,
    output logic                 valid_o,
    output logic                 zero_o,
    output logic [MantWidth-1:0] mant_o,   // 1/value ~= mant * 2^-(exp + 24)
    output logic [ ExpWidth-1:0] exp_o
);

  `include "chr_assert.svh"

  localparam int unsigned IndexWidth = 10;
  localparam int unsigned FracWidth = 12;
  localparam int unsigned DeltaWidth = 15;
  localparam int unsigned ProductWidth = DeltaWidth + FracWidth;
  localparam int unsigned ExtWidth = InWidth + IndexWidth + FracWidth;

  // STAGE 1: NORMALIZE
  logic [ExpWidth-1:0] lead;
  logic [ InWidth-1:0] normalized;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bits below the leading one are used
  logic [ExtWidth-1:0] extended;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lead = '0;
    for (int unsigned bit_pos = 0; bit_pos < InWidth; bit_pos++) begin
      if (value_i[bit_pos]) begin
        lead = ExpWidth'(bit_pos);
      end
    end
  end

  assign normalized = value_i << (ExpWidth'(InWidth - 1) - lead);
  assign extended   = {normalized, {(IndexWidth + FracWidth) {1'b0}}};

  logic [Latency-1:0] valid_d;
  logic [Latency-1:0] valid_q;
  logic s1_zero_d;
  logic s1_zero_q;
  logic [ExpWidth-1:0] s1_exp_d;
  logic [ExpWidth-1:0] s1_exp_q;
  logic [IndexWidth-1:0] s1_index_d;
  logic [IndexWidth-1:0] s1_index_q;
  logic [FracWidth-1:0] s1_frac_d;
  logic [FracWidth-1:0] s1_frac_q;

  assign s1_zero_d  = (value_i == '0);
  assign s1_exp_d   = lead;
  assign s1_index_d = extended[ExtWidth-2-:IndexWidth];
  assign s1_frac_d  = extended[ExtWidth-2-IndexWidth-:FracWidth];

  // STAGE 2: TABLE
  logic [ MantWidth-1:0] table_base;
  logic [DeltaWidth-1:0] table_delta;

  chr_recip_table u_table (
      .index_i(s1_index_q),
      .base_o (table_base),
      .delta_o(table_delta)
  );

  logic s2_zero_d;

  logic s2_zero_q;
  logic [ExpWidth-1:0] s2_exp_d;
  logic [ExpWidth-1:0] s2_exp_q;
  logic [MantWidth-1:0] s2_base_d;
  logic [MantWidth-1:0] s2_base_q;
  logic [DeltaWidth-1:0] s2_delta_d;
  logic [DeltaWidth-1:0] s2_delta_q;
  logic [FracWidth-1:0] s2_frac_d;
  logic [FracWidth-1:0] s2_frac_q;

  assign s2_zero_d  = s1_zero_q;
  assign s2_exp_d   = s1_exp_q;
  assign s2_base_d  = table_base;
  assign s2_delta_d = table_delta;
  assign s2_frac_d  = s1_frac_q;

  // STAGE 3: SLOPE TIMES FRACTION
  logic s3_zero_d;
  logic s3_zero_q;
  logic [ExpWidth-1:0] s3_exp_d;
  logic [ExpWidth-1:0] s3_exp_q;
  logic [MantWidth-1:0] s3_base_d;
  logic [MantWidth-1:0] s3_base_q;
  logic [ProductWidth-1:0] s3_product_d;
  logic [ProductWidth-1:0] s3_product_q;

  assign s3_zero_d = s2_zero_q;
  assign s3_exp_d = s2_exp_q;
  assign s3_base_d = s2_base_q;
  assign s3_product_d = ProductWidth'(s2_delta_q) * ProductWidth'(s2_frac_q);

  // STAGE 4: INTERPOLATE
  logic s4_zero_d;
  logic s4_zero_q;
  logic [ExpWidth-1:0] s4_exp_d;
  logic [ExpWidth-1:0] s4_exp_q;
  logic [MantWidth-1:0] s4_mant_d;
  logic [MantWidth-1:0] s4_mant_q;

  assign s4_zero_d = s3_zero_q;
  assign s4_exp_d  = s3_zero_q ? '0 : s3_exp_q;
  assign s4_mant_d = s3_zero_q ? '0 : s3_base_q - MantWidth'(s3_product_q >> FracWidth);

  // VALID PIPE
  assign valid_d   = {valid_q[Latency-2:0], valid_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    s1_zero_q    <= s1_zero_d;
    s1_exp_q     <= s1_exp_d;
    s1_index_q   <= s1_index_d;
    s1_frac_q    <= s1_frac_d;
    s2_zero_q    <= s2_zero_d;
    s2_exp_q     <= s2_exp_d;
    s2_base_q    <= s2_base_d;
    s2_delta_q   <= s2_delta_d;
    s2_frac_q    <= s2_frac_d;
    s3_zero_q    <= s3_zero_d;
    s3_exp_q     <= s3_exp_d;
    s3_base_q    <= s3_base_d;
    s3_product_q <= s3_product_d;
    s4_zero_q    <= s4_zero_d;
    s4_exp_q     <= s4_exp_d;
    s4_mant_q    <= s4_mant_d;
  end

  assign valid_o = valid_q[Latency-1];
  assign zero_o  = s4_zero_q;
  assign mant_o  = s4_mant_q;
  assign exp_o   = s4_exp_q;

  // ASSERTIONS
  `CHR_ASSERT(mantissa_normalized, valid_o && !zero_o |-> mant_o[MantWidth-1])
  `CHR_ASSERT(zero_result_clear, valid_o && zero_o |-> (mant_o == '0) && (exp_o == '0))
  `CHR_ASSERT_KNOWN(valid_known, valid_i)
  `CHR_ASSERT(value_known, valid_i |-> !$isunknown(value_i))

endmodule
