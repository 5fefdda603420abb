`include "test_regs.sv"
`include "test_reset.sv"
`include "test_mem.sv"
`include "test_render_list.sv"
`include "test_review.sv"
`include "test_sched.sv"
`include "test_texture.sv"
`include "test_tex_formats.sv"
`include "test_regulators.sv"
`include "test_isolation.sv"
`include "test_formats.sv"
`include "test_preempt.sv"
`include "test_handover.sv"
`include "test_preempt_err.sv"
`include "test_tex_isolation.sv"
`include "test_mutants.sv"
`include "test_closure.sv"
`include "test_preempt_order.sv"
`include "test_shared_iso.sv"
`include "test_store_ack.sv"
`include "test_review4.sv"
`include "test_cover.sv"
`include "test_preempt_wait.sv"
`include "test_preempt_protected.sv"
`include "test_preempt_train.sv"
`include "test_preempt_restores.sv"
`include "test_preempt_next.sv"

// TEST PROCESSES
// Each test runs in a process of its own, started by name from the main process. The coverage
// build expands every task at its call, so one process per test keeps each generated function
// small enough to compile quickly.
string test_request;     // test to run, empty when none
bit    test_passed;
string render_request;   // the same for the render tests, which share one dispatcher
bit    render_found;
bit    render_passed;
string review_request;   // review and scheduling tests
bit    review_found;
bit    review_passed;

`define CHR_TEST(NAME, TASK) \
  initial begin \
    forever begin \
      while (test_request != NAME) @(posedge clk); \
      test_passed = 1'b0; \
      TASK(test_passed); \
      test_request = ""; \
    end \
  end

`CHR_TEST("regs_reset_values", test_regs_reset_values)
`CHR_TEST("regs_access", test_regs_access)
`CHR_TEST("regs_random", test_regs_random)
`CHR_TEST("regs_irq", test_regs_irq)
`CHR_TEST("reset_ports_quiet", test_reset_ports_quiet)
`CHR_TEST("reset_first_cycle", test_reset_first_cycle)
`CHR_TEST("reset_mid_traffic", test_reset_mid_traffic)
`CHR_TEST("reset_ctx", test_reset_ctx)
`CHR_TEST("reset_ctx_refused", test_reset_ctx_refused)
`CHR_TEST("reset_ctx_mid_traffic", test_reset_ctx_mid_traffic)
`CHR_TEST("mem_ring_window_fault", test_mem_ring_window_fault)
`CHR_TEST("mem_ring_axi_error", test_mem_ring_axi_error)
`CHR_TEST("mem_store_window_fault", test_mem_store_window_fault)
`CHR_TEST("mem_store_axi_error", test_mem_store_axi_error)
`CHR_TEST("mem_bad_command", test_mem_bad_command)
`CHR_TEST("mem_passes_random", test_mem_passes_random)
`CHR_TEST("mem_ring_wrap", test_mem_ring_wrap)
`CHR_TEST("mutants_bad_src_factor", test_mutants_bad_src_factor)
`CHR_TEST("mutants_depth_slope", test_mutants_depth_slope)
`CHR_TEST("mutants_hiz_tie", test_mutants_hiz_tie)
`CHR_TEST("mutants_hiz_fold", test_mutants_hiz_fold)
`CHR_TEST("mutants_fault_pairs", test_mutants_fault_pairs)
`CHR_TEST("mutants_tex_blocked", test_mutants_tex_blocked)
`CHR_TEST("mutants_tex_blocked_half", test_mutants_tex_blocked_half)

initial begin
  render_request = "";
  forever begin
    while (render_request == "") @(posedge clk);
    run_render_test(render_request, render_found, render_passed);
    render_request = "";
  end
end

