// Unit test of the four-sample resolve against real-arithmetic models of every target format.
module tb_chr_tile_buf_resolve;
  import chr_pkg::*;
  import tb_chr_tile_buf_model_pkg::*;

  localparam int Latency = 4;
  localparam int WordsPerFormat = 3000;
  localparam format_e Formats[8] = '{FMT_RGBA8, FMT_SRGB8_A8, FMT_RGB565, FMT_RGBA4, FMT_RGB10A2,
                                     FMT_R8, FMT_RG8, FMT_RGBA16F};

  logic         clk_i = 1'b0;
  format_e      fmt;
  word_t        word;
  logic [127:0] result;
  int           errors = 0;
  int           checks = 0;

  always #5 clk_i = !clk_i;

  chr_tile_buf_resolve u_dut (
      .clk_i   (clk_i),
      .fmt_i   (fmt),
      .word_i  (word),
      .result_o(result)
  );

  // STIMULUS
  logic [15:0] base_half;

  function automatic logic [15:0] random_half();
    case ($urandom_range(11, 0))
      0: return {1'($urandom), 5'd0, 10'($urandom)};  // zero or denormal
      1: return {1'($urandom), 5'd31, 10'(($urandom_range(3, 0) == 0) ? $urandom : 0)};
      2: return base_half;
      3: return base_half ^ 16'h8000;
      4: return {1'($urandom), 5'($urandom_range(2, 1)), 10'($urandom)};
      5: return {1'($urandom), 5'd30, 10'($urandom)};
      6: return base_half + 16'($urandom_range(2, 0));
      default: return {1'($urandom), 5'($urandom_range(30, 1)), 10'($urandom)};
    endcase
  endfunction

  function automatic word_t random_word(input format_e format);
    word_t value;
    for (int index = 0; index < 16; index++) begin
      value[32*index+:32] = $urandom;
    end
    if (format == FMT_RGBA16F) begin
      base_half = {1'($urandom), 5'($urandom_range(30, 1)), 10'($urandom)};
      for (int index = 0; index < 32; index++) begin
        value[16*index+:16] = random_half();
      end
    end else if ($urandom_range(3, 0) == 0) begin
      // Samples alike but for a low bit, to reach every rounding case
      for (int index = 1; index < 16; index++) begin
        value[32*index+:32] = value[31:0] ^ (32'($urandom) & 32'h0303_0303);
      end
    end
    return value;
  endfunction

  function automatic logic [127:0] expected_result(input word_t value, input format_e format);
    logic [127:0] expected;
    if (format == FMT_RGBA16F) begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        for (int channel = 0; channel < 4; channel++) begin
          logic [3:0][15:0] values;
          for (int sample = 0; sample < 4; sample++) begin
            values[sample] = value[256*pixel+64*sample+16*channel+:16];
          end
          expected[64*pixel+16*channel+:16] = half_mean(values);
        end
      end
    end else begin
      for (int pixel = 0; pixel < 4; pixel++) begin
        expected[32*pixel+:32] = narrow_mean(value[128*pixel+:128], format);
      end
    end
    return expected;
  endfunction

  // TABLE CHECK
  // The generated tables must agree with the formulas before the models are trusted.
  initial begin
    for (int code = 0; code < 256; code++) begin
      checks++;
      if (encode(decode(code)) != code) begin
        $error("ENC[DEC[%0d]] is %0d", code, encode(decode(code)));
        errors++;
      end
    end
  end

  // RUN
  initial begin
    word_t sent[$];
    fmt  = FMT_RGBA8;
    word = '0;
    foreach (Formats[index]) begin
      fmt = Formats[index];
      sent.delete();
      for (int cycle = 0; cycle < WordsPerFormat + Latency - 1; cycle++) begin
        if (cycle < WordsPerFormat) begin
          word = random_word(fmt);
          sent.push_back(word);
        end
        @(posedge clk_i);
        #1;
        if (cycle >= Latency - 1) begin
          word_t        input_word;
          logic [127:0] expected;
          logic [127:0] mask;
          input_word = sent.pop_front();
          expected = expected_result(input_word, fmt);
          mask = (fmt == FMT_RGBA16F) ? '1 : {4{stored_mask(fmt)}};
          checks++;
          if (((result ^ expected) & mask) != '0) begin
            errors++;
            if (errors < 20) begin
              $error("%s: word %h gave %h, expected %h", fmt.name(), input_word, result & mask,
                     expected & mask);
            end
          end
        end
      end
    end
    $display("tb_chr_tile_buf_resolve: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_tile_buf_resolve: FAIL");
    end
    $display("tb_chr_tile_buf_resolve: PASS");
    $finish;
  end

endmodule
