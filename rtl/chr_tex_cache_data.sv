// Data stage of the texture cache: line reads, texel selection and step assembly.
module chr_tex_cache_data
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // TAGGED STEPS, PER CONTEXT
    input  logic     [NumContexts-1:0]                      head_valid_i,
    input  tex_ref_t [NumContexts-1:0]                      head_i,
    output logic     [NumContexts-1:0]                      head_pop_o,
    input  logic     [   TexBanks-1:0][TexLinesPerBank-1:0] present_i,
    input  logic     [   TexBanks-1:0]                      alloc_pend_i,  // not present yet
    input  logic     [   TexBanks-1:0][   LineIdxWidth-1:0] alloc_pend_slot_i,
    input  tex_age_t                                        age_now_i,
    output logic                                            age_hold_o,
    output logic                                            age_minor_hold_o,

    // RELEASE
    output logic [TexBanks-1:0]                   unpin_valid_o,
    output logic [TexBanks-1:0][LineIdxWidth-1:0] unpin_slot_o,

    // FILL WRITES
    input logic                    fill_we_i,
    input logic [   BankWidth-1:0] fill_bank_i,
    input logic [   BeatWidth-1:0] fill_beat_i,
    input logic [LineIdxWidth-1:0] fill_slot_i,
    input logic [AxiDataWidth-1:0] fill_data_i,

    // TEXELS
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output tex_data_t out_o
);

  `include "chr_assert.svh"

  localparam int unsigned OutCountWidth = $clog2(TexOutDepth + 1);
  localparam int unsigned PassLimit = 4;  // steps of other contexts a ready head lets by
  localparam int unsigned PassWidth = $clog2(PassLimit + 1);

  // READY STEPS
  logic [NumContexts-1:0] ready;
  logic [NumContexts-1:0][AgeWidth-1:0] waited;
  logic [NumContexts-1:0] in_pause;  // tagged in the present pause
  logic [NumContexts-1:0][AgeWidth-1:0] waited_minor;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ready[c] = head_valid_i[c];
      for (int b = 0; b < TexBanks; b++) begin
        logic [LineIdxWidth-1:0] slot;
        slot = {head_i[c].set_hi[b], head_i[c].way[b]};
        if (head_i[c].line_valid[b] &&
            (!present_i[b][slot] || (alloc_pend_i[b] && (alloc_pend_slot_i[b] == slot)))) begin
          ready[c] = 1'b0;
        end
      end
      waited[c] = age_now_i.major - head_i[c].age.major;
      in_pause[c] = (head_i[c].age.major == age_now_i.major);
      waited_minor[c] = age_now_i.minor - head_i[c].age.minor;
    end
  end

  // OLDEST READY STEP
  // Every pair of contexts is compared at once by the difference of their
  // ages. The tag stage stops the major count while a head has waited
  // HoldWait steps, so every live major count lies within HoldWait of the
  // counter and the differences are exact for a wait of any length. Steps
  // tagged in such a pause are ordered by their minor count, which stops in
  // the same way while a head of the pause has waited HoldWait minor steps.
  // Only steps tagged while both counts stand share one age, and a tie goes to
  // the contexts in turn.
  localparam int unsigned HoldWait = 2 ** (AgeWidth - 2);

  function automatic logic count_before(input logic [AgeWidth-1:0] first,
                                        input logic [AgeWidth-1:0] second);
    logic [AgeWidth-1:0] diff;
    diff = second - first;
    return (diff != '0) && !diff[AgeWidth-1];
  endfunction

  function automatic logic age_before(input tex_age_t first, input tex_age_t second);
    return count_before(first.major, second.major) ||
        ((first.major == second.major) && count_before(first.minor, second.minor));
  endfunction

  // A ready head that has let PassLimit steps of other contexts go first goes
  // next, whatever its age, so a burst of another context's older steps whose
  // lines arrive together holds it for a few steps only. Such heads go in turn.
  logic found;
  logic [NumContexts-1:0] win;
  logic [CtxWidth-1:0] pick;
  logic [CtxWidth-1:0] tie_first_q;  // context that wins a tie
  logic [NumContexts-1:0][PassWidth-1:0] passed_q;
  logic [NumContexts-1:0] due;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      due[c] = ready[c] && (passed_q[c] == PassWidth'(PassLimit));
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      win[c] = ready[c] && (due[c] || (due == '0));
      for (int d = 0; d < NumContexts; d++) begin
        logic d_first;
        d_first = (CtxWidth'(d) - tie_first_q) < (CtxWidth'(c) - tie_first_q);
        if (d != c && ready[d] && (due[d] == due[c]) &&
            (due[c] ? d_first : (age_before(head_i[d].age, head_i[c].age) ||
            (d_first && (head_i[d].age == head_i[c].age))))) begin
          win[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pick = '0;
    for (int c = 0; c < NumContexts; c++) begin
      pick = pick | (win[c] ? CtxWidth'(c) : '0);
    end
  end

  // AGE HOLD
  logic age_hold_d;
  logic age_hold_q;
  logic age_minor_hold_d;
  logic age_minor_hold_q;

  always_comb begin
    age_hold_d = 1'b0;
    age_minor_hold_d = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (head_valid_i[c] && (waited[c] >= AgeWidth'(HoldWait))) begin
        age_hold_d = 1'b1;
      end
      if (head_valid_i[c] && in_pause[c] && (waited_minor[c] >= AgeWidth'(HoldWait))) begin
        age_minor_hold_d = 1'b1;
      end
    end
  end

  assign age_hold_o = age_hold_q;
  assign age_minor_hold_o = age_minor_hold_q;

  assign found = (ready != '0);

  // CREDIT
  // A step is read only when the output queue has room for every step in
  // the read pipeline, so the pipeline never stalls.
  logic [OutCountWidth-1:0] out_count;
  logic d1_valid_q;
  logic d2_valid_q;
  logic [OutCountWidth:0] committed;
  logic issue;
  tex_ref_t sel;

  assign committed = (OutCountWidth + 1)'(out_count) + (OutCountWidth + 1)'(d1_valid_q) +
      (OutCountWidth + 1)'(d2_valid_q);
  assign issue = found && (committed < (OutCountWidth + 1)'(TexOutDepth));
  always_comb begin
    sel = '0;
    for (int c = 0; c < NumContexts; c++) begin
      sel = sel | (win[c] ? head_i[c] : '0);
    end
  end

  always_comb begin
    head_pop_o = '0;
    head_pop_o[pick] = issue;
  end

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      unpin_valid_o[b] = issue && sel.line_valid[b];
      unpin_slot_o[b]  = {sel.set_hi[b], sel.way[b]};
    end
  end

  // DATA ARRAY
  // Each bank holds its lines in one memory per bus beat.
  logic [TexBanks-1:0][LineBits-1:0] line_rdata;

  for (genvar b = 0; b < TexBanks; b++) begin : g_bank
    for (genvar k = 0; k < BeatsPerLine; k++) begin : g_beat
      logic we;

      assign we = fill_we_i && (fill_bank_i == BankWidth'(b)) && (fill_beat_i == BeatWidth'(k));

      chr_ram_1r1w #(
          .Width(AxiDataWidth),
          .Depth(TexLinesPerBank)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .re_i   (unpin_valid_o[b]),
          .raddr_i(unpin_slot_o[b]),
          .rdata_o(line_rdata[b][k*AxiDataWidth+:AxiDataWidth]),
          .we_i   (we),
          .waddr_i(fill_slot_i),
          .wdata_i(fill_data_i)
      );
    end
  end

  // D1: MEMORY READ
  logic d1_valid_d;
  ctx_t d1_ctx_d;
  ctx_t d1_ctx_q;
  tex_ref_t d1_ref_d;
  tex_ref_t d1_ref_q;

  assign d1_valid_d = issue;
  assign d1_ctx_d   = ctx_t'(pick);
  assign d1_ref_d   = sel;

  // D2: REGISTERED LINES
  logic d2_valid_d;
  ctx_t d2_ctx_d;
  ctx_t d2_ctx_q;
  tex_ref_t d2_ref_d;
  tex_ref_t d2_ref_q;
  logic [TexBanks-1:0][LineBits-1:0] d2_lines_d;
  logic [TexBanks-1:0][LineBits-1:0] d2_lines_q;

  assign d2_valid_d = d1_valid_q;
  assign d2_ctx_d   = d1_ctx_q;
  assign d2_ref_d   = d1_ref_q;
  assign d2_lines_d = d1_valid_q ? line_rdata : d2_lines_q;

  // TEXEL SELECTION AND ASSEMBLY
  // Parts of a level step from other contexts may come in between, so each
  // context keeps its own partly assembled step. A texel is taken from its
  // aligned pair of words and shifted down to bit 0. The bytes above it are
  // left over from the pair, and the filter ignores them.
  logic [NumContexts-1:0][TexTexels-1:0][TexelBits-1:0] asm_d;
  logic [NumContexts-1:0][TexTexels-1:0][TexelBits-1:0] asm_q;
  logic [TexTexels-1:0][TexelBits-1:0] merged;

  always_comb begin
    for (int i = 0; i < TexTexels; i++) begin
      logic [LineBits-1:0] line;
      logic [63:0] pair;
      logic [2:0] byte_idx;
      line = d2_lines_q[d2_ref_q.texel_bank[i]];
      pair = line[64*d2_ref_q.offset[i][3:1]+:64];
      byte_idx = {d2_ref_q.offset[i][0], d2_ref_q.meta.byte_sel[i]};
      merged[i] = d2_ref_q.use_texel[i] ? TexelBits'(pair >> {byte_idx, 3'b000}) :
          asm_q[d2_ctx_q][i];
    end
  end

  always_comb begin
    asm_d = asm_q;
    if (d2_valid_q) begin
      asm_d[d2_ctx_q] = merged;
    end
  end

  logic out_push;
  logic out_push_ready;
  tex_data_t out_data;

  assign out_push = d2_valid_q && d2_ref_q.last;
  assign out_data.ctx = d2_ctx_q;
  assign out_data.meta = d2_ref_q.meta;
  assign out_data.texel = merged;

  chr_fifo #(
      .Width ($bits(tex_data_t)),
      .Depth (TexOutDepth),
      .UseRam(1'b0)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_data),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  (out_o),
      .count_o     (out_count),
      /* verilator lint_off PINCONNECTEMPTY */  // fullness is tracked by credit
      .full_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q       <= 1'b0;
      d2_valid_q       <= 1'b0;
      age_hold_q       <= 1'b0;
      age_minor_hold_q <= 1'b0;
      tie_first_q      <= '0;
      passed_q         <= '0;
    end else begin
      d1_valid_q       <= d1_valid_d;
      d2_valid_q       <= d2_valid_d;
      age_hold_q       <= age_hold_d;
      age_minor_hold_q <= age_minor_hold_d;
      if (issue) begin
        tie_first_q <= pick + 1'b1;
        for (int c = 0; c < NumContexts; c++) begin
          if (CtxWidth'(c) == pick) begin
            passed_q[c] <= '0;
          end else if (ready[c] && (passed_q[c] != PassWidth'(PassLimit))) begin
            passed_q[c] <= passed_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    d1_ctx_q   <= d1_ctx_d;
    d1_ref_q   <= d1_ref_d;
    d2_ctx_q   <= d2_ctx_d;
    d2_ref_q   <= d2_ref_d;
    d2_lines_q <= d2_lines_d;
    asm_q      <= asm_d;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The hold is registered, and a step reaches its head register a clock or
  // two after the one before it leaves.
  localparam int unsigned HoldSlack = 4;

  logic [NumContexts-1:0] wait_too_long;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      wait_too_long[c] = head_valid_i[c] && ((waited[c] > AgeWidth'(HoldWait + HoldSlack)) ||
          (in_pause[c] && (waited_minor[c] > AgeWidth'(HoldWait + HoldSlack))));
    end
  end
`endif

  `CHR_ASSERT(out_never_full_on_push, out_push |-> out_push_ready)
  `CHR_ASSERT(one_oldest_step, $onehot0(win) && (found == (win != '0)))
  `CHR_ASSERT(waits_within_hold, wait_too_long == '0)
  `CHR_ASSERT(read_only_present_lines, issue |-> ready[pick])
  `CHR_ASSERT(
      fill_not_read_same_line,
      fill_we_i |-> !(unpin_valid_o[fill_bank_i] && (unpin_slot_o[fill_bank_i] == fill_slot_i)))
  `CHR_ASSERT_KNOWN(head_valid_known, head_valid_i)
  `CHR_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
