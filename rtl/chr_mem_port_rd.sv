// Memory port read path: client queues, AR issue, per-context routing of read data and client buffers.
module chr_mem_port_rd
  import chr_pkg::*;
  import chr_mem_port_pkg::*;
#(
    parameter int unsigned RouteDepth = 128,
    parameter int unsigned QueueDepth = MaxBursts + 4,
    parameter int unsigned RspDepth   = PageBeats,
    parameter int unsigned LoadDepth  = LoadBeats,   // RdTileBuf
    parameter int unsigned LoadFlight = LoadBursts   // RdTileBuf bursts issued and not delivered
) (
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ctx_cfg_t      [ NumContexts-1:0] cfg_i,
    input  logic                             active_i,
    input  logic          [NumRdClients-1:0] rd_req_valid_i,
    output logic          [NumRdClients-1:0] rd_req_ready_o,
    input  mem_rd_req_t   [NumRdClients-1:0] rd_req_i,
    input  logic [NumRdClients-1:0][NumContexts-1:0] rd_drop_i,
    output logic          [NumRdClients-1:0] rd_rsp_valid_o,
    input  logic          [NumRdClients-1:0] rd_rsp_ready_i,
    output mem_rd_rsp_t   [NumRdClients-1:0] rd_rsp_o,
    output logic [NumRdClients-1:0][NumContexts-1:0] rd_room_o,
    input  logic          [ NumContexts-1:0] halt_i,
    input  bucket_state_t [ NumContexts-1:0] bucket_i,
    input  logic          [ NumContexts-1:0] other_want_i,
    output logic          [ NumContexts-1:0] want_o,
    output mem_charge_t   [ NumContexts-1:0] charge_o,
    output logic                             ar_valid_o,
    input  logic                             ar_ready_i,
    output ctx_t                             ar_id_o,
    output addr_t                            ar_addr_o,
    output logic          [             7:0] ar_len_o,
    input  logic                             r_valid_i,
    output logic                             r_ready_o,
    input  ctx_t                             r_id_i,
    input  logic          [AxiDataWidth-1:0] r_data_i,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic          [             1:0] r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             r_last_i,
    output fault_evt_t    [NumRdClients-1:0] win_fault_o,
    output fault_evt_t                       axi_fault_o
);

  `include "chr_assert.svh"

  /* verilator lint_off PINCONNECTEMPTY */  // unused status outputs of the queues are left open

  localparam int unsigned MaxDepth = (LoadDepth > RspDepth) ? LoadDepth : RspDepth;
  localparam int unsigned CreditWidth = $clog2(MaxDepth + 1);
  localparam int unsigned FlightWidth = $clog2(LoadFlight + 1);

  function automatic int unsigned client_depth(input int unsigned client);
    return (client == RdTileBuf) ? LoadDepth : RspDepth;
  endfunction

  // CLIENT QUEUES
  logic [NumRdClients-1:0][NumContexts-1:0] head_valid;
  logic [NumRdClients-1:0][NumContexts-1:0] head_pop;
  mem_burst_t [NumRdClients-1:0][NumContexts-1:0] head;
  logic [NumRdClients-1:0][NumContexts-1:0] head_urgent;

  for (genvar k = 0; k < NumRdClients; k++) begin : g_client
    chr_mem_port_req #(
        .IsWrite   (1'b0),
        .QueueDepth(QueueDepth)
    ) u_req (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_i       (cfg_i),
        .active_i    (active_i),
        .allow_i     (1'b1),
        .req_valid_i (rd_req_valid_i[k]),
        .req_ready_o (rd_req_ready_o[k]),
        .req_ctx_i   (rd_req_i[k].ctx),
        .req_addr_i  (rd_req_i[k].addr),
        .req_len_i   (rd_req_i[k].len),
        .req_tag_i   (rd_req_i[k].tag),
        .req_exempt_i(rd_req_i[k].exempt),
        .drop_i      (rd_drop_i[k]),
        .head_valid_o(head_valid[k]),
        .head_pop_i  (head_pop[k]),
        .head_o      (head[k]),
        .head_urgent_o(head_urgent[k]),
        .room_o      (rd_room_o[k]),
        .fault_o     (win_fault_o[k])
    );
  end

  // RESPONSE ROOM
  // Each client has credits for the free beats of its buffer. A burst takes
  // its beats at issue, so every beat that returns has room and R never waits
  // for a client. The tile buffer's buffer covers the read latency at one beat
  // per clock, so that a restore is not held to a 4 KiB round trip, and its
  // bursts in flight are counted from issue until their last beat is in the
  // buffer.
  logic [NumRdClients-1:0][CreditWidth-1:0] credit_d, credit_q;
  logic [NumRdClients-1:0][NumContexts-1:0] room;
  logic issue;
  logic [NumContexts-1:0] issue_ctx;
  logic [RdClientWidth-1:0] issue_client;
  /* verilator lint_off UNUSEDSIGNAL */  // exempt only matters at issue
  mem_burst_t issue_burst;
  /* verilator lint_on UNUSEDSIGNAL */

  // A burst of len + 1 beats fits when len is below the credits. Beats
  // freed by the client come back a clock late, and the count after each
  // head's issue is formed from flops alongside the arbitration. The grant
  // then selects it with an AND-OR, which must not become a shared adder
  // behind the grant.
  logic [NumRdClients-1:0] freed_q;
  logic [NumRdClients-1:0][CreditWidth-1:0] credit_base;
  logic [NumRdClients-1:0][NumContexts-1:0][CreditWidth-1:0] credit_left;
  logic [NumRdClients-1:0] credit_plenty;  // room for the longest burst
  logic [FlightWidth-1:0] flight_d, flight_q;  // load bursts in flight
  logic flight_room;
  logic flight_issue;
  logic flight_end;

  assign flight_room = (flight_q < FlightWidth'(LoadFlight));

  for (genvar k = 0; k < NumRdClients; k++) begin : g_credit
    assign credit_base[k]   = credit_q[k] + CreditWidth'(freed_q[k]);
    assign credit_plenty[k] = (32'(credit_q[k]) >= (1 << MemLenWidth));

    for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
      assign room[k][c] = (credit_plenty[k] ||
          len_fits(head[k][c].len, (LeftWidth-1)'(credit_q[k]))) &&
          ((k != RdTileBuf) || flight_room);
      assign credit_left[k][c] = credit_base[k] + ~CreditWidth'(head[k][c].len);
    end

    always_comb begin
      logic [CreditWidth-1:0] taken;
      taken = '0;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        taken = taken | ({CreditWidth{head_pop[k][c]}} & credit_left[k][c]);
      end
      credit_d[k] = (|head_pop[k]) ? taken : credit_base[k];
    end
  end

  // ISSUE
  logic ar_push_ready;
  logic [NumContexts-1:0] route_push_ready;

  chr_mem_port_issue #(
      .NumClients(NumRdClients),
      .IsWrite   (1'b0)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .head_valid_i  (head_valid),
      .head_i        (head),
      .head_urgent_i (head_urgent),
      .halt_i        (halt_i),
      .head_pop_o    (head_pop),
      .room_i        (room),
      .route_ready_i (route_push_ready),
      .axi_ready_i   (ar_push_ready),
      .bucket_i      (bucket_i),
      .other_want_i  (other_want_i),
      .want_o        (want_o),
      .issue_o       (issue),
      .issue_ctx_o   (issue_ctx),
      .issue_client_o(issue_client),
      .issue_burst_o (issue_burst),
      .charge_o      (charge_o)
  );

  // ISSUE REGISTER, AR QUEUE AND ROUTE QUEUES
  logic iss_valid_q;
  logic [NumContexts-1:0] iss_ctx_q;
  logic [RdClientWidth-1:0] iss_client_q;
  /* verilator lint_off UNUSEDSIGNAL */  // exempt only matters at issue
  mem_burst_t iss_burst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  rd_route_t route_push_data;
  logic [NumContexts-1:0] route_valid;
  logic [NumContexts-1:0] route_pop;
  rd_route_t [NumContexts-1:0] route_head;

  assign route_push_data = '{
          client: iss_client_q,
          tag: iss_burst_q.tag,
          len: iss_burst_q.len,
          last: iss_burst_q.last,
          internal: iss_burst_q.internal,
          addr: iss_burst_q.addr
      };

  chr_mem_port_addr #(
      .NumClients(NumRdClients),
      .RouteDepth(RouteDepth),
      .RouteWidth($bits(rd_route_t))
  ) u_addr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue),
      .issue_ctx_i   (issue_ctx),
      .issue_client_i(issue_client),
      .issue_burst_i (issue_burst),
      .iss_valid_o   (iss_valid_q),
      .iss_ctx_o     (iss_ctx_q),
      .iss_client_o  (iss_client_q),
      .iss_burst_o   (iss_burst_q),
      .axi_ready_o   (ar_push_ready),
      .route_ready_o (route_push_ready),
      .route_data_i  (route_push_data),
      .route_valid_o (route_valid),
      .route_pop_i   (route_pop),
      .route_head_o  (route_head),
      .a_valid_o     (ar_valid_o),
      .a_ready_i     (ar_ready_i),
      .a_id_o        (ar_id_o),
      .a_addr_o      (ar_addr_o),
      .a_len_o       (ar_len_o)
  );

  // READ DATA INPUT
  logic beat_push_ready;
  logic beat_valid;
  logic beat_pop;
  rd_beat_t beat;

  // The ID is decoded on its way in, so that the pop of a route queue needs
  // no mux on it.
  logic [NumContexts-1:0] r_hit;

  assign r_ready_o = active_i && beat_push_ready;

  for (genvar c = 0; c < NumContexts; c++) begin : g_hit
    assign r_hit[c] = (r_id_i == ctx_t'(c));
  end

  chr_fifo #(
      .Width($bits(rd_beat_t)),
      .Depth(2)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_valid_i && r_ready_o),
      .push_ready_o(beat_push_ready),
      .push_data_i (rd_beat_t'{
          id: r_id_i,
          hit: r_hit,
          data: r_data_i,
          err: r_resp_i[1],
          last: r_last_i
      }),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat),
      .count_o     (),
      .full_o      ()
  );

  // DELIVERY
  // One beat per clock goes to a client buffer: the head AXI beat, or a beat of
  // an internal answer. A route head that is internal must be answered before
  // later AXI beats of its context, and the two sources take turns when both
  // can go.
  /* verilator lint_off UNUSEDSIGNAL */  // each view reads a few fields of the head
  rd_route_t beat_route;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_can;
  logic [NumContexts-1:0] internal_req;
  logic [NumContexts-1:0] internal_gnt;
  logic [NumContexts-1:0] beat_open;  // route head takes AXI beats
  logic [NumContexts-1:0] entry_end;  // internal answer at its last beat
  logic [CtxWidth-1:0] internal_idx;
  logic internal_any;
  logic beat_go;
  logic internal_go;
  logic turn_d, turn_q;  // internal answers win the next contention
  logic [NumContexts-1:0][MemLenWidth-1:0] count_d, count_q;  // beats of the head entry
  logic [NumContexts-1:0] req_err_d, req_err_q;
  logic [NumContexts-1:0] burst_err_d, burst_err_q;

  assign beat_route = route_head[beat.id];
  assign beat_can = beat_valid && |(beat.hit & beat_open);

  for (genvar c = 0; c < NumContexts; c++) begin : g_internal_req
    assign internal_req[c] = route_valid[c] && route_head[c].internal;
    assign beat_open[c] = route_valid[c] && !route_head[c].internal;
    assign entry_end[c] = (count_q[c] == route_head[c].len);
  end

  assign internal_any = |internal_req;
  assign beat_go = beat_can && (!internal_any || !turn_q);
  assign internal_go = internal_any && (!beat_can || turn_q);
  assign turn_d = (beat_can && internal_any) ? !turn_q : turn_q;
  assign beat_pop = beat_go;

  chr_rr_arb #(
      .N(NumContexts)
  ) u_internal_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (internal_req),
      .accept_i (internal_go),
      .gnt_o    (internal_gnt),
      .gnt_idx_o(internal_idx)
  );

  logic deliver;
  ctx_t deliver_ctx;
  /* verilator lint_off UNUSEDSIGNAL */  // each view reads a few fields of the head
  rd_route_t deliver_route;
  /* verilator lint_on UNUSEDSIGNAL */
  logic deliver_entry_end;
  mem_rd_rsp_t deliver_rsp;

  assign deliver = beat_go || internal_go;
  assign deliver_ctx = beat_go ? beat.id : ctx_t'(internal_idx);
  assign deliver_route = route_head[deliver_ctx];
  assign deliver_entry_end = beat_go ? beat.last : (count_q[deliver_ctx] == deliver_route.len);

  always_comb begin
    deliver_rsp.ctx  = deliver_ctx;
    deliver_rsp.tag  = deliver_route.tag;
    deliver_rsp.last = deliver_entry_end && deliver_route.last;
    if (beat_go) begin
      deliver_rsp.err  = beat.err || req_err_q[deliver_ctx];
      deliver_rsp.data = deliver_rsp.err ? '0 : beat.data;
    end else begin
      deliver_rsp.err  = 1'b1;
      deliver_rsp.data = '0;
    end
  end

  // Pops and beat counts are formed per context from the one-hot ID and
  // grant, away from the delivered beat's mux.
  always_comb begin
    for (int unsigned c = 0; c < NumContexts; c++) begin
      logic by_beat;
      logic by_internal;
      by_beat = beat_go && beat.hit[c];
      by_internal = internal_go && internal_gnt[c];
      route_pop[c] = (by_beat && beat.last) || (by_internal && entry_end[c]);
      count_d[c] = count_q[c];
      if (by_beat || by_internal) begin
        count_d[c] = route_pop[c] ? '0 : count_q[c] + 1'b1;
      end
    end
  end

  always_comb begin
    req_err_d = req_err_q;
    burst_err_d = burst_err_q;
    if (deliver) begin
      req_err_d[deliver_ctx] = !deliver_rsp.last && deliver_rsp.err;
    end
    if (beat_go) begin
      burst_err_d[beat.id] = !beat.last && (burst_err_q[beat.id] || beat.err);
    end
  end

  // CLIENT BUFFERS
  // Delivered beats are registered on their way to the buffers. Their room
  // was reserved at issue, so the extra clock costs no throughput.
  logic [NumRdClients-1:0] rsp_room;
  logic push_valid_q;
  logic [RdClientWidth-1:0] push_client_q;
  mem_rd_rsp_t push_rsp_q;
  logic push_end_q;  // last beat of its burst

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= deliver;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (deliver) begin
      push_client_q <= deliver_route.client;
      push_end_q <= deliver_entry_end;
      push_rsp_q <= deliver_rsp;
    end
  end

  // Load bursts in flight
  assign flight_issue = |head_pop[RdTileBuf];
  assign flight_end = push_valid_q && push_end_q && (push_client_q == RdClientWidth'(RdTileBuf));

  always_comb begin
    flight_d = flight_q;
    if (flight_issue && !flight_end) begin
      flight_d = flight_q + 1'b1;
    end else if (flight_end && !flight_issue) begin
      flight_d = flight_q - 1'b1;
    end
  end

  chr_mem_port_rsp #(
      .NumClients(NumRdClients),
      .Width     ($bits(mem_rd_rsp_t)),
      .Depth     (RspDepth),
      .DeepClient(RdTileBuf),
      .DeepDepth (LoadDepth),
      .UseRam    (1'b1),
      .Cause     (FAULT_AXI_READ)
  ) u_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid_q),
      .push_client_i(push_client_q),
      .push_data_i  (push_rsp_q),
      .push_ready_o (rsp_room),
      .rsp_valid_o  (rd_rsp_valid_o),
      .rsp_ready_i  (rd_rsp_ready_i),
      .rsp_o        (rd_rsp_o),
      .fault_valid_i(beat_go && beat.err && !burst_err_q[beat.id]),
      .fault_ctx_i  (beat.id),
      .fault_addr_i (beat_route.addr),
      .fault_o      (axi_fault_o)
  );

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumRdClients; k++) begin
        credit_q[k] <= CreditWidth'(client_depth(k));
      end
      freed_q <= '0;
      flight_q <= '0;
      turn_q <= 1'b0;
      count_q <= '0;
      req_err_q <= '0;
      burst_err_q <= '0;
    end else begin
      credit_q <= credit_d;
      freed_q <= rd_rsp_valid_o & rd_rsp_ready_i;
      flight_q <= flight_d;
      turn_q <= turn_d;
      count_q <= count_d;
      req_err_q <= req_err_d;
      burst_err_q <= burst_err_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(beat_has_route, beat_valid |-> route_valid[beat.id])
  `CHR_ASSERT(issue_ctx_matches, iss_valid_q |-> iss_ctx_q[iss_burst_q.ctx] && $onehot(iss_ctx_q))
  `CHR_ASSERT(beat_count_matches, beat_go |-> (beat.last == (count_q[beat.id] == beat_route.len)))
  `CHR_ASSERT(internal_grant_valid, internal_go |-> internal_req[internal_idx])
  `CHR_ASSERT(beat_hit_matches, beat_valid |-> (beat.hit == (NumContexts'(1) << beat.id)))
  `CHR_ASSERT(pop_matches, deliver |-> (route_pop[deliver_ctx] == deliver_entry_end))
  `CHR_ASSERT(one_delivery, !(beat_go && internal_go))
  `CHR_ASSERT(delivery_has_room, push_valid_q |-> rsp_room[push_client_q])
  `CHR_ASSERT(rsp_err_zero_data, deliver && deliver_rsp.err |-> (deliver_rsp.data == '0))
  for (genvar k = 0; k < NumRdClients; k++) begin : g_credit_check
    `CHR_ASSERT(credit_bounded, 32'(credit_q[k]) + 32'(freed_q[k]) <= client_depth(k))
  end
  `CHR_ASSERT(flight_bounded, 32'(flight_q) <= LoadFlight)
  `CHR_ASSERT_KNOWN(r_ready_known, r_ready_o)
  `CHR_COVER(internal_answer, internal_go)
  `CHR_COVER(contention, beat_can && internal_any)
  `CHR_COVER(load_flight_full, !flight_room && head_valid[RdTileBuf] != '0)

endmodule
