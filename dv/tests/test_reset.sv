/* verilator lint_off UNUSEDSIGNAL */  // status outputs of helpers that report their own failures

// HARDWARE RESET
// Reads every register and expects its reset value, as after a hardware reset.
task automatic expect_all_reset_values(input string when);
  logic [11:0] addrs[$];
  reg_desc_t desc;
  int ctx;
  logic [31:0] data;
  int resp;
  all_addresses(addrs);
  foreach (addrs[i]) begin
    void'(decode(addrs[i], desc, ctx));
    u_axil.reg_read(32'(addrs[i]), data, resp);
    if (resp != RespOkay || data !== desc.reset) begin
      fail($sformatf("%s: %s reads %s 0x%08h, reset value 0x%08h", when, reg_name(addrs[i]),
                     resp_name(resp), data, desc.reset));
    end
  end
  check(irq === '0, $sformatf("%s: irq_o is %b", when, irq));
endtask

// With every valid input of the block driven high during reset, no port accepts a transfer
// and every valid and ready output stays low.
task automatic test_reset_ports_quiet(output bit passed);
  logic [31:0] data;

  check_ports_in_reset = 1'b1;
  for (int round = 0; round < 3; round++) begin
    hw_reset_assert();
    wait_cycles(tb_random(1, 4));
    poke_inputs = 1'b1;
    wait_cycles(tb_random(5, 40));
    @(negedge clk);
    poke_inputs = 1'b0;
    wait_cycles(tb_random(1, 4));
    hw_reset_release();
    expect_all_reset_values($sformatf("round %0d", round));
    read_reg(ID, data);
    check_eq("ID", data, IdValue);
  end
  passed = (test_failures == 0);
endtask

// Accesses offered in the very first cycle after the reset is released complete correctly.
task automatic test_reset_first_cycle(output bit passed);
  logic [31:0] value;
  logic [31:0] data;
  int write_resp;
  int read_resp;
  int unsigned ctx;
  bit offered;

  check_ports_in_reset = 1'b1;
  u_axil.set_fast();
  for (int round = 0; round < 6; round++) begin
    ctx = tb_random(0, NumContexts - 1);
    value = rng_next(tb_rng) & 32'hFFFF;
    hw_reset_assert();
    wait_cycles(tb_random(2, 10));
    fork
      begin
        if (round % 3 != 1) begin
          u_axil.reg_write(32'(ctx_reg(ctx, PRIO_BURST)), value, 4'hF, write_resp);
        end else begin
          write_resp = RespOkay;
        end
      end
      begin
        if (round % 3 != 2) u_axil.reg_read(32'(ctx_reg(ctx, WEIGHT)), data, read_resp);
        else begin
          read_resp = RespOkay;
          data = 32'd1;
        end
      end
      begin
        hw_reset_release();
        @(posedge clk);
        offered = (round % 3 == 1 || (s_axil_awvalid && s_axil_wvalid)) &&
                  (round % 3 == 2 || s_axil_arvalid);
        check(offered, $sformatf("round %0d: access not offered in the first cycle", round));
      end
    join
    check(write_resp == RespOkay, $sformatf("round %0d: first write got %s", round,
                                            resp_name(write_resp)));
    check(read_resp == RespOkay && data == 32'd1,
          $sformatf("round %0d: first read of WEIGHT got %s 0x%08h", round, resp_name(read_resp),
                    data));
    if (round % 3 != 1) void'(predict_write(ctx_reg(ctx, PRIO_BURST), value, 4'hF));
    check_reg(ctx_reg(ctx, PRIO_BURST));
    check_reg(ctx_reg(ctx, WEIGHT));
  end
  passed = (test_failures == 0);
endtask

// Register traffic that runs until traffic_stop is set. Reads of ID must return it unless a
// reset cut the access short.
bit traffic_stop;
int unsigned traffic_reads;

task automatic id_read_traffic();
  logic [31:0] data;
  int resp;
  while (!traffic_stop) begin
    u_axil.reg_read(32'(ID), data, resp);
    if (resp != RespAborted && (resp != RespOkay || data != IdValue)) begin
      fail($sformatf("ID read during traffic: %s 0x%08h", resp_name(resp), data));
    end
    traffic_reads++;
  end
endtask

// A ring of several passes of empty tiles on a context that setup_context prepared.
task automatic queue_empty_passes(input int unsigned ctx, input int unsigned count,
                                  input int unsigned max_size, output pass_t passes[$]);
  pass_t pass;
  passes.delete();
  for (int unsigned index = 0; index < count; index++) begin
    pass = default_pass(ctx, tb_random(1, max_size), tb_random(1, max_size));
    pass.color_base = region(ctx) + ColorOffset + addr_t'(32'h4_0000 * index);
    pass.depth_base = region(ctx) + DepthOffset + addr_t'(32'h10_0000 * index);
    pass.tile_table = region(ctx) + TileTableOffset + addr_t'(32'h800 * index);
    put_empty_tiles(pass, tb_random(0, 1) == 1);
    ring_put(ctx, index, pass_words(pass));
    passes.push_back(pass);
  end
  ring_doorbell(ctx, count);
