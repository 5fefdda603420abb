// Unit test of one chr_zs lane against a model of the depth and stencil rules.
module tb_chr_zs;
  import chr_pkg::*;
  import chr_tb_pkg::*;

  localparam int DepthTop = 24'hFF_FFFF;
  localparam int DrainLimit = 2000;
  localparam int NumFocus = 3;  // words of the forwarding phases

  typedef enum int {
    PH_FIRST,
    PH_FORWARD,
    PH_RANDOM,
    PH_STALL,
    PH_DRAIN
  } phase_e;

  typedef struct {
    int early_percent;
    int late_percent;
    int disp_ready_percent;
    int rop_ready_percent;
    int focus_percent;
    int cycles;
  } phase_cfg_t;

  // One plane access of the model, with what the unit must report for it
  typedef struct {
    int id;
    int slot;
    int word;
    logic [15:0] survive;
    bit wrote;  // some depth was written
    bit changed;  // some written depth differs from the stored one
    int write_min;
    int write_max;
    int changed_min;
    int changed_max;
  } access_t;

  typedef struct {
    int slot;
    int block;
    bit raise;
    bit lower;
    bit wrote;
    bit changed;
    int write_min;
    int write_max;
    int changed_min;
    int changed_max;
  } hiz_expect_t;

  typedef struct {
    retire_t quad;
    int id;  // access whose write must have reached the plane, else 0
    int slot;
    int word;
  } rop_expect_t;

  typedef struct {
    int id;
    int slot;
    int word;
  } history_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT PORTS
  logic early_valid;
  logic early_ready;
  tagged_quad_t early;
  logic disp_valid;
  logic disp_ready;
  tagged_quad_t disp;
  logic ezs_valid;
  tag_t ezs_tag;
  logic [15:0] ezs_cov;
  logic late_valid;
  logic late_ready;
  retire_t late;
  logic rop_valid;
  logic rop_ready;
  retire_t rop;
  logic late_done_valid;
  slot_t late_done_slot;
  logic [3:0] late_done_qx;
  logic [3:0] late_done_qy;
  logic zrd_valid;
  plane_rd_t zrd;
  word_t zrd_data;
  logic zwr_valid;
  plane_wr_t zwr;
  logic [1:0] hiz_upd_valid;
  hiz_upd_t [1:0] hiz_upd;

  chr_zs u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .early_valid_i    (early_valid),
      .early_ready_o    (early_ready),
      .early_i          (early),
      .disp_valid_o     (disp_valid),
      .disp_ready_i     (disp_ready),
      .disp_o           (disp),
      .ezs_valid_o      (ezs_valid),
      .ezs_tag_o        (ezs_tag),
      .ezs_cov_o        (ezs_cov),
      .late_valid_i     (late_valid),
      .late_ready_o     (late_ready),
      .late_i           (late),
      .rop_valid_o      (rop_valid),
      .rop_ready_i      (rop_ready),
      .rop_o            (rop),
      .late_done_valid_o(late_done_valid),
      .late_done_slot_o (late_done_slot),
      .late_done_qx_o   (late_done_qx),
      .late_done_qy_o   (late_done_qy),
      .zrd_valid_o      (zrd_valid),
      .zrd_o            (zrd),
      .zrd_data_i       (zrd_data),
      .zwr_valid_o      (zwr_valid),
      .zwr_o            (zwr),
      .hiz_upd_valid_o  (hiz_upd_valid),
      .hiz_upd_o        (hiz_upd)
  );

  // STATE OF THE BENCH
  word_t plane[NumSlots][WordsPerLane];  // the tile buffer's depth plane of this lane
  word_t model[NumSlots][WordsPerLane];  // the same plane as the rules leave it
  word_t read_return[longint];  // data of each clock's read, by the clock it returns in
  history_t history[NumSlots][WordsPerLane][$];  // model words after each access, in order
  word_t history_word[int];

  int early_inflight[NumSlots][WordsPerLane];  // early tests accepted, not yet reported
  int late_inflight[NumSlots][WordsPerLane];  // late quads accepted, not yet done
  tag_t ezs_expect_tag[$];
  logic [15:0] ezs_expect_cov[$];
  int ezs_expect_slot[$];
  int ezs_expect_word[$];
  tagged_quad_t disp_expect[$];
  rop_expect_t rop_expect[$];
  history_t done_expect[$];
  hiz_expect_t hiz_expect[2][$];
  int released_raise[NumSlots][NumBlocks];
  int released_lower[NumSlots][NumBlocks];
  int counted_raise[NumSlots][NumBlocks];
  int counted_lower[NumSlots][NumBlocks];
  bit ezs_seen[256];  // tags reported and not yet dispatched

  int lane;
  int focus_slot[NumFocus];
  int focus_qx[NumFocus];
  int focus_qy[NumFocus];
  int depth_pool[8];
  logic [7:0] stencil_pool[4];

  longint now = 0;
  longint first_take = -1;
  bit early_held = 1'b0;  // offered and not taken, so offered again
  bit late_held = 1'b0;
  int next_id = 1;
  int next_tag = 0;
  int errors = 0;
  int checks = 0;
  int early_quads = 0;
  int late_quads = 0;
  int emptied = 0;
  int forwarded = 0;  // accesses to a word accessed in one of the five clocks before
  int writes = 0;
  int stencil_writes = 0;
  longint last_access[NumSlots][WordsPerLane];
  phase_e phase;
  phase_cfg_t pc;
  rng_t rng;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  function automatic int draw(input int low, input int high);
    return int'(rng_range(rng, low, high));
  endfunction

  function automatic bit chance(input int percent);
    return rng_percent(rng, percent);
  endfunction

  function automatic logic [31:0] word32();
    return rng_next(rng);
  endfunction

  function automatic phase_cfg_t phase_config(input phase_e ph);
    phase_cfg_t c;
    c = '{early_percent: 70, late_percent: 50, disp_ready_percent: 80, rop_ready_percent: 80,
          focus_percent: 30, cycles: 20000};
    case (ph)
      PH_FIRST: c = '{100, 100, 100, 100, 100, 40};
      PH_FORWARD: c = '{90, 70, 100, 100, 100, 6000};
      PH_STALL: c = '{80, 60, 15, 15, 60, 6000};
      PH_DRAIN: c = '{0, 0, 100, 100, 0, DrainLimit};
      default: ;
    endcase
    return c;
  endfunction

  // RULES
  // The z plane at sample s of pixel p, from the 4x pattern in 1/16 pixel
  function automatic int plane_depth(input plane_t z, input int qx, input int qy, input int sample);
    int sample_x[4];
    int sample_y[4];
    int p;
    int s;
    longint x;
    longint y;
    longint sum;
    sample_x = '{6, 14, 2, 10};
    sample_y = '{2, 6, 10, 14};
    p = sample / 4;
    s = sample % 4;
    x = 16 * (2 * qx + p % 2) + sample_x[s];
    y = 16 * (2 * qy + p / 2) + sample_y[s];
    sum = longint'(z.c) + longint'(z.x) * x + longint'(z.y) * y + 64'sd32768;
    sum = sum >>> 16;
    if (sum < 0) return 0;
    if (sum > DepthTop) return DepthTop;
    return int'(sum);
  endfunction

  // Depth and stencil of one quad against the model plane, which it updates
  function automatic access_t zs_apply(input int slot, input int qx, input int qy,
                                       input logic [15:0] coverage, input zs_state_t zs,
                                       input plane_t z, input bit shader_depth,
                                       input logic [3:0][23:0] depth);
    access_t a;
    int word;
    word_t data;
    a.id = next_id++;
    a.slot = slot;
    word = int'(quad_word(4'(qx), 4'(qy)));
    a.word = word;
    a.survive = '0;
    a.wrote = 1'b0;
    a.changed = 1'b0;
    a.write_min = DepthTop;
    a.write_max = 0;
    a.changed_min = DepthTop;
    a.changed_max = 0;
    data = model[slot][word];
    for (int i = 0; i < SamplesPerQuad; i++) begin
      int frag;
      int stored;
      logic [31:0] sample;
      if (!coverage[i]) continue;
      frag = shader_depth ? int'(depth[i/4]) : plane_depth(z, qx, qy, i);
      sample = data[32*i+:32];
      stored = int'(sample[23:0]);
      a.survive[i] = chr_ref_pkg::depth_stencil(zs, 24'(frag), sample);
      if (sample[31:24] != data[32*i+24+:8]) stencil_writes++;
      if (a.survive[i] && zs.z_test && zs.z_write) begin
        a.wrote = 1'b1;
        if (frag < a.write_min) a.write_min = frag;
        if (frag > a.write_max) a.write_max = frag;
        if (frag != stored) begin
          a.changed = 1'b1;
          if (frag < a.changed_min) a.changed_min = frag;
          if (frag > a.changed_max) a.changed_max = frag;
          writes++;
        end
      end
      data[32*i+:32] = sample;
    end
    model[slot][word] = data;
    history[slot][word].push_back('{a.id, slot, word});
    history_word[a.id] = data;
    if (now - last_access[slot][word] <= 5) forwarded++;
    last_access[slot][word] = now;
    return a;
  endfunction

  function automatic hiz_expect_t hiz_of(input access_t a, input int slot, input int qx,
                                         input int qy, input quad_state_t st, input bit tested);
    hiz_expect_t h;
    h.slot = slot;
    h.block = int'(quad_block(4'(qx), 4'(qy)));
    h.raise = depth_may_raise(st);
    h.lower = depth_may_lower(st);
    h.wrote = tested && a.wrote;
    h.changed = tested && a.changed;
    h.write_min = a.write_min;
    h.write_max = a.write_max;
    h.changed_min = a.changed_min;
    h.changed_max = a.changed_max;
    return h;
  endfunction

  // STIMULUS
  function automatic int pick_depth();
    return depth_pool[draw(0, 7)];
  endfunction

  function automatic plane_t make_plane();
    plane_t z;
    int centre;
    centre = pick_depth();
    z = '0;
    case (draw(0, 9))
      0, 1, 2, 3: begin
        // flat, with a fraction that rounds to the pool value
        z.c = 48'(longint'(centre) * 65536 + draw(0, 65535) - 32768);
      end
      4, 5, 6: begin
        // a shallow slope through the pool value at the tile's centre
        z.x = 40'(longint'(draw(0, 2048)) - 1024);
        z.y = 40'(longint'(draw(0, 2048)) - 1024);
        z.c = 48'(longint'(centre) * 65536 - longint'($signed(z.x)) * 256 -
                  longint'($signed(z.y)) * 256);
      end
      7: begin
        // steep, clamped at both ends over the tile
        z.x = 40'(longint'(draw(0, 1 << 26)) - (1 << 25));
        z.y = 40'(longint'(draw(0, 1 << 26)) - (1 << 25));
        z.c = 48'(longint'(centre) * 65536 - longint'($signed(z.x)) * 256 -
                  longint'($signed(z.y)) * 256);
      end
      default: begin
        z.c = 48'({word32(), word32()});
        z.x = 40'({word32(), word32()}) >>> draw(0, 30);
        z.y = 40'({word32(), word32()}) >>> draw(0, 30);
      end
    endcase
    return z;
  endfunction

  function automatic zs_state_t make_state();
    zs_state_t zs;
    zs.z_test = chance(85);
    zs.z_write = chance(70);
    zs.z_func = cmp_func_e'(draw(0, 7));
    zs.stencil_test = chance(50);
    zs.face.func = cmp_func_e'(draw(0, 7));
    zs.face.sfail = stencil_op_e'(draw(0, 7));
    zs.face.zfail = stencil_op_e'(draw(0, 7));
    zs.face.zpass = stencil_op_e'(draw(0, 7));
    zs.face.ref_value = chance(60) ? stencil_pool[draw(0, 3)] : 8'(word32());
    zs.face.read_mask = chance(50) ? 8'hFF : 8'(word32());
    zs.face.write_mask = chance(50) ? 8'hFF : 8'(word32());
    return zs;
  endfunction

  function automatic logic [15:0] make_coverage();
    logic [15:0] c;
    if (chance(50)) return 16'hFFFF;
    do c = 16'(word32()); while (c == '0);
    return c;
  endfunction

  // A position of this lane, often one of the few focus words
  task automatic pick_position(output int slot, output int qx, output int qy);
    if (chance(pc.focus_percent)) begin
      int f;
      f = draw(0, NumFocus - 1);
      slot = focus_slot[f];
      qx = focus_qx[f];
      qy = focus_qy[f];
    end else begin
      slot = draw(0, NumSlots - 1);
      qx = lane + NumLanes * draw(0, QuadsPerSide / NumLanes - 1);
      qy = draw(0, QuadsPerSide - 1);
    end
  endtask

  function automatic tagged_quad_t make_early(input int slot, input int qx, input int qy);
    tagged_quad_t t;
    t.tag = tag_t'(next_tag);
    next_tag = (next_tag + 1) % 256;
    t.late = chance(15);
    t.q.slot = slot_t'(slot);
    t.q.ctx = ctx_t'(draw(0, NumContexts - 1));
    t.q.tx = 8'(word32());
    t.q.ty = 8'(word32());
    t.q.qx = 4'(qx);
    t.q.qy = 4'(qy);
    t.q.coverage = make_coverage();
    t.q.prim_id = 24'(word32());
    t.q.z = make_plane();
    t.q.iw = plane_t'({word32(), word32(), word32(), word32()});
    t.q.p1 = plane_t'({word32(), word32(), word32(), word32()});
    t.q.p2 = plane_t'({word32(), word32(), word32(), word32()});
    t.q.iw_exp = 8'(word32());
    t.q.st.zs = make_state();
    t.q.st.blend = blend_t'({word32(), word32(), word32()});
    t.q.st.shader = shader_state_t'({word32(), word32()});
    t.q.st.shader.discards = 1'b0;
    t.q.st.shader.writes_depth = 1'b0;
    t.q.st.shader.early_z_off = 1'b0;
    if (t.late) begin
      case (draw(0, 2))
        0: t.q.st.shader.discards = 1'b1;
        1: t.q.st.shader.writes_depth = 1'b1;
        default: t.q.st.shader.early_z_off = 1'b1;
      endcase
    end
    return t;
  endfunction

  function automatic retire_t make_late(input int slot, input int qx, input int qy);
    retire_t r;
    r.slot = slot_t'(slot);
    r.ctx = ctx_t'(draw(0, NumContexts - 1));
    r.qx = 4'(qx);
    r.qy = 4'(qy);
    r.late = chance(80);
    r.kill = chance(10);
    r.coverage = chance(5) ? 16'h0 : make_coverage();
    for (int s = 0; s < SamplesPerQuad; s++) r.color[s] = color_t'({word32(), word32()});
    for (int p = 0; p < 4; p++) r.depth[p] = 24'(pick_depth());
    r.z = make_plane();
    r.st.zs = make_state();
    r.st.blend = blend_t'({word32(), word32(), word32()});
    r.st.shader = shader_state_t'({word32(), word32()});
    if (r.late && !r.st.shader.discards && !r.st.shader.writes_depth && chance(50)) begin
      r.st.shader.early_z_off = 1'b1;
    end
    return r;
  endfunction

  // OBSERVATION OF ONE CLOCK
  // Called after the inputs are driven and before the rising edge, so that every handshake
  // seen here takes place at that edge.
  task automatic observe();
    int word;

    check(!$isunknown({early_ready, late_ready, disp_valid, ezs_valid, rop_valid, late_done_valid,
                       zrd_valid, zwr_valid, hiz_upd_valid}), "valid or ready unknown");

    // Plane read, answered with the data before this clock's write
    if (zrd_valid) begin
      check(int'(zrd.word) < WordsPerLane, "read word out of range");
      read_return[now + PlaneRdLatency] = plane[zrd.slot][zrd.word];
    end

    // Plane write
    if (zwr_valid) begin
      check(!$isunknown(zwr), "write unknown");
      plane[zwr.slot][zwr.word] = zwr.data;
    end

    // Early report
    if (ezs_valid) begin
      if (ezs_expect_tag.size() == 0) begin
        check(1'b0, $sformatf("early report of tag %0d not expected", ezs_tag));
      end else begin
        tag_t tag;
        logic [15:0] cov;
        int slot;
        tag = ezs_expect_tag.pop_front();
        cov = ezs_expect_cov.pop_front();
        slot = ezs_expect_slot.pop_front();
        word = ezs_expect_word.pop_front();
        check(ezs_tag == tag && ezs_cov == cov, $sformatf(
              "early report tag %0d coverage %04h, expected tag %0d coverage %04h", ezs_tag,
              ezs_cov, tag, cov));
        early_inflight[slot][word]--;
        ezs_seen[tag] = 1'b1;
      end
    end

    // Dispatch
    if (disp_valid && disp_ready) begin
      if (disp_expect.size() == 0) begin
        check(1'b0, $sformatf("dispatch of tag %0d not expected", disp.tag));
      end else begin
        tagged_quad_t e;
        e = disp_expect.pop_front();
        check(disp == e, $sformatf(
              "dispatch tag %0d late %0d coverage %04h, expected tag %0d late %0d coverage %04h",
              disp.tag, disp.late, disp.q.coverage, e.tag, e.late, e.q.coverage));
        if (!e.late) begin
          check(ezs_seen[e.tag], $sformatf("tag %0d dispatched before its report", disp.tag));
          ezs_seen[e.tag] = 1'b0;
        end
      end
    end

    // Retirement to the color unit
    if (rop_valid && rop_ready) begin
      if (rop_expect.size() == 0) begin
        check(1'b0, "quad to the color unit not expected");
      end else begin
        rop_expect_t e;
        e = rop_expect.pop_front();
        // A killed quad writes nothing, whatever coverage it carries
        if (e.quad.late && e.quad.kill && rop.coverage == '0) e.quad.coverage = '0;
        check(rop == e.quad, $sformatf(
              "to the color unit (%0d, %0d) late %0d kill %0d coverage %04h, expected (%0d, %0d) late %0d kill %0d coverage %04h",
              rop.qx, rop.qy, rop.late, rop.kill, rop.coverage, e.quad.qx, e.quad.qy,
              e.quad.late, e.quad.kill, e.quad.coverage));
        if (e.id != 0) begin
          check(written_back(e.slot, e.word, e.id), $sformatf(
                "late quad (%0d, %0d) passed on before its depth write", e.quad.qx, e.quad.qy));
        end
      end
    end

    // Late done
    if (late_done_valid) begin
      if (done_expect.size() == 0) begin
        check(1'b0, "late done not expected");
      end else begin
        history_t e;
        e = done_expect.pop_front();
        check(int'(late_done_slot) == e.slot &&
              int'(quad_word(late_done_qx, late_done_qy)) == e.word, $sformatf(
              "late done slot %0d (%0d, %0d), expected slot %0d word %0d", late_done_slot,
              late_done_qx, late_done_qy, e.slot, e.word));
        if (e.id != 0) begin
          check(written_back(e.slot, e.word, e.id), "late done before the depth write");
        end
        late_inflight[e.slot][e.word]--;
      end
    end

    // HiZ updates, in order on each path
    for (int path = 0; path < 2; path++) begin
      if (hiz_upd_valid[path] &&
          (hiz_upd[path].written || hiz_upd[path].rel_raise || hiz_upd[path].rel_lower)) begin
        check_hiz(path, hiz_upd[path]);
      end
    end

    // Acceptance
    if (early_valid && early_ready) take_early();
    if (late_valid && late_ready) take_late();
    early_held = early_valid && !early_ready;
    late_held = late_valid && !late_ready;
  endtask

  // The plane holds the word left by the access or by a later one at the same word
  function automatic bit written_back(input int slot, input int word, input int id);
    for (int i = 0; i < history[slot][word].size(); i++) begin
      if (history[slot][word][i].id >= id && history_word[history[slot][word][i].id] ==
          plane[slot][word]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_hiz(input int path, input hiz_upd_t u);
    hiz_expect_t e;
    // Accesses that only rewrote stored depths need not be reported
    while (hiz_expect[path].size() > 0 && !hiz_expect[path][0].raise &&
           !hiz_expect[path][0].lower && !hiz_expect[path][0].changed &&
           !(u.written && !u.rel_raise && !u.rel_lower &&
             int'(u.slot) == hiz_expect[path][0].slot &&
             int'(u.block) == hiz_expect[path][0].block)) begin
      void'(hiz_expect[path].pop_front());
    end
    if (hiz_expect[path].size() == 0) begin
      check(1'b0, $sformatf("HiZ update on path %0d not expected", path));
      return;
    end
    e = hiz_expect[path].pop_front();
    check(int'(u.slot) == e.slot && int'(u.block) == e.block && u.rel_raise == e.raise &&
          u.rel_lower == e.lower, $sformatf(
          "HiZ update on path %0d slot %0d block %0d release %0d%0d, expected slot %0d block %0d release %0d%0d",
          path, u.slot, u.block, u.rel_raise, u.rel_lower, e.slot, e.block, e.raise, e.lower));
    if (u.slot < NumSlots && u.block < NumBlocks) begin
      if (u.rel_raise) released_raise[u.slot][u.block]++;
      if (u.rel_lower) released_lower[u.slot][u.block]++;
    end
    // The reported range takes in every changed depth and reaches no further than the
    // written ones.
    if (e.changed) begin
      check(u.written && int'(u.zmin) <= e.changed_min && int'(u.zmax) >= e.changed_max, $sformatf(
            "HiZ update on path %0d written %0d range %06h..%06h misses changed depths %06h..%06h",
            path, u.written, u.zmin, u.zmax, e.changed_min, e.changed_max));
    end
    if (u.written) begin
      check(e.wrote && int'(u.zmin) >= e.write_min && int'(u.zmax) <= e.write_max &&
            u.zmin <= u.zmax, $sformatf(
            "HiZ update on path %0d range %06h..%06h beyond the written depths %06h..%06h (wrote %0d)",
            path, u.zmin, u.zmax, e.write_min, e.write_max, e.wrote));
    end
  endtask

  task automatic take_early();
    tagged_quad_t t;
    access_t a;
    int slot;
    int qx;
    int qy;
    t = early;
    slot = int'(t.q.slot);
    qx = int'(t.q.qx);
    qy = int'(t.q.qy);
    if (first_take < 0) first_take = now;
    early_quads++;
    if (t.late) begin
      // passed on untouched, tested at retirement
      disp_expect.push_back(t);
      return;
    end
    a = zs_apply(slot, qx, qy, t.q.coverage, t.q.st.zs, t.q.z, 1'b0, '0);
    ezs_expect_tag.push_back(t.tag);
    ezs_expect_cov.push_back(a.survive);
    ezs_expect_slot.push_back(slot);
    ezs_expect_word.push_back(a.word);
    early_inflight[slot][a.word]++;
    if (a.survive != '0) begin
      tagged_quad_t out;
      out = t;
      out.q.coverage = a.survive;
      disp_expect.push_back(out);
    end else begin
      emptied++;
    end
    push_hiz(0, hiz_of(a, slot, qx, qy, t.q.st, 1'b1));
  endtask

  task automatic take_late();
    retire_t r;
    access_t a;
    retire_t out;
    int slot;
    int qx;
    int qy;
    int word;
    r = late;
    slot = int'(r.slot);
    qx = int'(r.qx);
    qy = int'(r.qy);
    word = int'(quad_word(4'(qx), 4'(qy)));
    if (first_take < 0) first_take = now;
    if (!r.late) begin
      // an early quad retiring, passed on untouched
      rop_expect.push_back('{r, 0, slot, word});
      return;
    end
    late_quads++;
    late_inflight[slot][word]++;
    out = r;
    if (r.kill) begin
      a = '{default: 0};
      rop_expect.push_back('{r, 0, slot, word});
      done_expect.push_back('{0, slot, word});
      push_hiz(1, hiz_of(a, slot, qx, qy, r.st, 1'b0));
      return;
    end
    a = zs_apply(slot, qx, qy, r.coverage, r.st.zs, r.z, r.st.shader.writes_depth, r.depth);
    out.coverage = a.survive;
    if (a.survive == '0) emptied++;
    rop_expect.push_back('{out, a.id, slot, word});
    done_expect.push_back('{a.id, slot, word});
    push_hiz(1, hiz_of(a, slot, qx, qy, r.st, 1'b1));
  endtask

  task automatic push_hiz(input int path, input hiz_expect_t h);
    if (h.raise) counted_raise[h.slot][h.block]++;
    if (h.lower) counted_lower[h.slot][h.block]++;
    if (h.raise || h.lower || h.wrote) hiz_expect[path].push_back(h);
  endtask

  // DRIVING OF THE NEXT CLOCK
  // An early test and a late quad never meet at one word, as the scoreboard makes every quad
  // behind a pending late quad late itself and retires a late quad only after the quads
  // before it at its position.
  task automatic drive();
    int slot;
    int qx;
    int qy;
    int word;

    zrd_data = read_return.exists(now) ? read_return[now] : word_t'({16{word32()}});
    if (read_return.exists(now)) read_return.delete(now);

    if (!early_held) begin
      early_valid = 1'b0;
      if (phase != PH_DRAIN && chance(pc.early_percent)) begin
        pick_position(slot, qx, qy);
        word = int'(quad_word(4'(qx), 4'(qy)));
        if (late_inflight[slot][word] == 0 && !(late_valid && held_word(late) == word &&
                                                int'(late.slot) == slot)) begin
          early = make_early(slot, qx, qy);
          early_valid = 1'b1;
        end
      end
    end

    if (!late_held) begin
      late_valid = 1'b0;
      if (phase != PH_DRAIN && chance(pc.late_percent)) begin
        pick_position(slot, qx, qy);
        word = int'(quad_word(4'(qx), 4'(qy)));
        if (early_inflight[slot][word] == 0 && !(early_valid && held_word_early(early) == word &&
                                                 int'(early.q.slot) == slot)) begin
          late = make_late(slot, qx, qy);
          late_valid = 1'b1;
        end
      end
    end

    disp_ready = chance(pc.disp_ready_percent);
    rop_ready = chance(pc.rop_ready_percent);
  endtask

  function automatic int held_word(input retire_t r);
    return r.late ? int'(quad_word(r.qx, r.qy)) : -1;
  endfunction

  function automatic int held_word_early(input tagged_quad_t t);
    return t.late ? -1 : int'(quad_word(t.q.qx, t.q.qy));
  endfunction

  function automatic bit idle();
    return ezs_expect_tag.size() == 0 && disp_expect.size() == 0 && rop_expect.size() == 0 &&
        done_expect.size() == 0 && !early_valid && !late_valid;
  endfunction

  // MAIN
  initial begin
    int unsigned seed;
    longint start;
    seed = run_seed();
    rng  = rng_seed(seed, 32'h05E1);
    lane = int'(seed % NumLanes);
    $display("tb_chr_zs: seed %0d, lane %0d of %0d", seed, lane, NumLanes);

    for (int i = 0; i < 8; i++) depth_pool[i] = (i == 0) ? 0 : (i == 7) ? DepthTop :
        int'(word32() & DepthTop);
    for (int i = 0; i < 4; i++) stencil_pool[i] = (i == 0) ? 8'h00 : (i == 3) ? 8'hFF : 8'(word32());
    for (int f = 0; f < NumFocus; f++) begin
      focus_slot[f] = f % NumSlots;
      focus_qx[f] = lane + NumLanes * draw(0, QuadsPerSide / NumLanes - 1);
      focus_qy[f] = draw(0, QuadsPerSide - 1);
    end
    for (int s = 0; s < NumSlots; s++) begin
      for (int w = 0; w < WordsPerLane; w++) begin
        for (int i = 0; i < SamplesPerQuad; i++) begin
          plane[s][w][32*i+:24] = 24'(pick_depth());
          plane[s][w][32*i+24+:8] = stencil_pool[draw(0, 3)];
        end
        model[s][w] = plane[s][w];
        early_inflight[s][w] = 0;
        late_inflight[s][w] = 0;
        last_access[s][w] = -100;
      end
      for (int b = 0; b < NumBlocks; b++) begin
        released_raise[s][b] = 0;
        released_lower[s][b] = 0;
        counted_raise[s][b] = 0;
        counted_lower[s][b] = 0;
      end
    end
    for (int t = 0; t < 256; t++) ezs_seen[t] = 1'b0;

    early_valid = 1'b0;
    early = '0;
    late_valid = 1'b0;
    late = '0;
    disp_ready = 1'b0;
    rop_ready = 1'b0;
    zrd_data = '0;

    // Quads wait at both ports from the first clock after reset
    phase = PH_FIRST;
    pc = phase_config(phase);
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;

    for (int ph = PH_FIRST; ph <= PH_DRAIN; ph++) begin
      phase = phase_e'(ph);
      pc = phase_config(phase);
      start = now;
      while (1) begin
        drive();
        #3;
        observe();
        @(posedge clk_i);
        now++;
        @(negedge clk_i);
        if (phase == PH_DRAIN && idle()) break;
        if (now - start >= pc.cycles) break;
      end
      $display("tb_chr_zs: phase %0d ends at clock %0d, %0d early and %0d late quads", ph, now,
               early_quads, late_quads);
    end

    // Final state
    early_valid = 1'b0;
    late_valid = 1'b0;
    repeat (10) begin
      #3;
      observe();
      @(posedge clk_i);
      now++;
      @(negedge clk_i);
    end
    check(idle(), $sformatf("not drained: %0d reports, %0d dispatches, %0d retirements, %0d done",
                            ezs_expect_tag.size(), disp_expect.size(), rop_expect.size(),
                            done_expect.size()));
    for (int s = 0; s < NumSlots; s++) begin
      for (int w = 0; w < WordsPerLane; w++) begin
        check(plane[s][w] === model[s][w], $sformatf("slot %0d word %0d differs at the end", s, w));
      end
      for (int b = 0; b < NumBlocks; b++) begin
        check(released_raise[s][b] == counted_raise[s][b] &&
              released_lower[s][b] == counted_lower[s][b], $sformatf(
              "slot %0d block %0d released %0d raising and %0d lowering writers of %0d and %0d",
              s, b, released_raise[s][b], released_lower[s][b], counted_raise[s][b],
              counted_lower[s][b]));
      end
    end
    for (int path = 0; path < 2; path++) begin
      for (int i = 0; i < hiz_expect[path].size(); i++) begin
        check(!hiz_expect[path][i].raise && !hiz_expect[path][i].lower &&
              !hiz_expect[path][i].changed, "HiZ update never sent");
      end
    end
    check(early_quads > 5000 && late_quads > 3000, "too little traffic");
    check(emptied > 100, "too few quads left with no coverage");
    check(forwarded > 1000, "too few accesses close behind another to the same word");
    check(writes > 1000 && stencil_writes > 1000, "too few depth or stencil changes");
    $display("tb_chr_zs: first quad taken in clock %0d after reset", first_take);
    $display("tb_chr_zs: %0d early and %0d late quads, %0d emptied, %0d close behind another, %0d depth and %0d stencil changes",
             early_quads, late_quads, emptied, forwarded, writes, stencil_writes);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_chr_zs failed");
    $finish;
  end

endmodule
