// Unit test of chr_ram_1rw against an array model, for several shapes at once.
module tb_chr_ram_1rw;

  localparam int NumCfg = 7;
  localparam int CfgWidth[NumCfg] = '{16, 32, 21, 64, 32, 39, 100};
  localparam int CfgDepth[NumCfg] = '{10, 128, 200, 128, 256, 2048, 70};
  // Macro expected with CHR_USE_MACROS, or 0 for flops
  localparam int CfgMacroDepth[NumCfg] = '{0, 0, 64, 128, 256, 2048, 64};
  localparam int CfgMacroWidth[NumCfg] = '{0, 0, 21, 64, 32, 39, 25};
  localparam int RunCycles = 6000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  int errors = 0;
  int checks = 0;
  logic [NumCfg-1:0] done = '0;

  always #5 clk_i = !clk_i;

  initial begin
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
  end

  function automatic bit chance(input int percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  for (genvar cfg = 0; cfg < NumCfg; cfg++) begin : g_cfg
    localparam int Width = CfgWidth[cfg];
    localparam int Depth = CfgDepth[cfg];
    localparam int AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

    logic req = 1'b0;
    logic we = 1'b0;
    logic [AddrWidth-1:0] addr = '0;
    logic [Width-1:0] wdata = '0;
    logic [Width-1:0] rdata;

    chr_ram_1rw #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

`ifdef CHR_USE_MACROS
    if (CfgMacroDepth[cfg] != 0) begin : g_macro_check
      initial begin
        #1;
        checks++;
        if (u_dut.g_macros.MacroDepth != CfgMacroDepth[cfg] ||
            u_dut.g_macros.MacroWidth != CfgMacroWidth[cfg]) begin
          $error("cfg %0d: macro %0dx%0d, expected %0dx%0d", cfg, u_dut.g_macros.MacroDepth,
                 u_dut.g_macros.MacroWidth, CfgMacroDepth[cfg], CfgMacroWidth[cfg]);
          errors++;
        end
        $display("cfg %0d: %0dx%0d in %0d by %0d macros of %0dx%0d", cfg, Depth, Width,
                 u_dut.g_macros.Banks, u_dut.g_macros.Columns, u_dut.g_macros.MacroDepth,
                 u_dut.g_macros.MacroWidth);
      end
    end else begin : g_flop_check
      initial begin
        #1;
        checks++;
        if ($bits(u_dut.g_flops.rdata_q) != Width) begin
          $error("cfg %0d: flop storage expected", cfg);
          errors++;
        end
      end
    end
`endif

    logic [Width-1:0] model[Depth];
    logic [Width-1:0] expected;
    bit expect_valid = 1'b0;
    int cycle = 0;
    int writes_after_read = 0;

    function automatic logic [Width-1:0] random_data();
      logic [Width-1:0] value;
      value = '0;
      for (int i = 0; i < Width; i += 32) begin
        value = (value << 32) | Width'($urandom);
      end
      return value;
    endfunction

    function automatic logic [AddrWidth-1:0] random_addr();
      return AddrWidth'($urandom_range(Depth - 1, 0));
    endfunction

    always @(posedge clk_i) begin
      if (!rst_ni || done[cfg]) begin
        req <= 1'b0;
        we  <= 1'b0;
      end else begin
        // Read data, or the data of the last read while writes go on
        if (expect_valid) begin
          checks++;
          if (rdata !== expected) begin
            $error("cfg %0d: read %h, expected %h", cfg, rdata, expected);
            errors++;
          end
        end

        if (req && !we) begin
          expected = model[addr];
          expect_valid = 1'b1;
        end
        if (req && we) begin
          model[addr] = wdata;
          writes_after_read += expect_valid;
        end

        // Fill every word first, then mix reads, writes and idle clocks
        if (cycle < Depth) begin
          req   <= 1'b1;
          we    <= 1'b1;
          addr  <= AddrWidth'(cycle);
          wdata <= random_data();
        end else begin
          req   <= chance(70);
          we    <= chance(45);
          addr  <= random_addr();
          wdata <= random_data();
        end

        cycle++;
        if (cycle == RunCycles) begin
          done[cfg] <= 1'b1;
          checks++;
          if (writes_after_read < 100) begin
            $error("cfg %0d: only %0d writes while read data was held", cfg, writes_after_read);
            errors++;
          end
        end
      end
    end
  end

  initial begin
    fork
      begin
        wait (done == '1);
      end
      begin
        repeat (RunCycles * 3) @(posedge clk_i);
        $error("timeout");
        errors++;
      end
    join_any
    repeat (2) @(posedge clk_i);
    $display("tb_chr_ram_1rw: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_ram_1rw: FAIL");
    end
    $display("tb_chr_ram_1rw: PASS");
    $finish;
  end

endmodule
