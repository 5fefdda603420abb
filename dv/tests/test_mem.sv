/* verilator lint_off UNUSEDSIGNAL */  // status outputs of helpers that report their own failures

// FAULTS FROM THE MEMORY PORT
localparam int unsigned MemBystanderSize = 40;
// Checks that a context has faulted with the given cause, that its interrupt is raised and
// that it has completed no ring entry.
task automatic expect_fault(input int unsigned ctx, input fault_cause_e cause,
                            input int unsigned tail);
  expect_reg(ctx_reg(ctx, FAULT_CAUSE), 32'(cause), 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, IRQ_STATUS), 32'h2, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, RING_TAIL), 32'(tail), 32'hFFFF_FFFF);
  check(irq[ctx] === 1'b1, $sformatf("ctx %0d: irq_o low after its fault", ctx));
endtask

function automatic int count_bursts(input int unsigned ctx, input bit write);
  int count;
  count = 0;
  foreach (u_mem.log_q[i]) begin
    if (int'(u_mem.log_q[i].id) == int'(ctx) && u_mem.log_q[i].write == write) count++;
  end
  return count;
endfunction

// Starts passes of empty tiles of up to size x size pixels on every context but the one under
// test.
task automatic start_bystanders(input int unsigned faulty, input int unsigned size,
                                output pass_t passes[NumContexts][$]);
  pass_t pass;
  for (int c = 0; c < NumContexts; c++) begin
    passes[c].delete();
    if (c == int'(faulty)) continue;
    setup_context(c, 4);
    for (int index = 0; index < 2; index++) begin
      pass = default_pass(c, tb_random(1, size), tb_random(1, size));
      pass.color_base = region(c) + ColorOffset + addr_t'(32'h8_0000 * index);
      pass.depth_base = region(c) + DepthOffset + addr_t'(32'h20_0000 * index);
      pass.tile_table = region(c) + TileTableOffset + addr_t'(32'h800 * index);
      put_empty_tiles(pass, tb_random(0, 1) == 1);
      ring_put(c, index, pass_words(pass));
      passes[c].push_back(pass);
    end
    ring_doorbell(c, 2);
  end
endtask

// The other contexts finish their passes with exact images and no fault.
task automatic check_bystanders(input int unsigned faulty, input pass_t passes[NumContexts][$]);
  bit ok;
  bit image_ok;
  for (int c = 0; c < NumContexts; c++) begin
    if (c == int'(faulty)) continue;
    wait_ring_tail(c, passes[c].size(), 400_000, ok);
    if (!ok) continue;
    expect_reg(ctx_reg(c, FAULT_CAUSE), 32'h0, 32'hFFFF_FFFF);
    expect_reg(ctx_reg(c, IRQ_STATUS), 32'h1, 32'hFFFF_FFFF);
    for (int p = 0; p < passes[c].size(); p++) begin
      check_cleared_pass($sformatf("ctx %0d pass %0d", c, p), passes[c][p], image_ok);
    end
  end
endtask

// After a fault, a context reset clears the record and the context renders again.
task automatic recover_context(input int unsigned ctx);
  bit ok;
  pass_t pass;
  u_mem.clear_errors();
  ctx_reset(ctx, 100_000, ok);
  expect_reg(ctx_reg(ctx, FAULT_CAUSE), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, FAULT_ADDR), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(ctx, IRQ_STATUS), 32'h0, 32'hFFFF_FFFF);
  setup_context(ctx, 4);
  pass = default_pass(ctx, tb_random(1, 64), tb_random(1, 64));
  pass.color_base = region(ctx) + ColorOffset + 32'h20_0000;
  pass.depth_base = region(ctx) + DepthOffset + 32'h80_0000;
  run_empty_pass(ctx, 0, pass, 200_000, ok);
  check(ok, $sformatf("ctx %0d: pass after recovering from its fault", ctx));
endtask

