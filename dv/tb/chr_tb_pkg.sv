package chr_tb_pkg;

  typedef logic [7:0] byte_t;
  typedef logic [7:0] bytes_t[$];
  typedef logic [31:0] words_t[$];
  typedef logic [63:0] rng_t;

  // AXI RESPONSES
  /* verilator lint_off UNUSEDPARAM */  // the full set, for tests
  localparam int RespOkay = 0;
  localparam int RespExOkay = 1;
  localparam int RespSlvErr = 2;
  localparam int RespDecErr = 3;
  /* verilator lint_on UNUSEDPARAM */

  // Returned by a driver task whose access was cut short by a hardware reset.
  localparam int RespAborted = -1;

  // RANDOM NUMBERS
  // Every model draws from its own xorshift generator, seeded from the run's seed and a salt,
  // so that a stream depends only on the model's own activity and not on the simulator.
  function automatic rng_t rng_seed(input int unsigned seed, input int unsigned salt);
    /* verilator no_inline_task */  // pure, called from many places
    rng_t z;
    z = {seed, salt} + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    if (z == '0) z = 64'h1;
    return z;
  endfunction

  function automatic logic [31:0] rng_next(inout rng_t state);
    /* verilator lint_off UNUSEDSIGNAL */  // the high half of the product is the draw
    rng_t product;
    /* verilator lint_on UNUSEDSIGNAL */
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    product = state * 64'h2545_F491_4F6C_DD1D;
    return product[63:32];
  endfunction

  function automatic int unsigned rng_range(inout rng_t state, input int unsigned low,
                                            input int unsigned high);
    logic [31:0] draw;
    if (high <= low) return low;
    draw = rng_next(state);
    return low + int'(draw % (high - low + 1));
  endfunction

  function automatic bit rng_percent(inout rng_t state, input int unsigned percent);
    logic [31:0] draw;
    if (percent == 0) return 1'b0;
    draw = rng_next(state);
    return (draw % 100) < percent;
  endfunction

  function automatic bit rng_permille(inout rng_t state, input int unsigned permille);
    logic [31:0] draw;
    if (permille == 0) return 1'b0;
    draw = rng_next(state);
    return (draw % 1000) < permille;
  endfunction

  // The run's seed is +seed=N, else a draw of the simulator's own seeded generator.
  function automatic int unsigned run_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    return seed;
  endfunction

  // HELPERS
  function automatic string resp_name(input int resp);
    /* verilator no_inline_task */  // pure, called from many places
    case (resp)
      0: return "OKAY";
      1: return "EXOKAY";
      2: return "SLVERR";
      3: return "DECERR";
      default: return "ABORTED";
    endcase
  endfunction

endpackage
