// Descriptor cache of a texture unit, with a fill per context, checks and level walks.
module chr_tex_addr_desc
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic  [NumContexts-1:0] invalidate_i,
    input logic  [NumContexts-1:0] exempt_i,
    input logic                    tex_pass_valid_i,
    input ctx_t                    tex_pass_ctx_i,
    input addr_t                   tex_pass_desc_i,

    // LOOKUP OF EACH CONTEXT'S OLDEST REQUEST
    input  logic [NumContexts-1:0]                   lookup_valid_i,
    input  logic [NumContexts-1:0][             7:0] lookup_index_i,
    output logic [NumContexts-1:0]                   hit_o,
    output logic [NumContexts-1:0][DescIdxWidth-1:0] entry_o,

    // ENTRY USE
    input  logic                    issue_i,    // a request takes issue_entry_i
    input  logic [DescIdxWidth-1:0] issue_entry_i,
    input  logic                    release_i,  // a request is done with release_entry_i
    input  logic [DescIdxWidth-1:0] release_entry_i,
    input  logic [DescIdxWidth-1:0] read_entry_i,
    output logic                    bad_o,
    output tex_desc_t               desc_o,

    // LEVEL TABLE WRITES
    output logic                               level_we_o,
    output logic [DescIdxWidth+LevelWidth-1:0] level_waddr_o,
    output logic [          LevelOffWidth-1:0] level_wdata_o,

    // DESCRIPTOR READ CLIENT
    output logic                          rd_req_valid_o,
    input  logic                          rd_req_ready_i,
    output mem_rd_req_t                   rd_req_o,
    input  logic                          rd_rsp_valid_i,
    output logic                          rd_rsp_ready_o,
    input  mem_rd_rsp_t                   rd_rsp_i,
    input  logic        [NumContexts-1:0] rd_room_i,       // the port takes a read of the context

    output fault_evt_t fault_o
);

  `include "chr_assert.svh"

  localparam int unsigned UseWidth = 6;  // requests in flight per entry
  localparam int unsigned WalkStages = 3;

  // Each context has a fill of its own up to its finish. The level walk and the fault output
  // are shared and taken in turn.
  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQ,
    ST_RSP,
    ST_WAIT,
    ST_CLAIM,
    ST_FINISH,
    ST_WALK,
    ST_DONE
  } state_e;

  // DESCRIPTOR TABLE BASES
  addr_t [NumContexts-1:0] table_d;
  addr_t [NumContexts-1:0] table_q;

  always_comb begin
    table_d = table_q;
    if (tex_pass_valid_i) begin
      table_d[tex_pass_ctx_i] = tex_pass_desc_i;
    end
  end

  // ENTRIES
  logic [DescEntries-1:0] valid_d;
  logic [DescEntries-1:0] valid_q;
  logic [DescEntries-1:0] bad_d;
  logic [DescEntries-1:0] bad_q;
  logic [DescEntries-1:0][7:0] index_d;
  logic [DescEntries-1:0][7:0] index_q;
  tex_desc_t [DescEntries-1:0] desc_d;
  tex_desc_t [DescEntries-1:0] desc_q;
  logic [DescEntries-1:0][UseWidth-1:0] uses_d;
  logic [DescEntries-1:0][UseWidth-1:0] uses_q;

  // FILL STATE, PER CONTEXT
  state_e [NumContexts-1:0] state_d;
  state_e [NumContexts-1:0] state_q;
  logic [NumContexts-1:0][7:0] fill_index_d;
  logic [NumContexts-1:0][7:0] fill_index_q;
  addr_t [NumContexts-1:0] fill_addr_d;
  addr_t [NumContexts-1:0] fill_addr_q;
  logic [NumContexts-1:0] fill_exempt_d;
  logic [NumContexts-1:0] fill_exempt_q;
  logic [NumContexts-1:0][DescIdxWidth-1:0] victim_d;
  logic [NumContexts-1:0][DescIdxWidth-1:0] victim_q;
  logic [NumContexts-1:0][DescSlotWidth-1:0] next_victim_d;
  logic [NumContexts-1:0][DescSlotWidth-1:0] next_victim_q;
  logic [NumContexts-1:0] first_beat_d;
  logic [NumContexts-1:0] first_beat_q;
  logic [NumContexts-1:0] err_d;
  logic [NumContexts-1:0] err_q;
  logic [NumContexts-1:0] stale_d;
  logic [NumContexts-1:0] stale_q;
  logic [NumContexts-1:0] check_bad_d;  // the descriptor fails its checks
  logic [NumContexts-1:0] check_bad_q;
  tex_desc_t [NumContexts-1:0] fill_desc_d;
  tex_desc_t [NumContexts-1:0] fill_desc_q;
  logic [NumContexts-1:0] fill_bad;

  assign fill_bad = check_bad_q | err_q;

  // LOOKUP
  // Each context has entries of its own, so another context's misses never
  // evict them.
  logic [NumContexts-1:0][DescPerContext-1:0] match;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      hit_o[c] = 1'b0;
      entry_o[c] = '0;
      for (int i = DescPerContext - 1; i >= 0; i--) begin
        match[c][i] = valid_q[c*DescPerContext+i] &&
            (index_q[c*DescPerContext+i] == lookup_index_i[c]);
        if (match[c][i]) begin
          hit_o[c] = 1'b1;
          entry_o[c] = DescIdxWidth'(c * DescPerContext + i);
        end
      end
    end
  end

  assign bad_o  = bad_q[read_entry_i];
  assign desc_o = desc_q[read_entry_i];

  // USE COUNTS
  // An entry is replaced only while no request in flight reads it.
  always_comb begin
    uses_d = uses_q;
    for (int e = 0; e < DescEntries; e++) begin
      if (issue_i && (issue_entry_i == DescIdxWidth'(e))) begin
        uses_d[e] = uses_d[e] + 1'b1;
      end
      if (release_i && (release_entry_i == DescIdxWidth'(e))) begin
        uses_d[e] = uses_d[e] - 1'b1;
      end
    end
  end

  // MISSES
  logic [NumContexts-1:0] miss;

  assign miss = lookup_valid_i & ~hit_o;

  // READ REQUESTS
  // The contexts waiting in ST_REQ take the client in turn. The chosen context's address is
  // formed as it is chosen, and its request is held until the port takes it. A context is
  // chosen only while the port has room for its read, and that room falls only when the port
  // takes the read, so a fill that waits for tokens never holds the client.
  logic [NumContexts-1:0] req_want;
  /* verilator lint_off UNUSEDSIGNAL */  // the grant's index is enough
  logic [NumContexts-1:0] req_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CtxWidth-1:0] req_pick;
  logic req_take;
  logic req_busy_d;
  logic req_busy_q;
  ctx_t req_ctx_d;
  ctx_t req_ctx_q;
  logic req_sent;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      req_want[c] = (state_q[c] == ST_REQ) && !(req_busy_q && (req_ctx_q == ctx_t'(c))) &&
          rd_room_i[c];
    end
  end

  assign req_take = !req_busy_q && (req_want != '0);
  assign req_sent = req_busy_q && rd_req_ready_i;

  chr_rr_arb #(
      .N(NumContexts)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_want),
      .accept_i (req_take),
      .gnt_o    (req_gnt),
      .gnt_idx_o(req_pick)
  );

  always_comb begin
    req_busy_d = req_busy_q;
    req_ctx_d  = req_ctx_q;
    if (req_sent) begin
      req_busy_d = 1'b0;
    end
    if (req_take) begin
      req_busy_d = 1'b1;
      req_ctx_d  = ctx_t'(req_pick);
    end
  end

  assign rd_req_valid_o = req_busy_q;

  always_comb begin
    rd_req_o = '0;
    rd_req_o.ctx = req_ctx_q;
    rd_req_o.addr = fill_addr_q[req_ctx_q];
    rd_req_o.len = MemLenWidth'(DescBeats - 1);
    rd_req_o.exempt = fill_exempt_q[req_ctx_q];
  end

  // READ RESPONSES
  // Every beat is taken and registered, then decoded for its context. The four words of the
  // descriptor are in the first beat.
  logic rsp_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the tag, the words past the fourth and reserved fields
  mem_rd_rsp_t rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_rsp_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rd_rsp_valid_i;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    rsp_q <= rd_rsp_i;
  end

  // VICTIMS
  // Among a context's entries, free ones come first, then the others in turn
  // from next_victim. A request may take the victim in the clock it is
  // dropped, so the fill waits in ST_CLAIM until that request is done with it.
  logic [NumContexts-1:0] any_idle;
  logic [NumContexts-1:0][DescSlotWidth-1:0] victim_slot;
  logic [NumContexts-1:0][DescIdxWidth-1:0] victim;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      logic [DescPerContext-1:0] idle;
      logic [DescPerContext-1:0] idle_free;
      logic [DescPerContext-1:0] idle_upper;
      for (int i = 0; i < DescPerContext; i++) begin
        idle[i] = (uses_q[c*DescPerContext+i] == '0);
        idle_free[i] = idle[i] && !valid_q[c*DescPerContext+i];
        idle_upper[i] = idle[i] && (DescSlotWidth'(i) >= next_victim_q[c]);
      end
      any_idle[c] = (idle != '0);
      victim_slot[c] = '0;
      for (int i = DescPerContext - 1; i >= 0; i--) begin
        if (idle[i]) victim_slot[c] = DescSlotWidth'(i);
      end
      for (int i = DescPerContext - 1; i >= 0; i--) begin
        if (idle_upper[i]) victim_slot[c] = DescSlotWidth'(i);
      end
      for (int i = DescPerContext - 1; i >= 0; i--) begin
        if (idle_free[i]) victim_slot[c] = DescSlotWidth'(i);
      end
      victim[c] = DescIdxWidth'(c * DescPerContext + int'(victim_slot[c]));
    end
  end

  // DECODE AND CHECK
  logic [31:0] word0;
  logic [31:0] word1;
  /* verilator lint_off UNUSEDSIGNAL */  // reserved fields
  logic [31:0] word2;
  logic [31:0] word3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] width;
  logic [15:0] height;
  logic [11:0] larger;
  logic [4:0] chain;
  logic [4:0] aniso;
  logic [ProbeLogWidth-1:0] aniso_log;
  logic bad;
  tex_desc_t decoded;

  assign word0  = rsp_q.data[31:0];
  assign word1  = rsp_q.data[63:32];
  assign word2  = rsp_q.data[95:64];
  assign word3  = rsp_q.data[127:96];
  assign width  = word1[15:0];
  assign height = word1[31:16];
  assign aniso  = word2[20:16];
  assign larger = (width[11:0] > height[11:0]) ? width[11:0] : height[11:0];

  // Chain length from the leading one; 4096 only when a size is 4096.
  always_comb begin
    chain = 5'd1;
    for (int b = 0; b < 12; b++) begin
      if (larger[b]) begin
        chain = 5'(b + 1);
      end
    end
    if (width == 16'd4096 || height == 16'd4096) begin
      chain = 5'd13;
    end
  end

  always_comb begin
    aniso_log = '0;
    for (int b = 1; b <= 4; b++) begin
      if (aniso[b] && (b <= MaxProbeLog)) aniso_log = ProbeLogWidth'(b);
    end
    if (aniso > 5'(MaxAniso)) aniso_log = ProbeLogWidth'(MaxProbeLog);
  end

  always_comb begin
    bad = 1'b0;
    if (word0[5:0] != '0) bad = 1'b1;
    if (width == '0 || width > 16'd4096) bad = 1'b1;
    if (height == '0 || height > 16'd4096) bad = 1'b1;
    if (word2[3:0] > 4'(FMT_D24S8)) bad = 1'b1;
    if (word2[5:4] == 2'd3 || word2[7:6] == 2'd3) bad = 1'b1;
    if (word2[11:10] == 2'd3) bad = 1'b1;
    if (word2[15:12] == '0 || 5'(word2[15:12]) > chain) bad = 1'b1;
    if (!(aniso inside {5'd1, 5'd2, 5'd4, 5'd8, 5'd16})) bad = 1'b1;
  end

  always_comb begin
    decoded.base = word0[31:6];
    decoded.fmt = format_e'(word2[3:0]);
    decoded.aniso_log = aniso_log;
    decoded.width = width[12:0];
    decoded.height = height[12:0];
    decoded.wrap_s = wrap_e'(word2[5:4]);
    decoded.wrap_t = wrap_e'(word2[7:6]);
    decoded.mag_linear = word2[8];
    decoded.min_linear = word2[9];
    decoded.mip = mip_mode_e'(word2[11:10]);
    decoded.levels = word2[15:12];
    decoded.min_lod = word3[7:0];
    decoded.max_lod = word3[15:8];
  end

  // FINISH
  // A fill that has its entry takes the shared finish in turn. A bad one raises its fault
  // there and is done; a good one walks its levels, and the next finish waits for the walk.
  logic [NumContexts-1:0] fin_want;
  /* verilator lint_off UNUSEDSIGNAL */  // the grant's index is enough
  logic [NumContexts-1:0] fin_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CtxWidth-1:0] fin_pick;
  logic fin_take;
  logic walk_active_d;
  logic walk_active_q;
  ctx_t walk_ctx_d;
  ctx_t walk_ctx_q;
  logic walk_done;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      fin_want[c] = (state_q[c] == ST_FINISH);
    end
  end

  assign fin_take = !walk_active_q && (fin_want != '0);

  chr_rr_arb #(
      .N(NumContexts)
  ) u_fin_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (fin_want),
      .accept_i (fin_take),
      .gnt_o    (fin_gnt),
      .gnt_idx_o(fin_pick)
  );

  // LEVEL WALK
  // One level enters per clock. Its size, its blocks, their product and the
  // running offset each take a stage, so the offset adder is alone in its
  // stage.
  tex_desc_t walk_desc_d;
  tex_desc_t walk_desc_q;
  logic [DescIdxWidth-1:0] walk_entry_d;
  logic [DescIdxWidth-1:0] walk_entry_q;
  logic [LevelWidth-1:0] walk_level_d;
  logic [LevelWidth-1:0] walk_level_q;
  logic walk_issue;
  logic [WalkStages:1] walk_valid_q;
  logic [WalkStages:1][LevelWidth-1:0] walk_stage_level_q;
  logic [1:0] walk_width_log;
  logic [1:0] walk_height_log;
  logic [12:0] w1_w_q;
  logic [12:0] w1_h_q;
  logic [10:0] w2_bw_q;
  logic [10:0] w2_bh_q;
  logic [21:0] w3_lines_q;
  logic [LevelOffWidth-1:0] offset_d;
  logic [LevelOffWidth-1:0] offset_q;
  logic walk_busy;

  assign walk_issue = walk_active_q && (walk_level_q != walk_desc_q.levels);
  assign walk_busy = walk_issue || (walk_valid_q != '0);
  assign walk_done = walk_active_q && !walk_busy;
  assign walk_width_log = block_width_log(format_bytes_log(walk_desc_q.fmt));
  assign walk_height_log = block_height_log(format_bytes_log(walk_desc_q.fmt));

  always_comb begin
    walk_active_d = walk_active_q;
    walk_ctx_d = walk_ctx_q;
    walk_desc_d = walk_desc_q;
    walk_entry_d = walk_entry_q;
    walk_level_d = walk_level_q;
    offset_d = offset_q;
    if (walk_issue) begin
      walk_level_d = walk_level_q + 1'b1;
    end
    if (level_we_o) begin
      offset_d = offset_q + LevelOffWidth'(w3_lines_q);
    end
    if (walk_done) begin
      walk_active_d = 1'b0;
    end
    if (fin_take && !fill_bad[fin_pick]) begin
      walk_active_d = 1'b1;
      walk_ctx_d = ctx_t'(fin_pick);
      walk_desc_d = fill_desc_q[fin_pick];
      walk_entry_d = victim_q[fin_pick];
      walk_level_d = '0;
      offset_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= '0;
    end else begin
      walk_valid_q <= {walk_valid_q[WalkStages-1:1], walk_issue};
    end
  end

  // Walk data is not reset
  always_ff @(posedge clk_i) begin
    walk_stage_level_q <= {walk_stage_level_q[WalkStages-1:1], walk_level_q};
    w1_w_q <= (walk_desc_q.width >> walk_level_q) | 13'((walk_desc_q.width >> walk_level_q) == '0);
    w1_h_q <= (walk_desc_q.height >> walk_level_q) |
        13'((walk_desc_q.height >> walk_level_q) == '0);
    w2_bw_q <= 11'((14'(w1_w_q) + (14'd1 << walk_width_log) - 14'd1) >> walk_width_log);
    w2_bh_q <= 11'((14'(w1_h_q) + (14'd1 << walk_height_log) - 14'd1) >> walk_height_log);
    w3_lines_q <= 22'(w2_bw_q) * 22'(w2_bh_q);
  end

  assign level_we_o = walk_valid_q[WalkStages];
  assign level_waddr_o = {walk_entry_q, walk_stage_level_q[WalkStages]};
  assign level_wdata_o = offset_q;

  // FILL SEQUENCE, PER CONTEXT
  always_comb begin
    state_d = state_q;
    fill_index_d = fill_index_q;
    fill_addr_d = fill_addr_q;
    fill_exempt_d = fill_exempt_q;
    victim_d = victim_q;
    next_victim_d = next_victim_q;
    first_beat_d = first_beat_q;
    err_d = err_q;
    stale_d = stale_q | invalidate_i;
    check_bad_d = check_bad_q;
    fill_desc_d = fill_desc_q;
    valid_d = valid_q;
    bad_d = bad_q;
    index_d = index_q;
    desc_d = desc_q;

    // Every waiting context forms its address each clock until it is chosen, so the pick
    // never selects an adder's input.
    for (int c = 0; c < NumContexts; c++) begin
      if ((state_q[c] == ST_REQ) && !(req_busy_q && (req_ctx_q == ctx_t'(c)))) begin
        fill_addr_d[c] = table_q[c] + {19'd0, fill_index_q[c], 5'd0};
        fill_exempt_d[c] = exempt_i[c];
      end
    end

    for (int c = 0; c < NumContexts; c++) begin
      unique case (state_q[c])
        ST_IDLE: begin
          if (miss[c]) begin
            state_d[c] = ST_REQ;
            fill_index_d[c] = lookup_index_i[c];
            first_beat_d[c] = 1'b1;
            err_d[c] = 1'b0;
            stale_d[c] = 1'b0;
          end
        end
        ST_REQ: begin
          if (req_sent && (req_ctx_q == ctx_t'(c))) begin
            state_d[c] = ST_RSP;
          end
        end
        ST_RSP: begin
          // A read error answers with zeros, and the memory port has faulted
          // the context already.
          if (rsp_valid_q && (rsp_q.ctx == ctx_t'(c))) begin
            first_beat_d[c] = 1'b0;
            err_d[c] = err_q[c] || rsp_q.err;
            if (first_beat_q[c]) begin
              check_bad_d[c] = bad;
              fill_desc_d[c] = decoded;
            end
            if (rsp_q.last) begin
              state_d[c] = ST_WAIT;
            end
          end
        end
        ST_WAIT: begin
          if (any_idle[c]) begin
            state_d[c] = ST_CLAIM;
            victim_d[c] = victim[c];
            next_victim_d[c] = victim_slot[c] + 1'b1;
            valid_d[victim[c]] = 1'b0;
          end
        end
        ST_CLAIM: begin
          if (uses_q[victim_q[c]] == '0) begin
            state_d[c] = ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (fin_take && (fin_pick == CtxWidth'(c))) begin
            state_d[c] = fill_bad[c] ? ST_DONE : ST_WALK;
          end
        end
        ST_WALK: begin
          if (walk_done) begin
            state_d[c] = ST_DONE;
          end
        end
        ST_DONE: begin
          state_d[c] = ST_IDLE;
          valid_d[victim_q[c]] = !stale_d[c];
          bad_d[victim_q[c]] = fill_bad[c];
          index_d[victim_q[c]] = fill_index_q[c];
          desc_d[victim_q[c]] = fill_desc_q[c];
        end
        default: state_d[c] = ST_IDLE;
      endcase
    end

    for (int e = 0; e < DescEntries; e++) begin
      if (invalidate_i[e/DescPerContext]) begin
        valid_d[e] = 1'b0;
      end
    end
  end

  // FAULT
  always_comb begin
    fault_o = '0;
    fault_o.valid = fin_take && fill_bad[fin_pick] && !err_q[fin_pick];
    fault_o.ctx = ctx_t'(fin_pick);
    fault_o.cause = FAULT_BAD_DESC;
    fault_o.addr = fill_addr_q[fin_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumContexts; c++) begin
        state_q[c] <= ST_IDLE;
      end
      valid_q       <= '0;
      uses_q        <= '0;
      table_q       <= '0;
      next_victim_q <= '0;
      stale_q       <= '0;
      req_busy_q    <= 1'b0;
      req_ctx_q     <= '0;
      walk_active_q <= 1'b0;
      walk_ctx_q    <= '0;
      walk_level_q  <= '0;
    end else begin
      state_q       <= state_d;
      valid_q       <= valid_d;
      uses_q        <= uses_d;
      table_q       <= table_d;
      next_victim_q <= next_victim_d;
      stale_q       <= stale_d;
      req_busy_q    <= req_busy_d;
      req_ctx_q     <= req_ctx_d;
      walk_active_q <= walk_active_d;
      walk_ctx_q    <= walk_ctx_d;
      walk_level_q  <= walk_level_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    bad_q         <= bad_d;
    index_q       <= index_d;
    desc_q        <= desc_d;
    fill_index_q  <= fill_index_d;
    fill_addr_q   <= fill_addr_d;
    fill_exempt_q <= fill_exempt_d;
    victim_q      <= victim_d;
    first_beat_q  <= first_beat_d;
    err_q         <= err_d;
    check_bad_q   <= check_bad_d;
    fill_desc_q   <= fill_desc_d;
    walk_desc_q   <= walk_desc_d;
    walk_entry_q  <= walk_entry_d;
    offset_q      <= offset_d;
  end

  // ASSERTIONS
  logic [NumContexts-1:0] walking;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      walking[c] = (state_q[c] == ST_WALK);
    end
  end

  for (genvar c = 0; c < NumContexts; c++) begin : g_fill_check
    `CHR_ASSERT(one_match, $onehot0(match[c]))
    `CHR_ASSERT(claimed_entry_dropped,
                (state_q[c] inside {ST_CLAIM, ST_FINISH, ST_WALK}) |-> !valid_q[victim_q[c]])
    `CHR_ASSERT(no_issue_of_claimed_entry,
                (state_q[c] inside {ST_CLAIM, ST_FINISH, ST_WALK}) && issue_i |->
                (issue_entry_i != victim_q[c]))
    `CHR_ASSERT(victim_of_own_context,
                (state_q[c] inside {ST_CLAIM, ST_FINISH, ST_WALK, ST_DONE})
                |-> (32'(victim_q[c]) / DescPerContext == c))
  end
  `CHR_ASSERT(one_walk, $onehot0(walking))
  `CHR_ASSERT(walk_of_walking_context, walk_active_q |-> walking[walk_ctx_q])
  `CHR_ASSERT(walk_of_unused_entry, walk_active_q |-> (uses_q[walk_entry_q] == '0))
  `CHR_ASSERT(use_count_no_overflow, issue_i |-> (uses_q[issue_entry_i] != '1))
  `CHR_ASSERT(use_count_no_underflow,
              release_i && !(issue_i && issue_entry_i == release_entry_i) |-> (uses_q[release_entry_i] != '0))
  `CHR_ASSERT(request_stable, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                              (rd_req_o))
  `CHR_ASSERT(request_of_waiting_context, rd_req_valid_o |-> (state_q[req_ctx_q] == ST_REQ))
  `CHR_ASSERT(request_has_room, rd_req_valid_o |-> rd_room_i[rd_req_o.ctx])
  `CHR_ASSERT(response_only_when_asked, rsp_valid_q |-> (state_q[rsp_q.ctx] == ST_RSP))
  `CHR_ASSERT_KNOWN(lookup_valid_known, lookup_valid_i)
  `CHR_ASSERT_KNOWN(rsp_valid_known, rd_rsp_valid_i)

endmodule
