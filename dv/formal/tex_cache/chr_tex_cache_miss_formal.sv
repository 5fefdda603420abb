// Proof harness for the texture cache miss tracker at two banks of two entries.
module chr_tex_cache_miss_formal
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,

    // Free choices of the environment
    input logic       [1:0]                   alloc_valid_i,
    input ctx_t                               alloc_ctx_i,
    input line_addr_t [1:0]                   alloc_line_i,
    input logic       [1:0][LineIdxWidth-1:0] alloc_slot_i,
    input logic       [NumContexts-1:0]       exempt_i,
    input logic                               req_ready_i,
    input logic                               rsp_valid_i,
    input logic                               rsp_bank_i,
    input logic                               rsp_entry_i,
    input logic                               rsp_last_i,
    input logic                               rsp_err_i,
    input logic       [NumContexts-1:0]       rd_room_i
);

  localparam int unsigned Banks = 2;
  localparam int unsigned Entries = 2;
  localparam int unsigned CountWidth = $clog2(Banks * Entries + 1);

  // RESET
  // The first clock is in reset and every later one is not.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // DUT
  logic [Banks-1:0] bank_free;
  logic [Banks-1:0][0:0] alloc_entry;
  logic [NumContexts-1:0][CountWidth-1:0] ctx_count;
  logic [Banks-1:0][Entries-1:0] entry_busy;
  logic req_valid;
  mem_rd_req_t req;
  logic rsp_ready;
  mem_rd_rsp_t rsp;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumContexts-1:0][Banks-1:0][1:0] bank_count;
  logic fill_we;
  logic fill_bank;
  logic [BeatWidth-1:0] fill_beat;
  logic [LineIdxWidth-1:0] fill_slot;
  logic [AxiDataWidth-1:0] fill_data;
  logic done_valid;
  logic done_bank;
  logic [LineIdxWidth-1:0] done_slot;
  ctx_t done_ctx;
  logic done_err;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rsp = '0;
    rsp.tag = MemTagWidth'({rsp_bank_i, rsp_entry_i});
    rsp.last = rsp_last_i;
    rsp.err = rsp_err_i;
  end

  chr_tex_cache_miss #(
      .Banks         (Banks),
      .EntriesPerBank(Entries)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ctx_i  (alloc_ctx_i),
      .alloc_line_i (alloc_line_i),
      .alloc_slot_i (alloc_slot_i),
      .bank_free_o  (bank_free),
      .alloc_entry_o(alloc_entry),
      .ctx_count_o  (ctx_count),
      .bank_count_o (bank_count),
      .entry_busy_o (entry_busy),
      .exempt_i     (exempt_i),
      .req_valid_o  (req_valid),
      .req_ready_i  (req_ready_i),
      .req_o        (req),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_ready_o  (rsp_ready),
      .rsp_i        (rsp),
      .rd_room_i    (rd_room_i),
      .fill_we_o    (fill_we),
      .fill_bank_o  (fill_bank),
      .fill_beat_o  (fill_beat),
      .fill_slot_o  (fill_slot),
      .fill_data_o  (fill_data),
      .done_valid_o (done_valid),
      .done_bank_o  (done_bank),
      .done_slot_o  (done_slot),
      .done_ctx_o   (done_ctx),
      .done_err_o   (done_err)
  );

  // SHADOW ENTRIES
  // An entry is waiting for its request, or requested and waiting for its
  // last beat, or free.
  logic [Banks-1:0][Entries-1:0] waiting_q;
  logic [Banks-1:0][Entries-1:0] requested_q;
  ctx_t [Banks-1:0][Entries-1:0] ctx_q;
  line_addr_t [Banks-1:0][Entries-1:0] line_q;
  logic [Banks-1:0] alloc;
  logic issue;
  logic issue_bank;
  logic issue_entry;
  logic done;
  logic [Banks-1:0][Entries-1:0] expect_busy_q;

  assign alloc = alloc_valid_i & bank_free;
  assign issue = req_valid && req_ready_i;
  assign issue_bank = req.tag[1];
  assign issue_entry = req.tag[0];
  assign done = rsp_valid_i && rsp_last_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q     <= '0;
      requested_q   <= '0;
      expect_busy_q <= '0;
    end else begin
      expect_busy_q <= (waiting_q | requested_q);
      for (int b = 0; b < Banks; b++) begin
        if (alloc[b]) begin
          waiting_q[b][alloc_entry[b]] <= 1'b1;
          ctx_q[b][alloc_entry[b]] <= alloc_ctx_i;
          line_q[b][alloc_entry[b]] <= alloc_line_i[b];
          expect_busy_q[b][alloc_entry[b]] <= 1'b1;
        end
      end
      if (issue) begin
        waiting_q[issue_bank][issue_entry]   <= 1'b0;
        requested_q[issue_bank][issue_entry] <= 1'b1;
      end
      if (done) begin
        requested_q[rsp_bank_i][rsp_entry_i]   <= 1'b0;
        expect_busy_q[rsp_bank_i][rsp_entry_i] <= 1'b0;
      end
    end
  end

  // The port's room for a context falls only in the clock after it took a
  // read of that context.
  logic [NumContexts-1:0] room_q;
  logic [NumContexts-1:0] taken_q;

  always_ff @(posedge clk_i) begin
    room_q <= rd_room_i;
    for (int c = 0; c < NumContexts; c++) begin
      taken_q[c] <= issue && (req.ctx == ctx_t'(c));
    end
  end

  // ASSUMPTIONS
  // The cache allocates only where an entry is free, and memory answers
  // only requests it has taken, each with exactly one last beat.
  always_comb begin
    if (started_q) begin
      for (int c = 0; c < NumContexts; c++) begin
        if (room_q[c] && !rd_room_i[c]) begin
          assume (taken_q[c]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume ((alloc_valid_i & ~bank_free) == '0);
      if (rsp_valid_i) begin
        assume (requested_q[rsp_bank_i][rsp_entry_i]);
      end
    end else begin
      assume (alloc_valid_i == '0 && !rsp_valid_i);
    end
  end

  // PROPERTIES
  function automatic int unsigned count_of(input ctx_t c);
    int unsigned n;
    n = 0;
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < Entries; e++) begin
        if ((waiting_q[b][e] || requested_q[b][e]) && ctx_q[b][e] == c) n++;
      end
    end
    return n;
  endfunction

  always_comb begin
    if (rst_ni) begin
      // An allocation takes a free entry.
      for (int b = 0; b < Banks; b++) begin
        if (alloc[b]) begin
          assert (!waiting_q[b][alloc_entry[b]] && !requested_q[b][alloc_entry[b]]);
        end
      end

      // Every allocated miss is requested exactly once, for its own line.
      if (issue) begin
        assert (req.tag[MemTagWidth-1:2] == '0);
        assert (waiting_q[issue_bank][issue_entry]);
        assert (req.addr == {line_q[issue_bank][issue_entry], 6'd0});
        assert (req.ctx == ctx_q[issue_bank][issue_entry]);
        assert (req.len == MemLenWidth'(BeatsPerLine - 1));
      end

      // The last beat frees exactly its entry, and only a busy one.
      if (done) begin
        assert (entry_busy[rsp_bank_i][rsp_entry_i]);
      end
      assert (entry_busy == expect_busy_q);
      assert (rsp_ready);

      // A request is offered only while the port has room for its context.
      if (req_valid) begin
        assert (rd_room_i[req.ctx]);
      end

      // A request waiting for ready is for an entry that waits for it.
      if (req_valid) begin
        assert (req.tag[MemTagWidth-1:2] == '0);
        assert (waiting_q[issue_bank][issue_entry]);
        assert (req.addr == {line_q[issue_bank][issue_entry], 6'd0});
        assert (req.ctx == ctx_q[issue_bank][issue_entry]);
        assert (req.len == MemLenWidth'(BeatsPerLine - 1));
      end

      // Internal state that the induction needs
      for (int b = 0; b < Banks; b++) begin
        for (int e = 0; e < Entries; e++) begin
          assert (u_dut.issued_q[b][e] == (requested_q[b][e] ||
                                           (req_valid && req.tag[1:0] == 2'(2 * b + e))));
          if (waiting_q[b][e] || requested_q[b][e]) begin
            assert (u_dut.ctx_q[b][e] == ctx_q[b][e]);
            assert (u_dut.line_q[b][e] == line_q[b][e]);
          end
        end
      end

      // The tracker's entries and counts match the shadow.
      assert ((waiting_q & requested_q) == '0);
      assert (entry_busy == (waiting_q | requested_q));
      for (int c = 0; c < NumContexts; c++) begin
        assert (32'(ctx_count[c]) == count_of(ctx_t'(c)));
      end
    end
  end

endmodule
