`include "test_regs.sv"
`include "test_reset.sv"
`include "test_mem.sv"
`include "test_render_list.sv"

task automatic all_test_names(output string names[$]);
  string render_names[$];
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
    "mem_ring_wrap"
  };
  render_test_names(render_names);
  foreach (render_names[i]) names.push_back(render_names[i]);
endtask

task automatic run_test(input string name, output bit found, output bit passed);
  found = 1'b1;
  passed = 1'b0;
  case (name)
    "regs_reset_values": test_regs_reset_values(passed);
    "regs_access": test_regs_access(passed);
    "regs_random": test_regs_random(passed);
    "regs_irq": test_regs_irq(passed);
    "reset_ports_quiet": test_reset_ports_quiet(passed);
    "reset_first_cycle": test_reset_first_cycle(passed);
    "reset_mid_traffic": test_reset_mid_traffic(passed);
    "reset_ctx": test_reset_ctx(passed);
    "reset_ctx_refused": test_reset_ctx_refused(passed);
    "reset_ctx_mid_traffic": test_reset_ctx_mid_traffic(passed);
    "mem_ring_window_fault": test_mem_ring_window_fault(passed);
    "mem_ring_axi_error": test_mem_ring_axi_error(passed);
    "mem_store_window_fault": test_mem_store_window_fault(passed);
    "mem_store_axi_error": test_mem_store_axi_error(passed);
    "mem_bad_command": test_mem_bad_command(passed);
    "mem_passes_random": test_mem_passes_random(passed);
    "mem_ring_wrap": test_mem_ring_wrap(passed);
    default: run_render_test(name, found, passed);
  endcase
endtask
