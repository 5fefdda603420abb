// Proof harness for per-position retirement order of a small chr_order.
module chr_order_formal
  import chr_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,

    // Free choices of the environment
    input logic  quad_valid_i,
    input slot_t quad_slot_i,
    input logic  quad_qx_i,          // one of two positions
    input logic  quad_late_state_i,
    input logic  early_ready_i,
    input logic  ezs_valid_i,
    input tag_t  ezs_tag_i,
    input logic  ezs_empty_i,
    input logic  ret_valid_i,
    input tag_t  ret_tag_i,
    input logic  late_ready_i,
    input logic  late_done_valid_i,
    input slot_t late_done_slot_i,
    input logic  late_done_qx_i,
    input logic  commit_valid_i,
    input slot_t commit_slot_i
);

  localparam int unsigned TagBits = $clog2(Depth);
  localparam int unsigned NumPositions = 2;
  localparam int unsigned SeqBits = 4;  // above the quads one position can hold in flight
  localparam int unsigned WaitBits = 5;
  localparam logic [8:0] Quota = 9'(Depth);  // the quota only delays allocation

  // RESET
  // The first clock is in reset and every later one is not.
  logic started_q = 1'b0;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_ni = started_q;

  // DUT
  ctx_cfg_t [NumContexts-1:0] cfg;
  logic [NumLanes-1:0] quad_ready;
  quad_t [NumLanes-1:0] quad;
  logic [NumLanes-1:0] early_valid;
  tagged_quad_t [NumLanes-1:0] early;
  logic [NumLanes-1:0] ret_ready;
  shader_ret_t [NumLanes-1:0] ret;
  logic [NumLanes-1:0] late_valid;
  retire_t [NumLanes-1:0] late;
  logic [NumLanes-1:0][15:0] ezs_cov;
  logic [NumLanes-1:0][3:0] late_done_qx;
  logic [NumLanes-1:0][3:0] late_done_qy;
  logic [NumSlots-1:0] slot_idle;

  always_comb begin
    cfg = '0;
    for (int c = 0; c < NumContexts; c++) begin
      cfg[c].quad_quota = Quota;
    end
  end

  // The sequence number of a quad at its position rides in the z plane.
  logic [NumSlots-1:0][NumPositions-1:0][SeqBits-1:0] submit_seq_q;
  logic [NumSlots-1:0][NumPositions-1:0][SeqBits-1:0] retire_seq_q;

  always_comb begin
    quad = '0;
    quad[0].slot = quad_slot_i;
    quad[0].qx = {3'b000, quad_qx_i};
    quad[0].coverage = 16'hFFFF;
    quad[0].z.c = 48'(submit_seq_q[quad_slot_i][quad_qx_i]);
    quad[0].st.shader.discards = quad_late_state_i;
  end

  always_comb begin
    ret = '0;
    ret[0].tag = ret_tag_i;
  end

  assign ezs_cov[0] = ezs_empty_i ? 16'h0000 : 16'h0001;
  assign late_done_qx[0] = {3'b000, late_done_qx_i};
  assign late_done_qy[0] = 4'h0;

  chr_order #(
      .Depth       (Depth),
      .NumPositions(NumPositions)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .ctx_halt_i       ('0),
      .quad_valid_i     (quad_valid_i),
      .quad_ready_o     (quad_ready),
      .quad_i           (quad),
      .early_valid_o    (early_valid),
      .early_ready_i    (early_ready_i),
      .early_o          (early),
      .ezs_valid_i      (ezs_valid_i),
      .ezs_tag_i        (ezs_tag_i),
      .ezs_cov_i        (ezs_cov),
      .ret_valid_i      (ret_valid_i),
      .ret_ready_o      (ret_ready),
      .ret_i            (ret),
      .late_valid_o     (late_valid),
      .late_ready_i     (late_ready_i),
      .late_o           (late),
      .late_done_valid_i(late_done_valid_i),
      .late_done_slot_i (late_done_slot_i),
      .late_done_qx_i   (late_done_qx),
      .late_done_qy_i   (late_done_qy),
      .commit_valid_i   (commit_valid_i),
      .commit_slot_i    (commit_slot_i),
      .slot_idle_o      (slot_idle)
  );

  // ENVIRONMENT STATE
  logic submit;
  logic issue;
  logic retire;
  logic retire_pos;
  logic [Depth-1:0] issued_q;  // sent to the early test, not yet returned
  logic [Depth-1:0] late_tag_q;
  logic [Depth-1:0] tested_q;
  logic [Depth-1:0] shading_q;  // a return is owed
  logic [NumSlots-1:0][NumPositions-1:0][WaitBits-1:0] done_owed_q;
  logic [NumSlots-1:0][WaitBits-1:0] commit_owed_q;
  logic hold_q;
  slot_t hold_slot_q;
  logic hold_qx_q;
  logic hold_late_q;
  logic [Depth-1:0] used_q;  // tag issued before
  logic reused_q;  // a tag has been issued a second time

  assign submit = quad_valid_i && quad_ready[0];
  assign issue = early_valid[0] && early_ready_i;
  assign retire = late_valid[0] && late_ready_i;
  assign retire_pos = late[0].qx[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      submit_seq_q <= '0;
      retire_seq_q <= '0;
      issued_q <= '0;
      late_tag_q <= '0;
      tested_q <= '0;
      shading_q <= '0;
      done_owed_q <= '0;
      commit_owed_q <= '0;
      hold_q <= 1'b0;
      used_q <= '0;
      reused_q <= 1'b0;
    end else begin
      hold_q <= quad_valid_i && !quad_ready[0];
      hold_slot_q <= quad_slot_i;
      hold_qx_q <= quad_qx_i;
      hold_late_q <= quad_late_state_i;
      if (submit) begin
        submit_seq_q[quad_slot_i][quad_qx_i] <= submit_seq_q[quad_slot_i][quad_qx_i] + 1'b1;
      end
      if (issue) begin
        used_q[early[0].tag[TagBits-1:0]]     <= 1'b1;
        reused_q <= reused_q || used_q[early[0].tag[TagBits-1:0]];
        issued_q[early[0].tag[TagBits-1:0]]   <= 1'b1;
        late_tag_q[early[0].tag[TagBits-1:0]] <= early[0].late;
        tested_q[early[0].tag[TagBits-1:0]]   <= 1'b0;
        shading_q[early[0].tag[TagBits-1:0]]  <= early[0].late;
      end
      if (ezs_valid_i) begin
        tested_q[ezs_tag_i[TagBits-1:0]]  <= 1'b1;
        shading_q[ezs_tag_i[TagBits-1:0]] <= !ezs_empty_i;
        if (ezs_empty_i) begin
          issued_q[ezs_tag_i[TagBits-1:0]] <= 1'b0;
        end
      end
      if (ret_valid_i) begin
        shading_q[ret_tag_i[TagBits-1:0]] <= 1'b0;
        issued_q[ret_tag_i[TagBits-1:0]]  <= 1'b0;
      end
      if (retire) begin
        retire_seq_q[late[0].slot][retire_pos] <= retire_seq_q[late[0].slot][retire_pos] + 1'b1;
      end
      for (int s = 0; s < NumSlots; s++) begin
        for (int p = 0; p < NumPositions; p++) begin
          done_owed_q[s][p] <= done_owed_q[s][p] +
              WaitBits'(retire && late[0].late && (late[0].slot == slot_t'(s)) && (retire_pos == p)) -
              WaitBits'(late_done_valid_i && (late_done_slot_i == slot_t'(s)) &&
                        (late_done_qx_i == p));
        end
        commit_owed_q[s] <= commit_owed_q[s] + WaitBits'(retire && (late[0].slot == slot_t'(s))) -
            WaitBits'(commit_valid_i && (commit_slot_i == slot_t'(s)));
      end
    end
  end

  // ASSUMPTIONS
  always_comb begin
    if (rst_ni) begin
      // Quads hold while not accepted
      if (hold_q) begin
        assume (quad_valid_i && (quad_slot_i == hold_slot_q) &&
                (quad_qx_i == hold_qx_q) && (quad_late_state_i == hold_late_q));
      end
      // Early results only for issued early quads, once
      if (ezs_valid_i) begin
        assume ((ezs_tag_i[7:TagBits] == '0) && issued_q[ezs_tag_i[TagBits-1:0]] &&
                !late_tag_q[ezs_tag_i[TagBits-1:0]] && !tested_q[ezs_tag_i[TagBits-1:0]]);
      end
      // Returns only for quads sent to the shader, once, and not with their early result
      if (ret_valid_i) begin
        assume ((ret_tag_i[7:TagBits] == '0) && shading_q[ret_tag_i[TagBits-1:0]] && ret_ready[0]);
      end
      if (ret_valid_i && ezs_valid_i) begin
        assume (ret_tag_i != ezs_tag_i);
      end
      if (late_done_valid_i) begin
        assume (done_owed_q[late_done_slot_i][late_done_qx_i] != '0);
      end
      if (commit_valid_i) begin
        assume (commit_owed_q[commit_slot_i] != '0);
      end
    end else begin
      assume (!quad_valid_i && !ezs_valid_i && !ret_valid_i && !late_done_valid_i &&
              !commit_valid_i);
    end
  end

  // PROPERTIES
  // Every retirement is the oldest unretired quad of its position.
  always_comb begin
    if (rst_ni && retire) begin
      assert (late[0].z.c[SeqBits-1:0] == retire_seq_q[late[0].slot][retire_pos]);
      assert (retire_seq_q[late[0].slot][retire_pos] != submit_seq_q[late[0].slot][retire_pos]);
    end
  end

  // Reachability of the interesting orders
  always_comb begin
    if (rst_ni && retire) begin
      cover (late[0].z.c[SeqBits-1:0] == 4'd1);
      cover (late[0].z.c[SeqBits-1:0] == 4'd1 && late[0].late);
      cover ((retire_seq_q[late[0].slot][!retire_pos] != submit_seq_q[late[0].slot][!retire_pos]) &&
             (late[0].z.c[SeqBits-1:0] == 4'd0));
    end
    // Tag reuse: a tag issued again, and a retirement checked after that
    if (rst_ni && issue) begin
      cover (used_q[early[0].tag[TagBits-1:0]]);
    end
    if (rst_ni && retire) begin
      cover (reused_q);
    end
  end

  // The early or late flag follows the quad's state.
  always_comb begin
    if (rst_ni && issue && early[0].q.st.shader.discards) begin
      assert (early[0].late);
    end
  end

endmodule