endtask

// A hardware reset lands at a random time while every context renders and registers are
// read. Afterwards every register has its reset value and a new pass renders correctly.
task automatic test_reset_mid_traffic(output bit passed);
  pass_t passes[$];
  pass_t pass;
  bit ok;
  int unsigned ctx;

  check_ports_in_reset = 1'b1;
  set_budget(600_000);
  for (int round = 0; round < 2; round++) begin
    traffic_stop = 1'b0;
    traffic_reads = 0;
    for (int c = 0; c < NumContexts; c++) begin
      setup_context(c, 4);
      queue_empty_passes(c, 4, 128, passes);
    end
    fork
      id_read_traffic();
    join_none
    wait_cycles(tb_random(100, 4000));
    note($sformatf("reset after %0d AXI bursts and %0d register reads", u_mem.log_q.size(),
                   traffic_reads));
    hw_reset_assert();
    traffic_stop = 1'b1;
    wait_cycles(tb_random(2, 30));
    hw_reset_release();
    wait_cycles(5);
    check(u_mem.idle(), "memory model still holds bursts after the reset");
    check(u_shader.idle(), "shader model still holds quads after the reset");
    expect_all_reset_values($sformatf("round %0d after reset", round));
    check(m_axi_arvalid === 1'b0 && m_axi_awvalid === 1'b0 && m_axi_wvalid === 1'b0,
          "memory requests after reset with no context enabled");
    u_mem.clear_log();

    // A fresh pass on a random context
    ctx = tb_random(0, NumContexts - 1);
    u_mem.clear_windows();
    setup_context(ctx, 4);
    pass = default_pass(ctx, tb_random(1, 100), tb_random(1, 100));
    pass.color_base = region(ctx) + ColorOffset + 32'h20_0000;
    pass.depth_base = region(ctx) + DepthOffset + 32'h80_0000;
    run_empty_pass(ctx, 0, pass, 200_000, ok);
    check(ok, $sformatf("round %0d: pass after reset", round));
    hw_reset(tb_random(2, 10));
  end
  passed = (test_failures == 0);
endtask

