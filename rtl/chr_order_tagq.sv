// Queue of scoreboard tags with several pushes and pops per clock.
module chr_order_tagq #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned NumPush   = 2,
    parameter  int unsigned NumPop    = 2,
    parameter  bit          InitFull  = 1'b0,               // holds every tag after reset
    localparam int unsigned TagBits   = $clog2(Depth),
    localparam int unsigned CountBits = $clog2(Depth + 1),
    localparam int unsigned PopBits   = $clog2(NumPop + 1)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [  NumPush-1:0]              push_valid_i,
    input  logic [  NumPush-1:0][TagBits-1:0] push_tag_i,
    output logic [   NumPop-1:0][TagBits-1:0] head_tag_o,
    input  logic [  PopBits-1:0]              pop_num_i,
    output logic [CountBits-1:0]              count_o
);

  `include "chr_assert.svh"

  localparam int unsigned PushBits = $clog2(NumPush + 1);
  localparam int unsigned DeltaBits = ((PushBits > PopBits) ? PushBits : PopBits) + 1;

  logic [Depth-1:0][TagBits-1:0] storage_d;
  logic [Depth-1:0][TagBits-1:0] storage_q;
  logic [TagBits-1:0] wptr_d;
  logic [TagBits-1:0] wptr_q;
  logic [TagBits-1:0] rptr_d;
  logic [TagBits-1:0] rptr_q;
  logic [CountBits-1:0] count_d;
  logic [CountBits-1:0] count_q;
  logic [PushBits-1:0] push_num;
  logic signed [DeltaBits-1:0] count_delta;

  // WRITE SIDE
  // Pushes are packed at the write pointer in port order.
  always_comb begin
    storage_d = storage_q;
    wptr_d = wptr_q;
    push_num = '0;
    for (int unsigned i = 0; i < NumPush; i++) begin
      if (push_valid_i[i]) begin
        storage_d[wptr_d] = push_tag_i[i];
        wptr_d = wptr_d + 1'b1;
        push_num = push_num + 1'b1;
      end
    end
  end

  // READ SIDE
  assign rptr_d = rptr_q + TagBits'(pop_num_i);

  // Head registers take the entries at the next read pointer with this
  // clock's pushes forwarded, so no wide read drives the outputs.
  localparam int unsigned NumNear = 2 * NumPop;

  logic [NumNear-1:0][TagBits-1:0] near;  // entries from the read pointer on, after the pushes
  logic [ NumPop-1:0][TagBits-1:0] head_d;
  logic [ NumPop-1:0][TagBits-1:0] head_q;

  // A push lands on a near entry when the pushes ahead of it fill the gap
  // from the write pointer, which is known from the registers alone.
  always_comb begin
    logic [ TagBits-1:0] gap;
    logic [PushBits-1:0] ahead;
    for (int unsigned m = 0; m < NumNear; m++) begin
      near[m] = storage_q[rptr_q+TagBits'(m)];
      gap = rptr_q + TagBits'(m) - wptr_q;
      ahead = '0;
      for (int unsigned i = 0; i < NumPush; i++) begin
        if (push_valid_i[i] && (32'(gap) == 32'(ahead))) begin
          near[m] = push_tag_i[i];
        end
        ahead = ahead + PushBits'(push_valid_i[i]);
      end
    end
  end

  for (genvar k = 0; k < NumPop; k++) begin : g_head
    // Each pop count selects with a constant index. Counts above NumPop are excluded by
    // assertion and select no pop.
    always_comb begin
      head_d[k] = near[k];
      for (int unsigned n = 1; n <= NumPop; n++) begin
        if (32'(pop_num_i) == n) begin
          head_d[k] = near[n+k];
        end
      end
    end
    assign head_tag_o[k] = head_q[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[k] <= TagBits'(k);
      end else begin
        head_q[k] <= head_d[k];
      end
    end
  end

  assign count_delta = $signed({1'b0, push_num}) - $signed({1'b0, pop_num_i});
  assign count_d = count_q + CountBits'(count_delta);
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= InitFull ? CountBits'(Depth) : '0;
    end else begin
      wptr_q  <= wptr_d;
      rptr_q  <= rptr_d;
      count_q <= count_d;
    end
  end

  if (InitFull) begin : g_init_full
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          storage_q[i] <= TagBits'(i);
        end
      end else begin
        storage_q <= storage_d;
      end
    end
  end else begin : g_init_empty
    // Payload is not reset
    always_ff @(posedge clk_i) begin
      storage_q <= storage_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(tagq_no_underflow, 32'(pop_num_i) <= 32'(count_q))
  `CHR_ASSERT(tagq_no_overflow, 32'(count_q) + 32'(push_num) - 32'(pop_num_i) <= Depth)
  `CHR_ASSERT(tagq_pop_bounded, 32'(pop_num_i) <= NumPop)
  `CHR_ASSERT_KNOWN(tagq_push_known, push_valid_i)
`ifndef SYNTHESIS
  for (genvar k = 0; k < NumPop; k++) begin : g_head_checks
    `CHR_ASSERT(tagq_head_matches,
                (32'(count_q) > k) |-> (head_q[k] == storage_q[rptr_q+TagBits'(k)]))
  end
`endif

  if ((1 << TagBits) != Depth) begin : g_depth_check
    $error("chr_order_tagq: Depth must be a power of two");
  end

endmodule
