// Pipelined base-2 logarithm by table lookup, with eight fraction bits.
module chr_log2 #(
    parameter  int unsigned InWidth   = 32,
    localparam int unsigned ExpWidth  = $clog2(InWidth),
    localparam int unsigned FracWidth = 8,
    localparam int unsigned LogWidth  = ExpWidth + FracWidth + 1,
    localparam int unsigned Latency   = chr_pkg::Log2Latency
) (
    input  logic                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                valid_i,
    input  logic [ InWidth-1:0] value_i,
    output logic                valid_o,
    output logic                zero_o,
    output logic [LogWidth-1:0] log_o     // log2(value) ~= log / 256
);

  `include "chr_assert.svh"

  localparam int unsigned IndexWidth = 8;
  localparam int unsigned ExtWidth = InWidth + IndexWidth;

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
  assign extended   = {normalized, {IndexWidth{1'b0}}};

  logic [Latency-1:0] valid_d;
  logic [Latency-1:0] valid_q;
  logic s1_zero_d;
  logic s1_zero_q;
  logic [ExpWidth-1:0] s1_exp_d;
  logic [ExpWidth-1:0] s1_exp_q;
  logic [IndexWidth-1:0] s1_index_d;
  logic [IndexWidth-1:0] s1_index_q;

  assign s1_zero_d  = (value_i == '0);
  assign s1_exp_d   = lead;
  assign s1_index_d = extended[ExtWidth-2-:IndexWidth];

  // STAGE 2: TABLE
  logic [FracWidth-1:0] table_frac;

  chr_log2_table u_table (
      .index_i(s1_index_q),
      .frac_o (table_frac)
  );

  // The table never exceeds 255, so the integer part needs no carry.
  logic s2_zero_d;
  logic s2_zero_q;
  logic [LogWidth-1:0] s2_log_d;
  logic [LogWidth-1:0] s2_log_q;

  assign s2_zero_d = s1_zero_q;
  assign s2_log_d  = s1_zero_q ? '0 : LogWidth'({s1_exp_q, table_frac});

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
    s1_zero_q  <= s1_zero_d;
    s1_exp_q   <= s1_exp_d;
    s1_index_q <= s1_index_d;
    s2_zero_q  <= s2_zero_d;
    s2_log_q   <= s2_log_d;
  end

  assign valid_o = valid_q[Latency-1];
  assign zero_o  = s2_zero_q;
  assign log_o   = s2_log_q;

  // ASSERTIONS
  `CHR_ASSERT(zero_result_clear, valid_o && zero_o |-> (log_o == '0))
  `CHR_ASSERT(top_bit_clear, valid_o |-> !log_o[LogWidth-1])
  `CHR_ASSERT_KNOWN(valid_known, valid_i)
  `CHR_ASSERT(value_known, valid_i |-> !$isunknown(value_i))

endmodule
