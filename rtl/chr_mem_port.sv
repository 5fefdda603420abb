// AXI4 memory master shared by the read and write clients of the block.
module chr_mem_port
  import chr_pkg::*;
  import chr_mem_port_pkg::*;
#(
    parameter int unsigned RdRouteDepth = 128,
    parameter int unsigned WrRouteDepth = 64,
    parameter int unsigned QueueDepth   = MaxBursts + 4
) (
    input logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input ctx_cfg_t [NumContexts-1:0] cfg_i,
    input logic     [NumContexts-1:0] ctx_reset_i,
    input logic     [NumContexts-1:0] ctx_halt_i,   // faulted or in reset
    input logic     [NumContexts-1:0] ctx_exempt_i, // preempted, drains and saves

    // READ CLIENTS
    input  logic        [NumRdClients-1:0] rd_req_valid_i,
    output logic        [NumRdClients-1:0] rd_req_ready_o,
    input  mem_rd_req_t [NumRdClients-1:0] rd_req_i,
    input  logic [NumRdClients-1:0][NumContexts-1:0] rd_drop_i,  // reads taken so far go freely
    output logic        [NumRdClients-1:0] rd_rsp_valid_o,
    input  logic        [NumRdClients-1:0] rd_rsp_ready_i,
    output mem_rd_rsp_t [NumRdClients-1:0] rd_rsp_o,

    // WRITE CLIENTS
    input  logic        [NumWrClients-1:0] wr_req_valid_i,
    output logic        [NumWrClients-1:0] wr_req_ready_o,
    input  mem_wr_req_t [NumWrClients-1:0] wr_req_i,
    input  logic        [NumWrClients-1:0] wr_dat_valid_i,
    output logic        [NumWrClients-1:0] wr_dat_ready_o,
    input  mem_wr_dat_t [NumWrClients-1:0] wr_dat_i,
    output logic        [NumWrClients-1:0] wr_rsp_valid_o,
    input  logic        [NumWrClients-1:0] wr_rsp_ready_i,
    output mem_wr_rsp_t [NumWrClients-1:0] wr_rsp_o,

    // MEMORY MASTER
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  AxiIdWidth-1:0] m_axi_awid_o,
    output logic [   AddrWidth-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic [             3:0] m_axi_awcache_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [  AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic [  AxiIdWidth-1:0] m_axi_arid_o,
    output logic [   AddrWidth-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    output logic [             3:0] m_axi_arcache_o,
    output logic [             2:0] m_axi_arprot_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,

    // STATUS
    output fault_evt_t                   fault_o,
    output logic       [NumContexts-1:0] ctx_busy_o,
    output logic [NumRdClients-1:0][NumContexts-1:0] rd_room_o,
    output logic [NumWrClients-1:0][NumContexts-1:0] wr_room_o
);

  `include "chr_assert.svh"

  localparam int unsigned BusyWidth = 10;
  localparam int unsigned NumSources = NumRdClients + NumWrClients + 2;
  localparam logic [2:0] BurstSize = 3'(BeatShift);
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  // Ready outputs stay low until the first clock after reset.
  logic active_d, active_q;

  assign active_d = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= active_d;
    end
  end

  // REGULATORS
  // A halted context's requests go without tokens, so that its halt ends. So do those of a
  // preempted context until its save's last write beat is taken, because the save can wait
  // for write room behind the context's own regulated requests.
  logic [NumContexts-1:0] halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= '0;
    end else begin
      halt_q <= ctx_halt_i | ctx_exempt_i;
    end
  end

  bucket_state_t [NumContexts-1:0] bucket;
  mem_charge_t [NumContexts-1:0] rd_charge;
  mem_charge_t [NumContexts-1:0] wr_charge;
  logic [NumContexts-1:0] rd_want;
  logic [NumContexts-1:0] wr_want;

  chr_mem_port_bucket u_bucket (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .ctx_reset_i(ctx_reset_i),
      .rd_charge_i(rd_charge),
      .wr_charge_i(wr_charge),
      .state_o    (bucket)
  );

  // READ PATH
  fault_evt_t [NumRdClients-1:0] rd_win_fault;
  fault_evt_t rd_axi_fault;

  chr_mem_port_rd #(
      .RouteDepth(RdRouteDepth),
      .QueueDepth(QueueDepth)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .active_i      (active_q),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i      (rd_req_i),
      .rd_drop_i     (rd_drop_i),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_ready_i(rd_rsp_ready_i),
      .rd_rsp_o      (rd_rsp_o),
      .rd_room_o     (rd_room_o),
      .halt_i        (halt_q),
      .bucket_i      (bucket),
      .other_want_i  (wr_want),
      .want_o        (rd_want),
      .charge_o      (rd_charge),
      .ar_valid_o    (m_axi_arvalid_o),
      .ar_ready_i    (m_axi_arready_i),
      .ar_id_o       (m_axi_arid_o),
      .ar_addr_o     (m_axi_araddr_o),
      .ar_len_o      (m_axi_arlen_o),
      .r_valid_i     (m_axi_rvalid_i),
      .r_ready_o     (m_axi_rready_o),
      .r_id_i        (m_axi_rid_i),
      .r_data_i      (m_axi_rdata_i),
      .r_resp_i      (m_axi_rresp_i),
      .r_last_i      (m_axi_rlast_i),
      .win_fault_o   (rd_win_fault),
      .axi_fault_o   (rd_axi_fault)
  );

  assign m_axi_arsize_o  = BurstSize;
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arcache_o = CacheBufferable;
  assign m_axi_arprot_o  = '0;

  // WRITE PATH
  fault_evt_t [NumWrClients-1:0] wr_win_fault;
  fault_evt_t wr_axi_fault;

  chr_mem_port_wr #(
      .RouteDepth(WrRouteDepth),
      .QueueDepth(QueueDepth)
  ) u_wr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .active_i      (active_q),
      .wr_req_valid_i(wr_req_valid_i),
      .wr_req_ready_o(wr_req_ready_o),
      .wr_req_i      (wr_req_i),
      .wr_dat_valid_i(wr_dat_valid_i),
      .wr_dat_ready_o(wr_dat_ready_o),
      .wr_dat_i      (wr_dat_i),
      .wr_rsp_valid_o(wr_rsp_valid_o),
      .wr_rsp_ready_i(wr_rsp_ready_i),
      .wr_rsp_o      (wr_rsp_o),
      .wr_room_o     (wr_room_o),
      .halt_i        (halt_q),
      .bucket_i      (bucket),
      .other_want_i  (rd_want),
      .want_o        (wr_want),
      .charge_o      (wr_charge),
      .aw_valid_o    (m_axi_awvalid_o),
      .aw_ready_i    (m_axi_awready_i),
      .aw_id_o       (m_axi_awid_o),
      .aw_addr_o     (m_axi_awaddr_o),
      .aw_len_o      (m_axi_awlen_o),
      .w_valid_o     (m_axi_wvalid_o),
      .w_ready_i     (m_axi_wready_i),
      .w_data_o      (m_axi_wdata_o),
      .w_strb_o      (m_axi_wstrb_o),
      .w_last_o      (m_axi_wlast_o),
      .b_valid_i     (m_axi_bvalid_i),
      .b_ready_o     (m_axi_bready_o),
      .b_id_i        (m_axi_bid_i),
      .b_resp_i      (m_axi_bresp_i),
      .win_fault_o   (wr_win_fault),
      .axi_fault_o   (wr_axi_fault)
  );

  assign m_axi_awsize_o  = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheBufferable;
  assign m_axi_awprot_o  = '0;

  // FAULT MERGE
  // One fault is held per context. A later fault of a context whose earlier
  // fault is still held is dropped, because only the first one is recorded.
  fault_evt_t [NumSources-1:0] source;
  fault_evt_t [NumContexts-1:0] held_d, held_q;
  logic [NumContexts-1:0] held_valid;
  logic [NumContexts-1:0] held_take;
  logic [CtxWidth-1:0] held_idx;
  fault_evt_t fault_d, fault_q;

  assign source = {wr_axi_fault, rd_axi_fault, wr_win_fault, rd_win_fault};

  for (genvar c = 0; c < NumContexts; c++) begin : g_held
    assign held_valid[c] = held_q[c].valid;
  end

  chr_rr_arb #(
      .N(NumContexts)
  ) u_fault_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (held_valid),
      .accept_i (|held_valid),
      .gnt_o    (held_take),
      .gnt_idx_o(held_idx)
  );

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      held_d[c] = held_take[c] ? '0 : held_q[c];
      if (!held_d[c].valid) begin
        for (int s = NumSources - 1; s >= 0; s--) begin
          if (source[s].valid && (source[s].ctx == ctx_t'(c))) begin
            held_d[c] = source[s];
          end
        end
      end
    end
  end

  assign fault_d = (|held_valid) ? held_q[held_idx] : '0;
  assign fault_o = fault_q;

  // BUSY COUNTS
  // Requests are counted per client and context, from acceptance to the last
  // response beat or the write response.
  logic [NumRdClients-1:0][NumContexts-1:0][BusyWidth-1:0] rd_busy_d, rd_busy_q;
  logic [NumWrClients-1:0][NumContexts-1:0][BusyWidth-1:0] wr_busy_d, wr_busy_q;

  always_comb begin
    ctx_busy_o = '0;
    for (int unsigned c = 0; c < NumContexts; c++) begin
      for (int unsigned k = 0; k < NumRdClients; k++) begin
        rd_busy_d[k][c] = rd_busy_q[k][c];
        if (rd_req_valid_i[k] && rd_req_ready_o[k] && (rd_req_i[k].ctx == ctx_t'(c))) begin
          rd_busy_d[k][c] = rd_busy_d[k][c] + 1'b1;
        end
        if (rd_rsp_valid_o[k] && rd_rsp_ready_i[k] && rd_rsp_o[k].last &&
            (rd_rsp_o[k].ctx == ctx_t'(c))) begin
          rd_busy_d[k][c] = rd_busy_d[k][c] - 1'b1;
        end
        ctx_busy_o[c] = ctx_busy_o[c] || (rd_busy_q[k][c] != '0);
      end
      for (int unsigned k = 0; k < NumWrClients; k++) begin
        wr_busy_d[k][c] = wr_busy_q[k][c];
        if (wr_req_valid_i[k] && wr_req_ready_o[k] && (wr_req_i[k].ctx == ctx_t'(c))) begin
          wr_busy_d[k][c] = wr_busy_d[k][c] + 1'b1;
        end
        if (wr_rsp_valid_o[k] && wr_rsp_ready_i[k] && (wr_rsp_o[k].ctx == ctx_t'(c))) begin
          wr_busy_d[k][c] = wr_busy_d[k][c] - 1'b1;
        end
        ctx_busy_o[c] = ctx_busy_o[c] || (wr_busy_q[k][c] != '0);
      end
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      fault_q <= '0;
      rd_busy_q <= '0;
      wr_busy_q <= '0;
    end else begin
      held_q <= held_d;
      fault_q <= fault_d;
      rd_busy_q <= rd_busy_d;
      wr_busy_q <= wr_busy_d;
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(ar_stable, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                         ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `CHR_ASSERT(aw_stable, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                         ({m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o}))
  `CHR_ASSERT(w_stable, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                        ({m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}))
  `CHR_ASSERT(
      ar_in_page,
      m_axi_arvalid_o |-> (16'(m_axi_araddr_o[11:0]) + ((16'(m_axi_arlen_o) + 1'b1) << BeatShift)) <= 16'h1000)
  `CHR_ASSERT(
      aw_in_page,
      m_axi_awvalid_o |-> (16'(m_axi_awaddr_o[11:0]) + ((16'(m_axi_awlen_o) + 1'b1) << BeatShift)) <= 16'h1000)
  `CHR_ASSERT(ar_aligned, m_axi_arvalid_o |-> (m_axi_araddr_o[BeatShift-1:0] == '0))
  `CHR_ASSERT(aw_aligned, m_axi_awvalid_o |-> (m_axi_awaddr_o[BeatShift-1:0] == '0))
  for (genvar c = 0; c < NumContexts; c++) begin : g_busy_check
    for (genvar k = 0; k < NumRdClients; k++) begin : g_rd
      `CHR_ASSERT(rd_busy_no_wrap, (rd_busy_q[k][c] == '0) |=> (rd_busy_q[k][c] != '1))
    end
    for (genvar k = 0; k < NumWrClients; k++) begin : g_wr
      `CHR_ASSERT(wr_busy_no_wrap, (wr_busy_q[k][c] == '0) |=> (wr_busy_q[k][c] != '1))
    end
  end
  `CHR_ASSERT_KNOWN(arvalid_known, m_axi_arvalid_o)
  `CHR_ASSERT_KNOWN(awvalid_known, m_axi_awvalid_o)
  `CHR_ASSERT_KNOWN(wvalid_known, m_axi_wvalid_o)
  `CHR_ASSERT_KNOWN(rvalid_known, m_axi_rvalid_i)
  `CHR_ASSERT_KNOWN(bvalid_known, m_axi_bvalid_i)

endmodule
