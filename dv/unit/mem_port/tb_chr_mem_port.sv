// Unit test of chr_mem_port: regulated read rates, read and write room, dropped reads, and the exempt and halt windows.
module tb_chr_mem_port
  import chr_pkg::*;
;

  localparam int unsigned Client = RdFetch;
  localparam int unsigned RLatency = 8;
  localparam int unsigned BLatency = 8;
  localparam int unsigned WarmCycles = 300;
  localparam int unsigned WindowCycles = 4000;
  localparam int unsigned RateBurst = 256;  // REG_BURST in bytes for the rate phases
  localparam int unsigned NumRates = 3;
  localparam int unsigned RateQuarters[NumRates] = '{2, 3, 4};  // beats per clock times four
  localparam int unsigned RoomClient = RdTileBuf;
  localparam int unsigned RdRequests = 64;
  localparam int unsigned RdBeats = 4;
  localparam int unsigned RoomWait = 4;  // clocks a request with room may wait
  localparam int unsigned WrRequests = 48;
  localparam int unsigned WrBeats = 8;
  localparam int unsigned SlowRate = 16;  // 1/16 byte per clock
  localparam int unsigned SlowBurst = 64;
  localparam longint unsigned WrLimit = 6000;
  localparam longint unsigned HaltLimit = 2000;
  localparam longint unsigned ExemptCycles = 1000;
  localparam longint unsigned AfterCycles = 2000;
  localparam longint unsigned DropLimit = 300;  // clocks for the dropped reads to return
  localparam addr_t Base[2] = '{32'h1000_0000, 32'h2000_0000};

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  int checks = 0;

  always #5 clk_i = !clk_i;
  always @(posedge clk_i) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    $error("%s", text);
  endtask

  // DUT
  ctx_cfg_t [NumContexts-1:0] cfg;
  logic [NumContexts-1:0] ctx_reset = '0;
  logic [NumContexts-1:0] ctx_halt = '0;
  logic [NumContexts-1:0] ctx_exempt = '0;
  logic [NumRdClients-1:0][NumContexts-1:0] rd_drop = '0;
  logic [NumRdClients-1:0] rd_req_valid;
  logic [NumRdClients-1:0] rd_req_ready;
  mem_rd_req_t [NumRdClients-1:0] rd_req;
  logic [NumRdClients-1:0] rd_rsp_valid;
  mem_rd_rsp_t [NumRdClients-1:0] rd_rsp;
  logic [NumWrClients-1:0] wr_req_valid;
  logic [NumWrClients-1:0] wr_req_ready;
  mem_wr_req_t [NumWrClients-1:0] wr_req;
  logic [NumWrClients-1:0] wr_dat_valid;
  logic [NumWrClients-1:0] wr_dat_ready;
  mem_wr_dat_t [NumWrClients-1:0] wr_dat;
  logic [NumWrClients-1:0] wr_rsp_valid;
  mem_wr_rsp_t [NumWrClients-1:0] wr_rsp;
  logic [NumRdClients-1:0][NumContexts-1:0] rd_room;
  logic [NumWrClients-1:0][NumContexts-1:0] wr_room;
  fault_evt_t fault;
  logic [NumContexts-1:0] ctx_busy;

  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [AxiIdWidth-1:0] awid, bid, arid, rid;
  logic [AddrWidth-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [AxiDataWidth-1:0] wdata, rdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic [1:0] bresp, rresp;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst;
  logic [3:0] awcache, arcache;
  /* verilator lint_on UNUSEDSIGNAL */

  chr_mem_port u_dut (
      .clk_i(clk_i), .rst_ni(rst_ni), .cfg_i(cfg), .ctx_reset_i(ctx_reset), .ctx_halt_i(ctx_halt),
      .ctx_exempt_i(ctx_exempt),
      .rd_req_valid_i(rd_req_valid), .rd_req_ready_o(rd_req_ready), .rd_req_i(rd_req),
      .rd_drop_i(rd_drop),
      .rd_rsp_valid_o(rd_rsp_valid), .rd_rsp_ready_i('1), .rd_rsp_o(rd_rsp),
      .wr_req_valid_i(wr_req_valid), .wr_req_ready_o(wr_req_ready), .wr_req_i(wr_req),
      .wr_dat_valid_i(wr_dat_valid), .wr_dat_ready_o(wr_dat_ready), .wr_dat_i(wr_dat),
      .wr_rsp_valid_o(wr_rsp_valid), .wr_rsp_ready_i('1), .wr_rsp_o(wr_rsp),
      .m_axi_awvalid_o(awvalid), .m_axi_awready_i(awready), .m_axi_awid_o(awid),
      .m_axi_awaddr_o(awaddr), .m_axi_awlen_o(awlen), .m_axi_awsize_o(awsize),
      .m_axi_awburst_o(awburst), .m_axi_awcache_o(awcache), .m_axi_awprot_o(awprot),
      .m_axi_wvalid_o(wvalid), .m_axi_wready_i(wready), .m_axi_wdata_o(wdata),
      .m_axi_wstrb_o(wstrb), .m_axi_wlast_o(wlast),
      .m_axi_bvalid_i(bvalid), .m_axi_bready_o(bready), .m_axi_bid_i(bid), .m_axi_bresp_i(bresp),
      .m_axi_arvalid_o(arvalid), .m_axi_arready_i(arready), .m_axi_arid_o(arid),
      .m_axi_araddr_o(araddr), .m_axi_arlen_o(arlen), .m_axi_arsize_o(arsize),
      .m_axi_arburst_o(arburst), .m_axi_arcache_o(arcache), .m_axi_arprot_o(arprot),
      .m_axi_rvalid_i(rvalid), .m_axi_rready_o(rready), .m_axi_rid_i(rid),
      .m_axi_rdata_i(rdata), .m_axi_rresp_i(rresp), .m_axi_rlast_i(rlast),
      .fault_o(fault), .ctx_busy_o(ctx_busy), .rd_room_o(rd_room),
      .wr_room_o(wr_room)
  );

  // MEMORY MODEL
  // AR and AW are always ready. Each read burst returns its beats in order
  // RLatency clocks after its address, and each write gets its response
  // BLatency clocks after its last data beat.
  typedef struct {
    longint unsigned due;
    logic [AxiIdWidth-1:0] id;
    int unsigned beats;
  } pending_t;

  pending_t reads[$];
  pending_t writes[$];
  int unsigned beat_index = 0;

  assign arready = 1'b1;
  assign awready = 1'b1;
  assign wready = 1'b1;
  assign rresp = 2'b00;
  assign bresp = 2'b00;
  assign rdata = '0;

  always_comb begin
    rvalid = (reads.size() != 0) && (reads[0].due <= cycle);
    rid = (reads.size() != 0) ? reads[0].id : '0;
    rlast = (reads.size() != 0) && (beat_index + 1 == reads[0].beats);
    bvalid = (writes.size() != 0) && (writes[0].due <= cycle);
    bid = (writes.size() != 0) ? writes[0].id : '0;
  end

  // Write addresses waiting for data, to check W against AW
  pending_t aw_open[$];
  addr_t aw_addr[$];
  int unsigned w_index = 0;

  // The model works on copies and writes them back with nonblocking
  // assignments, so the DUT samples its outputs as they were before the edge.
  always @(posedge clk_i) begin
    pending_t next_reads[$];
    pending_t next_writes[$];
    pending_t next_open[$];
    addr_t next_addr[$];
    int unsigned next_beat;
    int unsigned next_w;
    next_reads = reads;
    next_writes = writes;
    next_open = aw_open;
    next_addr = aw_addr;
    next_beat = beat_index;
    next_w = w_index;
    if (rst_ni) begin
      if (arvalid && arready) begin
        next_reads.push_back('{due: cycle + RLatency, id: arid, beats: int'(arlen) + 1});
      end
      if (rvalid && rready) begin
        if (rlast) begin
          void'(next_reads.pop_front());
          next_beat = 0;
        end else begin
          next_beat++;
        end
      end
      if (awvalid && awready) begin
        next_open.push_back('{due: 0, id: awid, beats: int'(awlen) + 1});
        next_addr.push_back(awaddr);
      end
      if (wvalid && wready) begin
        checks++;
        if (next_open.size() == 0) begin
          fail("W beat without an open AW");
        end else begin
          addr_t expected;
          expected = next_addr[0] + addr_t'(next_w * AxiBeatBytes);
          if (wdata[31:0] != expected) begin
            fail($sformatf("W beat of ID %0d has data %h, expected %h", next_open[0].id,
                           wdata[31:0], expected));
          end
          if (wlast != (next_w + 1 == next_open[0].beats)) fail("wlast out of place");
          if (wlast) begin
            next_writes.push_back('{due: cycle + BLatency, id: next_open[0].id, beats: 1});
            void'(next_open.pop_front());
            void'(next_addr.pop_front());
            next_w = 0;
          end else begin
            next_w++;
          end
        end
      end
      if (bvalid && bready) void'(next_writes.pop_front());
    end
    reads <= next_reads;
    writes <= next_writes;
    aw_open <= next_open;
    aw_addr <= next_addr;
    beat_index <= next_beat;
    w_index <= next_w;
  end

  // READ CLIENT
  // One-beat reads of context 0 back to back on one client
  logic read_on = 1'b0;
  addr_t read_addr = Base[0];
  longint unsigned ar_bytes[NumContexts];
  longint unsigned aw_bytes[NumContexts];

  // Reads of two contexts on a second client, each presented only while the
  // room of its context is high
  int unsigned rd_sent[2] = '{0, 0};
  int unsigned rd_done[2] = '{0, 0};
  int unsigned rd_want[2] = '{0, 0};
  int rd_pick = -1;
  int unsigned rd_turn = 0;
  int unsigned rd_waited = 0;

  always_comb begin
    rd_req_valid = '0;
    rd_req = '0;
    rd_req_valid[Client] = read_on;
    rd_req[Client].ctx = '0;
    rd_req[Client].addr = read_addr;
    rd_req[Client].len = '0;
    rd_req[Client].tag = '0;
    rd_req[Client].exempt = 1'b0;
    if (rd_pick >= 0) begin
      rd_req_valid[RoomClient] = 1'b1;
      rd_req[RoomClient].ctx = ctx_t'(rd_pick);
      rd_req[RoomClient].addr = Base[rd_pick] + 32'h0200_0000 +
          addr_t'(rd_sent[rd_pick] * RdBeats * AxiBeatBytes);
      rd_req[RoomClient].len = MemLenWidth'(RdBeats - 1);
      rd_req[RoomClient].tag = '0;
      rd_req[RoomClient].exempt = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    int next_pick;
    int unsigned next_sent[2];
    int unsigned next_turn;
    next_pick = rd_pick;
    next_sent = rd_sent;
    next_turn = rd_turn;
    if (rst_ni) begin
      int taken;
      taken = -1;
      if (next_pick >= 0 && rd_req_ready[RoomClient]) begin
        next_sent[next_pick]++;
        taken = next_pick;
        next_pick = -1;
      end
      if (rd_rsp_valid[RoomClient] && rd_rsp[RoomClient].last) rd_done[rd_rsp[RoomClient].ctx]++;
      // The room seen here is from before the edge, so a context whose read
      // is taken now is picked again a clock later
      if (next_pick < 0) begin
        for (int unsigned i = 0; i < 2; i++) begin
          int unsigned c;
          c = (next_turn + i) % 2;
          if (next_pick < 0 && int'(c) != taken && next_sent[c] < rd_want[c] &&
              rd_room[RoomClient][c]) begin
            next_pick = c;
            next_turn = c + 1;
          end
        end
      end
      if (rd_req_valid[RoomClient] && !rd_req_ready[RoomClient]) begin
        if (rd_waited == RoomWait) begin
          fail($sformatf("a read of context %0d with room waited over %0d clocks", rd_pick,
                         RoomWait));
        end
        rd_waited <= rd_waited + 1;
      end else begin
        rd_waited <= 0;
      end
    end
    rd_pick <= next_pick;
    rd_sent <= next_sent;
    rd_turn <= next_turn;
  end

  always @(posedge clk_i) begin
    if (rd_req_valid[Client] && rd_req_ready[Client]) read_addr <= read_addr + AxiBeatBytes;
    if (arvalid && arready) ar_bytes[arid] += (longint'(arlen) + 1) * AxiBeatBytes;
    if (awvalid && awready) aw_bytes[awid] += (longint'(awlen) + 1) * AxiBeatBytes;
  end

  // WRITE CLIENT
  // Requests of two contexts on client 0. A context's request is presented
  // only while its room is high, and its data follows in request order.
  int unsigned wr_sent[2] = '{0, 0};
  int unsigned wr_done[2] = '{0, 0};
  longint unsigned wr_finish[2] = '{0, 0};
  int unsigned wr_want[2] = '{0, 0};
  int wr_pick = -1;
  int unsigned wr_turn = 0;
  addr_t data_queue[$];

  always_comb begin
    wr_req_valid = '0;
    wr_req = '0;
    if (wr_pick >= 0) begin
      wr_req_valid[0] = 1'b1;
      wr_req[0].ctx = ctx_t'(wr_pick);
      wr_req[0].addr = Base[wr_pick] + 32'h0100_0000 + addr_t'(wr_sent[wr_pick] * WrBeats * AxiBeatBytes);
      wr_req[0].len = MemLenWidth'(WrBeats - 1);
      wr_req[0].exempt = 1'b0;
    end
    wr_dat_valid = '0;
    wr_dat = '0;
    if (data_queue.size() != 0) begin
      wr_dat_valid[0] = 1'b1;
      wr_dat[0].data = AxiDataWidth'(data_queue[0]);
      wr_dat[0].strb = '1;
      wr_dat[0].last = (data_queue.size() == 1) || ((data_queue[0] + AxiBeatBytes) % (WrBeats * AxiBeatBytes) == 0);
    end
  end

  // The request is chosen at the clock edge so that valid stays up until it
  // is taken. State the DUT reads is written back with nonblocking
  // assignments.
  always @(posedge clk_i) begin
    int next_pick;
    int unsigned next_sent[2];
    int unsigned next_turn;
    addr_t next_data[$];
    next_pick = wr_pick;
    next_sent = wr_sent;
    next_turn = wr_turn;
    next_data = data_queue;
    if (rst_ni) begin
      if (wr_dat_valid[0] && wr_dat_ready[0]) void'(next_data.pop_front());
      if (next_pick >= 0 && wr_req_ready[0]) begin
        for (int unsigned b = 0; b < WrBeats; b++) begin
          next_data.push_back(wr_req[0].addr + addr_t'(b * AxiBeatBytes));
        end
        next_sent[next_pick]++;
        next_pick = -1;
      end
      if (wr_rsp_valid[0]) begin
        wr_done[wr_rsp[0].ctx]++;
        if (wr_rsp[0].err) fail("write response with an error");
        if (wr_done[wr_rsp[0].ctx] == wr_want[wr_rsp[0].ctx]) wr_finish[wr_rsp[0].ctx] = cycle;
      end
      if (next_pick < 0) begin
        for (int unsigned i = 0; i < 2; i++) begin
          int unsigned c;
          c = (next_turn + i) % 2;
          if (next_pick < 0 && next_sent[c] < wr_want[c] && wr_room[0][c]) begin
            next_pick = c;
            next_turn = c + 1;
          end
        end
      end
    end
    wr_pick <= next_pick;
    wr_sent <= next_sent;
    wr_turn <= next_turn;
    data_queue <= next_data;
  end

  // Room falls only when a request of its context is taken
  logic [NumContexts-1:0] room_q;
  logic [NumContexts-1:0] taken_q;
  logic [NumRdClients-1:0][NumContexts-1:0] rd_room_q;
  logic [NumRdClients-1:0][NumContexts-1:0] rd_taken_q;

  always @(posedge clk_i) begin
    room_q <= wr_room[0];
    rd_room_q <= rd_room;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      taken_q[c] <= wr_req_valid[0] && wr_req_ready[0] && (wr_req[0].ctx == ctx_t'(c));
      for (int unsigned k = 0; k < NumRdClients; k++) begin
        rd_taken_q[k][c] <= rd_req_valid[k] && rd_req_ready[k] && (rd_req[k].ctx == ctx_t'(c));
      end
    end
    if (rst_ni) begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (room_q[c] && !wr_room[0][c] && !taken_q[c]) begin
          fail($sformatf("room of context %0d fell without a request taken", c));
        end
        for (int unsigned k = 0; k < NumRdClients; k++) begin
          if (rd_room_q[k][c] && !rd_room[k][c] && !rd_taken_q[k][c]) begin
            fail($sformatf("read room of context %0d at client %0d fell without a request taken",
                           c, k));
          end
        end
      end
    end
  end

  // STIMULUS
  function automatic ctx_cfg_t open_cfg(input int unsigned rate, input int unsigned burst);
    ctx_cfg_t value;
    value = '0;
    value.win[0].base = '0;
    value.win[0].limit = '1;
    value.win[0].rd = 1'b1;
    value.win[0].wr = 1'b1;
    value.reg_rate = 16'(rate);
    value.reg_burst = 16'(burst);
    return value;
  endfunction

  initial begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      cfg[c] = open_cfg(0, 0);
      ar_bytes[c] = 0;
      aw_bytes[c] = 0;
    end
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (5) @(posedge clk_i);

    // Regulated read rates. The bytes issued over the window must be within
    // REG_BURST and one burst of REG_RATE times the window over 256.
    for (int unsigned phase = 0; phase < NumRates; phase++) begin
      int unsigned rate;
      longint expected;
      longint issued;
      longint slack;
      longint start_bytes;
      rate = RateQuarters[phase] * AxiBeatBytes * 64;
      cfg[0] = open_cfg(rate, RateBurst);
      read_on = 1'b1;
      repeat (WarmCycles) @(posedge clk_i);
      start_bytes = ar_bytes[0];
      repeat (WindowCycles) @(posedge clk_i);
      issued = ar_bytes[0] - start_bytes;
      expected = longint'(rate) * WindowCycles / 256;
      if (RateQuarters[phase] >= 4) expected = longint'(WindowCycles) * AxiBeatBytes;
      slack = RateBurst + AxiBeatBytes;
      checks++;
      $display("REG_RATE 0x%04h (%0d/4 beat per clock): %0d bytes in %0d clocks, %0.3f beats per clock, model %0d",
               rate, RateQuarters[phase], issued, WindowCycles,
               real'(issued) / real'(WindowCycles * AxiBeatBytes), expected);
      if (issued > expected + slack || issued + slack < expected) begin
        fail($sformatf("REG_RATE 0x%04h issued %0d bytes, expected %0d within %0d", rate, issued,
                       expected, slack));
      end
      // Valid falls only after a transfer
      do @(negedge clk_i); while (!rd_req_ready[Client]);
      @(posedge clk_i);
      read_on <= 1'b0;
      repeat (100) @(posedge clk_i);
    end

    // Write room. Context 0 stores at 1/16 byte per clock beside an
    // unregulated context 1 on the same client. Context 1 must finish as if
    // alone while context 0 has issued little.
    cfg[0] = open_cfg(SlowRate, SlowBurst);
    repeat (10) @(posedge clk_i);
    wr_want[0] = WrRequests;
    repeat (50) @(posedge clk_i);
    wr_want[1] = WrRequests;
    begin
      longint unsigned start;
      start = cycle;
      while (wr_done[1] < WrRequests && cycle < start + WrLimit) @(posedge clk_i);
      checks++;
      $display("write room: context 1 done %0d of %0d in %0d clocks, context 0 done %0d, sent %0d",
               wr_done[1], WrRequests, cycle - start, wr_done[0], wr_sent[0]);
      if (wr_done[1] < WrRequests) fail("context 1 writes held behind the regulated context");
      checks++;
      if (wr_sent[0] >= WrRequests) fail("context 0 was never held by its room");
    end

    // Read room. The same on a read client: context 1 must finish while
    // context 0 waits for tokens.
    rd_want[0] = RdRequests;
    repeat (50) @(posedge clk_i);
    rd_want[1] = RdRequests;
    begin
      longint unsigned start;
      start = cycle;
      while (rd_done[1] < RdRequests && cycle < start + WrLimit) @(posedge clk_i);
      checks++;
      $display("read room: context 1 done %0d of %0d in %0d clocks, context 0 done %0d, sent %0d",
               rd_done[1], RdRequests, cycle - start, rd_done[0], rd_sent[0]);
      if (rd_done[1] < RdRequests) fail("context 1 reads held behind the regulated context");
      checks++;
      if (rd_sent[0] >= RdRequests) fail("context 0 was never held by its read room");
    end

    // Dropped reads. Context 0's reads at the second client still wait for
    // tokens. After a drop for that client and context, every read taken up
    // to the drop must return at once, and later reads must wait again.
    begin
      longint unsigned start;
      int unsigned dropped_sent;
      int unsigned done_before;
      @(negedge clk_i);
      rd_drop[RoomClient][0] = 1'b1;
      @(posedge clk_i);
      #1;
      rd_drop[RoomClient][0] = 1'b0;
      start = cycle;
      dropped_sent = rd_sent[0];
      done_before = rd_done[0];
      while (rd_done[0] < dropped_sent && cycle < start + DropLimit) @(posedge clk_i);
      checks++;
      $display("drop: context 0 had %0d of %0d reads done, %0d done %0d clocks after the drop",
               done_before, dropped_sent, rd_done[0], cycle - start);
      if (rd_done[0] < dropped_sent) fail("dropped reads still wait for tokens");
      checks++;
      if (dropped_sent - done_before < 2) fail("too few reads were waiting at the drop");
      repeat (DropLimit) @(posedge clk_i);
      checks++;
      $display("drop: %0d reads taken after the drop, %0d of them done %0d clocks later",
               rd_sent[0] - dropped_sent, rd_done[0] - dropped_sent, DropLimit);
      if (rd_done[0] > dropped_sent + 1) fail("reads taken after a drop went without tokens");
    end

    // Exempt window. Context 0's reads queue behind its regulator first.
    // While ctx_exempt_i is high its queued and new reads and writes must go
    // at the bus rate, and after it falls the debt must hold them.
    read_on = 1'b1;
    repeat (200) @(posedge clk_i);
    ctx_exempt[0] <= 1'b1;
    begin
      longint unsigned start;
      longint start_bytes;
      longint issued;
      start = cycle;
      start_bytes = ar_bytes[0];
      repeat (ExemptCycles) @(posedge clk_i);
      issued = ar_bytes[0] - start_bytes;
      checks++;
      $display("exempt: %0d read bytes in %0d clocks, writes of context 0 done %0d of %0d",
               issued, ExemptCycles, wr_done[0], WrRequests);
      if (issued * 10 < longint'(ExemptCycles) * AxiBeatBytes * 9) begin
        fail("an exempt context's reads still wait for tokens");
      end
      checks++;
      if (wr_done[0] < WrRequests) fail("an exempt context's writes still wait for tokens");
      // Bursts granted before the registered exempt bit fell leave within a
      // few clocks, so counting starts after them.
      ctx_exempt[0] <= 1'b0;
      repeat (10) @(posedge clk_i);
      start_bytes = ar_bytes[0] + aw_bytes[0];
      repeat (AfterCycles) @(posedge clk_i);
      issued = ar_bytes[0] + aw_bytes[0] - start_bytes;
      checks++;
      $display("after the exempt window: %0d bytes in %0d clocks", issued, AfterCycles);
      if (issued != 0) fail("requests went without tokens after the exempt window");
      do @(negedge clk_i); while (!rd_req_ready[Client]);
      @(posedge clk_i);
      read_on <= 1'b0;
      repeat (100) @(posedge clk_i);
    end

    // Halt. Context 0's queued and later requests must go without tokens.
    wr_want[0] = 2 * WrRequests;
    repeat (200) @(posedge clk_i);
    ctx_halt[0] <= 1'b1;
    begin
      longint unsigned start;
      start = cycle;
      while (wr_done[0] < 2 * WrRequests && cycle < start + HaltLimit) @(posedge clk_i);
      checks++;
      $display("halt: context 0 done %0d of %0d in %0d clocks", wr_done[0], 2 * WrRequests,
               cycle - start);
      if (wr_done[0] < 2 * WrRequests) fail("a halted context's writes still wait for tokens");
    end

    $display("tb_chr_mem_port: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "tb_chr_mem_port: FAIL");
    $display("tb_chr_mem_port: PASS");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "timeout");
  end

endmodule
