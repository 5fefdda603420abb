// Depth and stencil test and update of one lane, before dispatch and at retirement.
module chr_zs
  import chr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // EARLY PATH
    input  logic                early_valid_i,
    output logic                early_ready_o,
    input  tagged_quad_t        early_i,
    output logic                disp_valid_o,
    input  logic                disp_ready_i,
    output tagged_quad_t        disp_o,
    output logic                ezs_valid_o,
    output tag_t                ezs_tag_o,
    output logic         [15:0] ezs_cov_o,

    // LATE PATH
    input  logic          late_valid_i,
    output logic          late_ready_o,
    input  retire_t       late_i,
    output logic          rop_valid_o,
    input  logic          rop_ready_i,
    output retire_t       rop_o,
    output logic          late_done_valid_o,
    output slot_t         late_done_slot_o,
    output logic    [3:0] late_done_qx_o,
    output logic    [3:0] late_done_qy_o,

    // DEPTH PLANE
    output logic      zrd_valid_o,
    output plane_rd_t zrd_o,
    input  word_t     zrd_data_i,
    output logic      zwr_valid_o,
    output plane_wr_t zwr_o,

    // HIZ RELEASE, EARLY THEN LATE
    output logic     [1:0] hiz_upd_valid_o,
    output hiz_upd_t [1:0] hiz_upd_o
);

  `include "chr_assert.svh"

  localparam int unsigned QueueDepth = 8;
  localparam depth_t DepthMax = '1;
  localparam depth_t DepthMin = '0;

  typedef struct packed {
    logic             late;          // from the retirement path
    logic             kill;
    logic access;                    // reads the plane and may write it
    slot_t            slot;
    logic [3:0]       qx;
    logic [3:0]       qy;
    tag_t             tag;
    logic [15:0]      coverage;
    zs_state_t        zs;
    logic             shader_depth;
    logic [3:0][23:0] depth;
    logic             rel_raise;
    logic             rel_lower;
  } op_t;

  typedef struct packed {
    logic        drop;
    logic        replace;
    logic [15:0] coverage;
  } result_t;

  // HELPERS
  function automatic logic compare(input cmp_func_e func, input logic [23:0] a,
                                   input logic [23:0] b);
    case (func)
      CMP_NEVER:    return 1'b0;
      CMP_LESS:     return a < b;
      CMP_EQUAL:    return a == b;
      CMP_LEQUAL:   return a <= b;
      CMP_GREATER:  return a > b;
      CMP_NOTEQUAL: return a != b;
      CMP_GEQUAL:   return a >= b;
      default:      return 1'b1;
    endcase
  endfunction

  function automatic logic [7:0] stencil_apply(input stencil_op_e op, input logic [7:0] value,
                                               input logic [7:0] ref_value);
    case (op)
      SOP_KEEP:      return value;
      SOP_ZERO:      return 8'd0;
      SOP_REPLACE:   return ref_value;
      SOP_INCR:      return (value == 8'hFF) ? value : value + 8'd1;
      SOP_DECR:      return (value == 8'h00) ? value : value - 8'd1;
      SOP_INVERT:    return ~value;
      SOP_INCR_WRAP: return value + 8'd1;
      default:       return value - 8'd1;
    endcase
  endfunction

  // The four-way folds compare every pair at once and then select, so a
  // stage holds a single compare. Ties go to the lower index.
  function automatic depth_t pick4(input depth_t [3:0] value, input logic [3:0][3:0] beats);
    depth_t picked;
    picked = '0;
    for (int unsigned index = 0; index < 4; index++) begin
      logic wins;
      wins = 1'b1;
      for (int unsigned other = 0; other < 4; other++) begin
        if (other < index && !beats[index][other]) begin
          wins = 1'b0;
        end
        if (other > index && beats[other][index]) begin
          wins = 1'b0;
        end
      end
      picked = picked | (wins ? value[index] : '0);
    end
    return picked;
  endfunction

  function automatic depth_t min4(input depth_t [3:0] value);
    logic [3:0][3:0] beats;  // beats[i][j]: value i is strictly below value j
    beats = '0;
    for (int unsigned index = 0; index < 4; index++) begin
      for (int unsigned other = 0; other < index; other++) begin
        beats[index][other] = value[index] < value[other];
        beats[other][index] = !beats[index][other];
      end
    end
    return pick4(value, beats);
  endfunction

  function automatic depth_t max4(input depth_t [3:0] value);
    logic [3:0][3:0] beats;  // beats[i][j]: value i is strictly above value j
    beats = '0;
    for (int unsigned index = 0; index < 4; index++) begin
      for (int unsigned other = 0; other < index; other++) begin
        beats[index][other] = value[index] > value[other];
        beats[other][index] = !beats[index][other];
      end
    end
    return pick4(value, beats);
  endfunction

  // ADMISSION
  // Retirement takes the plane port first. Quads that pass a path untouched
  // never use the port, so they are not held back by the other path.
  logic early_queue_ready;
  logic late_queue_ready;
  logic late_take;
  logic late_port;
  logic early_take;
  logic early_port;

  assign late_ready_o = late_queue_ready;
  assign late_take = late_valid_i && late_ready_o;
  assign late_port = late_take && late_i.late;

  // Qualify the late-flag test with the valid, so the ready stays known
  // while no quad is offered.
  assign early_ready_o = early_queue_ready && !(early_valid_i && !early_i.late && late_port);
  assign early_take = early_valid_i && early_ready_o;
  assign early_port = early_take && !early_i.late;

  // Datapath entry
  op_t    entry_op;
  plane_t entry_plane;

  always_comb begin
    entry_op = '0;
    entry_plane = '0;
    if (late_port) begin
      entry_op.late = 1'b1;
      entry_op.kill = late_i.kill;
      entry_op.access = !late_i.kill && (late_i.st.zs.z_test || late_i.st.zs.stencil_test);
      entry_op.slot = late_i.slot;
      entry_op.qx = late_i.qx;
      entry_op.qy = late_i.qy;
      entry_op.coverage = late_i.kill ? '0 : late_i.coverage;
      entry_op.zs = late_i.st.zs;
      entry_op.shader_depth = late_i.st.shader.writes_depth;
      entry_op.depth = late_i.depth;
      entry_op.rel_raise = depth_may_raise(late_i.st);
      entry_op.rel_lower = depth_may_lower(late_i.st);
      entry_plane = late_i.z;
    end else begin
      entry_op.access = early_i.q.st.zs.z_test || early_i.q.st.zs.stencil_test;
      entry_op.slot = early_i.q.slot;
      entry_op.qx = early_i.q.qx;
      entry_op.qy = early_i.q.qy;
      entry_op.tag = early_i.tag;
      entry_op.coverage = early_i.q.coverage;
      entry_op.zs = early_i.q.st.zs;
      entry_op.rel_raise = depth_may_raise(early_i.q.st);
      entry_op.rel_lower = depth_may_lower(early_i.q.st);
      entry_plane = early_i.q.z;
    end
  end

  // PATH SEQUENCES
  // Each path keeps its order through a shift register of (valid, tested)
  // flags that runs beside the shared datapath up to stage 5.
  localparam int unsigned SeqStages = 5;

  logic [SeqStages-1:0] early_seq_valid_d;
  logic [SeqStages-1:0] early_seq_valid_q;
  logic [SeqStages-1:0] early_seq_test_d;
  logic [SeqStages-1:0] early_seq_test_q;
  logic [SeqStages-1:0] late_seq_valid_d;
  logic [SeqStages-1:0] late_seq_valid_q;
  logic [SeqStages-1:0] late_seq_test_d;
  logic [SeqStages-1:0] late_seq_test_q;

  assign early_seq_valid_d = {early_seq_valid_q[SeqStages-2:0], early_take};
  assign early_seq_test_d  = {early_seq_test_q[SeqStages-2:0], early_port};
  assign late_seq_valid_d  = {late_seq_valid_q[SeqStages-2:0], late_take};
  assign late_seq_test_d   = {late_seq_test_q[SeqStages-2:0], late_port};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_seq_valid_q <= '0;
      early_seq_test_q  <= '0;
      late_seq_valid_q  <= '0;
      late_seq_test_q   <= '0;
    end else begin
      early_seq_valid_q <= early_seq_valid_d;
      early_seq_test_q  <= early_seq_test_d;
      late_seq_valid_q  <= late_seq_valid_d;
      late_seq_test_q   <= late_seq_test_d;
    end
  end

  // STAGE 1: PLANE READ, CORNER PRODUCTS
  logic   s1_valid_d;
  logic   s1_valid_q;
  op_t    s1_op_q;
  plane_t s1_plane_q;

  assign s1_valid_d = late_port || early_port;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s1_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_op_q    <= entry_op;
    s1_plane_q <= entry_plane;
  end

  assign zrd_valid_o = s1_valid_q && s1_op_q.access;
  assign zrd_o.slot  = s1_op_q.slot;
  assign zrd_o.word  = quad_word(s1_op_q.qx, s1_op_q.qy);

  op_t  s2_op_q;
  logic s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_op_q <= s1_op_q;
  end

  // STAGES 1 TO 3: PLANE AT THE SAMPLES
  op_t           s3_op_q;
  logic          s3_valid_q;
  depth_t [15:0] plane_depth;

  chr_zs_eval u_eval (
      .clk_i  (clk_i),
      .plane_i(s1_plane_q),
      .qx_i   (s1_op_q.qx),
      .qy_i   (s1_op_q.qy),
      .depth_o(plane_depth)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_op_q <= s2_op_q;
  end

  // FORWARDING STATE
  // A write issued in stage 5 reaches reads issued on later clocks only, so
  // the four ops ahead of a read supply its data when they hit its word.
  logic s5_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // synthesis drops the state fields after the test
  op_t s5_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t s5_word_q;
  logic s6_fwd_q;
  slot_t s6_slot_q;
  logic [3:0] s6_qx_q;
  logic [3:0] s6_qy_q;
  word_t s6_word_q;
  word_t s7_word_q;
  logic s4_valid_q;
  op_t s4_op_q;

  function automatic logic same_word(input logic a_access, input logic b_access,
                                     input logic [8:0] a_key, input logic [8:0] b_key);
    return a_access && b_access && (a_key == b_key);
  endfunction

  function automatic logic [8:0] key(input slot_t slot, input logic [3:0] qx, input logic [3:0] qy);
    return 9'({slot, qy, qx});
  endfunction

  // Match flags for stage 3 (ops two to four ahead) and stage 4 (one ahead)
  logic [3:1] s3_hit_d;
  logic [3:1] s3_hit_q;
  logic       s4_hit_d;
  logic       s4_hit_q;

  assign s3_hit_d[1] = s2_valid_q && s4_valid_q && same_word(
      s2_op_q.access,
      s4_op_q.access,
      key(
          s2_op_q.slot, s2_op_q.qx, s2_op_q.qy
      ),
      key(
          s4_op_q.slot, s4_op_q.qx, s4_op_q.qy)
  );
  assign s3_hit_d[2] = s2_valid_q && s5_valid_q && same_word(
      s2_op_q.access,
      s5_op_q.access,
      key(
          s2_op_q.slot, s2_op_q.qx, s2_op_q.qy
      ),
      key(
          s5_op_q.slot, s5_op_q.qx, s5_op_q.qy)
  );
  assign s3_hit_d[3] = s2_valid_q && same_word(
      s2_op_q.access,
      s6_fwd_q,
      key(
          s2_op_q.slot, s2_op_q.qx, s2_op_q.qy
      ),
      key(
          s6_slot_q, s6_qx_q, s6_qy_q)
  );
  assign s4_hit_d = s3_valid_q && s4_valid_q && same_word(
      s3_op_q.access,
      s4_op_q.access,
      key(
          s3_op_q.slot, s3_op_q.qx, s3_op_q.qy
      ),
      key(
          s4_op_q.slot, s4_op_q.qx, s4_op_q.qy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_hit_q <= '0;
      s4_hit_q <= 1'b0;
    end else begin
      s3_hit_q <= s3_hit_d;
      s4_hit_q <= s4_hit_d;
    end
  end

  // STAGE 3: FRAGMENT DEPTHS, STORED WORD
  depth_t [15:0] s4_frag_d;
  depth_t [15:0] s4_frag_q;
  word_t         s4_old_d;
  word_t         s4_old_q;

  for (genvar sample = 0; sample < SamplesPerQuad; sample ++) begin : g_depth
    assign s4_frag_d[sample] = s3_op_q.shader_depth ? s3_op_q.depth[sample/4] : plane_depth[sample];
  end

  always_comb begin
    if (s3_hit_q[1]) begin
      s4_old_d = s5_word_q;
    end else if (s3_hit_q[2]) begin
      s4_old_d = s6_word_q;
    end else if (s3_hit_q[3]) begin
      s4_old_d = s7_word_q;
    end else begin
      s4_old_d = zrd_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_frag_q <= s4_frag_d;
    s4_old_q  <= s4_old_d;
    s4_op_q   <= s3_op_q;
  end

  // STAGE 4: TESTS AND OPERATIONS
  word_t         stored;
  word_t         s5_word_d;
  logic   [15:0] s5_survive_d;
  logic   [15:0] s5_survive_q;
  logic   [15:0] s5_written_d;
  logic   [15:0] s5_written_q;
  logic   [15:0] sample_changed;
  logic          s5_changed_q;
  depth_t [15:0] s5_frag_q;

  assign stored = s4_hit_q ? s5_word_q : s4_old_q;

  for (genvar sample = 0; sample < SamplesPerQuad; sample ++) begin : g_test
    zs_state_t         st;
    logic        [7:0] stencil;
    depth_t            depth;
    logic              covered;
    logic              stencil_pass;
    logic              depth_pass;
    stencil_op_e       op;
    logic        [7:0] stencil_new;

    assign st = s4_op_q.zs;
    assign stencil = stored[32*sample+24+:8];
    assign depth = stored[32*sample+:24];
    assign covered = s4_op_q.coverage[sample];

    assign stencil_pass = !st.stencil_test || compare(
        st.face.func, 24'(st.face.ref_value & st.face.read_mask), 24'(stencil & st.face.read_mask)
    );
    assign depth_pass = !st.z_test || compare(st.z_func, s4_frag_q[sample], depth);

    always_comb begin
      if (!stencil_pass) begin
        op = st.face.sfail;
      end else if (!depth_pass) begin
        op = st.face.zfail;
      end else begin
        op = st.face.zpass;
      end
    end

    assign stencil_new = (covered && st.stencil_test) ?
        ((stencil & ~st.face.write_mask) |
         (stencil_apply(
        op, stencil, st.face.ref_value
    ) & st.face.write_mask)) : stencil;

    assign s5_written_d[sample] = covered && stencil_pass && depth_pass && st.z_test && st.z_write;
    assign s5_survive_d[sample] = covered && stencil_pass && depth_pass;
    assign s5_word_d[32*sample+:32] = {
      stencil_new, s5_written_d[sample] ? s4_frag_q[sample] : depth
    };
    assign sample_changed[sample] = (s5_word_d[32*sample+:32] != stored[32*sample+:32]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_op_q      <= s4_op_q;
    s5_word_q    <= s5_word_d;
    s5_survive_q <= s4_op_q.access ? s5_survive_d : s4_op_q.coverage;
    s5_written_q <= s4_op_q.access ? s5_written_d : '0;
    s5_changed_q <= |sample_changed;
    s5_frag_q    <= s4_frag_q;
  end

  // STAGE 5: PLANE WRITE AND RESULTS
  assign zwr_valid_o = s5_valid_q && s5_op_q.access && s5_changed_q;
  assign zwr_o.slot = s5_op_q.slot;
  assign zwr_o.word = quad_word(s5_op_q.qx, s5_op_q.qy);
  assign zwr_o.data = s5_word_q;

  assign late_done_valid_o = s5_valid_q && s5_op_q.late;
  assign late_done_slot_o = s5_op_q.slot;
  assign late_done_qx_o = s5_op_q.qx;
  assign late_done_qy_o = s5_op_q.qy;

  assign ezs_valid_o = s5_valid_q && !s5_op_q.late;
  assign ezs_tag_o = s5_op_q.tag;
  assign ezs_cov_o = s5_survive_q;

  logic s6_fwd_d;

  assign s6_fwd_d = s5_valid_q && s5_op_q.access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_fwd_q <= 1'b0;
    end else begin
      s6_fwd_q <= s6_fwd_d;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_slot_q <= s5_op_q.slot;
    s6_qx_q   <= s5_op_q.qx;
    s6_qy_q   <= s5_op_q.qy;
    s6_word_q <= s5_word_q;
    s7_word_q <= s6_word_q;
  end

  // HIZ BOUNDS
  // The written depths fold in two stages, sixteen to four and four to one.
  typedef struct packed {
    logic   valid;
    logic   late;
    slot_t  slot;
    block_t block;
    logic   rel_raise;
    logic   rel_lower;
  } hiz_op_t;

  hiz_op_t       s6_hiz_d;
  hiz_op_t       s6_hiz_q;
  hiz_op_t       s7_hiz_q;
  depth_t  [3:0] s6_min_d;
  depth_t  [3:0] s6_min_q;
  depth_t  [3:0] s6_max_d;
  depth_t  [3:0] s6_max_q;
  logic    [3:0] s6_any_d;
  logic    [3:0] s6_any_q;
  depth_t        s7_min_d;
  depth_t        s7_min_q;
  depth_t        s7_max_d;
  depth_t        s7_max_q;
  logic          s7_any_d;
  logic          s7_any_q;

  assign s6_hiz_d.valid = s5_valid_q && (s5_op_q.rel_raise || s5_op_q.rel_lower);
  assign s6_hiz_d.late = s5_op_q.late;
  assign s6_hiz_d.slot = s5_op_q.slot;
  assign s6_hiz_d.block = quad_block(s5_op_q.qx, s5_op_q.qy);
  assign s6_hiz_d.rel_raise = s5_op_q.rel_raise;
  assign s6_hiz_d.rel_lower = s5_op_q.rel_lower;

  // Unwritten samples enter as the identity of each fold, and both folds
  // are balanced trees to keep them at two compares a stage.
  depth_t [15:0] written_low;
  depth_t [15:0] written_high;

  for (genvar sample = 0; sample < SamplesPerQuad; sample ++) begin : g_written
    assign written_low[sample]  = s5_written_q[sample] ? s5_frag_q[sample] : DepthMax;
    assign written_high[sample] = s5_written_q[sample] ? s5_frag_q[sample] : DepthMin;
  end

  for (genvar group = 0; group < 4; group++) begin : g_fold
    assign s6_min_d[group] = min4(written_low[4*group+:4]);
    assign s6_max_d[group] = max4(written_high[4*group+:4]);
    assign s6_any_d[group] = |s5_written_q[4*group+:4];
  end

  // Groups without a write already hold the identities.
  assign s7_min_d = min4(s6_min_q);
  assign s7_max_d = max4(s6_max_q);
  assign s7_any_d = |s6_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_hiz_q <= '0;
      s7_hiz_q <= '0;
    end else begin
      s6_hiz_q <= s6_hiz_d;
      s7_hiz_q <= s6_hiz_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s6_min_q <= s6_min_d;
    s6_max_q <= s6_max_d;
    s6_any_q <= s6_any_d;
    s7_min_q <= s7_min_d;
    s7_max_q <= s7_max_d;
    s7_any_q <= s7_any_d;
  end

  for (genvar path = 0; path < 2; path++) begin : g_hiz
    assign hiz_upd_valid_o[path] = s7_hiz_q.valid && (s7_hiz_q.late == (path == 1));
    assign hiz_upd_o[path].slot = s7_hiz_q.slot;
    assign hiz_upd_o[path].block = s7_hiz_q.block;
    assign hiz_upd_o[path].written = s7_any_q;
    assign hiz_upd_o[path].zmin = s7_any_q ? s7_min_q : DepthMin;
    assign hiz_upd_o[path].zmax = s7_any_q ? s7_max_q : DepthMin;
    assign hiz_upd_o[path].rel_raise = s7_hiz_q.rel_raise;
    assign hiz_upd_o[path].rel_lower = s7_hiz_q.rel_lower;
  end

  // PATH QUEUES
  // Quads wait in a queue from admission and meet their result at its head.
  // Both queues hold more entries than the pipeline, so results never overflow.
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  logic                          early_queue_valid;
  logic                          early_queue_pop;
  tagged_quad_t                  early_queue_head;
  logic                          early_result_valid;
  logic                          early_result_ready;
  result_t                       early_result_push;
  result_t                       early_result_head;
  logic                          late_queue_valid;
  logic                          late_queue_pop;
  retire_t                       late_queue_head;
  logic                          late_result_valid;
  logic                          late_result_ready;
  result_t                       late_result_push;
  result_t                       late_result_head;
  logic                          late_out_valid;
  logic                          late_out_ready;
  retire_t                       late_out;
  /* verilator lint_off UNUSEDSIGNAL */  // occupancy outputs of the queues are not needed
  logic         [CountWidth-1:0] queue_count        [4];
  logic                          queue_full         [4];
  logic         [1:0]            rop_count;
  logic                          rop_full;
  /* verilator lint_on UNUSEDSIGNAL */

  chr_fifo #(
      .Width ($bits(tagged_quad_t)),
      .Depth (QueueDepth),
      .UseRam(1'b1)
  ) u_early_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(early_take),
      .push_ready_o(early_queue_ready),
      .push_data_i (early_i),
      .pop_valid_o (early_queue_valid),
      .pop_ready_i (early_queue_pop),
      .pop_data_o  (early_queue_head),
      .count_o     (queue_count[0]),
      .full_o      (queue_full[0])
  );

  assign early_result_push.drop = early_seq_test_q[SeqStages-1] && (s5_survive_q == '0);
  assign early_result_push.replace = early_seq_test_q[SeqStages-1];
  assign early_result_push.coverage = s5_survive_q;

  chr_fifo #(
      .Width($bits(result_t)),
      .Depth(QueueDepth)
  ) u_early_result (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(early_seq_valid_q[SeqStages-1]),
      .push_ready_o(early_result_ready),
      .push_data_i (early_result_push),
      .pop_valid_o (early_result_valid),
      .pop_ready_i (early_queue_pop),
      .pop_data_o  (early_result_head),
      .count_o     (queue_count[1]),
      .full_o      (queue_full[1])
  );

  assign disp_valid_o = early_queue_valid && early_result_valid && !early_result_head.drop;
  assign early_queue_pop = early_queue_valid && early_result_valid &&
      (early_result_head.drop || disp_ready_i);

  always_comb begin
    disp_o = early_queue_head;
    if (early_result_head.replace) begin
      disp_o.q.coverage = early_result_head.coverage;
    end
  end

  chr_fifo #(
      .Width ($bits(retire_t)),
      .Depth (QueueDepth),
      .UseRam(1'b1)
  ) u_late_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(late_take),
      .push_ready_o(late_queue_ready),
      .push_data_i (late_i),
      .pop_valid_o (late_queue_valid),
      .pop_ready_i (late_queue_pop),
      .pop_data_o  (late_queue_head),
      .count_o     (queue_count[2]),
      .full_o      (queue_full[2])
  );

  assign late_result_push.drop = 1'b0;
  assign late_result_push.replace = late_seq_test_q[SeqStages-1];
  assign late_result_push.coverage = s5_survive_q;

  chr_fifo #(
      .Width($bits(result_t)),
      .Depth(QueueDepth)
  ) u_late_result (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(late_seq_valid_q[SeqStages-1]),
      .push_ready_o(late_result_ready),
      .push_data_i (late_result_push),
      .pop_valid_o (late_result_valid),
      .pop_ready_i (late_queue_pop),
      .pop_data_o  (late_result_head),
      .count_o     (queue_count[3]),
      .full_o      (queue_full[3])
  );

  assign late_out_valid = late_queue_valid && late_result_valid;
  assign late_queue_pop = late_out_valid && late_out_ready;

  always_comb begin
    late_out = late_queue_head;
    if (late_result_head.replace) begin
      late_out.coverage = late_result_head.coverage;
    end
  end

  // ROP QUEUE
  // The ROP's ready depends on the quad that it is offered, so retired quads reach it
  // through a two-entry queue whose room is a register. The late queue and its results
  // are then popped without the ROP's ready.
  chr_fifo #(
      .Width($bits(retire_t)),
      .Depth(2)
  ) u_rop_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(late_out_valid),
      .push_ready_o(late_out_ready),
      .push_data_i (late_out),
      .pop_valid_o (rop_valid_o),
      .pop_ready_i (rop_ready_i),
      .pop_data_o  (rop_o),
      .count_o     (rop_count),
      .full_o      (rop_full)
  );

  // ASSERTIONS
  `CHR_ASSERT(early_payload_stable, early_valid_i && !early_ready_o |=> early_valid_i && $stable
                                    (early_i))
  `CHR_ASSERT(late_payload_stable, late_valid_i && !late_ready_o |=> late_valid_i && $stable(late_i
                                                                                                ))
  `CHR_ASSERT(disp_payload_stable, disp_valid_o && !disp_ready_i |=> disp_valid_o && $stable(disp_o
                                                                                                ))
  `CHR_ASSERT(rop_payload_stable, rop_valid_o && !rop_ready_i |=> rop_valid_o && $stable(rop_o))
  `CHR_ASSERT(one_datapath_entry, !(late_port && early_port))
  `CHR_ASSERT(datapath_matches_paths,
              s5_valid_q == (early_seq_test_q[SeqStages-1] || late_seq_test_q[SeqStages-1]))
  `CHR_ASSERT(datapath_path_flag, s5_valid_q |-> (s5_op_q.late == late_seq_test_q[SeqStages-1]))
  `CHR_ASSERT(early_result_room, early_seq_valid_q[SeqStages-1] |-> early_result_ready)
  `CHR_ASSERT(late_result_room, late_seq_valid_q[SeqStages-1] |-> late_result_ready)
  `CHR_ASSERT(early_result_has_quad, early_result_valid |-> early_queue_valid)
  `CHR_ASSERT(late_result_has_quad, late_result_valid |-> late_queue_valid)
  `CHR_ASSERT(late_never_drops, late_result_valid |-> !late_result_head.drop)
  `CHR_ASSERT(kill_never_writes, zwr_valid_o |-> !s5_op_q.kill)
  `CHR_ASSERT(survivors_are_covered, s5_valid_q |-> ((s5_survive_q & ~s5_op_q.coverage) == '0))
  `CHR_ASSERT(written_survive, s5_valid_q |-> ((s5_written_q & ~s5_survive_q) == '0))
  `CHR_ASSERT_KNOWN(early_valid_known, early_valid_i)
  `CHR_ASSERT_KNOWN(late_valid_known, late_valid_i)
  `CHR_ASSERT_KNOWN(disp_ready_known, disp_ready_i)
  `CHR_ASSERT_KNOWN(rop_ready_known, rop_ready_i)
  `CHR_ASSERT_KNOWN(early_ready_known, early_ready_o)
  `CHR_ASSERT_KNOWN(late_ready_known, late_ready_o)
  `CHR_ASSERT(plane_data_known, s3_valid_q && s3_op_q.access && !(|s3_hit_q) |-> !$isunknown
                                (zrd_data_i))
  `CHR_COVER(forward_one_ahead, s4_valid_q && s4_hit_q)
  `CHR_COVER(forward_two_ahead, s3_valid_q && s3_hit_q[1])
  `CHR_COVER(forward_four_ahead, s3_valid_q && s3_hit_q[3] && !s3_hit_q[1] && !s3_hit_q[2])
  `CHR_COVER(early_blocked_by_late, early_valid_i && !early_i.late && late_port)

endmodule
