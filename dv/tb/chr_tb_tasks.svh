// MEMORY MAP OF THE TESTS
// Each context owns a 16 MiB region. Offsets inside a region are fixed so that a test only
// picks what it puts where.
localparam addr_t RegionBase = 32'h1000_0000;
localparam addr_t RegionSize = 32'h0100_0000;
localparam addr_t RingOffset = 32'h0000_0000;
localparam addr_t TileTableOffset = 32'h0000_4000;
localparam addr_t StateOffset = 32'h0000_8000;
localparam addr_t TexDescOffset = 32'h0000_C000;
localparam addr_t StreamOffset = 32'h0001_0000;
localparam addr_t ColorOffset = 32'h0010_0000;
localparam addr_t DepthOffset = 32'h0040_0000;
localparam addr_t SaveOffset = 32'h00F0_0000;
localparam addr_t OutsideBase = 32'h8000_0000;  // no context has a window here

localparam int unsigned TilePixels = TileSize;
localparam int unsigned DepthTileBytes = 16384;

/* verilator lint_off UNUSEDSIGNAL */  // read through inout arguments
rng_t tb_rng;
/* verilator lint_on UNUSEDSIGNAL */

// CHECKS
task automatic fail(input string text);
  test_failures++;
  $error("%s: %s", test_name, text);
endtask

task automatic check(input bit condition, input string text);
  if (!condition) fail(text);
endtask

task automatic check_eq(input string what, input logic [31:0] actual, input logic [31:0] expected);
  if (actual !== expected) fail($sformatf("%s is 0x%08h, expected 0x%08h", what, actual, expected));
endtask

task automatic note(input string text);
  $display("[%0t] %s: %s", $time, test_name, text);
endtask

task automatic set_budget(input longint unsigned cycles);
  test_budget = cycles;
endtask

task automatic wait_cycles(input int unsigned cycles);
  repeat (cycles) @(posedge clk);
endtask

function automatic int unsigned tb_random(input int unsigned low, input int unsigned high);
  return rng_range(tb_rng, low, high);
endfunction

// RESET
// Asserts the reset asynchronously at a random point of the clock period.
task automatic hw_reset_assert();
  /* verilator lint_off ZERODLY */  // never zero, the draw starts at 1
  #(1ps * tb_random(1, 2599));
  /* verilator lint_on ZERODLY */
  rst_n = 1'b0;
endtask

// Releases the reset just after a rising edge, with the register driver allowed to offer a
// queued access in the first cycle after the release.
task automatic hw_reset_release();
  @(posedge clk);
  @(negedge clk);
  u_axil.releasing = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  u_axil.releasing = 1'b0;
  reset_mirror();
endtask

task automatic hw_reset(input int unsigned cycles);
  hw_reset_assert();
  repeat (cycles) @(posedge clk);
  hw_reset_release();
endtask

