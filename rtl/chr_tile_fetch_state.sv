// State record cache of the tile fetch, with a queue of prefetch hints.
module chr_tile_fetch_state
  import chr_pkg::*;
#(
    parameter  int unsigned Entries     = 8,
    parameter  int unsigned HintDepth   = 4,
    localparam int unsigned EntryWidth  = $clog2(Entries),
    localparam int unsigned BeatsPerRec = LineBytes / AxiBeatBytes
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lookup for the record being decoded
    input  ctx_t                     look_ctx_i,
    input  logic                     look_pass_i,     // pass parity of the context
    input  logic    [ AddrWidth-7:0] look_base_i,     // STATE_BASE / 64
    input  logic    [           7:0] look_idx_i,
    output logic                     look_hit_o,
    output logic                     look_pending_o,
    output logic    [EntryWidth-1:0] look_entry_o,
    output logic                     look_bad_o,
    output logic                     look_err_o,
    output rstate_t                  look_state_o,

    // Allocation for a missed lookup, ahead of the hints
    input  logic                  miss_alloc_i,
    output logic                  miss_done_o,
    output logic [EntryWidth-1:0] miss_entry_o,

    // Entry that must not be evicted
    input logic                  pin_valid_i,
    input logic [EntryWidth-1:0] pin_entry_i,

    // Prefetch hints, dropped when the queue is full
    input logic                 hint_valid_i,
    input ctx_t                 hint_ctx_i,
    input logic                 hint_pass_i,
    input logic [AddrWidth-7:0] hint_base_i,
    input logic [          7:0] hint_idx_i,

    // Forget every entry of a context, or those of one pass parity
    input logic [NumContexts-1:0] inval_i,
    input logic                   forget_valid_i,
    input ctx_t                   forget_ctx_i,
    input logic                   forget_pass_i,

    // Record reads, granted in the clock they are wanted
    output logic        want_o,
    input  logic        grant_i,
    output mem_rd_req_t req_o,

    // Read data, one beat per clock
    input  logic                    rsp_valid_i,
    input  logic [  EntryWidth-1:0] rsp_entry_i,
    input  logic [             7:0] rsp_beat_i,
    input  logic [AxiDataWidth-1:0] rsp_data_i,
    input  logic                    rsp_last_i,
    input  logic                    rsp_err_i,
    output logic                    fill_done_o
);

  `include "chr_assert.svh"

  localparam int unsigned NumWords = 11;  // words 11 to 15 are reserved
  localparam int unsigned WordsPerBeat = AxiDataWidth / 32;
  localparam logic [1:0] TagState = 2'd2;

  typedef logic [AddrWidth-7:0] line_t;

  typedef struct packed {
    ctx_t       ctx;
    logic       pass;
    line_t      base;
    logic [7:0] idx;
  } key_t;

  // ENTRIES
  logic [Entries-1:0] valid_d;
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] pending_d;
  logic [Entries-1:0] pending_q;
  logic [Entries-1:0] stale_d;  // fill in flight for a forgotten entry
  logic [Entries-1:0] stale_q;
  logic [Entries-1:0] err_d;
  logic [Entries-1:0] err_q;
  key_t [Entries-1:0] key_d;
  key_t [Entries-1:0] key_q;
  logic [Entries-1:0][NumWords-1:0][31:0] words_d;
  logic [Entries-1:0][NumWords-1:0][31:0] words_q;
  logic [EntryWidth-1:0] victim_ptr_d;
  logic [EntryWidth-1:0] victim_ptr_q;

  // DECODE
  function automatic rstate_t decode(input logic [NumWords-1:0][31:0] w);
    rstate_t s;
    s.z_test              = w[0][0];
    s.z_write             = w[0][1];
    s.z_func              = cmp_func_e'(w[0][4:2]);
    s.stencil_test        = w[0][5];
    s.cull                = cull_e'(w[0][7:6]);
    s.front_ccw           = w[0][8];
    s.scissor_en          = w[0][9];
    s.front.func          = cmp_func_e'(w[1][2:0]);
    s.front.sfail         = stencil_op_e'(w[1][5:3]);
    s.front.zfail         = stencil_op_e'(w[1][8:6]);
    s.front.zpass         = stencil_op_e'(w[1][11:9]);
    s.front.ref_value     = w[1][23:16];
    s.front.read_mask     = w[2][7:0];
    s.front.write_mask    = w[2][15:8];
    s.back.func           = cmp_func_e'(w[3][2:0]);
    s.back.sfail          = stencil_op_e'(w[3][5:3]);
    s.back.zfail          = stencil_op_e'(w[3][8:6]);
    s.back.zpass          = stencil_op_e'(w[3][11:9]);
    s.back.ref_value      = w[3][23:16];
    s.back.read_mask      = w[4][7:0];
    s.back.write_mask     = w[4][15:8];
    s.blend.enable        = w[5][0];
    s.blend.eq_rgb        = blend_eq_e'(w[5][3:1]);
    s.blend.eq_alpha      = blend_eq_e'(w[5][6:4]);
    s.blend.src_rgb       = blend_factor_e'(w[5][11:8]);
    s.blend.dst_rgb       = blend_factor_e'(w[5][15:12]);
    s.blend.src_alpha     = blend_factor_e'(w[5][19:16]);
    s.blend.dst_alpha     = blend_factor_e'(w[5][23:20]);
    s.blend.write_mask    = w[5][27:24];
    s.blend.constant      = w[6];
    s.blend.dither        = w[0][10];
    s.scissor_x0          = w[7][15:0];
    s.scissor_y0          = w[7][31:16];
    s.scissor_x1          = w[8][15:0];
    s.scissor_y1          = w[8][31:16];
    s.shader.program_id   = w[9][7:0];
    s.shader.discards     = w[9][8];
    s.shader.writes_depth = w[9][9];
    s.shader.early_z_off  = w[9][10];
    s.shader.constant     = w[10];
    return s;
  endfunction

  // LOOKUP
  key_t look_key;
  logic [Entries-1:0] look_match;
  logic [NumWords-1:0][31:0] look_words;

  assign look_key.ctx  = look_ctx_i;
  assign look_key.pass = look_pass_i;
  assign look_key.base = look_base_i;
  assign look_key.idx  = look_idx_i;

  always_comb begin
    look_entry_o = '0;
    look_words   = '0;
    for (int e = 0; e < Entries; e++) begin
      look_match[e] = (valid_q[e] || (pending_q[e] && !stale_q[e])) && (key_q[e] == look_key);
      if (look_match[e]) begin
        look_entry_o = EntryWidth'(e);
        look_words   = words_q[e];
      end
    end
  end

  assign look_hit_o = |(look_match & valid_q);
  assign look_pending_o = |(look_match & pending_q);
  assign look_err_o = |(look_match & valid_q & err_q);

  // An equation above 4 or a factor of 15 is invalid
  assign look_bad_o = (look_state_o.blend.eq_rgb > BEQ_MAX) ||
      (look_state_o.blend.eq_alpha > BEQ_MAX) || (look_state_o.blend.src_rgb == 4'hF) ||
      (look_state_o.blend.dst_rgb == 4'hF) || (look_state_o.blend.src_alpha == 4'hF) ||
      (look_state_o.blend.dst_alpha == 4'hF);
  assign look_state_o = decode(look_words);

  // HINT QUEUE
  logic hint_push_ready;
  logic hint_pop_valid;
  logic hint_pop;
  key_t hint_head;
  key_t hint_key;
  logic [Entries-1:0] hint_match;
  logic hint_present;

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  chr_fifo #(
      .Width($bits(key_t)),
      .Depth(HintDepth)
  ) u_hints (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(hint_valid_i && hint_push_ready),
      .push_ready_o(hint_push_ready),
      .push_data_i (hint_key),
      .pop_valid_o (hint_pop_valid),
      .pop_ready_i (hint_pop),
      .pop_data_o  (hint_head),
      .count_o     (),
      .full_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign hint_key.ctx  = hint_ctx_i;
  assign hint_key.pass = hint_pass_i;
  assign hint_key.base = hint_base_i;
  assign hint_key.idx  = hint_idx_i;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hint_match[e] = (valid_q[e] || (pending_q[e] && !stale_q[e])) && (key_q[e] == hint_head);
    end
  end

  assign hint_present = |hint_match;

  // VICTIM
  logic victim_found;
  logic [EntryWidth-1:0] victim;
  logic [EntryWidth-1:0] candidate;

  always_comb begin
    victim_found = 1'b0;
    victim = victim_ptr_q;
    for (int offset = Entries - 1; offset >= 0; offset--) begin
      candidate = victim_ptr_q + EntryWidth'(offset);
      if (!pending_q[candidate] && !(pin_valid_i && (pin_entry_i == candidate))) begin
        victim_found = 1'b1;
        victim = candidate;
      end
    end
  end

  // ALLOCATION
  logic use_hint;
  logic alloc;
  key_t alloc_key;

  assign use_hint = !miss_alloc_i && hint_pop_valid && !hint_present;
  assign alloc_key = miss_alloc_i ? look_key : hint_head;

  // Both record lines are summed ahead of the choice, which keeps the adder
  // off the path from the decode's miss to the request.
  line_t look_line;
  line_t hint_line;

  assign look_line = look_base_i + line_t'(look_idx_i);
  assign hint_line = hint_head.base + line_t'(hint_head.idx);

  assign want_o = (miss_alloc_i || use_hint) && victim_found;
  assign alloc = want_o && grant_i;
  assign hint_pop = !miss_alloc_i && hint_pop_valid && (hint_present || alloc);
  assign miss_done_o = miss_alloc_i && alloc;
  assign miss_entry_o = victim;

  always_comb begin
    req_o.ctx  = alloc_key.ctx;
    req_o.addr = {miss_alloc_i ? look_line : hint_line, 6'b0};
    req_o.len  = MemLenWidth'(BeatsPerRec - 1);
    req_o.tag  = {TagState, (MemTagWidth - 2)'(victim)};
    req_o.exempt = 1'b0;
  end

  always_comb begin
    valid_d = valid_q;
    pending_d = pending_q;
    stale_d = stale_q;
    err_d = err_q;
    key_d = key_q;
    words_d = words_q;
    victim_ptr_d = victim_ptr_q;

    // Fill
    if (rsp_valid_i) begin
      for (int w = 0; w < NumWords; w++) begin
        if (32'(rsp_beat_i) == w / WordsPerBeat) begin
          words_d[rsp_entry_i][w] = rsp_data_i[32*(w%WordsPerBeat)+:32];
        end
      end
      if (rsp_err_i) begin
        err_d[rsp_entry_i] = 1'b1;
      end
      if (rsp_last_i) begin
        pending_d[rsp_entry_i] = 1'b0;
        valid_d[rsp_entry_i]   = !stale_q[rsp_entry_i];
        stale_d[rsp_entry_i]   = 1'b0;
      end
    end

    // Forget
    for (int e = 0; e < Entries; e++) begin
      if (inval_i[key_q[e].ctx] || (forget_valid_i && (key_q[e].ctx == forget_ctx_i) &&
                                    (key_q[e].pass == forget_pass_i))) begin
        valid_d[e] = 1'b0;
        if (pending_q[e]) begin
          stale_d[e] = 1'b1;
        end
      end
    end

    // Allocate
    if (alloc) begin
      valid_d[victim] = 1'b0;
      pending_d[victim] = 1'b1;
      stale_d[victim] = 1'b0;
      err_d[victim] = 1'b0;
      key_d[victim] = alloc_key;
      victim_ptr_d = victim + 1'b1;
    end
  end

  assign fill_done_o = rsp_valid_i && rsp_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      pending_q    <= '0;
      stale_q      <= '0;
      err_q        <= '0;
      key_q        <= '0;
      victim_ptr_q <= '0;
    end else begin
      valid_q      <= valid_d;
      pending_q    <= pending_d;
      stale_q      <= stale_d;
      err_q        <= err_d;
      key_q        <= key_d;
      victim_ptr_q <= victim_ptr_d;
    end
  end

  // Data is not reset
  always_ff @(posedge clk_i) begin
    words_q <= words_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(fill_is_pending, rsp_valid_i |-> pending_q[rsp_entry_i])
  `CHR_ASSERT(victim_not_pending, alloc |-> !pending_q[victim])
  `CHR_ASSERT(one_match, $onehot0(look_match))
  `CHR_ASSERT(no_valid_pending, (valid_q & pending_q) == '0)
  `CHR_ASSERT(grant_wanted, grant_i |-> want_o)
  `CHR_ASSERT_KNOWN(rsp_valid_known, rsp_valid_i)
  `CHR_COVER(hint_allocated, alloc && !miss_alloc_i)
  `CHR_COVER(miss_allocated, alloc && miss_alloc_i)

endmodule