// CONTEXT RESET
// Registers that a context reset keeps: every RW register but RING_HEAD and CTRL.ENABLE.
task automatic program_context_registers(input int unsigned ctx);
  write_reg(ctx_reg(ctx, WEIGHT), 32'(tb_random(1, 15)));
  write_reg(ctx_reg(ctx, PRIO_BURST), rng_next(tb_rng) & 32'hFFFF);
  for (int window = 1; window < 4; window++) begin
    write_reg(win_reg(ctx, window, WIN_BASE0), rng_next(tb_rng));
    write_reg(win_reg(ctx, window, WIN_LIMIT0), rng_next(tb_rng));
    write_reg(win_reg(ctx, window, WIN_PERM0), 32'(tb_random(0, 3)));
  end
  write_reg(ctx_reg(ctx, REG_RATE), rng_next(tb_rng) & 32'hFFFF);
  write_reg(ctx_reg(ctx, REG_BURST), rng_next(tb_rng) & 32'hFFFF);
  write_reg(ctx_reg(ctx, TEX_WAYS), 32'(tb_random(1, 255)));
  write_reg(ctx_reg(ctx, MISS_SHARE), 32'(tb_random(1, 64)));
  write_reg(ctx_reg(ctx, QUAD_QUOTA), 32'(tb_random(1, 256)));
  write_reg(ctx_reg(ctx, SAVE_BASE), region(ctx) + SaveOffset);
endtask

// Writes RING_HEAD back to back from the moment a context reset starts, until three writes
// in a row are accepted. The writes must be refused while the reset runs, accepted from then
// on, and the last accepted value must survive the reset's clearing of RING_HEAD.
task automatic head_writes_across_reset(input int unsigned ctx, input longint unsigned timeout,
                                        output int unsigned refused);
  int resp;
  int unsigned accepted;
  logic [31:0] value;
  logic [31:0] last_accepted;
  longint unsigned start;
  logic [31:0] entries;
  entries = 32'd1 << mirror_value(ctx, RING_SIZE);
  refused = 0;
  accepted = 0;
  last_accepted = 32'h0;
  start = cycle;
  value = 32'h0;
  while (accepted < 3 && cycle - start < timeout) begin
    value = (value + 1) % entries;
    if (value == 0) value = 1;
    u_axil.reg_write(32'(ctx_reg(ctx, RING_HEAD)), value, 4'hF, resp);
    if (resp == RespOkay) begin
      if (accepted == 0) begin
        check(u_mem.outstanding_reads(ctx) == 0 && u_mem.outstanding_writes(ctx) == 0,
              "context reset ended with memory requests outstanding");
      end
      accepted++;
      last_accepted = value;
    end else if (resp == RespSlvErr) begin
      check(accepted == 0, $sformatf("RING_HEAD write refused after %0d were accepted",
                                     accepted));
      refused++;
    end else begin
      fail($sformatf("RING_HEAD write during context reset got %s", resp_name(resp)));
    end
  end
  check(accepted == 3, $sformatf("ctx %0d: writes still refused after %0d cycles", ctx,
                                 timeout));
  complete_ctx_reset(ctx);
  void'(predict_write(ctx_reg(ctx, RING_HEAD), last_accepted, 4'hF));
  check_reg(ctx_reg(ctx, RING_HEAD));
endtask

// Registers after a context reset: the ring state, ENABLE, status, fault and counters are
// cleared, everything else is kept, and other contexts are untouched.
task automatic check_all_registers();
  logic [11:0] addrs[$];
  all_addresses(addrs);
  foreach (addrs[i]) check_reg(addrs[i]);
endtask

task automatic expect_ctx_cleared(input int unsigned ctx);
  expect_reg(ctx_reg(ctx, RING_TAIL), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, IRQ_STATUS), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, FAULT_CAUSE), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, FAULT_ADDR), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, TILE_COUNT), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, QUAD_COUNT), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, TEXEL_COUNT), 32'h0, 32'hFFFF_FFFF);
  check(irq[ctx] === 1'b0, $sformatf("ctx %0d: irq_o high after its reset", ctx));
endtask

// Context reset of an idle context and of one that has run passes, with an access in the
// first cycles after the reset ends.
task automatic test_reset_ctx(output bit passed);
  pass_t pass;
  bit ok;
  int unsigned refused;
  logic [31:0] tiles;

  set_budget(800_000);
  for (int ctx = 0; ctx < NumContexts; ctx++) begin
    program_context_registers(ctx);

    // Idle context
    write_reg(ctx_reg(ctx, RING_SIZE), 32'd6);
    write_reg(ctx_reg(ctx, RING_HEAD), 32'd9);
    write_reg(ctx_reg(ctx, CTRL), 32'h2);
    write_reg(ctx_reg(ctx, CTRL), 32'h6);
    head_writes_across_reset(ctx, 20_000, refused);
    expect_ctx_cleared(ctx);
    check_all_registers();

    // After a pass: status, tail and tile count are set before the reset
    write_reg(ctx_reg(ctx, RING_HEAD), 32'h0);
    setup_context(ctx, 4);
    pass = default_pass(ctx, tb_random(1, 96), tb_random(1, 96));
    run_empty_pass(ctx, 0, pass, 200_000, ok);
    read_reg(ctx_reg(ctx, TILE_COUNT), tiles);
    check(tiles == 32'(pass.tiles_x * pass.tiles_y),
          $sformatf("ctx %0d: TILE_COUNT %0d for %0d tiles", ctx, tiles,
                    pass.tiles_x * pass.tiles_y));
    ctx_reset(ctx, 20_000, ok);
    expect_ctx_cleared(ctx);
    check_all_registers();

    // The context works again from ring entry 0
    write_reg(ctx_reg(ctx, RING_HEAD), 32'h0);
    write_reg(ctx_reg(ctx, CTRL), 32'h1);
    pass = default_pass(ctx, tb_random(1, 64), tb_random(1, 64));
    pass.color_base = region(ctx) + ColorOffset + 32'h20_0000;
    run_empty_pass(ctx, 0, pass, 200_000, ok);
    check(ok, $sformatf("ctx %0d: pass after its reset", ctx));
  end
  passed = (test_failures == 0);
endtask

// A context reset held open by a request with a long memory latency, first a ring read, then a
// tile store. Every write to the context is refused while CTRL.RESET reads 1, reads and other
// contexts are served, and the first writes after the reset ends are accepted.
task automatic test_reset_ctx_refused(output bit passed);
  logic [11:0] addrs[$];
  reg_desc_t desc;
  int ctx;
  int unsigned victim;
  int unsigned other;
  int unsigned refused;
  longint unsigned start;
  logic [31:0] data;
  bit ok;
  pass_t pass;

  set_budget(800_000);
  all_addresses(addrs);
  for (int round = 0; round < 2; round++) begin
    victim = tb_random(0, NumContexts - 1);
    other = (victim + 1) % NumContexts;
    setup_context(victim, 4);
    program_context_registers(victim);
    if (round == 0) begin
      u_mem.set_latency(6000, 6000, 1, 100);
      ring_put(victim, 0, nop_words());
    end else begin
      u_mem.set_latency(1, 100, 6000, 6000);
      pass = default_pass(victim, 32, 32);
      pass.depth_store = 1'b0;
      put_empty_tiles(pass, 1'b0);
      ring_put(victim, 0, pass_words(pass));
    end
    ring_doorbell(victim, 1);
    start = cycle;
    while ((round == 0 ? u_mem.outstanding_reads(victim) : u_mem.outstanding_writes(victim)) == 0
           && cycle - start < 20_000) begin
      @(posedge clk);
    end
    check((round == 0 ? u_mem.outstanding_reads(victim) : u_mem.outstanding_writes(victim)) != 0,
          $sformatf("round %0d: no memory request to hold the reset open", round));

    write_reg(ctx_reg(victim, CTRL), 32'h4);
    expect_reg(ctx_reg(victim, CTRL), 32'h4, 32'h4);

    // Every register of the context refuses writes
    foreach (addrs[i]) begin
      void'(decode(addrs[i], desc, ctx));
      if (ctx != int'(victim)) continue;
      write_reg_expect(addrs[i], (desc.offset == RING_HEAD) ? 32'h0 : desc.reset | 32'h1, 4'hF,
                       RespSlvErr);
    end
    read_reg(ctx_reg(victim, CTRL), data);
    check(data[2] == 1'b1, "CTRL.RESET ended during the refused writes; the test lost its window");

    // Reads are served and nothing changed
    foreach (addrs[i]) begin
      void'(decode(addrs[i], desc, ctx));
      if (ctx == int'(victim)) check_reg(addrs[i]);
    end

    // Other contexts and the global page accept writes
    write_reg(ctx_reg(other, PRIO_BURST), 32'h1234);
    check_reg(ctx_reg(other, PRIO_BURST));
    write_reg(GCTRL, 32'h1);
    check_reg(GCTRL);
    write_reg(GCTRL, 32'h0);

    // The reset ends once the request has completed
    head_writes_across_reset(victim, 30_000, refused);
    check(refused > 0, $sformatf("round %0d: no write was refused before the reset ended",
                                 round));
    expect_ctx_cleared(victim);
    check_all_registers();

    // The context runs again
    u_mem.set_latency(1, 400, 1, 400);
    write_reg(ctx_reg(victim, RING_HEAD), 32'h0);
    write_reg(ctx_reg(victim, CTRL), 32'h1);
    pass = default_pass(victim, tb_random(1, 64), tb_random(1, 64));
    pass.color_base = region(victim) + ColorOffset + 32'h20_0000;
    run_empty_pass(victim, 0, pass, 200_000, ok);
    check(ok, $sformatf("round %0d: pass after the context reset", round));
    hw_reset(tb_random(2, 10));
    u_mem.clear_windows();
    u_mem.clear_log();
  end
  passed = (test_failures == 0);
endtask

// A context reset while the context and all others render. The others finish with correct
// images, the victim stops issuing memory requests once its reset ends, and runs again.
task automatic test_reset_ctx_mid_traffic(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  int unsigned victim;
  int unsigned refused;
  longint unsigned reset_end;
  bit ok;
  bit image_ok;

  set_budget(1_500_000);
  victim = tb_random(0, NumContexts - 1);
  for (int c = 0; c < NumContexts; c++) begin
    setup_context(c, 4);
    queue_empty_passes(c, (c == int'(victim)) ? 6 : 3, 96, passes[c]);
  end
  wait_cycles(tb_random(200, 6000));
  write_reg(ctx_reg(victim, CTRL), 32'h4);
  head_writes_across_reset(victim, 100_000, refused);
  reset_end = u_mem.cycle();
  expect_ctx_cleared(victim);

  // The others complete every pass
  for (int c = 0; c < NumContexts; c++) begin
    if (c == int'(victim)) continue;
    wait_ring_tail(c, passes[c].size(), 600_000, ok);
    if (!ok) continue;
    for (int p = 0; p < passes[c].size(); p++) begin
      check_cleared_pass($sformatf("ctx %0d pass %0d", c, p), passes[c][p], image_ok);
    end
  end

  // Nothing more from the victim
  foreach (u_mem.log_q[i]) begin
    if (u_mem.log_q[i].cycle > reset_end && int'(u_mem.log_q[i].id) == int'(victim)) begin
      fail($sformatf("ctx %0d issued a %s at 0x%08h after its reset", victim,
                     u_mem.log_q[i].write ? "write" : "read", u_mem.log_q[i].addr));
      break;
    end
  end

  // And it runs again from ring entry 0
  write_reg(ctx_reg(victim, RING_HEAD), 32'h0);
  write_reg(ctx_reg(victim, CTRL), 32'h1);
  pass = default_pass(victim, tb_random(1, 64), tb_random(1, 64));
  pass.color_base = region(victim) + ColorOffset + 32'h2F_0000;
  pass.depth_base = region(victim) + DepthOffset + 32'hA0_0000;
  run_empty_pass(victim, 0, pass, 200_000, ok);
  check(ok, "pass after the context reset");
  passed = (test_failures == 0);
endtask

/* verilator lint_on UNUSEDSIGNAL */
