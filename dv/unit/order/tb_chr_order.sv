// Unit test of chr_order with random traffic, random shader timing and a reference model.
module tb_chr_order;
  import chr_pkg::*;
  import chr_tb_pkg::*;

  localparam int NumPos = QuadsPerSide * QuadsPerSide;
  localparam int MaxPending = 4096;
  localparam int DrainLimit = 20000;
  localparam int IdleSettle = 4;  // clocks from the last event to slot_idle_o

  // PHASES
  typedef enum int {
    PH_DISCARD_FIRST,
    PH_RANDOM,
    PH_CONGESTED,
    PH_HALT,
    PH_DRAIN
  } phase_e;

  typedef struct {
    int quad_percent;
    int late_state_percent;
    int early_ready_percent;
    int late_ready_percent;
    int noop_percent;
    int ret_lat_max;
    int ezs_delay_max;
    int done_delay_min;
    int done_delay_max;
    int commit_delay_max;
    int num_positions;  // positions in use per lane and slot
    int quota_max;
    int cycles;
  } phase_cfg_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT PORTS
  ctx_cfg_t [NumContexts-1:0] cfg;
  logic [NumContexts-1:0] ctx_halt;
  logic [NumLanes-1:0] quad_valid;
  logic [NumLanes-1:0] quad_ready;
  quad_t [NumLanes-1:0] quad;
  logic [NumLanes-1:0] early_valid;
  logic [NumLanes-1:0] early_ready;
  tagged_quad_t [NumLanes-1:0] early;
  logic [NumLanes-1:0] ezs_valid;
  tag_t [NumLanes-1:0] ezs_tag;
  logic [NumLanes-1:0][15:0] ezs_cov;
  logic [NumLanes-1:0] ret_valid;
  logic [NumLanes-1:0] ret_ready;
  shader_ret_t [NumLanes-1:0] ret;
  logic [NumLanes-1:0] late_valid;
  logic [NumLanes-1:0] late_ready;
  retire_t [NumLanes-1:0] late;
  logic [NumLanes-1:0] late_done_valid;
  slot_t [NumLanes-1:0] late_done_slot;
  logic [NumLanes-1:0][3:0] late_done_qx;
  logic [NumLanes-1:0][3:0] late_done_qy;
  logic [NumLanes-1:0] commit_valid;
  slot_t [NumLanes-1:0] commit_slot;
  logic [NumSlots-1:0] slot_idle;

  chr_order u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .ctx_halt_i       (ctx_halt),
      .quad_valid_i     (quad_valid),
      .quad_ready_o     (quad_ready),
      .quad_i           (quad),
      .early_valid_o    (early_valid),
      .early_ready_i    (early_ready),
      .early_o          (early),
      .ezs_valid_i      (ezs_valid),
      .ezs_tag_i        (ezs_tag),
      .ezs_cov_i        (ezs_cov),
      .ret_valid_i      (ret_valid),
      .ret_ready_o      (ret_ready),
      .ret_i            (ret),
      .late_valid_o     (late_valid),
      .late_ready_i     (late_ready),
      .late_o           (late),
      .late_done_valid_i(late_done_valid),
      .late_done_slot_i (late_done_slot),
      .late_done_qx_i   (late_done_qx),
      .late_done_qy_i   (late_done_qy),
      .commit_valid_i   (commit_valid),
      .commit_slot_i    (commit_slot),
      .slot_idle_o      (slot_idle)
  );

  // REFERENCE MODEL
  typedef struct {
    quad_t             q;
    int                lane;
    int                pos;          // linear position qy*16 + qx
    logic              state_late;
    logic              late;
    logic [15:0]       ezs_cov;
    logic              noop;
    logic              returned;
    logic [15:0]       discard;
    color_t [15:0] color;
    logic [3:0][23:0]  depth;
    longint            submit_time;
    longint            ready_time;   // returned, or found empty by the early test
    logic              retired;
  } rec_t;

  typedef struct {
    longint due;
    int     id;
  } event_t;

  rec_t recs[int];
  int next_id = 1;
  int pos_order[NumSlots][NumPos][$];  // submission order per position
  int late_pending[NumSlots][NumPos];
  longint last_done_time[NumSlots][NumPos];
  int tag_owner[256];  // id of the quad holding the tag in flight, else 0
  int slot_quads[NumSlots];  // submitted and not retired
  int slot_late[NumSlots];  // late quads not yet done
  int slot_uncommitted[NumSlots];
  int idle_run[NumSlots];

  event_t ezs_wait[NumLanes][$];
  event_t ret_wait[NumLanes][$];
  event_t done_wait[NumLanes][$];
  event_t commit_wait[NumLanes][$];
  int ret_held[NumLanes];  // id on the return port, else 0
  int quad_held[NumLanes];  // id on the quad port, else 0

  longint now = 0;
  longint halt_change[NumContexts];
  int errors = 0;
  int checks = 0;
  int submitted = 0;
  int retired_count = 0;
  int late_by_position = 0;  // early-state quads forced late by a pending late quad
  int late_after_free = 0;  // ... whose late predecessor had already retired
  int early_after_done = 0;
  int noops = 0;
  int kills = 0;
  int retired_late = 0;
  phase_e phase;
  phase_cfg_t pc;
  rng_t rng;
  bit stop_traffic = 1'b0;
  int retired_since_free[NumSlots][NumPos];  // late quads retired at the position, not yet done

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("%0t ERROR: %s", $time, what);
    end
  endfunction

  function automatic logic state_is_late(input quad_state_t st);
    return st.shader.discards | st.shader.writes_depth | st.shader.early_z_off;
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

  // A quad of the given lane at one of the phase's positions
  function automatic quad_t make_quad(input int lane, input int id);
    quad_t q;
    int index;
    int x;
    int y;
    q = '0;
    index = draw(0, pc.num_positions - 1);
    x = lane + NumLanes * (index % 2);
    y = index / 2;
    if (phase == PH_DISCARD_FIRST) begin
      x = lane;
      y = 0;
    end
    q.slot = slot_t'(draw(0, NumSlots - 1));
    q.ctx  = ctx_t'(draw(0, NumContexts - 1));
    if (phase == PH_DISCARD_FIRST) q.ctx = '0;
    q.tx = 8'(draw(0, 255));
    q.ty = 8'(draw(0, 255));
    q.qx = 4'(x);
    q.qy = 4'(y);
    do q.coverage = 16'(word32()); while (q.coverage == '0);
    q.prim_id = 24'(word32());
    q.z.c = 48'(id);
    q.z.x = 40'({word32(), word32()});
    q.z.y = 40'({word32(), word32()});
    q.iw.c = 48'({word32(), word32()});
    q.iw_exp = 8'(word32());
    q.st.zs = zs_state_t'({word32(), word32()});
    q.st.blend = blend_t'({word32(), word32(), word32()});
    q.st.shader = shader_state_t'({word32(), word32()});
    q.st.shader.discards = 1'b0;
    q.st.shader.writes_depth = 1'b0;
    q.st.shader.early_z_off = 1'b0;
    if (chance(pc.late_state_percent)) begin
      case (draw(
          0, 2
      ))
        0: q.st.shader.discards = 1'b1;
        1: q.st.shader.writes_depth = 1'b1;
        default: q.st.shader.early_z_off = 1'b1;
      endcase
    end
    // Discarding quads alternate with early quads at one position
    if (phase == PH_DISCARD_FIRST) begin
      q.st.shader.discards = (id % 2 == 1);
      q.slot = '0;
    end
    return q;
  endfunction

  function automatic int pick_due(ref event_t list[$], input longint at);
    int candidates[$];
    int choice;
    for (int i = 0; i < list.size(); i++) begin
      if (list[i].due <= at) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    choice = candidates[draw(0, candidates.size()-1)];
    return choice;
  endfunction

  // OBSERVATION OF THE CLOCK THAT JUST ENDED
  task automatic observe();
    for (int l = 0; l < NumLanes; l++) begin
      // Submission
      if (quad_valid[l] && quad_ready[l]) begin
        int id;
        id = quad_held[l];
        recs[id].submit_time = now;
        pos_order[recs[id].q.slot][recs[id].pos].push_back(id);
        slot_quads[recs[id].q.slot]++;
        submitted++;
        quad_held[l] = 0;
      end

      // Allocation order and the early or late decision
      if (early_valid[l] && early_ready[l]) begin
        int id;
        int s;
        int p;
        bit must_late;
        bit must_early;
        id = int'(early[l].q.z.c);
        check(recs.exists(id), $sformatf("early quad %0d unknown", id));
        if (recs.exists(id)) begin
          s = recs[id].q.slot;
          p = recs[id].pos;
          check(early[l].q == recs[id].q, $sformatf("quad %0d payload changed", id));
          check(tag_owner[early[l].tag] == 0, $sformatf(
                "quad %0d got tag %0d still in flight", id, early[l].tag));
          tag_owner[early[l].tag] = id;
          // The model's pending count can only be lower than the DUT's at
          // allocation, by late completions since submission.
          must_late = recs[id].state_late || (late_pending[s][p] > 0);
          must_early = !recs[id].state_late && (late_pending[s][p] == 0) &&
              (last_done_time[s][p] < recs[id].submit_time - 2);
          if (must_late) begin
            check(early[l].late, $sformatf("quad %0d at (%0d, %0d) must be late", id, s, p));
          end
          if (must_early) begin
            check(!early[l].late, $sformatf("quad %0d at (%0d, %0d) must be early", id, s, p));
          end
          if (!recs[id].state_late && early[l].late && must_late) begin
            late_by_position++;
            if (retired_since_free[s][p] > 0) late_after_free++;
          end
          if (!recs[id].state_late && !early[l].late && must_early &&
              (last_done_time[s][p] > 0)) begin
            early_after_done++;
          end
          recs[id].late = early[l].late;
          if (early[l].late) begin
            late_pending[s][p]++;
            slot_late[s]++;
            ret_wait[l].push_back('{due: now + draw(1, pc.ret_lat_max), id: id});
          end else begin
            ezs_wait[l].push_back('{due: now + draw(0, pc.ezs_delay_max), id: id});
          end
        end
      end

      // Return accepted
      if (ret_valid[l] && ret_ready[l]) begin
        int id;
        id = ret_held[l];
        recs[id].returned = 1'b1;
        recs[id].ready_time = now;
        tag_owner[ret[l].tag] = 0;
        ret_held[l] = 0;
      end

      // Retirement
      if (late_valid[l] && late_ready[l]) begin
        int id;
        int s;
        int p;
        logic [15:0] expect_cov;
        id = int'(late[l].z.c);
        check(recs.exists(id), $sformatf("retired quad %0d unknown", id));
        if (recs.exists(id)) begin
          s = recs[id].q.slot;
          p = recs[id].pos;
          check(!recs[id].retired, $sformatf("quad %0d retired twice", id));
          check(pos_order[s][p].size() > 0 && pos_order[s][p][0] == id, $sformatf(
                "quad %0d retired out of order at (%0d, %0d)", id, s, p));
          if (pos_order[s][p].size() > 0 && pos_order[s][p][0] == id) begin
            void'(pos_order[s][p].pop_front());
          end
          check(recs[id].returned, $sformatf("quad %0d retired before its return", id));
          check(32'(l) == 32'(recs[id].q.qx) % NumLanes, $sformatf(
                "quad %0d retired on lane %0d", id, l));
          check(
              late[l].slot == recs[id].q.slot && late[l].ctx == recs[id].q.ctx &&
                late[l].qx == recs[id].q.qx && late[l].qy == recs[id].q.qy,
              $sformatf("quad %0d position fields", id));
          check(late[l].late == recs[id].late, $sformatf("quad %0d late flag", id));
          check(late[l].z == recs[id].q.z && late[l].st == recs[id].q.st, $sformatf(
                "quad %0d plane or state", id));
          if (recs[id].noop) begin
            expect_cov = '0;
          end else begin
            expect_cov = (recs[id].late ? recs[id].q.coverage : recs[id].ezs_cov) &
                ~recs[id].discard;
            check(late[l].color == recs[id].color && late[l].depth == recs[id].depth, $sformatf(
                  "quad %0d color or depth", id));
          end
          check(late[l].coverage == expect_cov, $sformatf(
                "quad %0d coverage %h, expected %h", id, late[l].coverage, expect_cov));
          // Halt may change while a quad waits in the output queue
          if (halt_change[recs[id].q.ctx] < recs[id].ready_time) begin
            check(late[l].kill == ctx_halt[recs[id].q.ctx], $sformatf("quad %0d kill", id));
          end
          if (late[l].kill) kills++;
          recs[id].retired = 1'b1;
          retired_count++;
          slot_quads[s]--;
          slot_uncommitted[s]++;
          commit_wait[l].push_back('{due: now + draw(0, pc.commit_delay_max), id: id});
          if (recs[id].late) begin
            retired_late++;
            retired_since_free[s][p]++;
            done_wait[l].push_back('{due: now + draw(pc.done_delay_min, pc.done_delay_max), id: id
                                   });
          end
        end
      end
    end
  endtask

  // SLOT IDLE
  task automatic check_idle();
    for (int s = 0; s < NumSlots; s++) begin
      int pending;
      pending = slot_quads[s] + slot_late[s] + slot_uncommitted[s];
      if (slot_idle[s]) begin
        check(pending == 0, $sformatf(
              "slot %0d idle with %0d quads, %0d late, %0d uncommitted",
              s,
              slot_quads[s],
              slot_late[s],
              slot_uncommitted[s]
              ));
      end
      idle_run[s] = (pending == 0) ? idle_run[s] + 1 : 0;
      if (idle_run[s] > IdleSettle) begin
        check(slot_idle[s], $sformatf("slot %0d not idle with nothing pending", s));
      end
    end
  endtask

  // DRIVING THE NEXT CLOCK
  // Next values of the driven ports, applied together at the end of each clock
  logic [NumLanes-1:0] quad_valid_n;
  quad_t [NumLanes-1:0] quad_n;
  logic [NumLanes-1:0] early_ready_n;
  logic [NumLanes-1:0] late_ready_n;
  logic [NumLanes-1:0] ezs_valid_n;
  tag_t [NumLanes-1:0] ezs_tag_n;
  logic [NumLanes-1:0][15:0] ezs_cov_n;
  logic [NumLanes-1:0] ret_valid_n;
  shader_ret_t [NumLanes-1:0] ret_n;
  logic [NumLanes-1:0] late_done_valid_n;
  slot_t [NumLanes-1:0] late_done_slot_n;
  logic [NumLanes-1:0][3:0] late_done_qx_n;
  logic [NumLanes-1:0][3:0] late_done_qy_n;
  logic [NumLanes-1:0] commit_valid_n;
  slot_t [NumLanes-1:0] commit_slot_n;

  task automatic drive();
    quad_valid_n = quad_valid;
    quad_n = quad;
    early_ready_n = early_ready;
    late_ready_n = late_ready;
    ezs_valid_n = ezs_valid;
    ezs_tag_n = ezs_tag;
    ezs_cov_n = ezs_cov;
    ret_valid_n = ret_valid;
    ret_n = ret;
    late_done_valid_n = late_done_valid;
    late_done_slot_n = late_done_slot;
    late_done_qx_n = late_done_qx;
    late_done_qy_n = late_done_qy;
    commit_valid_n = commit_valid;
    commit_slot_n = commit_slot;
    for (int l = 0; l < NumLanes; l++) begin
      int index;

      // Quads
      if (quad_held[l] == 0) begin
        quad_valid_n[l] = 1'b0;
        if (!stop_traffic && chance(pc.quad_percent)) begin
          int   id;
          rec_t r;
          id = next_id++;
          r = '{default: '0};
          r.q = make_quad(l, id);
          r.lane = l;
          r.pos = 16 * int'(r.q.qy) + int'(r.q.qx);
          r.state_late = state_is_late(r.q.st);
          recs[id] = r;
          quad_held[l] = id;
          quad_valid_n[l] = 1'b1;
          quad_n[l] = r.q;
        end
      end

      early_ready_n[l] = chance(pc.early_ready_percent);
      late_ready_n[l] = chance(pc.late_ready_percent);

      // Early test results, at most one per clock
      ezs_valid_n[l] = 1'b0;
      index = pick_due(ezs_wait[l], now);
      if (index >= 0) begin
        int id;
        logic [15:0] cov;
        id = ezs_wait[l][index].id;
        ezs_wait[l].delete(index);
        cov = chance(pc.noop_percent) ? '0 : (recs[id].q.coverage & 16'(word32()));
        recs[id].ezs_cov = cov;
        ezs_valid_n[l] = 1'b1;
        ezs_tag_n[l] = find_tag(id);
        ezs_cov_n[l] = cov;
        if (cov == '0) begin
          recs[id].noop = 1'b1;
          recs[id].returned = 1'b1;
          recs[id].ready_time = now;
          tag_owner[find_tag(id)] = 0;
          noops++;
        end else begin
          ret_wait[l].push_back('{due: now + draw(0, pc.ret_lat_max), id: id});
        end
      end

      // Shader returns in any order
      if (ret_held[l] == 0) begin
        ret_valid_n[l] = 1'b0;
        index = pick_due(ret_wait[l], now);
        if (index >= 0) begin
          int id;
          shader_ret_t r;
          id = ret_wait[l][index].id;
          ret_wait[l].delete(index);
          r.tag = find_tag(id);
          for (int i = 0; i < 16; i++) r.color[i] = {word32(), word32()};
          for (int i = 0; i < 4; i++) r.depth[i] = 24'(word32());
          r.discard = chance(30) ? 16'(word32()) : '0;
          if (chance(5)) r.discard = '1;
          recs[id].discard = r.discard;
          recs[id].color = r.color;
          recs[id].depth = r.depth;
          ret_held[l] = id;
          ret_valid_n[l] = 1'b1;
          ret_n[l] = r;
        end
      end

      // Late writes reaching the plane
      late_done_valid_n[l] = 1'b0;
      index = pick_due(done_wait[l], now);
      if (index >= 0) begin
        int id;
        int s;
        int p;
        id = done_wait[l][index].id;
        done_wait[l].delete(index);
        s = recs[id].q.slot;
        p = recs[id].pos;
        late_pending[s][p]--;
        retired_since_free[s][p]--;
        last_done_time[s][p] = now;
        slot_late[s]--;
        late_done_valid_n[l] = 1'b1;
        late_done_slot_n[l] = recs[id].q.slot;
        late_done_qx_n[l] = recs[id].q.qx;
        late_done_qy_n[l] = recs[id].q.qy;
      end

      // Commits from the color path
      commit_valid_n[l] = 1'b0;
      index = pick_due(commit_wait[l], now);
      if (index >= 0) begin
        int id;
        id = commit_wait[l][index].id;
        commit_wait[l].delete(index);
        slot_uncommitted[recs[id].q.slot]--;
        commit_valid_n[l] = 1'b1;
        commit_slot_n[l]  = recs[id].q.slot;
      end
    end
    quad_valid <= quad_valid_n;
    quad <= quad_n;
    early_ready <= early_ready_n;
    late_ready <= late_ready_n;
    ezs_valid <= ezs_valid_n;
    ezs_tag <= ezs_tag_n;
    ezs_cov <= ezs_cov_n;
    ret_valid <= ret_valid_n;
    ret <= ret_n;
    late_done_valid <= late_done_valid_n;
    late_done_slot <= late_done_slot_n;
    late_done_qx <= late_done_qx_n;
    late_done_qy <= late_done_qy_n;
    commit_valid <= commit_valid_n;
    commit_slot <= commit_slot_n;
  endtask

  function automatic tag_t find_tag(input int id);
    for (int t = 0; t < 256; t++) begin
      if (tag_owner[t] == id) return tag_t'(t);
    end
    return '0;
  endfunction

  function automatic phase_cfg_t phase_config(input phase_e ph);
    phase_cfg_t c;
    c = '{
        quad_percent: 80,
        late_state_percent: 25,
        early_ready_percent: 80,
        late_ready_percent: 80,
        noop_percent: 15,
        ret_lat_max: 500,
        ezs_delay_max: 8,
        done_delay_min: 0,
        done_delay_max: 60,
        commit_delay_max: 40,
        num_positions: 6,
        quota_max: 256,
        cycles: 20000
    };
    case (ph)
      PH_DISCARD_FIRST: begin
        c.quad_percent = 100;
        c.ret_lat_max = 3;
        c.ezs_delay_max = 1;
        c.noop_percent = 0;
        c.done_delay_min = 5;
        c.done_delay_max = 40;
        c.quota_max = 1;
        c.num_positions = 1;
        c.cycles = 4000;
      end
      PH_CONGESTED: begin
        c.early_ready_percent = 35;
        c.late_ready_percent = 30;
        c.quota_max = 6;
        c.ret_lat_max = 60;
        c.num_positions = 2;
        c.done_delay_max = 200;
        c.commit_delay_max = 200;
        c.cycles = 15000;
      end
      PH_RANDOM: begin
        c.late_state_percent = 8;
        c.num_positions = 16;
        c.done_delay_max = 30;
      end
      PH_HALT: begin
        c.num_positions = 8;
        c.late_state_percent = 50;
        c.cycles = 10000;
      end
      default: ;
    endcase
    return c;
  endfunction

  task automatic set_quotas();
    ctx_cfg_t [NumContexts-1:0] next_cfg;
    next_cfg = cfg;
    for (int c = 0; c < NumContexts; c++) begin
      next_cfg[c].quad_quota = 9'(draw(1, pc.quota_max));
    end
    cfg <= next_cfg;
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    longint start;
    seed = run_seed();
    rng  = rng_seed(seed, 32'h0DE5);
    $display("tb_chr_order: seed %0d, %0d lanes", seed, NumLanes);

    cfg = '0;
    ctx_halt = '0;
    quad_valid = '0;
    quad = '0;
    early_ready = '0;
    ezs_valid = '0;
    ezs_tag = '0;
    ezs_cov = '0;
    ret_valid = '0;
    ret = '0;
    late_ready = '0;
    late_done_valid = '0;
    late_done_slot = '0;
    late_done_qx = '0;
    late_done_qy = '0;
    commit_valid = '0;
    commit_slot = '0;
    for (int t = 0; t < 256; t++) tag_owner[t] = 0;
    for (int s = 0; s < NumSlots; s++) begin
      slot_quads[s] = 0;
      slot_late[s] = 0;
      slot_uncommitted[s] = 0;
      idle_run[s] = 0;
      for (int p = 0; p < NumPos; p++) begin
        late_pending[s][p] = 0;
        last_done_time[s][p] = 0;
        retired_since_free[s][p] = 0;
      end
    end
    for (int c = 0; c < NumContexts; c++) halt_change[c] = 0;
    for (int l = 0; l < NumLanes; l++) begin
      ret_held[l]  = 0;
      quad_held[l] = 0;
    end

    phase = PH_DISCARD_FIRST;
    pc = phase_config(phase);
    set_quotas();
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);

    for (int ph = PH_DISCARD_FIRST; ph <= PH_DRAIN; ph++) begin
      phase = phase_e'(ph);
      if (phase != PH_DRAIN) pc = phase_config(phase);
      stop_traffic = (phase == PH_DRAIN);
      set_quotas();
      start = now;
      while (1) begin
        @(posedge clk_i);
        now++;
        check_idle();
        observe();
        if (phase == PH_HALT && chance(1)) begin
          int c;
          c = draw(0, NumContexts - 1);
          ctx_halt[c] <= !ctx_halt[c];
          halt_change[c] = now;
        end
        if (phase != PH_DISCARD_FIRST && phase != PH_DRAIN && chance(1) && chance(20)) set_quotas();
        drive();
        if (phase == PH_DRAIN) begin
          if (retired_count == submitted && quad_held.sum() == 0 &&
              slot_late.sum() == 0 && slot_uncommitted.sum() == 0 &&
              (now - start) > 2 * IdleSettle) begin
            break;
          end
          if ((now - start) > DrainLimit) begin
            check(1'b0, $sformatf(
                  "drain did not finish: held %0d, late %0d, uncommitted %0d",
                  quad_held.sum(),
                  slot_late.sum(),
                  slot_uncommitted.sum()
                  ));
            break;
          end
        end else if ((now - start) >= pc.cycles) begin
          break;
        end
      end
      $display("tb_chr_order: phase %0d ends at clock %0d, %0d submitted, %0d retired", ph, now,
               submitted, retired_count);
    end

    // Final state
    repeat (IdleSettle + 2) begin
      @(posedge clk_i);
      now++;
      check_idle();
      observe();
      drive();
    end
    for (int s = 0; s < NumSlots; s++) begin
      check(slot_idle[s], $sformatf("slot %0d not idle at the end", s));
    end
    foreach (recs[id]) begin
      if (recs[id].submit_time > 0) begin
        check(recs[id].retired, $sformatf("quad %0d never retired", id));
      end
    end
    check(retired_count == submitted, "retired count differs from submitted count");
    check(submitted > 1000, "too little traffic");
    check(late_after_free > 0, "no early-state quad followed a retired, pending late quad");
    check(early_after_done > 0, "no early-state quad followed a completed late quad");
    check(noops > 0, "no quad was emptied by the early test");
    check(kills > 0, "no quad retired with kill");
    $display(
        "tb_chr_order: %0d quads, %0d late, %0d late by position (%0d after retirement), %0d no-ops, %0d killed",
        submitted, retired_late, late_by_position, late_after_free, noops, kills);
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_chr_order failed");
    $finish;
  end

endmodule
