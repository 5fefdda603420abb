// Unit test of chr_fifo against a queue model, for several shapes at once.
module tb_chr_fifo;

  localparam int NumCfg = 7;
  localparam int CfgWidth[NumCfg] = '{8, 8, 16, 12, 8, 70, 33};
  localparam int CfgDepth[NumCfg] = '{1, 3, 4, 5, 2, 64, 200};
  localparam bit CfgRam[NumCfg] = '{0, 0, 0, 1, 1, 1, 1};
  localparam int PhaseCycles = 1500;
  localparam int NumPhases = 6;
  localparam int RunCycles = PhaseCycles * NumPhases;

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
    localparam bit UseRam = CfgRam[cfg];
    localparam int CountWidth = $clog2(Depth + 1);

    logic local_reset = 1'b0;
    logic dut_rst_n;
    logic push_valid = 1'b0;
    logic push_ready;
    logic [Width-1:0] push_data = '0;
    logic pop_valid;
    logic pop_ready = 1'b0;
    logic [Width-1:0] pop_data;
    logic [CountWidth-1:0] count;
    logic full;

    assign dut_rst_n = rst_ni && !local_reset;

    chr_fifo #(
        .Width (Width),
        .Depth (Depth),
        .UseRam(UseRam)
    ) u_dut (
        .clk_i       (clk_i),
        .rst_ni      (dut_rst_n),
        .push_valid_i(push_valid),
        .push_ready_o(push_ready),
        .push_data_i (push_data),
        .pop_valid_o (pop_valid),
        .pop_ready_i (pop_ready),
        .pop_data_o  (pop_data),
        .count_o     (count),
        .full_o      (full)
    );

    logic [Width-1:0] model[$];
    int cycle = 0;
    int starved = 0;
    int stream_pops = 0;
    int phase;
    int push_percent;
    int pop_percent;

    function automatic logic [Width-1:0] random_data();
      logic [Width-1:0] value;
      value = '0;
      for (int i = 0; i < Width; i += 32) begin
        value = (value << 32) | Width'($urandom);
      end
      return value;
    endfunction

    always_comb begin
      phase = cycle / PhaseCycles;
      case (phase)
        0: begin
          push_percent = 50;
          pop_percent  = 50;
        end
        1: begin
          push_percent = 90;
          pop_percent  = 20;
        end
        2: begin
          push_percent = 20;
          pop_percent  = 90;
        end
        3: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        4: begin
          push_percent = 70;
          pop_percent  = 70;
        end
        default: begin
          push_percent = 100;
          pop_percent  = 0;
        end
      endcase
    end

    // Reset in mid-traffic
    initial begin
      wait (rst_ni);
      repeat (4 * PhaseCycles + 317 + cfg) @(posedge clk_i);
      #2 local_reset = 1'b1;
      repeat (3) @(posedge clk_i);
      #2 local_reset = 1'b0;
    end

    always @(posedge clk_i) begin
      if (!rst_ni) begin
        push_valid <= 1'b0;
        pop_ready  <= 1'b0;
      end else if (done[cfg]) begin
        // Keep an offered entry until it is taken
        if (push_ready) begin
          push_valid <= 1'b0;
        end
        pop_ready <= 1'b0;
      end else if (local_reset) begin
        model.delete();
        push_valid <= 1'b0;
        pop_ready  <= 1'b0;
        checks++;
        if (count != '0 || pop_valid || full) begin
          $error("cfg %0d: not empty in reset", cfg);
          errors++;
        end
      end else begin
        // CHECK STATE BEFORE THE EDGE
        checks++;
        if (int'(count) != model.size()) begin
          $error("cfg %0d: count %0d, model %0d", cfg, count, model.size());
          errors++;
        end
        if (full != (model.size() == Depth) || push_ready != !full) begin
          $error("cfg %0d: full %0d ready %0d with %0d entries", cfg, full, push_ready,
                 model.size());
          errors++;
        end
        if (pop_valid && model.size() == 0) begin
          $error("cfg %0d: valid while empty", cfg);
          errors++;
        end
        starved = (model.size() != 0 && !pop_valid) ? starved + 1 : 0;
        if (starved > 3) begin
          $error("cfg %0d: entries held back for %0d clocks", cfg, starved);
          errors++;
        end

        // POP SIDE
        if (pop_valid && pop_ready) begin
          checks++;
          if (pop_data !== model[0]) begin
            $error("cfg %0d: popped %h, expected %h", cfg, pop_data, model[0]);
            errors++;
          end
          void'(model.pop_front());
          if (phase == 3 && (cycle % PhaseCycles) >= 50) begin
            stream_pops++;
          end
        end

        // PUSH SIDE
        if (push_valid && push_ready) begin
          model.push_back(push_data);
        end

        // NEXT STIMULUS
        if (!(push_valid && !push_ready)) begin
          push_valid <= chance(push_percent);
          push_data  <= random_data();
        end
        pop_ready <= chance(pop_percent);

        cycle++;
        if (cycle == RunCycles) begin
          done[cfg] <= 1'b1;
          // One pop per clock while both sides stream, if two entries fit
          checks++;
          if (Depth >= 2 && stream_pops < PhaseCycles - 50 - 2) begin
            $error("cfg %0d: %0d pops in %0d streaming clocks", cfg, stream_pops, PhaseCycles - 50);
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
    $display("tb_chr_fifo: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_fifo: FAIL");
    end
    $display("tb_chr_fifo: PASS");
    $finish;
  end

endmodule
