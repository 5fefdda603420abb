// Memory macros of the PDK and the choice among them.
package chr_ram_pkg;

  // Builds without CHR_USE_MACROS read only the kind tables.
  /* verilator lint_off UNUSEDPARAM */

  // Arrays up to this size stay in flops.
  localparam int unsigned FlopLimitBits = 4096;

  /* verilator lint_on UNUSEDPARAM */

  // REGISTER FILES (one read and one write port)
  localparam int unsigned NumRegfileKinds = 3;
  localparam int unsigned RegfileDepth[NumRegfileKinds] = '{32, 64, 128};
  localparam int unsigned RegfileWidth[NumRegfileKinds] = '{46, 64, 64};
  localparam int unsigned RegfileArea[NumRegfileKinds] = '{82413, 229324, 275188};  // 0.001 um2

  // SRAMS (one port)
  localparam int unsigned NumSramKinds = 9;
  localparam int unsigned SramDepth[NumSramKinds] = '{64, 64, 64, 128, 256, 256, 64, 256, 2048};
  localparam int unsigned SramWidth[NumSramKinds] = '{21, 25, 28, 64, 32, 34, 256, 256, 39};
  localparam int unsigned SramArea[NumSramKinds] = '{
      56435,
      67185,
      75247,
      343985,
      343985,
      365484,
      1517411,
      2751883,
      3353857
  };

  // Kind of the family with the least area for an array of depth by width, the first on a tie.
  function automatic int unsigned pick_kind(input bit regfile, input int unsigned depth,
                                            input int unsigned width);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned kinds;
    int unsigned kind_depth;
    int unsigned kind_width;
    int unsigned kind_area;
    int unsigned rows;
    int unsigned columns;
    best = 0;
    best_area = 0;
    kinds = regfile ? NumRegfileKinds : NumSramKinds;
    for (int unsigned kind = 0; kind < kinds; kind++) begin
      kind_depth = regfile ? RegfileDepth[kind] : SramDepth[kind];
      kind_width = regfile ? RegfileWidth[kind] : SramWidth[kind];
      kind_area  = regfile ? RegfileArea[kind] : SramArea[kind];
      rows = (depth + kind_depth - 1) / kind_depth;
      columns = (width + kind_width - 1) / kind_width;
      area = longint'(rows) * longint'(columns) * longint'(kind_area);
      if (kind == 0 || area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
