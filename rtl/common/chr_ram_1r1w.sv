// Memory with one read port and one write port.
module chr_ram_1r1w #(
    parameter  int unsigned Width     = 32,
    parameter  int unsigned Depth     = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    /* verilator lint_off UNUSEDSIGNAL */  // flop storage has no reset
    input  logic                 rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_on SYNCASYNCNET */
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  `include "chr_assert.svh"

  // MACRO CHOICE
`ifdef CHR_USE_MACROS
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseMacros = (Width * Depth) > FlopLimitBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  // Register files by depth, width and area in 0.001 um2
  localparam int unsigned NumKinds = 3;
  localparam int unsigned KindDepth[NumKinds] = '{32, 64, 128};
  localparam int unsigned KindWidth[NumKinds] = '{46, 64, 64};
  localparam int unsigned KindArea[NumKinds] = '{82413, 229324, 275188};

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

  // Read data appears one clock after re_i and holds until the next read. A
  // read and a write of the same address in one clock return the old data.
  if (!UseMacros) begin : g_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] rdata_d;
    logic [Width-1:0] rdata_q;

    // Storage is not reset
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        storage_q[waddr_i] <= wdata_i;
      end
    end

    assign rdata_d = re_i ? storage_q[raddr_i] : rdata_q;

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
    logic [MacroAddrWidth-1:0] raddr_low;
    logic [MacroAddrWidth-1:0] waddr_low;
    logic [BankWidth-1:0] rbank;
    logic [BankWidth-1:0] wbank;
    logic [BankWidth-1:0] rbank_d;
    logic [BankWidth-1:0] rbank_q;
    logic [Banks-1:0][PaddedWidth-1:0] bank_rdata;

    assign wdata_padded = PaddedWidth'(wdata_i);

    // Address split
    if (AddrWidth > MacroAddrWidth) begin : g_split
      assign raddr_low = raddr_i[MacroAddrWidth-1:0];
      assign waddr_low = waddr_i[MacroAddrWidth-1:0];
      assign rbank = BankWidth'(raddr_i[AddrWidth-1:MacroAddrWidth]);
      assign wbank = BankWidth'(waddr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_single
      assign raddr_low = MacroAddrWidth'(raddr_i);
      assign waddr_low = MacroAddrWidth'(waddr_i);
      assign rbank = '0;
      assign wbank = '0;
    end

    // Remember which bank was read because the unread banks keep old data.
    assign rbank_d = re_i ? rbank : rbank_q;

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
      logic bank_re;
      logic bank_we;

      assign bank_re = re_i && (rbank == BankWidth'(bank));
      assign bank_we = we_i && (wbank == BankWidth'(bank));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [MacroWidth-1:0] macro_wdata;
        logic [MacroWidth-1:0] macro_rdata;

        assign macro_wdata = wdata_padded[column*MacroWidth+:MacroWidth];
        assign bank_rdata[bank][column*MacroWidth+:MacroWidth] = macro_rdata;

        if (Kind == 0) begin : g_rf32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (raddr_low),
              .rdata_out(macro_rdata),
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (waddr_low),
              .wdata_in (macro_wdata),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (Kind == 1) begin : g_rf64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (raddr_low),
              .rdata_out(macro_rdata),
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (waddr_low),
              .wdata_in (macro_wdata),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_rf128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (raddr_low),
              .rdata_out(macro_rdata),
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (waddr_low),
              .wdata_in (macro_wdata),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end
  end

  // ASSERTIONS
  `CHR_ASSERT(read_addr_in_range, re_i |-> (32'(raddr_i) < Depth))
  `CHR_ASSERT(write_addr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `CHR_ASSERT_KNOWN(read_enable_known, re_i)
  `CHR_ASSERT_KNOWN(write_enable_known, we_i)

endmodule
