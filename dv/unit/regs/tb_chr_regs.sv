// Unit test of chr_regs against the register map of include/chr_regs.h.
module tb_chr_regs;
  import chr_pkg::*;

  `include "chr_regs_hdr.svh"

  localparam int AddrBits = RegAddrWidth;
  localparam int NoIndex = -1;

  // DUT SIGNALS
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  logic awvalid = 1'b0;
  logic awready;
  logic [AddrBits-1:0] awaddr = '0;
  logic [2:0] awprot = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [AddrBits-1:0] araddr = '0;
  logic [2:0] arprot = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;

  ctx_cfg_t [NumContexts-1:0] cfg;
  global_cfg_t gcfg;
  logic [NumContexts-1:0] ctx_reset;
  logic [NumContexts-1:0] ctx_reset_done = '0;
  logic [NumContexts-1:0][15:0] ring_tail = '0;
  logic [NumContexts-1:0] pass_done = '0;
  fault_evt_t [NumContexts-1:0] fault_rec = '0;
  logic [NumContexts-1:0] tile_cnt = '0;
  logic [NumLanes-1:0] quad_cnt_valid = '0;
  ctx_t [NumLanes-1:0] quad_cnt_ctx = '0;
  logic [NumTexUnits-1:0] texel_cnt_valid = '0;
  ctx_t [NumTexUnits-1:0] texel_cnt_ctx = '0;
  logic [NumTexUnits-1:0][TexelCntWidth-1:0] texel_cnt = '0;
  logic [NumContexts-1:0] irq;

  always #5 clk_i = !clk_i;

  chr_regs u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awvalid_i (awvalid),
      .s_axil_awready_o (awready),
      .s_axil_awaddr_i  (awaddr),
      .s_axil_awprot_i  (awprot),
      .s_axil_wvalid_i  (wvalid),
      .s_axil_wready_o  (wready),
      .s_axil_wdata_i   (wdata),
      .s_axil_wstrb_i   (wstrb),
      .s_axil_bvalid_o  (bvalid),
      .s_axil_bready_i  (bready),
      .s_axil_bresp_o   (bresp),
      .s_axil_arvalid_i (arvalid),
      .s_axil_arready_o (arready),
      .s_axil_araddr_i  (araddr),
      .s_axil_arprot_i  (arprot),
      .s_axil_rvalid_o  (rvalid),
      .s_axil_rready_i  (rready),
      .s_axil_rdata_o   (rdata),
      .s_axil_rresp_o   (rresp),
      .cfg_o            (cfg),
      .gcfg_o           (gcfg),
      .ctx_reset_o      (ctx_reset),
      .ctx_reset_done_i (ctx_reset_done),
      .ring_tail_i      (ring_tail),
      .pass_done_i      (pass_done),
      .fault_rec_i      (fault_rec),
      .tile_cnt_i       (tile_cnt),
      .quad_cnt_valid_i (quad_cnt_valid),
      .quad_cnt_ctx_i   (quad_cnt_ctx),
      .texel_cnt_valid_i(texel_cnt_valid),
      .texel_cnt_ctx_i  (texel_cnt_ctx),
      .texel_cnt_i      (texel_cnt),
      .irq_o            (irq)
  );

  // BOOKKEEPING
  int errors = 0;
  int checks = 0;
  bit abort = 1'b0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  function automatic bit chance(input int percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // REGISTER MODEL
  // Register values by byte address, built from the header's reset values.
  logic [31:0] model[int];
  bit [NumContexts-1:0] model_in_reset;

  function automatic int unsigned expected_build();
    int unsigned value;
    value = (NumLanes << HdrBuildLanesShift) | (NumTexUnits << HdrBuildTexUnitsShift) |
        (NumContexts << HdrBuildContextsShift) | (MaxAniso << HdrBuildMaxAnisoShift) |
        (AxiBeatBytes << HdrBuildBeatBytesShift);
    return value;
  endfunction

  // Table index of a byte address, or NoIndex
  function automatic int find_index(input int unsigned addr, output int ctx);
    int unsigned page;
    int unsigned offset;
    ctx = 0;
    if (addr[1:0] != 2'b00) begin
      return NoIndex;
    end
    page   = addr / HdrCtxPageBytes;
    offset = addr % HdrCtxPageBytes;
    for (int i = 0; i < HdrNumRegs; i++) begin
      if (HdrInContext[i] != 0 && page < NumContexts && offset == HdrOffset[i]) begin
        ctx = int'(page);
        return i;
      end
      if (HdrInContext[i] == 0 && addr == HdrOffset[i]) begin
        return i;
      end
    end
    return NoIndex;
  endfunction

  function automatic int index_of(input string name);
    for (int i = 0; i < HdrNumRegs; i++) begin
      if (hdr_name(i) == name) begin
        return i;
      end
    end
    $fatal(1, "no register %s in the header", name);
    return NoIndex;
  endfunction

  // Byte offset of a register by name, inside its page
  function automatic int unsigned offset_of(input string name);
    return HdrOffset[index_of(name)];
  endfunction

  function automatic int unsigned reg_addr(input int index, input int ctx);
    return (HdrInContext[index] != 0) ? ctx * HdrCtxPageBytes + HdrOffset[index] : HdrOffset[index];
  endfunction

  function automatic void model_reset();
    model.delete();
    model_in_reset = '0;
    for (int i = 0; i < HdrNumRegs; i++) begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        model[reg_addr(i, ctx)] = HdrReset[i];
      end
    end
    model[HdrBuild] = expected_build();
  endfunction

  function automatic int unsigned field_of(input int ctx, input int unsigned offset,
                                           input int unsigned mask);
    return model[ctx*HdrCtxPageBytes+offset] & mask;
  endfunction

  // Outcome of a write by the access rules, applied to the model when allowed
  function automatic logic [1:0] model_write(input int unsigned addr, input logic [31:0] data,
                                             input logic [3:0] strb);
    int index;
    int ctx;
    int unsigned offset;
    bit range_error;
    index = find_index(addr, ctx);
    if (index == NoIndex || strb != 4'hF || HdrAccess[index] == HdrAccessRo) begin
      return 2'(HdrRespSlvErr);
    end
    if (HdrInContext[index] != 0 && model_in_reset[ctx]) begin
      return 2'(HdrRespSlvErr);
    end
    offset = HdrOffset[index];
    range_error = 1'b0;
    if (HdrInContext[index] != 0) begin
      if (offset == HdrRingSize) begin
        range_error = (data & HdrRingSizeMask) > HdrRingSizeMax;
      end else if (offset == HdrRingHead) begin
        range_error = (data & HdrRingHeadMask) >=
            (64'd1 << field_of(ctx, HdrRingSize, HdrRingSizeMask));
      end else if (offset == HdrWeight) begin
        range_error = (data & HdrWeightMask) < HdrWeightMin;
      end else if (offset == HdrTexWays) begin
        range_error = (data & HdrTexWaysMask) < HdrTexWaysMin;
      end else if (offset == HdrMissShare) begin
        range_error = (data & HdrMissShareMask) < HdrMissShareMin ||
            (data & HdrMissShareMask) > HdrMissShareMax;
      end else if (offset == HdrQuadQuota) begin
        range_error = (data & HdrQuadQuotaMask) < HdrQuadQuotaMin ||
            (data & HdrQuadQuotaMask) > HdrQuadQuotaMax;
      end
    end
    if (range_error) begin
      return 2'(HdrRespSlvErr);
    end
    if (HdrAccess[index] == HdrAccessW1c) begin
      model[addr] = model[addr] & ~(data & HdrBits[index]);
    end else if (HdrInContext[index] != 0 && offset == HdrCtrl) begin
      // RESET only starts on a 1 and reads 1 until the reset completes
      model[addr] = (data & (HdrCtrlEnable | HdrCtrlPriority)) |
          (model[addr] & HdrCtrlReset) | (data & HdrCtrlReset);
      if ((data & HdrCtrlReset) != 0) begin
        model_in_reset[ctx] = 1'b1;
      end
    end else begin
      model[addr] = data & HdrBits[index];
    end
    return 2'(HdrRespOkay);
  endfunction

  function automatic void model_read(input int unsigned addr, output logic [31:0] data,
                                     output logic [1:0] resp);
    int index;
    int ctx;
    index = find_index(addr, ctx);
    data  = '0;
    resp  = 2'(HdrRespOkay);
    if (index == NoIndex) begin
      resp = 2'(HdrRespSlvErr);
    end else if (HdrInContext[index] != 0 && HdrOffset[index] == HdrRingTail) begin
      data = 32'(ring_tail[ctx]);
    end else if (HdrInContext[index] == 0 && HdrOffset[index] == HdrIrqSummary) begin
      for (int c = 0; c < NumContexts; c++) begin
        data[c] = (field_of(c, HdrIrqStatus, '1) & field_of(c, HdrIrqEnable, '1)) != 0;
      end
    end else begin
      data = model[addr];
    end
  endfunction

  // Context reset completion clears the registers the reset rules name
  function automatic void model_reset_done(input int ctx);
    int unsigned page;
    page = ctx * HdrCtxPageBytes;
    model[page+HdrRingHead] = '0;
    model[page+HdrCtrl] = model[page+HdrCtrl] & ~(HdrCtrlEnable | HdrCtrlReset);
    model[page+HdrIrqStatus] = '0;
    model[page+HdrFaultCause] = '0;
    model[page+HdrFaultAddr] = '0;
    model[page+HdrTileCount] = '0;
    model[page+HdrQuadCount] = '0;
    model[page+HdrTexelCount] = '0;
    model_in_reset[ctx] = 1'b0;
  endfunction

  // AXI4-LITE MASTER
  task automatic axil_write(input int unsigned addr, input logic [31:0] data,
                            input logic [3:0] strb, input int max_delay, output logic [1:0] resp,
                            output bit aborted);
    int aw_delay;
    int w_delay;
    aw_delay = $urandom_range(max_delay, 0);
    w_delay = $urandom_range(max_delay, 0);
    resp = 2'bxx;
    fork
      begin
        repeat (aw_delay) @(posedge clk_i);
        awaddr  <= AddrBits'(addr);
        awprot  <= 3'($urandom);
        awvalid <= 1'b1;
        do @(posedge clk_i); while (!awready && !abort);
        awvalid <= 1'b0;
        awaddr  <= AddrBits'($urandom);
      end
      begin
        repeat (w_delay) @(posedge clk_i);
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1'b1;
        do @(posedge clk_i); while (!wready && !abort);
        wvalid <= 1'b0;
        wdata  <= $urandom;
      end
    join
    while (!abort) begin
      bready <= chance(60);
      @(posedge clk_i);
      if (bvalid && bready) begin
        resp = bresp;
        break;
      end
    end
    bready <= 1'b0;
    aborted = abort;
  endtask

  task automatic axil_read(input int unsigned addr, input int max_delay, output logic [31:0] data,
                           output logic [1:0] resp, output bit aborted);
    repeat ($urandom_range(max_delay, 0)) @(posedge clk_i);
    araddr  <= AddrBits'(addr);
    arprot  <= 3'($urandom);
    arvalid <= 1'b1;
    do @(posedge clk_i); while (!arready && !abort);
    arvalid <= 1'b0;
    araddr  <= AddrBits'($urandom);
    data = 'x;
    resp = 2'bxx;
    while (!abort) begin
      rready <= chance(60);
      @(posedge clk_i);
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        break;
      end
    end
    rready <= 1'b0;
    aborted = abort;
  endtask

  // Write and compare the response with the model's
  task automatic write_check(input int unsigned addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    logic [1:0] expected;
    bit aborted;
    axil_write(addr, data, strb, 3, resp, aborted);
    expected = model_write(addr, data, strb);
    check(resp === expected, $sformatf(
          "write %03h = %08h strb %h: resp %0d, expected %0d", addr, data, strb, resp, expected));
    // The memory port registers the regulator fields once, so they must be on
    // cfg_o by the response to meet the 4-clock effect point.
    if ((addr >> 8) < NumContexts) begin
      int unsigned page;
      page = (addr >> 8) * HdrCtxPageBytes;
      check(32'(cfg[addr>>8].reg_rate) == model[page+offset_of("REG_RATE")], $sformatf(
            "ctx %0d rate at the response of write %03h", addr >> 8, addr));
      check(32'(cfg[addr>>8].reg_burst) == model[page+offset_of("REG_BURST")], $sformatf(
            "ctx %0d bucket at the response of write %03h", addr >> 8, addr));
    end
  endtask

  task automatic read_check(input int unsigned addr);
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] expected;
    logic [1:0] expected_resp;
    bit aborted;
    axil_read(addr, 3, data, resp, aborted);
    model_read(addr, expected, expected_resp);
    check(resp === expected_resp && data === expected, $sformatf(
          "read %03h: %08h resp %0d, expected %08h resp %0d",
          addr,
          data,
          resp,
          expected,
          expected_resp
          ));
  endtask

  task automatic read_all();
    for (int i = 0; i < HdrNumRegs; i++) begin
      for (int ctx = 0; ctx < ((HdrInContext[i] != 0) ? NumContexts : 1); ctx++) begin
        read_check(reg_addr(i, ctx));
      end
    end
  endtask

  // OUTPUT CHECKS
  task automatic check_outputs();
    for (int c = 0; c < NumContexts; c++) begin
      int unsigned page;
      logic irq_expected;
      page = c * HdrCtxPageBytes;
      check(cfg[c].ring_base == model[page+offset_of("RING_BASE")], $sformatf("ctx %0d ring_base", c
            ));
      check(32'(cfg[c].ring_log2size) == model[page+HdrRingSize], $sformatf(
            "ctx %0d ring_log2size", c));
      check(32'(cfg[c].ring_head) == model[page+HdrRingHead], $sformatf("ctx %0d ring_head", c));
      check(cfg[c].enable == ((model[page+HdrCtrl] & HdrCtrlEnable) != 0), $sformatf(
            "ctx %0d enable", c));
      check(cfg[c].priority_ctx == ((model[page+HdrCtrl] & HdrCtrlPriority) != 0), $sformatf(
            "ctx %0d priority", c));
      check(ctx_reset[c] == model_in_reset[c], $sformatf("ctx %0d reset", c));
      check(32'(cfg[c].weight) == model[page+HdrWeight], $sformatf("ctx %0d weight", c));
      check(32'(cfg[c].prio_burst) == model[page+offset_of("PRIO_BURST")], $sformatf(
            "ctx %0d burst", c));
      for (int w = 0; w < 4; w++) begin
        check(cfg[c].win[w].base == model[page+offset_of($sformatf("WIN_BASE%0d", w))], $sformatf(
              "ctx %0d window %0d base", c, w));
        check(cfg[c].win[w].limit == model[page+offset_of($sformatf("WIN_LIMIT%0d", w))], $sformatf(
              "ctx %0d window %0d limit", c, w));
        check(32'({cfg[c].win[w].wr, cfg[c].win[w].rd}) == model[page+offset_of(
              $sformatf("WIN_PERM%0d", w))], $sformatf("ctx %0d window %0d permission", c, w));
      end
      check(32'(cfg[c].reg_rate) == model[page+offset_of("REG_RATE")], $sformatf("ctx %0d rate", c
            ));
      check(32'(cfg[c].reg_burst) == model[page+offset_of("REG_BURST")], $sformatf(
            "ctx %0d bucket", c));
      check(32'(cfg[c].way_mask) == model[page+offset_of("TEX_WAYS")], $sformatf("ctx %0d ways", c
            ));
      check(32'(cfg[c].miss_share) == model[page+HdrMissShare], $sformatf("ctx %0d share", c));
      check(32'(cfg[c].quad_quota) == model[page+HdrQuadQuota], $sformatf("ctx %0d quota", c));
      check(cfg[c].save_base == model[page+offset_of("SAVE_BASE")], $sformatf("ctx %0d save", c));
      check(cfg[c].save_size == model[page+offset_of("SAVE_SIZE")], $sformatf("ctx %0d save size", c));
      irq_expected = (model[page+HdrIrqStatus] & model[page+HdrIrqEnable]) != 0;
      check(irq[c] == irq_expected, $sformatf("ctx %0d irq %b", c, irq[c]));
    end
    check(32'(gcfg.hiz_disable) == model[HdrGctrl], "hiz_disable");
  endtask

  // Valid and ready outputs stay low throughout a reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      check(!awready && !wready && !bvalid && !arready && !rvalid,
            "handshake output high in reset");
    end
  end

  // EVENT PULSES
  task automatic pulse_events(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk_i);
      for (int c = 0; c < NumContexts; c++) begin
        int unsigned page;
        page = c * HdrCtxPageBytes;
        if (tile_cnt[c]) begin
          model[page+HdrTileCount] = model[page+HdrTileCount] + 1;
        end
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (quad_cnt_valid[lane]) begin
          model[quad_cnt_ctx[lane]*HdrCtxPageBytes+HdrQuadCount] =
              model[quad_cnt_ctx[lane]*HdrCtxPageBytes+HdrQuadCount] + 1;
        end
      end
      for (int unit = 0; unit < NumTexUnits; unit++) begin
        if (texel_cnt_valid[unit]) begin
          model[texel_cnt_ctx[unit]*HdrCtxPageBytes+HdrTexelCount] =
              model[texel_cnt_ctx[unit]*HdrCtxPageBytes+HdrTexelCount] + texel_cnt[unit];
        end
      end
      if (n == cycles - 1) begin
        tile_cnt <= '0;
        quad_cnt_valid <= '0;
        texel_cnt_valid <= '0;
      end else begin
        for (int c = 0; c < NumContexts; c++) begin
          tile_cnt[c] <= chance(40);
        end
        for (int lane = 0; lane < NumLanes; lane++) begin
          quad_cnt_valid[lane] <= chance(70);
          quad_cnt_ctx[lane]   <= ctx_t'($urandom_range(NumContexts - 1, 0));
        end
        for (int unit = 0; unit < NumTexUnits; unit++) begin
          texel_cnt_valid[unit] <= chance(70);
          texel_cnt_ctx[unit] <= chance(
              30
          ) ? ctx_t'(0) : ctx_t'($urandom_range(
              NumContexts - 1, 0
          ));
          texel_cnt[unit] <= chance(20) ? '1 : TexelCntWidth'($urandom);
        end
      end
    end
  endtask

  task automatic pulse_pass_done(input int ctx);
    pass_done[ctx] <= 1'b1;
    @(posedge clk_i);
    pass_done[ctx] <= 1'b0;
    model[ctx*HdrCtxPageBytes+HdrIrqStatus] |= HdrIrqDone;
    @(posedge clk_i);
  endtask

  task automatic pulse_fault(input int ctx, input fault_cause_e cause, input addr_t addr);
    int unsigned page;
    page = ctx * HdrCtxPageBytes;
    fault_rec[ctx] <= '{valid: 1'b1, ctx: ctx_t'(ctx), cause: cause, addr: addr};
    @(posedge clk_i);
    fault_rec[ctx] <= '0;
    model[page+HdrIrqStatus] |= HdrIrqFault;
    if (model[page+HdrFaultCause] == HdrFaultNone) begin
      model[page+HdrFaultCause] = 32'(cause);
      model[page+HdrFaultAddr]  = addr;
    end
    @(posedge clk_i);
  endtask

  task automatic finish_context_reset(input int ctx);
    ctx_reset_done[ctx] <= 1'b1;
    @(posedge clk_i);
    ctx_reset_done[ctx] <= 1'b0;
    model_reset_done(ctx);
    @(posedge clk_i);
  endtask

  // OPERATION QUEUE
  // Directed tests queue their steps and one executor runs them, so every bus
  // task has a single call site.
  typedef enum {
    OP_WRITE,
    OP_READ,
    OP_READ_ALL,
    OP_OUTPUTS,
    OP_EVENTS,
    OP_PASS_DONE,
    OP_PASS_HOLD,
    OP_FAULT,
    OP_RESET_DONE,
    OP_MODEL_SET,
    OP_TRAFFIC,
    OP_IDLE
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    int unsigned addr;
    logic [31:0] data;
    logic [3:0] strb;
    int ctx;
  } op_t;

  op_t ops[$];

  function automatic void op(input op_kind_e kind, input int unsigned addr = 0,
                             input logic [31:0] data = '0, input logic [3:0] strb = 4'hF,
                             input int ctx = 0);
    ops.push_back('{kind: kind, addr: addr, data: data, strb: strb, ctx: ctx});
  endfunction

  function automatic void wr(input int unsigned addr, input logic [31:0] data,
                             input logic [3:0] strb = 4'hF);
    op(OP_WRITE, addr, data, strb);
  endfunction

  function automatic void rd(input int unsigned addr);
    op(OP_READ, addr);
  endfunction

  task automatic run_ops();
    while (ops.size() != 0) begin
      op_t step;
      step = ops.pop_front();
      case (step.kind)
        OP_WRITE: write_check(step.addr, step.data, step.strb);
        OP_READ: read_check(step.addr);
        OP_READ_ALL: read_all();
        OP_OUTPUTS: check_outputs();
        OP_EVENTS: pulse_events(int'(step.data));
        OP_PASS_DONE: pulse_pass_done(step.ctx);
        OP_PASS_HOLD: pass_done[step.ctx] <= step.data[0];
        OP_FAULT: pulse_fault(step.ctx, fault_cause_e'(step.data[3:0]), step.addr);
        OP_RESET_DONE: finish_context_reset(step.ctx);
        OP_MODEL_SET: model[step.addr] |= step.data;
        OP_TRAFFIC: traffic(int'(step.data), step.strb[0]);
        default: repeat (int'(step.data)) @(posedge clk_i);
      endcase
    end
  endtask

  // DIRECTED TESTS
  function automatic void test_reset_values();
    op(OP_READ_ALL);
  endfunction

  function automatic void test_writable_bits();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      for (int i = 0; i < HdrNumRegs; i++) begin
        int unsigned addr;
        if (HdrAccess[i] != HdrAccessRw || (HdrInContext[i] == 0 && ctx != 0)) begin
          continue;
        end
        addr = reg_addr(i, ctx);
        if (HdrInContext[i] != 0 && HdrOffset[i] == HdrCtrl) begin
          // Never set RESET here
          wr(addr, ~HdrCtrlReset);
          rd(addr);
          wr(addr, '0);
          rd(addr);
          continue;
        end
        wr(addr, '1);
        rd(addr);
        wr(addr, HdrBits[i]);
        rd(addr);
        wr(addr, '0);
        rd(addr);
        repeat (4) begin
          wr(addr, $urandom & (chance(50) ? HdrBits[i] : '1));
          rd(addr);
        end
      end
    end

    // Range edges
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      int unsigned page;
      page = ctx * HdrCtxPageBytes;
      wr(page + HdrRingSize, HdrRingSizeMax);
      wr(page + HdrRingSize, HdrRingSizeMax + 1);
      wr(page + HdrRingHead, 16'hFFFF);
      wr(page + HdrRingSize, 3);
      wr(page + HdrRingHead, 7);
      wr(page + HdrRingHead, 8);
      wr(page + HdrMissShare, HdrMissShareMax);
      wr(page + HdrMissShare, HdrMissShareMax + 1);
      wr(page + HdrMissShare, HdrMissShareMin);
      wr(page + HdrQuadQuota, HdrQuadQuotaMax);
      wr(page + HdrQuadQuota, HdrQuadQuotaMax + 1);
      wr(page + HdrQuadQuota, HdrQuadQuotaMin);
      wr(page + HdrWeight, HdrWeightMin);
      wr(page + HdrWeight, 0);
      wr(page + HdrWeight, 32'hFFFF_FFF0);
      wr(page + HdrTexWays, 0);
      wr(page + HdrTexWays, HdrTexWaysMin);
      wr(page + HdrTexWays, 32'hFFFF_FF00);
      wr(page + HdrTexWays, 32'h80);
      op(OP_READ_ALL);
    end
    op(OP_OUTPUTS);
  endfunction

  function automatic void test_read_only();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      for (int i = 0; i < HdrNumRegs; i++) begin
        if (HdrAccess[i] != HdrAccessRo || (HdrInContext[i] == 0 && ctx != 0)) begin
          continue;
        end
        wr(reg_addr(i, ctx), $urandom);
        wr(reg_addr(i, ctx), '0);
        rd(reg_addr(i, ctx));
      end
    end
  endfunction

  function automatic void test_bad_access();
    int unsigned holes[] = '{
        32'h1C,
        32'h2C,
        32'h3C,
        32'h4C,
        32'h5C,
        32'h78,
        32'h7C,
        32'h9C,
        32'hA0,
        32'hFC
    };
    // Unaligned addresses of real registers
    for (int i = 0; i < HdrNumRegs; i++) begin
      for (int low = 1; low < 4; low++) begin
        wr(reg_addr(i, 0) + low, $urandom);
        rd(reg_addr(i, 0) + low);
      end
    end
    // Holes, missing context pages and the rest of the global page
    foreach (holes[h]) begin
      wr(holes[h], $urandom);
      rd(holes[h]);
    end
    for (int page = NumContexts; page < 15; page++) begin
      wr(page * HdrCtxPageBytes + HdrWeight, 5);
      rd(page * HdrCtxPageBytes + HdrWeight);
      rd(page * HdrCtxPageBytes);
    end
    wr(HdrGlobalPage + 32'h10, 1);
    rd(HdrGlobalPage + 32'h10);
    rd(HdrGlobalPage + 32'hFC);
    // Partial strobes
    for (int strb = 0; strb < 15; strb++) begin
      wr(HdrWeight, 32'h3, 4'(strb));
      wr(HdrGctrl, 32'h1, 4'(strb));
    end
    op(OP_READ_ALL);
  endfunction

  function automatic void test_counters();
    op(OP_EVENTS, 0, 500);
    op(OP_IDLE, 0, 1);
    op(OP_READ_ALL);
  endfunction

  function automatic void test_interrupts();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      int unsigned page;
      page = ctx * HdrCtxPageBytes;
      wr(page + HdrIrqEnable, HdrIrqDone);
      op(OP_OUTPUTS);
      op(OP_PASS_DONE, 0, 0, 4'hF, ctx);
      op(OP_OUTPUTS);
      rd(page + HdrIrqStatus);
      rd(HdrIrqSummary);
      op(OP_FAULT, $urandom, 32'(FAULT_WIN_READ), 4'hF, ctx);
      op(OP_OUTPUTS);
      op(OP_FAULT, $urandom, 32'(FAULT_BAD_DESC), 4'hF, ctx);
      rd(page + HdrFaultCause);
      rd(page + HdrFaultAddr);
      wr(page + HdrIrqEnable, HdrIrqFault);
      op(OP_OUTPUTS);
      wr(page + HdrIrqStatus, HdrIrqDone);
      rd(page + HdrIrqStatus);
      op(OP_OUTPUTS);
      wr(page + HdrIrqStatus, '1);
      rd(page + HdrIrqStatus);
      rd(HdrIrqSummary);
      op(OP_OUTPUTS);

      // An event in the clock of a clear wins, so a held event always survives
      op(OP_PASS_HOLD, 0, 1, 4'hF, ctx);
      wr(page + HdrIrqStatus, HdrIrqDone);
      op(OP_MODEL_SET, page + HdrIrqStatus, HdrIrqDone);
      op(OP_PASS_HOLD, 0, 0, 4'hF, ctx);
      op(OP_IDLE, 0, 1);
      rd(page + HdrIrqStatus);
      wr(page + HdrIrqEnable, HdrIrqDone | HdrIrqFault);
      op(OP_OUTPUTS);
      rd(HdrIrqSummary);
    end
  endfunction

  function automatic void test_context_reset();
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      int unsigned page;
      int other;
      page  = ctx * HdrCtxPageBytes;
      other = (ctx + 1) % NumContexts;
      wr(page + HdrRingSize, 4);
      wr(page + HdrRingHead, 9);
      wr(page + offset_of("RING_BASE"), 32'h1234_5678);
      wr(page + HdrWeight, 7);
      wr(page + HdrIrqEnable, HdrIrqDone | HdrIrqFault);
      wr(page + HdrCtrl, HdrCtrlEnable | HdrCtrlPriority);
      op(OP_PASS_DONE, 0, 0, 4'hF, ctx);
      op(OP_FAULT, 32'hDEAD_BEE0, 32'(FAULT_AXI_WRITE), 4'hF, ctx);
      op(OP_EVENTS, 0, 50);
      op(OP_OUTPUTS);
      op(OP_READ_ALL);

      // Start the reset: the context refuses every write until it completes
      wr(page + HdrCtrl, HdrCtrlReset | HdrCtrlEnable | HdrCtrlPriority);
      op(OP_OUTPUTS);
      rd(page + HdrCtrl);
      wr(page + HdrCtrl, '0);
      wr(page + HdrWeight, 3);
      wr(page + HdrIrqStatus, '1);
      wr(page + HdrRingHead, 1);
      wr(page + offset_of("WIN_BASE0"), 32'h100);
      if (other != ctx) begin
        wr(other * HdrCtxPageBytes + HdrWeight, 2);
      end
      wr(HdrGctrl, 1);
      op(OP_READ_ALL);
      op(OP_IDLE, 0, 20);
      op(OP_OUTPUTS);

      // Completion clears the listed registers and keeps the rest
      op(OP_RESET_DONE, 0, 0, 4'hF, ctx);
      op(OP_OUTPUTS);
      op(OP_READ_ALL);
      wr(page + HdrWeight, 3);
      wr(page + HdrCtrl, HdrCtrlEnable);
      rd(page + HdrCtrl);
      op(OP_OUTPUTS);
    end
  endfunction

  // RANDOM TRAFFIC
  int unsigned write_busy_addr = '1;
  int unsigned read_busy_addr = '1;

  function automatic int unsigned random_addr();
    int index;
    index = $urandom_range(HdrNumRegs - 1, 0);
    if (chance(8)) begin
      return $urandom_range((1 << AddrBits) - 1, 0);
    end
    return reg_addr(index, $urandom_range(NumContexts - 1, 0)) + (chance(3) ? 2 : 0);
  endfunction

  task automatic write_traffic(input int count);
    for (int n = 0; n < count && !abort; n++) begin
      int unsigned addr;
      logic [31:0] data;
      logic [3:0] strb;
      logic [1:0] resp;
      logic [1:0] expected;
      int index;
      int ctx;
      bit aborted;
      do addr = random_addr(); while (addr[11:2] == read_busy_addr[11:2]);
      write_busy_addr = addr;
      index = find_index(addr, ctx);
      data = chance(50) ? $urandom : ($urandom & 32'h1FF);
      if (index != NoIndex && HdrInContext[index] != 0 && HdrOffset[index] == HdrCtrl) begin
        data = data & ~HdrCtrlReset;
      end
      strb = chance(92) ? 4'hF : 4'($urandom);
      axil_write(addr, data, strb, 4, resp, aborted);
      if (!aborted) begin
        expected = model_write(addr, data, strb);
        check(resp === expected, $sformatf(
              "random write %03h: resp %0d, expected %0d", addr, resp, expected));
      end
      write_busy_addr = '1;
      repeat ($urandom_range(2, 0)) @(posedge clk_i);
    end
  endtask

  task automatic read_traffic(input int count);
    for (int n = 0; n < count && !abort; n++) begin
      int unsigned addr;
      logic [31:0] data;
      logic [1:0] resp;
      logic [31:0] expected;
      logic [1:0] expected_resp;
      bit aborted;
      do addr = random_addr(); while (addr[11:2] == write_busy_addr[11:2]);
      read_busy_addr = addr;
      axil_read(addr, 4, data, resp, aborted);
      if (!aborted) begin
        model_read(addr, expected, expected_resp);
        check(resp === expected_resp && data === expected, $sformatf(
              "random read %03h: %08h resp %0d, expected %08h resp %0d",
              addr,
              data,
              resp,
              expected,
              expected_resp
              ));
      end
      read_busy_addr = '1;
      repeat ($urandom_range(2, 0)) @(posedge clk_i);
    end
  endtask

  task automatic reset_in_traffic(input int after);
    repeat (after) @(posedge clk_i);
    #2;
    abort   = 1'b1;
    rst_ni  = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
  endtask

  // An access lands in the first clock after reset ends
  task automatic access_after_reset();
    logic [1:0] wresp;
    logic [1:0] rresp_seen;
    logic [31:0] rdata_seen;
    logic [31:0] expected;
    logic [1:0] expected_resp;
    bit aborted;
    repeat (4) @(posedge clk_i);
    abort = 1'b0;
    model_reset();
    write_busy_addr = '1;
    read_busy_addr  = '1;
    #2;
    rst_ni = 1'b1;
    fork
      axil_write(HdrCtx1RingHead - HdrRingHead + HdrWeight, 9, 4'hF, 0, wresp, aborted);
      axil_read(offset_of("ID"), 0, rdata_seen, rresp_seen, aborted);
    join
    check(wresp === model_write(HdrCtx1RingHead - HdrRingHead + HdrWeight, 9, 4'hF),
          "write in the first clock after reset");
    model_read(offset_of("ID"), expected, expected_resp);
    check(rdata_seen === expected && rresp_seen === expected_resp,
          "read in the first clock after reset");
  endtask

  // Reads and writes run at once with backpressure, and a hardware reset may
  // cut in while they are in flight.
  task automatic traffic(input int count, input bit with_reset);
    for (int c = 0; c < NumContexts; c++) begin
      ring_tail[c] = 16'($urandom);
    end
    fork
      write_traffic(count);
      read_traffic(count);
      if (with_reset) begin
        reset_in_traffic($urandom_range(count * 3, count * 2));
      end
    join
    if (with_reset) begin
      access_after_reset();
    end
    @(posedge clk_i);
  endtask

  function automatic void test_random_traffic();
    op(OP_TRAFFIC, 0, 400, 4'h1);
    op(OP_READ_ALL);
    op(OP_OUTPUTS);
    op(OP_TRAFFIC, 0, 300, 4'h0);
    op(OP_READ_ALL);
    op(OP_OUTPUTS);
  endfunction

  // SEQUENCE
  initial begin
    model_reset();
    #1 rst_ni = 1'b0;
    repeat (3) @(posedge clk_i);
    #2 rst_ni = 1'b1;
    @(posedge clk_i);

    check(HdrBuildLargeValue == expected_build() || HdrBuildSmallValue == expected_build(),
          "header build value");
    test_reset_values();
    test_writable_bits();
    test_read_only();
    test_bad_access();
    test_counters();
    test_interrupts();
    test_context_reset();
    test_random_traffic();
    run_ops();

    $display("tb_chr_regs: %0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) begin
      $fatal(1, "tb_chr_regs: FAIL");
    end
    $display("tb_chr_regs: PASS");
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk_i);
    $fatal(1, "tb_chr_regs: timeout");
  end

endmodule
