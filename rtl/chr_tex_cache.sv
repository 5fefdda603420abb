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
    input logic     [NumContexts-1:0] ctx_exempt_i,
    input logic                       tex_pass_valid_i,
    input ctx_t                       tex_pass_ctx_i,

    // LEVEL STEPS
    input  logic      step_valid_i,
    output logic      step_ready_o,
    input  tex_step_t step_i,
    output logic      [NumContexts-1:0] step_free_o,  // a step left its context's queue

    // TEXELS
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output tex_data_t out_o,

    // LINE READ CLIENT
    output logic                          line_rd_req_valid_o,
    input  logic                          line_rd_req_ready_i,
    output mem_rd_req_t                   line_rd_req_o,
    input  logic                          line_rd_rsp_valid_i,
    output logic                          line_rd_rsp_ready_o,
    input  mem_rd_rsp_t                   line_rd_rsp_i,
    input  logic        [NumContexts-1:0] line_rd_room_i  // the port takes a read of the context
);

  `include "chr_assert.svh"

  // INVALIDATION
  // A context's lines are dropped when a pass starts and when its halt ends.
  // The event is registered, as the first step of the new pass is many
  // clocks behind it.
  logic [NumContexts-1:0] halt_q;
  logic [NumContexts-1:0] exempt_q;
  logic [NumContexts-1:0] invalidate_d;
  logic [NumContexts-1:0] invalidate_q;
  way_mask_t   [NumContexts-1:0] way_mask_q;
  miss_share_t [NumContexts-1:0] miss_share_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q       <= '0;
      exempt_q     <= '0;
      invalidate_q <= '0;
    end else begin
      halt_q       <= ctx_halt_i;
      exempt_q     <= ctx_exempt_i;
      invalidate_q <= invalidate_d;
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      invalidate_d[c] = (tex_pass_valid_i && (tex_pass_ctx_i == ctx_t'(c))) ||
          (halt_q[c] && !ctx_halt_i[c]);
    end
  end

  // Way masks and miss shares are registered, as they only change between
  // passes and come from far away.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_mask_q   <= '0;
      miss_share_q <= '0;
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        way_mask_q[c]   <= cfg_i[c].way_mask;
        miss_share_q[c] <= cfg_i[c].miss_share;
      end
    end
  end

  // SPLIT AND QUEUES AHEAD OF THE TAG STAGE
  // Each context has its own step queue and split register, so a context
  // whose queue is full holds back only its own steps. The address unit
  // counts the steps it sends against each queue's free entries, so a step
  // on the port always finds room. The step queue's ready is a register,
  // which keeps the split's own ready off the port.
  logic [NumContexts-1:0] step_room_in;
  logic [NumContexts-1:0] split_in_ready;
  logic [NumContexts-1:0] split_valid;
  tex_sub_t [NumContexts-1:0] split;
  logic [NumContexts-1:0] in_push_ready;
  logic [NumContexts-1:0] in_valid;
  tex_sub_t [NumContexts-1:0] in_head;
  logic [NumContexts-1:0] in_pop;

  assign step_ready_o = step_valid_i && step_room_in[step_i.ctx];

  for (genvar c = 0; c < NumContexts; c++) begin : g_in_queue
    /* verilator lint_off UNUSEDSIGNAL */  // occupancy and context are not needed
    logic [$clog2(TexInDepth+1)-1:0] count;
    logic full;
    logic [$clog2(TexStepInDepth+1)-1:0] step_count;
    logic step_full;
    ctx_t split_ctx;
    /* verilator lint_on UNUSEDSIGNAL */
    logic step_valid;
    tex_step_t step;

    assign step_free_o[c] = step_valid && split_in_ready[c];

    chr_fifo #(
        .Width ($bits(tex_step_t)),
        .Depth (TexStepInDepth),
        .UseRam(1'b1)
    ) u_step_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(step_valid_i && (step_i.ctx == ctx_t'(c))),
        .push_ready_o(step_room_in[c]),
        .push_data_i (step_i),
        .pop_valid_o (step_valid),
        .pop_ready_i (split_in_ready[c]),
        .pop_data_o  (step),
        .count_o     (step_count),
        .full_o      (step_full)
    );

    chr_tex_cache_split u_split (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (step_valid),
        .in_ready_o (split_in_ready[c]),
        .in_i       (step),
        .out_valid_o(split_valid[c]),
        .out_ready_i(in_push_ready[c]),
        .out_ctx_o  (split_ctx),
        .out_o      (split[c])
    );

    chr_fifo #(
        .Width ($bits(tex_sub_t)),
        .Depth (TexInDepth),
        .UseRam(1'b0)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(split_valid[c]),
        .push_ready_o(in_push_ready[c]),
        .push_data_i (split[c]),
        .pop_valid_o (in_valid[c]),
        .pop_ready_i (in_pop[c]),
        .pop_data_o  (in_head[c]),
        .count_o     (count),
        .full_o      (full)
    );

    `CHR_ASSERT(split_context, split_valid[c] |-> (split_ctx == ctx_t'(c)))
  end

  // FILL RESPONSE REGISTER
  // The response comes from the memory port's queue late in the clock, so it
  // is registered before it reaches the tags. The tracker takes every beat.
  logic fill_rsp_valid_q;
  mem_rd_rsp_t fill_rsp_q;
  logic fill_rsp_ready;

  assign line_rd_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_rsp_valid_q <= 1'b0;
    end else begin
      fill_rsp_valid_q <= line_rd_rsp_valid_i;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    fill_rsp_q <= line_rd_rsp_i;
  end

  // MISS TRACKER
  logic [TexBanks-1:0] bank_free;
  logic [NumContexts-1:0][MissCountWidth-1:0] miss_count;
  bank_count_t [NumContexts-1:0] miss_bank_count;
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
  logic done_valid_q;
  logic [BankWidth-1:0] done_bank_q;
  logic [LineIdxWidth-1:0] done_slot_q;
  logic done_err_q;
  ctx_t done_ctx;
  ctx_t done_ctx_q;
  /* verilator lint_off UNUSEDSIGNAL */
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
      .exempt_i     (exempt_q),
      .bank_free_o  (bank_free),
      .alloc_entry_o(alloc_entry),
      .ctx_count_o  (miss_count),
      .bank_count_o (miss_bank_count),
      .entry_busy_o (entry_busy),
      .req_valid_o  (line_rd_req_valid_o),
      .req_ready_i  (line_rd_req_ready_i),
      .req_o        (line_rd_req_o),
      .rsp_valid_i  (fill_rsp_valid_q),
      .rsp_ready_o  (fill_rsp_ready),
      .rsp_i        (fill_rsp_q),
      .rd_room_i    (line_rd_room_i),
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

  // Completions are registered ahead of the line state. The line becomes
  // present one clock after its last beat is written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    done_bank_q <= done_bank;
    done_slot_q <= done_slot;
    done_err_q  <= done_err;
    done_ctx_q  <= done_ctx;
  end

  // TAG STAGE
  logic [NumContexts-1:0] step_room;
  logic push_valid;
  ctx_t push_ctx;
  tex_ref_t push;
  tex_age_t age_now;
  logic age_hold;
  logic age_minor_hold;
  logic [TexBanks-1:0] unpin_valid;
  logic [TexBanks-1:0][LineIdxWidth-1:0] unpin_slot;
  logic [TexBanks-1:0][TexLinesPerBank-1:0] present;
  logic [TexBanks-1:0] alloc_pend;
  logic [TexBanks-1:0][LineIdxWidth-1:0] alloc_pend_slot;

  chr_tex_cache_tag u_tag (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .way_mask_i      (way_mask_q),
      .miss_share_i    (miss_share_q),
      .invalidate_i    (invalidate_q),
      .head_valid_i    (in_valid),
      .head_i          (in_head),
      .head_pop_o      (in_pop),
      .step_room_i     (step_room),
      .push_valid_o    (push_valid),
      .push_ctx_o      (push_ctx),
      .push_o          (push),
      .age_now_o       (age_now),
      .age_hold_i      (age_hold),
      .age_minor_hold_i(age_minor_hold),
      .bank_free_i     (bank_free),
      .miss_count_i    (miss_count),
      .miss_bank_count_i(miss_bank_count),
      .alloc_valid_o   (alloc_valid),
      .alloc_ctx_o     (alloc_ctx),
      .alloc_line_o    (alloc_line),
      .alloc_slot_o    (alloc_slot),
      .done_valid_i    (done_valid_q),
      .done_bank_i     (done_bank_q),
      .done_slot_i     (done_slot_q),
      .done_err_i      (done_err_q),
      .done_ctx_i      (done_ctx_q),
      .unpin_valid_i   (unpin_valid),
      .unpin_slot_i    (unpin_slot),
      .present_o       (present),
      .alloc_pend_o    (alloc_pend),
      .alloc_pend_slot_o(alloc_pend_slot)
  );

  // QUEUES AHEAD OF THE DATA STAGE
  // The head of each queue is held in a register of its own, so the data
  // stage does not start behind the queue's read multiplexer.
  logic [NumContexts-1:0] ref_valid;
  tex_ref_t [NumContexts-1:0] ref_head;
  logic [NumContexts-1:0] ref_pop;

  // The queue is deep enough to run a memory latency of steps past a miss, which keeps the
  // misses of a cold texture overlapped.
  for (genvar c = 0; c < NumContexts; c++) begin : g_step_queue
    /* verilator lint_off UNUSEDSIGNAL */  // occupancy is not needed
    logic [$clog2(TexStepDepth+1)-1:0] count;
    logic full;
    /* verilator lint_on UNUSEDSIGNAL */
    logic queue_valid;
    logic queue_pop;
    tex_ref_t queue_head;
    logic head_valid_q;
    tex_ref_t head_q;

    assign queue_pop = queue_valid && (!head_valid_q || ref_pop[c]);
    assign ref_valid[c] = head_valid_q;
    assign ref_head[c] = head_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
      end else if (!head_valid_q || ref_pop[c]) begin
        head_valid_q <= queue_valid;
      end
    end

    // Payload is not reset
    always_ff @(posedge clk_i) begin
      if (queue_pop) begin
        head_q <= queue_head;
      end
    end

    chr_fifo #(
        .Width ($bits(tex_ref_t)),
        .Depth (TexStepDepth),
        .UseRam(1'b1)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_valid && (push_ctx == ctx_t'(c))),
        .push_ready_o(step_room[c]),
        .push_data_i (push),
        .pop_valid_o (queue_valid),
        .pop_ready_i (queue_pop),
        .pop_data_o  (queue_head),
        .count_o     (count),
        .full_o      (full)
    );

    `CHR_ASSERT(head_pop_of_valid, ref_pop[c] |-> head_valid_q)
  end

  // DATA STAGE
  chr_tex_cache_data u_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .head_valid_i    (ref_valid),
      .head_i          (ref_head),
      .head_pop_o      (ref_pop),
      .present_i       (present),
      .alloc_pend_i    (alloc_pend),
      .alloc_pend_slot_i(alloc_pend_slot),
      .age_now_i       (age_now),
      .age_hold_o      (age_hold),
      .age_minor_hold_o(age_minor_hold),
      .unpin_valid_o   (unpin_valid),
      .unpin_slot_o    (unpin_slot),
      .fill_we_i       (fill_we),
      .fill_bank_i     (fill_bank),
      .fill_beat_i     (fill_beat),
      .fill_slot_i     (fill_slot),
      .fill_data_i     (fill_data),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_o           (out_o)
  );

  // ASSERTIONS
  `CHR_ASSERT(step_stable, step_valid_i && !step_ready_o |=> step_valid_i && $stable(step_i))
  `CHR_ASSERT(out_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `CHR_ASSERT(line_req_stable,
              line_rd_req_valid_o && !line_rd_req_ready_i |=> line_rd_req_valid_o && $stable
              (line_rd_req_o))
  `CHR_ASSERT(step_queue_push_has_room, push_valid |-> step_room[push_ctx])
  `CHR_ASSERT(fill_rsp_taken, fill_rsp_valid_q |-> fill_rsp_ready)
  `CHR_ASSERT_KNOWN(step_valid_known, step_valid_i)
  `CHR_ASSERT_KNOWN(line_rsp_valid_known, line_rd_rsp_valid_i)
  `CHR_ASSERT_KNOWN(pass_valid_known, tex_pass_valid_i)

endmodule
