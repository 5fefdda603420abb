// Memory port write path: client queues and data buffers, AW and W issue, per-context write responses.
module chr_mem_port_wr
  import chr_pkg::*;
  import chr_mem_port_pkg::*;
#(
    parameter int unsigned RouteDepth  = 64,
    parameter int unsigned QueueDepth  = MaxBursts + 4,
    parameter int unsigned ExpectDepth = 4,
    parameter int unsigned DataDepth   = PageBeats,
    parameter int unsigned SendDepth   = 4,
    parameter int unsigned RspDepth    = 2
) (
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ctx_cfg_t      [ NumContexts-1:0] cfg_i,
    input  logic                             active_i,
    input  logic          [NumWrClients-1:0] wr_req_valid_i,
    output logic          [NumWrClients-1:0] wr_req_ready_o,
    input  mem_wr_req_t   [NumWrClients-1:0] wr_req_i,
    input  logic          [NumWrClients-1:0] wr_dat_valid_i,
    output logic          [NumWrClients-1:0] wr_dat_ready_o,
    input  mem_wr_dat_t   [NumWrClients-1:0] wr_dat_i,
    output logic          [NumWrClients-1:0] wr_rsp_valid_o,
    input  logic          [NumWrClients-1:0] wr_rsp_ready_i,
    output mem_wr_rsp_t   [NumWrClients-1:0] wr_rsp_o,
    output logic [NumWrClients-1:0][NumContexts-1:0] wr_room_o,
    input  logic          [ NumContexts-1:0] halt_i,
    input  bucket_state_t [ NumContexts-1:0] bucket_i,
    input  logic          [ NumContexts-1:0] other_want_i,
    output logic          [ NumContexts-1:0] want_o,
    output mem_charge_t   [ NumContexts-1:0] charge_o,
    output logic                             aw_valid_o,
    input  logic                             aw_ready_i,
    output ctx_t                             aw_id_o,
    output addr_t                            aw_addr_o,
    output logic          [             7:0] aw_len_o,
    output logic                             w_valid_o,
    input  logic                             w_ready_i,
    output logic          [AxiDataWidth-1:0] w_data_o,
    output logic          [AxiStrbWidth-1:0] w_strb_o,
    output logic                             w_last_o,
    input  logic                             b_valid_i,
    output logic                             b_ready_o,
    input  ctx_t                             b_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic          [             1:0] b_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output fault_evt_t    [NumWrClients-1:0] win_fault_o,
    output fault_evt_t                       axi_fault_o
);

  `include "chr_assert.svh"

  /* verilator lint_off PINCONNECTEMPTY */  // unused status outputs of the queues are left open

  localparam int unsigned AvailWidth = $clog2(DataDepth + 1);
  localparam int unsigned ReserveWidth = $clog2((1 << MemLenWidth) + DataDepth) + 1;
  localparam int unsigned DropWidth = $clog2(RouteDepth + 1);

  // CLIENT QUEUES
  logic [NumWrClients-1:0] expect_push_ready;
  logic [NumWrClients-1:0] data_room;
  logic [NumWrClients-1:0][NumContexts-1:0] queue_room;
  logic [NumWrClients-1:0][NumContexts-1:0] head_pop;
  mem_burst_t [NumWrClients-1:0][NumContexts-1:0] head;
  logic [NumWrClients-1:0][NumContexts-1:0] buf_pop;
  logic [NumWrClients-1:0][NumContexts-1:0] head_valid;
  logic [NumWrClients-1:0][NumContexts-1:0] head_urgent;
  logic iss_valid_q;
  logic [NumContexts-1:0] iss_ctx_q;
  logic [WrClientWidth-1:0] iss_client_q;
  /* verilator lint_off UNUSEDSIGNAL */  // writes carry no tag, and exempt only matters at issue
  mem_burst_t iss_burst_q;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < NumWrClients; k++) begin : g_client
    chr_mem_port_req #(
        .IsWrite   (1'b1),
        .QueueDepth(QueueDepth)
    ) u_req (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .cfg_i       (cfg_i),
        .active_i    (active_i),
        .allow_i     (expect_push_ready[k] && data_room[k]),
        .req_valid_i (wr_req_valid_i[k]),
        .req_ready_o (wr_req_ready_o[k]),
        .req_ctx_i   (wr_req_i[k].ctx),
        .req_addr_i  (wr_req_i[k].addr),
        .req_len_i   (wr_req_i[k].len),
        .req_tag_i   ('0),
        .req_exempt_i(wr_req_i[k].exempt),
        .drop_i      ('0),
        .head_valid_o(head_valid[k]),
        .head_pop_i  (head_pop[k]),
        .head_o      (head[k]),
        .head_urgent_o(head_urgent[k]),
        .room_o      (queue_room[k]),
        .fault_o     (win_fault_o[k])
    );
  end

  // DATA ROOM
  // A request is accepted only while its context's buffer has room for all
  // of its data besides the data of its bursts not yet issued. Issued data
  // leaves on W without waiting for tokens, so the data that follows never
  // waits for a context that waits for tokens. Issued beats come back from
  // the issue register, a clock after the grant.
  typedef logic signed [ReserveWidth-1:0] reserve_t;

  localparam reserve_t DataCapacity = reserve_t'(DataDepth);
  localparam reserve_t RoomBeats = reserve_t'(PageBeats);

  reserve_t [NumWrClients-1:0][NumContexts-1:0] free_d, free_q;  // beats not promised

  for (genvar k = 0; k < NumWrClients; k++) begin : g_room
    logic [NumContexts-1:0] fits;

    for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
      logic reserve;
      logic issued;
      reserve_t taken;
      reserve_t given;

      assign fits[c] = (free_q[k][c] > reserve_t'(wr_req_i[k].len)) ||
          (free_q[k][c] == DataCapacity);
      assign reserve = wr_req_valid_i[k] && wr_req_ready_o[k] && (wr_req_i[k].ctx == ctx_t'(c));
      assign issued = iss_ctx_q[c] && (iss_client_q == WrClientWidth'(k));
      assign taken = free_q[k][c] + ~reserve_t'(wr_req_i[k].len);
      assign given = free_q[k][c] + reserve_t'(iss_burst_q.len) + reserve_t'(1);

      always_comb begin
        case ({reserve, issued})
          2'b10:   free_d[k][c] = taken;
          2'b01:   free_d[k][c] = given;
          2'b11:   free_d[k][c] = free_q[k][c] + reserve_t'(iss_burst_q.len) -
                                  reserve_t'(wr_req_i[k].len);
          default: free_d[k][c] = free_q[k][c];
        endcase
      end

      assign wr_room_o[k][c] = queue_room[k][c] && (free_q[k][c] >= RoomBeats);

      `CHR_ASSERT(free_bounded, (free_q[k][c] <= DataCapacity) &&
                  (free_q[k][c] >= DataCapacity - reserve_t'(1 << MemLenWidth)))
    end

    always_comb begin
      data_room[k] = 1'b0;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (wr_req_i[k].ctx == ctx_t'(c)) begin
          data_room[k] = fits[c];
        end
      end
    end
  end

  // CLIENT DATA
  // A client's data beats follow its requests in order. Each beat goes into
  // the buffer of its request's context, so that a burst goes to AW only once
  // all of its data is in the port and W never waits for a client.
  logic [NumWrClients-1:0][NumContexts-1:0] buf_push;
  logic [NumWrClients-1:0][NumContexts-1:0] buf_push_ready;
  logic [NumWrClients-1:0][NumContexts-1:0] buf_valid;
  wr_beat_t [NumWrClients-1:0][NumContexts-1:0] buf_head;
  logic [NumWrClients-1:0][NumContexts-1:0][AvailWidth-1:0] avail_d, avail_q;  // beats not yet issued
  logic [NumWrClients-1:0][MemLenWidth-1:0] dcount_d, dcount_q;

  for (genvar k = 0; k < NumWrClients; k++) begin : g_data
    logic expect_valid;
    logic expect_end;
    logic take;
    logic room;
    wr_expect_t expected;

    chr_fifo #(
        .Width($bits(wr_expect_t)),
        .Depth(ExpectDepth)
    ) u_expect_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(wr_req_valid_i[k] && wr_req_ready_o[k]),
        .push_ready_o(expect_push_ready[k]),
        .push_data_i (wr_expect_t'{ctx: wr_req_i[k].ctx, len: wr_req_i[k].len}),
        .pop_valid_o (expect_valid),
        .pop_ready_i (take && expect_end),
        .pop_data_o  (expected),
        .count_o     (),
        .full_o      ()
    );

    always_comb begin
      room = 1'b0;
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if (expected.ctx == ctx_t'(c)) begin
          room = buf_push_ready[k][c];
        end
      end
    end

    assign wr_dat_ready_o[k] = active_i && expect_valid && room;
    assign take = wr_dat_valid_i[k] && wr_dat_ready_o[k];
    assign expect_end = (dcount_q[k] == expected.len);
    assign dcount_d[k] = take ? (expect_end ? '0 : dcount_q[k] + 1'b1) : dcount_q[k];

    for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
      assign buf_push[k][c] = take && (expected.ctx == ctx_t'(c));

      chr_fifo #(
          .Width ($bits(wr_beat_t)),
          .Depth (DataDepth),
          .UseRam(1'b1)
      ) u_data_fifo (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .push_valid_i(buf_push[k][c]),
          .push_ready_o(buf_push_ready[k][c]),
          .push_data_i (wr_beat_t'{data: wr_dat_i[k].data, strb: wr_dat_i[k].strb}),
          .pop_valid_o (buf_valid[k][c]),
          .pop_ready_i (buf_pop[k][c]),
          .pop_data_o  (buf_head[k][c]),
          .count_o     (),
          .full_o      ()
      );
    end

    `CHR_ASSERT(client_last_matches, take |-> (wr_dat_i[k].last == expect_end))
  end

  // ISSUE
  logic issue;
  logic [NumContexts-1:0] issue_ctx;
  logic [WrClientWidth-1:0] issue_client;
  /* verilator lint_off UNUSEDSIGNAL */  // writes carry no tag, and exempt only matters at issue
  mem_burst_t issue_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_push_ready;
  logic send_push_ready;
  logic [NumContexts-1:0] route_push_ready;
  logic [NumWrClients-1:0][NumContexts-1:0] room;

  // Both counts of a buffer, with and without the head's issue, are formed
  // alongside the arbitration, which then only selects.
  always_comb begin
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        logic [AvailWidth-1:0] kept;
        logic [AvailWidth-1:0] issued;
        kept = avail_q[k][c] + AvailWidth'(buf_push[k][c]);
        issued = avail_q[k][c] + ~AvailWidth'(head[k][c].len) + AvailWidth'(buf_push[k][c]);
        room[k][c] = send_push_ready && len_fits(head[k][c].len, (LeftWidth-1)'(avail_q[k][c]));
        avail_d[k][c] = head_pop[k][c] ? issued : kept;
      end
    end
  end

  chr_mem_port_issue #(
      .NumClients(NumWrClients),
      .IsWrite   (1'b1)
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
      .axi_ready_i   (aw_push_ready),
      .bucket_i      (bucket_i),
      .other_want_i  (other_want_i),
      .want_o        (want_o),
      .issue_o       (issue),
      .issue_ctx_o   (issue_ctx),
      .issue_client_o(issue_client),
      .issue_burst_o (issue_burst),
      .charge_o      (charge_o)
  );

  // ISSUE REGISTER, AW QUEUE AND ROUTE QUEUES
  // The send queue is asked for room for the registered burst as well.
  logic [$clog2(SendDepth+1)-1:0] send_count;
  logic [NumContexts-1:0] route_valid;
  logic [NumContexts-1:0] route_pop;
  wr_route_t [NumContexts-1:0] route_head;

  chr_mem_port_addr #(
      .NumClients(NumWrClients),
      .RouteDepth(RouteDepth),
      .RouteWidth($bits(wr_route_t))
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
      .axi_ready_o   (aw_push_ready),
      .route_ready_o (route_push_ready),
      .route_data_i  (wr_route_t'{
          client: iss_client_q,
          last: iss_burst_q.last,
          internal: iss_burst_q.internal,
          addr: iss_burst_q.addr
      }),
      .route_valid_o (route_valid),
      .route_pop_i   (route_pop),
      .route_head_o  (route_head),
      .a_valid_o     (aw_valid_o),
      .a_ready_i     (aw_ready_i),
      .a_id_o        (aw_id_o),
      .a_addr_o      (aw_addr_o),
      .a_len_o       (aw_len_o)
  );

  assign send_push_ready = 32'(send_count) + 32'(iss_valid_q) < SendDepth;

  // WRITE DATA
  // Issued bursts queue here in AW order. The head burst moves its beats from
  // the buffer to W or, for a failed request, drops them.
  logic send_valid;
  logic send_pop;
  wr_send_t send;
  logic [MemLenWidth-1:0] wcount_d, wcount_q;
  logic wout_ready;
  logic send_take;
  logic send_end;
  logic send_beat_valid;
  wr_beat_t send_beat;
  wr_out_t w_head;
  logic [NumContexts-1:0] drop_done;

  chr_fifo #(
      .Width($bits(wr_send_t)),
      .Depth(SendDepth)
  ) u_send_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(iss_valid_q),
      .push_ready_o(),
      .push_data_i (wr_send_t'{
          client: iss_client_q,
          ctx: iss_burst_q.ctx,
          len: iss_burst_q.len,
          drop: iss_burst_q.internal
      }),
      .pop_valid_o (send_valid),
      .pop_ready_i (send_pop),
      .pop_data_o  (send),
      .count_o     (send_count),
      .full_o      ()
  );

  always_comb begin
    send_beat_valid = 1'b0;
    send_beat = '0;
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        if ((send.client == WrClientWidth'(k)) && (send.ctx == ctx_t'(c))) begin
          send_beat_valid = buf_valid[k][c];
          send_beat = buf_head[k][c];
        end
      end
    end
  end

  assign send_take = send_valid && send_beat_valid && (send.drop || wout_ready);
  assign send_end = (wcount_q == send.len);
  assign send_pop = send_take && send_end;
  assign wcount_d = send_take ? (send_end ? '0 : wcount_q + 1'b1) : wcount_q;

  always_comb begin
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      for (int unsigned c = 0; c < NumContexts; c++) begin
        buf_pop[k][c] = send_take && (send.client == WrClientWidth'(k)) &&
            (send.ctx == ctx_t'(c));
      end
    end
    for (int unsigned c = 0; c < NumContexts; c++) begin
      drop_done[c] = send_pop && send.drop && (send.ctx == ctx_t'(c));
    end
  end

  chr_fifo #(
      .Width($bits(wr_out_t)),
      .Depth(2)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(send_take && !send.drop),
      .push_ready_o(wout_ready),
      .push_data_i (wr_out_t'{data: send_beat.data, strb: send_beat.strb, last: send_end}),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_ready_i),
      .pop_data_o  (w_head),
      .count_o     (),
      .full_o      ()
  );

  assign w_data_o = w_head.data;
  assign w_strb_o = w_head.strb;
  assign w_last_o = w_head.last;

  // WRITE RESPONSE INPUT
  logic bresp_push_ready;
  logic bresp_valid;
  logic bresp_pop;
  wr_bresp_t bresp;

  assign b_ready_o = active_i && bresp_push_ready;

  chr_fifo #(
      .Width($bits(wr_bresp_t)),
      .Depth(2)
  ) u_bresp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(b_valid_i && b_ready_o),
      .push_ready_o(bresp_push_ready),
      .push_data_i (wr_bresp_t'{id: b_id_i, err: b_resp_i[1]}),
      .pop_valid_o (bresp_valid),
      .pop_ready_i (bresp_pop),
      .pop_data_o  (bresp),
      .count_o     (),
      .full_o      ()
  );

  // COMPLETION
  // A failed request is answered once its data has been dropped, counted per
  // context in drop_count. B responses and internal answers take turns as on
  // the read side.
  logic [NumWrClients-1:0] rsp_room;
  logic [NumContexts-1:0][DropWidth-1:0] drop_count_d, drop_count_q;
  logic [NumContexts-1:0] err_d, err_q;  // error seen in an earlier burst
  wr_route_t bresp_route;
  logic bresp_client_room;
  logic [NumContexts-1:0] internal_req;
  logic [CtxWidth-1:0] internal_idx;
  logic internal_any;
  logic bresp_can;
  logic bresp_go;
  logic internal_go;
  logic turn_d, turn_q;

  // Client rooms are looked up by compare, so that any client field stays in range.
  function automatic logic client_room(input logic [WrClientWidth-1:0] client,
                                       input logic [NumWrClients-1:0] rooms);
    logic found;
    found = 1'b0;
    for (int unsigned k = 0; k < NumWrClients; k++) begin
      if (client == WrClientWidth'(k)) begin
        found = rooms[k];
      end
    end
    return found;
  endfunction

  assign bresp_route = route_head[bresp.id];
  assign bresp_client_room = client_room(bresp_route.client, rsp_room);
  assign bresp_can = bresp_valid && route_valid[bresp.id] && !bresp_route.internal &&
      (!bresp_route.last || bresp_client_room);

  for (genvar c = 0; c < NumContexts; c++) begin : g_internal_req
    assign internal_req[c] = route_valid[c] && route_head[c].internal &&
        (drop_count_q[c] != '0) && client_room(route_head[c].client, rsp_room);
  end

  assign internal_any = |internal_req;
  assign bresp_go = bresp_can && (!internal_any || !turn_q);
  assign internal_go = internal_any && (!bresp_can || turn_q);
  assign turn_d = (bresp_can && internal_any) ? !turn_q : turn_q;
  assign bresp_pop = bresp_go;

  chr_rr_arb #(
      .N(NumContexts)
  ) u_internal_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (internal_req),
      .accept_i (internal_go),
      .gnt_o    (),
      .gnt_idx_o(internal_idx)
  );

  ctx_t done_ctx;
  /* verilator lint_off UNUSEDSIGNAL */  // each view reads a few fields of the head
  wr_route_t done_route;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rsp_push;
  mem_wr_rsp_t rsp;

  assign done_ctx = bresp_go ? bresp.id : ctx_t'(internal_idx);
  assign done_route = route_head[done_ctx];
  assign rsp_push = internal_go || (bresp_go && bresp_route.last);
  assign rsp.ctx = done_ctx;
  assign rsp.err = internal_go || bresp.err || err_q[done_ctx];

  always_comb begin
    route_pop = '0;
    err_d = err_q;
    if (bresp_go || internal_go) begin
      route_pop[done_ctx] = 1'b1;
      err_d[done_ctx] = !done_route.last && (err_q[done_ctx] || bresp.err);
    end
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_drop_count
    always_comb begin
      drop_count_d[c] = drop_count_q[c];
      if (drop_done[c] && !(internal_go && (done_ctx == ctx_t'(c)))) begin
        drop_count_d[c] = drop_count_q[c] + 1'b1;
      end else if (!drop_done[c] && internal_go && (done_ctx == ctx_t'(c))) begin
        drop_count_d[c] = drop_count_q[c] - 1'b1;
      end
    end
  end

  // CLIENT BUFFERS
  chr_mem_port_rsp #(
      .NumClients(NumWrClients),
      .Width     ($bits(mem_wr_rsp_t)),
      .Depth     (RspDepth),
      .UseRam    (1'b0),
      .Cause     (FAULT_AXI_WRITE)
  ) u_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (rsp_push),
      .push_client_i(done_route.client),
      .push_data_i  (rsp),
      .push_ready_o (rsp_room),
      .rsp_valid_o  (wr_rsp_valid_o),
      .rsp_ready_i  (wr_rsp_ready_i),
      .rsp_o        (wr_rsp_o),
      .fault_valid_i(bresp_go && bresp.err),
      .fault_ctx_i  (bresp.id),
      .fault_addr_i (bresp_route.addr),
      .fault_o      (axi_fault_o)
  );

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
      free_q <= {(NumWrClients * NumContexts){DataCapacity}};
      dcount_q <= '0;
      wcount_q <= '0;
      drop_count_q <= '0;
      err_q <= '0;
      turn_q <= 1'b0;
    end else begin
      avail_q <= avail_d;
      free_q <= free_d;
      dcount_q <= dcount_d;
      wcount_q <= wcount_d;
      drop_count_q <= drop_count_d;
      err_q <= err_d;
      turn_q <= turn_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(bresp_has_route, bresp_valid |-> route_valid[bresp.id])
  for (genvar k = 0; k < NumWrClients; k++) begin : g_avail_check
    for (genvar c = 0; c < NumContexts; c++) begin : g_ctx
      `CHR_ASSERT(avail_bounded, 32'(avail_q[k][c]) <= DataDepth)
    end
  end
  `CHR_ASSERT(one_completion, !(bresp_go && internal_go))
  `CHR_ASSERT(drop_count_bounded, drop_count_q[done_ctx] <= DropWidth'(RouteDepth))
  `CHR_ASSERT_KNOWN(b_ready_known, b_ready_o)
  `CHR_COVER(write_dropped, |drop_done)

endmodule
