// Unit test of chr_log2 against a real-arithmetic model, for several input widths at once.
module tb_chr_log2;

  localparam int NumCfg = 7;
  localparam int CfgWidth[NumCfg] = '{2, 7, 12, 16, 24, 32, 64};
  localparam int RunCycles = 20000;
  localparam int Latency = chr_pkg::Log2Latency;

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

  // LT[i] from a natural log, corrected by one step where the rounded result
  // is off its interval [2^((k-0.5)/256), 2^((k+0.5)/256)).
  function automatic int fraction_at(input int index);
    real x;
    int  k;
    x = 1.0 + real'(index) / 256.0;
    k = int'($floor(256.0 * $ln(x) / $ln(2.0) + 0.5));
    if (x < 2.0 ** ((real'(k) - 0.5) / 256.0)) begin
      k--;
    end else if (x >= 2.0 ** ((real'(k) + 0.5) / 256.0)) begin
      k++;
    end
    return k;
  endfunction

  typedef struct {
    bit zero;
    longint unsigned log;
  } result_t;

  function automatic result_t model(input logic [63:0] value, input int width);
    result_t result;
    logic [127:0] shifted;
    int lead;
    result.zero = (value == 0);
    result.log  = 0;
    if (result.zero) begin
      return result;
    end
    lead = 0;
    for (int i = 0; i < width; i++) begin
      if (value[i]) begin
        lead = i;
      end
    end
    shifted = 128'(value) << (127 - lead);
    result.log = longint'(lead) * 256 + longint'(fraction_at(int'(shifted[126:119])));
    return result;
  endfunction

  for (genvar cfg = 0; cfg < NumCfg; cfg++) begin : g_cfg
    localparam int Width = CfgWidth[cfg];
    localparam int LogWidth = $clog2(Width) + 9;

    logic valid_in = 1'b0;
    logic [Width-1:0] value_in = '0;
    logic valid_out;
    logic zero_out;
    logic [LogWidth-1:0] log_out;

    chr_log2 #(
        .InWidth(Width)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_in),
        .value_i(value_in),
        .valid_o(valid_out),
        .zero_o (zero_out),
        .log_o  (log_out)
    );

    logic [Width-1:0] sent[$];
    int sent_time[$];
    int cycle = 0;
    int results = 0;
    real worst_error = 0.0;

    function automatic logic [Width-1:0] random_value();
      logic [63:0] value;
      int lead;
      int pick;
      value = {$urandom, $urandom};
      pick  = $urandom_range(9, 0);
      case (pick)
        0: return '0;
        1: return '1;
        2: return Width'(1) << $urandom_range(Width - 1, 0);
        3: return Width'(1);
        default: begin
          lead  = $urandom_range(Width - 1, 0);
          value = value & ((64'd1 << lead) - 1);
          value = value | (64'd1 << lead);
          return Width'(value);
        end
      endcase
    endfunction

    always @(posedge clk_i) begin
      if (!rst_ni || done[cfg]) begin
        valid_in <= 1'b0;
      end else begin
        // RESULT CHECK
        if (valid_out) begin
          logic [Width-1:0] value;
          result_t expected;
          value = sent.pop_front();
          expected = model(64'(value), Width);
          checks++;
          results++;
          if (cycle - sent_time.pop_front() != Latency) begin
            $error("cfg %0d: latency is not %0d", cfg, Latency);
            errors++;
          end
          if (zero_out !== expected.zero || 64'(log_out) !== expected.log) begin
            $error("cfg %0d: log2(%0d) gave zero %b log %0d, expected %b %0d", cfg, value,
                   zero_out, log_out, expected.zero, expected.log);
            errors++;
          end else if (!expected.zero) begin
            // Accuracy of the meaning, with the input cut to 9 significant bits
            real diff;
            diff = real'(log_out) / 256.0 - $ln(real'(value)) / $ln(2.0);
            diff = (diff < 0.0) ? -diff : diff;
            if (diff > worst_error) begin
              worst_error = diff;
            end
            if (diff > 0.0076) begin
              $error("cfg %0d: log2(%0d) off by %g", cfg, value, diff);
              errors++;
            end
          end
        end

        // NEXT INPUT
        if (chance(75)) begin
          logic [Width-1:0] value;
          value = random_value();
          valid_in <= 1'b1;
          value_in <= value;
          sent.push_back(value);
          sent_time.push_back(cycle + 1);
        end else begin
          valid_in <= 1'b0;
          value_in <= Width'($urandom);
        end

        cycle++;
        if (cycle == RunCycles) begin
          done[cfg] <= 1'b1;
          checks++;
          if (results < RunCycles / 2) begin
            $error("cfg %0d: only %0d results", cfg, results);
            errors++;
          end
          $display("cfg %0d: width %0d, %0d results, worst absolute error %g", cfg, Width, results,
                   worst_error);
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
    $display("tb_chr_log2: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_log2: FAIL");
    end
    $display("tb_chr_log2: PASS");
    $finish;
  end

endmodule
