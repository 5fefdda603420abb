// Address unit of a texture unit: descriptors, LOD, probes and texel addresses per quad.
module chr_tex_addr
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic  [NumContexts-1:0] ctx_halt_i,
    input logic  [NumContexts-1:0] ctx_exempt_i,
    input logic                    tex_pass_valid_i,
    input ctx_t                    tex_pass_ctx_i,
    input addr_t                   tex_pass_desc_i,

    // REQUESTS
    input  logic       req_valid_i,
    output tex_ready_t req_ready_o,
    input  tex_req_t   req_i,

    // LEVEL STEPS
    output logic                   step_valid_o,
    input  logic                   step_ready_i,
    output tex_step_t              step_o,
    input  logic [NumContexts-1:0] step_free_i,  // the cache took a step out of its queue

    // DESCRIPTOR READ CLIENT
    output logic                          desc_rd_req_valid_o,
    input  logic                          desc_rd_req_ready_i,
    output mem_rd_req_t                   desc_rd_req_o,
    input  logic                          desc_rd_rsp_valid_i,
    output logic                          desc_rd_rsp_ready_o,
    input  mem_rd_rsp_t                   desc_rd_rsp_i,
    input  logic        [NumContexts-1:0] desc_rd_room_i,  // the port takes a read of the context

    output fault_evt_t       fault_o,
    output logic             texel_cnt_valid_o,
    output ctx_t             texel_cnt_ctx_o,
    output logic       [TexelCntWidth-1:0] texel_cnt_o
);

  `include "chr_assert.svh"

  localparam int unsigned ReqDepth = 16;  // requests per context ahead of the lookup
  localparam int unsigned ReqPtrWidth = $clog2(ReqDepth);
  localparam int unsigned ReqCountWidth = $clog2(ReqDepth + 1);
  localparam int unsigned CoordDepth = 32;  // requests per context waiting for their level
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

  // INVALIDATION AND EXEMPTION
  logic [NumContexts-1:0] halt_q;
  logic [NumContexts-1:0] exempt_q;
  logic [NumContexts-1:0] invalidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q   <= '0;
      exempt_q <= '0;
    end else begin
      halt_q   <= ctx_halt_i;
      exempt_q <= ctx_exempt_i;
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      invalidate[c] = (tex_pass_valid_i && (tex_pass_ctx_i == ctx_t'(c))) ||
          (halt_q[c] && !ctx_halt_i[c]);
    end
  end

  // F0: INPUT REGISTER
  logic f0_valid_d;
  logic f0_valid_q;
  tex_req_t f0_req_d;
  tex_req_t f0_req_q;
  logic f0_move;
  logic f0_take;
  logic [NumContexts-1:0] queue_push_ready;
  logic [NumContexts-1:0] queue_room;

  // A request is taken only while its queue has room for it besides the one in F0, so F0
  // never waits and no context holds the port for another.
  assign f0_move = f0_valid_q;

  // Requests are refused in reset and in the first clock after it.
  logic accepting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepting_q <= 1'b0;
    end else begin
      accepting_q <= 1'b1;
    end
  end

  assign req_ready_o = accepting_q ? queue_room : '0;
  assign f0_take = req_valid_i && req_ready_o[req_i.ctx];

  always_comb begin
    f0_valid_d = f0_valid_q;
    f0_req_d   = f0_req_q;
    if (f0_move) begin
      f0_valid_d = 1'b0;
    end
    if (f0_take) begin
      f0_valid_d = 1'b1;
      f0_req_d   = req_i;
    end
  end

  // REQUEST QUEUES, ONE PER CONTEXT
  // A context whose oldest request waits for its descriptor holds only its
  // own queue, so other contexts go on. The requests wait in one memory,
  // and only their descriptor indices are kept in registers for the lookup.
  logic [NumContexts-1:0][ReqPtrWidth-1:0] write_ptr_d;
  logic [NumContexts-1:0][ReqPtrWidth-1:0] write_ptr_q;
  logic [NumContexts-1:0][ReqPtrWidth-1:0] read_ptr_d;
  logic [NumContexts-1:0][ReqPtrWidth-1:0] read_ptr_q;
  logic [NumContexts-1:0][ReqCountWidth-1:0] count_d;
  logic [NumContexts-1:0][ReqCountWidth-1:0] count_q;
  logic [NumContexts-1:0][ReqDepth-1:0][7:0] queued_index_d;
  logic [NumContexts-1:0][ReqDepth-1:0][7:0] queued_index_q;
  logic [NumContexts-1:0] head_valid;
  logic [NumContexts-1:0][7:0] head_index;
  logic [NumContexts-1:0] head_pop;
  logic issue;
  logic [CtxWidth-1:0] issue_ctx;
  /* verilator lint_off UNUSEDSIGNAL */  // the descriptor index is used up by the lookup
  tex_req_t f1_req;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    count_d = count_q;
    queued_index_d = queued_index_q;
    for (int c = 0; c < NumContexts; c++) begin
      logic [ReqCountWidth-1:0] reserved;
      reserved = count_q[c] + ReqCountWidth'(f0_valid_q && (f0_req_q.ctx == ctx_t'(c)));
      queue_push_ready[c] = (count_q[c] != ReqCountWidth'(ReqDepth));
      queue_room[c] = (reserved < ReqCountWidth'(ReqDepth));
      head_valid[c] = (count_q[c] != '0);
      head_index[c] = queued_index_q[c][read_ptr_q[c]];
      if (f0_move && (f0_req_q.ctx == ctx_t'(c))) begin
        queued_index_d[c][write_ptr_q[c]] = f0_req_q.desc;
        write_ptr_d[c] = write_ptr_q[c] + 1'b1;
      end
      if (head_pop[c]) begin
        read_ptr_d[c] = read_ptr_q[c] + 1'b1;
      end
      count_d[c] = count_q[c] + ReqCountWidth'(f0_move && (f0_req_q.ctx == ctx_t'(c))) -
          ReqCountWidth'(head_pop[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
    end
  end

  // Indices are not reset
  always_ff @(posedge clk_i) begin
    queued_index_q <= queued_index_d;
  end

  chr_ram_1r1w #(
      .Width($bits(tex_req_t)),
      .Depth(NumContexts * ReqDepth)
  ) u_requests (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (issue),
      .raddr_i({issue_ctx, read_ptr_q[issue_ctx]}),
      .rdata_o(f1_req),
      .we_i   (f0_move),
      .waddr_i({f0_req_q.ctx, write_ptr_q[f0_req_q.ctx]}),
      .wdata_i(f0_req_q)
  );

  // DESCRIPTOR LOOKUP AND ISSUE
  logic [NumContexts-1:0] lookup_valid;
  logic [NumContexts-1:0][7:0] lookup_index;
  logic [NumContexts-1:0] hit;
  logic [NumContexts-1:0][DescIdxWidth-1:0] hit_entry;
  logic [NumContexts-1:0] issue_req;
  logic [NumContexts-1:0] issue_gnt;
  logic [NumContexts-1:0] credit;
  logic [NumContexts-1:0][CoordCountWidth-1:0] coord_count;
  logic f1_valid_q;
  logic f2_valid_q;
  logic f3_valid_q;
  ctx_t f1_ctx_q;
  tex_coord_t f2_coord_q;
  tex_coord_t f3_coord_q;

  // Each context has its own coordinate and level queues, and admission
  // counts only its own requests, so a context whose steps wait in the cache
  // holds back none of the others.
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      logic [CoordCountWidth+1:0] taken;
      taken = (CoordCountWidth + 2)'(coord_count[c]) +
          (CoordCountWidth + 2)'(f1_valid_q && (f1_ctx_q == ctx_t'(c))) +
          (CoordCountWidth + 2)'(f2_valid_q && (f2_coord_q.ctx == ctx_t'(c))) +
          (CoordCountWidth + 2)'(f3_valid_q && (f3_coord_q.ctx == ctx_t'(c)));
      credit[c] = taken < (CoordCountWidth + 2)'(CoordDepth);
      lookup_valid[c] = head_valid[c] && !ctx_halt_i[c];
      lookup_index[c] = head_index[c];
      issue_req[c] = credit[c] && head_valid[c] && (ctx_halt_i[c] || hit[c]);
    end
  end

  assign issue = (issue_req != '0);
  assign head_pop = issue_gnt;

  chr_rr_arb #(
      .N(NumContexts)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (issue_req),
      .accept_i (issue),
      .gnt_o    (issue_gnt),
      .gnt_idx_o(issue_ctx)
  );

  fault_evt_t desc_fault;
  logic level_we;
  logic [DescIdxWidth+LevelWidth-1:0] level_waddr;
  logic [LevelOffWidth-1:0] level_wdata;
  logic level_re;
  logic [DescIdxWidth+LevelWidth-1:0] level_raddr;
  logic [LevelOffWidth-1:0] level_rdata;
  logic release_entry;
  logic [DescIdxWidth-1:0] release_index;
  logic bad;
  tex_desc_t desc;

  // F1: ISSUED REQUEST, READ FROM THE QUEUE MEMORY
  logic f1_halted_q;
  logic [DescIdxWidth-1:0] f1_entry_q;

  always_ff @(posedge clk_i) begin
    if (issue) begin
      f1_halted_q <= ctx_halt_i[issue_ctx];
      f1_entry_q  <= hit_entry[issue_ctx];
      f1_ctx_q    <= ctx_t'(issue_ctx);
    end
  end

  chr_tex_addr_desc u_desc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .invalidate_i    (invalidate),
      .exempt_i        (exempt_q),
      .tex_pass_valid_i(tex_pass_valid_i),
      .tex_pass_ctx_i  (tex_pass_ctx_i),
      .tex_pass_desc_i (tex_pass_desc_i),
      .lookup_valid_i  (lookup_valid),
      .lookup_index_i  (lookup_index),
      .hit_o           (hit),
      .entry_o         (hit_entry),
      .issue_i         (issue && !ctx_halt_i[issue_ctx]),
      .issue_entry_i   (hit_entry[issue_ctx]),
      .release_i       (release_entry),
      .release_entry_i (release_index),
      .read_entry_i    (f1_entry_q),
      .bad_o           (bad),
      .desc_o          (desc),
      .level_we_o      (level_we),
      .level_waddr_o   (level_waddr),
      .level_wdata_o   (level_wdata),
      .rd_req_valid_o  (desc_rd_req_valid_o),
      .rd_req_ready_i  (desc_rd_req_ready_i),
      .rd_req_o        (desc_rd_req_o),
      .rd_rsp_valid_i  (desc_rd_rsp_valid_i),
      .rd_rsp_ready_o  (desc_rd_rsp_ready_o),
      .rd_rsp_i        (desc_rd_rsp_i),
      .rd_room_i       (desc_rd_room_i),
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

  // F2: FIXED-POINT COORDINATES
  tex_coord_t f2_coord_d;
  logic f2_explicit_q;
  logic signed [15:0] f2_lod_q;

  always_comb begin
    f2_coord_d.ctx   = f1_req.ctx;
    f2_coord_d.tag   = f1_req.tag;
    f2_coord_d.zero  = f1_halted_q || bad;
    f2_coord_d.holds_entry = !f1_halted_q;
    f2_coord_d.entry = f1_entry_q;
    f2_coord_d.desc  = f1_halted_q ? '0 : desc;
    for (int p = 0; p < 4; p++) begin
      f2_coord_d.s[p] = to_fixed(f1_req.s[p]);
      f2_coord_d.t[p] = to_fixed(f1_req.t[p]);
    end
    f2_coord_d.ds = '0;
    f2_coord_d.dt = '0;
  end

  // F3: QUAD DIFFERENCES FOR THE PROBES
  tex_coord_t f3_coord_d;
  logic f3_explicit_q;
  logic signed [15:0] f3_lod_q;

  always_comb begin
    f3_coord_d = f2_coord_q;
    for (int a = 0; a < 2; a++) begin
      f3_coord_d.ds[a] = DiffWidth'($signed(f2_coord_q.s[a+1])) -
          DiffWidth'($signed(f2_coord_q.s[0]));
      f3_coord_d.dt[a] = DiffWidth'($signed(f2_coord_q.t[a+1])) -
          DiffWidth'($signed(f2_coord_q.t[0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f0_valid_q <= 1'b0;
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
    end else begin
      f0_valid_q <= f0_valid_d;
      f1_valid_q <= issue;
      f2_valid_q <= f1_valid_q;
      f3_valid_q <= f2_valid_q;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    f0_req_q      <= f0_req_d;
    f2_coord_q    <= f2_coord_d;
    f2_explicit_q <= f1_req.explicit_lod;
    f2_lod_q      <= f1_req.lod;
    f3_coord_q    <= f3_coord_d;
    f3_explicit_q <= f2_explicit_q;
    f3_lod_q      <= f2_lod_q;
  end

  // LOD PIPELINE
  logic lod_valid;
  ctx_t lod_ctx;
  tex_lod_t lod;

  chr_tex_addr_lod u_lod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (f3_valid_q),
      .ctx_i      (f3_coord_q.ctx),
      .zero_i     (f3_coord_q.zero),
      .explicit_i (f3_explicit_q),
      .lod_i      (f3_lod_q),
      .desc_i     (f3_coord_q.desc),
      .ds_i       (f3_coord_q.ds),
      .dt_i       (f3_coord_q.dt),
      .valid_o    (lod_valid),
      .ctx_o      (lod_ctx),
      .lod_o      (lod),
      .cnt_valid_o(texel_cnt_valid_o),
      .cnt_ctx_o  (texel_cnt_ctx_o),
      .cnt_o      (texel_cnt_o)
  );

  // QUEUES PER CONTEXT
  // A request's coordinates wait while its level is chosen. Admission counts
  // the coordinate queue, so neither queue can overflow.
  logic [NumContexts-1:0] coord_push_ready;
  logic [NumContexts-1:0] coord_valid;
  tex_coord_t [NumContexts-1:0] coord_head;
  logic [NumContexts-1:0] lod_push_ready;
  logic [NumContexts-1:0] lod_head_valid;
  tex_lod_t [NumContexts-1:0] lod_head;
  logic [NumContexts-1:0] head_done;

  for (genvar c = 0; c < NumContexts; c++) begin : g_queue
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
        .push_valid_i(f3_valid_q && (f3_coord_q.ctx == ctx_t'(c))),
        .push_ready_o(coord_push_ready[c]),
        .push_data_i (f3_coord_q),
        .pop_valid_o (coord_valid[c]),
        .pop_ready_i (head_done[c]),
        .pop_data_o  (coord_head[c]),
        .count_o     (coord_count[c]),
        .full_o      (coord_full)
    );

    chr_fifo #(
        .Width ($bits(tex_lod_t)),
        .Depth (CoordDepth),
        .UseRam(1'b0)
    ) u_lod_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(lod_valid && (lod_ctx == ctx_t'(c))),
        .push_ready_o(lod_push_ready[c]),
        .push_data_i (lod),
        .pop_valid_o (lod_head_valid[c]),
        .pop_ready_i (head_done[c]),
        .pop_data_o  (lod_head[c]),
        .count_o     (lod_count),
        .full_o      (lod_full)
    );

    `CHR_ASSERT(coord_push_has_room, f3_valid_q && (f3_coord_q.ctx == ctx_t'(c)) |-> coord_push_ready[c])
    `CHR_ASSERT(lod_push_has_room, lod_valid && (lod_ctx == ctx_t'(c)) |-> lod_push_ready[c])
    `CHR_ASSERT(lod_follows_coord, lod_head_valid[c] |-> coord_valid[c])
  end

  always_comb begin
    release_entry = 1'b0;
    release_index = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (head_done[c]) begin
        release_entry = coord_head[c].holds_entry;
        release_index = coord_head[c].entry;
      end
    end
  end

  // TEXEL SELECTION
  chr_tex_addr_texel u_texel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (coord_valid & lod_head_valid),
      .coord_i      (coord_head),
      .lod_i        (lod_head),
      .head_pop_o   (head_done),
      .level_re_o   (level_re),
      .level_raddr_o(level_raddr),
      .level_rdata_i(level_rdata),
      .step_valid_o (step_valid_o),
      .step_ready_i (step_ready_i),
      .step_o       (step_o),
      .step_free_i  (step_free_i)
  );

  // ASSERTIONS
  `CHR_ASSERT(one_issue, $onehot0(issue_gnt))
  `CHR_ASSERT(input_to_own_queue, f0_move |-> queue_push_ready[f0_req_q.ctx])
  `CHR_ASSERT(one_head_done, $onehot0(head_done))
  `CHR_ASSERT(step_always_taken, step_valid_o |-> step_ready_i)
  `CHR_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `CHR_ASSERT_KNOWN(step_valid_known, step_valid_o)

endmodule
