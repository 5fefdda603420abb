// Cheonan-RBE top: tile-based raster back end.
module chr_rbe
  import chr_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // REGISTER SLAVE
  input  logic                                s_axil_awvalid_i,
  output logic                                s_axil_awready_o,
  input  logic [RegAddrWidth-1:0]             s_axil_awaddr_i,
  input  logic [2:0]                          s_axil_awprot_i,
  input  logic                                s_axil_wvalid_i,
  output logic                                s_axil_wready_o,
  input  logic [RegDataWidth-1:0]             s_axil_wdata_i,
  input  logic [RegDataWidth/8-1:0]           s_axil_wstrb_i,
  output logic                                s_axil_bvalid_o,
  input  logic                                s_axil_bready_i,
  output logic [1:0]                          s_axil_bresp_o,
  input  logic                                s_axil_arvalid_i,
  output logic                                s_axil_arready_o,
  input  logic [RegAddrWidth-1:0]             s_axil_araddr_i,
  input  logic [2:0]                          s_axil_arprot_i,
  output logic                                s_axil_rvalid_o,
  input  logic                                s_axil_rready_i,
  output logic [RegDataWidth-1:0]             s_axil_rdata_o,
  output logic [1:0]                          s_axil_rresp_o,

  // MEMORY MASTER
  output logic                                m_axi_awvalid_o,
  input  logic                                m_axi_awready_i,
  output logic [AxiIdWidth-1:0]               m_axi_awid_o,
  output logic [AddrWidth-1:0]                m_axi_awaddr_o,
  output logic [7:0]                          m_axi_awlen_o,
  output logic [2:0]                          m_axi_awsize_o,
  output logic [1:0]                          m_axi_awburst_o,
  output logic [3:0]                          m_axi_awcache_o,
  output logic [2:0]                          m_axi_awprot_o,
  output logic                                m_axi_wvalid_o,
  input  logic                                m_axi_wready_i,
  output logic [AxiDataWidth-1:0]             m_axi_wdata_o,
  output logic [AxiStrbWidth-1:0]             m_axi_wstrb_o,
  output logic                                m_axi_wlast_o,
  input  logic                                m_axi_bvalid_i,
  output logic                                m_axi_bready_o,
  input  logic [AxiIdWidth-1:0]               m_axi_bid_i,
  input  logic [1:0]                          m_axi_bresp_i,
  output logic                                m_axi_arvalid_o,
  input  logic                                m_axi_arready_i,
  output logic [AxiIdWidth-1:0]               m_axi_arid_o,
  output logic [AddrWidth-1:0]                m_axi_araddr_o,
  output logic [7:0]                          m_axi_arlen_o,
  output logic [2:0]                          m_axi_arsize_o,
  output logic [1:0]                          m_axi_arburst_o,
  output logic [3:0]                          m_axi_arcache_o,
  output logic [2:0]                          m_axi_arprot_o,
  input  logic                                m_axi_rvalid_i,
  output logic                                m_axi_rready_o,
  input  logic [AxiIdWidth-1:0]               m_axi_rid_i,
  input  logic [AxiDataWidth-1:0]             m_axi_rdata_i,
  input  logic [1:0]                          m_axi_rresp_i,
  input  logic                                m_axi_rlast_i,

  // QUAD DISPATCH AND RETURN, PER LANE
  output logic [NumLanes-1:0]                 disp_valid_o,
  input  logic [NumLanes-1:0]                 disp_ready_i,
  output shader_quad_t [NumLanes-1:0]         disp_o,
  input  logic [NumLanes-1:0]                 ret_valid_i,
  output logic [NumLanes-1:0]                 ret_ready_o,
  input  shader_ret_t [NumLanes-1:0]          ret_i,

  // TEXTURE REQUEST AND RETURN, PER UNIT
  input  logic [NumTexUnits-1:0]              tex_req_valid_i,
  output tex_ready_t [NumTexUnits-1:0]        tex_req_ready_o,
  input  tex_req_t [NumTexUnits-1:0]          tex_req_i,
  output logic [NumTexUnits-1:0]              tex_rsp_valid_o,
  input  logic [NumTexUnits-1:0]              tex_rsp_ready_i,
  output tex_rsp_t [NumTexUnits-1:0]          tex_rsp_o,

  // INTERRUPTS
  output logic [NumContexts-1:0]              irq_o
);

  `include "chr_assert.svh"

  // RESET
  logic rst_n;

  chr_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // CONFIGURATION AND CONTEXT CONTROL
  ctx_cfg_t    [NumContexts-1:0]     cfg;
  global_cfg_t                       gcfg;
  logic        [NumContexts-1:0]     ctx_reset;
  logic        [NumContexts-1:0]     ctx_reset_done;
  logic        [NumContexts-1:0]     ctx_halt;
  logic        [NumContexts-1:0]     ctx_busy;
  logic        [NumContexts-1:0][15:0] ring_tail;
  logic        [NumContexts-1:0]     pass_done;
  fault_evt_t  [NumContexts-1:0]     fault_rec;
  fault_evt_t  [NumFaultSources-1:0] fault;
  logic        [NumContexts-1:0]     tile_cnt;
  logic        [NumLanes-1:0]        quad_cnt_valid;
  ctx_t        [NumLanes-1:0]        quad_cnt_ctx;
  logic        [NumTexUnits-1:0]     texel_cnt_valid;
  ctx_t        [NumTexUnits-1:0]     texel_cnt_ctx;
  logic        [NumTexUnits-1:0][TexelCntWidth-1:0] texel_cnt;

  // MEMORY PORT CLIENTS
  logic        [NumRdClients-1:0]    rd_req_valid;
  logic        [NumRdClients-1:0]    rd_req_ready;
  mem_rd_req_t [NumRdClients-1:0]    rd_req;
  logic        [NumRdClients-1:0]    rd_rsp_valid;
  logic        [NumRdClients-1:0]    rd_rsp_ready;
  mem_rd_rsp_t [NumRdClients-1:0]    rd_rsp;
  logic        [NumWrClients-1:0]    wr_req_valid;
  logic        [NumWrClients-1:0]    wr_req_ready;
  mem_wr_req_t [NumWrClients-1:0]    wr_req;
  logic        [NumWrClients-1:0]    wr_dat_valid;
  logic        [NumWrClients-1:0]    wr_dat_ready;
  mem_wr_dat_t [NumWrClients-1:0]    wr_dat;
  logic        [NumWrClients-1:0]    wr_rsp_valid;
  logic        [NumWrClients-1:0]    wr_rsp_ready;
  mem_wr_rsp_t [NumWrClients-1:0]    wr_rsp;

  // PASSES AND SLOTS
  logic        [NumContexts-1:0]     pass_valid;
  logic        [NumContexts-1:0]     pass_ready;
  pass_t       [NumContexts-1:0]     pass;
  logic                              fetch_job_valid;
  logic                              fetch_job_ready;
  tile_job_t                         fetch_job;
  logic                              fetch_resume_valid;
  logic                              fetch_resume_ready;
  slot_t                             fetch_resume_slot;
  resume_t                           fetch_resume;
  logic                              raster_go;
  slot_t                             raster_slot;
  logic                              raster_done;
  slot_t                             raster_done_slot;
  logic                              raster_done_cut;
  resume_t                           raster_done_resume;
  logic                              raster_block;
  slot_t                             raster_block_slot;
  logic                              preempt_valid;
  slot_t                             preempt_slot;
  logic                              fetch_done;
  slot_t                             fetch_done_slot;
  logic                              prep_drop;
  slot_t                             prep_drop_slot;
  logic                              store_save;
  resume_t                           store_resume;
  logic        [NumContexts-1:0]     ctx_exempt;
  hiz_bound_t  [NumSlots-1:0][NumBlocks-1:0] hiz_bounds;
  logic        [NumRdClients-1:0][NumContexts-1:0] rd_room;
  logic        [NumRdClients-1:0][NumContexts-1:0] rd_drop;
  logic        [NumContexts-1:0]     tile_buf_rd_drop;
  logic        [NumContexts-1:0]     wr_room;  // at the tile buffer's write client
  logic                              prep_valid;
  logic                              prep_ready;
  tile_job_t                         prep_job;
  logic                              prep_done;
  slot_t                             prep_done_slot;
  logic                              store_valid;
  logic                              store_ready;
  slot_t                             store_slot;
  ctx_t                              store_ctx;  // context of the slot's job
  logic                              store_discard;
  logic                              store_sent;
  slot_t                             store_sent_slot;
  logic                              store_acked;
  ctx_t                              store_acked_ctx;
  logic        [NumSlots-1:0]        slot_idle;
  slot_state_e [NumSlots-1:0]        slot_state;
  tile_job_t   [NumSlots-1:0]        slot_job;
  format_e     [NumSlots-1:0]        slot_fmt;
  logic                              tex_pass_valid;
  ctx_t                              tex_pass_ctx;
  addr_t                             tex_pass_desc;

  // FRONT END
  logic                              prim_valid;
  logic                              prim_ready;
  prim_t                             prim;
  logic                              tri_valid;
  logic                              tri_ready;
  tri_t                              tri_data;

  // QUAD PATH, PER LANE
  logic         [NumLanes-1:0]       quad_valid;
  logic         [NumLanes-1:0]       quad_ready;
  quad_t        [NumLanes-1:0]       quad;
  logic         [NumLanes-1:0]       early_valid;
  logic         [NumLanes-1:0]       early_ready;
  tagged_quad_t [NumLanes-1:0]       early;
  logic         [NumLanes-1:0]       ezs_valid;
  tag_t         [NumLanes-1:0]       ezs_tag;
  logic         [NumLanes-1:0][15:0] ezs_cov;
  logic         [NumLanes-1:0]       zs_disp_valid;
  logic         [NumLanes-1:0]       zs_disp_ready;
  tagged_quad_t [NumLanes-1:0]       zs_disp;
  logic         [NumLanes-1:0]       late_valid;
  logic         [NumLanes-1:0]       late_ready;
  retire_t      [NumLanes-1:0]       late;
  logic         [NumLanes-1:0]       rop_valid;
  logic         [NumLanes-1:0]       rop_ready;
  retire_t      [NumLanes-1:0]       rop_in;
  logic         [NumLanes-1:0]       late_done_valid;
  slot_t        [NumLanes-1:0]       late_done_slot;
  logic         [NumLanes-1:0][3:0]  late_done_qx;
  logic         [NumLanes-1:0][3:0]  late_done_qy;
  logic         [NumLanes-1:0]       commit_valid;
  slot_t        [NumLanes-1:0]       commit_slot;

  // PLANE PORTS, PER LANE
  logic         [NumLanes-1:0]       zrd_valid;
  plane_rd_t    [NumLanes-1:0]       zrd;
  word_t        [NumLanes-1:0]       zrd_data;
  logic         [NumLanes-1:0]       zwr_valid;
  plane_wr_t    [NumLanes-1:0]       zwr;
  logic         [NumLanes-1:0]       crd_valid;
  plane_rd_t    [NumLanes-1:0]       crd;
  word_t        [NumLanes-1:0]       crd_data;
  logic         [NumLanes-1:0]       cwr_valid;
  plane_wr_t    [NumLanes-1:0]       cwr;

  // HIZ
  logic         [2*NumLanes-1:0]     hiz_upd_valid;
  hiz_upd_t     [2*NumLanes-1:0]     hiz_upd;
  logic                              hiz_clr_valid;
  slot_t                             hiz_clr_slot;
  depth_t                            hiz_clr_z;
  logic                              hiz_set_valid;
  hiz_set_t                          hiz_set;

  // REGISTERS
  chr_regs u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .s_axil_awvalid_i (s_axil_awvalid_i),
    .s_axil_awready_o (s_axil_awready_o),
    .s_axil_awaddr_i  (s_axil_awaddr_i),
    .s_axil_awprot_i  (s_axil_awprot_i),
    .s_axil_wvalid_i  (s_axil_wvalid_i),
    .s_axil_wready_o  (s_axil_wready_o),
    .s_axil_wdata_i   (s_axil_wdata_i),
    .s_axil_wstrb_i   (s_axil_wstrb_i),
    .s_axil_bvalid_o  (s_axil_bvalid_o),
    .s_axil_bready_i  (s_axil_bready_i),
    .s_axil_bresp_o   (s_axil_bresp_o),
    .s_axil_arvalid_i (s_axil_arvalid_i),
    .s_axil_arready_o (s_axil_arready_o),
    .s_axil_araddr_i  (s_axil_araddr_i),
    .s_axil_arprot_i  (s_axil_arprot_i),
    .s_axil_rvalid_o  (s_axil_rvalid_o),
    .s_axil_rready_i  (s_axil_rready_i),
    .s_axil_rdata_o   (s_axil_rdata_o),
    .s_axil_rresp_o   (s_axil_rresp_o),
    .cfg_o            (cfg),
    .gcfg_o           (gcfg),
    .ctx_reset_o      (ctx_reset),
    .ctx_reset_done_i (ctx_reset_done),
    .ring_tail_i      (ring_tail),
    .pass_done_i      (pass_done),
    .fault_rec_i      (fault_rec),
    .tile_cnt_i       (tile_cnt),
    .quad_cnt_valid_i (quad_cnt_valid),
    .quad_cnt_ctx_i   (quad_cnt_ctx),
    .texel_cnt_valid_i(texel_cnt_valid),
    .texel_cnt_ctx_i  (texel_cnt_ctx),
    .texel_cnt_i      (texel_cnt),
    .irq_o            (irq_o)
  );

  // MEMORY PORT
  // Only the tile buffer's loads are ever dropped
  always_comb begin
    rd_drop = '0;
    rd_drop[RdTileBuf] = tile_buf_rd_drop;
  end

  chr_mem_port u_mem_port (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .ctx_reset_i    (ctx_reset),
    .ctx_halt_i     (ctx_halt),
    .ctx_exempt_i   (ctx_exempt),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_drop_i      (rd_drop),
    .rd_rsp_valid_o (rd_rsp_valid),
    .rd_rsp_ready_i (rd_rsp_ready),
    .rd_rsp_o       (rd_rsp),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_dat_valid_i (wr_dat_valid),
    .wr_dat_ready_o (wr_dat_ready),
    .wr_dat_i       (wr_dat),
    .wr_rsp_valid_o (wr_rsp_valid),
    .wr_rsp_ready_i (wr_rsp_ready),
    .wr_rsp_o       (wr_rsp),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i),
    .fault_o        (fault[FaultMemPort]),
    .ctx_busy_o     (ctx_busy),
    .rd_room_o      (rd_room),
    .wr_room_o      (wr_room)
  );

  // COMMAND RINGS
  chr_cmd u_cmd (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cfg_i         (cfg),
    .ctx_halt_i    (ctx_halt),
    .ctx_reset_i   (ctx_reset),
    .rd_req_valid_o(rd_req_valid[RdCmd]),
    .rd_req_ready_i(rd_req_ready[RdCmd]),
    .rd_req_o      (rd_req[RdCmd]),
    .rd_rsp_valid_i(rd_rsp_valid[RdCmd]),
    .rd_rsp_ready_o(rd_rsp_ready[RdCmd]),
    .rd_rsp_i      (rd_rsp[RdCmd]),
    .rd_room_i     (rd_room[RdCmd]),
    .pass_valid_o  (pass_valid),
    .pass_ready_i  (pass_ready),
    .pass_o        (pass),
    .pass_done_i   (pass_done),
    .ring_tail_o   (ring_tail),
    .fault_o       (fault[FaultCmd])
  );

  // CONTEXT SCHEDULER
  chr_ctx_sched u_ctx_sched (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .pass_valid_i      (pass_valid),
    .pass_ready_o      (pass_ready),
    .pass_i            (pass),
    .pass_done_o       (pass_done),
    .ctx_reset_i       (ctx_reset),
    .ctx_reset_done_o  (ctx_reset_done),
    .ctx_busy_i        (ctx_busy),
    .fault_i           (fault),
    .fault_rec_o       (fault_rec),
    .ctx_halt_o        (ctx_halt),
    .tile_cnt_o        (tile_cnt),
    .fetch_job_valid_o (fetch_job_valid),
    .fetch_job_ready_i (fetch_job_ready),
    .fetch_job_o       (fetch_job),
    .fetch_resume_valid_o(fetch_resume_valid),
    .fetch_resume_ready_i(fetch_resume_ready),
    .fetch_resume_slot_o(fetch_resume_slot),
    .fetch_resume_o    (fetch_resume),
    .raster_go_o       (raster_go),
    .raster_slot_o     (raster_slot),
    .raster_done_i     (raster_done),
    .raster_done_slot_i(raster_done_slot),
    .raster_done_cut_i (raster_done_cut),
    .raster_done_resume_i(raster_done_resume),
    .raster_block_i    (raster_block),
    .raster_block_slot_i(raster_block_slot),
    .preempt_valid_o   (preempt_valid),
    .preempt_slot_o    (preempt_slot),
    .fetch_done_i      (fetch_done),
    .fetch_done_slot_i (fetch_done_slot),
    .prep_valid_o      (prep_valid),
    .prep_ready_i      (prep_ready),
    .prep_o            (prep_job),
    .prep_done_i       (prep_done),
    .prep_done_slot_i  (prep_done_slot),
    .prep_drop_o       (prep_drop),
    .prep_drop_slot_o  (prep_drop_slot),
    .store_valid_o     (store_valid),
    .store_ready_i     (store_ready),
    .store_o           (store_slot),
    .store_discard_o   (store_discard),
    .store_save_o      (store_save),
    .store_resume_o    (store_resume),
    .store_sent_i      (store_sent),
    .store_sent_slot_i (store_sent_slot),
    .store_acked_i     (store_acked),
    .store_acked_ctx_i (store_acked_ctx),
    .slot_idle_i       (slot_idle),
    .slot_state_o      (slot_state),
    .slot_job_o        (slot_job),
    .tex_pass_valid_o  (tex_pass_valid),
    .tex_pass_ctx_o    (tex_pass_ctx),
    .tex_pass_desc_o   (tex_pass_desc),
    .ctx_exempt_o      (ctx_exempt)
  );

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot_fmt
    assign slot_fmt[s] = slot_job[s].pass.color_fmt;
  end

  assign store_ctx = slot_job[store_slot].pass.ctx;

  // TILE FETCH
  chr_tile_fetch u_tile_fetch (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .ctx_halt_i    (ctx_halt),
    .job_valid_i   (fetch_job_valid),
    .job_ready_o   (fetch_job_ready),
    .job_i         (fetch_job),
    .resume_valid_i(fetch_resume_valid),
    .resume_ready_o(fetch_resume_ready),
    .resume_slot_i (fetch_resume_slot),
    .resume_i      (fetch_resume),
    .raster_go_i   (raster_go),
    .raster_slot_i (raster_slot),
    .preempt_valid_i(preempt_valid),
    .preempt_slot_i(preempt_slot),
    .fetch_done_o  (fetch_done),
    .fetch_done_slot_o(fetch_done_slot),
    .rd_req_valid_o(rd_req_valid[RdFetch]),
    .rd_req_ready_i(rd_req_ready[RdFetch]),
    .rd_req_o      (rd_req[RdFetch]),
    .rd_room_i     (rd_room[RdFetch]),
    .rd_rsp_valid_i(rd_rsp_valid[RdFetch]),
    .rd_rsp_ready_o(rd_rsp_ready[RdFetch]),
    .rd_rsp_i      (rd_rsp[RdFetch]),
    .prim_valid_o  (prim_valid),
    .prim_ready_i  (prim_ready),
    .prim_o        (prim),
    .fault_o       (fault[FaultFetch])
  );

  // SETUP
  chr_setup u_setup (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .prim_valid_i(prim_valid),
    .prim_ready_o(prim_ready),
    .prim_i      (prim),
    .tri_valid_o (tri_valid),
    .tri_ready_i (tri_ready),
    .tri_o       (tri_data)
  );

  // RASTERIZER AND HIERARCHICAL Z
  logic                        hiz_qry_valid;
  slot_t                       hiz_qry_slot;
  block_t                      hiz_qry_block;
  depth_t                      hiz_qry_zmin;
  depth_t                      hiz_qry_zmax;
  cmp_func_e                   hiz_qry_func;
  logic                        hiz_qry_allow;
  logic [chr_raster_pkg::QuadCountWidth-1:0] hiz_qry_raise;
  logic [chr_raster_pkg::QuadCountWidth-1:0] hiz_qry_lower;
  logic                        hiz_reject;

  chr_raster u_raster (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .gcfg_i            (gcfg),
    .tri_valid_i       (tri_valid),
    .tri_ready_o       (tri_ready),
    .tri_i             (tri_data),
    .quad_valid_o      (quad_valid),
    .quad_ready_i      (quad_ready),
    .quad_o            (quad),
    .raster_done_o     (raster_done),
    .raster_done_slot_o(raster_done_slot),
    .raster_done_cut_o (raster_done_cut),
    .raster_done_resume_o(raster_done_resume),
    .raster_block_o    (raster_block),
    .raster_block_slot_o(raster_block_slot),
    .preempt_valid_i   (preempt_valid),
    .preempt_slot_i    (preempt_slot),
    .raster_go_i       (raster_go),
    .raster_slot_i     (raster_slot),
    .hiz_qry_valid_o   (hiz_qry_valid),
    .hiz_qry_slot_o    (hiz_qry_slot),
    .hiz_qry_block_o   (hiz_qry_block),
    .hiz_qry_zmin_o    (hiz_qry_zmin),
    .hiz_qry_zmax_o    (hiz_qry_zmax),
    .hiz_qry_func_o    (hiz_qry_func),
    .hiz_qry_allow_o   (hiz_qry_allow),
    .hiz_qry_raise_o   (hiz_qry_raise),
    .hiz_qry_lower_o   (hiz_qry_lower),
    .hiz_reject_i      (hiz_reject)
  );

  chr_hiz u_hiz (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .hiz_qry_valid_i(hiz_qry_valid),
    .hiz_qry_slot_i (hiz_qry_slot),
    .hiz_qry_block_i(hiz_qry_block),
    .hiz_qry_zmin_i (hiz_qry_zmin),
    .hiz_qry_zmax_i (hiz_qry_zmax),
    .hiz_qry_func_i (hiz_qry_func),
    .hiz_qry_allow_i(hiz_qry_allow),
    .hiz_qry_raise_i(hiz_qry_raise),
    .hiz_qry_lower_i(hiz_qry_lower),
    .hiz_reject_o   (hiz_reject),
    .hiz_upd_valid_i(hiz_upd_valid),
    .hiz_upd_i      (hiz_upd),
    .hiz_clr_valid_i(hiz_clr_valid),
    .hiz_clr_slot_i (hiz_clr_slot),
    .hiz_clr_z_i    (hiz_clr_z),
    .hiz_set_valid_i(hiz_set_valid),
    .hiz_set_i      (hiz_set),
    .bounds_o       (hiz_bounds)
  );

  // ORDERING
  chr_order u_order (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .ctx_halt_i       (ctx_halt),
    .quad_valid_i     (quad_valid),
    .quad_ready_o     (quad_ready),
    .quad_i           (quad),
    .early_valid_o    (early_valid),
    .early_ready_i    (early_ready),
    .early_o          (early),
    .ezs_valid_i      (ezs_valid),
    .ezs_tag_i        (ezs_tag),
    .ezs_cov_i        (ezs_cov),
    .ret_valid_i      (ret_valid_i),
    .ret_ready_o      (ret_ready_o),
    .ret_i            (ret_i),
    .late_valid_o     (late_valid),
    .late_ready_i     (late_ready),
    .late_o           (late),
    .late_done_valid_i(late_done_valid),
    .late_done_slot_i (late_done_slot),
    .late_done_qx_i   (late_done_qx),
    .late_done_qy_i   (late_done_qy),
    .commit_valid_i   (commit_valid),
    .commit_slot_i    (commit_slot),
    .slot_idle_o      (slot_idle)
  );

  // LANES
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    chr_zs u_zs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .early_valid_i    (early_valid[l]),
      .early_ready_o    (early_ready[l]),
      .early_i          (early[l]),
      .disp_valid_o     (zs_disp_valid[l]),
      .disp_ready_i     (zs_disp_ready[l]),
      .disp_o           (zs_disp[l]),
      .ezs_valid_o      (ezs_valid[l]),
      .ezs_tag_o        (ezs_tag[l]),
      .ezs_cov_o        (ezs_cov[l]),
      .late_valid_i     (late_valid[l]),
      .late_ready_o     (late_ready[l]),
      .late_i           (late[l]),
      .rop_valid_o      (rop_valid[l]),
      .rop_ready_i      (rop_ready[l]),
      .rop_o            (rop_in[l]),
      .late_done_valid_o(late_done_valid[l]),
      .late_done_slot_o (late_done_slot[l]),
      .late_done_qx_o   (late_done_qx[l]),
      .late_done_qy_o   (late_done_qy[l]),
      .zrd_valid_o      (zrd_valid[l]),
      .zrd_o            (zrd[l]),
      .zrd_data_i       (zrd_data[l]),
      .zwr_valid_o      (zwr_valid[l]),
      .zwr_o            (zwr[l]),
      .hiz_upd_valid_o  (hiz_upd_valid[2*l+:2]),
      .hiz_upd_o        (hiz_upd[2*l+:2])
    );

    chr_dispatch u_dispatch (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .in_valid_i  (zs_disp_valid[l]),
      .in_ready_o  (zs_disp_ready[l]),
      .in_i        (zs_disp[l]),
      .disp_valid_o(disp_valid_o[l]),
      .disp_ready_i(disp_ready_i[l]),
      .disp_o      (disp_o[l]),
      .cnt_valid_o (quad_cnt_valid[l]),
      .cnt_ctx_o   (quad_cnt_ctx[l])
    );

    chr_rop u_rop (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .in_valid_i    (rop_valid[l]),
      .in_ready_o    (rop_ready[l]),
      .in_i          (rop_in[l]),
      .crd_valid_o   (crd_valid[l]),
      .crd_o         (crd[l]),
      .crd_data_i    (crd_data[l]),
      .cwr_valid_o   (cwr_valid[l]),
      .cwr_o         (cwr[l]),
      .commit_valid_o(commit_valid[l]),
      .commit_slot_o (commit_slot[l]),
      .slot_fmt_i    (slot_fmt)
    );
  end

  // TILE BUFFER
  chr_tile_buf u_tile_buf (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .prep_valid_i     (prep_valid),
    .prep_ready_o     (prep_ready),
    .prep_i           (prep_job),
    .prep_done_o      (prep_done),
    .prep_done_slot_o (prep_done_slot),
    .prep_drop_i      (prep_drop),
    .prep_drop_slot_i (prep_drop_slot),
    .store_valid_i    (store_valid),
    .store_ready_o    (store_ready),
    .store_slot_i     (store_slot),
    .store_ctx_i      (store_ctx),
    .store_discard_i  (store_discard),
    .store_save_i     (store_save),
    .store_resume_i   (store_resume),
    .store_sent_o     (store_sent),
    .store_sent_slot_o(store_sent_slot),
    .store_acked_o    (store_acked),
    .store_acked_ctx_o(store_acked_ctx),
    .zrd_valid_i      (zrd_valid),
    .zrd_i            (zrd),
    .zrd_data_o       (zrd_data),
    .zwr_valid_i      (zwr_valid),
    .zwr_i            (zwr),
    .crd_valid_i      (crd_valid),
    .crd_i            (crd),
    .crd_data_o       (crd_data),
    .cwr_valid_i      (cwr_valid),
    .cwr_i            (cwr),
    .rd_req_valid_o   (rd_req_valid[RdTileBuf]),
    .rd_req_ready_i   (rd_req_ready[RdTileBuf]),
    .rd_req_o         (rd_req[RdTileBuf]),
    .rd_room_i        (rd_room[RdTileBuf]),
    .rd_drop_o        (tile_buf_rd_drop),
    .rd_rsp_valid_i   (rd_rsp_valid[RdTileBuf]),
    .rd_rsp_ready_o   (rd_rsp_ready[RdTileBuf]),
    .rd_rsp_i         (rd_rsp[RdTileBuf]),
    .wr_req_valid_o   (wr_req_valid[WrTileBuf]),
    .wr_req_ready_i   (wr_req_ready[WrTileBuf]),
    .wr_req_o         (wr_req[WrTileBuf]),
    .wr_dat_valid_o   (wr_dat_valid[WrTileBuf]),
    .wr_dat_ready_i   (wr_dat_ready[WrTileBuf]),
    .wr_dat_o         (wr_dat[WrTileBuf]),
    .wr_rsp_valid_i   (wr_rsp_valid[WrTileBuf]),
    .wr_rsp_ready_o   (wr_rsp_ready[WrTileBuf]),
    .wr_rsp_i         (wr_rsp[WrTileBuf]),
    .hiz_clr_valid_o  (hiz_clr_valid),
    .hiz_clr_slot_o   (hiz_clr_slot),
    .hiz_clr_z_o      (hiz_clr_z),
    .hiz_set_valid_o  (hiz_set_valid),
    .hiz_set_o        (hiz_set),
    .hiz_bounds_i     (hiz_bounds),
    .wr_room_i        (wr_room)
  );

  // TEXTURE UNITS
  for (genvar u = 0; u < NumTexUnits; u++) begin : g_tex
    chr_tex_unit u_tex_unit (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .ctx_halt_i          (ctx_halt),
      .tex_pass_valid_i    (tex_pass_valid),
      .tex_pass_ctx_i      (tex_pass_ctx),
      .tex_pass_desc_i     (tex_pass_desc),
      .ctx_exempt_i        (ctx_exempt),
      .req_valid_i         (tex_req_valid_i[u]),
      .req_ready_o         (tex_req_ready_o[u]),
      .req_i               (tex_req_i[u]),
      .rsp_valid_o         (tex_rsp_valid_o[u]),
      .rsp_ready_i         (tex_rsp_ready_i[u]),
      .rsp_o               (tex_rsp_o[u]),
      .desc_rd_req_valid_o (rd_req_valid[RdTexBase+2*u]),
      .desc_rd_req_ready_i (rd_req_ready[RdTexBase+2*u]),
      .desc_rd_req_o       (rd_req[RdTexBase+2*u]),
      .desc_rd_rsp_valid_i (rd_rsp_valid[RdTexBase+2*u]),
      .desc_rd_rsp_ready_o (rd_rsp_ready[RdTexBase+2*u]),
      .desc_rd_rsp_i       (rd_rsp[RdTexBase+2*u]),
      .desc_rd_room_i      (rd_room[RdTexBase+2*u]),
      .line_rd_req_valid_o (rd_req_valid[RdTexBase+2*u+1]),
      .line_rd_req_ready_i (rd_req_ready[RdTexBase+2*u+1]),
      .line_rd_req_o       (rd_req[RdTexBase+2*u+1]),
      .line_rd_rsp_valid_i (rd_rsp_valid[RdTexBase+2*u+1]),
      .line_rd_rsp_ready_o (rd_rsp_ready[RdTexBase+2*u+1]),
      .line_rd_rsp_i       (rd_rsp[RdTexBase+2*u+1]),
      .line_rd_room_i      (rd_room[RdTexBase+2*u+1]),
      .fault_o             (fault[FaultTexBase+u]),
      .texel_cnt_valid_o   (texel_cnt_valid[u]),
      .texel_cnt_ctx_o     (texel_cnt_ctx[u]),
      .texel_cnt_o         (texel_cnt[u])
    );
  end

  // ASSERTIONS
  // The rasterizer only works on the slot that the scheduler holds in RASTER.
  `CHR_ASSERT(raster_slot_in_raster, raster_go |-> slot_state[raster_slot] == SLOT_RASTER)
  `CHR_ASSERT(prim_only_while_raster, prim_valid && prim.kind == PRIM_TRI |-> raster_go)

endmodule
