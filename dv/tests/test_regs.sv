/* verilator lint_off UNUSEDSIGNAL */  // status outputs of helpers that report their own failures

// RESET VALUES
// Every register reads its reset value, including the ones the block updates itself.
task automatic test_regs_reset_values(output bit passed);
  logic [11:0] addrs[$];
  reg_desc_t desc;
  int ctx;
  logic [31:0] data;
  int resp;
  all_addresses(addrs);
  check(addrs.size() == 33 * NumContexts + 4, $sformatf("register map has %0d registers",
                                                        addrs.size()));
  foreach (addrs[i]) begin
    void'(decode(addrs[i], desc, ctx));
    u_axil.reg_read(32'(addrs[i]), data, resp);
    check(resp == RespOkay, $sformatf("read of %s: %s", reg_name(addrs[i]), resp_name(resp)));
    check(data === desc.reset, $sformatf("%s resets to 0x%08h, expected 0x%08h",
                                         reg_name(addrs[i]), data, desc.reset));
  end
  check(irq === '0, $sformatf("irq_o is %b after reset", irq));
  passed = (test_failures == 0);
endtask

// ACCESS OUTCOMES
// Field ranges that a write must respect, with the value just outside each limit.
task automatic regs_range_checks(input int unsigned ctx);
  // RING_SIZE up to 16 entries' log2
  write_reg(ctx_reg(ctx, RING_SIZE), 32'd16);
  write_reg(ctx_reg(ctx, RING_SIZE), 32'd17);
  write_reg(ctx_reg(ctx, RING_SIZE), 32'd31);
  check_reg(ctx_reg(ctx, RING_SIZE));

  // RING_HEAD below the entry count
  for (int unsigned log2 = 0; log2 <= 16; log2 += (log2 < 4) ? 1 : 6) begin
    write_reg(ctx_reg(ctx, RING_SIZE), log2);
    write_reg(ctx_reg(ctx, RING_HEAD), (32'd1 << log2) - 1);
    check_reg(ctx_reg(ctx, RING_HEAD));
    write_reg(ctx_reg(ctx, RING_HEAD), 32'd1 << log2);
    check_reg(ctx_reg(ctx, RING_HEAD));
    write_reg(ctx_reg(ctx, RING_HEAD), 32'h0);
  end

  // WEIGHT 1 to 15
  write_reg(ctx_reg(ctx, WEIGHT), 32'd15);
  write_reg(ctx_reg(ctx, WEIGHT), 32'd0);
  check_reg(ctx_reg(ctx, WEIGHT));
  write_reg(ctx_reg(ctx, WEIGHT), 32'd1);
  check_reg(ctx_reg(ctx, WEIGHT));

  // TEX_WAYS nonzero, and a refused zero keeps the previous mask
  write_reg(ctx_reg(ctx, TEX_WAYS), 32'h81);
  write_reg(ctx_reg(ctx, TEX_WAYS), 32'h0);
  check_reg(ctx_reg(ctx, TEX_WAYS));
  write_reg(ctx_reg(ctx, TEX_WAYS), 32'hFFFF_FF00);
  check_reg(ctx_reg(ctx, TEX_WAYS));
  write_reg(ctx_reg(ctx, TEX_WAYS), 32'd1);
  check_reg(ctx_reg(ctx, TEX_WAYS));

  // MISS_SHARE 1 to 64
  write_reg(ctx_reg(ctx, MISS_SHARE), 32'd64);
  write_reg(ctx_reg(ctx, MISS_SHARE), 32'd65);
  write_reg(ctx_reg(ctx, MISS_SHARE), 32'd127);
  write_reg(ctx_reg(ctx, MISS_SHARE), 32'd0);
  check_reg(ctx_reg(ctx, MISS_SHARE));
  write_reg(ctx_reg(ctx, MISS_SHARE), 32'd1);
  check_reg(ctx_reg(ctx, MISS_SHARE));

  // QUAD_QUOTA 1 to 256
  write_reg(ctx_reg(ctx, QUAD_QUOTA), 32'd256);
  write_reg(ctx_reg(ctx, QUAD_QUOTA), 32'd257);
  write_reg(ctx_reg(ctx, QUAD_QUOTA), 32'd511);
  write_reg(ctx_reg(ctx, QUAD_QUOTA), 32'd0);
  check_reg(ctx_reg(ctx, QUAD_QUOTA));
  write_reg(ctx_reg(ctx, QUAD_QUOTA), 32'd1);
  check_reg(ctx_reg(ctx, QUAD_QUOTA));

  // The range applies to the field, so bits above it do not matter.
  write_reg(ctx_reg(ctx, QUAD_QUOTA), 32'hFFFF_FE00 | 32'd200);
  check_reg(ctx_reg(ctx, QUAD_QUOTA));
  write_reg(ctx_reg(ctx, WEIGHT), 32'hFFFF_FFF0);
  check_reg(ctx_reg(ctx, WEIGHT));
endtask

task automatic test_regs_access(output bit passed);
  logic [11:0] addrs[$];
  logic [31:0] patterns[$];
  logic [31:0] data;
  reg_desc_t desc;
  int ctx;
  int resp;

  set_budget(400_000);
  all_addresses(addrs);
  patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_0001,
               32'h8000_0000, 32'h0000_0040};
  patterns.push_back(rng_next(tb_rng));

  // Read-write fields, reserved bits and out-of-range values, checked against the model
  foreach (addrs[i]) begin
    void'(decode(addrs[i], desc, ctx));
    if (desc.access == ACC_RO) continue;
    if (ctx >= 0 && desc.offset == CTRL) continue;
    foreach (patterns[p]) begin
      write_reg(addrs[i], patterns[p]);
      check_reg(addrs[i]);
    end
  end
  for (int c = 0; c < NumContexts; c++) regs_range_checks(c);

  // Read-only registers refuse writes
  foreach (addrs[i]) begin
    void'(decode(addrs[i], desc, ctx));
    if (desc.access != ACC_RO) continue;
    write_reg(addrs[i], 32'hFFFF_FFFF);
    check_reg(addrs[i]);
  end

  // Partial strobes are refused and change nothing
  for (int c = 0; c < NumContexts; c++) begin
    foreach (patterns[p]) begin
      logic [3:0] strb;
      strb = 4'(tb_random(0, 14));
      write_reg_expect(ctx_reg(c, PRIO_BURST), patterns[p], strb, RespSlvErr);
      check_reg(ctx_reg(c, PRIO_BURST));
      write_reg_expect(ctx_reg(c, WIN_BASE0), patterns[p], strb, RespSlvErr);
      check_reg(ctx_reg(c, WIN_BASE0));
    end
  end
  write_reg_expect(GCTRL, 32'h1, 4'h1, RespSlvErr);
  check_reg(GCTRL);

  // Misaligned addresses
  foreach (addrs[i]) begin
    if (tb_random(0, 3) != 0) continue;
    for (int offset = 1; offset < 4; offset++) begin
      u_axil.reg_read(32'(addrs[i]) + offset, data, resp);
      check(resp == RespSlvErr && data == '0,
            $sformatf("read of 0x%03h: %s, 0x%08h", addrs[i] + 12'(offset), resp_name(resp),
                      data));
      write_reg_expect(addrs[i] + 12'(offset), 32'hFFFF_FFFF, 4'hF, RespSlvErr);
    end
    check_reg(addrs[i]);
  end

  // Addresses that name no register: holes, absent contexts and the rest of the global page
  for (int addr = 0; addr < 4096; addr += 4) begin
    if (decode(12'(addr), desc, ctx)) continue;
    if (addr[7:0] >= 8'hA0 && tb_random(0, 7) != 0) continue;
    u_axil.reg_read(32'(addr), data, resp);
    check(resp == RespSlvErr && data == '0,
          $sformatf("read of unmapped 0x%03h: %s, 0x%08h", addr, resp_name(resp), data));
    write_reg_expect(12'(addr), 32'hFFFF_FFFF, 4'hF, RespSlvErr);
  end

  // CTRL without a reset. ENABLE is set only with an empty ring, so nothing is fetched.
  for (int c = 0; c < NumContexts; c++) begin
    write_reg(ctx_reg(c, RING_HEAD), 32'h0);
    write_reg(ctx_reg(c, CTRL), 32'h2);
    check_reg(ctx_reg(c, CTRL));
    write_reg(ctx_reg(c, CTRL), 32'hFFFF_FFFB);
    check_reg(ctx_reg(c, CTRL));
    write_reg(ctx_reg(c, CTRL), 32'h0);
    check_reg(ctx_reg(c, CTRL));
  end

  // IRQ_STATUS is write-one-to-clear and nothing is pending
  for (int c = 0; c < NumContexts; c++) begin
    write_reg(ctx_reg(c, IRQ_STATUS), 32'hFFFF_FFFF);
    check_reg(ctx_reg(c, IRQ_STATUS));
  end

  // Nothing leaked into another register or context
  foreach (addrs[i]) check_reg(addrs[i]);
  check(irq === '0, $sformatf("irq_o is %b", irq));
  passed = (test_failures == 0);
endtask

// RANDOM ACCESSES
// A random value. A quarter are any value, a quarter lie outside the register's range where it
// has one, half of those with bits set above the field, and the rest lie inside the range.
function automatic logic [31:0] register_value(input logic [11:0] offset,
                                               input int unsigned ctx);
  logic [31:0] value;
  logic [31:0] above;
  logic [31:0] high;  // a field value above the range
  int unsigned entries;
  value = rng_next(tb_rng);
  case (tb_random(0, 3))
    0: return value;
    1: begin
      above = (tb_random(0, 1) == 0) ? value : 32'h0;
      entries = 1 << mirror_value(ctx, RING_SIZE);
      case (offset)
        RING_SIZE: return (above & ~32'h1F) | 32'(tb_random(17, 31));
        RING_HEAD: begin
          // A ring of 2^16 entries has no refused head, so an in-range one is drawn
          if (entries < 65536) return (above & ~32'hFFFF) | 32'(tb_random(entries, 65535));
        end
        WEIGHT: return above & ~32'hF;
        TEX_WAYS: return above & ~32'hFF;
        MISS_SHARE: begin
          high = 32'(tb_random(65, 127));
          return (above & ~32'h7F) | ((tb_random(0, 1) == 0) ? 32'h0 : high);
        end
        QUAD_QUOTA: begin
          high = 32'(tb_random(257, 511));
          return (above & ~32'h1FF) | ((tb_random(0, 1) == 0) ? 32'h0 : high);
        end
        default: return value;
      endcase
    end
    default: ;
  endcase
  case (offset)
    RING_SIZE: return 32'(tb_random(0, 16));
    RING_HEAD: return 32'(tb_random(0, (1 << mirror_value(ctx, RING_SIZE)) - 1));
    WEIGHT: return 32'(tb_random(1, 15));
    TEX_WAYS: return 32'(tb_random(1, 255));
    MISS_SHARE: return 32'(tb_random(1, 64));
    QUAD_QUOTA: return 32'(tb_random(1, 256));
    default: return value;
  endcase
endfunction

// Pairs of a write and a read of different registers in flight at once, checked against
// the model. CTRL is written with PRIORITY only, so no context fetches or resets.
task automatic test_regs_random(output bit passed);
  logic [11:0] addrs[$];
  logic [11:0] write_addr;
  logic [11:0] read_addr;
  logic [31:0] write_data;
  logic [31:0] expected;
  logic [31:0] unknown;
  logic [31:0] read_data;
  logic [3:0] strb;
  int expected_write;
  int expected_read;
  int write_resp;
  int read_resp;
  reg_desc_t desc;
  int ctx;
  int unsigned written [string];  // full-strobe writes by register name
  int unsigned refused [string];  // those out of range

  set_budget(600_000);
  all_addresses(addrs);
  for (int step = 0; step < 600; step++) begin
    if (step % 150 == 0) begin
      u_axil.set_timing(tb_random(0, 6), tb_random(0, 3), tb_random(20, 100), tb_random(20, 100));
    end

    // Write: a register, a hole or a misaligned address
    case (tb_random(0, 9))
      0: write_addr = 12'(tb_random(0, 4095));
      default: write_addr = addrs[tb_random(0, addrs.size() - 1)];
    endcase
    if (!decode(write_addr, desc, ctx)) desc.offset = 12'hFFF;
    write_data = register_value(desc.offset, (ctx < 0) ? 0 : ctx);
    if (ctx >= 0 && desc.offset == CTRL) write_data = write_data & 32'h2;
    strb = (tb_random(0, 9) == 0) ? 4'(tb_random(0, 15)) : 4'hF;

    // Read: a different address
    do begin
      read_addr = (tb_random(0, 9) == 0) ? 12'(tb_random(0, 4095))
                                         : addrs[tb_random(0, addrs.size() - 1)];
    end while (read_addr[11:2] == write_addr[11:2]);
    expected_read = predict_read(read_addr, expected, unknown);
    if (ctx >= 0 && strb == 4'hF && desc.name != "") begin
      if (!written.exists(desc.name)) begin
        written[desc.name] = 0;
        refused[desc.name] = 0;
      end
      written[desc.name]++;
      if (out_of_range(ctx, desc.offset, write_data)) refused[desc.name]++;
    end
    expected_write = predict_write(write_addr, write_data, strb);

    fork
      u_axil.reg_write(32'(write_addr), write_data, strb, write_resp);
      u_axil.reg_read(32'(read_addr), read_data, read_resp);
    join

    if (write_resp != expected_write) begin
      fail($sformatf("write of 0x%08h (strobe %h) to %s: %s, expected %s", write_data, strb,
                     reg_name(write_addr), resp_name(write_resp), resp_name(expected_write)));
    end
    if (read_resp != expected_read || (read_data & ~unknown) !== expected) begin
      fail($sformatf("read of %s: %s 0x%08h, expected %s 0x%08h (unknown 0x%08h)",
                     reg_name(read_addr), resp_name(read_resp), read_data,
                     resp_name(expected_read), expected, unknown));
    end
    if (test_failures > 10) break;
  end

  foreach (refused[name]) begin
    if (refused[name] != 0) begin
      note($sformatf("%0d of %0d writes of %s out of range", refused[name], written[name], name));
    end
  end
  foreach (addrs[i]) check_reg(addrs[i]);
  passed = (test_failures == 0);
endtask

// INTERRUPTS
// Checks irq_o and IRQ_SUMMARY against the expected pending-and-enabled contexts.
task automatic check_irq_pins(input logic [NumContexts-1:0] expected, input string when);
  logic [31:0] summary;
  wait_cycles(2);
  check(irq === expected, $sformatf("%s: irq_o is %b, expected %b", when, irq, expected));
  read_reg(IRQ_SUMMARY, summary);
  check(summary === 32'(expected), $sformatf("%s: IRQ_SUMMARY is 0x%08h, expected %b", when,
                                             summary, expected));
endtask

// A fault from a ring outside every window sets FAULT, a pass sets DONE, and each reaches
// irq_o only while enabled.
task automatic test_regs_irq(output bit passed);
  int unsigned faulty;
  int unsigned worker;
  logic [NumContexts-1:0] none;
  logic [NumContexts-1:0] faulty_bit;
  logic [NumContexts-1:0] worker_bit;
  bit ok;
  pass_t pass;

  set_budget(300_000);
  none = '0;
  faulty = tb_random(0, NumContexts - 1);
  worker = (faulty + 1) % NumContexts;
  faulty_bit = none;
  faulty_bit[faulty] = 1'b1;
  worker_bit = none;
  worker_bit[worker] = 1'b1;

  // Fault with the interrupt disabled
  write_reg(ctx_reg(faulty, RING_BASE), OutsideBase);
  write_reg(ctx_reg(faulty, RING_SIZE), 32'd4);
  write_reg(ctx_reg(faulty, CTRL), 32'h1);
  ring_doorbell(faulty, 1);
  wait_reg(ctx_reg(faulty, IRQ_STATUS), 32'h2, 32'h2, 20_000, ok);
  check(ok, "no FAULT status from a ring outside every window");
  if (!ok) begin
    passed = 1'b0;
    return;
  end
  expect_reg(ctx_reg(faulty, FAULT_CAUSE), 32'(FAULT_WIN_READ), 32'hFFFF_FFFF);
  check_irq_pins(none, "fault pending, interrupts disabled");

  // Enable masks
  write_reg(ctx_reg(faulty, IRQ_ENABLE), 32'h1);
  check_irq_pins(none, "fault pending, DONE enabled");
  write_reg(ctx_reg(faulty, IRQ_ENABLE), 32'h2);
  check_irq_pins(faulty_bit, "fault pending, FAULT enabled");
  write_reg(ctx_reg(faulty, IRQ_ENABLE), 32'h0);
  check_irq_pins(none, "fault pending, enable cleared");
  write_reg(ctx_reg(faulty, IRQ_ENABLE), 32'h3);
  check_irq_pins(faulty_bit, "fault pending, both enabled");

  // Write one to clear
  write_reg(ctx_reg(faulty, IRQ_STATUS), 32'h0);
  expect_reg(ctx_reg(faulty, IRQ_STATUS), 32'h2, 32'hFFFF_FFFF);
  write_reg(ctx_reg(faulty, IRQ_STATUS), 32'h1);
  expect_reg(ctx_reg(faulty, IRQ_STATUS), 32'h2, 32'hFFFF_FFFF);
  check_irq_pins(faulty_bit, "DONE cleared, FAULT still pending");
  write_reg(ctx_reg(faulty, IRQ_STATUS), 32'h2);
  expect_reg(ctx_reg(faulty, IRQ_STATUS), 32'h0, 32'hFFFF_FFFF);
  check_irq_pins(none, "FAULT cleared");

  // The first fault stays recorded and is not raised again
  wait_cycles(500);
  expect_reg(ctx_reg(faulty, IRQ_STATUS), 32'h0, 32'hFFFF_FFFF);
  expect_reg(ctx_reg(faulty, FAULT_CAUSE), 32'(FAULT_WIN_READ), 32'hFFFF_FFFF);
  check(irq === none, $sformatf("irq_o is %b after the fault was cleared", irq));

  // DONE from a pass of another context, with only DONE enabled
  setup_context(worker, 4);
  write_reg(ctx_reg(worker, IRQ_ENABLE), 32'h1);
  pass = default_pass(worker, tb_random(1, 64), tb_random(1, 64));
  run_empty_pass(worker, 0, pass, 100_000, ok);
  check_irq_pins(worker_bit, "pass done, DONE enabled");
  write_reg(ctx_reg(worker, IRQ_ENABLE), 32'h2);
  check_irq_pins(none, "pass done, FAULT enabled");
  write_reg(ctx_reg(worker, IRQ_ENABLE), 32'h1);
  check_irq_pins(worker_bit, "pass done, DONE enabled again");
  write_reg(ctx_reg(worker, IRQ_STATUS), 32'h1);
  expect_reg(ctx_reg(worker, IRQ_STATUS), 32'h0, 32'hFFFF_FFFF);
  check_irq_pins(none, "DONE cleared");

  // Both contexts pending at once
  pass = default_pass(worker, tb_random(1, 64), tb_random(1, 64));
  run_empty_pass(worker, 1, pass, 100_000, ok);
  write_reg(ctx_reg(faulty, IRQ_ENABLE), 32'h3);
  check_irq_pins(worker_bit, "second pass done");
  passed = (test_failures == 0);
endtask

/* verilator lint_on UNUSEDSIGNAL */
