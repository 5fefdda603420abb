// Hierarchical z: per-block depth bounds and pending-writer counts of both tile slots.
module chr_hiz
  import chr_pkg::*;
#(
    localparam int unsigned QuadCountWidth = 5,  // quads of one block, 0 to 16
    localparam int unsigned NumUpdates = 2 * NumLanes
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // QUERY FROM THE RASTERIZER
    input  logic                           hiz_qry_valid_i,
    input  slot_t                          hiz_qry_slot_i,
    input  block_t                         hiz_qry_block_i,
    input  depth_t                         hiz_qry_zmin_i,
    input  depth_t                         hiz_qry_zmax_i,
    input  cmp_func_e                      hiz_qry_func_i,
    input  logic                           hiz_qry_allow_i,
    input  logic      [QuadCountWidth-1:0] hiz_qry_raise_i,
    input  logic      [QuadCountWidth-1:0] hiz_qry_lower_i,
    output logic                           hiz_reject_o,

    // DEPTH WRITES AND RELEASES
    input logic     [NumUpdates-1:0] hiz_upd_valid_i,
    input hiz_upd_t [NumUpdates-1:0] hiz_upd_i,

    // CLEAR AND LOAD
    input logic     hiz_clr_valid_i,
    input slot_t    hiz_clr_slot_i,
    input depth_t   hiz_clr_z_i,
    input logic     hiz_set_valid_i,
    input hiz_set_t hiz_set_i
);

  `include "chr_assert.svh"

  localparam int unsigned PendWidth = 10;
  localparam int unsigned NumEntries = NumSlots * NumBlocks;

  localparam int unsigned IndexWidth = $clog2(NumEntries);
  localparam int unsigned RelWidth = $clog2(NumUpdates + 1);

  typedef logic [PendWidth-1:0] pend_t;

  typedef struct packed {
    depth_t zmin;
    depth_t zmax;
    pend_t  raise;  // writers that can raise depth
    pend_t  lower;  // writers that can lower depth
  } entry_t;

  typedef struct packed {
    depth_t              zmin;   // all ones when nothing was written
    depth_t              zmax;
    logic [RelWidth-1:0] raise;  // releases this clock
    logic [RelWidth-1:0] lower;
  } merge_t;

  entry_t [NumEntries-1:0] entry_d;
  entry_t [NumEntries-1:0] entry_q;
  logic [NumUpdates-1:0][NumEntries-1:0] upd_hit_d;  // update u names entry n
  logic [NumUpdates-1:0][NumEntries-1:0] upd_hit_q;
  hiz_upd_t [NumUpdates-1:0] upd_q;
  entry_t cur;
  merge_t [NumEntries-1:0] merge_d;
  merge_t [NumEntries-1:0] merge_q;
  logic [PendWidth+2:0] add_raise[NumEntries];
  logic [PendWidth+2:0] add_lower[NumEntries];
  logic [PendWidth+2:0] sub_raise[NumEntries];
  logic [PendWidth+2:0] sub_lower[NumEntries];
  logic commit;

  function automatic logic [IndexWidth-1:0] entry_index(input slot_t slot, input block_t block);
    return {slot, block};
  endfunction

  // QUERY
  assign cur = entry_q[entry_index(hiz_qry_slot_i, hiz_qry_block_i)];

  always_comb begin
    logic raise_idle;
    logic lower_idle;
    logic fails;
    raise_idle = (cur.raise == '0);
    lower_idle = (cur.lower == '0);
    unique case (hiz_qry_func_i)
      CMP_NEVER: fails = 1'b1;
      CMP_LESS: fails = raise_idle && (hiz_qry_zmin_i >= cur.zmax);
      CMP_LEQUAL: fails = raise_idle && (hiz_qry_zmin_i > cur.zmax);
      CMP_GREATER: fails = lower_idle && (hiz_qry_zmax_i <= cur.zmin);
      CMP_GEQUAL: fails = lower_idle && (hiz_qry_zmax_i < cur.zmin);
      CMP_EQUAL:
      fails = raise_idle && lower_idle &&
          ((hiz_qry_zmax_i < cur.zmin) || (hiz_qry_zmin_i > cur.zmax));
      default: fails = 1'b0;
    endcase
    hiz_reject_o = hiz_qry_allow_i && fails;
  end

  assign commit = hiz_qry_valid_i && !hiz_reject_o;

  // UPDATES
  // Depth writes and releases are taken two clocks late. The bounds and the count of a
  // write move together, so the delay keeps every answer conservative.
  always_comb begin
    for (int u = 0; u < NumUpdates; u++) begin
      for (int n = 0; n < NumEntries; n++) begin
        upd_hit_d[u][n] = hiz_upd_valid_i[u] &&
            (entry_index(hiz_upd_i[u].slot, hiz_upd_i[u].block) == IndexWidth'(n));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_hit_q <= '0;
    end else begin
      upd_hit_q <= upd_hit_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    upd_q <= hiz_upd_i;
  end

  // MERGE
  // The updates to each entry are merged in a stage of their own, so the entry sees
  // one bound pair and one release count per clock.
  always_comb begin
    for (int n = 0; n < NumEntries; n++) begin
      depth_t lo[NumUpdates];
      depth_t hi[NumUpdates];
      merge_d[n].raise = '0;
      merge_d[n].lower = '0;
      for (int u = 0; u < NumUpdates; u++) begin
        lo[u] = (upd_hit_q[u][n] && upd_q[u].written) ? upd_q[u].zmin : '1;
        hi[u] = (upd_hit_q[u][n] && upd_q[u].written) ? upd_q[u].zmax : '0;
        if (upd_hit_q[u][n]) begin
          merge_d[n].raise = merge_d[n].raise + RelWidth'(upd_q[u].rel_raise);
          merge_d[n].lower = merge_d[n].lower + RelWidth'(upd_q[u].rel_lower);
        end
      end
      for (int step = 1; step < NumUpdates; step = step * 2) begin
        for (int u = 0; u + step < NumUpdates; u = u + 2 * step) begin
          if (lo[u+step] < lo[u]) begin
            lo[u] = lo[u+step];
          end
          if (hi[u+step] > hi[u]) begin
            hi[u] = hi[u+step];
          end
        end
      end
      merge_d[n].zmin = lo[0];
      merge_d[n].zmax = hi[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumEntries; n++) begin
        merge_q[n].zmin  <= '1;
        merge_q[n].zmax  <= '0;
        merge_q[n].raise <= '0;
        merge_q[n].lower <= '0;
      end
    end else begin
      merge_q <= merge_d;
    end
  end

  // ENTRIES
  always_comb begin
    for (int n = 0; n < NumEntries; n++) begin
      entry_d[n]   = entry_q[n];
      add_raise[n] = '0;
      add_lower[n] = '0;
      sub_raise[n] = (PendWidth + 3)'(merge_q[n].raise);
      sub_lower[n] = (PendWidth + 3)'(merge_q[n].lower);

      if (commit && (entry_index(hiz_qry_slot_i, hiz_qry_block_i) == IndexWidth'(n))) begin
        add_raise[n] = (PendWidth + 3)'(hiz_qry_raise_i);
        add_lower[n] = (PendWidth + 3)'(hiz_qry_lower_i);
      end

      if (merge_q[n].zmin < entry_q[n].zmin) begin
        entry_d[n].zmin = merge_q[n].zmin;
      end
      if (merge_q[n].zmax > entry_q[n].zmax) begin
        entry_d[n].zmax = merge_q[n].zmax;
      end

      entry_d[n].raise = pend_t'((PendWidth + 3)'(entry_q[n].raise) + add_raise[n] - sub_raise[n]);
      entry_d[n].lower = pend_t'((PendWidth + 3)'(entry_q[n].lower) + add_lower[n] - sub_lower[n]);

      // Clear and load rewrite the bounds of a slot that holds no quads
      if (hiz_clr_valid_i && (hiz_clr_slot_i == slot_t'(n / NumBlocks))) begin
        entry_d[n].zmin = hiz_clr_z_i;
        entry_d[n].zmax = hiz_clr_z_i;
      end
      if (hiz_set_valid_i && (entry_index(hiz_set_i.slot, hiz_set_i.block) == IndexWidth'(n))) begin
        entry_d[n].zmin = hiz_set_i.zmin;
        entry_d[n].zmax = hiz_set_i.zmax;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumEntries; n++) begin
        entry_q[n].zmin  <= '0;
        entry_q[n].zmax  <= '1;
        entry_q[n].raise <= '0;
        entry_q[n].lower <= '0;
      end
    end else begin
      entry_q <= entry_d;
    end
  end

  // ASSERTIONS
  for (genvar n = 0; n < NumEntries; n++) begin : g_check
    `CHR_ASSERT(raise_no_underflow, 32'(entry_q[n].raise) + 32'(add_raise[n]) >= 32'(sub_raise[n]))
    `CHR_ASSERT(lower_no_underflow, 32'(entry_q[n].lower) + 32'(add_lower[n]) >= 32'(sub_lower[n]))
    `CHR_ASSERT(raise_no_overflow, 32'(entry_q[n].raise) + 32'(add_raise[n]) < (1 << PendWidth))
    `CHR_ASSERT(lower_no_overflow, 32'(entry_q[n].lower) + 32'(add_lower[n]) < (1 << PendWidth))
    `CHR_ASSERT(clear_when_idle,
                hiz_clr_valid_i && (hiz_clr_slot_i == slot_t'(n / NumBlocks)) |->
                (entry_q[n].raise == '0) && (entry_q[n].lower == '0) &&
                (add_raise[n] == '0) && (add_lower[n] == '0))
    `CHR_ASSERT(load_when_idle,
                hiz_set_valid_i && (entry_index(
                    hiz_set_i.slot, hiz_set_i.block
                ) == IndexWidth'(n)) |-> (entry_q[n].raise == '0) && (entry_q[n].lower == '0) &&
                    (add_raise[n] == '0) && (add_lower[n] == '0))
    `CHR_ASSERT(bounds_ordered, entry_q[n].zmin <= entry_q[n].zmax)
  end

  `CHR_ASSERT(query_counts_legal,
              hiz_qry_valid_i |-> (hiz_qry_raise_i <= 16) && (hiz_qry_lower_i <= 16))
  `CHR_ASSERT(query_range_ordered, hiz_qry_valid_i |-> hiz_qry_zmin_i <= hiz_qry_zmax_i)
  `CHR_ASSERT_KNOWN(query_valid_known, hiz_qry_valid_i)
  `CHR_ASSERT_KNOWN(update_valid_known, hiz_upd_valid_i)
  `CHR_ASSERT_KNOWN(clear_valid_known, hiz_clr_valid_i)
  `CHR_ASSERT_KNOWN(set_valid_known, hiz_set_valid_i)
  `CHR_COVER(rejected, hiz_qry_valid_i && hiz_reject_o)
  `CHR_COVER(
      skipped_for_pending,
      hiz_qry_valid_i && hiz_qry_allow_i && !hiz_reject_o && ((cur.raise != '0) || (cur.lower != '0)))

endmodule