// Puts every model in its random mode, empties memory and resets the block.
task automatic prepare_test();
  tb_rng = rng_seed(test_seed, 32'h7465_7374);
  u_mem.reseed(test_seed);
  u_axil.reseed(test_seed);
  u_shader.reseed(test_seed);
  u_mem.set_random_mode();
  u_mem.clear_image();
  u_mem.clear_log();
  u_mem.clear_stats();
  u_mem.clear_windows();
  u_mem.window_check = 1'b1;
  u_mem.log_enable = 1'b1;
  u_axil.set_timing(3, 0, 70, 70);
  u_axil.set_in_flight(2, 2);
  u_shader.set_random_mode();
  u_shader.clear_stats();
  bell_watch_reset();
  poke_inputs = 1'b0;
  check_ports_in_reset = 1'b0;
  reset_port_reports = 0;
  hw_reset(tb_random(3, 20));
endtask

// Every quad that the block dispatched comes back, and every register access ends, within a
// grace period after the test.
task automatic drain_check();
  longint unsigned start;
  start = cycle;
  while ((!u_shader.idle() || !u_axil.idle()) && cycle - start < 20_000) @(posedge clk);
  if (!u_shader.idle()) begin
    fail($sformatf("%0d quads still in flight after the test", u_shader.in_flight()));
  end
  if (!u_axil.idle()) fail("register accesses still in flight after the test");
endtask

// Fixed timing for measurements: memory latency and shader latency in clocks.
task automatic models_benchmark_mode(input int unsigned mem_latency,
                                     input int unsigned shader_latency);
  u_mem.set_benchmark_mode(mem_latency);
  u_shader.set_benchmark_mode(shader_latency);
  u_axil.set_fast();
endtask

// REGISTERS
// Checked accesses run in one server process, and the helpers below only queue them.
// Tasks are expanded at every call for coverage builds, and the prediction code is large.
typedef enum int unsigned {
  OP_WRITE,         // response predicted by the register model
  OP_WRITE_EXPECT,  // response given by the test
  OP_READ,          // OKAY expected
  OP_CHECK,         // compared with the register model
  OP_EXPECT         // compared with a value under a mask
} reg_op_e;

typedef struct {
  reg_op_e         op;
  logic [11:0]     addr;
  logic [31:0]     data;
  logic [31:0]     mask;
  logic [3:0]      strb;
  int              expected;
  longint unsigned seq;
} reg_op_t;

reg_op_t         reg_op_q[$];
logic [31:0]     reg_op_result [longint unsigned];
longint unsigned reg_op_count;

task automatic reg_op(input reg_op_e kind, input logic [11:0] addr, input logic [31:0] data,
                      input logic [31:0] mask, input logic [3:0] strb, input int expected,
                      output logic [31:0] result);
  /* verilator no_inline_task */  // called from many places
  reg_op_t op;
  op.op = kind;
  op.addr = addr;
  op.data = data;
  op.mask = mask;
  op.strb = strb;
  op.expected = expected;
  op.seq = reg_op_count++;
  reg_op_q.push_back(op);
  while (!reg_op_result.exists(op.seq)) @(posedge clk);
  result = reg_op_result[op.seq];
  reg_op_result.delete(op.seq);
endtask

initial begin : register_server
  reg_op_t op;
  logic [31:0] data;
  int resp;
  int expected;
  string message;
  forever begin
    while (reg_op_q.size() == 0) @(posedge clk);
    op = reg_op_q.pop_front();
    data = '0;
    case (op.op)
      OP_WRITE, OP_WRITE_EXPECT: begin
        expected = (op.op == OP_WRITE) ? predict_write(op.addr, op.data, op.strb) : op.expected;
        u_axil.reg_write(32'(op.addr), op.data, op.strb, resp);
        if (resp != expected) begin
          fail($sformatf("write of 0x%08h (strobe %h) to %s: %s, expected %s", op.data, op.strb,
                         reg_name(op.addr), resp_name(resp), resp_name(expected)));
        end
      end
      OP_READ, OP_EXPECT: begin
        u_axil.reg_read(32'(op.addr), data, resp);
        if (resp != RespOkay) fail($sformatf("read of %s: %s", reg_name(op.addr), resp_name(resp)));
        else if (op.op == OP_EXPECT && (data & op.mask) !== (op.data & op.mask)) begin
          fail($sformatf("%s is 0x%08h, expected 0x%08h under mask 0x%08h", reg_name(op.addr),
                         data, op.data, op.mask));
        end
      end
      default: begin
        u_axil.reg_read(32'(op.addr), data, resp);
        if (!check_read(op.addr, data, resp, message)) fail(message);
      end
    endcase
    reg_op_result[op.seq] = data;
  end
end

task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
  /* verilator no_inline_task */  // called from many places
  logic [31:0] unused;
  reg_op(OP_WRITE, addr, data, '0, 4'hF, 0, unused);
endtask

// A write whose outcome the test decides, bypassing the prediction.
task automatic write_reg_expect(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input int expected);
  /* verilator no_inline_task */  // called from many places
  logic [31:0] unused;
  reg_op(OP_WRITE_EXPECT, addr, data, '0, strb, expected, unused);
endtask

task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
  /* verilator no_inline_task */  // called from many places
  reg_op(OP_READ, addr, '0, '0, 4'hF, 0, data);
endtask

// Reads a register and compares it with the register model.
task automatic check_reg(input logic [11:0] addr);
  /* verilator no_inline_task */  // called from many places
  logic [31:0] unused;
  reg_op(OP_CHECK, addr, '0, '0, 4'hF, 0, unused);
endtask

task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                          input logic [31:0] mask);
  /* verilator no_inline_task */  // called from many places
  logic [31:0] unused;
  reg_op(OP_EXPECT, addr, expected, mask, 4'hF, 0, unused);
endtask

// Polls a register until the masked value matches, at most timeout cycles.
task automatic wait_reg(input logic [11:0] addr, input logic [31:0] mask,
                        input logic [31:0] value, input longint unsigned timeout, output bit ok);
  /* verilator no_inline_task */  // called from many places
  logic [31:0] data;
  longint unsigned start;
  start = cycle;
  ok = 1'b0;
  forever begin
    read_reg(addr, data);
    if ((data & mask) == value) begin
      ok = 1'b1;
      break;
    end
    if (cycle - start > timeout) break;
    wait_cycles(20);
  end
endtask

// CONTEXTS
function automatic addr_t region(input int unsigned ctx);
  /* verilator no_inline_task */  // pure, called from many places
  return RegionBase + RegionSize * ctx;
endfunction

task automatic ctx_window(input int unsigned ctx, input int unsigned window, input addr_t base,
                          input addr_t limit, input bit read, input bit write);
  write_reg(win_reg(ctx, window, WIN_BASE0), base);
  write_reg(win_reg(ctx, window, WIN_LIMIT0), limit);
  write_reg(win_reg(ctx, window, WIN_PERM0), {30'b0, write, read});
  u_mem.set_window(ctx, window, base, limit, read, write);
endtask

// Ring at the region's start, window 0 over the whole region, both interrupts enabled.
task automatic setup_context(input int unsigned ctx, input int unsigned ring_log2);
  ctx_window(ctx, 0, region(ctx), region(ctx) + RegionSize - 1, 1'b1, 1'b1);
  write_reg(ctx_reg(ctx, RING_BASE), region(ctx) + RingOffset);
  write_reg(ctx_reg(ctx, RING_SIZE), ring_log2);
  write_reg(ctx_reg(ctx, IRQ_ENABLE), 32'h3);
  write_reg(ctx_reg(ctx, CTRL), 32'h1);
endtask

function automatic addr_t ring_entry_addr(input int unsigned ctx, input int unsigned index);
  return mirror_value(ctx, RING_BASE) + addr_t'(64 * index);
endfunction

task automatic ring_put(input int unsigned ctx, input int unsigned index, input words_t words);
  addr_t addr;
  addr = ring_entry_addr(ctx, index);
  for (int word = 0; word < 16; word++) begin
    u_mem.write_word(addr + addr_t'(4 * word), (word < words.size()) ? words[word] : 32'h0);
  end
endtask

task automatic ring_doorbell(input int unsigned ctx, input int unsigned head);
  write_reg(ctx_reg(ctx, RING_HEAD), head);
endtask

// COMMANDS
// Helpers take whole passes and use the fields they need.
/* verilator lint_off UNUSEDSIGNAL */
function automatic words_t nop_words();
  /* verilator no_inline_task */  // pure, called from many places
  words_t words;
  for (int word = 0; word < 16; word++) words.push_back(32'h0);
  return words;
endfunction

function automatic words_t pass_words(input pass_t pass);
  /* verilator no_inline_task */  // pure, called from many places
  words_t words;
  words = nop_words();
  words[0] = {18'b0, pass.depth_store, pass.color_store, pass.depth_load, pass.color_load, 8'h01};
  words[1] = {pass.height, pass.width};
  words[2] = pass.tile_table;
  words[3] = pass.tex_desc_base;
  words[4] = pass.state_base;
  words[5] = pass.color_base;
  words[6] = pass.color_pitch;
  words[7] = {28'b0, pass.color_fmt};
  words[8] = pass.depth_base;
  words[9] = pass.clear_color;
  words[10] = {pass.clear_stencil, pass.clear_depth};
  return words;
endfunction

function automatic int unsigned tiles_across(input int unsigned pixels);
  /* verilator no_inline_task */  // pure, called from many places
  return (pixels + TilePixels - 1) / TilePixels;
endfunction

// A pass in the context's region: a color target whose pitch holds whole tiles, and clear
// values drawn at random.
function automatic pass_t default_pass(input int unsigned ctx, input int unsigned width,
                                       input int unsigned height);
  pass_t pass;
  pass = '0;
  pass.ctx = ctx_t'(ctx);
  pass.width = 16'(width);
  pass.height = 16'(height);
  pass.tiles_x = 8'(tiles_across(width));
  pass.tiles_y = 8'(tiles_across(height));
  pass.tile_table = region(ctx) + TileTableOffset;
  pass.tex_desc_base = region(ctx) + TexDescOffset;
  pass.state_base = region(ctx) + StateOffset;
  pass.color_base = region(ctx) + ColorOffset;
  pass.color_pitch = addr_t'(128 * tiles_across(width));
  pass.color_fmt = FMT_RGBA8;
  pass.depth_base = region(ctx) + DepthOffset;
  pass.color_load = LOAD_CLEAR;
  pass.depth_load = LOAD_CLEAR;
  pass.color_store = 1'b1;
  pass.depth_store = 1'b1;
  pass.clear_color = rng_next(tb_rng);
  pass.clear_depth = depth_t'(rng_next(tb_rng));
  pass.clear_stencil = 8'(rng_next(tb_rng));
  return pass;
endfunction

// Every tile of the pass is empty: a zero record count, or a stream of a lone END record.
task automatic put_empty_tiles(input pass_t pass, input bit end_records);
  int unsigned tiles;
  addr_t stream;
  tiles = pass.tiles_x * pass.tiles_y;
  for (int unsigned tile = 0; tile < tiles; tile++) begin
    stream = region(int'(pass.ctx)) + StreamOffset + addr_t'(64 * tile);
    if (end_records) begin
      u_mem.write_word(pass.tile_table + addr_t'(8 * tile), stream);
      u_mem.write_word(pass.tile_table + addr_t'(8 * tile + 4), 32'd1);
      u_mem.write_word(stream, 32'h0000_0003);
    end else begin
      u_mem.write_word(pass.tile_table + addr_t'(8 * tile), 32'h0);
      u_mem.write_word(pass.tile_table + addr_t'(8 * tile + 4), 32'h0);
    end
  end
endtask

// Fills the color target and the depth tiles of a pass with random bytes.
task automatic randomize_targets(input pass_t pass);
  for (int unsigned y = 0; y < 32 * pass.tiles_y; y++) begin
    for (int unsigned x = 0; x < 32 * pass.tiles_x; x++) begin
      u_mem.write_word(pass.color_base + addr_t'(y) * pass.color_pitch + addr_t'(4 * x),
                       rng_next(tb_rng));
    end
  end
  for (int unsigned offset = 0; offset < DepthTileBytes * pass.tiles_x * pass.tiles_y;
       offset += LineBytes) begin
    logic [LineBits-1:0] line;
    for (int word = 0; word < LineBits / 32; word++) line[32*word+:32] = rng_next(tb_rng);
    u_mem.write_line(pass.depth_base + addr_t'(offset), line);
  end
endtask

/* verilator lint_on UNUSEDSIGNAL */

// EXPECTED IMAGES
// Color images are width * 4 bytes a row, rows packed. Depth images are in the memory layout.
function automatic bytes_t color_fill(input int unsigned width, input int unsigned height,
                                      input logic [31:0] color);
  /* verilator no_inline_task */  // pure, called from many places
  bytes_t bytes;
  for (int unsigned pixel = 0; pixel < width * height; pixel++) begin
    for (int channel = 0; channel < 4; channel++) bytes.push_back(color[8*channel+:8]);
  end
  return bytes;
endfunction

function automatic bytes_t depth_fill(input int unsigned tiles, input depth_t depth,
                                      input logic [7:0] stencil);
  /* verilator no_inline_task */  // pure, called from many places
  bytes_t bytes;
  logic [31:0] value;
  value = {stencil, depth};
  for (int unsigned sample = 0; sample < tiles * DepthTileBytes / 4; sample++) begin
    for (int channel = 0; channel < 4; channel++) bytes.push_back(value[8*channel+:8]);
  end
  return bytes;
endfunction

// Reads the color target back in the packed-row form.
task automatic color_image(input addr_t base, input addr_t pitch, input int unsigned width,
                           input int unsigned height, output bytes_t bytes);
  bytes.delete();
  for (int unsigned y = 0; y < height; y++) begin
    for (int unsigned x = 0; x < 4 * width; x++) begin
      bytes.push_back(u_mem.read_byte(base + addr_t'(y) * pitch + addr_t'(x)));
    end
  end
endtask

// IMAGE CHECKS
localparam int unsigned MaxReported = 8;

task automatic check_bytes(input string name, input addr_t base, input bytes_t expected,
                           output bit ok);
  int unsigned mismatches;
  u_mem.compare_bytes(name, base, expected, MaxReported, mismatches);
  ok = (mismatches == 0);
  if (!ok) fail($sformatf("%s: %0d of %0d bytes differ", name, mismatches, expected.size()));
endtask

task automatic do_check_color_image(input string name, input addr_t base, input addr_t pitch,
                                    input int unsigned width, input int unsigned height,
                                    input bytes_t expected, output bit ok);
  int unsigned mismatches;
  byte_t actual;
  string channels;
  channels = "RGBA";
  mismatches = 0;
  if (expected.size() != 4 * width * height) begin
    fail($sformatf("%s: %0d expected bytes for a %0dx%0d image", name, expected.size(), width,
                   height));
    ok = 1'b0;
    return;
  end
  for (int unsigned y = 0; y < height; y++) begin
    for (int unsigned x = 0; x < width; x++) begin
      for (int unsigned channel = 0; channel < 4; channel++) begin
        actual = u_mem.read_byte(base + addr_t'(y) * pitch + addr_t'(4 * x + channel));
        if (actual !== expected[4 * (y * width + x) + channel]) begin
          if (mismatches < MaxReported) begin
            $display("[%0t] %s: pixel (%0d, %0d) tile (%0d, %0d) %s is %02h, expected %02h",
                     $time, name, x, y, x / TilePixels, y / TilePixels,
                     channels.substr(channel, channel), actual,
                     expected[4 * (y * width + x) + channel]);
          end
          mismatches++;
        end
      end
    end
  end
  ok = (mismatches == 0);
  if (!ok) fail($sformatf("%s: %0d color bytes differ", name, mismatches));
endtask

task automatic do_check_depth_image(input string name, input addr_t base,
                                    input int unsigned width, input int unsigned height,
                                    input bytes_t expected, output bit ok);
  int unsigned tiles_x;
  int unsigned tiles_y;
  int unsigned mismatches;
  int unsigned offset;
  int unsigned x;
  int unsigned y;
  logic [31:0] actual;
  logic [31:0] wanted;
  tiles_x = tiles_across(width);
  tiles_y = tiles_across(height);
  mismatches = 0;
  if (expected.size() != DepthTileBytes * tiles_x * tiles_y) begin
    fail($sformatf("%s: %0d expected bytes for %0d depth tiles", name, expected.size(),
                   tiles_x * tiles_y));
    ok = 1'b0;
    return;
  end
  for (int unsigned tile = 0; tile < tiles_x * tiles_y; tile++) begin
    for (int unsigned quad = 0; quad < 256; quad++) begin
      for (int unsigned pixel = 0; pixel < 4; pixel++) begin
        x = TilePixels * (tile % tiles_x) + 2 * (quad % 16) + (pixel & 1);
        y = TilePixels * (tile / tiles_x) + 2 * (quad / 16) + (pixel >> 1);
        if (x >= width || y >= height) continue;
        for (int unsigned sample = 0; sample < 4; sample++) begin
          offset = DepthTileBytes * tile + 64 * quad + 4 * (4 * pixel + sample);
          actual = u_mem.read_word(base + addr_t'(offset));
          wanted = {expected[offset+3], expected[offset+2], expected[offset+1], expected[offset]};
          if (actual !== wanted) begin
            if (mismatches < MaxReported) begin
              $display({"[%0t] %s: pixel (%0d, %0d) sample %0d: depth %06h stencil %02h, ",
                        "expected depth %06h stencil %02h"}, $time, name, x, y, sample,
                       actual[23:0], actual[31:24], wanted[23:0], wanted[31:24]);
            end
            mismatches++;
          end
        end
      end
    end
  end
  ok = (mismatches == 0);
  if (!ok) fail($sformatf("%s: %0d depth samples differ", name, mismatches));
endtask

// Image checks run in one server process, for the same reason as the register accesses.
typedef enum int unsigned {
  IMAGE_COLOR,
  IMAGE_DEPTH
} image_kind_e;

bit          image_busy;
bit          image_go;
image_kind_e image_kind;
string       image_name;
addr_t       image_base;
addr_t       image_pitch;
int unsigned image_width;
int unsigned image_height;
bytes_t      image_expected;
bit          image_pass;

task automatic image_request(input image_kind_e kind, input string name, input addr_t base,
                             input addr_t pitch, input int unsigned width,
                             input int unsigned height, input bytes_t expected, output bit ok);
  while (image_busy) @(posedge clk);
  image_busy = 1'b1;
  image_kind = kind;
  image_name = name;
  image_base = base;
  image_pitch = pitch;
  image_width = width;
  image_height = height;
  image_expected = expected;
  image_go = 1'b1;
  while (image_go) @(posedge clk);
  ok = image_pass;
  image_busy = 1'b0;
endtask

initial begin : image_server
  image_busy = 1'b0;
  image_go = 1'b0;
  forever begin
    while (!image_go) @(posedge clk);
    if (image_kind == IMAGE_COLOR) begin
      do_check_color_image(image_name, image_base, image_pitch, image_width, image_height,
                           image_expected, image_pass);
    end else begin
      do_check_depth_image(image_name, image_base, image_width, image_height, image_expected,
                           image_pass);
    end
    image_go = 1'b0;
  end
end

// Compares a color target with the expected packed rows (width * 4 bytes a row) and names the
// first mismatches by pixel and channel.
task automatic check_color_image(input string name, input addr_t base, input addr_t pitch,
                                 input int unsigned width, input int unsigned height,
                                 input bytes_t expected, output bit ok);
  image_request(IMAGE_COLOR, name, base, pitch, width, height, expected, ok);
endtask

// Compares the depth tiles of a pass with the expected bytes of the memory layout, over the
// pixels inside the render area, and names mismatches by pixel, sample and field.
task automatic check_depth_image(input string name, input addr_t base, input int unsigned width,
                                 input int unsigned height, input bytes_t expected,
                                 output bit ok);
  image_request(IMAGE_DEPTH, name, base, '0, width, height, expected, ok);
endtask

/* verilator lint_off UNUSEDSIGNAL */  // whole passes, some fields used
// Checks a pass's stored targets against a cleared image.
task automatic check_cleared_pass(input string name, input pass_t pass, output bit ok);
  bit color_ok;
  bit depth_ok;
  color_ok = 1'b1;
  depth_ok = 1'b1;
  if (pass.color_store) begin
    check_color_image({name, " color"}, pass.color_base, pass.color_pitch, int'(pass.width),
                      int'(pass.height), color_fill(int'(pass.width), int'(pass.height),
                                                    pass.clear_color), color_ok);
  end
  if (pass.depth_store) begin
    check_depth_image({name, " depth"}, pass.depth_base, int'(pass.width), int'(pass.height),
                      depth_fill(pass.tiles_x * pass.tiles_y, pass.clear_depth,
                                 pass.clear_stencil), depth_ok);
  end
  ok = color_ok && depth_ok;
endtask

/* verilator lint_on UNUSEDSIGNAL */

// PASSES
// Waits for RING_TAIL to reach tail, at most timeout cycles.
task automatic wait_ring_tail(input int unsigned ctx, input int unsigned tail,
                              input longint unsigned timeout, output bit ok);
  wait_reg(ctx_reg(ctx, RING_TAIL), 32'hFFFF, 32'(tail), timeout, ok);
  if (!ok) begin
    fail($sformatf("ctx %0d: RING_TAIL did not reach %0d in %0d cycles", ctx, tail, timeout));
  end
endtask

task automatic wait_irq(input int unsigned ctx, input longint unsigned timeout, output bit ok);
  longint unsigned start;
  start = cycle;
  while (irq[ctx] !== 1'b1 && cycle - start <= timeout) @(posedge clk);
  ok = (irq[ctx] === 1'b1);
  if (!ok) fail($sformatf("ctx %0d: no interrupt in %0d cycles", ctx, timeout));
endtask

// Clears IRQ_STATUS bits of a context.
task automatic clear_irq(input int unsigned ctx, input logic [1:0] bits);
  write_reg(ctx_reg(ctx, IRQ_STATUS), 32'(bits));
endtask

// Starts a context reset and waits for CTRL.RESET to read 0 again.
task automatic ctx_reset(input int unsigned ctx, input longint unsigned timeout, output bit ok);
  logic [31:0] ctrl;
  ctrl = mirror_value(ctx, CTRL);
  write_reg(ctx_reg(ctx, CTRL), (ctrl & 32'h2) | 32'h4);
  wait_reg(ctx_reg(ctx, CTRL), 32'h4, 32'h0, timeout, ok);
  if (!ok) fail($sformatf("ctx %0d: CTRL.RESET still 1 after %0d cycles", ctx, timeout));
  complete_ctx_reset(ctx);
endtask

// Runs one pass of empty tiles to completion on a context set up by setup_context and checks
// its images, the ring tail, the interrupt and the tile count.
task automatic run_empty_pass(input int unsigned ctx, input int unsigned index,
                              input pass_t pass, input longint unsigned timeout, output bit ok);
  bit done;
  bit image_ok;
  put_empty_tiles(pass, tb_random(0, 1) == 1);
  ring_put(ctx, index, pass_words(pass));
  ring_doorbell(ctx, (index + 1) % (1 << mirror_value(ctx, RING_SIZE)));
  wait_ring_tail(ctx, (index + 1) % (1 << mirror_value(ctx, RING_SIZE)), timeout, done);
  ok = done;
  if (done) begin
    expect_reg(ctx_reg(ctx, IRQ_STATUS), 32'h1, 32'h3);
    check_cleared_pass($sformatf("ctx %0d pass %0d", ctx, index), pass, image_ok);
    ok = ok && image_ok;
  end
endtask

// PREEMPTION LATENCY
// Every answered RING_HEAD write opens a wait of its context, which the first quad of that
// context offered on quad dispatch in a later clock closes. Both are taken at the block's
// ports. A doorbell rung while an earlier pass of its context still dispatches would be closed
// by that pass's quads, so such a test gives each pass its own PRIM_ID range and the wait the
// range of its pass.
localparam int unsigned PreLatencyTarget = 6000;

typedef struct {
  int unsigned     ctx;
  longint unsigned answered;
  longint unsigned first_quad;  // 0 while no quad of the context was offered
  logic [23:0]     prim_low;
  logic [23:0]     prim_high;
} bell_wait_t;

logic [23:0] bell_next_low [NumContexts];  // PRIM_ID range of the context's next wait
logic [23:0] bell_next_high [NumContexts];

bell_wait_t  bell_waits[$];
int unsigned bell_open [NumContexts][$];  // open waits per context, by index
logic [11:0] bell_axil_aw[$];             // write addresses awaiting their response

task automatic bell_watch_reset();
  bell_waits.delete();
  for (int c = 0; c < NumContexts; c++) begin
    bell_open[c].delete();
    bell_next_low[c] = '0;
    bell_next_high[c] = '1;
  end
endtask

always @(posedge clk) begin
  if (!rst_n) begin
    bell_axil_aw.delete();
  end else begin
    // Offers first, so that a wait answered in this clock stays open. A context without an
    // open wait is passed over, because rebuilding its empty list for every offer costs time.
    for (int l = 0; l < NumLanes; l++) begin
      int unsigned c;
      c = int'(disp[l].ctx);
      if (disp_valid[l] && bell_open[c].size() != 0) begin
        int unsigned still_open[$];
        still_open.delete();
        for (int i = 0; i < bell_open[c].size(); i++) begin
          if (disp[l].prim_id >= bell_waits[bell_open[c][i]].prim_low &&
              disp[l].prim_id <= bell_waits[bell_open[c][i]].prim_high) begin
            bell_waits[bell_open[c][i]].first_quad = cycle;
          end else begin
            still_open.push_back(bell_open[c][i]);
          end
        end
        bell_open[c] = still_open;
      end
    end
    if (s_axil_bvalid && s_axil_bready && bell_axil_aw.size() != 0) begin
      logic [11:0] addr;
      addr = bell_axil_aw.pop_front();
      for (int c = 0; c < NumContexts; c++) begin
        if (addr == ctx_reg(c, RING_HEAD)) begin
          bell_wait_t item;
          item.ctx = c;
          item.answered = cycle;
          item.first_quad = 0;
          item.prim_low = bell_next_low[c];
          item.prim_high = bell_next_high[c];
          bell_open[c].push_back(bell_waits.size());
          bell_waits.push_back(item);
        end
      end
    end
    if (s_axil_awvalid && s_axil_awready) bell_axil_aw.push_back(s_axil_awaddr);
  end
end

// Rings the doorbell and returns the index of its wait, or -1 if its answer was not seen.
// Only quads whose PRIM_ID lies in [prim_low, prim_high] close the wait.
task automatic bell_ring(input int unsigned ctx, input int unsigned head, output int index,
                         input logic [23:0] prim_low = '0, input logic [23:0] prim_high = '1);
  int unsigned count_before;
  count_before = bell_waits.size();
  bell_next_low[ctx] = prim_low;
  bell_next_high[ctx] = prim_high;
  ring_doorbell(ctx, head);
  index = -1;
  for (int i = count_before; i < bell_waits.size(); i++) begin
    if (index < 0 && bell_waits[i].ctx == ctx) index = i;
  end
  bell_next_low[ctx] = '0;
  bell_next_high[ctx] = '1;
  if (index < 0) fail($sformatf("the answer to the doorbell of ctx %0d was not seen on the register port", ctx));
endtask

// Waits at most timeout clocks from the answer for the first quad. Without one, latency is
// the clocks waited and found is clear.
task automatic bell_latency(input int index, input longint unsigned timeout,
                            output longint unsigned latency, output bit found);
  found = 1'b0;
  latency = 0;
  if (index < 0 || index >= bell_waits.size()) return;
  while (bell_waits[index].first_quad == 0 && cycle - bell_waits[index].answered < timeout) begin
    @(posedge clk);
  end
  found = bell_waits[index].first_quad != 0;
  latency = found ? bell_waits[index].first_quad - bell_waits[index].answered
                  : cycle - bell_waits[index].answered;
endtask

// Worst and mean of a list of latencies
function automatic void latency_stats(input longint unsigned latencies[$],
                                      output longint unsigned worst, output real mean);
  longint unsigned sum;
  worst = 0;
  sum = 0;
  foreach (latencies[i]) begin
    sum += latencies[i];
    if (latencies[i] > worst) worst = latencies[i];
  end
  mean = (latencies.size() == 0) ? 0.0 : real'(sum) / real'(latencies.size());
endfunction
