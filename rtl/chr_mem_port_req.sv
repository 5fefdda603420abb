// Request path of one memory-port client: window check, 4 KiB split and per-context burst queues.
module chr_mem_port_req
  import chr_pkg::*;
  import chr_mem_port_pkg::*;
#(
    parameter bit          IsWrite    = 1'b0,
    parameter int unsigned QueueDepth = MaxBursts + 4
) (
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // only the windows are read here
    input  ctx_cfg_t   [NumContexts-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         active_i,
    input  logic                         allow_i,      // room for the request's data
    input  logic                         req_valid_i,
    output logic                         req_ready_o,
    input  ctx_t                         req_ctx_i,
    input  addr_t                        req_addr_i,
    input  logic       [MemLenWidth-1:0] req_len_i,
    input  logic       [MemTagWidth-1:0] req_tag_i,
    input  logic                         req_exempt_i,
    input  logic       [NumContexts-1:0] drop_i,         // requests taken so far go as exempt
    output logic       [NumContexts-1:0] head_valid_o,
    input  logic       [NumContexts-1:0] head_pop_i,
    output mem_burst_t [NumContexts-1:0] head_o,
    output logic       [NumContexts-1:0] head_urgent_o,  // an exempt request waits behind
    output logic       [NumContexts-1:0] room_o,         // a request of the context is taken
    output fault_evt_t                   fault_o
);

  `include "chr_assert.svh"

  localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift;
  localparam int unsigned CountWidth = MemLenWidth + 2;
  localparam logic [CountWidth-1:0] PageCount = CountWidth'(PageBeats);
  localparam int unsigned CreditWidth = $clog2(QueueDepth + 1);
  localparam int unsigned InPageWidth = PageShift - BeatShift;

  if ((QueueDepth < MaxBursts) || (QueueDepth < 2)) begin : g_depth_check
    $error("QueueDepth must hold the bursts of the longest request");
  end

  // ACCEPT STAGE
  logic take;
  logic acc_ready;
  logic acc_valid_d, acc_valid_q;
  ctx_t acc_ctx_q;
  addr_t acc_addr_q;
  logic [MemLenWidth-1:0] acc_len_q;
  logic [MemTagWidth-1:0] acc_tag_q;
  logic acc_exempt_q;
  logic [BeatAddrWidth:0] acc_end_q;  // last beat address with carry
  logic chk_ready;
  logic [NumContexts-1:0] room;
  logic room_sel;

  always_comb begin
    room_sel = 1'b0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (req_ctx_i == ctx_t'(c)) begin
        room_sel = room[c];
      end
    end
  end

  assign req_ready_o = active_i && allow_i && acc_ready && room_sel;
  assign room_o = room;
  assign take = req_valid_i && req_ready_o;

  // The exempt bit counts only for a regulated context. Clients that never
  // drive it can then leave it open without harm while their context is not
  // regulated.
  logic exempt;

  always_comb begin
    exempt = 1'b0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (req_ctx_i == ctx_t'(c)) begin
        exempt = (cfg_i[c].reg_rate != '0) && req_exempt_i;
      end
    end
  end
  assign acc_ready = !acc_valid_q || chk_ready;
  assign acc_valid_d = take ? 1'b1 : (chk_ready ? 1'b0 : acc_valid_q);

  // WINDOW CHECK STAGE
  logic chk_valid_d, chk_valid_q;
  ctx_t chk_ctx_q;
  addr_t chk_addr_q;
  logic [MemLenWidth-1:0] chk_len_q;
  logic [MemTagWidth-1:0] chk_tag_q;
  logic chk_exempt_q;
  logic chk_ok_d, chk_ok_q;
  logic split_ready;
  logic [3:0] in_window;
  addr_t last_byte;
  window_t [3:0] windows;

  assign chk_ready = !chk_valid_q || split_ready;
  assign chk_valid_d = acc_valid_q ? 1'b1 : (split_ready ? 1'b0 : chk_valid_q);
  assign last_byte = {acc_end_q[BeatAddrWidth-1:0], {BeatShift{1'b1}}};

  always_comb begin
    windows = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      if (acc_ctx_q == ctx_t'(c)) begin
        windows = cfg_i[c].win;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < 4; w++) begin
      in_window[w] = !acc_end_q[BeatAddrWidth] && (acc_addr_q >= windows[w].base) &&
          (last_byte <= windows[w].limit) && (IsWrite ? windows[w].wr : windows[w].rd);
    end
  end

  assign chk_ok_d = |in_window;

  // SPLIT STAGE
  // Failed requests are split as well, so that no burst of either kind
  // passes 4 KiB and every one fits a client buffer.
  logic split_valid_d, split_valid_q;
  ctx_t split_ctx_q;
  addr_t split_addr_d, split_addr_q;
  logic [MemLenWidth-1:0] split_left_d, split_left_q;  // beats left minus one
  logic [MemTagWidth-1:0] split_tag_q;
  logic split_internal_q;
  logic split_exempt_q;
  logic [CountWidth-1:0] page_left_d, page_left_q;  // beats to the end of the page
  logic [CountWidth-1:0] chk_page_left;
  logic fits_d, fits_q;  // the rest of the request fits its page
  logic burst_done;
  logic chk_move;
  logic [NumContexts-1:0] queue_ready;
  mem_burst_t burst;

  assign chk_page_left = PageCount - CountWidth'(chk_addr_q[PageShift-1:BeatShift]);

  // Queue room was taken when the request was accepted, so a burst never
  // waits here and one context's queue cannot stall the requests behind it.
  assign burst_done = split_valid_q;
  assign split_ready = !split_valid_q || fits_q;
  assign chk_move = chk_valid_q && split_ready;

  assign burst = '{
          ctx: split_ctx_q,
          addr: split_addr_q,
          len: fits_q ? split_left_q : MemLenWidth'(page_left_q - 1'b1),
          tag: split_tag_q,
          last: fits_q,
          internal: split_internal_q,
          exempt: split_exempt_q
      };

  // The page room and the fit of the next burst are computed a clock ahead,
  // so that the client's ready does not wait for them.
  always_comb begin
    split_valid_d = split_valid_q;
    split_addr_d  = split_addr_q;
    split_left_d  = split_left_q;
    page_left_d   = page_left_q;
    fits_d        = fits_q;
    if (burst_done) begin
      if (fits_q) begin
        split_valid_d = 1'b0;
      end else begin
        split_addr_d = {split_addr_q[AddrWidth-1:PageShift] + 1'b1, {PageShift{1'b0}}};
        split_left_d = MemLenWidth'(CountWidth'(split_left_q) - page_left_q);
        page_left_d  = PageCount;
        fits_d       = CountWidth'(split_left_d) < PageCount;
      end
    end
    if (chk_move) begin
      split_valid_d = 1'b1;
      split_addr_d  = chk_addr_q;
      split_left_d  = chk_len_q;
      page_left_d   = chk_page_left;
      fits_d        = CountWidth'(chk_len_q) < chk_page_left;
    end
  end

  // CONTEXT QUEUES
  // A request is taken while its context's queue has room for the bursts of
  // the longest request, and the bursts it will split into are counted off
  // at once. The count is the pages the request touches.
  logic [NumContexts-1:0][CreditWidth-1:0] credit_d, credit_q;
  logic [InPageWidth+MemLenWidth:0] page_end;
  logic [CreditWidth-1:0] req_bursts;

  assign page_end = (InPageWidth + MemLenWidth + 1)'(req_addr_i[PageShift-1:BeatShift]) +
      (InPageWidth + MemLenWidth + 1)'(req_len_i);
  assign req_bursts = CreditWidth'(page_end >> InPageWidth) + 1'b1;

  for (genvar c = 0; c < NumContexts; c++) begin : g_credit
    logic reserve;

    assign reserve = take && (req_ctx_i == ctx_t'(c));
    assign credit_d[c] = credit_q[c] - (reserve ? req_bursts : '0) + CreditWidth'(head_pop_i[c]);
    assign room[c] = (credit_q[c] >= CreditWidth'(MaxBursts));

    `CHR_ASSERT(credit_bounded, 32'(credit_q[c]) <= QueueDepth)
  end

  // The head of each queue is a register of its own, so the arbiters read
  // it without a read mux. A burst that finds the head free and nothing
  // behind it goes straight into the head. The entry at the write pointer is
  // written whenever a burst of the context is offered, and only the
  // pointer waits for the grant that decides between head and entry.
  localparam int unsigned BehindDepth = QueueDepth - 1;
  localparam int unsigned PtrWidth = (BehindDepth > 1) ? $clog2(BehindDepth) : 1;
  localparam int unsigned BehindWidth = $clog2(BehindDepth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(BehindDepth - 1);

  for (genvar c = 0; c < NumContexts; c++) begin : g_queue
    logic push;
    logic head_free;
    logic behind_valid;
    logic behind_push;
    logic behind_pop;
    logic head_valid_d, head_valid_q;
    mem_burst_t head_d, head_q;
    logic [PtrWidth-1:0] write_d, write_q;
    logic [PtrWidth-1:0] read_d, read_q;
    logic [BehindWidth-1:0] count_d, count_q;
    mem_burst_t [BehindDepth-1:0] entry_q;
    mem_burst_t [(1 << PtrWidth)-1:0] entry_read;  // padded to a power of two

    assign push = burst_done && (split_ctx_q == ctx_t'(c));
    assign head_free = !head_valid_q || head_pop_i[c];
    assign behind_valid = (count_q != '0);
    assign behind_pop = head_free && behind_valid;
    assign behind_push = push && !(head_free && !behind_valid);
    assign queue_ready[c] = (32'(count_q) < BehindDepth);
    assign entry_read = $bits(entry_read)'(entry_q);

    assign write_d = behind_push ? ((write_q == LastPtr) ? '0 : write_q + 1'b1) : write_q;
    assign read_d = behind_pop ? ((read_q == LastPtr) ? '0 : read_q + 1'b1) : read_q;

    // The count with and without a pop is formed from flops, and the pop
    // only selects it through an AND-OR, which keeps the add off the grant.
    logic [BehindWidth-1:0] count_popped;
    logic [BehindWidth-1:0] count_kept;
    logic kept_free;

    assign kept_free = !head_valid_q;
    assign count_popped = count_q + BehindWidth'(push && behind_valid) -
        BehindWidth'(behind_valid);
    assign count_kept = count_q + BehindWidth'(push && !(kept_free && !behind_valid)) -
        BehindWidth'(kept_free && behind_valid);
    assign count_d = ({BehindWidth{head_pop_i[c]}} & count_popped) |
        ({BehindWidth{!head_pop_i[c]}} & count_kept);

    always_comb begin
      head_valid_d = head_valid_q && !head_pop_i[c];
      head_d = head_q;
      if (head_free) begin
        head_valid_d = behind_valid || push;
        head_d = behind_valid ? entry_read[read_q] : burst;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        write_q <= '0;
        read_q <= '0;
        count_q <= '0;
      end else begin
        head_valid_q <= head_valid_d;
        write_q <= write_d;
        read_q <= read_d;
        count_q <= count_d;
      end
    end

    // Payload is not reset
    always_ff @(posedge clk_i) begin
      head_q <= head_d;
      if (push && queue_ready[c]) begin
        entry_q[write_q] <= burst;
      end
    end

    assign head_valid_o[c] = head_valid_q;
    assign head_o[c] = head_q;

    `CHR_ASSERT(pop_has_head, head_pop_i[c] |-> head_valid_q)
    `CHR_ASSERT(queue_has_room, behind_push |-> queue_ready[c])
  end

  // DROPPED REQUESTS
  // A drop marks every burst of the context that holds a place in its queue,
  // including those of requests still being checked and split. Bursts leave
  // the queue in order, so a count of those still to leave is enough.
  logic [NumContexts-1:0][CreditWidth-1:0] dropped_d, dropped_q;

  for (genvar c = 0; c < NumContexts; c++) begin : g_dropped
    assign dropped_d[c] = drop_i[c] ? CreditWidth'(QueueDepth) - credit_d[c] :
        dropped_q[c] - CreditWidth'(head_pop_i[c] && (dropped_q[c] != '0));

    `CHR_ASSERT(dropped_in_queue, 32'(dropped_q[c]) + 32'(credit_q[c]) <= QueueDepth)
  end

  // EXEMPT REQUESTS WAITING
  // A head goes as exempt while an exempt request of its context waits at
  // this client or in its path, so that the drain of a preempted context is
  // not held behind its own regulated requests.
  localparam int unsigned UrgentWidth = $clog2(QueueDepth + 4);

  logic [NumContexts-1:0][UrgentWidth-1:0] urgent_d, urgent_q;
  logic [NumContexts-1:0] waiting_d, waiting_q;  // held at the client input

  for (genvar c = 0; c < NumContexts; c++) begin : g_urgent
    logic enter;
    logic leave;

    assign enter = take && exempt && (req_ctx_i == ctx_t'(c));
    assign leave = head_pop_i[c] && head_o[c].exempt && head_o[c].last;
    assign urgent_d[c] = urgent_q[c] + UrgentWidth'(enter) - UrgentWidth'(leave);
    assign waiting_d[c] = req_valid_i && exempt && !take && (req_ctx_i == ctx_t'(c));
    assign head_urgent_o[c] = (urgent_q[c] != '0) || waiting_q[c] || (dropped_q[c] != '0);

    `CHR_ASSERT(urgent_no_wrap, !(leave && !enter && (urgent_q[c] == '0)))
  end

  // WINDOW FAULT
  fault_evt_t fault_d, fault_q;

  always_comb begin
    fault_d = '0;
    if (chk_move && !chk_ok_q) begin
      fault_d.valid = 1'b1;
      fault_d.ctx   = chk_ctx_q;
      fault_d.cause = IsWrite ? FAULT_WIN_WRITE : FAULT_WIN_READ;
      fault_d.addr  = chk_addr_q;
    end
  end

  assign fault_o = fault_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      chk_valid_q <= 1'b0;
      split_valid_q <= 1'b0;
      urgent_q <= '0;
      waiting_q <= '0;
      dropped_q <= '0;
      page_left_q <= '0;
      fits_q <= 1'b0;
      credit_q <= {NumContexts{CreditWidth'(QueueDepth)}};
      fault_q <= '0;
    end else begin
      acc_valid_q <= acc_valid_d;
      chk_valid_q <= chk_valid_d;
      split_valid_q <= split_valid_d;
      urgent_q <= urgent_d;
      waiting_q <= waiting_d;
      dropped_q <= dropped_d;
      page_left_q <= page_left_d;
      fits_q <= fits_d;
      credit_q <= credit_d;
      fault_q <= fault_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (take) begin
      acc_ctx_q <= req_ctx_i;
      acc_addr_q <= req_addr_i;
      acc_len_q <= req_len_i;
      acc_tag_q <= req_tag_i;
      acc_exempt_q <= exempt;
      acc_end_q <= {1'b0, req_addr_i[AddrWidth-1:BeatShift]} + (BeatAddrWidth + 1)'(req_len_i);
    end
    if (chk_ready) begin
      chk_ctx_q <= acc_ctx_q;
      chk_addr_q <= acc_addr_q;
      chk_len_q <= acc_len_q;
      chk_tag_q <= acc_tag_q;
      chk_exempt_q <= acc_exempt_q;
      chk_ok_q <= chk_ok_d;
    end
    if (chk_move) begin
      split_ctx_q <= chk_ctx_q;
      split_tag_q <= chk_tag_q;
      split_internal_q <= !chk_ok_q;
      split_exempt_q <= chk_exempt_q;
    end
    split_addr_q <= split_addr_d;
    split_left_q <= split_left_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(request_aligned, take |-> (req_addr_i[BeatShift-1:0] == '0))
  `CHR_ASSERT(request_in_limit, take |-> (32'(req_len_i) < MaxReqBeats))
  `CHR_ASSERT(request_stable,
              req_valid_i && !req_ready_o |=> req_valid_i && $stable(
                  {req_ctx_i, req_addr_i, req_len_i, req_tag_i, req_exempt_i}
              ))
  `CHR_ASSERT(page_left_matches, split_valid_q |->
              (page_left_q == PageCount - CountWidth'(split_addr_q[PageShift-1:BeatShift])))
  `CHR_ASSERT(fits_matches, split_valid_q |-> (fits_q == (CountWidth'(split_left_q) < page_left_q)))
  `CHR_ASSERT(burst_in_page, burst_done |->
              (CountWidth'(burst.addr[PageShift-1:BeatShift]) + CountWidth'(burst.len)) < PageCount)
  `CHR_ASSERT_KNOWN(request_valid_known, req_valid_i)

endmodule