// A ring outside every window of its context faults that context alone, and the read is
// never issued.
task automatic test_mem_ring_window_fault(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  int unsigned faulty;
  addr_t ring_base;
  bit ok;

  set_budget(800_000);
  faulty = tb_random(0, NumContexts - 1);
  ring_base = (tb_random(0, 1) == 0) ? OutsideBase + addr_t'(32'h1_0000 * faulty)
                                     : region(faulty) + RegionSize - 64 * 4;
  start_bystanders(faulty, MemBystanderSize, passes);

  // Window 0 ends just before the ring, or the ring lies far from every window.
  ctx_window(faulty, 0, region(faulty), region(faulty) + RegionSize - 64 * 4 - 1, 1'b1, 1'b1);
  write_reg(ctx_reg(faulty, RING_BASE), ring_base);
  write_reg(ctx_reg(faulty, RING_SIZE), 32'd2);
  write_reg(ctx_reg(faulty, IRQ_ENABLE), 32'h2);
  write_reg(ctx_reg(faulty, CTRL), 32'h1);
  pass = default_pass(faulty, 32, 32);
  put_empty_tiles(pass, 1'b0);
  ring_put(faulty, 0, pass_words(pass));
  ring_doorbell(faulty, 1);

  wait_irq(faulty, 50_000, ok);
  expect_fault(faulty, FAULT_WIN_READ, 0);
  expect_reg(ctx_reg(faulty, FAULT_ADDR), ring_base, 32'hFFFF_FFFF);
  check(count_bursts(faulty, 1'b0) == 0 && count_bursts(faulty, 1'b1) == 0,
        $sformatf("ctx %0d issued bursts outside its windows", faulty));

  // A second doorbell fetches nothing
  ring_doorbell(faulty, 2);
  wait_cycles(2000);
  check(count_bursts(faulty, 1'b0) == 0, "the faulted context read after a second doorbell");
  expect_reg(ctx_reg(faulty, FAULT_ADDR), ring_base, 32'hFFFF_FFFF);

  check_bystanders(faulty, passes);
  recover_context(faulty);
  passed = (test_failures == 0);
endtask

// An error response to a ring read faults its context alone.
task automatic test_mem_ring_axi_error(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  int unsigned faulty;
  addr_t ring_base;
  logic [1:0] resp;
  bit ok;

  set_budget(800_000);
  faulty = tb_random(0, NumContexts - 1);
  resp = 2'(2'((tb_random(0, 1) == 0) ? RespSlvErr : RespDecErr));
  start_bystanders(faulty, MemBystanderSize, passes);
  setup_context(faulty, 4);
  ring_base = region(faulty) + RingOffset;
  u_mem.add_error_range(ring_base, ring_base + 64 * 16 - 1, 1'b1, 1'b0, resp);
  pass = default_pass(faulty, 32, 32);
  put_empty_tiles(pass, 1'b0);
  ring_put(faulty, 0, pass_words(pass));
  ring_doorbell(faulty, 1);

  wait_irq(faulty, 50_000, ok);
  expect_fault(faulty, FAULT_AXI_READ, 0);
  expect_reg(ctx_reg(faulty, FAULT_ADDR), ring_base, 32'hFFFF_FFFF);
  check(u_mem.rd_errors_sent[faulty] != 0, "no error response was sent");
  wait_cycles(1000);
  check(u_mem.outstanding_reads(faulty) == 0, "reads of the faulted context left unanswered");

  check_bystanders(faulty, passes);
  recover_context(faulty);
  passed = (test_failures == 0);
endtask

// A pass whose color target lies outside the context's write windows faults the context on
// its first store, and the write is never issued.
task automatic store_outside_windows(input int unsigned faulty, input pass_t pass);
  addr_t color_limit;
  logic [31:0] fault_addr;
  bit ok;

  color_limit = pass.color_base + pass.color_pitch * 32 * pass.tiles_y - 1;

  // Window 0 up to the color target, window 1 over it read-only
  ctx_window(faulty, 0, region(faulty), pass.color_base - 1, 1'b1, 1'b1);
  ctx_window(faulty, 1, pass.color_base, color_limit, 1'b1, 1'b0);
  put_empty_tiles(pass, 1'b1);
  ring_put(faulty, 0, pass_words(pass));
  ring_doorbell(faulty, 1);

  wait_irq(faulty, 100_000, ok);
  expect_fault(faulty, FAULT_WIN_WRITE, 0);
  read_reg(ctx_reg(faulty, FAULT_ADDR), fault_addr);
  check(fault_addr >= pass.color_base && fault_addr <= color_limit &&
        fault_addr % AxiBeatBytes == 0,
        $sformatf("FAULT_ADDR 0x%08h is not a store address of the target", fault_addr));
  check(count_bursts(faulty, 1'b1) == 0, "the faulted context issued a write");
endtask

// Stores outside the write windows fault the context, and the write is never issued.
task automatic test_mem_store_window_fault(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  int unsigned faulty;

  set_budget(800_000);
  faulty = tb_random(0, NumContexts - 1);
  start_bystanders(faulty, 100, passes);
  setup_context(faulty, 4);
  pass = default_pass(faulty, tb_random(1, 96), tb_random(1, 96));
  pass.depth_store = 1'b0;
  store_outside_windows(faulty, pass);

  check_bystanders(faulty, passes);
  recover_context(faulty);
  passed = (test_failures == 0);
endtask

// An error response to a store faults the context, and the pass never completes.
task automatic test_mem_store_axi_error(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  int unsigned faulty;
  addr_t color_limit;
  logic [31:0] fault_addr;
  bit ok;

  set_budget(800_000);
  faulty = tb_random(0, NumContexts - 1);
  start_bystanders(faulty, MemBystanderSize, passes);
  setup_context(faulty, 4);
  pass = default_pass(faulty, tb_random(1, 96), tb_random(1, 96));
  color_limit = pass.color_base + pass.color_pitch * 32 * pass.tiles_y - 1;
  u_mem.add_error_range(pass.color_base, color_limit, 1'b0, 1'b1,
                        2'((tb_random(0, 1) == 0) ? RespSlvErr : RespDecErr));
  put_empty_tiles(pass, 1'b1);
  ring_put(faulty, 0, pass_words(pass));
  ring_doorbell(faulty, 1);

  wait_irq(faulty, 100_000, ok);
  expect_fault(faulty, FAULT_AXI_WRITE, 0);
  read_reg(ctx_reg(faulty, FAULT_ADDR), fault_addr);
  check(fault_addr >= pass.color_base && fault_addr <= color_limit &&
        fault_addr % AxiBeatBytes == 0,
        $sformatf("FAULT_ADDR 0x%08h is not a store address of the target", fault_addr));
  check(u_mem.wr_errors_sent[faulty] != 0, "no error response was sent");
  wait_cycles(2000);
  expect_reg(ctx_reg(faulty, IRQ_STATUS), 32'h2, 32'hFFFF_FFFF);

  check_bystanders(faulty, passes);
  recover_context(faulty);
  passed = (test_failures == 0);
endtask

// BAD COMMANDS
// A NOP completes, then a malformed entry faults with its own address.
task automatic test_mem_bad_command(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  words_t words;
  int unsigned faulty;
  int unsigned kind;
  bit ok;

  set_budget(1_500_000);
  for (int round = 0; round < 4; round++) begin
    faulty = tb_random(0, NumContexts - 1);
    start_bystanders(faulty, MemBystanderSize, passes);
    setup_context(faulty, 4);
    pass = default_pass(faulty, 32, 32);
    put_empty_tiles(pass, 1'b0);
    words = pass_words(pass);
    kind = tb_random(0, 13);
    case (kind)
      0: words[0][7:0] = 8'(tb_random(2, 255));
      1: words[0][9:8] = 2'd3;
      2: words[0][11:10] = 2'd3;
      3: words[1][15:0] = 16'd0;
      4: words[1][31:16] = 16'd4097;
      5: words[2] = words[2] + 32'd8;
      6: words[3] = words[3] + 32'd32;
      7: words[4] = words[4] + 32'd4;
      8: words[5] = words[5] + 32'd64;
      9: words[6] = 32'd0;
      10: words[6] = 32'd192;
      11: words[7] = 32'(tb_random(8, 15));
      12: words[8] = words[8] + 32'd16;
      default: words[1][31:16] = 16'd0;
    endcase
    note($sformatf("round %0d: ctx %0d, malformed field %0d", round, faulty, kind));
    ring_put(faulty, 0, nop_words());
    ring_put(faulty, 1, words);
    ring_doorbell(faulty, 2);
    wait_irq(faulty, 50_000, ok);
    expect_fault(faulty, FAULT_BAD_COMMAND, 1);
    expect_reg(ctx_reg(faulty, FAULT_ADDR), ring_entry_addr(faulty, 1), 32'hFFFF_FFFF);
    check_bystanders(faulty, passes);
    hw_reset(tb_random(2, 10));
    u_mem.clear_log();
    u_mem.clear_windows();
  end
  passed = (test_failures == 0);
endtask

// RANDOM PASSES
// Several passes on every context at once, with random memory timing: cleared, loaded and
// don't-care targets, each checked byte for byte, and guard bytes around every target.
task automatic test_mem_passes_random(output bit passed);
  pass_t passes [NumContexts][$];
  bytes_t expected_color [NumContexts][$];
  bytes_t expected_depth [NumContexts][$];
  bytes_t guard;
  pass_t pass;
  bit ok;
  bit color_ok;
  bit depth_ok;
  int unsigned count;
  int unsigned tiles;
  logic [31:0] tile_count;
  addr_t color_end;

  set_budget(600_000);
  count = 3;
  for (int c = 0; c < NumContexts; c++) begin
    setup_context(c, 3);
    tiles = 0;
    for (int index = 0; index < count; index++) begin
      bytes_t color;
      bytes_t depth;
      pass = default_pass(c, tb_random(1, 64), tb_random(1, 64));
      pass.color_base = region(c) + ColorOffset + addr_t'(32'h8_0000 * index);
      pass.color_pitch = pass.color_pitch + addr_t'(128 * tb_random(0, 2));
      pass.depth_base = region(c) + DepthOffset + addr_t'(32'h40_0000 * index);
      pass.tile_table = region(c) + TileTableOffset + addr_t'(32'h800 * index);
      pass.color_load = load_op_e'(tb_random(0, 2));
      pass.depth_load = load_op_e'(tb_random(0, 2));
      pass.color_store = tb_random(0, 3) != 0;
      pass.depth_store = !pass.color_store || tb_random(0, 1) == 1;
      randomize_targets(pass);
      put_empty_tiles(pass, tb_random(0, 1) == 1);
      ring_put(c, index, pass_words(pass));
      tiles += pass.tiles_x * pass.tiles_y;

      // A loaded target is stored back unchanged, a cleared or don't-care one holds the
      // clear values, and a target that is not stored keeps its memory.
      color_image(pass.color_base, pass.color_pitch, int'(pass.width), int'(pass.height), color);
      if (pass.color_store && pass.color_load != LOAD_LOAD) begin
        color = color_fill(int'(pass.width), int'(pass.height), pass.clear_color);
      end
      u_mem.read_bytes(pass.depth_base, DepthTileBytes * pass.tiles_x * pass.tiles_y, depth);
      if (pass.depth_store && pass.depth_load != LOAD_LOAD) begin
        depth = depth_fill(pass.tiles_x * pass.tiles_y, pass.clear_depth, pass.clear_stencil);
      end
      passes[c].push_back(pass);
      expected_color[c].push_back(color);
      expected_depth[c].push_back(depth);
    end
    ring_doorbell(c, count);
  end

  for (int c = 0; c < NumContexts; c++) begin
    wait_ring_tail(c, count, 200_000, ok);
    if (!ok) continue;
    expect_reg(ctx_reg(c, IRQ_STATUS), 32'h1, 32'hFFFF_FFFF);
    expect_reg(ctx_reg(c, FAULT_CAUSE), 32'h0, 32'hFFFF_FFFF);
    read_reg(ctx_reg(c, TILE_COUNT), tile_count);
    tiles = 0;
    for (int p = 0; p < passes[c].size(); p++) tiles += passes[c][p].tiles_x * passes[c][p].tiles_y;
    check(tile_count == tiles, $sformatf("ctx %0d: TILE_COUNT %0d, %0d tiles stored", c,
                                         tile_count, tiles));
    for (int p = 0; p < passes[c].size(); p++) begin
      pass = passes[c][p];
      check_color_image($sformatf("ctx %0d pass %0d color", c, p), pass.color_base,
                        pass.color_pitch, int'(pass.width), int'(pass.height), expected_color[c][p],
                        color_ok);
      check_depth_image($sformatf("ctx %0d pass %0d depth", c, p), pass.depth_base,
                        int'(pass.width), int'(pass.height), expected_depth[c][p], depth_ok);

      // Nothing written past the tile rows of the target
      color_end = pass.color_base + pass.color_pitch * 32 * pass.tiles_y;
      guard.delete();
      for (int i = 0; i < 256; i++) guard.push_back(u_mem.fill_byte);
      check_bytes($sformatf("ctx %0d pass %0d guard", c, p), color_end, guard, ok);
    end
  end
  passed = (test_failures == 0);
endtask

// RING WRAP
// A ring of four entries carries a longer mix of NOPs and passes. Software refills it as the
// tail advances, so both indices wrap several times.
task automatic test_mem_ring_wrap(output bit passed);
  pass_t passes[$];
  pass_t pass;
  int unsigned ctx;
  int unsigned entries;
  int unsigned total;
  int unsigned written;
  int unsigned completed;
  int unsigned head;
  int unsigned last_tail;
  logic [31:0] tail;
  longint unsigned start;
  bit ok;

  set_budget(400_000);
  ctx = tb_random(0, NumContexts - 1);
  entries = 4;
  total = tb_random(9, 14);
  setup_context(ctx, 2);
  written = 0;
  completed = 0;
  head = 0;
  last_tail = 0;
  start = cycle;
  while (completed < total && cycle - start < 300_000) begin
    read_reg(ctx_reg(ctx, RING_TAIL), tail);
    completed += (int'(tail[15:0]) - last_tail + entries) % entries;
    last_tail = int'(tail[15:0]);
    while (written < total && (head + 1) % entries != last_tail) begin
      if (tb_random(0, 2) == 0) begin
        ring_put(ctx, head, nop_words());
      end else begin
        pass = default_pass(ctx, tb_random(1, 40), tb_random(1, 40));
        pass.color_base = region(ctx) + ColorOffset + addr_t'(32'h8000 * written);
        pass.depth_base = region(ctx) + DepthOffset + addr_t'(32'h1_0000 * written);
        pass.tile_table = region(ctx) + TileTableOffset + addr_t'(32'h100 * written);
        put_empty_tiles(pass, tb_random(0, 1) == 1);
        ring_put(ctx, head, pass_words(pass));
        passes.push_back(pass);
      end
      head = (head + 1) % entries;
      written++;
      ring_doorbell(ctx, head);
    end
    wait_cycles(50);
  end
  check(completed == total, $sformatf("ctx %0d completed %0d of %0d ring entries", ctx,
                                      completed, total));
  expect_reg(ctx_reg(ctx, IRQ_STATUS), (passes.size() != 0) ? 32'h1 : 32'h0, 32'hFFFF_FFFF);
  foreach (passes[p]) begin
    check_cleared_pass($sformatf("ctx %0d pass %0d", ctx, p), passes[p], ok);
  end
  passed = (test_failures == 0);
endtask

/* verilator lint_on UNUSEDSIGNAL */
