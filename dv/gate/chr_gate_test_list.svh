// Tests for the synthesized netlist, which reach the block through its ports only
`include "test_render_list.sv"

// CONTROL OUTPUTS KNOWN
// Every flop of the netlist starts unknown. From the first clock with the reset released,
// every valid, ready and interrupt output must be 0 or 1, through every test of the run.
int unsigned gate_known_clocks;
int unsigned gate_unknown_clocks;

function automatic string outputs_unknown();
  string names;
  names = "";
  if ($isunknown(s_axil_awready)) names = {names, " s_axil_awready"};
  if ($isunknown(s_axil_wready)) names = {names, " s_axil_wready"};
  if ($isunknown(s_axil_bvalid)) names = {names, " s_axil_bvalid"};
  if ($isunknown(s_axil_arready)) names = {names, " s_axil_arready"};
  if ($isunknown(s_axil_rvalid)) names = {names, " s_axil_rvalid"};
  if ($isunknown(m_axi_awvalid)) names = {names, " m_axi_awvalid"};
  if ($isunknown(m_axi_wvalid)) names = {names, " m_axi_wvalid"};
  if ($isunknown(m_axi_bready)) names = {names, " m_axi_bready"};
  if ($isunknown(m_axi_arvalid)) names = {names, " m_axi_arvalid"};
  if ($isunknown(m_axi_rready)) names = {names, " m_axi_rready"};
  if ($isunknown(disp_valid)) names = {names, $sformatf(" disp_valid=%b", disp_valid)};
  if ($isunknown(ret_ready)) names = {names, $sformatf(" ret_ready=%b", ret_ready)};
  if ($isunknown(tex_req_ready)) names = {names, $sformatf(" tex_req_ready=%b", tex_req_ready)};
  if ($isunknown(tex_rsp_valid)) names = {names, $sformatf(" tex_rsp_valid=%b", tex_rsp_valid)};
  if ($isunknown(irq)) names = {names, $sformatf(" irq=%b", irq)};
  return names;
endfunction

initial begin
  gate_known_clocks = 0;
  gate_unknown_clocks = 0;
end

always @(posedge clk) begin
  string names;
  if (rst_n === 1'b1) begin
    names = outputs_unknown();
    if (names == "") begin
      gate_known_clocks++;
    end else begin
      gate_unknown_clocks++;
      if (gate_unknown_clocks <= 5) $error("[%0d] unknown outputs:%s", cycle, names);
    end
  end
end

// Resets the block from its unknown start and watches the outputs for a while with the
// models idle.
task automatic test_gate_reset_known(output bit passed);
  repeat (200) @(posedge clk);
  note($sformatf("control outputs known in %0d clocks after reset, unknown in %0d",
                 gate_known_clocks, gate_unknown_clocks));
  passed = (gate_known_clocks != 0) && (gate_unknown_clocks == 0);
endtask

// TEST PROCESSES
string test_request;
bit    test_passed;
string render_request;
bit    render_found;
bit    render_passed;

initial begin
  test_request = "";
  forever begin
    while (test_request != "gate_reset_known") @(posedge clk);
    test_passed = 1'b0;
    test_gate_reset_known(test_passed);
    test_request = "";
  end
end

initial begin
  render_request = "";
  forever begin
    while (render_request == "") @(posedge clk);
    run_render_test(render_request, render_found, render_passed);
    render_request = "";
  end
end

task automatic all_test_names(output string names[$]);
  render_test_names(names);
  names.push_front("gate_reset_known");
endtask

// A render test passes only if the outputs stayed known during it as well.
task automatic run_test(input string name, output bit found, output bit passed);
  int unsigned unknown_before;
  unknown_before = gate_unknown_clocks;
  if (name == "gate_reset_known") begin
    found = 1'b1;
    test_request = name;
    while (test_request != "") @(posedge clk);
    passed = test_passed;
  end else begin
    render_request = name;
    while (render_request != "") @(posedge clk);
    found = render_found;
    passed = render_passed && (gate_unknown_clocks == unknown_before);
  end
endtask
