// Address unit of a texture unit: descriptors, LOD and texel addresses per quad.
module chr_tex_addr
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic  [NumContexts-1:0] ctx_halt_i,
    input logic                    tex_pass_valid_i,
    input ctx_t                    tex_pass_ctx_i,
    input addr_t                   tex_pass_desc_i,

    // REQUESTS
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  tex_req_t req_i,

    // LEVEL STEPS
    output logic      step_valid_o,
    input  logic      step_ready_i,
    output tex_step_t step_o,

    // DESCRIPTOR READ CLIENT
    output logic        desc_rd_req_valid_o,
    input  logic        desc_rd_req_ready_i,
    output mem_rd_req_t desc_rd_req_o,
    input  logic        desc_rd_rsp_valid_i,
    output logic        desc_rd_rsp_ready_o,
    input  mem_rd_rsp_t desc_rd_rsp_i,

    output fault_evt_t       fault_o,
    output logic             texel_cnt_valid_o,
    output ctx_t             texel_cnt_ctx_o,
    output logic       [TexelCntWidth-1:0] texel_cnt_o
);

  `include "chr_assert.svh"

  localparam int unsigned CoordDepth = 16;
  localparam int unsigned CoordCountWidth = $clog2(CoordDepth + 1);

  // FP32 TO SIGNED 16.16, ROUNDED DOWN
  // The mantissa is negated before the shift, so the arithmetic shift right
  // rounds down without a second add after it.
  function automatic logic [31:0] to_fixed(input logic [31:0] value);
    logic sign;
    logic [7:0] exponent;
    logic [31:0] signed_mant;
    int shift;
    sign = value[31];
    exponent = value[30:23];
    signed_mant = {8'd0, 1'b1, value[22:0]};
    if (sign) begin
      signed_mant = -signed_mant;
    end
    if (exponent == 8'd0 || (exponent == 8'd255 && value[22:0] != '0)) begin
      return '0;
    end
    shift = int'(exponent) - 134;
    if (shift >= 8) begin
      return sign ? 32'h8000_0000 : 32'h7FFF_FFFF;
    end
    if (shift >= 0) begin
      return signed_mant << shift;
    end
    if (shift > -25) begin
      return 32'($signed(signed_mant) >>> (-shift));
    end
    return {32{sign}};
  endfunction

  // INVALIDATION
  logic [NumContexts-1:0] halt_q;
  logic [NumContexts-1:0] invalidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= '0;
    end else begin
      halt_q <= ctx_halt_i;
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      invalidate[c] = (tex_pass_valid_i && (tex_pass_ctx_i == ctx_t'(c))) ||
          (halt_q[c] && !ctx_halt_i[c]);
    end
  end

  // F0: REQUEST AND DESCRIPTOR LOOKUP
  // A request waits here while its descriptor is fetched, so requests leave
  // in order.
  logic f0_valid_d;
  logic f0_valid_q;
  tex_req_t f0_req_d;
  tex_req_t f0_req_q;
  logic halted;
  logic hit;
  logic [DescIdxWidth-1:0] entry;
  logic bad;
  tex_desc_t desc;
  logic credit;
  logic go;
  logic pipe_empty;
  logic [CoordCountWidth-1:0] coord_count;
  logic f1_valid_q;

  assign halted = ctx_halt_i[f0_req_q.ctx];
  assign credit = (32'(coord_count) + 32'(f1_valid_q)) < CoordDepth;
  assign go = f0_valid_q && (halted || hit) && credit;
  // Requests are refused in reset and in the first clock after it.
  logic accepting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepting_q <= 1'b0;
    end else begin
      accepting_q <= 1'b1;
    end
  end

  assign req_ready_o = accepting_q && (!f0_valid_q || go);

  always_comb begin
    f0_valid_d = f0_valid_q;
    f0_req_d   = f0_req_q;
    if (go) begin
      f0_valid_d = 1'b0;
    end
    if (req_valid_i && req_ready_o) begin
      f0_valid_d = 1'b1;
      f0_req_d   = req_i;
    end
  end

  fault_evt_t desc_fault;
  logic level_we;
  logic [DescIdxWidth+LevelWidth-1:0] level_waddr;
  logic [LevelOffWidth-1:0] level_wdata;
  logic level_re;
  logic [DescIdxWidth+LevelWidth-1:0] level_raddr;
  logic [LevelOffWidth-1:0] level_rdata;

  chr_tex_addr_desc u_desc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .invalidate_i    (invalidate),
      .tex_pass_valid_i(tex_pass_valid_i),
      .tex_pass_ctx_i  (tex_pass_ctx_i),
      .tex_pass_desc_i (tex_pass_desc_i),
      .lookup_valid_i  (f0_valid_q && !halted),
      .lookup_ctx_i    (f0_req_q.ctx),
      .lookup_index_i  (f0_req_q.desc),
      .lookup_take_i   (go),
      .hit_o           (hit),
      .entry_o         (entry),
      .bad_o           (bad),
      .desc_o          (desc),
      .pipe_empty_i    (pipe_empty),
      .level_we_o      (level_we),
      .level_waddr_o   (level_waddr),
      .level_wdata_o   (level_wdata),
      .rd_req_valid_o  (desc_rd_req_valid_o),
      .rd_req_ready_i  (desc_rd_req_ready_i),
      .rd_req_o        (desc_rd_req_o),
      .rd_rsp_valid_i  (desc_rd_rsp_valid_i),
      .rd_rsp_ready_o  (desc_rd_rsp_ready_o),
      .rd_rsp_i        (desc_rd_rsp_i),
      .fault_o         (desc_fault)
  );

  assign fault_o = desc_fault;

  chr_ram_1r1w #(
      .Width(LevelOffWidth),
      .Depth(DescEntries * MaxLevels)
  ) u_levels (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (level_re),
      .raddr_i(level_raddr),
      .rdata_o(level_rdata),
      .we_i   (level_we),
      .waddr_i(level_waddr),
      .wdata_i(level_wdata)
  );

  // F1: FIXED-POINT COORDINATES
  logic f1_valid_d;
  tex_coord_t f1_coord_d;
  tex_coord_t f1_coord_q;
  logic f1_explicit_d;
  logic f1_explicit_q;
  logic signed [15:0] f1_lod_d;
  logic signed [15:0] f1_lod_q;

  assign f1_valid_d = go;
  assign f1_explicit_d = f0_req_q.explicit_lod;
  assign f1_lod_d = f0_req_q.lod;

  always_comb begin
    f1_coord_d.ctx   = f0_req_q.ctx;
    f1_coord_d.tag   = f0_req_q.tag;
    f1_coord_d.zero  = halted || bad;
    f1_coord_d.entry = entry;
    f1_coord_d.desc  = halted ? '0 : desc;
    for (int p = 0; p < 4; p++) begin
      f1_coord_d.s[p] = to_fixed(f0_req_q.s[p]);
      f1_coord_d.t[p] = to_fixed(f0_req_q.t[p]);
    end
    f1_coord_d.ds = '0;
    f1_coord_d.dt = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f0_valid_q <= 1'b0;
      f1_valid_q <= 1'b0;
    end else begin
      f0_valid_q <= f0_valid_d;
      f1_valid_q <= f1_valid_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    f0_req_q      <= f0_req_d;
    f1_coord_q    <= f1_coord_d;
    f1_explicit_q <= f1_explicit_d;
    f1_lod_q      <= f1_lod_d;
  end

  // LOD PIPELINE
  logic lod_valid;
  tex_lod_t lod;

  chr_tex_addr_lod u_lod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (f1_valid_q),
      .ctx_i      (f1_coord_q.ctx),
      .zero_i     (f1_coord_q.zero),
      .explicit_i (f1_explicit_q),
      .lod_i      (f1_lod_q),
      .desc_i     (f1_coord_q.desc),
      .s_i        (f1_coord_q.s[2:0]),
      .t_i        (f1_coord_q.t[2:0]),
      .valid_o    (lod_valid),
      .lod_o      (lod),
      .cnt_valid_o(texel_cnt_valid_o),
      .cnt_ctx_o  (texel_cnt_ctx_o),
      .cnt_o      (texel_cnt_o)
  );

  // QUEUES
  // A request's coordinates wait while its level is chosen. Admission counts
  // the coordinate queue, so neither queue can overflow.
  logic coord_push_ready;
  logic coord_valid;
  tex_coord_t coord_head;
  logic lod_push_ready;
  logic lod_head_valid;
  tex_lod_t lod_head;
  logic head_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy and fullness are covered by credit
  logic coord_full;
  logic [CoordCountWidth-1:0] lod_count;
  logic lod_full;
  /* verilator lint_on UNUSEDSIGNAL */

  chr_fifo #(
      .Width ($bits(tex_coord_t)),
      .Depth (CoordDepth),
      .UseRam(1'b1)
  ) u_coord (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(f1_valid_q),
      .push_ready_o(coord_push_ready),
      .push_data_i (f1_coord_q),
      .pop_valid_o (coord_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (coord_head),
      .count_o     (coord_count),
      .full_o      (coord_full)
  );

  chr_fifo #(
      .Width ($bits(tex_lod_t)),
      .Depth (CoordDepth),
      .UseRam(1'b0)
  ) u_lod_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(lod_valid),
      .push_ready_o(lod_push_ready),
      .push_data_i (lod),
      .pop_valid_o (lod_head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (lod_head),
      .count_o     (lod_count),
      .full_o      (lod_full)
  );

  // TEXEL SELECTION
  logic texel_busy;

  chr_tex_addr_texel u_texel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (coord_valid && lod_head_valid),
      .coord_i      (coord_head),
      .lod_i        (lod_head),
      .head_pop_o   (head_pop),
      .level_re_o   (level_re),
      .level_raddr_o(level_raddr),
      .level_rdata_i(level_rdata),
      .step_valid_o (step_valid_o),
      .step_ready_i (step_ready_i),
      .step_o       (step_o),
      .busy_o       (texel_busy)
  );

  assign pipe_empty = !f1_valid_q && (coord_count == '0) && !texel_busy;

  // ASSERTIONS
  `CHR_ASSERT(coord_push_has_room, f1_valid_q |-> coord_push_ready)
  `CHR_ASSERT(lod_push_has_room, lod_valid |-> lod_push_ready)
  `CHR_ASSERT(lod_follows_coord, lod_head_valid |-> coord_valid)
  `CHR_ASSERT(request_stable, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  `CHR_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `CHR_ASSERT_KNOWN(step_valid_known, step_valid_o)

endmodule
