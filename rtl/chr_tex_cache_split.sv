// Splits a level step into parts that touch at most one line per cache bank.
module chr_tex_cache_split
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  tex_step_t in_i,

    output logic     out_valid_o,
    input  logic     out_ready_i,
    output ctx_t     out_ctx_o,
    output tex_sub_t out_o
);

  `include "chr_assert.svh"

  logic valid_d;
  logic valid_q;
  tex_step_t step_d;
  tex_step_t step_q;
  logic [TexTexels-1:0] pending_d;
  logic [TexTexels-1:0] pending_q;
  logic [TexTexels-1:0][TexTexels-1:0] conflict_d;  // same bank, other line
  logic [TexTexels-1:0][TexTexels-1:0] conflict_q;

  /* verilator lint_off UNUSEDSIGNAL */  // only banks and lines are compared
  function automatic logic [TexTexels-1:0][TexTexels-1:0] conflicts(input tex_step_t step);
    logic [TexTexels-1:0][TexTexels-1:0] result;
    for (int i = 0; i < TexTexels; i++) begin
      for (int j = 0; j < TexTexels; j++) begin
        result[i][j] = (i < j) && (step.texel[i].bank == step.texel[j].bank) &&
            (step.texel[i].line != step.texel[j].line);
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // LINE PER BANK
  // Each bank takes the line of its first pending texel, and every pending
  // texel of that line goes with it.
  logic [TexBanks-1:0] found;
  line_addr_t [TexBanks-1:0] bank_line;
  logic [TexBanks-1:0][SetHiWidth-1:0] bank_set;
  logic [TexBanks-1:0][TexTexels-1:0] bank_mask;
  logic [TexTexels-1:0] taken;
  logic [TexTexels-1:0] remaining;
  logic last;

  always_comb begin
    for (int b = 0; b < TexBanks; b++) begin
      found[b] = 1'b0;
      bank_line[b] = '0;
      bank_set[b] = '0;
      for (int i = TexTexels - 1; i >= 0; i--) begin
        if (pending_q[i] && (step_q.texel[i].bank == BankWidth'(b))) begin
          found[b] = 1'b1;
          bank_line[b] = step_q.texel[i].line;
          bank_set[b] = step_q.texel[i].set_hi;
        end
      end
      for (int i = 0; i < TexTexels; i++) begin
        bank_mask[b][i] = pending_q[i] && (step_q.texel[i].bank == BankWidth'(b)) &&
            (step_q.texel[i].line == bank_line[b]);
      end
    end
  end

  always_comb begin
    taken = '0;
    for (int b = 0; b < TexBanks; b++) begin
      taken = taken | bank_mask[b];
    end
  end

  assign remaining = pending_q & ~taken;

  // The part is the last one when no two pending texels of one bank need
  // different lines. The pairs are compared as the step is loaded, so the
  // ready does not wait for the line compares.
  always_comb begin
    last = 1'b1;
    for (int i = 0; i < TexTexels; i++) begin
      for (int j = 0; j < TexTexels; j++) begin
        if (pending_q[i] && pending_q[j] && conflict_q[i][j]) begin
          last = 1'b0;
        end
      end
    end
  end

  // PART
  always_comb begin
    out_o.last = last;
    for (int b = 0; b < TexBanks; b++) begin
      out_o.lines[b].valid  = found[b];
      out_o.lines[b].line   = bank_line[b];
      out_o.lines[b].set_hi = bank_set[b];
      out_o.lines[b].mask   = bank_mask[b];
    end
    for (int i = 0; i < TexTexels; i++) begin
      out_o.offset[i] = step_q.texel[i].offset;
    end
    out_o.meta = step_q.meta;
  end

  assign out_valid_o = valid_q;
  assign out_ctx_o   = step_q.ctx;

  // STEP REGISTER
  logic advance;

  assign advance = out_valid_o && out_ready_i;
  assign in_ready_o = !valid_q || (advance && last);

  always_comb begin
    valid_d = valid_q;
    step_d = step_q;
    pending_d = pending_q;
    conflict_d = conflict_q;
    if (advance) begin
      pending_d = remaining;
      if (last) begin
        valid_d = 1'b0;
      end
    end
    if (in_valid_i && in_ready_o) begin
      valid_d = 1'b1;
      step_d = in_i;
      pending_d = in_i.zero ? '0 : '1;
      conflict_d = conflicts(in_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      pending_q <= '0;
    end else begin
      valid_q   <= valid_d;
      pending_q <= pending_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    step_q     <= step_d;
    conflict_q <= conflict_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(last_part_takes_all, out_valid_o |-> (last == (remaining == '0)))
  `CHR_ASSERT(part_makes_progress, out_valid_o && (pending_q != '0) |-> (taken != '0))
  `CHR_ASSERT(out_stable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `CHR_ASSERT(zero_step_has_no_lines, valid_q && step_q.zero |-> (found == '0))
  `CHR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `CHR_ASSERT_KNOWN(out_ready_known, out_ready_i)

endmodule
