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
  output logic [NumTexUnits-1:0]              tex_req_ready_o,
  input  tex_req_t [NumTexUnits-1:0]          tex_req_i,
  output logic [NumTexUnits-1:0]              tex_rsp_valid_o,
  input  logic [NumTexUnits-1:0]              tex_rsp_ready_i,
  output tex_rsp_t [NumTexUnits-1:0]          tex_rsp_o,

  // INTERRUPTS
  output logic [NumContexts-1:0]              irq_o
);

endmodule