initial begin
  review_request = "";
  forever begin
    while (review_request == "") @(posedge clk);
    run_review_test(review_request, review_found, review_passed);
    if (!review_found) run_sched_test(review_request, review_found, review_passed);
    if (!review_found) run_texture_test(review_request, review_found, review_passed);
    if (!review_found) run_tex_format_test(review_request, review_found, review_passed);
    if (!review_found) run_regulator_test(review_request, review_found, review_passed);
    if (!review_found) run_isolation_test(review_request, review_found, review_passed);
    if (!review_found) run_format_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_err_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_order_test(review_request, review_found, review_passed);
    if (!review_found) run_handover_test(review_request, review_found, review_passed);
    if (!review_found) run_tex_isolation_test(review_request, review_found, review_passed);
    if (!review_found) run_closure_test(review_request, review_found, review_passed);
    if (!review_found) run_shared_iso_test(review_request, review_found, review_passed);
    if (!review_found) run_store_ack_test(review_request, review_found, review_passed);
    if (!review_found) run_review4_test(review_request, review_found, review_passed);
    if (!review_found) run_cover_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_wait_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_protected_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_train_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_restores_test(review_request, review_found, review_passed);
    if (!review_found) run_preempt_next_test(review_request, review_found, review_passed);
    review_request = "";
  end
end

function automatic void own_test_names(output string names[$]);
  names = '{
    "regs_reset_values",
    "regs_access",
    "regs_random",
    "regs_irq",
    "reset_ports_quiet",
    "reset_first_cycle",
    "reset_mid_traffic",
    "reset_ctx",
    "reset_ctx_refused",
    "reset_ctx_mid_traffic",
    "mem_ring_window_fault",
    "mem_ring_axi_error",
    "mem_store_window_fault",
    "mem_store_axi_error",
    "mem_bad_command",
    "mem_passes_random",
    "mem_ring_wrap",
    "mutants_bad_src_factor",
    "mutants_depth_slope",
    "mutants_hiz_tie",
    "mutants_hiz_fold",
    "mutants_fault_pairs",
    "mutants_tex_blocked",
    "mutants_tex_blocked_half"
  };
endfunction

// Fails the run on a name that another group already gave.
function automatic void add_test_names(ref string names[$], input string group[$]);
  foreach (group[i]) begin
    foreach (names[n]) if (names[n] == group[i]) $fatal(1, "test %s is listed twice", group[i]);
    names.push_back(group[i]);
  end
endfunction

task automatic all_test_names(output string names[$]);
  string group[$];
  own_test_names(names);
  render_test_names(group);
  add_test_names(names, group);
  review_test_names(group);
  add_test_names(names, group);
  sched_test_names(group);
  add_test_names(names, group);
  texture_test_names(group);
  add_test_names(names, group);
  tex_format_test_names(group);
  add_test_names(names, group);
  regulator_test_names(group);
  add_test_names(names, group);
  isolation_test_names(group);
  add_test_names(names, group);
  format_test_names(group);
  add_test_names(names, group);
  preempt_test_names(group);
  add_test_names(names, group);
  preempt_err_test_names(group);
  add_test_names(names, group);
  preempt_order_test_names(group);
  add_test_names(names, group);
  handover_test_names(group);
  add_test_names(names, group);
  tex_isolation_test_names(group);
  add_test_names(names, group);
  closure_test_names(group);
  add_test_names(names, group);
  shared_iso_test_names(group);
  add_test_names(names, group);
  store_ack_test_names(group);
  add_test_names(names, group);
  review4_test_names(group);
  add_test_names(names, group);
  cover_test_names(group);
  add_test_names(names, group);
  preempt_wait_test_names(group);
  add_test_names(names, group);
  preempt_protected_test_names(group);
  add_test_names(names, group);
  preempt_train_test_names(group);
  add_test_names(names, group);
  preempt_restores_test_names(group);
  add_test_names(names, group);
  preempt_next_test_names(group);
  add_test_names(names, group);
endtask

task automatic run_test(input string name, output bit found, output bit passed);
  string names[$];
  bit    is_render;
  own_test_names(names);
  found = 1'b0;
  foreach (names[i]) if (names[i] == name) found = 1'b1;
  render_test_names(names);
  is_render = 1'b0;
  foreach (names[i]) if (names[i] == name) is_render = 1'b1;
  if (found) begin
    test_request = name;
    while (test_request != "") @(posedge clk);
    passed = test_passed;
  end else if (is_render) begin
    render_request = name;
    while (render_request != "") @(posedge clk);
    found = render_found;
    passed = render_passed;
  end else begin
    review_request = name;
    while (review_request != "") @(posedge clk);
    found = review_found;
    passed = review_passed;
  end
endtask
