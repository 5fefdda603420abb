// Texture cache of one texture unit: 32 KiB of 64-byte lines, 8 ways by 64 sets.
module chr_tex_cache
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    /* verilator lint_off UNUSEDSIGNAL */  // only the way mask and miss share are read
    input ctx_cfg_t [NumContexts-1:0] cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NumContexts-1:0] ctx_halt_i,
    input logic                       tex_pass_valid_i,
    input ctx_t                       tex_pass_ctx_i,

    // LEVEL STEPS
    input  logic      step_valid_i,
    output logic      step_ready_o,
    input  tex_step_t step_i,

    // TEXELS
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output tex_data_t out_o,

    // LINE READ CLIENT
    output logic        line_rd_req_valid_o,
    input  logic        line_rd_req_ready_i,
    output mem_rd_req_t line_rd_req_o,
    input  logic        line_rd_rsp_valid_i,
    output logic        line_rd_rsp_ready_o,
    input  mem_rd_rsp_t line_rd_rsp_i
);

  `include "chr_assert.svh"

  // INVALIDATION
  // A context's lines are dropped when a pass starts and when its halt ends.
  logic [NumContexts-1:0] halt_q;
  logic [NumContexts-1:0] invalidate;
  logic [NumContexts-1:0][7:0] way_mask;
  logic [NumContexts-1:0][6:0] miss_share;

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
      way_mask[c] = cfg_i[c].way_mask;
      miss_share[c] = cfg_i[c].miss_share;
    end
  end

  // SPLIT
  logic split_valid;
  logic split_ready;
  ctx_t split_ctx;
  tex_sub_t split;

  chr_tex_cache_split u_split (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (step_valid_i),
      .in_ready_o (step_ready_o),
      .in_i       (step_i),
      .out_valid_o(split_valid),
      .out_ready_i(split_ready),
      .out_ctx_o  (split_ctx),
      .out_o      (split)
  );

  // QUEUES AHEAD OF THE TAG STAGE
  logic [NumContexts-1:0] in_push_ready;
  logic [NumContexts-1:0] in_valid;
  tex_sub_t [NumContexts-1:0] in_head;
  logic [NumContexts-1:0] in_pop;

  assign split_ready = split_valid && in_push_ready[split_ctx];

  for (genvar c = 0; c < NumContexts; c++) begin : g_in_queue
    /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed
    logic [$clog2(TexInDepth+1)-1:0] count;
    logic full;
    /* verilator lint_on UNUSEDSIGNAL */

    chr_fifo #(
        .Width ($bits(tex_sub_t)),
        .Depth (TexInDepth),
        .UseRam(1'b0)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(split_valid && (split_ctx == ctx_t'(c))),
        .push_ready_o(in_push_ready[c]),
        .push_data_i (split),
        .pop_valid_o (in_valid[c]),
        .pop_ready_i (in_pop[c]),
        .pop_data_o  (in_head[c]),
        .count_o     (count),
        .full_o      (full)
    );
  end

  // MISS TRACKER
  logic [TexBanks-1:0] bank_free;
  logic [NumContexts-1:0][MissCountWidth-1:0] miss_count;
  logic [TexBanks-1:0] alloc_valid;
  ctx_t alloc_ctx;
  line_addr_t [TexBanks-1:0] alloc_line;
  logic [TexBanks-1:0][LineIdxWidth-1:0] alloc_slot;
  logic fill_we;
  logic [BankWidth-1:0] fill_bank;
  logic [BeatWidth-1:0] fill_beat;
  logic [LineIdxWidth-1:0] fill_slot;
  logic [AxiDataWidth-1:0] fill_data;
  logic done_valid;
  logic [BankWidth-1:0] done_bank;
  logic [LineIdxWidth-1:0] done_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // the owner is kept with the line
  ctx_t done_ctx;
  logic [TexBanks-1:0][MissPerBank-1:0] entry_busy;
  logic [TexBanks-1:0][$clog2(MissPerBank)-1:0] alloc_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic done_err;

  chr_tex_cache_miss u_miss (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid),
      .alloc_ctx_i  (alloc_ctx),
      .alloc_line_i (alloc_line),
      .alloc_slot_i (alloc_slot),
      .bank_free_o  (bank_free),
      .alloc_entry_o(alloc_entry),
      .ctx_count_o  (miss_count),
      .entry_busy_o (entry_busy),
      .req_valid_o  (line_rd_req_valid_o),
      .req_ready_i  (line_rd_req_ready_i),
      .req_o        (line_rd_req_o),
      .rsp_valid_i  (line_rd_rsp_valid_i),
      .rsp_ready_o  (line_rd_rsp_ready_o),
      .rsp_i        (line_rd_rsp_i),
      .fill_we_o    (fill_we),
      .fill_bank_o  (fill_bank),
      .fill_beat_o  (fill_beat),
      .fill_slot_o  (fill_slot),
      .fill_data_o  (fill_data),
      .done_valid_o (done_valid),
      .done_bank_o  (done_bank),
      .done_slot_o  (done_slot),
      .done_ctx_o   (done_ctx),
      .done_err_o   (done_err)
  );

  // TAG STAGE
  logic [NumContexts-1:0] step_room;
  logic push_valid;
  ctx_t push_ctx;
  tex_ref_t push;
  logic [AgeWidth-1:0] age_now;
  logic [TexBanks-1:0] unpin_valid;
  logic [TexBanks-1:0][LineIdxWidth-1:0] unpin_slot;
  logic [TexBanks-1:0][TexLinesPerBank-1:0] present;

  chr_tex_cache_tag u_tag (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .way_mask_i   (way_mask),
      .miss_share_i (miss_share),
      .invalidate_i (invalidate),
      .head_valid_i (in_valid),
      .head_i       (in_head),
      .head_pop_o   (in_pop),
      .step_room_i  (step_room),
      .push_valid_o (push_valid),
      .push_ctx_o   (push_ctx),
      .push_o       (push),
      .age_now_o    (age_now),
      .bank_free_i  (bank_free),
      .miss_count_i (miss_count),
      .alloc_valid_o(alloc_valid),
      .alloc_ctx_o  (alloc_ctx),
      .alloc_line_o (alloc_line),
      .alloc_slot_o (alloc_slot),
      .done_valid_i (done_valid),
      .done_bank_i  (done_bank),
      .done_slot_i  (done_slot),
      .done_err_i   (done_err),
      .unpin_valid_i(unpin_valid),
      .unpin_slot_i (unpin_slot),
      .present_o    (present)
  );

  // QUEUES AHEAD OF THE DATA STAGE
  logic [NumContexts-1:0] ref_valid;
  tex_ref_t [NumContexts-1:0] ref_head;
  logic [NumContexts-1:0] ref_pop;

  for (genvar c = 0; c < NumContexts; c++) begin : g_step_queue
    /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed
    logic [$clog2(TexStepDepth+1)-1:0] count;
    logic full;
    /* verilator lint_on UNUSEDSIGNAL */

    chr_fifo #(
        .Width ($bits(tex_ref_t)),
        .Depth (TexStepDepth),
        .UseRam(1'b0)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid && (push_ctx == ctx_t'(c))),
        .push_ready_o(step_room[c]),
        .push_data_i (push),
        .pop_valid_o (ref_valid[c]),
        .pop_ready_i (ref_pop[c]),
        .pop_data_o  (ref_head[c]),
        .count_o     (count),
        .full_o      (full)
    );
  end

  // DATA STAGE
  chr_tex_cache_data u_data (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (ref_valid),
      .head_i       (ref_head),
      .head_pop_o   (ref_pop),
      .present_i    (present),
      .age_now_i    (age_now),
      .unpin_valid_o(unpin_valid),
      .unpin_slot_o (unpin_slot),
      .fill_we_i    (fill_we),
      .fill_bank_i  (fill_bank),
      .fill_beat_i  (fill_beat),
      .fill_slot_i  (fill_slot),
      .fill_data_i  (fill_data),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_o        (out_o)
  );

  // ASSERTIONS
  `CHR_ASSERT(step_stable, step_valid_i && !step_ready_o |=> step_valid_i && $stable(step_i))
  `CHR_ASSERT(out_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `CHR_ASSERT(line_req_stable,
              line_rd_req_valid_o && !line_rd_req_ready_i |=> line_rd_req_valid_o && $stable
              (line_rd_req_o))
  `CHR_ASSERT(step_queue_push_has_room, push_valid |-> step_room[push_ctx])
  `CHR_ASSERT_KNOWN(step_valid_known, step_valid_i)
  `CHR_ASSERT_KNOWN(line_rsp_valid_known, line_rd_rsp_valid_i)
  `CHR_ASSERT_KNOWN(pass_valid_known, tex_pass_valid_i)

endmodule
