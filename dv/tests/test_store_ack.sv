/* verilator lint_off UNUSEDSIGNAL */  // status outputs of helpers that report their own failures

// STORE ACKNOWLEDGEMENTS
// Passes of one tile or less on the other contexts keep both slots changing context, so a
// tile of the faulted context that skips its preparation is often released from a slot whose
// last prepared tile belonged to another context.
task automatic start_small_bystanders(input int unsigned faulty,
                                      output pass_t passes[NumContexts][$]);
  pass_t pass;
  for (int c = 0; c < NumContexts; c++) begin
    passes[c].delete();
    if (c == int'(faulty)) continue;
    setup_context(c, 4);
    for (int index = 0; index < 2; index++) begin
      pass = default_pass(c, tb_random(1, 40), tb_random(1, 40));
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

// Each round faults one context on its color store while the others render small passes.
// The faulted pass has several tiles, so that some of them are granted and not yet prepared
// when the fault halts it. The bystanders must finish with exact images, and the faulted
// context must complete its reset, which waits for every store of the context to be
// acknowledged.
task automatic test_store_ack_small_passes(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  int unsigned faulty;
  addr_t color_limit;
  logic [31:0] fault_addr;
  bit ok;

  set_budget(4_000_000);
  for (int round = 0; round < 8; round++) begin
    faulty = (round + tb_random(0, NumContexts - 1)) % NumContexts;
    note($sformatf("round %0d: ctx %0d stores outside its windows", round, faulty));
    start_small_bystanders(faulty, passes);
    setup_context(faulty, 4);
    pass = default_pass(faulty, tb_random(64, 96), tb_random(64, 96));
    pass.depth_store = 1'b0;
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
    check(fault_addr >= pass.color_base && fault_addr <= color_limit,
          $sformatf("FAULT_ADDR 0x%08h is not a store address of the target", fault_addr));
    check(count_bursts(faulty, 1'b1) == 0, "the faulted context issued a write");

    check_bystanders(faulty, passes);
    recover_context(faulty);
    hw_reset(tb_random(2, 10));
    u_mem.clear_log();
    u_mem.clear_windows();
  end
  passed = (test_failures == 0);
endtask

task automatic store_ack_test_names(output string names[$]);
  names = '{"mem_store_ack_small_passes"};
endtask

task automatic run_store_ack_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "mem_store_ack_small_passes": test_store_ack_small_passes(passed);
    default: found = 1'b0;
  endcase
endtask
