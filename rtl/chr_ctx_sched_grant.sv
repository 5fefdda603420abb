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
    input  logic     [NumContexts-1:0] raster_mask_i,  // contexts with a tile in RASTER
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

  // Bucket add and compares on the shared prefix adder, because synthesis maps a plain add to
  // a ripple chain. Only the low CompareWidth bits of each sum are used.
  localparam int unsigned CompareWidth = BucketWidth + 2;

  typedef logic [CompareWidth-1:0] compare_t;

  function automatic compare_t compare_add(input compare_t a, input compare_t b,
                                           input logic carry_in);
    return CompareWidth'(chr_prefix_pkg::prefix_add(chr_prefix_pkg::prefix_t'(a),
                                                    chr_prefix_pkg::prefix_t'(b), carry_in));
  endfunction

  logic [NumContexts-1:0][WeightWidth-1:0] weight;

  for (genvar c = 0; c < NumContexts; c++) begin : g_weight
    assign weight[c] = cfg_i[c].weight;
  end

  // PRIORITY BUCKETS
  // The bucket is kept scaled by the sum S of the enabled contexts' weights,
  // so filling by the share w/S per clock adds w, a clock in RASTER subtracts
  // S, and the limit PRIO_BURST is held as PRIO_BURST * S. No divide is
  // needed and the sign, which is all the grant reads, is exact. S and the
  // scaled limit are registered behind the registered configuration.
  logic [SumWidth-1:0] share_sum_d, share_sum_q;
  localparam int unsigned SumSplit = 4;

  logic [NumContexts-1:0][LimitWidth-1:0] limit_d, limit_q;
  logic [NumContexts-1:0][1:0][16+SumSplit-1:0] part_d, part_q;  // burst times parts of S
  bucket_t [NumContexts-1:0] bucket_d, bucket_q;
  logic [NumContexts-1:0] positive_d, positive_q;

  always_comb begin
    share_sum_d = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (cfg_i[c].enable) begin
        share_sum_d = share_sum_d + SumWidth'(weight[c]);
      end
    end
  end

  // The bucket step is split for the clock. Both deltas, the clamp limit
  // and the thresholds at which the sum would pass the limit or the floor
  // are registered together, so the bucket only adds and compares in
  // parallel. This puts one more clock behind a change of the configuration.
  typedef logic signed [BucketWidth:0] wide_t;

  wide_t [NumContexts-1:0][1:0] delta_d, delta_q;  // by charged
  wide_t [NumContexts-1:0][1:0] top_d, top_q;  // the sum passes the limit above these
  wide_t [NumContexts-1:0][1:0] bottom_d, bottom_q;  // the sum passes the floor below these
  logic [NumContexts-1:0][LimitWidth-1:0] clamp_d, clamp_q;

  for (genvar c = 0; c < NumContexts; c++) begin : g_bucket
    logic charged;
    bucket_t [1:0] next;  // by charged

    // The scaled limit is multiplied in two registered parts for the clock.
    assign part_d[c][0] = cfg_i[c].prio_burst * share_sum_q[SumSplit-1:0];
    assign part_d[c][1] = cfg_i[c].prio_burst * share_sum_q[SumWidth-1:SumSplit];
    assign limit_d[c] = LimitWidth'(part_q[c][0]) + (LimitWidth'(part_q[c][1]) << SumSplit);
    assign clamp_d[c] = limit_q[c];
    assign delta_d[c][0] = wide_t'(weight[c]);
    assign delta_d[c][1] = wide_t'(weight[c]) - wide_t'(share_sum_q);

    // Both outcomes are formed before the charge is known, which arrives late.
    for (genvar option = 0; option < 2; option++) begin : g_option
      bucket_t sum;
      logic    above;
      logic    below;

      assign top_d[c][option] = wide_t'(limit_q[c]) - delta_d[c][option];
      assign bottom_d[c][option] = wide_t'(BucketFloor) - delta_d[c][option];

      /* verilator lint_off UNUSEDSIGNAL */  // sign or low bits only
      compare_t total;
      compare_t over;
      compare_t under;
      /* verilator lint_on UNUSEDSIGNAL */

      assign total = compare_add(compare_t'(bucket_q[c]), compare_t'(delta_q[c][option]), 1'b0);
      assign over = compare_add(compare_t'(top_q[c][option]), ~compare_t'(bucket_q[c]), 1'b1);
      assign under = compare_add(compare_t'(bucket_q[c]), ~compare_t'(bottom_q[c][option]), 1'b1);
      assign sum = total[BucketWidth-1:0];
      assign above = over[CompareWidth-1];
      assign below = under[CompareWidth-1];

      always_comb begin
        next[option] = sum;
        if (above) begin
          next[option] = bucket_t'(clamp_q[c]);
        end else if (below) begin
          next[option] = BucketFloor;
        end
      end
    end

    assign charged = raster_mask_i[c];
    assign bucket_d[c] = cfg_i[c].priority_ctx ? next[charged] : '0;
    assign positive_d[c] = cfg_i[c].priority_ctx && (bucket_q[c] > 0);
  end

  // PRIORITY CHOICE
  // The sign of the bucket is registered, so the grant sees it one clock late
  // and the bucket compare stays out of the grant path.
  logic [NumContexts-1:0] urgent;
  logic urgent_any;
  ctx_t urgent_ctx;

  assign urgent = eligible_i & positive_q;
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
  credit_t [NumContexts-1:0] lowered;  // raised less the eligible sum
  logic [NumContexts-1:0][NumContexts-1:0] beats;  // c wins over d
  logic [NumContexts-1:0] best;
  ctx_t best_ctx;

  always_comb begin
    eligible_sum = '0;
    for (int c = 0; c < NumContexts; c++) begin
      raised[c] = credit_q[c] + CreditWidth'(weight[c]);
      if (eligible_i[c]) begin
        eligible_sum = eligible_sum + CreditWidth'(weight[c]);
      end
    end
    for (int c = 0; c < NumContexts; c++) begin
      lowered[c] = raised[c] - eligible_sum;
    end
  end

  // Highest raised credit, lowest context on a tie
  // Every pair is compared at once rather than in a chain.
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      for (int d = 0; d < NumContexts; d++) begin
        if (c < d) begin
          beats[c][d] = raised[c] >= raised[d];
        end else if (c > d) begin
          beats[c][d] = raised[c] > raised[d];
        end else begin
          beats[c][d] = 1'b1;
        end
      end
    end
    best_ctx = '0;
    for (int c = 0; c < NumContexts; c++) begin
      best[c] = eligible_i[c];
      for (int d = 0; d < NumContexts; d++) begin
        if (eligible_i[d] && !beats[c][d]) begin
          best[c] = 1'b0;
        end
      end
      if (best[c]) begin
        best_ctx = ctx_t'(c);
      end
    end
  end

  // REGISTERED DECISION
  // The choice and the credits it leads to are registered, so a grant is
  // taken one clock after it is formed. Credits change only at a take, and
  // no grant is offered in the clock after one, so a registered choice is
  // never formed from stale credits. A choice is also withheld for a clock
  // when the eligible set has changed since it was formed, to keep the
  // round-robin sequence exact.
  credit_t [NumContexts-1:0] after_d, after_q;  // credits once the choice is taken
  logic [NumContexts-1:0] formed_q;  // eligible set the choice was formed from
  logic choice_valid_d, choice_valid_q;
  ctx_t choice_ctx_d, choice_ctx_q;
  logic took_q;

  always_comb begin
    after_d = credit_q;
    if (!urgent_any) begin
      for (int c = 0; c < NumContexts; c++) begin
        if (best[c]) begin
          after_d[c] = lowered[c];
        end else if (eligible_i[c]) begin
          after_d[c] = raised[c];
        end
      end
    end
  end

  assign choice_valid_d = |eligible_i;
  assign choice_ctx_d = urgent_any ? urgent_ctx : best_ctx;
  assign credit_d = take_i ? after_q : credit_q;

  assign grant_valid_o = choice_valid_q && !took_q && (formed_q == eligible_i);
  assign grant_ctx_o   = choice_ctx_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_sum_q <= '0;
      part_q <= '0;
      limit_q <= '0;
      clamp_q <= '0;
      delta_q <= '0;
      top_q <= '0;
      bottom_q <= '0;
      bucket_q <= '0;
      positive_q <= '0;
      credit_q <= '0;
      after_q <= '0;
      formed_q <= '0;
      choice_valid_q <= 1'b0;
      choice_ctx_q <= '0;
      took_q <= 1'b0;
    end else begin
      share_sum_q <= share_sum_d;
      part_q <= part_d;
      limit_q <= limit_d;
      clamp_q <= clamp_d;
      delta_q <= delta_d;
      top_q <= top_d;
      bottom_q <= bottom_d;
      bucket_q <= bucket_d;
      positive_q <= positive_d;
      credit_q <= credit_d;
      after_q <= after_d;
      formed_q <= eligible_i;
      choice_valid_q <= choice_valid_d;
      choice_ctx_q <= choice_ctx_d;
      took_q <= take_i;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(take_needs_grant, take_i |-> grant_valid_o)
  `CHR_ASSERT(take_is_eligible, take_i |-> eligible_i[grant_ctx_o])
  `CHR_ASSERT(one_best, $onehot0(best) && ((best != '0) == (eligible_i != '0)))
  for (genvar c = 0; c < NumContexts; c++) begin : g_check
    `CHR_ASSERT(credit_bounded,
                (int'(credit_q[c]) <= CreditBound) && (int'(credit_q[c]) >= -CreditBound))
    `CHR_ASSERT(bucket_below_limit, ##1 (bucket_q[c] <= bucket_t'($past(clamp_q[c]))))
    `CHR_ASSERT(bucket_idle_without_priority, !cfg_i[c].priority_ctx |-> (bucket_d[c] == '0))
  end
  `CHR_ASSERT_KNOWN(eligible_known, eligible_i)

endmodule
