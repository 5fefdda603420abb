// Tile grant choice: priority time buckets, then smooth weighted round-robin.
module chr_ctx_sched_grant
  import chr_pkg::*;
(
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // weight, priority and burst fields only
    input  ctx_cfg_t [NumContexts-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [NumContexts-1:0] eligible_i,
    input  logic                       raster_valid_i,  // a tile is in RASTER ...
    input  ctx_t                       raster_ctx_i,    // ... of this context
    output logic                       grant_valid_o,
    output ctx_t                       grant_ctx_o,
    input  logic                       take_i
);

  `include "chr_assert.svh"

  localparam int unsigned WeightWidth = 4;
  localparam int unsigned SumWidth = WeightWidth + $clog2(NumContexts + 1);
  localparam int unsigned CreditWidth = 10;
  localparam int signed CreditBound = NumContexts * NumContexts * 15;
  localparam int unsigned BucketWidth = 32;
  localparam int unsigned LimitWidth = 16 + SumWidth;
  localparam logic signed [BucketWidth-1:0] BucketFloor = -(BucketWidth'(1) << (BucketWidth - 2));

  typedef logic signed [CreditWidth-1:0] credit_t;
  typedef logic signed [BucketWidth-1:0] bucket_t;

  logic [NumContexts-1:0][WeightWidth-1:0] weight;

  for (genvar c = 0; c < NumContexts; c++) begin : g_weight
    assign weight[c] = cfg_i[c].weight;
  end

  // PRIORITY BUCKETS
  // The bucket is kept scaled by the sum S of the enabled contexts' weights,
  // so filling by the share w/S per clock adds w, a clock in RASTER subtracts
  // S, and the limit PRIO_BURST is held as PRIO_BURST * S. No divide is
  // needed and the sign, which is all the grant reads, is exact. S and the
  // scaled limit are registered, so a change of weights or burst takes effect
  // two clocks later.
  logic [SumWidth-1:0] share_sum_d, share_sum_q;
  logic [NumContexts-1:0][LimitWidth-1:0] limit_d, limit_q;
  bucket_t [NumContexts-1:0] bucket_d, bucket_q;
  logic [NumContexts-1:0] bucket_positive;

  always_comb begin
    share_sum_d = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (cfg_i[c].enable) begin
        share_sum_d = share_sum_d + SumWidth'(weight[c]);
      end
    end
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_bucket
    logic charged;
    logic signed [SumWidth+1:0] delta;
    bucket_t sum;

    assign limit_d[c] = cfg_i[c].prio_burst * share_sum_q;
    assign charged = raster_valid_i && (raster_ctx_i == ctx_t'(c));
    assign delta = $signed(
        {2'b00, SumWidth'(weight[c])}
    ) - (charged ? $signed(
        {2'b00, share_sum_q}
    ) : '0);
    assign sum = bucket_q[c] + BucketWidth'(delta);

    always_comb begin
      bucket_d[c] = sum;
      if (!cfg_i[c].priority_ctx) begin
        bucket_d[c] = '0;
      end else if (sum > bucket_t'(limit_q[c])) begin
        bucket_d[c] = bucket_t'(limit_q[c]);
      end else if (sum < BucketFloor) begin
        bucket_d[c] = BucketFloor;
      end
    end

    assign bucket_positive[c] = cfg_i[c].priority_ctx && (bucket_q[c] > 0);
  end

  // PRIORITY CHOICE
  logic [NumContexts-1:0] urgent;
  logic urgent_any;
  ctx_t urgent_ctx;

  assign urgent = eligible_i & bucket_positive;
  assign urgent_any = |urgent;

  always_comb begin
    urgent_ctx = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (urgent[c]) begin
        urgent_ctx = ctx_t'(c);
      end
    end
  end

  // WEIGHTED ROUND-ROBIN
  credit_t [NumContexts-1:0] credit_d, credit_q;
  credit_t [NumContexts-1:0] raised;
  credit_t eligible_sum;
  credit_t best_credit;
  ctx_t best_ctx;
  logic best_found;

  always_comb begin
    eligible_sum = '0;
    for (int c = 0; c < NumContexts; c++) begin
      raised[c] = credit_q[c] + CreditWidth'(weight[c]);
      if (eligible_i[c]) begin
        eligible_sum = eligible_sum + CreditWidth'(weight[c]);
      end
    end
  end

  // highest raised credit, lowest context on a tie
  always_comb begin
    best_found = 1'b0;
    best_ctx = '0;
    best_credit = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (eligible_i[c] && (!best_found || (raised[c] > best_credit))) begin
        best_found = 1'b1;
        best_ctx = ctx_t'(c);
        best_credit = raised[c];
      end
    end
  end

  always_comb begin
    credit_d = credit_q;
    if (take_i && !urgent_any) begin
      for (int c = 0; c < NumContexts; c++) begin
        if (eligible_i[c]) begin
          credit_d[c] = raised[c];
        end
      end
      credit_d[best_ctx] = raised[best_ctx] - eligible_sum;
    end
  end

  assign grant_valid_o = |eligible_i;
  assign grant_ctx_o   = urgent_any ? urgent_ctx : best_ctx;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_sum_q <= '0;
      limit_q <= '0;
      bucket_q <= '0;
      credit_q <= '0;
    end else begin
      share_sum_q <= share_sum_d;
      limit_q <= limit_d;
      bucket_q <= bucket_d;
      credit_q <= credit_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(take_needs_grant, take_i |-> grant_valid_o)
  `CHR_ASSERT(grant_is_eligible, grant_valid_o |-> eligible_i[grant_ctx_o])
  for (genvar c = 0; c < NumContexts; c++) begin : g_check
    `CHR_ASSERT(credit_bounded,
                (int'(credit_q[c]) <= CreditBound) && (int'(credit_q[c]) >= -CreditBound))
    `CHR_ASSERT(bucket_below_limit, ##1 (bucket_q[c] <= bucket_t'($past(limit_q[c]))))
    `CHR_ASSERT(bucket_idle_without_priority, !cfg_i[c].priority_ctx |-> (bucket_d[c] == '0))
  end
  `CHR_ASSERT_KNOWN(eligible_known, eligible_i)

endmodule
