// Memory port write path: AW issue, write data steering, per-context write responses.
module chr_mem_port_wr
  import chr_pkg::*;
#(
    parameter int unsigned RouteDepth = 64,
    parameter int unsigned DataDepth  = 4,
    parameter int unsigned RspDepth   = 2
) (
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ctx_cfg_t    [ NumContexts-1:0] cfg_i,
    input  logic                           active_i,
    input  logic        [NumWrClients-1:0] wr_req_valid_i,
    output logic        [NumWrClients-1:0] wr_req_ready_o,
    input  mem_wr_req_t [NumWrClients-1:0] wr_req_i,
    input  logic        [NumWrClients-1:0] wr_dat_valid_i,
    output logic        [NumWrClients-1:0] wr_dat_ready_o,
    input  mem_wr_dat_t [NumWrClients-1:0] wr_dat_i,
    output logic        [NumWrClients-1:0] wr_rsp_valid_o,
    input  logic        [NumWrClients-1:0] wr_rsp_ready_i,
    output mem_wr_rsp_t [NumWrClients-1:0] wr_rsp_o,
    output logic                           accept_o,
    output ctx_t                           accept_ctx_o,
    output logic                           aw_valid_o,
    input  logic                           aw_ready_i,
    output ctx_t                           aw_id_o,
    output addr_t                          aw_addr_o,
    output logic        [             7:0] aw_len_o,
    output logic                           w_valid_o,
    input  logic                           w_ready_i,
    output logic        [AxiDataWidth-1:0] w_data_o,
    output logic        [AxiStrbWidth-1:0] w_strb_o,
    output logic                           w_last_o,
    input  logic                           b_valid_i,
    output logic                           b_ready_o,
    input  ctx_t                           b_id_i,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic        [             1:0] b_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output fault_evt_t                     win_fault_o,
    output fault_evt_t                     axi_fault_o
);

  `include "chr_assert.svh"

  /* verilator lint_off PINCONNECTEMPTY */  // unused status outputs of the queues are left open

  localparam int unsigned ClientWidth = (NumWrClients > 1) ? $clog2(NumWrClients) : 1;
  localparam int unsigned DropWidth = $clog2(RouteDepth + 1);

  typedef struct packed {
    ctx_t                   id;
    addr_t                  addr;
    logic [MemLenWidth-1:0] len;
  } aw_t;

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    ctx_t                   ctx;
    logic [MemLenWidth-1:0] len;     // beats minus one
    logic                   last;    // last burst of the request
    logic                   drop;    // failed the window check, data is dropped
  } wburst_t;

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic                   last;
    logic                   internal;
    addr_t                  addr;
  } route_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } wbeat_t;

  typedef struct packed {
    ctx_t id;
    logic err;
  } bresp_t;

  // REQUESTS
  logic [NumWrClients-1:0][MemLenWidth-1:0] req_len;
  ctx_t [NumWrClients-1:0] req_ctx;
  addr_t [NumWrClients-1:0] req_addr;

  for (genvar k = 0; k < NumWrClients; k++) begin : g_req
    assign req_ctx[k]  = wr_req_i[k].ctx;
    assign req_addr[k] = wr_req_i[k].addr;
    assign req_len[k]  = wr_req_i[k].len;
  end

  logic burst_valid;
  logic burst_ready;
  logic [ClientWidth-1:0] burst_client;
  ctx_t burst_ctx;
  addr_t burst_addr;
  logic [MemLenWidth-1:0] burst_len;
  logic burst_last;
  logic burst_internal;

  chr_mem_port_req #(
      .NumClients(NumWrClients),
      .IsWrite   (1'b1)
  ) u_req (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .active_i        (active_i),
      .req_valid_i     (wr_req_valid_i),
      .req_ready_o     (wr_req_ready_o),
      .req_ctx_i       (req_ctx),
      .req_addr_i      (req_addr),
      .req_len_i       (req_len),
      .req_tag_i       ('0),
      .accept_o        (accept_o),
      .accept_ctx_o    (accept_ctx_o),
      .burst_valid_o   (burst_valid),
      .burst_ready_i   (burst_ready),
      .burst_client_o  (burst_client),
      .burst_ctx_o     (burst_ctx),
      .burst_tag_o     (),
      .burst_addr_o    (burst_addr),
      .burst_len_o     (burst_len),
      .burst_last_o    (burst_last),
      .burst_internal_o(burst_internal),
      .fault_o         (win_fault_o)
  );

  // AW QUEUE
  logic aw_push_ready;
  logic wburst_push_ready;
  logic [NumContexts-1:0] route_push_ready;
  logic burst_take;
  aw_t aw_head;

  assign burst_ready = route_push_ready[burst_ctx] && wburst_push_ready &&
      (burst_internal || aw_push_ready);
  assign burst_take = burst_valid && burst_ready;

  chr_fifo #(
      .Width($bits(aw_t)),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(burst_take && !burst_internal),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_t'{id: burst_ctx, addr: burst_addr, len: burst_len}),
      .pop_valid_o (aw_valid_o),
      .pop_ready_i (aw_ready_i),
      .pop_data_o  (aw_head),
      .count_o     (),
      .full_o      ()
  );

  assign aw_id_o   = aw_head.id;
  assign aw_addr_o = aw_head.addr;
  assign aw_len_o  = 8'(aw_head.len);

  // WRITE DATA
  // Bursts queue here in AW order. The head burst takes its beats from its
  // client and either passes them to W or, for a failed request, drops them.
  // A client that is late with its data holds W for every later burst.
  logic wburst_valid;
  logic wburst_pop;
  wburst_t wburst;
  logic [MemLenWidth-1:0] wcount_d, wcount_q;
  logic wout_ready;
  logic wdat_valid;
  logic wdat_take;
  logic wburst_end;
  mem_wr_dat_t wdat;
  wbeat_t wbeat;
  wbeat_t w_head;
  logic [NumContexts-1:0] drop_done;

  chr_fifo #(
      .Width($bits(wburst_t)),
      .Depth(DataDepth)
  ) u_wburst_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(burst_take),
      .push_ready_o(wburst_push_ready),
      .push_data_i(wburst_t
'{client: burst_client, ctx: burst_ctx, len: burst_len, last: burst_last, drop: burst_internal}
      ),
      .pop_valid_o(wburst_valid),
      .pop_ready_i(wburst_pop),
      .pop_data_o(wburst),
      .count_o(),
      .full_o()
  );

  assign wdat_valid = wr_dat_valid_i[wburst.client];
  assign wdat = wr_dat_i[wburst.client];
  assign wdat_take = active_i && wburst_valid && wdat_valid && (wburst.drop || wout_ready);
  assign wburst_end = wcount_q == wburst.len;
  assign wburst_pop = wdat_take && wburst_end;
  assign wcount_d = wdat_take ? (wburst_end ? '0 : wcount_q + 1'b1) : wcount_q;

  always_comb begin
    wr_dat_ready_o = '0;
    wr_dat_ready_o[wburst.client] = active_i && wburst_valid && (wburst.drop || wout_ready);
  end

  always_comb begin
    drop_done = '0;
    drop_done[wburst.ctx] = wburst_pop && wburst.drop;
  end

  assign wbeat = '{data: wdat.data, strb: wdat.strb, last: wburst_end};

  chr_fifo #(
      .Width($bits(wbeat_t)),
      .Depth(2)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(wdat_take && !wburst.drop),
      .push_ready_o(wout_ready),
      .push_data_i (wbeat),
      .pop_valid_o (w_valid_o),
      .pop_ready_i (w_ready_i),
      .pop_data_o  (w_head),
      .count_o     (),
      .full_o      ()
  );

  assign w_data_o = w_head.data;
  assign w_strb_o = w_head.strb;
  assign w_last_o = w_head.last;

  // ROUTE QUEUES
  logic   [NumContexts-1:0] route_valid;
  logic   [NumContexts-1:0] route_pop;
  route_t [NumContexts-1:0] route_head;

  for (genvar c = 0; c < NumContexts; c++) begin : g_route
    chr_fifo #(
        .Width ($bits(route_t)),
        .Depth (RouteDepth),
        .UseRam(1'b1)
    ) u_route_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(burst_take && (burst_ctx == ctx_t'(c))),
        .push_ready_o(route_push_ready[c]),
        .push_data_i(route_t
'{client: burst_client, last: burst_last, internal: burst_internal, addr: burst_addr}
        ),
        .pop_valid_o(route_valid[c]),
        .pop_ready_i(route_pop[c]),
        .pop_data_o(route_head[c]),
        .count_o(),
        .full_o()
    );
  end

  // WRITE RESPONSE INPUT
  logic   bresp_push_ready;
  logic   bresp_valid;
  logic   bresp_pop;
  bresp_t bresp;

  assign b_ready_o = active_i && bresp_push_ready;

  chr_fifo #(
      .Width($bits(bresp_t)),
      .Depth(2)
  ) u_bresp_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(b_valid_i && b_ready_o),
      .push_ready_o(bresp_push_ready),
      .push_data_i (bresp_t'{id: b_id_i, err: b_resp_i[1]}),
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
  route_t bresp_route;
  logic bresp_can;
  logic [NumContexts-1:0] internal_req;
  logic [CtxWidth-1:0] internal_idx;
  logic internal_any;
  logic bresp_go;
  logic internal_go;
  logic turn_d, turn_q;

  assign bresp_route = route_head[bresp.id];
  assign bresp_can = bresp_valid && route_valid[bresp.id] && !bresp_route.internal &&
      (!bresp_route.last || rsp_room[bresp_route.client]);

  for (genvar c = 0; c < NumContexts; c++) begin : g_internal_req
    assign internal_req[c] = route_valid[c] && route_head[c].internal &&
        (drop_count_q[c] != '0) && rsp_room[route_head[c].client];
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
  route_t done_route;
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
  for (genvar k = 0; k < NumWrClients; k++) begin : g_rsp
    chr_fifo #(
        .Width($bits(mem_wr_rsp_t)),
        .Depth(RspDepth)
    ) u_rsp_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(rsp_push && (done_route.client == ClientWidth'(k))),
        .push_ready_o(rsp_room[k]),
        .push_data_i (rsp),
        .pop_valid_o (wr_rsp_valid_o[k]),
        .pop_ready_i (wr_rsp_ready_i[k]),
        .pop_data_o  (wr_rsp_o[k]),
        .count_o     (),
        .full_o      ()
    );
  end

  // RESPONSE FAULT
  fault_evt_t axi_fault_d, axi_fault_q;

  always_comb begin
    axi_fault_d = '0;
    if (bresp_go && bresp.err) begin
      axi_fault_d.valid = 1'b1;
      axi_fault_d.ctx   = bresp.id;
      axi_fault_d.cause = FAULT_AXI_WRITE;
      axi_fault_d.addr  = bresp_route.addr;
    end
  end

  assign axi_fault_o = axi_fault_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wcount_q <= '0;
      drop_count_q <= '0;
      err_q <= '0;
      turn_q <= 1'b0;
      axi_fault_q <= '0;
    end else begin
      wcount_q <= wcount_d;
      drop_count_q <= drop_count_d;
      err_q <= err_d;
      turn_q <= turn_d;
      axi_fault_q <= axi_fault_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(bresp_has_route, bresp_valid |-> route_valid[bresp.id])
  `CHR_ASSERT(route_push_has_room, burst_take |-> route_push_ready[burst_ctx])
  `CHR_ASSERT(client_last_matches, wdat_take |-> (wdat.last == (wburst_end && wburst.last)))
  `CHR_ASSERT(data_has_burst, |(wr_dat_ready_o) |-> wburst_valid)
  `CHR_ASSERT(one_completion, !(bresp_go && internal_go))
  `CHR_ASSERT(drop_count_bounded, drop_count_q[done_ctx] <= DropWidth'(RouteDepth))
  `CHR_ASSERT_KNOWN(b_ready_known, b_ready_o)
  `CHR_COVER(write_dropped, |drop_done)

endmodule
