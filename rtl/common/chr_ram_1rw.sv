// Single-port memory.
module chr_ram_1rw #(
    parameter  int unsigned Width     = 32,
    parameter  int unsigned Depth     = 256,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    /* verilator lint_off UNUSEDSIGNAL */  // flop storage has no reset
    input  logic                 rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  `include "chr_assert.svh"

  // MACRO CHOICE
`ifdef CHR_USE_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = (Width * Depth) > FlopLimitBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // SRAMs by depth, width and area in 0.001 um2
  localparam int unsigned NumKinds = 9;
  localparam int unsigned KindDepth[NumKinds] = '{64, 64, 64, 128, 256, 256, 64, 256, 2048};
  localparam int unsigned KindWidth[NumKinds] = '{21, 25, 28, 64, 32, 34, 256, 256, 39};
  localparam int unsigned KindArea[NumKinds] = '{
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

  function automatic int unsigned pick_kind();
    int unsigned best;
    longint unsigned best_area;
    longint unsigned area;
    int unsigned rows;
    int unsigned columns;
    best = 0;
    best_area = 0;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      rows = (Depth + KindDepth[kind] - 1) / KindDepth[kind];
      columns = (Width + KindWidth[kind] - 1) / KindWidth[kind];
      area = longint'(rows) * longint'(columns) * longint'(KindArea[kind]);
      if (kind == 0 || area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = pick_kind();

  // Read data appears one clock after a read and holds until the next read.
  // A write leaves it unchanged.
  if (!UseMacros) begin : g_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] rdata_d;
    logic [Width-1:0] rdata_q;

    // Storage is not reset
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        storage_q[addr_i] <= wdata_i;
      end
    end

    assign rdata_d = (req_i && !we_i) ? storage_q[addr_i] : rdata_q;

    always_ff @(posedge clk_i) begin
      rdata_q <= rdata_d;
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = KindDepth[Kind];
    localparam int unsigned MacroWidth = KindWidth[Kind];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Banks = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [PaddedWidth-1:0] wdata_padded;
    logic [MacroAddrWidth-1:0] addr_low;
    logic [BankWidth-1:0] bank_sel;
    logic [BankWidth-1:0] rbank_d;
    logic [BankWidth-1:0] rbank_q;
    logic [Banks-1:0][PaddedWidth-1:0] bank_rdata;

    assign wdata_padded = PaddedWidth'(wdata_i);

    // Address split
    if (AddrWidth > MacroAddrWidth) begin : g_split
      assign addr_low = addr_i[MacroAddrWidth-1:0];
      assign bank_sel = BankWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_single
      assign addr_low = MacroAddrWidth'(addr_i);
      assign bank_sel = '0;
    end

    // Remember which bank was read because the other banks keep old data.
    assign rbank_d = (req_i && !we_i) ? bank_sel : rbank_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rbank_q <= '0;
      end else begin
        rbank_q <= rbank_d;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */  // padding bits above Width are never read
    logic [PaddedWidth-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */
    assign rdata_padded = bank_rdata[rbank_q];
    assign rdata_o = rdata_padded[Width-1:0];

    // MACRO ARRAY
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic bank_ce;

      assign bank_ce = req_i && (bank_sel == BankWidth'(bank));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] macro_wdata;
        logic [MacroWidth-1:0] macro_rdata;

        assign macro_wdata = wdata_padded[column*MacroWidth+:MacroWidth];
        assign bank_rdata[bank][column*MacroWidth+:MacroWidth] = macro_rdata;

        case (Kind)
          0: begin : g_sram64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_sram64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_sram64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : g_sram128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : g_sram256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : g_sram256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : g_sram64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : g_sram256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : g_sram2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (bank_ce),
                .we_in  (we_i),
                .addr_in(addr_low),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth))
  `CHR_ASSERT_KNOWN(request_known, req_i)
  `CHR_ASSERT_KNOWN(write_known, req_i && we_i)

endmodule
