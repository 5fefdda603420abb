module tb_top;

  timeunit 1ns;
  timeprecision 1ps;

  import chr_pkg::*;
  import chr_tb_pkg::*;
  import chr_reg_model_pkg::*;
  import chr_shader_pkg::*;

  localparam realtime HalfPeriod = 1.3ns;
  localparam longint unsigned DefaultBudget = 200_000;

  // CLOCK AND RESET
  logic clk;
  /* verilator lint_off SYNCASYNCNET */  // the models reset asynchronously, the checks sample it
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  // REGISTER SLAVE
  logic                        s_axil_awvalid;
  logic                        s_axil_awready;
  logic [RegAddrWidth-1:0]     s_axil_awaddr;
  logic [2:0]                  s_axil_awprot;
  logic                        s_axil_wvalid;
  logic                        s_axil_wready;
  logic [RegDataWidth-1:0]     s_axil_wdata;
  logic [RegDataWidth/8-1:0]   s_axil_wstrb;
  logic                        s_axil_bvalid;
  logic                        s_axil_bready;
  logic [1:0]                  s_axil_bresp;
  logic                        s_axil_arvalid;
  logic                        s_axil_arready;
  logic [RegAddrWidth-1:0]     s_axil_araddr;
  logic [2:0]                  s_axil_arprot;
  logic                        s_axil_rvalid;
  logic                        s_axil_rready;
  logic [RegDataWidth-1:0]     s_axil_rdata;
  logic [1:0]                  s_axil_rresp;

  // MEMORY MASTER
  logic                        m_axi_awvalid;
  logic                        m_axi_awready;
  logic [AxiIdWidth-1:0]       m_axi_awid;
  logic [AddrWidth-1:0]        m_axi_awaddr;
  logic [7:0]                  m_axi_awlen;
  logic [2:0]                  m_axi_awsize;
  logic [1:0]                  m_axi_awburst;
  logic [3:0]                  m_axi_awcache;
  logic [2:0]                  m_axi_awprot;
  logic                        m_axi_wvalid;
  logic                        m_axi_wready;
  logic [AxiDataWidth-1:0]     m_axi_wdata;
  logic [AxiStrbWidth-1:0]     m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_bvalid;
  logic                        m_axi_bready;
  logic [AxiIdWidth-1:0]       m_axi_bid;
  logic [1:0]                  m_axi_bresp;
  logic                        m_axi_arvalid;
  logic                        m_axi_arready;
  logic [AxiIdWidth-1:0]       m_axi_arid;
  logic [AddrWidth-1:0]        m_axi_araddr;
  logic [7:0]                  m_axi_arlen;
  logic [2:0]                  m_axi_arsize;
  logic [1:0]                  m_axi_arburst;
  logic [3:0]                  m_axi_arcache;
  logic [2:0]                  m_axi_arprot;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic [AxiIdWidth-1:0]       m_axi_rid;
  logic [AxiDataWidth-1:0]     m_axi_rdata;
  logic [1:0]                  m_axi_rresp;
  logic                        m_axi_rlast;

  // SHADER PORTS
  logic [NumLanes-1:0]         disp_valid;
  logic [NumLanes-1:0]         disp_ready;
  shader_quad_t [NumLanes-1:0] disp;
  logic [NumLanes-1:0]         ret_valid;
  logic [NumLanes-1:0]         ret_ready;
  shader_ret_t [NumLanes-1:0]  ret;
  logic [NumTexUnits-1:0]      tex_req_valid;
  tex_ready_t [NumTexUnits-1:0] tex_req_ready;
  tex_req_t [NumTexUnits-1:0]  tex_req;
  logic [NumTexUnits-1:0]      tex_req_take;  // a request is accepted, by its context's ready
  logic [NumTexUnits-1:0]      tex_rsp_valid;
  logic [NumTexUnits-1:0]      tex_rsp_ready;
  tex_rsp_t [NumTexUnits-1:0]  tex_rsp;
  logic [NumContexts-1:0]      irq;

  // Model outputs before the reset probe. While poke_inputs is set the testbench drives every
  // valid input of the block high, to show that no port accepts a transfer in reset.
  logic                        poke_inputs;
  logic                        axil_awvalid;
  logic [RegAddrWidth-1:0]     axil_awaddr;
  logic                        axil_wvalid;
  logic [RegDataWidth-1:0]     axil_wdata;
  logic [RegDataWidth/8-1:0]   axil_wstrb;
  logic                        axil_arvalid;
  logic [RegAddrWidth-1:0]     axil_araddr;
  logic                        axil_bready;
  logic                        axil_rready;
  logic                        mem_bvalid;
  logic                        mem_rvalid;
  logic [NumLanes-1:0]         shader_disp_ready;
  logic [NumLanes-1:0]         shader_ret_valid;
  logic [NumTexUnits-1:0]      shader_tex_req_valid;
  logic [NumTexUnits-1:0]      shader_tex_rsp_ready;

  // The poked write would set ctx 0 WEIGHT to 7, and the poked read names the ID register.
  assign s_axil_awvalid = axil_awvalid | poke_inputs;
  assign s_axil_awaddr = poke_inputs ? 12'h014 : axil_awaddr;
  assign s_axil_wvalid = axil_wvalid | poke_inputs;
  assign s_axil_wdata = poke_inputs ? 32'h7 : axil_wdata;
  assign s_axil_wstrb = poke_inputs ? 4'hF : axil_wstrb;
  assign s_axil_arvalid = axil_arvalid | poke_inputs;
  assign s_axil_araddr = poke_inputs ? 12'hF00 : axil_araddr;
  assign s_axil_bready = axil_bready | poke_inputs;
  assign s_axil_rready = axil_rready | poke_inputs;
  assign m_axi_bvalid = mem_bvalid | poke_inputs;
  assign m_axi_rvalid = mem_rvalid | poke_inputs;
  assign disp_ready = shader_disp_ready | {NumLanes{poke_inputs}};
  assign ret_valid = shader_ret_valid | {NumLanes{poke_inputs}};
  assign tex_req_valid = shader_tex_req_valid | {NumTexUnits{poke_inputs}};
  assign tex_rsp_ready = shader_tex_rsp_ready | {NumTexUnits{poke_inputs}};

  always_comb begin
    for (int unit = 0; unit < NumTexUnits; unit++) begin
      tex_req_take[unit] = tex_req_valid[unit] && tex_req_ready[unit][tex_req[unit].ctx];
    end
  end

  // DESIGN UNDER TEST
  chr_rbe u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_awvalid_i (s_axil_awvalid),
    .s_axil_awready_o (s_axil_awready),
    .s_axil_awaddr_i  (s_axil_awaddr),
    .s_axil_awprot_i  (s_axil_awprot),
    .s_axil_wvalid_i  (s_axil_wvalid),
    .s_axil_wready_o  (s_axil_wready),
    .s_axil_wdata_i   (s_axil_wdata),
    .s_axil_wstrb_i   (s_axil_wstrb),
    .s_axil_bvalid_o  (s_axil_bvalid),
    .s_axil_bready_i  (s_axil_bready),
    .s_axil_bresp_o   (s_axil_bresp),
    .s_axil_arvalid_i (s_axil_arvalid),
    .s_axil_arready_o (s_axil_arready),
    .s_axil_araddr_i  (s_axil_araddr),
    .s_axil_arprot_i  (s_axil_arprot),
    .s_axil_rvalid_o  (s_axil_rvalid),
    .s_axil_rready_i  (s_axil_rready),
    .s_axil_rdata_o   (s_axil_rdata),
    .s_axil_rresp_o   (s_axil_rresp),
    .m_axi_awvalid_o  (m_axi_awvalid),
    .m_axi_awready_i  (m_axi_awready),
    .m_axi_awid_o     (m_axi_awid),
    .m_axi_awaddr_o   (m_axi_awaddr),
    .m_axi_awlen_o    (m_axi_awlen),
    .m_axi_awsize_o   (m_axi_awsize),
    .m_axi_awburst_o  (m_axi_awburst),
    .m_axi_awcache_o  (m_axi_awcache),
    .m_axi_awprot_o   (m_axi_awprot),
    .m_axi_wvalid_o   (m_axi_wvalid),
    .m_axi_wready_i   (m_axi_wready),
    .m_axi_wdata_o    (m_axi_wdata),
    .m_axi_wstrb_o    (m_axi_wstrb),
    .m_axi_wlast_o    (m_axi_wlast),
    .m_axi_bvalid_i   (m_axi_bvalid),
    .m_axi_bready_o   (m_axi_bready),
    .m_axi_bid_i      (m_axi_bid),
    .m_axi_bresp_i    (m_axi_bresp),
    .m_axi_arvalid_o  (m_axi_arvalid),
    .m_axi_arready_i  (m_axi_arready),
    .m_axi_arid_o     (m_axi_arid),
    .m_axi_araddr_o   (m_axi_araddr),
    .m_axi_arlen_o    (m_axi_arlen),
    .m_axi_arsize_o   (m_axi_arsize),
    .m_axi_arburst_o  (m_axi_arburst),
    .m_axi_arcache_o  (m_axi_arcache),
    .m_axi_arprot_o   (m_axi_arprot),
    .m_axi_rvalid_i   (m_axi_rvalid),
    .m_axi_rready_o   (m_axi_rready),
    .m_axi_rid_i      (m_axi_rid),
    .m_axi_rdata_i    (m_axi_rdata),
    .m_axi_rresp_i    (m_axi_rresp),
    .m_axi_rlast_i    (m_axi_rlast),
    .disp_valid_o     (disp_valid),
    .disp_ready_i     (disp_ready),
    .disp_o           (disp),
    .ret_valid_i      (ret_valid),
    .ret_ready_o      (ret_ready),
    .ret_i            (ret),
    .tex_req_valid_i  (tex_req_valid),
    .tex_req_ready_o  (tex_req_ready),
    .tex_req_i        (tex_req),
    .tex_rsp_valid_o  (tex_rsp_valid),
    .tex_rsp_ready_i  (tex_rsp_ready),
    .tex_rsp_o        (tex_rsp),
    .irq_o            (irq)
  );

  // MODELS
  chr_axil_drv u_axil (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .awvalid_o (axil_awvalid),
    .awready_i (s_axil_awready),
    .awaddr_o  (axil_awaddr),
    .awprot_o  (s_axil_awprot),
    .wvalid_o  (axil_wvalid),
    .wready_i  (s_axil_wready),
    .wdata_o   (axil_wdata),
    .wstrb_o   (axil_wstrb),
    .bvalid_i  (s_axil_bvalid),
    .bready_o  (axil_bready),
    .bresp_i   (s_axil_bresp),
    .arvalid_o (axil_arvalid),
    .arready_i (s_axil_arready),
    .araddr_o  (axil_araddr),
    .arprot_o  (s_axil_arprot),
    .rvalid_i  (s_axil_rvalid),
    .rready_o  (axil_rready),
    .rdata_i   (s_axil_rdata),
    .rresp_i   (s_axil_rresp)
  );

  chr_axi_mem u_mem (
    .clk_i     (clk),
    .rst_ni    (rst_n),
    .awvalid_i (m_axi_awvalid),
    .awready_o (m_axi_awready),
    .awid_i    (m_axi_awid),
    .awaddr_i  (m_axi_awaddr),
    .awlen_i   (m_axi_awlen),
    .awsize_i  (m_axi_awsize),
    .awburst_i (m_axi_awburst),
    .awcache_i (m_axi_awcache),
    .awprot_i  (m_axi_awprot),
    .wvalid_i  (m_axi_wvalid),
    .wready_o  (m_axi_wready),
    .wdata_i   (m_axi_wdata),
    .wstrb_i   (m_axi_wstrb),
    .wlast_i   (m_axi_wlast),
    .bvalid_o  (mem_bvalid),
    .bready_i  (m_axi_bready),
    .bid_o     (m_axi_bid),
    .bresp_o   (m_axi_bresp),
    .arvalid_i (m_axi_arvalid),
    .arready_o (m_axi_arready),
    .arid_i    (m_axi_arid),
    .araddr_i  (m_axi_araddr),
    .arlen_i   (m_axi_arlen),
    .arsize_i  (m_axi_arsize),
    .arburst_i (m_axi_arburst),
    .arcache_i (m_axi_arcache),
    .arprot_i  (m_axi_arprot),
    .rvalid_o  (mem_rvalid),
    .rready_i  (m_axi_rready),
    .rid_o     (m_axi_rid),
    .rdata_o   (m_axi_rdata),
    .rresp_o   (m_axi_rresp),
    .rlast_o   (m_axi_rlast)
  );

  chr_shader_model u_shader (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .disp_valid_i    (disp_valid),
    .disp_ready_o    (shader_disp_ready),
    .disp_i          (disp),
    .ret_valid_o     (shader_ret_valid),
    .ret_ready_i     (ret_ready),
    .ret_o           (ret),
    .tex_req_valid_o (shader_tex_req_valid),
    .tex_req_ready_i (tex_req_ready),
    .tex_req_o       (tex_req),
    .tex_rsp_valid_i (tex_rsp_valid),
    .tex_rsp_ready_o (shader_tex_rsp_ready),
    .tex_rsp_i       (tex_rsp)
  );

  // QUIET PORTS IN RESET
  int unsigned            reset_port_errors;
  int unsigned            reset_port_reports;  // printed in the running test
  // Set by the reset tests, so that a fault here fails them and not every test.
  bit                     check_ports_in_reset;

  // Names the valid, ready and irq outputs that are not low.
  function automatic string outputs_not_low();
    string names;
    names = "";
    if (s_axil_awready !== 1'b0) names = {names, " s_axil_awready"};
    if (s_axil_wready !== 1'b0) names = {names, " s_axil_wready"};
    if (s_axil_bvalid !== 1'b0) names = {names, " s_axil_bvalid"};
    if (s_axil_arready !== 1'b0) names = {names, " s_axil_arready"};
    if (s_axil_rvalid !== 1'b0) names = {names, " s_axil_rvalid"};
    if (m_axi_awvalid !== 1'b0) names = {names, " m_axi_awvalid"};
    if (m_axi_wvalid !== 1'b0) names = {names, " m_axi_wvalid"};
    if (m_axi_bready !== 1'b0) names = {names, " m_axi_bready"};
    if (m_axi_arvalid !== 1'b0) names = {names, " m_axi_arvalid"};
    if (m_axi_rready !== 1'b0) names = {names, " m_axi_rready"};
    if (disp_valid !== '0) names = {names, $sformatf(" disp_valid=%b", disp_valid)};
    if (ret_ready !== '0) names = {names, $sformatf(" ret_ready=%b", ret_ready)};
    if (tex_req_ready !== '0) names = {names, $sformatf(" tex_req_ready=%b", tex_req_ready)};
    if (tex_rsp_valid !== '0) names = {names, $sformatf(" tex_rsp_valid=%b", tex_rsp_valid)};
    if (irq !== '0) names = {names, $sformatf(" irq=%b", irq)};
    return names;
  endfunction

  task automatic check_quiet_in_reset(input string when);
    string names;
    names = outputs_not_low();
    if (names != "") begin
      reset_port_errors++;
      reset_port_reports++;
      if (reset_port_reports <= 5) $error("outputs not low in reset (%s):%s", when, names);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n && check_ports_in_reset) check_quiet_in_reset("at a clock edge");
  end

  always @(negedge rst_n) begin
    #(HalfPeriod / 4);
    if (!rst_n && check_ports_in_reset) check_quiet_in_reset("just after reset was asserted");
  end

  // TEST CONTROL
  string           test_name;        // test running now
  int unsigned     base_seed;
  int unsigned     test_seed;
  int unsigned     test_failures;    // checks failed in the running test
  longint unsigned cycle;
  longint unsigned test_start_cycle;
  longint unsigned test_budget;
  bit              test_active;
  int unsigned     passed_count;
  int unsigned     failed_count;
  string           failed_names[$];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int unsigned model_errors();
    return u_mem.protocol_errors + u_mem.isolation_errors + u_axil.protocol_errors +
        u_shader.errors + reset_port_errors;
  endfunction

  task automatic print_summary();
    foreach (failed_names[i]) $display("FAILED: %s", failed_names[i]);
    $display("%0d passed, %0d failed", passed_count, failed_count);
  endtask

  // The watchdog ends the run: a test over its budget is counted as failed.
  /* verilator lint_off BLKSEQ */  // the run ends in this block
  always @(posedge clk) begin
    if (test_active && cycle - test_start_cycle > test_budget) begin
      test_active = 1'b0;
      failed_count++;
      failed_names.push_back($sformatf("%s (over its budget of %0d cycles)", test_name,
                                       test_budget));
      print_summary();
      $fatal(1, "%s: over its budget of %0d cycles", test_name, test_budget);
    end
  end
  /* verilator lint_on BLKSEQ */

  `include "chr_tb_tasks.svh"
`ifdef CHR_GATE_LEVEL
  `include "chr_gate_test_list.svh"
`else
  `include "chr_test_list.svh"
  `include "chr_tb_setup.svh"  // after the tests, whose types it uses
`endif

  // Reads +test=NAME[,NAME...], where a name ending in * matches by prefix and "all" runs
  // every test. An item that names no test stops the run, so a misspelled name never passes.
  task automatic select_tests(output string selected[$]);
    string request;
    string names[$];
    string item;
    int start;
    int unsigned matched;
    all_test_names(names);
    selected.delete();
    if (!$value$plusargs("test=%s", request)) request = "all";
    start = 0;
    for (int i = 0; i <= request.len(); i++) begin
      if (i == request.len() || request[i] == ",") begin
        item = request.substr(start, i - 1);
        start = i + 1;
        matched = 0;
        if (item == "all") begin
          foreach (names[n]) selected.push_back(names[n]);
          matched = names.size();
        end else if (item.len() > 0 && item[item.len()-1] == "*") begin
          foreach (names[n]) begin
            if (names[n].len() >= item.len() - 1 &&
                names[n].substr(0, item.len() - 2) == item.substr(0, item.len() - 2)) begin
              selected.push_back(names[n]);
              matched++;
            end
          end
        end else if (item.len() > 0) begin
          foreach (names[n]) if (names[n] == item) matched++;
          selected.push_back(item);
        end
        if (item.len() > 0 && matched == 0) $fatal(1, "+test: no test matches %s", item);
      end
    end
    if (selected.size() == 0) $fatal(1, "+test=%s selects no test", request);
  endtask

  // A test's seed depends on the run's seed and its name only, so that a test that failed in
  // a list repeats alone.
  function automatic int unsigned test_seed_of(input string name);
    logic [31:0] hash;
    hash = 32'h811C_9DC5 ^ base_seed;
    for (int i = 0; i < name.len(); i++) hash = (hash ^ 32'(name[i])) * 32'h0100_0193;
    return hash;
  endfunction

  initial begin : main
    string selected[$];
    bit found;
    bit passed;
    int unsigned errors_before;

    $timeformat(-9, 1, " ns", 12);
    rst_n = 1'b0;
    poke_inputs = 1'b0;
    check_ports_in_reset = 1'b0;
    cycle = 0;
    test_active = 1'b0;
    test_budget = DefaultBudget;
    reset_port_errors = 0;
    passed_count = 0;
    failed_count = 0;
    base_seed = run_seed();
    select_tests(selected);
    $display("seed %0d, %0d tests, %s build", base_seed, selected.size(),
             (NumLanes == 1) ? "small" : "large");

    foreach (selected[i]) begin
      test_name = selected[i];
      test_seed = test_seed_of(test_name);
      test_failures = 0;
      errors_before = model_errors();
      prepare_test();
      $display("[%0t] test %s, seed %0d", $time, test_name, test_seed);
      test_start_cycle = cycle;
      test_budget = DefaultBudget;
      test_active = 1'b1;
      run_test(test_name, found, passed);
      test_active = 1'b0;
      drain_check();
      if (!found) begin
        $error("no test named %s", test_name);
        passed = 1'b0;
      end
      if (model_errors() != errors_before) begin
        $display("[%0t] %s: %0d model or protocol errors", $time, test_name,
                 model_errors() - errors_before);
        passed = 1'b0;
      end
      if (test_failures != 0) passed = 1'b0;
      if (passed) begin
        passed_count++;
        $display("[%0t] PASS %s (%0d cycles)", $time, test_name, cycle - test_start_cycle);
      end else begin
        failed_count++;
        failed_names.push_back(test_name);
        $display("[%0t] FAIL %s (%0d cycles)", $time, test_name, cycle - test_start_cycle);
      end
    end

    print_summary();
    if (failed_count != 0) $fatal(1, "%0d tests failed", failed_count);
    $finish;
  end

endmodule
