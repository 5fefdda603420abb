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
  localparam bit UseMacros = (Width * Depth) > chr_ram_pkg::FlopLimitBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  localparam int unsigned Kind = chr_ram_pkg::pick_kind(1'b0, Depth, Width);

  // Read data appears one clock after a read and holds until the next read.
  // A write leaves it unchanged.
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
        if (req_i && we_i) begin
          storage_q[addr_i] <= wdata_i;
        end
      end

      assign storage_rdata = storage_q[addr_i];

    end else begin : g_partial
      for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
        // Storage is not reset
        always_ff @(posedge clk_i) begin
          if (req_i && we_i && (addr_i == AddrWidth'(entry))) begin
            storage_q[entry] <= wdata_i;
          end
        end
      end

      always_comb begin
        storage_rdata = '0;
        for (int unsigned entry = 0; entry < Depth; entry++) begin
          if (addr_i == AddrWidth'(entry)) begin
            storage_rdata = storage_q[entry];
          end
        end
      end
    end

    assign rdata_d = (req_i && !we_i) ? storage_rdata : rdata_q;

    always_ff @(posedge clk_i) begin
      rdata_q <= rdata_d;
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros
    localparam int unsigned MacroDepth = chr_ram_pkg::SramDepth[Kind];
    localparam int unsigned MacroWidth = chr_ram_pkg::SramWidth[Kind];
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
