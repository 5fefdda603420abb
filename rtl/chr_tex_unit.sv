// One texture unit: address unit, cache and filter.
module chr_tex_unit
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input ctx_cfg_t [NumContexts-1:0] cfg_i,
    input logic     [NumContexts-1:0] ctx_halt_i,
    input logic                       tex_pass_valid_i,
    input ctx_t                       tex_pass_ctx_i,
    input addr_t                      tex_pass_desc_i,
    input logic     [NumContexts-1:0] ctx_exempt_i,

    // REQUEST AND RETURN
    input  logic     req_valid_i,
    output tex_ready_t req_ready_o,
    input  tex_req_t req_i,
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output tex_rsp_t rsp_o,

    // DESCRIPTOR READ CLIENT
    output logic                   desc_rd_req_valid_o,
    input  logic                   desc_rd_req_ready_i,
    output mem_rd_req_t            desc_rd_req_o,
    input  logic                   desc_rd_rsp_valid_i,
    output logic                   desc_rd_rsp_ready_o,
    input  mem_rd_rsp_t            desc_rd_rsp_i,
    input  logic [NumContexts-1:0] desc_rd_room_i,

    // LINE READ CLIENT
    output logic                   line_rd_req_valid_o,
    input  logic                   line_rd_req_ready_i,
    output mem_rd_req_t            line_rd_req_o,
    input  logic                   line_rd_rsp_valid_i,
    output logic                   line_rd_rsp_ready_o,
    input  mem_rd_rsp_t            line_rd_rsp_i,
    input  logic [NumContexts-1:0] line_rd_room_i,

    output fault_evt_t       fault_o,
    output logic             texel_cnt_valid_o,
    output ctx_t             texel_cnt_ctx_o,
    output logic       [TexelCntWidth-1:0] texel_cnt_o
);

  logic step_valid;
  logic step_ready;
  tex_step_t step;
  logic [NumContexts-1:0] step_free;
  logic data_valid;
  logic data_ready;
  tex_data_t data;

  chr_tex_addr u_addr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ctx_halt_i         (ctx_halt_i),
      .ctx_exempt_i       (ctx_exempt_i),
      .tex_pass_valid_i   (tex_pass_valid_i),
      .tex_pass_ctx_i     (tex_pass_ctx_i),
      .tex_pass_desc_i    (tex_pass_desc_i),
      .req_valid_i        (req_valid_i),
      .req_ready_o        (req_ready_o),
      .req_i              (req_i),
      .step_valid_o       (step_valid),
      .step_ready_i       (step_ready),
      .step_o             (step),
      .step_free_i        (step_free),
      .desc_rd_req_valid_o(desc_rd_req_valid_o),
      .desc_rd_req_ready_i(desc_rd_req_ready_i),
      .desc_rd_req_o      (desc_rd_req_o),
      .desc_rd_rsp_valid_i(desc_rd_rsp_valid_i),
      .desc_rd_rsp_ready_o(desc_rd_rsp_ready_o),
      .desc_rd_rsp_i      (desc_rd_rsp_i),
      .desc_rd_room_i     (desc_rd_room_i),
      .fault_o            (fault_o),
      .texel_cnt_valid_o  (texel_cnt_valid_o),
      .texel_cnt_ctx_o    (texel_cnt_ctx_o),
      .texel_cnt_o        (texel_cnt_o)
  );

  chr_tex_cache u_cache (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_i),
      .ctx_halt_i         (ctx_halt_i),
      .ctx_exempt_i       (ctx_exempt_i),
      .tex_pass_valid_i   (tex_pass_valid_i),
      .tex_pass_ctx_i     (tex_pass_ctx_i),
      .step_valid_i       (step_valid),
      .step_ready_o       (step_ready),
      .step_i             (step),
      .step_free_o        (step_free),
      .out_valid_o        (data_valid),
      .out_ready_i        (data_ready),
      .out_o              (data),
      .line_rd_req_valid_o(line_rd_req_valid_o),
      .line_rd_req_ready_i(line_rd_req_ready_i),
      .line_rd_req_o      (line_rd_req_o),
      .line_rd_rsp_valid_i(line_rd_rsp_valid_i),
      .line_rd_rsp_ready_o(line_rd_rsp_ready_o),
      .line_rd_rsp_i      (line_rd_rsp_i),
      .line_rd_room_i     (line_rd_room_i)
  );

  chr_tex_filter u_filter (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ctx_halt_i (ctx_halt_i),
      .in_valid_i (data_valid),
      .in_ready_o (data_ready),
      .in_i       (data),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o      (rsp_o)
  );

endmodule
