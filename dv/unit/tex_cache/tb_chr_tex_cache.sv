// Unit test of chr_tex_cache against a per-context memory model.
module tb_chr_tex_cache;

  import chr_pkg::*;
  import chr_tex_pkg::*;
  import chr_tb_pkg::*;

  localparam int WordsPerBeat = AxiDataWidth / 32;
  localparam int TrafficCycles = 40000;
  localparam int DrainLimit = 20000;
  localparam int WatchdogCycles = 2000;
  localparam int NumTextures = 7;
  localparam int LongWait = 12000;  // clocks that one line read is held

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT
  ctx_cfg_t [NumContexts-1:0] cfg;
  logic [NumContexts-1:0] ctx_halt;
  logic [NumContexts-1:0] ctx_exempt;
  logic tex_pass_valid;
  ctx_t tex_pass_ctx;
  logic step_valid;
  logic step_ready;
  tex_step_t step;
  logic [NumContexts-1:0] step_free;
  logic out_valid;
  logic out_ready;
  tex_data_t out;
  logic line_req_valid;
  logic line_req_ready;
  mem_rd_req_t line_req;
  logic line_rsp_valid;
  logic line_rsp_ready;
  mem_rd_rsp_t line_rsp;

  chr_tex_cache u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg),
      .ctx_halt_i         (ctx_halt),
      .ctx_exempt_i       (ctx_exempt),
      .tex_pass_valid_i   (tex_pass_valid),
      .tex_pass_ctx_i     (tex_pass_ctx),
      .step_valid_i       (step_valid),
      .step_ready_o       (step_ready),
      .step_i             (step),
      .step_free_o        (step_free),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready),
      .out_o              (out),
      .line_rd_req_valid_o(line_req_valid),
      .line_rd_req_ready_i(line_req_ready),
      .line_rd_req_o      (line_req),
      .line_rd_rsp_valid_i(line_rsp_valid),
      .line_rd_rsp_ready_o(line_rsp_ready),
      .line_rd_rsp_i      (line_rsp),
      .line_rd_room_i     ('1)
  );

  // BOOKKEEPING
  typedef struct {
    int        id;
    tex_step_t step;
    int        bytes[TexTexels];
    int        gen;
    int        errs;
  } expect_t;

  typedef struct {
    mem_rd_req_t req;
    longint      due;
    int          beat;
  } fill_t;

  typedef struct {
    line_addr_t base;
    int         width;
    int         height;
    int         bytes;   // per texel
  } texture_t;

  rng_t rng;
  longint now = 0;
  longint last_progress = 0;
  int errors = 0;
  int checks = 0;
  int next_id = 0;
  int issued = 0;
  int completed = 0;
  int relaxed = 0;
  int passes = 0;
  int err_beats = 0;
  int wrap_steps = 0;
  int column_steps = 0;
  expect_t pending[NumContexts][$];
  fill_t fills[NumContexts][$];
  int gen[NumContexts];
  int err_count[NumContexts];
  bit err_mode[NumContexts];
  int done_per_ctx[NumContexts];
  texture_t textures[NumTextures];
  bit traffic_on = 1'b1;
  int solo = -1;  // the only context that sends, when not negative
  int step_bytes[TexTexels];  // texel sizes of the step being built
  int pending_bytes[TexTexels];  // texel sizes of the step on the port
  logic [TexTexels-1:0][1:0] step_sel;  // first byte of each texel in its word
  int size_steps[9];
  bit mem_hold[NumContexts];  // fills of the context wait
  int quiet = -1;  // a context that gets no random steps, when not negative
  bit calm = 1'b0;  // no pass starts or error fills, and steps that hit
  longint exempt_changed[NumContexts];
  longint req_since = 0;  // clock in which the request on the port was first offered
  int exempt_reads = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  function automatic int draw(input int low, input int high);
    return int'(rng_range(rng, low, high));
  endfunction

  function automatic bit chance(input int percent);
    return rng_percent(rng, percent);
  endfunction

  // MEMORY MODEL
  // Contents depend on the context and on its pass, so a hit on another
  // context's line or on a line of an earlier pass returns wrong data.
  function automatic logic [31:0] mem_word(input int c, input int g, input line_addr_t line,
                                           input int t);
    logic [31:0] x;
    x = 32'(line) * 32'h9E3779B1 ^ (32'(t) << 27) ^ (32'(c) << 22) ^ (32'(g) * 32'h85EBCA6B);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    return x | 32'h1;
  endfunction

  // Texel of b bytes at byte offset within a line, as the bytes of the line's words.
  function automatic logic [63:0] texel_value(input int c, input int g, input line_addr_t line,
                                              input int offset, input int b);
    logic [575:0] bytes;
    bytes = '0;
    for (int k = 0; k < 16; k++) begin
      bytes[32*k+:32] = mem_word(c, g, line, k);
    end
    return 64'(bytes[8*offset+:64]) & ((b == 8) ? '1 : ((64'd1 << (8 * b)) - 64'd1));
  endfunction

  // STEP GENERATION
  // Blocks are 8x8, 8x4, 4x4 or 4x2 texels for 1, 2, 4 or 8 bytes per texel.
  function automatic tex_texel_t texel_at(input texture_t tex, input int x, input int y,
                                          input int i);
    tex_texel_t t;
    int block_w;
    int block_h;
    int bx;
    int by;
    int byte_offset;
    logic [5:0] set;
    block_w = (tex.bytes <= 2) ? 8 : 4;
    block_h = 64 / (tex.bytes * block_w);
    x = ((x % tex.width) + tex.width) % tex.width;
    y = ((y % tex.height) + tex.height) % tex.height;
    bx = x / block_w;
    by = y / block_h;
    set = block_set(5'(bx), 5'(by));
    t.line = tex.base + line_addr_t'(by * ((tex.width + block_w - 1) / block_w) + bx);
    t.bank = set[1:0];
    t.set_hi = set[5:2];
    byte_offset = tex.bytes * (block_w * (y % block_h) + (x % block_w));
    t.offset = 4'(byte_offset / 4);
    step_bytes[i] = tex.bytes;
    step_sel[i] = 2'(byte_offset % 4);
    return t;
  endfunction

  function automatic tex_step_t make_step(input int c, input int id);
    tex_step_t s;
    texture_t tex;
    logic [127:0] words;
    int kind;
    int x;
    int y;
    int d;
    s = '0;
    s.ctx = ctx_t'(c);
    for (int k = 0; k < ($bits(tex_meta_t) + 31) / 32; k++) begin
      words[32*k+:32] = rng_next(rng);
    end
    s.meta = words[$bits(tex_meta_t)-1:0];
    s.meta.tag = 16'(id);
    kind = draw(0, 99);
    if (kind < 4) begin
      s.zero = 1'b1;
    end else if (kind < 50) begin
      // Bilinear quad footprint, repeat-wrapped
      tex = textures[draw(0, NumTextures-1)];
      x   = draw(0, tex.width - 1);
      y   = draw(0, tex.height - 1);
      d   = draw(0, 2);
      size_steps[tex.bytes]++;
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 4; k++) begin
          s.texel[4*p+k] = texel_at(tex, x + d * (p % 2) + (k % 2), y + d * (p / 2) + (k / 2),
                                    4 * p + k);
        end
      end
    end else if (kind < 65) begin
      // Down one block column
      tex = textures[2];
      x   = draw(0, tex.width - 1);
      y   = draw(0, tex.height - 1);
      d   = 4 * draw(1, 2);
      column_steps++;
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 4; k++) begin
          s.texel[4*p+k] = texel_at(tex, x + (k % 2), y + d * p + (k / 2), 4 * p + k);
        end
      end
    end else if (kind < 85) begin
      // Columns 0 and 64 of the 260-wide level joined by the wrap
      tex = textures[1];
      y   = draw(0, tex.height - 1);
      wrap_steps++;
      for (int p = 0; p < 4; p++) begin
        for (int k = 0; k < 4; k++) begin
          s.texel[4*p+k] = texel_at(tex, 259 + (p % 2) + (k % 2), y + (p / 2) + (k / 2),
                                    4 * p + k);
        end
      end
    end else begin
      // Scattered texels
      for (int i = 0; i < TexTexels; i++) begin
        tex = textures[draw(0, NumTextures-1)];
        s.texel[i] = texel_at(tex, draw(0, tex.width - 1), draw(0, tex.height - 1), i);
      end
    end
    s.meta.byte_sel = step_sel;
    return s;
  endfunction

  // A footprint within 2x2 blocks of texture 0, which stays in the cache.
  function automatic tex_step_t hot_step(input int c, input int id);
    tex_step_t s;
    int x;
    int y;
    s = make_step(c, id);
    s.zero = 1'b0;
    x = 8 + draw(0, 4);
    y = 4 + draw(0, 4);
    for (int i = 0; i < TexTexels; i++) begin
      s.texel[i] = texel_at(textures[0], x + (i % 4), y + (i / 4), i);
    end
    s.meta.byte_sel = step_sel;
    return s;
  endfunction

  // STEP QUEUE RELEASES
  // Every step taken leaves its context's queue once, and no queue holds
  // more than its depth.
  int owed[NumContexts];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int c = 0; c < NumContexts; c++) begin
        if (step_valid && step_ready && int'(step.ctx) == c) owed[c]++;
        if (step_free[c]) owed[c]--;
        if (owed[c] < 0 || owed[c] > TexStepInDepth) begin
          check(1'b0, $sformatf("context %0d: %0d steps in its queue", c, owed[c]));
        end
      end
    end
  end

  // AGE ORDER
  // The parts that the tag stage queues are numbered in tag order. Every read
  // of the data stage must take the oldest of the ready heads, unless the two
  // carry the same age, which happens only while both age counts stand, or
  // unless it takes a ready head that has let PassLimit reads of other
  // contexts go first. While such a head waits, no other head may be read.
  localparam int PassLimit = 4;

  longint tag_seq = 0;
  longint tag_order[NumContexts][$];
  int contested = 0;  // reads with another context's head ready too
  int contested_paused = 0;  // of them, while the major count stood
  int age_ties = 0;
  int passed[NumContexts];  // reads of other contexts while the head was ready
  int due_reads = 0;  // reads of a head that had let PassLimit reads go first

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (u_dut.u_data.issue) begin
        int pick;
        longint seq;
        bit any_due;
        pick = int'(u_dut.u_data.pick);
        seq = (tag_order[pick].size() != 0) ? tag_order[pick].pop_front() : -1;
        check(seq >= 0, $sformatf("data stage read context %0d with nothing tagged", pick));
        any_due = 1'b0;
        for (int c = 0; c < NumContexts; c++) begin
          if (u_dut.u_data.ready[c] && passed[c] >= PassLimit) any_due = 1'b1;
        end
        if (any_due) begin
          check(passed[pick] >= PassLimit,
                $sformatf("data stage read context %0d while another head had let %0d reads pass",
                          pick, PassLimit));
          due_reads++;
        end
        for (int c = 0; c < NumContexts; c++) begin
          if (c == pick) passed[c] = 0;
          else if (u_dut.u_data.ready[c]) passed[c]++;
        end
        for (int c = 0; c < NumContexts; c++) begin
          if (any_due) continue;
          if (c == pick || !u_dut.u_data.ready[c] || tag_order[c].size() == 0) continue;
          contested++;
          if (u_dut.age_hold) contested_paused++;
          if (tag_order[c][0] > seq) continue;
          if (u_dut.u_data.head_i[c].age == u_dut.u_data.head_i[pick].age) begin
            age_ties++;
          end else begin
            check(1'b0, $sformatf("data stage read context %0d before the older head of %0d",
                                  pick, c));
          end
        end
      end
      if (u_dut.push_valid) begin
        tag_order[int'(u_dut.push_ctx)].push_back(tag_seq);
        tag_seq++;
      end
    end
  end

  // OUTPUT CHECK
  task automatic observe_out();
    expect_t e;
    int c;
    bit exact;
    if (!(out_valid && out_ready)) return;
    last_progress = now;
    c = int'(out.ctx);
    if (pending[c].size() == 0) begin
      check(1'b0, $sformatf("output for context %0d with nothing pending", c));
      return;
    end
    e = pending[c].pop_front();
    completed++;
    done_per_ctx[c]++;
    check(out.meta == e.step.meta, $sformatf(
          "context %0d step %0d: fields differ (tag %h, expected %h)",
          c,
          e.id,
          out.meta.tag,
          e.step.meta.tag
          ));
    exact = (e.gen == gen[c]) && (e.errs == err_count[c]);
    if (!exact) relaxed++;
    if (e.step.zero) return;
    for (int i = 0; i < TexTexels; i++) begin
      bit ok;
      logic [63:0] mask;
      ok = 1'b0;
      // The return holds TexelBits of each texel.
      mask = (8 * e.bytes[i] >= TexelBits) ? 64'(TexelBits'('1)) :
          ((64'd1 << (8 * e.bytes[i])) - 64'd1);
      for (int g = e.gen; g <= gen[c]; g++) begin
        if ((64'(out.texel[i]) & mask) ==
            (texel_value(c, g, e.step.texel[i].line,
                         4 * int'(e.step.texel[i].offset) + int'(e.step.meta.byte_sel[i]),
                         e.bytes[i]) & mask))
          ok = 1'b1;
      end
      if (e.errs != err_count[c] && out.texel[i] == '0) ok = 1'b1;
      check(ok, $sformatf(
            "context %0d step %0d texel %0d: %h, line %h word %0d byte %0d, pass %0d",
            c,
            e.id,
            i,
            out.texel[i],
            e.step.texel[i].line,
            e.step.texel[i].offset,
            e.step.meta.byte_sel[i],
            e.gen
            ));
    end
  endtask

  // MEMORY
  task automatic observe_mem();
    if (line_req_valid && line_req_ready) begin
      fill_t f;
      check(line_req.len == MemLenWidth'(BeatsPerLine - 1), "line request length");
      check(line_req.addr[5:0] == '0, "line request alignment");
      // The exemption is sampled a few clocks before the request is offered.
      if (exempt_changed[line_req.ctx] + 4 < req_since) begin
        check(line_req.exempt == ctx_exempt[line_req.ctx], $sformatf(
              "context %0d line read with exempt %0b", line_req.ctx, line_req.exempt));
      end
      if (line_req.exempt) exempt_reads++;
      f.req  = line_req;
      f.due  = now + draw(2, chance(5) ? 150 : 25);
      f.beat = 0;
      fills[line_req.ctx].push_back(f);
    end
    if (line_rsp_valid) begin
      check(line_rsp_ready, "line response not accepted");
    end
    if (!line_req_valid || line_req_ready) req_since = now + 1;
  endtask

  // Beats of different contexts interleave, beats of one context keep order.
  task automatic drive_mem();
    int order[NumContexts];
    line_rsp_valid <= 1'b0;
    line_rsp <= '0;
    line_req_ready <= chance(75);
    for (int c = 0; c < NumContexts; c++) order[c] = c;
    order.shuffle();
    foreach (order[n]) begin
      int c;
      c = order[n];
      if (fills[c].size() != 0 && fills[c][0].due <= now && !mem_hold[c] && chance(80)) begin
        fill_t f;
        mem_rd_rsp_t r;
        f = fills[c][0];
        r.ctx = f.req.ctx;
        r.tag = f.req.tag;
        r.last = (f.beat == BeatsPerLine - 1);
        r.err = err_mode[c];
        r.data = '0;
        if (!err_mode[c]) begin
          for (int k = 0; k < WordsPerBeat; k++) begin
            r.data[32*k+:32] =
                mem_word(c, gen[c], line_addr_t'(f.req.addr >> 6), f.beat * WordsPerBeat + k);
          end
        end else begin
          err_count[c]++;
          err_beats++;
        end
        fills[c][0].beat++;
        if (r.last) void'(fills[c].pop_front());
        line_rsp_valid <= 1'b1;
        line_rsp <= r;
        break;
      end
    end
  endtask

  // STEPS
  task automatic accept_step();
    expect_t e;
    int c;
    c = int'(step.ctx);
    e.id = int'(step.meta.tag);
    e.step = step;
    e.bytes = pending_bytes;
    e.gen = gen[c];
    e.errs = err_count[c];
    pending[c].push_back(e);
    issued++;
    step_valid <= 1'b0;
  endtask

  task automatic drive_steps();
    int c;
    if (step_valid && step_ready) begin
      accept_step();
    end
    if ((!step_valid || step_ready) && traffic_on && chance(85)) begin
      // The contexts with one and two ways are slow, so they get fewer steps.
      c = draw(0, 99);
      if (NumContexts > 2) c = (c < 10) ? 0 : (c < 25) ? 1 : draw(2, NumContexts - 1);
      else c = (c < 30) ? 0 : 1;
      if (solo >= 0) c = solo;
      if (c == quiet) c = (c + 1 + draw(0, NumContexts - 2)) % NumContexts;
      step_valid <= 1'b1;
      step <= calm ? hot_step(c, next_id) : make_step(c, next_id);
      pending_bytes = step_bytes;
      next_id = (next_id + 1) % 65536;
    end
  endtask

  // A step of context c whose texels are the 4x4 block at (x, y) of a texture.
  task automatic offer_step(input int c, input int texture, input int x, input int y);
    tex_step_t s;
    s = make_step(c, next_id);
    s.zero = 1'b0;
    for (int i = 0; i < TexTexels; i++) begin
      s.texel[i] = texel_at(textures[texture], x + (i % 4), y + (i / 4), i);
    end
    s.meta.byte_sel = step_sel;
    step_valid <= 1'b1;
    step <= s;
    pending_bytes = step_bytes;
    next_id = (next_id + 1) % 65536;
  endtask

  task automatic drive_control();
    tex_pass_valid <= 1'b0;
    out_ready <= chance(85);
    if (traffic_on && !calm && solo < 0 && chance(1) && chance(20)) begin
      int c;
      c = draw(0, NumContexts - 1);
      tex_pass_valid <= 1'b1;
      tex_pass_ctx   <= ctx_t'(c);
      gen[c]++;
      passes++;
    end
    for (int c = 0; c < NumContexts; c++) begin
      if (err_mode[c] ? chance(1) : (traffic_on && !calm && chance(1) && chance(4))) begin
        err_mode[c] = !err_mode[c];
      end
      if (chance(1) && chance(10)) begin
        ctx_exempt[c] <= !ctx_exempt[c];
        exempt_changed[c] = now;
      end
    end
  endtask

  // One clock of traffic. With no_pass set, no pass starts in it.
  task automatic traffic_clock(input bit no_pass);
    @(posedge clk_i);
    now++;
    observe_out();
    observe_mem();
    drive_steps();
    drive_control();
    if (no_pass) tex_pass_valid <= 1'b0;
    drive_mem();
  endtask

  // CONFIGURATION
  // Context 0 owns one way and context 1 two, the others share the rest.
  task automatic configure();
    int one_way;
    one_way = draw(0, 7);
    cfg = '0;
    for (int c = 0; c < NumContexts; c++) begin
      cfg[c].miss_share = 7'(draw(1, 64));
    end
    cfg[0].way_mask   = 8'(1 << one_way);
    cfg[0].miss_share = 7'(draw(1, 2));
    cfg[1].way_mask   = 8'(3 << ((one_way + 1) % 7));
    cfg[1].way_mask   = cfg[1].way_mask & ~cfg[0].way_mask;
    if (cfg[1].way_mask == '0) cfg[1].way_mask = 8'h06;
    cfg[1].miss_share = 7'(draw(1, 8));
    for (int c = 2; c < NumContexts; c++) begin
      cfg[c].way_mask = ~(cfg[0].way_mask | cfg[1].way_mask);
      if (c == 3) cfg[c].way_mask = 8'hFF & ~cfg[0].way_mask;
    end
    for (int c = 0; c < NumContexts; c++) begin
      $display("tb_chr_tex_cache: context %0d ways %b, miss share %0d", c, cfg[c].way_mask,
               cfg[c].miss_share);
    end
  endtask

  // HIT RATE
  // One context sends steps that all hit one line, and the cache must
  // return one step per clock once the line is filled.
  localparam int RateSteps = 300;
  localparam int RateFirst = 50;
  localparam int RateLast = 250;

  task automatic measure_rate();
    int c;
    int sent;
    int seen;
    longint first_at;
    longint last_at;
    c = NumContexts - 1;
    sent = 0;
    seen = 0;
    first_at = 0;
    last_at = 0;
    out_ready <= 1'b1;
    while (seen < RateSteps && (now - last_progress) < WatchdogCycles) begin
      @(posedge clk_i);
      now++;
      if (out_valid && out_ready) begin
        seen++;
        if (seen == RateFirst) first_at = now;
        if (seen == RateLast) last_at = now;
      end
      observe_out();
      observe_mem();
      if (step_valid && step_ready) begin
        accept_step();
        sent++;
      end
      if ((!step_valid || step_ready) && sent < RateSteps) offer_step(c, 0, 8, 4);
      drive_mem();
      line_req_ready <= 1'b1;
    end
    check(last_at - first_at <= RateLast - RateFirst + 2, $sformatf(
          "hit rate: %0d steps took %0d clocks", RateLast - RateFirst, last_at - first_at));
    $display("tb_chr_tex_cache: %0d hitting steps in %0d clocks", RateLast - RateFirst,
             last_at - first_at);
  endtask

  // LONG LINE READ
  // Context 0 starts a pass and sends one step, whose fills are held for
  // LongWait clocks while the other contexts tag and read many times the age
  // range. The step must then come out with its own data and soon after its
  // fill, ahead of younger steps.
  localparam int LongExit = 200;  // clocks from the released fill to the step's output

  task automatic long_wait();
    longint released;
    longint sent_at;
    int others;
    quiet = 0;
    solo = -1;
    traffic_on = 1'b1;
    calm = 1'b1;
    for (int c = 0; c < NumContexts; c++) err_mode[c] = 1'b0;
    mem_hold[0] = 1'b1;
    @(posedge clk_i);
    now++;
    tex_pass_valid <= 1'b1;
    tex_pass_ctx <= '0;
    gen[0]++;
    passes++;
    @(posedge clk_i);
    now++;
    tex_pass_valid <= 1'b0;
    repeat (4) begin
      @(posedge clk_i);
      now++;
    end
    while (step_valid) begin
      @(posedge clk_i);
      now++;
      observe_out();
      observe_mem();
      if (step_valid && step_ready) begin
        accept_step();
      end
      drive_mem();
    end
    offer_step(0, 3, 0, 0);
    sent_at = now;
    others = completed;
    while (now - sent_at < LongWait) begin
      traffic_clock(1'b1);
      last_progress = now;
    end
    others = completed - others;
    check(pending[0].size() == 1, $sformatf(
          "context 0 has %0d steps pending at the end of its held read", pending[0].size()));
    check(others > (1 << AgeWidth), $sformatf(
          "only %0d steps of other contexts during the held read", others));
    // With two contexts the held one leaves a single context to serve.
    if (NumContexts > 2) begin
      check(contested_paused > 0, "no read of the data stage chose between heads in the age pause");
    end
    $display("tb_chr_tex_cache: %0d steps of other contexts during a %0d-clock line read",
             others, LongWait);
    mem_hold[0] = 1'b0;
    released = now;
    while (pending[0].size() != 0 && now - released < LongExit + 2000) begin
      traffic_clock(1'b1);
      last_progress = now;
    end
    check(pending[0].size() == 0 && now - released <= LongExit, $sformatf(
          "held step of context 0 came out %0d clocks after its fill was released",
          now - released));
    traffic_on = 1'b0;
    calm = 1'b0;
    quiet = -1;
    while (step_valid || completed != issued) begin
      traffic_clock(1'b0);
      if (now - released > DrainLimit) begin
        check(1'b0, "drain after the held read did not finish");
        break;
      end
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    longint start;
    seed = run_seed();
    rng  = rng_seed(seed, 32'h7E4C);
    $display("tb_chr_tex_cache: seed %0d, %0d contexts, %0d-bit bus", seed, NumContexts,
             AxiDataWidth);

    textures[0] = '{base: line_addr_t'(26'h0001000), width: 64, height: 64, bytes: 4};
    textures[1] = '{base: line_addr_t'(26'h0002000), width: 260, height: 16, bytes: 4};
    textures[2] = '{base: line_addr_t'(26'h0003000), width: 16, height: 512, bytes: 4};
    textures[3] = '{base: line_addr_t'(26'h0008000), width: 1024, height: 8, bytes: 4};
    textures[4] = '{base: line_addr_t'(26'h0009000), width: 128, height: 64, bytes: 1};
    textures[5] = '{base: line_addr_t'(26'h000A000), width: 100, height: 40, bytes: 2};
    textures[6] = '{base: line_addr_t'(26'h000B000), width: 36, height: 20, bytes: 8};
    for (int c = 0; c < NumContexts; c++) begin
      gen[c] = 0;
      err_count[c] = 0;
      err_mode[c] = 1'b0;
      done_per_ctx[c] = 0;
    end
    configure();
    ctx_halt = '0;
    ctx_exempt = '0;
    for (int c = 0; c < NumContexts; c++) begin
      exempt_changed[c] = 0;
      mem_hold[c] = 1'b0;
    end
    tex_pass_valid = 1'b0;
    tex_pass_ctx = '0;
    step_valid = 1'b0;
    step = '0;
    out_ready = 1'b0;
    line_req_ready = 1'b0;
    line_rsp_valid = 1'b0;
    line_rsp = '0;

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    start = now;
    while (1) begin
      traffic_clock(1'b0);
      // The last part of the traffic comes from one context at a time, so a
      // stalled context gets no help from the others' fills and releases.
      if ((now - start) > TrafficCycles / 2) begin
        solo = int'((now - start - TrafficCycles / 2) / (TrafficCycles / (2 * NumContexts)));
        if (solo >= NumContexts) solo = NumContexts - 1;
      end
      if ((now - start) == TrafficCycles) begin
        traffic_on = 1'b0;
        for (int c = 0; c < NumContexts; c++) err_mode[c] = 1'b0;
      end
      if (!traffic_on && !step_valid && completed == issued) break;
      if (completed != issued && (now - last_progress) > WatchdogCycles) begin
        check(
            1'b0, $sformatf(
            "no step completed for %0d clocks, %0d outstanding", WatchdogCycles, issued - completed
            ));
        break;
      end
      if ((now - start) > TrafficCycles + DrainLimit) begin
        check(1'b0, "drain did not finish");
        break;
      end
      if (completed == issued) last_progress = now;
    end

    last_progress = now;
    long_wait();

    last_progress = now;
    measure_rate();

    for (int c = 0; c < NumContexts; c++) begin
      check(pending[c].size() == 0, $sformatf("context %0d left steps pending", c));
      check(done_per_ctx[c] > 100, $sformatf(
            "context %0d completed only %0d steps", c, done_per_ctx[c]));
    end
    check(wrap_steps > 40 && column_steps > 40, $sformatf(
          "too few wrap (%0d) or column (%0d) steps", wrap_steps, column_steps));
    check(passes > 5, "too few pass starts");
    check(size_steps[1] > 40 && size_steps[2] > 40 && size_steps[8] > 40, $sformatf(
          "too few footprints of 1-byte (%0d), 2-byte (%0d) or 8-byte (%0d) texels",
          size_steps[1], size_steps[2], size_steps[8]));
    check(err_beats > 0, "no error fills");
    check(exempt_reads > 0, "no exempt line reads");
    for (int c = 0; c < NumContexts; c++) begin
      check(owed[c] == 0, $sformatf("context %0d: %0d steps never left its queue", c, owed[c]));
    end
    $display("tb_chr_tex_cache: %0d steps (%0d relaxed), %0d pass starts, %0d error beats, ways %b",
             completed, relaxed, passes, err_beats, cfg[0].way_mask);
    $display("tb_chr_tex_cache: %0d reads between ready heads, %0d in an age pause, %0d by turn, %0d of a head passed %0d times",
             contested, contested_paused, age_ties, due_reads, PassLimit);
    // Only one line read is held at a time here, so the minor count never stands and no two
    // ready heads share an age.
    check(age_ties == 0, $sformatf("%0d reads chose between heads of one age by turn", age_ties));
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_chr_tex_cache failed");
    $finish;
  end

endmodule
