// Memory port read path: AR issue, per-context routing of read data and client buffers.
module chr_mem_port_rd
  import chr_pkg::*;
#(
    parameter int unsigned RouteDepth = 128,
    parameter int unsigned RspDepth   = 2
) (
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ctx_cfg_t    [ NumContexts-1:0] cfg_i,
    input  logic                           active_i,
    input  logic        [NumRdClients-1:0] rd_req_valid_i,
    output logic        [NumRdClients-1:0] rd_req_ready_o,
    input  mem_rd_req_t [NumRdClients-1:0] rd_req_i,
    output logic        [NumRdClients-1:0] rd_rsp_valid_o,
    input  logic        [NumRdClients-1:0] rd_rsp_ready_i,
    output mem_rd_rsp_t [NumRdClients-1:0] rd_rsp_o,
    output logic                           accept_o,
    output ctx_t                           accept_ctx_o,
    output logic                           ar_valid_o,
    input  logic                           ar_ready_i,
    output ctx_t                           ar_id_o,
    output addr_t                          ar_addr_o,
    output logic        [             7:0] ar_len_o,
    input  logic                           r_valid_i,
    output logic                           r_ready_o,
    input  ctx_t                           r_id_i,
    input  logic        [AxiDataWidth-1:0] r_data_i,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 alone marks SLVERR and DECERR
    input  logic        [             1:0] r_resp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           r_last_i,
    output fault_evt_t                     win_fault_o,
    output fault_evt_t                     axi_fault_o
);

  `include "chr_assert.svh"

  /* verilator lint_off PINCONNECTEMPTY */  // unused status outputs of the queues are left open

  localparam int unsigned ClientWidth = (NumRdClients > 1) ? $clog2(NumRdClients) : 1;

  typedef struct packed {
    ctx_t                   id;
    addr_t                  addr;
    logic [MemLenWidth-1:0] len;
  } ar_t;

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic [MemTagWidth-1:0] tag;
    logic [MemLenWidth-1:0] len;       // beats minus one
    logic                   last;      // last burst of the request
    logic                   internal;  // failed the window check, answered here
    addr_t                  addr;
  } route_t;

  typedef struct packed {
    ctx_t                    id;
    logic [AxiDataWidth-1:0] data;
    logic                    err;
    logic                    last;
  } beat_t;

  // REQUESTS
  logic [NumRdClients-1:0][MemLenWidth-1:0] req_len;
  logic [NumRdClients-1:0][MemTagWidth-1:0] req_tag;
  ctx_t [NumRdClients-1:0] req_ctx;
  addr_t [NumRdClients-1:0] req_addr;

  for (genvar k = 0; k < NumRdClients; k++) begin : g_req
    assign req_ctx[k]  = rd_req_i[k].ctx;
    assign req_addr[k] = rd_req_i[k].addr;
    assign req_len[k]  = rd_req_i[k].len;
    assign req_tag[k]  = rd_req_i[k].tag;
  end

  logic burst_valid;
  logic burst_ready;
  logic [ClientWidth-1:0] burst_client;
  ctx_t burst_ctx;
  logic [MemTagWidth-1:0] burst_tag;
  addr_t burst_addr;
  logic [MemLenWidth-1:0] burst_len;
  logic burst_last;
  logic burst_internal;

  chr_mem_port_req #(
      .NumClients(NumRdClients),
      .IsWrite   (1'b0)
  ) u_req (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .active_i        (active_i),
      .req_valid_i     (rd_req_valid_i),
      .req_ready_o     (rd_req_ready_o),
      .req_ctx_i       (req_ctx),
      .req_addr_i      (req_addr),
      .req_len_i       (req_len),
      .req_tag_i       (req_tag),
      .accept_o        (accept_o),
      .accept_ctx_o    (accept_ctx_o),
      .burst_valid_o   (burst_valid),
      .burst_ready_i   (burst_ready),
      .burst_client_o  (burst_client),
      .burst_ctx_o     (burst_ctx),
      .burst_tag_o     (burst_tag),
      .burst_addr_o    (burst_addr),
      .burst_len_o     (burst_len),
      .burst_last_o    (burst_last),
      .burst_internal_o(burst_internal),
      .fault_o         (win_fault_o)
  );

  // AR QUEUE
  logic ar_push_ready;
  logic ar_push;
  ar_t ar_push_data;
  ar_t ar_head;
  logic [NumContexts-1:0] route_push_ready;
  logic burst_take;

  assign burst_ready = route_push_ready[burst_ctx] && (burst_internal || ar_push_ready);
  assign burst_take = burst_valid && burst_ready;
  assign ar_push = burst_take && !burst_internal;
  assign ar_push_data = '{id: burst_ctx, addr: burst_addr, len: burst_len};

  chr_fifo #(
      .Width($bits(ar_t)),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_data),
      .pop_valid_o (ar_valid_o),
      .pop_ready_i (ar_ready_i),
      .pop_data_o  (ar_head),
      .count_o     (),
      .full_o      ()
  );

  assign ar_id_o   = ar_head.id;
  assign ar_addr_o = ar_head.addr;
  assign ar_len_o  = 8'(ar_head.len);

  // ROUTE QUEUES
  route_t route_push_data;
  logic [NumContexts-1:0] route_valid;
  logic [NumContexts-1:0] route_pop;
  route_t [NumContexts-1:0] route_head;

  assign route_push_data = '{
          client: burst_client,
          tag: burst_tag,
          len: burst_len,
          last: burst_last,
          internal: burst_internal,
          addr: burst_addr
      };

  for (genvar c = 0; c < NumContexts; c++) begin : g_route
    chr_fifo #(
        .Width ($bits(route_t)),
        .Depth (RouteDepth),
        .UseRam(1'b1)
    ) u_route_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(burst_take && (burst_ctx == ctx_t'(c))),
        .push_ready_o(route_push_ready[c]),
        .push_data_i (route_push_data),
        .pop_valid_o (route_valid[c]),
        .pop_ready_i (route_pop[c]),
        .pop_data_o  (route_head[c]),
        .count_o     (),
        .full_o      ()
    );
  end

  // READ DATA INPUT
  logic  beat_push_ready;
  logic  beat_valid;
  logic  beat_pop;
  beat_t beat_push_data;
  beat_t beat;

  assign r_ready_o = active_i && beat_push_ready;
  assign beat_push_data = '{id: r_id_i, data: r_data_i, err: r_resp_i[1], last: r_last_i};

  chr_fifo #(
      .Width($bits(beat_t)),
      .Depth(2)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(r_valid_i && r_ready_o),
      .push_ready_o(beat_push_ready),
      .push_data_i (beat_push_data),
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
  // A client buffer holds RspDepth beats. A client that keeps its ready low
  // for longer still stalls the R channel, and with it every other client,
  // once a beat for it reaches the head of the input queue.
  logic [NumRdClients-1:0] rsp_room;
  /* verilator lint_off UNUSEDSIGNAL */  // each view reads a few fields of the head
  route_t beat_route;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_can;
  logic [NumContexts-1:0] internal_req;
  logic [CtxWidth-1:0] internal_idx;
  logic internal_any;
  logic beat_go;
  logic internal_go;
  logic turn_d, turn_q;  // internal answers win the next contention
  logic [NumContexts-1:0][MemLenWidth-1:0] count_d, count_q;  // beats of the head entry
  logic [NumContexts-1:0] req_err_d, req_err_q;
  logic [NumContexts-1:0] burst_err_d, burst_err_q;

  assign beat_route = route_head[beat.id];
  assign beat_can = beat_valid && route_valid[beat.id] && !beat_route.internal &&
      rsp_room[beat_route.client];

  for (genvar c = 0; c < NumContexts; c++) begin : g_internal_req
    assign internal_req[c] = route_valid[c] && route_head[c].internal &&
        rsp_room[route_head[c].client];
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
      .gnt_o    (),
      .gnt_idx_o(internal_idx)
  );

  logic deliver;
  ctx_t deliver_ctx;
  /* verilator lint_off UNUSEDSIGNAL */  // each view reads a few fields of the head
  route_t deliver_route;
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

  always_comb begin
    route_pop = '0;
    count_d = count_q;
    req_err_d = req_err_q;
    burst_err_d = burst_err_q;
    if (deliver) begin
      route_pop[deliver_ctx] = deliver_entry_end;
      count_d[deliver_ctx]   = deliver_entry_end ? '0 : count_q[deliver_ctx] + 1'b1;
      req_err_d[deliver_ctx] = !deliver_rsp.last && deliver_rsp.err;
    end
    if (beat_go) begin
      burst_err_d[beat.id] = !beat.last && (burst_err_q[beat.id] || beat.err);
    end
  end

  // CLIENT BUFFERS
  for (genvar k = 0; k < NumRdClients; k++) begin : g_rsp
    chr_fifo #(
        .Width($bits(mem_rd_rsp_t)),
        .Depth(RspDepth)
    ) u_rsp_fifo (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(deliver && (deliver_route.client == ClientWidth'(k))),
        .push_ready_o(rsp_room[k]),
        .push_data_i (deliver_rsp),
        .pop_valid_o (rd_rsp_valid_o[k]),
        .pop_ready_i (rd_rsp_ready_i[k]),
        .pop_data_o  (rd_rsp_o[k]),
        .count_o     (),
        .full_o      ()
    );
  end

  // RESPONSE FAULT
  fault_evt_t axi_fault_d, axi_fault_q;

  always_comb begin
    axi_fault_d = '0;
    if (beat_go && beat.err && !burst_err_q[beat.id]) begin
      axi_fault_d.valid = 1'b1;
      axi_fault_d.ctx   = beat.id;
      axi_fault_d.cause = FAULT_AXI_READ;
      axi_fault_d.addr  = beat_route.addr;
    end
  end

  assign axi_fault_o = axi_fault_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      count_q <= '0;
      req_err_q <= '0;
      burst_err_q <= '0;
      axi_fault_q <= '0;
    end else begin
      turn_q <= turn_d;
      count_q <= count_d;
      req_err_q <= req_err_d;
      burst_err_q <= burst_err_d;
      axi_fault_q <= axi_fault_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(beat_has_route, beat_valid |-> route_valid[beat.id])
  `CHR_ASSERT(route_push_has_room, burst_take |-> route_push_ready[burst_ctx])
  `CHR_ASSERT(beat_count_matches, beat_go |-> (beat.last == (count_q[beat.id] == beat_route.len)))
  `CHR_ASSERT(internal_grant_valid, internal_go |-> internal_req[internal_idx])
  `CHR_ASSERT(one_delivery, !(beat_go && internal_go))
  `CHR_ASSERT(delivery_has_room, deliver |-> rsp_room[deliver_route.client])
  `CHR_ASSERT(rsp_err_zero_data, deliver && deliver_rsp.err |-> (deliver_rsp.data == '0))
  `CHR_ASSERT_KNOWN(r_ready_known, r_ready_o)
  `CHR_COVER(internal_answer, internal_go)
  `CHR_COVER(contention, beat_can && internal_any)

endmodule
