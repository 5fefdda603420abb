/* verilator lint_off UNUSEDSIGNAL */  // status outputs of helpers that report their own failures

// STORE ACKNOWLEDGEMENTS
// Each round faults one context on its color store while the others render small passes.
// The faulted pass has several tiles, so that some of them are granted and not yet prepared
// when the fault halts it. The bystanders must finish with exact images, and the faulted
// context must complete its reset, which waits for every store of the context to be
// acknowledged.
task automatic test_store_ack_small_passes(output bit passed);
  pass_t passes [NumContexts][$];
  pass_t pass;
  int unsigned faulty;

  set_budget(4_000_000);
  for (int round = 0; round < 8; round++) begin
    faulty = (round + tb_random(0, NumContexts - 1)) % NumContexts;
    note($sformatf("round %0d: ctx %0d stores outside its windows", round, faulty));

    // Passes of one tile or less on the other contexts keep both slots changing context, so
    // a tile of the faulted context that skips its preparation is often released from a slot
    // whose last prepared tile belonged to another context.
    start_bystanders(faulty, 40, passes);
    setup_context(faulty, 4);
    pass = default_pass(faulty, tb_random(64, 96), tb_random(64, 96));
    pass.depth_store = 1'b0;
    store_outside_windows(faulty, pass);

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
