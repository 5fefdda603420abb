// Simulation checker bound into every texture cache miss tracker, with the properties of its proof.
module chr_tex_cache_miss_sva
  import chr_pkg::*;
  import chr_tex_pkg::*;
#(
    parameter  int unsigned Banks          = TexBanks,
    parameter  int unsigned EntriesPerBank = MissPerBank,
    localparam int unsigned EntryWidth     = (EntriesPerBank > 1) ? $clog2(EntriesPerBank) : 1,
    localparam int unsigned BankIdxWidth   = (Banks > 1) ? $clog2(Banks) : 1,
    localparam int unsigned CountWidth     = $clog2(Banks * EntriesPerBank + 1)
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic        [      Banks-1:0]                     alloc_valid_i,
    input ctx_t                                              alloc_ctx_i,
    input line_addr_t  [      Banks-1:0]                     alloc_line_i,
    input logic        [      Banks-1:0]                     bank_free_i,
    input logic        [      Banks-1:0][    EntryWidth-1:0] alloc_entry_i,
    input logic        [NumContexts-1:0][    CountWidth-1:0] ctx_count_i,
    input logic        [      Banks-1:0][EntriesPerBank-1:0] entry_busy_i,
    input logic                                              req_valid_i,
    input logic                                              req_ready_i,
    input mem_rd_req_t                                       req_i,
    input logic                                              rsp_valid_i,
    input logic                                              rsp_ready_i,
    input mem_rd_rsp_t                                       rsp_i
);

  `include "chr_assert.svh"

  localparam int unsigned IdWidth = BankIdxWidth + EntryWidth;

  // SHADOW ENTRIES
  // An entry waits for its request to be taken, or waits for its last beat, or is free.
  logic [Banks-1:0][EntriesPerBank-1:0] waiting_q;
  logic [Banks-1:0][EntriesPerBank-1:0] requested_q;
  ctx_t [Banks-1:0][EntriesPerBank-1:0] ctx_q;
  line_addr_t [Banks-1:0][EntriesPerBank-1:0] line_q;
  logic [Banks-1:0] alloc;
  logic issue;
  logic done;
  logic [BankIdxWidth-1:0] req_bank;
  logic [EntryWidth-1:0] req_entry;
  logic [BankIdxWidth-1:0] rsp_bank;
  logic [EntryWidth-1:0] rsp_entry;

  assign alloc = alloc_valid_i & bank_free_i;
  assign issue = req_valid_i && req_ready_i;
  assign done = rsp_valid_i && rsp_i.last;
  assign req_bank = req_i.tag[EntryWidth+:BankIdxWidth];
  assign req_entry = req_i.tag[EntryWidth-1:0];
  assign rsp_bank = rsp_i.tag[EntryWidth+:BankIdxWidth];
  assign rsp_entry = rsp_i.tag[EntryWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= '0;
      requested_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (alloc[b]) begin
          waiting_q[b][alloc_entry_i[b]] <= 1'b1;
        end
      end
      if (issue) begin
        waiting_q[req_bank][req_entry]   <= 1'b0;
        requested_q[req_bank][req_entry] <= 1'b1;
      end
      if (done) begin
        requested_q[rsp_bank][rsp_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Banks; b++) begin
      if (alloc[b]) begin
        ctx_q[b][alloc_entry_i[b]]  <= alloc_ctx_i;
        line_q[b][alloc_entry_i[b]] <= alloc_line_i[b];
      end
    end
  end

  // PROPERTIES
  logic [Banks-1:0] alloc_of_busy;
  logic count_ok;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      alloc_of_busy[b] = alloc[b] &&
          (waiting_q[b][alloc_entry_i[b]] || requested_q[b][alloc_entry_i[b]]);
    end
  end

  always_comb begin
    count_ok = 1'b1;
    for (int c = 0; c < NumContexts; c++) begin
      int unsigned n;
      n = 0;
      for (int b = 0; b < Banks; b++) begin
        for (int e = 0; e < EntriesPerBank; e++) begin
          if ((waiting_q[b][e] || requested_q[b][e]) && (ctx_q[b][e] == ctx_t'(c))) begin
            n++;
          end
        end
      end
      if (32'(ctx_count_i[c]) != n) begin
        count_ok = 1'b0;
      end
    end
  end

  // An allocation takes a free entry.
  `CHR_ASSERT(miss_alloc_takes_free_entry, alloc_of_busy == '0)

  // Every allocated miss is requested exactly once, for its own line.
  `CHR_ASSERT(
      miss_request_of_waiting_entry,
      req_valid_i |-> (req_i.tag[MemTagWidth-1:IdWidth] == '0) && waiting_q[req_bank][req_entry])
  `CHR_ASSERT(
      miss_request_for_own_line,
      req_valid_i |-> (req_i.addr == {line_q[req_bank][req_entry], 6'd0}) && (req_i.ctx == ctx_q[req_bank][req_entry]) && (req_i.len == MemLenWidth'(BeatsPerLine - 1)))

  // The last beat frees exactly its entry, and only a busy one.
  `CHR_ASSERT(miss_response_of_requested, rsp_valid_i |-> requested_q[rsp_bank][rsp_entry])
  `CHR_ASSERT(miss_done_of_busy_entry, done |-> entry_busy_i[rsp_bank][rsp_entry])
  `CHR_ASSERT(miss_busy_matches_shadow, entry_busy_i == (waiting_q | requested_q))
  `CHR_ASSERT(miss_shadow_states_disjoint, (waiting_q & requested_q) == '0)
  `CHR_ASSERT(miss_response_always_ready, rsp_ready_i)

  // The tracker's counts match the shadow.
  `CHR_ASSERT(miss_counts_match_shadow, count_ok)

endmodule

bind chr_tex_cache_miss chr_tex_cache_miss_sva #(
    .Banks         (Banks),
    .EntriesPerBank(EntriesPerBank)
) u_proof_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_valid_i(alloc_valid_i),
    .alloc_ctx_i  (alloc_ctx_i),
    .alloc_line_i (alloc_line_i),
    .bank_free_i  (bank_free_o),
    .alloc_entry_i(alloc_entry_o),
    .ctx_count_i  (ctx_count_o),
    .entry_busy_i (entry_busy_o),
    .req_valid_i  (req_valid_o),
    .req_ready_i  (req_ready_i),
    .req_i        (req_o),
    .rsp_valid_i  (rsp_valid_i),
    .rsp_ready_i  (rsp_ready_o),
    .rsp_i        (rsp_i)
);
