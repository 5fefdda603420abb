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
  localparam bit UseMacros = (Width * Depth) > chr_ram_pkg::FlopLimitBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  localparam int unsigned Kind = chr_ram_pkg::pick_kind(1'b1, Depth, Width);

  // Read data appears one clock after re_i and holds until the next read. A
  // read and a write of the same address in one clock return the old data.
  if (!UseMacros) begin : g_flops
    logic [Width-1:0] storage_q[Depth];
    logic [Width-1:0] rdata_d;
    logic [Width-1:0] rdata_q;
    logic [Width-1:0] storage_rdata;

    // Entries are selected by compare where Depth is not a power of two, so an address past
    // Depth reads zero and writes nothing.
    if (Depth == (2 ** AddrWidth)) begin : g_full
      // Storage is not reset
      always_ff @(posedge clk_i) begin
        if (we_i) begin
          storage_q[waddr_i] <= wdata_i;
        end
      end

      assign storage_rdata = storage_q[raddr_i];

    end else begin : g_partial
      for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
        // Storage is not reset
        always_ff @(posedge clk_i) begin
          if (we_i && (waddr_i == AddrWidth'(entry))) begin
            storage_q[entry] <= wdata_i;
          end
        end
      end

      always_comb begin
        storage_rdata = '0;
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (raddr_i == AddrWidth'(entry)) begin
            storage_rdata = storage_q[entry];
          end
        end
      end
    end

    assign rdata_d = re_i ? storage_rdata : rdata_q;

    always_ff @(posedge clk_i) begin
      rdata_q <= rdata_d;
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = chr_ram_pkg::RegfileDepth[Kind];
    localparam int unsigned MacroWidth = chr_ram_pkg::RegfileWidth[Kind];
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
    // Banks are selected by compare, so a bank number past Banks stays in range.
    always_comb begin
      rdata_padded = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (rbank_q == BankWidth'(bank)) begin
          rdata_padded = bank_rdata[bank];
        end
      end
    end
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
