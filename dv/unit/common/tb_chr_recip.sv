// Unit test of chr_recip against an integer model, for several input widths at once.
module tb_chr_recip;

  localparam int NumCfg = 7;
  localparam int CfgWidth[NumCfg] = '{2, 7, 12, 16, 24, 32, 64};
  localparam int RunCycles = 20000;
  localparam int Latency = chr_pkg::RecipLatency;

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

  // T[i] from its definition, in 64-bit integers
  function automatic longint unsigned base_at(input int index);
    if (index == 0) begin
      return (64'd1 << 24) - 1;
    end
    return (64'd1 << 34) / (64'd1024 + 64'(index));
  endfunction

  typedef struct {
    bit zero;
    longint unsigned mant;
    int exponent;
  } result_t;

  function automatic result_t model(input logic [63:0] value, input int width);
    result_t result;
    logic [127:0] shifted;
    int lead;
    int index;
    longint unsigned frac;
    longint unsigned delta;
    result.zero = (value == 0);
    result.mant = 0;
    result.exponent = 0;
    if (result.zero) begin
      return result;
    end
    lead = 0;
    for (int i = 0; i < width; i++) begin
      if (value[i]) begin
        lead = i;
      end
    end
    // Leading one moved to bit 127, then the next 10 and 12 bits are read
    shifted = 128'(value) << (127 - lead);
    index = int'(shifted[126:117]);
    frac = longint'(shifted[116:105]);
    delta = base_at(index) - base_at(index + 1);
    result.mant = base_at(index) - ((delta * frac) >> 12);
    result.exponent = lead;
    return result;
  endfunction

  for (genvar cfg = 0; cfg < NumCfg; cfg++) begin : g_cfg
    localparam int Width = CfgWidth[cfg];
    localparam int ExpWidth = $clog2(Width);

    logic valid_in = 1'b0;
    logic [Width-1:0] value_in = '0;
    logic valid_out;
    logic zero_out;
    logic [23:0] mant_out;
    logic [ExpWidth-1:0] exp_out;

    chr_recip #(
        .InWidth(Width)
    ) u_dut (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_in),
        .value_i(value_in),
        .valid_o(valid_out),
        .zero_o (zero_out),
        .mant_o (mant_out),
        .exp_o  (exp_out)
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
          if (zero_out !== expected.zero || 64'(mant_out) !== expected.mant ||
              int'(exp_out) != expected.exponent) begin
            $error("cfg %0d: 1/%0d gave zero %b mant %0d exp %0d, expected %b %0d %0d", cfg, value,
                   zero_out, mant_out, exp_out, expected.zero, expected.mant, expected.exponent);
            errors++;
          end else if (!expected.zero) begin
            // Accuracy of the meaning, with the input cut to 23 significant bits
            real approx;
            real exact;
            real rel;
            approx = real'(mant_out) / (2.0 ** (exp_out + 24));
            exact = 1.0 / real'(value);
            rel = (approx - exact) / exact;
            rel = (rel < 0.0) ? -rel : rel;
            if (rel > worst_error) begin
              worst_error = rel;
            end
            if (rel > 1.0e-6) begin
              $error("cfg %0d: 1/%0d off by %g", cfg, value, rel);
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
          $display("cfg %0d: width %0d, %0d results, worst relative error %g", cfg, Width, results,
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
    $display("tb_chr_recip: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_recip: FAIL");
    end
    $display("tb_chr_recip: PASS");
    $finish;
  end

endmodule
