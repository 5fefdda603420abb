// Unit test of chr_ram_1r1w against an array model, for several shapes at once.
module tb_chr_ram_1r1w;

  localparam int NumCfg = 6;
  localparam int CfgWidth[NumCfg] = '{8, 32, 90, 128, 64, 100};
  localparam int CfgDepth[NumCfg] = '{5, 64, 50, 64, 300, 40};
  // Macro expected with CHR_USE_MACROS, or 0 for flops
  localparam int CfgMacroDepth[NumCfg] = '{0, 0, 32, 64, 128, 0};
  localparam int CfgMacroWidth[NumCfg] = '{0, 0, 46, 64, 64, 0};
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

    logic re = 1'b0;
    logic [AddrWidth-1:0] raddr = '0;
    logic [Width-1:0] rdata;
    logic we = 1'b0;
    logic [AddrWidth-1:0] waddr = '0;
    logic [Width-1:0] wdata = '0;

    chr_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata)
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
    int collisions = 0;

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
        re <= 1'b0;
        we <= 1'b0;
      end else begin
        // Read data, or the data of the last read while no read happens
        if (expect_valid) begin
          checks++;
          if (rdata !== expected) begin
            $error("cfg %0d: read %h, expected %h", cfg, rdata, expected);
            errors++;
          end
        end

        // Apply this clock's accesses to the model, read first
        if (re) begin
          expected = model[raddr];
          expect_valid = 1'b1;
          if (we && waddr == raddr) begin
            collisions++;
          end
        end
        if (we) begin
          model[waddr] = wdata;
        end

        // Fill every word first, then mix reads and writes
        if (cycle < Depth) begin
          we    <= 1'b1;
          waddr <= AddrWidth'(cycle);
          wdata <= random_data();
          re    <= 1'b0;
        end else begin
          logic [AddrWidth-1:0] address;
          address = random_addr();
          re    <= chance(60);
          raddr <= address;
          we    <= chance(60);
          waddr <= chance(30) ? address : random_addr();
          wdata <= random_data();
        end

        cycle++;
        if (cycle == RunCycles) begin
          done[cfg] <= 1'b1;
          checks++;
          if (collisions < 50) begin
            $error("cfg %0d: only %0d same-address collisions", cfg, collisions);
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
    $display("tb_chr_ram_1r1w: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_ram_1r1w: FAIL");
    end
    $display("tb_chr_ram_1r1w: PASS");
    $finish;
  end

endmodule
