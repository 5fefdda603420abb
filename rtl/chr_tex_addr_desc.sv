// Descriptor cache of a texture unit, with its fill, check and level walk.
module chr_tex_addr_desc
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic  [NumContexts-1:0] invalidate_i,
    input logic                    tex_pass_valid_i,
    input ctx_t                    tex_pass_ctx_i,
    input addr_t                   tex_pass_desc_i,

    // LOOKUP
    input  logic                         lookup_valid_i,
    input  ctx_t                         lookup_ctx_i,
    input  logic      [             7:0] lookup_index_i,
    input  logic                         lookup_take_i,   // the request leaves with this result
    output logic                         hit_o,
    output logic      [DescIdxWidth-1:0] entry_o,
    output logic                         bad_o,
    output tex_desc_t                    desc_o,
    input  logic                         pipe_empty_i,    // no request holds an entry

    // LEVEL TABLE WRITES
    output logic                               level_we_o,
    output logic [DescIdxWidth+LevelWidth-1:0] level_waddr_o,
    output logic [          LevelOffWidth-1:0] level_wdata_o,

    // DESCRIPTOR READ CLIENT
    output logic        rd_req_valid_o,
    input  logic        rd_req_ready_i,
    output mem_rd_req_t rd_req_o,
    input  logic        rd_rsp_valid_i,
    output logic        rd_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // words 4 to 7 are reserved
    input  mem_rd_rsp_t rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output fault_evt_t fault_o
);

  `include "chr_assert.svh"

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_REQ,
    ST_RSP,
    ST_WAIT,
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
  ctx_t [DescEntries-1:0] ctx_d;
  ctx_t [DescEntries-1:0] ctx_q;
  logic [DescEntries-1:0][7:0] index_d;
  logic [DescEntries-1:0][7:0] index_q;
  tex_desc_t [DescEntries-1:0] desc_d;
  tex_desc_t [DescEntries-1:0] desc_q;

  // FILL STATE
  state_e state_d;
  state_e state_q;
  ctx_t fill_ctx_d;
  ctx_t fill_ctx_q;
  logic [7:0] fill_index_d;
  logic [7:0] fill_index_q;
  addr_t fill_addr_d;
  addr_t fill_addr_q;
  logic [DescIdxWidth-1:0] victim_d;
  logic [DescIdxWidth-1:0] victim_q;
  logic [DescIdxWidth-1:0] next_victim_d;
  logic [DescIdxWidth-1:0] next_victim_q;
  logic [127:0] words_d;
  logic [127:0] words_q;
  logic first_beat_d;
  logic first_beat_q;
  logic err_d;
  logic err_q;
  logic stale_d;
  logic stale_q;
  logic fill_bad_d;
  logic fill_bad_q;
  tex_desc_t fill_desc_d;
  tex_desc_t fill_desc_q;
  logic [LevelWidth-1:0] level_d;
  logic [LevelWidth-1:0] level_q;
  logic [LevelOffWidth-1:0] offset_d;
  logic [LevelOffWidth-1:0] offset_q;
  logic just_filled_d;  // the waiting request takes the new entry even if dropped
  logic just_filled_q;

  // LOOKUP
  logic [DescEntries-1:0] match;
  logic found;
  logic [DescIdxWidth-1:0] found_idx;

  always_comb begin
    found = 1'b0;
    found_idx = '0;
    for (int e = DescEntries - 1; e >= 0; e--) begin
      match[e] = valid_q[e] && (ctx_q[e] == lookup_ctx_i) && (index_q[e] == lookup_index_i);
      if (match[e]) begin
        found = 1'b1;
        found_idx = DescIdxWidth'(e);
      end
    end
    if (just_filled_q && (fill_ctx_q == lookup_ctx_i) && (fill_index_q == lookup_index_i)) begin
      found = 1'b1;
      found_idx = victim_q;
    end
  end

  assign hit_o   = found;
  assign entry_o = found_idx;
  assign bad_o   = bad_q[found_idx];
  assign desc_o  = desc_q[found_idx];

  // VICTIM
  logic [DescIdxWidth-1:0] empty_idx;
  logic any_empty;

  always_comb begin
    any_empty = 1'b0;
    empty_idx = '0;
    for (int e = DescEntries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        any_empty = 1'b1;
        empty_idx = DescIdxWidth'(e);
      end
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
  logic bad;
  tex_desc_t decoded;

  assign word0  = words_q[31:0];
  assign word1  = words_q[63:32];
  assign word2  = words_q[95:64];
  assign word3  = words_q[127:96];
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
    bad = 1'b0;
    if (word0[5:0] != '0) bad = 1'b1;
    if (width == '0 || width > 16'd4096) bad = 1'b1;
    if (height == '0 || height > 16'd4096) bad = 1'b1;
    if (word2[3:0] != FMT_RGBA8) bad = 1'b1;
    if (word2[5:4] == 2'd3 || word2[7:6] == 2'd3) bad = 1'b1;
    if (word2[11:10] == 2'd3) bad = 1'b1;
    if (word2[15:12] == '0 || 5'(word2[15:12]) > chain) bad = 1'b1;
    if (!(aniso inside {5'd1, 5'd2, 5'd4, 5'd8, 5'd16})) bad = 1'b1;
  end

  always_comb begin
    decoded.base = word0[31:6];
    decoded.fmt = format_e'(word2[3:0]);
    decoded.aniso_log = '0;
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

  // LEVEL WALK
  logic [12:0] level_w;
  logic [12:0] level_h;
  logic [10:0] blocks_w;
  logic [10:0] blocks_h;
  logic [21:0] level_lines;

  assign level_w = (fill_desc_q.width >> level_q) | 13'(fill_desc_q.width >> level_q == '0);
  assign level_h = (fill_desc_q.height >> level_q) | 13'(fill_desc_q.height >> level_q == '0);
  assign blocks_w = 11'((14'(level_w) + 14'd3) >> 2);
  assign blocks_h = 11'((14'(level_h) + 14'd3) >> 2);
  assign level_lines = 22'(blocks_w) * 22'(blocks_h);

  assign level_we_o = (state_q == ST_WALK);
  assign level_waddr_o = {victim_q, level_q};
  assign level_wdata_o = offset_q;

  // FILL SEQUENCE
  logic rsp_take;

  assign rsp_take = rd_rsp_valid_i && rd_rsp_ready_o;
  assign rd_rsp_ready_o = (state_q == ST_RSP);
  assign rd_req_valid_o = (state_q == ST_REQ);

  always_comb begin
    rd_req_o = '0;
    rd_req_o.ctx = fill_ctx_q;
    rd_req_o.addr = fill_addr_q;
    rd_req_o.len = MemLenWidth'(DescBeats - 1);
  end

  always_comb begin
    state_d = state_q;
    fill_ctx_d = fill_ctx_q;
    fill_index_d = fill_index_q;
    fill_addr_d = fill_addr_q;
    victim_d = victim_q;
    next_victim_d = next_victim_q;
    words_d = words_q;
    first_beat_d = first_beat_q;
    err_d = err_q;
    stale_d = stale_q || invalidate_i[fill_ctx_q];
    fill_bad_d = fill_bad_q;
    fill_desc_d = fill_desc_q;
    level_d = level_q;
    offset_d = offset_q;
    just_filled_d = just_filled_q && !lookup_take_i;
    valid_d = valid_q;
    bad_d = bad_q;
    ctx_d = ctx_q;
    index_d = index_q;
    desc_d = desc_q;

    unique case (state_q)
      ST_IDLE: begin
        if (lookup_valid_i && !found) begin
          state_d = ST_REQ;
          fill_ctx_d = lookup_ctx_i;
          fill_index_d = lookup_index_i;
          fill_addr_d = table_q[lookup_ctx_i] + {19'd0, lookup_index_i, 5'd0};
          victim_d = any_empty ? empty_idx : next_victim_q;
          next_victim_d = next_victim_q + 1'b1;
          first_beat_d = 1'b1;
          err_d = 1'b0;
          stale_d = 1'b0;
        end
      end
      ST_REQ: begin
        if (rd_req_ready_i) begin
          state_d = ST_RSP;
        end
      end
      ST_RSP: begin
        if (rsp_take) begin
          first_beat_d = 1'b0;
          err_d = err_q || rd_rsp_i.err;
          if (first_beat_q) begin
            words_d = rd_rsp_i.data[127:0];
          end
          if (rd_rsp_i.last) begin
            state_d = ST_WAIT;
          end
        end
      end
      ST_WAIT: begin
        // A read error answers with zeros, and the memory port has faulted
        // the context already.
        fill_bad_d = bad || err_q;
        fill_desc_d = decoded;
        level_d = '0;
        offset_d = '0;
        if (pipe_empty_i) begin
          state_d = (bad || err_q) ? ST_DONE : ST_WALK;
          valid_d[victim_q] = 1'b0;
        end
      end
      ST_WALK: begin
        level_d  = level_q + 1'b1;
        offset_d = offset_q + level_lines;
        if (level_q == fill_desc_q.levels - 1'b1) begin
          state_d = ST_DONE;
        end
      end
      ST_DONE: begin
        state_d = ST_IDLE;
        valid_d[victim_q] = !stale_d;
        bad_d[victim_q] = fill_bad_q;
        ctx_d[victim_q] = fill_ctx_q;
        index_d[victim_q] = fill_index_q;
        desc_d[victim_q] = fill_desc_q;
        just_filled_d = 1'b1;
      end
      default: state_d = ST_IDLE;
    endcase

    for (int e = 0; e < DescEntries; e++) begin
      if (invalidate_i[ctx_d[e]]) begin
        valid_d[e] = 1'b0;
      end
    end
  end

  // FAULT
  always_comb begin
    fault_o = '0;
    fault_o.valid = (state_q == ST_WAIT) && pipe_empty_i && bad && !err_q;
    fault_o.ctx = fill_ctx_q;
    fault_o.cause = FAULT_BAD_DESC;
    fault_o.addr = fill_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      valid_q       <= '0;
      table_q       <= '0;
      next_victim_q <= '0;
      just_filled_q <= 1'b0;
      fill_ctx_q    <= '0;
      stale_q       <= 1'b0;
    end else begin
      state_q       <= state_d;
      valid_q       <= valid_d;
      table_q       <= table_d;
      next_victim_q <= next_victim_d;
      just_filled_q <= just_filled_d;
      fill_ctx_q    <= fill_ctx_d;
      stale_q       <= stale_d;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    bad_q        <= bad_d;
    ctx_q        <= ctx_d;
    index_q      <= index_d;
    desc_q       <= desc_d;
    fill_index_q <= fill_index_d;
    fill_addr_q  <= fill_addr_d;
    victim_q     <= victim_d;
    words_q      <= words_d;
    first_beat_q <= first_beat_d;
    err_q        <= err_d;
    fill_bad_q   <= fill_bad_d;
    fill_desc_q  <= fill_desc_d;
    level_q      <= level_d;
    offset_q     <= offset_d;
  end

  // ASSERTIONS
  `CHR_ASSERT(walk_of_dropped_entry, (state_q == ST_WALK) |-> !valid_q[victim_q])
  `CHR_ASSERT(one_match, $onehot0(match))
  `CHR_ASSERT(request_stable, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable
                              (rd_req_o))
  `CHR_ASSERT(response_only_when_asked, rd_rsp_valid_i |-> (state_q == ST_RSP))
  `CHR_ASSERT_KNOWN(lookup_valid_known, lookup_valid_i)
  `CHR_ASSERT_KNOWN(rsp_valid_known, rd_rsp_valid_i)

endmodule
