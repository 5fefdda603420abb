// Unit test of chr_rr_arb against a round-robin model, for several sizes at once.
module tb_chr_rr_arb;

  localparam int NumCfg = 7;
  localparam int CfgN[NumCfg] = '{1, 2, 3, 5, 8, 10, 28};  // 10 and 28 as in the memory port
  localparam int PhaseCycles = 2000;
  localparam int NumPhases = 4;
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
    localparam int N = CfgN[cfg];
    localparam int IdxWidth = (N > 1) ? $clog2(N) : 1;

    logic [N-1:0] req = '0;
    logic accept = 1'b0;
    logic [N-1:0] gnt;
    logic [IdxWidth-1:0] gnt_idx;

    chr_rr_arb #(
        .N(N)
    ) u_dut (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (req),
        .accept_i (accept),
        .gnt_o    (gnt),
        .gnt_idx_o(gnt_idx)
    );

    // Model state
    int pointer = 0;
    bit holding = 1'b0;
    int held = 0;
    int waited[N];
    int cycle = 0;
    int phase;
    int last_accepted = -1;

    assign phase = cycle / PhaseCycles;

    function automatic int model_grant(input logic [N-1:0] requests);
      if (holding && requests[held]) begin
        return held;
      end
      for (int offset = 0; offset < N; offset++) begin
        if (requests[(pointer+offset)%N]) begin
          return (pointer + offset) % N;
        end
      end
      return -1;
    endfunction

    always @(posedge clk_i) begin
      if (!rst_ni || done[cfg]) begin
        req <= '0;
        accept <= 1'b0;
      end else begin
        int expected;
        logic [N-1:0] next_req;
        expected = model_grant(req);

        // GRANT CHECK
        checks++;
        if (expected < 0) begin
          if (gnt != '0) begin
            $error("cfg %0d: grant %b without request", cfg, gnt);
            errors++;
          end
        end else if (gnt != (N'(1) << expected) || int'(gnt_idx) != expected) begin
          $error("cfg %0d: req %b grant %b idx %0d, expected %0d", cfg, req, gnt, gnt_idx,
                 expected);
          errors++;
        end

        // Every steady requester is served within N accepted grants
        for (int i = 0; i < N; i++) begin
          if (!req[i] || (accept && expected == i)) begin
            waited[i] = 0;
          end else if (accept) begin
            waited[i]++;
            if (waited[i] >= N) begin
              $error("cfg %0d: requester %0d passed over %0d times", cfg, i, waited[i]);
              errors++;
            end
          end
        end

        // Strict rotation while everyone requests and every grant is taken
        if (phase == 2 && accept && expected >= 0) begin
          checks++;
          if (last_accepted >= 0 && expected != (last_accepted + 1) % N) begin
            $error("cfg %0d: grant %0d after %0d", cfg, expected, last_accepted);
            errors++;
          end
          last_accepted = expected;
        end

        // MODEL UPDATE
        if (expected >= 0 && accept) begin
          pointer = (expected + 1) % N;
          holding = 1'b0;
        end else if (expected >= 0) begin
          holding = 1'b1;
          held = expected;
        end else begin
          holding = 1'b0;
        end

        // NEXT STIMULUS
        next_req = req;
        case (phase)
          0, 3: begin
            // Requests behave as valid: held until their grant is accepted
            if (expected >= 0 && accept) begin
              next_req[expected] = 1'b0;
            end
            for (int i = 0; i < N; i++) begin
              if (!next_req[i] && chance(phase == 0 ? 30 : 80)) begin
                next_req[i] = 1'b1;
              end
            end
          end
          1: begin
            // Requests come and go freely
            for (int i = 0; i < N; i++) begin
              next_req[i] = chance(50);
            end
          end
          default: begin
            next_req = '1;
          end
        endcase
        req <= next_req;
        accept <= (next_req != '0) && (phase == 2 || chance(60));

        cycle++;
        if (cycle == RunCycles) begin
          done[cfg] <= 1'b1;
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
    $display("tb_chr_rr_arb: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_rr_arb: FAIL");
    end
    $display("tb_chr_rr_arb: PASS");
    $finish;
  end

endmodule
