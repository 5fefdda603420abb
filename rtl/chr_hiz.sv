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
    input hiz_set_t hiz_set_i,

    // SAVE
    output hiz_bound_t [NumSlots-1:0][NumBlocks-1:0] bounds_o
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
  logic [NumUpdates-1:0] upd_valid_q;
  entry_t cur;
  merge_t [NumEntries-1:0] merge_d;
  merge_t [NumEntries-1:0] merge_q;
  logic [PendWidth+2:0] add_raise[NumEntries];
  logic [PendWidth+2:0] add_lower[NumEntries];
  logic [PendWidth+2:0] sub_raise[NumEntries];
  logic [PendWidth+2:0] sub_lower[NumEntries];
  logic commit;
  logic commit_q;  // counts of a granted query, added a clock later
  logic [IndexWidth-1:0] commit_index_q;
  logic [QuadCountWidth-1:0] commit_raise_q;
  logic [QuadCountWidth-1:0] commit_lower_q;
  logic commit_here;

  function automatic logic [IndexWidth-1:0] entry_index(input slot_t slot, input block_t block);
    return {slot, block};
  endfunction

  // Bounds fold with every pair compared at once, so the stage holds a single
  // compare. Ties go to the lower update.
  function automatic depth_t lowest(input depth_t value[NumUpdates]);
    depth_t picked;
    picked = '0;
    for (int u = 0; u < NumUpdates; u++) begin
      logic wins;
      wins = 1'b1;
      for (int v = 0; v < NumUpdates; v++) begin
        if ((v < u) && !(value[u] < value[v])) begin
          wins = 1'b0;
        end
        if ((v > u) && (value[v] < value[u])) begin
          wins = 1'b0;
        end
      end
      picked = picked | (wins ? value[u] : '0);
    end
    return picked;
  endfunction

  function automatic depth_t highest(input depth_t value[NumUpdates]);
    depth_t picked;
    picked = '0;
    for (int u = 0; u < NumUpdates; u++) begin
      logic wins;
      wins = 1'b1;
      for (int v = 0; v < NumUpdates; v++) begin
        if ((v < u) && !(value[u] > value[v])) begin
          wins = 1'b0;
        end
        if ((v > u) && (value[v] > value[u])) begin
          wins = 1'b0;
        end
      end
      picked = picked | (wins ? value[u] : '0);
    end
    return picked;
  endfunction

  // QUERY
  assign cur = entry_q[entry_index(hiz_qry_slot_i, hiz_qry_block_i)];

  always_comb begin
    logic raise_idle;
    logic lower_idle;
    logic fails;
    raise_idle = (cur.raise == '0) && !(commit_here && (commit_raise_q != '0));
    lower_idle = (cur.lower == '0) && !(commit_here && (commit_lower_q != '0));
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

  // The counts of a granted query reach its entry a clock late, to keep the
  // answer off the count adders. Until then a query of the same entry sees
  // them here, so it stays conservative.
  assign commit_here = commit_q && (commit_index_q == entry_index(hiz_qry_slot_i, hiz_qry_block_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
    end else begin
      commit_q <= commit;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    commit_index_q <= entry_index(hiz_qry_slot_i, hiz_qry_block_i);
    commit_raise_q <= hiz_qry_raise_i;
    commit_lower_q <= hiz_qry_lower_i;
  end

  // UPDATES
  // Depth writes and releases are taken three clocks late. The bounds and the count of a
  // write move together, so the delay keeps every answer conservative.
  always_comb begin
    for (int u = 0; u < NumUpdates; u++) begin
      for (int n = 0; n < NumEntries; n++) begin
        upd_hit_d[u][n] = hiz_upd_valid_i[u] &&
            (entry_index(hiz_upd_i[u].slot, hiz_upd_i[u].block) == IndexWidth'(n));
      end
    end
  end

  logic [NumUpdates-1:0][NumUpdates-1:0] same_entry_d;  // updates u and v name one entry
  logic [NumUpdates-1:0][NumUpdates-1:0] same_entry_q;

  always_comb begin
    for (int u = 0; u < NumUpdates; u++) begin
      for (int v = 0; v < NumUpdates; v++) begin
        same_entry_d[u][v] = hiz_upd_valid_i[u] && hiz_upd_valid_i[v] &&
            (entry_index(hiz_upd_i[u].slot, hiz_upd_i[u].block) ==
             entry_index(hiz_upd_i[v].slot, hiz_upd_i[v].block));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_hit_q    <= '0;
      upd_valid_q  <= '0;
      same_entry_q <= '0;
    end else begin
      upd_hit_q    <= upd_hit_d;
      upd_valid_q  <= hiz_upd_valid_i;
      same_entry_q <= same_entry_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    upd_q <= hiz_upd_i;
  end

  // FOLD
  // Updates that name the same entry are folded into the first of them, so
  // each entry is named by at most one folded update.
  logic [NumUpdates-1:0] lead;  // first update naming its entry
  merge_t [NumUpdates-1:0] fold_d;
  merge_t [NumUpdates-1:0] fold_q;
  logic [NumUpdates-1:0][NumEntries-1:0] lead_hit_d;
  logic [NumUpdates-1:0][NumEntries-1:0] lead_hit_q;

  always_comb begin
    for (int u = 0; u < NumUpdates; u++) begin
      depth_t lo[NumUpdates];
      depth_t hi[NumUpdates];
      lead[u] = upd_valid_q[u];
      fold_d[u].raise = '0;
      fold_d[u].lower = '0;
      for (int v = 0; v < NumUpdates; v++) begin
        if ((v < u) && same_entry_q[v][u]) begin
          lead[u] = 1'b0;
        end
        lo[v] = (same_entry_q[u][v] && upd_q[v].written) ? upd_q[v].zmin : '1;
        hi[v] = (same_entry_q[u][v] && upd_q[v].written) ? upd_q[v].zmax : '0;
        if (same_entry_q[u][v]) begin
          fold_d[u].raise = fold_d[u].raise + RelWidth'(upd_q[v].rel_raise);
          fold_d[u].lower = fold_d[u].lower + RelWidth'(upd_q[v].rel_lower);
        end
      end
      fold_d[u].zmin = lowest(lo);
      fold_d[u].zmax = highest(hi);
      lead_hit_d[u]  = lead[u] ? upd_hit_q[u] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_hit_q <= '0;
    end else begin
      lead_hit_q <= lead_hit_d;
    end
  end

  always_ff @(posedge clk_i) begin
    fold_q <= fold_d;
  end

  // MERGE
  // Each entry takes the one folded update that names it, so the merge is a
  // plain select and the entry sees one bound pair and one release count per clock.
  always_comb begin
    for (int n = 0; n < NumEntries; n++) begin
      merge_d[n].zmin  = '1;
      merge_d[n].zmax  = '0;
      merge_d[n].raise = '0;
      merge_d[n].lower = '0;
      for (int u = 0; u < NumUpdates; u++) begin
        if (lead_hit_q[u][n]) begin
          merge_d[n].zmin  = merge_d[n].zmin & fold_q[u].zmin;
          merge_d[n].zmax  = merge_d[n].zmax | fold_q[u].zmax;
          merge_d[n].raise = merge_d[n].raise | fold_q[u].raise;
          merge_d[n].lower = merge_d[n].lower | fold_q[u].lower;
        end
      end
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

      if (commit_q && (commit_index_q == IndexWidth'(n))) begin
        add_raise[n] = (PendWidth + 3)'(commit_raise_q);
        add_lower[n] = (PendWidth + 3)'(commit_lower_q);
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

  for (genvar u = 0; u < NumUpdates; u++) begin : g_fold_check
    for (genvar v = u + 1; v < NumUpdates; v++) begin : g_other
      `CHR_ASSERT(one_fold_per_entry, (lead_hit_q[u] & lead_hit_q[v]) == '0)
    end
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

  // BOUNDS FOR THE SAVE RECORD
  for (genvar n = 0; n < NumEntries; n++) begin : g_bounds
    assign bounds_o[n/NumBlocks][n%NumBlocks].zmin = entry_q[n].zmin;
    assign bounds_o[n/NumBlocks][n%NumBlocks].zmax = entry_q[n].zmax;
  end

endmodule
