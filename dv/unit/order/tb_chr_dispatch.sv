// Unit test of chr_dispatch against a model of the plane, reciprocal and 1/w arithmetic.
module tb_chr_dispatch;
  import chr_pkg::*;
  import chr_tb_pkg::*;

  localparam int NumQuads = 6000;
  localparam int TimeLimit = 200000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  logic in_valid;
  logic in_ready;
  tagged_quad_t in_quad;
  logic disp_valid;
  logic disp_ready;
  shader_quad_t disp;
  logic cnt_valid;
  ctx_t cnt_ctx;

  chr_dispatch u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_i        (in_quad),
      .disp_valid_o(disp_valid),
      .disp_ready_i(disp_ready),
      .disp_o      (disp),
      .cnt_valid_o (cnt_valid),
      .cnt_ctx_o   (cnt_ctx)
  );

  rng_t rng;
  int errors = 0;
  int checks = 0;
  shader_quad_t expected[$];
  ctx_t count_expected[$];
  int sent = 0;
  int received = 0;
  int counted = 0;
  int zero_pixels = 0;
  int limited = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  // REFERENCE ARITHMETIC
  function automatic longint recip_table(input int i);
    if (i == 0) return longint'(24'hFFFFFF);
    return (longint'(1) << 34) / longint'(1024 + i);
  endfunction

  function automatic longint eval_plane(input plane_t pl, input int sx, input int sy);
    longint sum;
    sum = longint'(pl.c) + longint'(pl.x) * longint'(sx) + longint'(pl.y) * longint'(sy) +
        longint'(1 << 15);
    sum = sum >>> 16;
    if (sum < 0) return 0;
    if (sum > 64'hFFFFFF) return 64'hFFFFFF;
    return sum;
  endfunction

  // Returns m and sets n for v >= 1
  function automatic longint recip(input longint v, output int n);
    longint below;
    longint field;
    int idx;
    longint f;
    n = 0;
    for (int b = 0; b < 24; b++) if (v[b]) n = b;
    below = v - (longint'(1) << n);
    field = (n >= 22) ? (below >> (n - 22)) : (below << (22 - n));
    idx = int'(field >> 12);
    f = field & 12'hFFF;
    return recip_table(idx) - (((recip_table(idx) - recip_table(idx + 1)) * f) >> 12);
  endfunction

  function automatic shader_quad_t model(input tagged_quad_t t);
    shader_quad_t s;
    s.tag = t.tag;
    s.ctx = t.q.ctx;
    s.program_id = t.q.st.shader.program_id;
    s.constant = t.q.st.shader.constant;
    s.prim_id = t.q.prim_id;
    s.x = 16'(32 * int'(t.q.tx) + 2 * int'(t.q.qx));
    s.y = 16'(32 * int'(t.q.ty) + 2 * int'(t.q.qy));
    s.coverage = t.q.coverage;
    for (int p = 0; p < 4; p++) begin
      int sx;
      int sy;
      longint iw;
      longint p1;
      longint p2;
      longint m;
      longint b1;
      longint b2;
      int n;
      int e;
      sx = 16 * (2 * int'(t.q.qx) + (p & 1)) + 8;
      sy = 16 * (2 * int'(t.q.qy) + (p >> 1)) + 8;
      iw = eval_plane(t.q.iw, sx, sy);
      p1 = eval_plane(t.q.p1, sx, sy);
      p2 = eval_plane(t.q.p2, sx, sy);
      if (iw == 0) begin
        s.b1[p] = '0;
        s.b2[p] = '0;
        s.inv_w[p] = 32'h0;
      end else begin
        m  = recip(iw, n);
        b1 = (p1 * m) >> (n + 8);
        b2 = (p2 * m) >> (n + 8);
        if (b1 >= 65536) limited++;
        s.b1[p] = 17'((b1 > 65536) ? 65536 : b1);
        s.b2[p] = 17'((b2 > 65536) ? 65536 : b2);
        e = n + int'(t.q.iw_exp) - 23;
        if (e <= 0) begin
          s.inv_w[p] = 32'h0;
        end else begin
          s.inv_w[p] = {1'b0, 8'(e), 23'(iw << (23 - n))};
        end
      end
    end
    return s;
  endfunction

  // STIMULUS
  function automatic plane_t random_plane(input longint level, input int mode);
    plane_t pl;
    case (mode)
      0: begin
        pl.c = 48'({rng_next(rng), rng_next(rng)});
        pl.x = 40'({rng_next(rng), rng_next(rng)});
        pl.y = 40'({rng_next(rng), rng_next(rng)});
      end
      1: begin
        pl.c = 48'(level << 16) + 48'(rng_next(rng) & 32'hFFFF);
        pl.x = 40'($signed(rng_next(rng)) >>> 12);
        pl.y = 40'($signed(rng_next(rng)) >>> 12);
      end
      default: begin
        pl.c = 48'(level << 16);
        pl.x = '0;
        pl.y = '0;
      end
    endcase
    return pl;
  endfunction

  function automatic tagged_quad_t random_quad();
    tagged_quad_t t;
    longint level;
    int mode;
    t = '0;
    t.tag = tag_t'(rng_next(rng));
    t.late = rng_next(rng) % 2;
    t.q.slot = slot_t'(rng_next(rng));
    t.q.ctx = ctx_t'(rng_next(rng));
    t.q.tx = 8'(rng_next(rng));
    t.q.ty = 8'(rng_next(rng));
    t.q.qx = 4'(rng_next(rng));
    t.q.qy = 4'(rng_next(rng));
    t.q.coverage = 16'(rng_next(rng));
    t.q.prim_id = 24'(rng_next(rng));
    t.q.iw_exp = 8'(rng_range(rng, 1, 254));
    t.q.st.shader.program_id = 8'(rng_next(rng));
    t.q.st.shader.constant = rng_next(rng);
    mode = int'(rng_range(rng, 0, 3));
    level = longint'(rng_next(rng) >> rng_range(rng, 8, 31));
    if (mode == 3) level = 0;
    t.q.iw = random_plane(level, (mode == 3) ? 2 : mode);
    t.q.p1 = random_plane(level >> rng_range(rng, 0, 3), mode % 3);
    t.q.p2 = random_plane(level >> rng_range(rng, 0, 3), mode % 3);
    t.q.z  = random_plane(level, 0);
    return t;
  endfunction

  // DRIVER
  initial begin
    int unsigned seed;
    seed = run_seed();
    rng  = rng_seed(seed, 32'hD15);
    $display("tb_chr_dispatch: seed %0d", seed);
    in_valid = 1'b0;
    in_quad = '0;
    disp_ready = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    while (sent < NumQuads) begin
      if (in_valid && in_ready) begin
        expected.push_back(model(in_quad));
        sent++;
        in_valid <= 1'b0;
      end
      if (!in_valid || in_ready) begin
        if (sent < NumQuads && rng_percent(rng, 85)) begin
          in_valid <= 1'b1;
          in_quad  <= random_quad();
        end else begin
          in_valid <= 1'b0;
        end
      end
      @(posedge clk_i);
    end
    in_valid <= 1'b0;
  end

  // Each pixel of a quad with iw of zero
  always @(posedge clk_i) begin
    disp_ready <= rng_percent(rng, (received / 1000) % 2 == 0 ? 90 : 40);
    if (disp_valid && disp_ready) begin
      shader_quad_t want;
      check(expected.size() > 0, "dispatch without a quad");
      if (expected.size() > 0) begin
        want = expected.pop_front();
        for (int p = 0; p < 4; p++) if (want.inv_w[p] == 0) zero_pixels++;
        check(disp == want, $sformatf("quad %0d: got %p, expected %p", received, disp, want));
        count_expected.push_back(disp.ctx);
      end
      received++;
    end
    if (cnt_valid) begin
      check(count_expected.size() > 0, "count pulse without a dispatch");
      if (count_expected.size() > 0) begin
        check(cnt_ctx == count_expected.pop_front(), "count context");
      end
      counted++;
    end
  end

  initial begin
    wait (rst_ni);
    wait ((received == NumQuads && counted == NumQuads) || ($time > TimeLimit * 10));
    repeat (20) @(posedge clk_i);
    check(received == NumQuads, $sformatf("%0d of %0d quads dispatched", received, NumQuads));
    check(counted == NumQuads, $sformatf("%0d count pulses", counted));
    check(zero_pixels > 0, "no pixel with zero 1/w");
    check(limited > 0, "no barycentric reached the limit");
    $display("tb_chr_dispatch: %0d quads, %0d pixels with zero 1/w, %0d limited barycentrics",
             received, zero_pixels, limited);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_chr_dispatch failed");
    $finish;
  end

endmodule
