/* verilator lint_off UNUSEDSIGNAL */  // status outputs of helpers that report their own failures

// READ CONTENTION
// The other contexts load and store back large targets while read data streams without gaps.
// In each round the context under test rings a doorbell for a ring outside its windows, so
// that its ring read is answered inside the block while AXI beats of the others wait for the
// same delivery slot. The faulted context must record the ring address and issue nothing, and
// the others must store their targets back unchanged.
localparam int unsigned ContentionRounds = 6;

task automatic test_cover_read_contention(output bit passed);
  pass_t passes [NumContexts][$];
  bytes_t expected_color [NumContexts][$];
  bytes_t expected_depth [NumContexts][$];
  pass_t pass;
  int unsigned faulty;
  addr_t ring_base;
  bit ok;
  bit image_ok;

  set_budget(3_000_000);
  u_mem.set_latency(20, 120, 1, 100);
  u_mem.set_backpressure(20, 20, 10, 0, 20);
  faulty = tb_random(0, NumContexts - 1);

  // Loaded targets on the other contexts
  for (int c = 0; c < NumContexts; c++) begin
    if (c == int'(faulty)) continue;
    setup_context(c, 3);
    for (int index = 0; index < 2; index++) begin
      bytes_t color;
      bytes_t depth;
      pass = default_pass(c, tb_random(64, 128), tb_random(64, 128));
      pass.color_base = region(c) + ColorOffset + addr_t'(32'h8_0000 * index);
      pass.depth_base = region(c) + DepthOffset + addr_t'(32'h40_0000 * index);
      pass.tile_table = region(c) + TileTableOffset + addr_t'(32'h800 * index);
      pass.color_load = LOAD_LOAD;
      pass.depth_load = LOAD_LOAD;
      randomize_targets(pass);
      put_empty_tiles(pass, tb_random(0, 1) == 1);
      ring_put(c, index, pass_words(pass));
      color_image(pass.color_base, pass.color_pitch, int'(pass.width), int'(pass.height), color);
      u_mem.read_bytes(pass.depth_base, DepthTileBytes * pass.tiles_x * pass.tiles_y, depth);
      passes[c].push_back(pass);
      expected_color[c].push_back(color);
      expected_depth[c].push_back(depth);
    end
    ring_doorbell(c, 2);
  end

  // Ring reads of the faulted context among the others' load beats
  for (int round = 0; round < ContentionRounds; round++) begin
    longint unsigned start;
    bit busy;
    start = cycle;
    busy = 1'b0;
    while (!busy && cycle - start < 20_000) begin
      @(posedge clk);
      for (int c = 0; c < NumContexts; c++) begin
        if (c != int'(faulty) && u_mem.outstanding_reads(c) >= 2) busy = 1'b1;
      end
    end
    note($sformatf("round %0d: ctx %0d faults on its ring read, others %s", round, faulty,
                   busy ? "reading" : "idle"));
    wait_cycles(tb_random(0, 40));

    ring_base = (tb_random(0, 1) == 0) ? OutsideBase + addr_t'(32'h1_0000 * faulty)
                                       : region(faulty) + RegionSize - 64 * 4;
    ctx_window(faulty, 0, region(faulty), region(faulty) + RegionSize - 64 * 4 - 1, 1'b1, 1'b1);
    write_reg(ctx_reg(faulty, RING_BASE), ring_base);
    write_reg(ctx_reg(faulty, RING_SIZE), 32'd2);
    write_reg(ctx_reg(faulty, IRQ_ENABLE), 32'h2);
    write_reg(ctx_reg(faulty, CTRL), 32'h1);
    pass = default_pass(faulty, 32, 32);
    put_empty_tiles(pass, 1'b0);
    ring_put(faulty, 0, pass_words(pass));
    ring_put(faulty, 1, pass_words(pass));
    ring_doorbell(faulty, 2);

    wait_irq(faulty, 50_000, ok);
    if (!ok) break;
    expect_fault(faulty, FAULT_WIN_READ, 0);
    expect_reg(ctx_reg(faulty, FAULT_ADDR), ring_base, 32'hFFFF_FFFF);
    check(count_bursts(faulty, 1'b0) == 0 && count_bursts(faulty, 1'b1) == 0,
          $sformatf("round %0d: ctx %0d issued bursts outside its windows", round, faulty));
    ctx_reset(faulty, 100_000, ok);
    if (!ok) break;
    expect_reg(ctx_reg(faulty, FAULT_CAUSE), 32'h0, 32'hFFFF_FFFF);
    expect_reg(ctx_reg(faulty, IRQ_STATUS), 32'h0, 32'hFFFF_FFFF);
  end

  // Targets stored back unchanged
  for (int c = 0; c < NumContexts; c++) begin
    if (c == int'(faulty)) continue;
    wait_ring_tail(c, passes[c].size(), 1_000_000, ok);
    if (!ok) continue;
    expect_reg(ctx_reg(c, FAULT_CAUSE), 32'h0, 32'hFFFF_FFFF);
    expect_reg(ctx_reg(c, IRQ_STATUS), 32'h1, 32'hFFFF_FFFF);
    for (int p = 0; p < passes[c].size(); p++) begin
      pass = passes[c][p];
      check_color_image($sformatf("ctx %0d pass %0d color", c, p), pass.color_base,
                        pass.color_pitch, int'(pass.width), int'(pass.height), expected_color[c][p],
                        image_ok);
      check_depth_image($sformatf("ctx %0d pass %0d depth", c, p), pass.depth_base,
                        int'(pass.width), int'(pass.height), expected_depth[c][p], image_ok);
    end
  end
  recover_context(faulty);
  passed = (test_failures == 0);
endtask

task automatic cover_test_names(output string names[$]);
  names = '{"cover_read_contention"};
endtask

task automatic run_cover_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "cover_read_contention": test_cover_read_contention(passed);
    default: found = 1'b0;
  endcase
endtask
