// Token-bucket regulators of the memory port, one per context, shared by reads and writes.
module chr_mem_port_bucket
  import chr_pkg::*;
  import chr_mem_port_pkg::*;
(
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // only REG_RATE and REG_BURST are read here
    input  ctx_cfg_t      [NumContexts-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NumContexts-1:0] ctx_reset_i,
    input  mem_charge_t   [NumContexts-1:0] rd_charge_i,
    input  mem_charge_t   [NumContexts-1:0] wr_charge_i,
    output bucket_state_t [NumContexts-1:0] state_o
);

  `include "chr_assert.svh"

  localparam logic signed [BucketWidth-1:0] Floor = -(BucketWidth'(65536) <<< 8);

  typedef logic signed [BucketWidth-1:0] bucket_t;

  // CONFIGURATION
  // REG_RATE and REG_BURST are registered here, so a register write reaches
  // the bucket two clocks after its response is sent.
  logic [NumContexts-1:0] on_q;
  logic [NumContexts-1:0][15:0] rate_q;
  bucket_t [NumContexts-1:0] cap_q;  // REG_BURST in 1/256 byte
  bucket_t [NumContexts-1:0] limit_q;  // a bucket at or above this refills to the cap

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_q <= '0;
      rate_q <= '0;
      cap_q <= '0;
      limit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        on_q[c] <= (cfg_i[c].reg_rate != '0);
        rate_q[c] <= cfg_i[c].reg_rate;
        cap_q[c] <= bucket_t'({cfg_i[c].reg_burst, 8'd0});
        limit_q[c] <= bucket_t'({cfg_i[c].reg_burst, 8'd0}) - bucket_t'(cfg_i[c].reg_rate);
      end
    end
  end

  // CHARGES
  // A burst is charged to the bucket the clock after its issue. When both
  // directions were charged in one clock, which only exempt bursts cause,
  // the context is blocked for that clock.
  logic [NumContexts-1:0] rd_charged_q;
  logic [NumContexts-1:0] wr_charged_q;
  len_t [NumContexts-1:0] rd_len_q;
  len_t [NumContexts-1:0] wr_len_q;
  logic [NumContexts-1:0] turn_wr_d, turn_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_charged_q <= '0;
      wr_charged_q <= '0;
      rd_len_q <= '0;
      wr_len_q <= '0;
      turn_wr_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        rd_charged_q[c] <= rd_charge_i[c].valid && on_q[c];
        wr_charged_q[c] <= wr_charge_i[c].valid && on_q[c];
        rd_len_q[c] <= (rd_charge_i[c].valid && on_q[c]) ? rd_charge_i[c].len : '0;
        wr_len_q[c] <= (wr_charge_i[c].valid && on_q[c]) ? wr_charge_i[c].len : '0;
      end
      turn_wr_q <= turn_wr_d;
    end
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_turn
    logic rd_issued;
    logic wr_issued;

    assign rd_issued = rd_charge_i[c].valid;
    assign wr_issued = wr_charge_i[c].valid;
    assign turn_wr_d[c] = (rd_issued != wr_issued) ? rd_issued : turn_wr_q[c];
  end

  // BUCKETS
  bucket_t [NumContexts-1:0] bucket_d, bucket_q;
  logic [NumContexts-1:0] full_d, full_q;

  // The capped and the open refill are charged in parallel, so one
  // multi-operand add lies between the flops and the floor.
  for (genvar c = 0; c < NumContexts; c++) begin : g_bucket
    bucket_t rd_cost;
    bucket_t wr_cost;
    bucket_t left;
    logic at_cap;
    logic charged;

    assign rd_cost = rd_charged_q[c] ? (bucket_t'(rd_len_q[c]) + 1'b1) <<< CostShift : '0;
    assign wr_cost = wr_charged_q[c] ? (bucket_t'(wr_len_q[c]) + 1'b1) <<< CostShift : '0;
    assign charged = rd_charged_q[c] || wr_charged_q[c];
    assign at_cap = (bucket_q[c] >= limit_q[c]);
    assign left = at_cap ? cap_q[c] - rd_cost - wr_cost :
        bucket_q[c] + bucket_t'(rate_q[c]) - rd_cost - wr_cost;

    always_comb begin
      if (!on_q[c] || ctx_reset_i[c]) begin
        bucket_d[c] = cap_q[c];
        full_d[c] = 1'b1;
      end else begin
        bucket_d[c] = (left < Floor) ? Floor : left;
        full_d[c] = at_cap && !charged;
      end
    end

    assign state_o[c] = '{
            on: on_q[c],
            blocked: rd_charged_q[c] && wr_charged_q[c],
            charged: charged,
            turn_wr: turn_wr_q[c],
            full: full_q[c],
            charged_len: rd_len_q[c] | wr_len_q[c],
            beats: bucket_q[c][BucketWidth-1:CostShift],
            burst_beats: cap_q[c][CostShift+BurstBeatsWidth-1:CostShift]
        };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_q <= '0;
      full_q <= '1;
    end else begin
      bucket_q <= bucket_d;
      full_q <= full_d;
    end
  end

  // ASSERTIONS
  for (genvar c = 0; c < NumContexts; c++) begin : g_check
    // A lowered REG_BURST cuts the bucket one clock after it arrives.
    `CHR_ASSERT(bucket_in_range,
                $stable(cap_q[c]) |-> (bucket_q[c] >= Floor) && (bucket_q[c] <= cap_q[c]))
    `CHR_ASSERT(full_matches, $stable(cap_q[c]) && full_q[c] |-> (bucket_q[c] == cap_q[c]))
  end
  for (genvar c = 0; c < NumContexts; c++) begin : g_known
    `CHR_ASSERT_KNOWN(rd_charge_known, rd_charge_i[c].valid)
    `CHR_ASSERT_KNOWN(wr_charge_known, wr_charge_i[c].valid)
  end

endmodule
