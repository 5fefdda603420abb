// Unit test of chr_tex_filter against a model of the filtering rules.
module tb_chr_tex_filter;

  import chr_pkg::*;
  import chr_tex_pkg::*;
  import chr_tb_pkg::*;

  localparam int NumRequests = 3000;
  localparam int RateSteps = 300;
  localparam int WatchdogCycles = 2000;
  localparam int HaltedCtx = NumContexts - 1;  // held halted for the whole run

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT
  logic [NumContexts-1:0] ctx_halt;
  logic in_valid;
  logic in_ready;
  tex_data_t in;
  logic rsp_valid;
  logic rsp_ready;
  tex_rsp_t rsp;

  chr_tex_filter u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ctx_halt_i (ctx_halt),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_i       (in),
      .rsp_valid_o(rsp_valid),
      .rsp_ready_i(rsp_ready),
      .rsp_o      (rsp)
  );

  typedef struct {
    logic [TexTagWidth-1:0] tag;
    color_t [3:0]           texel;
    string                  what;
  } expect_t;

  rng_t rng;
  longint now = 0;
  longint last_progress = 0;
  int errors = 0;
  int checks = 0;
  int returned = 0;
  int sent_requests = 0;
  int format_count[9];
  int special_count = 0;
  int probe_count[5];
  tex_data_t steps[NumContexts][$];
  expect_t expected[NumContexts][$];
  logic [11:0] srgb_linear[256];

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  function automatic int draw(input int low, input int high);
    return int'(rng_range(rng, low, high));
  endfunction

  function automatic bit chance(input int percent);
    return rng_percent(rng, percent);
  endfunction

  // MODEL: UNORM
  // Bit repetition from the top, one bit at a time.
  function automatic int widen(input int value, input int from, input int to);
    int result;
    result = 0;
    for (int b = 0; b < to; b++) begin
      result = (result << 1) | ((value >> (from - 1 - (b % from))) & 1);
    end
    return result;
  endfunction

  function automatic real srgb_to_linear(input real x);
    if (x <= 0.04045) return x / 12.92;
    return $pow((x + 0.055) / 1.055, 2.4);
  endfunction

  // Channels at filter precision and their widths.
  function automatic void decode(input format_e fmt, input logic [63:0] t, output int value[4],
                                 output int bits[4]);
    bits  = '{8, 8, 8, 8};
    value = '{0, 0, 0, 255};
    case (fmt)
      FMT_RGBA8: value = '{t[7:0], t[15:8], t[23:16], t[31:24]};
      FMT_SRGB8_A8: begin
        value = '{srgb_linear[t[7:0]], srgb_linear[t[15:8]], srgb_linear[t[23:16]], t[31:24]};
        bits  = '{12, 12, 12, 8};
      end
      FMT_RGB565:
      value = '{widen(t[15:11], 5, 8), widen(t[10:5], 6, 8), widen(t[4:0], 5, 8), 255};
      FMT_RGBA4:
      value = '{
          widen(t[15:12], 4, 8), widen(t[11:8], 4, 8), widen(t[7:4], 4, 8), widen(t[3:0], 4, 8)
      };
      FMT_RGB10A2: begin
        value = '{t[9:0], t[19:10], t[29:20], widen(t[31:30], 2, 8)};
        bits  = '{10, 10, 10, 8};
      end
      FMT_R8: value = '{t[7:0], 0, 0, 255};
      FMT_RG8: value = '{t[7:0], t[15:8], 0, 255};
      FMT_D24S8: begin
        value = '{t[23:0], 0, 0, 0};
        bits  = '{24, 8, 8, 8};
      end
      default: ;
    endcase
  endfunction

  // MODEL: FP16
  // Value in units of 2^-24 of a finite FP16 magnitude.
  function automatic logic [127:0] half_units(input logic [14:0] h);
    int e;
    e = int'(h[14:10]);
    if (e == 0) return 128'(h[9:0]);
    return 128'({1'b1, h[9:0]}) << (e - 1);
  endfunction

  // Nearest FP16 to m * 2^-(24 + scale), ties to even, found by search over
  // the ordered encodings.
  function automatic logic [15:0] half_nearest(input logic [127:0] m, input int scale);
    int low;
    int high;
    logic [127:0] below;
    logic [127:0] above;
    low  = 0;
    high = 16'h7BFF;
    while (low < high) begin
      int mid;
      mid = (low + high + 1) / 2;
      if ((half_units(15'(mid)) << scale) <= m) low = mid;
      else high = mid - 1;
    end
    if (low == 16'h7BFF) return 16'(low);
    below = m - (half_units(15'(low)) << scale);
    above = (half_units(15'(low + 1)) << scale) - m;
    if (above < below || (above == below && low % 2 == 1)) return 16'(low + 1);
    return 16'(low);
  endfunction

  // REQUEST GENERATION
  function automatic logic [15:0] random_half();
    int kind;
    kind = draw(0, 99);
    if (kind < 3) return {1'b0, 5'h1F, 10'(draw(1, 1023))};
    if (kind < 6) return 16'h7C00;
    if (kind < 9) return 16'hFC00;
    if (kind < 14) return chance(50) ? 16'h0000 : 16'h8000;
    if (kind < 24) return {1'(draw(0, 1)), 5'd0, 10'(draw(0, 1023))};
    if (kind < 28) return {1'(draw(0, 1)), 15'h7BFF};
    if (kind < 34) return {1'(draw(0, 1)), 5'd0, 10'(draw(0, 3))};
    if (kind < 60) return {1'(draw(0, 1)), 5'(draw(1, 4)), 10'(draw(0, 1023))};
    return {1'(draw(0, 1)), 5'(draw(1, 30)), 10'(draw(0, 1023))};
  endfunction

  function automatic logic [63:0] random_texel(input format_e fmt);
    logic [63:0] t;
    t = {rng_next(rng), rng_next(rng)};
    if (fmt == FMT_RGBA16F && chance(60)) begin
      t = {random_half(), random_half(), random_half(), random_half()};
    end
    if (chance(5)) t = chance(50) ? '0 : '1;
    return t;
  endfunction

  function automatic logic [7:0] random_weight();
    case (draw(0, 7))
      0: return 8'd0;
      1: return 8'd128;
      2: return 8'd255;
      3: return 8'd127;
      default: return 8'(draw(0, 255));
    endcase
  endfunction

  // One request of a context: its steps are queued and its return predicted.
  task automatic make_request(input int c, input int seq, input bit single);
    format_e fmt;
    int probe_log;
    int probes;
    bit two_level;
    bit nearest;
    bit zero;
    logic [7:0] mip_w;
    int levels;
    int value[4];
    int bits[4];
    longint probe_sum[4][4];
    longint level0[4][4];
    logic signed [127:0] half_sum[4][4];
    bit nan[4][4];
    bit pos_inf[4][4];
    bit neg_inf[4][4];
    logic [7:0] stencil[4];
    expect_t e;
    fmt = format_e'(draw(0, 8));
    probe_log = single ? 0 : draw(0, MaxProbeLog);
    probes = 1 << probe_log;
    two_level = !single && chance(50);
    nearest = chance(25);
    zero = chance(3);
    mip_w = chance(20) ? 8'd0 : random_weight();
    levels = two_level ? 2 : 1;
    format_count[fmt]++;
    probe_count[probe_log]++;
    for (int p = 0; p < 4; p++) begin
      for (int ch = 0; ch < 4; ch++) begin
        probe_sum[p][ch] = 0;
        half_sum[p][ch] = '0;
        nan[p][ch] = 1'b0;
        pos_inf[p][ch] = 1'b0;
        neg_inf[p][ch] = 1'b0;
      end
    end
    for (int j = 0; j < probes; j++) begin
      for (int l = 0; l < levels; l++) begin
        tex_data_t s;
        int level_weight;
        s = '0;
        for (int k = 0; k < ($bits(tex_meta_t) + 31) / 32; k++) begin
          s.meta[32*k+:32] = rng_next(rng);
        end
        s.ctx = ctx_t'(c);
        s.meta.tag = {4'(c), 12'(seq)};
        s.meta.zero = zero;
        s.meta.fmt = fmt;
        s.meta.probe_log = ProbeLogWidth'(probe_log);
        s.meta.first = (j == 0) && (l == 0);
        s.meta.last = (j == probes - 1) && (l == levels - 1);
        s.meta.two_level = two_level;
        s.meta.second = (l == 1);
        s.meta.mip_w = mip_w;
        level_weight = !two_level ? 256 : (l == 1) ? int'(mip_w) : 256 - int'(mip_w);
        for (int p = 0; p < 4; p++) begin
          longint top;
          longint bottom;
          int fu;
          int fv;
          s.meta.fu[p] = nearest ? 8'd0 : random_weight();
          s.meta.fv[p] = nearest ? 8'd0 : random_weight();
          fu = int'(s.meta.fu[p]);
          fv = int'(s.meta.fv[p]);
          for (int k = 0; k < 4; k++) begin
            s.texel[4*p+k] = TexelBits'(random_texel(fmt));
            if (nearest) s.texel[4*p+k] = s.texel[4*p];
          end
          if (j == 0 && l == 0) begin
            stencil[p] = s.texel[4*p+2*int'(fv >= 128)+int'(fu >= 128)][31:24];
          end
          // Unorm channels
          for (int ch = 0; ch < 4; ch++) begin
            longint corner[4];
            longint row;
            longint bilinear;
            for (int k = 0; k < 4; k++) begin
              decode(fmt, 64'(s.texel[4*p+k]), value, bits);
              corner[k] = value[ch];
            end
            top = corner[0] * (256 - fu) + corner[1] * fu;
            bottom = corner[2] * (256 - fu) + corner[3] * fu;
            row = top * (256 - fv) + bottom * fv + 32768;
            bilinear = row >> 16;
            if (two_level && l == 0) begin
              level0[p][ch] = bilinear;
            end else if (two_level) begin
              probe_sum[p][ch] += (level0[p][ch] * (256 - longint'(mip_w)) +
                                   bilinear * longint'(mip_w) + 128) >> 8;
            end else begin
              probe_sum[p][ch] += bilinear;
            end
          end
          // FP16 channels
          for (int ch = 0; ch < 4; ch++) begin
            for (int k = 0; k < 4; k++) begin
              logic [15:0] h;
              logic signed [127:0] term;
              int weight;
              h = 16'(64'(s.texel[4*p+k]) >> (16 * ch));
              if (h[14:10] == 5'h1F) begin
                if (h[9:0] != '0) nan[p][ch] = 1'b1;
                else if (h[15]) neg_inf[p][ch] = 1'b1;
                else pos_inf[p][ch] = 1'b1;
              end else begin
                weight = level_weight * ((k % 2 == 1) ? fu : 256 - fu) *
                    ((k / 2 == 1) ? fv : 256 - fv);
                term = $signed(half_units(h[14:0]) * 128'(weight));
                half_sum[p][ch] = h[15] ? half_sum[p][ch] - term : half_sum[p][ch] + term;
              end
            end
          end
        end
        steps[c].push_back(s);
      end
    end

    e.tag = {4'(c), 12'(seq)};
    e.what = $sformatf("context %0d request %0d, format %0d, %0d probes, %0d levels", c, seq, fmt,
                       probes, levels);
    for (int p = 0; p < 4; p++) begin
      int bits_of[4];
      decode(fmt, '0, value, bits_of);
      for (int ch = 0; ch < 4; ch++) begin
        int mean;
        mean = int'((probe_sum[p][ch] + probes / 2) >> probe_log);
        e.texel[p][16*ch+:16] = 16'(widen(mean, bits_of[ch], 16));
      end
      if (fmt == FMT_D24S8) begin
        e.texel[p] = {32'd0, stencil[p], 24'((probe_sum[p][0] + probes / 2) >> probe_log)};
      end
      if (fmt == FMT_RGBA16F) begin
        for (int ch = 0; ch < 4; ch++) begin
          logic [15:0] h;
          logic [127:0] m;
          if (nan[p][ch] || (pos_inf[p][ch] && neg_inf[p][ch])) h = 16'h7E00;
          else if (pos_inf[p][ch]) h = 16'h7C00;
          else if (neg_inf[p][ch]) h = 16'hFC00;
          else if (half_sum[p][ch] == 0) h = 16'h0000;
          else begin
            m = (half_sum[p][ch] < 0) ? 128'(-half_sum[p][ch]) : 128'(half_sum[p][ch]);
            h = half_nearest(m, 24 + probe_log);
            h[15] = (half_sum[p][ch] < 0) && (h[14:0] != '0);
          end
          if (nan[p][ch] || pos_inf[p][ch] || neg_inf[p][ch]) special_count++;
          e.texel[p][16*ch+:16] = h;
        end
      end
    end
    if (zero || c == HaltedCtx) e.texel = '0;
    expected[c].push_back(e);
    sent_requests++;
  endtask

  // RETURN CHECK
  task automatic observe_rsp();
    expect_t e;
    int c;
    if (!(rsp_valid && rsp_ready)) return;
    last_progress = now;
    returned++;
    c = int'(rsp.tag[TexTagWidth-1:12]);
    if (c >= NumContexts || expected[c].size() == 0) begin
      check(1'b0, $sformatf("return with tag %h was not expected", rsp.tag));
      return;
    end
    e = expected[c].pop_front();
    check(rsp.tag == e.tag, $sformatf("%s: tag %h, expected %h", e.what, rsp.tag, e.tag));
    for (int p = 0; p < 4; p++) begin
      check(rsp.texel[p] == e.texel[p], $sformatf(
            "%s, pixel %0d: %h, expected %h", e.what, p, rsp.texel[p], e.texel[p]));
    end
  endtask

  // STEP DRIVER
  // Steps of one context keep their order, steps of different contexts mix.
  int current = -1;

  task automatic drive_steps(input bit steady);
    if (in_valid && in_ready) begin
      void'(steps[current].pop_front());
      in_valid <= 1'b0;
      current = -1;
    end
    if ((!in_valid || in_ready) && (steady || chance(80))) begin
      int order[NumContexts];
      for (int c = 0; c < NumContexts; c++) order[c] = c;
      order.shuffle();
      foreach (order[n]) begin
        if (steps[order[n]].size() != 0) begin
          current = order[n];
          in_valid <= 1'b1;
          in <= steps[current][0];
          break;
        end
      end
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    int seq[NumContexts];
    int made;
    longint first_at;
    longint last_at;
    int seen;
    seed = run_seed();
    rng  = rng_seed(seed, 32'h5F17);
    $display("tb_chr_tex_filter: seed %0d, %0d contexts, up to %0d probes", seed, NumContexts,
             1 << MaxProbeLog);
    if (TexelBits < 64) begin
      $display("tb_chr_tex_filter: texels of %0d bits cannot hold RGBA16F", TexelBits);
      $display("0 passed, 1 failed");
      $finish;
    end
    for (int i = 0; i < 256; i++) begin
      srgb_linear[i] = 12'(int'($floor(4095.0 * srgb_to_linear(real'(i) / 255.0) + 0.5)));
    end
    for (int c = 0; c < NumContexts; c++) seq[c] = 0;
    ctx_halt = '0;
    ctx_halt[HaltedCtx] = 1'b1;
    in_valid = 1'b0;
    in = '0;
    rsp_ready = 1'b0;

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    // Random traffic
    made = 0;
    while (made < NumRequests || returned < sent_requests) begin
      @(posedge clk_i);
      now++;
      observe_rsp();
      if (made < NumRequests) begin
        for (int c = 0; c < NumContexts; c++) begin
          if (steps[c].size() < 8 && chance(30) && made < NumRequests) begin
            make_request(c, seq[c], 1'b0);
            seq[c] = (seq[c] + 1) % 4096;
            made++;
          end
        end
      end
      drive_steps(1'b0);
      rsp_ready <= chance(80);
      if (now - last_progress > WatchdogCycles) begin
        check(1'b0, $sformatf("no return for %0d clocks", WatchdogCycles));
        break;
      end
    end

    // Rate: single-step requests of every context with the return always ready
    seen = 0;
    first_at = 0;
    last_at = 0;
    rsp_ready <= 1'b1;
    for (int i = 0; i < RateSteps; i++) begin
      int c;
      c = i % NumContexts;
      make_request(c, seq[c], 1'b1);
      seq[c] = (seq[c] + 1) % 4096;
    end
    while (seen < RateSteps && now - last_progress < WatchdogCycles) begin
      @(posedge clk_i);
      now++;
      if (rsp_valid && rsp_ready) begin
        seen++;
        if (seen == 50) first_at = now;
        if (seen == 250) last_at = now;
      end
      observe_rsp();
      drive_steps(1'b1);
    end
    check(last_at - first_at == 200, $sformatf("200 returns took %0d clocks", last_at - first_at));
    $display("tb_chr_tex_filter: 200 single-step returns in %0d clocks", last_at - first_at);

    for (int c = 0; c < NumContexts; c++) begin
      check(expected[c].size() == 0, $sformatf("context %0d has returns missing", c));
    end
    for (int f = 0; f < 9; f++) begin
      check(format_count[f] > 100, $sformatf("format %0d: only %0d requests", f,
                                             format_count[f]));
    end
    for (int l = 0; l <= MaxProbeLog; l++) begin
      check(probe_count[l] > 100, $sformatf("%0d probes: only %0d requests", 1 << l,
                                            probe_count[l]));
    end
    check(special_count > 100, "too few NaN or infinite FP16 results");
    $display("tb_chr_tex_filter: %0d requests, %0d returns", sent_requests, returned);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_chr_tex_filter failed");
    $finish;
  end

endmodule
