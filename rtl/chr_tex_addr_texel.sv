// Texel selection of a texture request: wrap, texel coordinates, weights and line addresses.
module chr_tex_addr_texel
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // REQUEST AND ITS LEVEL CHOICE, POPPED TOGETHER
    input  logic       head_valid_i,
    input  tex_coord_t coord_i,
    input  tex_lod_t   lod_i,
    output logic       head_pop_o,

    // LEVEL TABLE
    output logic                               level_re_o,
    output logic [DescIdxWidth+LevelWidth-1:0] level_raddr_o,
    input  logic [          LevelOffWidth-1:0] level_rdata_i,

    // LEVEL STEPS
    output logic      step_valid_o,
    input  logic      step_ready_i,
    output tex_step_t step_o,
    output logic      busy_o
);

  `include "chr_assert.svh"

  typedef struct packed {
    ctx_t                   ctx;
    logic [TexTagWidth-1:0] tag;
    logic                   zero;
    logic                   linear;
    logic                   two_level;
    logic                   second;
    logic [7:0]             mip_w;
    line_addr_t             base;
    logic [12:0]            w;          // level size
    logic [12:0]            h;
  } info_t;

  function automatic logic [15:0] wrap_frac(input logic [31:0] s, input wrap_e mode);
    unique case (mode)
      WRAP_MIRROR: return s[16] ? ~s[15:0] : s[15:0];
      WRAP_CLAMP: begin
        if (s[31]) return 16'h0000;
        if (s[30:16] != '0) return 16'hFFFF;
        return s[15:0];
      end
      default: return s[15:0];
    endcase
  endfunction

  // Texel pair and weight along one axis.
  function automatic logic [31:0] texel_pair(input logic [28:0] u, input logic [12:0] size,
                                             input logic linear, input wrap_e mode);
    logic signed [29:0] shifted;
    logic signed [13:0] first;
    logic signed [13:0] second;
    logic [11:0] t0;
    logic [11:0] t1;
    logic [7:0] weight;
    if (!linear) begin
      t0 = u[27:16];
      t1 = u[27:16];
      weight = '0;
    end else begin
      shifted = $signed({1'b0, u}) - 30'sd32768;
      first   = 14'(shifted >>> 16);
      second  = first + 14'sd1;
      weight  = shifted[15:8];
      if (mode == WRAP_REPEAT) begin
        t0 = (first < 14'sd0) ? 12'(size - 13'd1) : 12'(first);
        t1 = (second >= $signed({1'b0, size})) ? 12'd0 : 12'(second);
      end else begin
        t0 = (first < 14'sd0) ? 12'd0 : 12'(first);
        t1 = (second >= $signed({1'b0, size})) ? 12'(size - 13'd1) : 12'(second);
      end
    end
    return {t0, t1, weight};
  endfunction

  // PIPELINE CONTROL
  logic [5:1] valid_q;
  logic [5:1] valid_d;
  logic [5:1] load;

  assign load[5] = !valid_q[5] || step_ready_i;
  assign load[4] = !valid_q[4] || load[5];
  assign load[3] = !valid_q[3] || load[4];
  assign load[2] = !valid_q[2] || load[3];
  assign load[1] = !valid_q[1] || load[2];

  assign valid_d[1] = load[1] ? head_valid_i : valid_q[1];
  assign valid_d[2] = load[2] ? valid_q[1] : valid_q[2];
  assign valid_d[3] = load[3] ? valid_q[2] : valid_q[3];
  assign valid_d[4] = load[4] ? valid_q[3] : valid_q[4];
  assign valid_d[5] = load[5] ? valid_q[4] : valid_q[5];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // B0: LEVEL AND WRAPPED FRACTIONS
  // A two-level request stays at the head for its second step.
  logic second_d;
  logic second_q;
  logic take;
  logic [LevelWidth-1:0] level;
  logic [12:0] level_w;
  logic [12:0] level_h;
  info_t b0_info;
  logic [3:0][15:0] b0_fs;
  logic [3:0][15:0] b0_ft;

  assign take = load[1] && head_valid_i;
  assign level = second_q ? lod_i.l1 : lod_i.l0;
  assign level_w = (coord_i.desc.width >> level) | 13'((coord_i.desc.width >> level) == '0);
  assign level_h = (coord_i.desc.height >> level) | 13'((coord_i.desc.height >> level) == '0);
  assign head_pop_o = take && (!lod_i.two_level || second_q);
  assign second_d = take ? (lod_i.two_level && !second_q) : second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= second_d;
    end
  end

  always_comb begin
    b0_info.ctx = coord_i.ctx;
    b0_info.tag = coord_i.tag;
    b0_info.zero = coord_i.zero;
    b0_info.linear = lod_i.linear;
    b0_info.two_level = lod_i.two_level;
    b0_info.second = second_q;
    b0_info.mip_w = lod_i.mip_w;
    b0_info.base = coord_i.desc.base;
    b0_info.w = level_w;
    b0_info.h = level_h;
    for (int p = 0; p < 4; p++) begin
      b0_fs[p] = wrap_frac(coord_i.s[p], coord_i.desc.wrap_s);
      b0_ft[p] = wrap_frac(coord_i.t[p], coord_i.desc.wrap_t);
    end
  end

  assign level_re_o = take;
  assign level_raddr_o = {coord_i.entry, level};

  // B1: REGISTERED FRACTIONS, LEVEL TABLE READ
  info_t b1_info_q;
  wrap_e [1:0] b1_wrap_q;
  logic [3:0][15:0] b1_fs_q;
  logic [3:0][15:0] b1_ft_q;

  always_ff @(posedge clk_i) begin
    if (load[1]) begin
      b1_info_q <= b0_info;
      b1_wrap_q <= {coord_i.desc.wrap_t, coord_i.desc.wrap_s};
      b1_fs_q   <= b0_fs;
      b1_ft_q   <= b0_ft;
    end
  end

  // B2: U AND V ON THE LEVEL
  info_t b2_info_q;
  wrap_e [1:0] b2_wrap_q;
  logic [3:0][28:0] b2_u_q;
  logic [3:0][28:0] b2_v_q;
  logic [LevelOffWidth-1:0] b2_offset_q;

  always_ff @(posedge clk_i) begin
    if (load[2]) begin
      b2_info_q   <= b1_info_q;
      b2_wrap_q   <= b1_wrap_q;
      b2_offset_q <= level_rdata_i;
      for (int p = 0; p < 4; p++) begin
        b2_u_q[p] <= 29'(b1_fs_q[p]) * 29'(b1_info_q.w);
        b2_v_q[p] <= 29'(b1_ft_q[p]) * 29'(b1_info_q.h);
      end
    end
  end

  // B3: TEXEL COORDINATES AND WEIGHTS
  info_t b3_info_q;
  logic [LevelOffWidth-1:0] b3_offset_q;
  logic [3:0][1:0][11:0] b3_x_q;
  logic [3:0][1:0][11:0] b3_y_q;
  logic [3:0][7:0] b3_fu_q;
  logic [3:0][7:0] b3_fv_q;

  always_ff @(posedge clk_i) begin
    if (load[3]) begin
      b3_info_q   <= b2_info_q;
      b3_offset_q <= b2_offset_q;
      for (int p = 0; p < 4; p++) begin
        {b3_x_q[p][0], b3_x_q[p][1], b3_fu_q[p]} <= texel_pair(
            b2_u_q[p], b2_info_q.w, b2_info_q.linear, b2_wrap_q[0]
        );
        {b3_y_q[p][0], b3_y_q[p][1], b3_fv_q[p]} <= texel_pair(
            b2_v_q[p], b2_info_q.h, b2_info_q.linear, b2_wrap_q[1]
        );
      end
    end
  end

  // B4: BLOCK ROWS
  logic [10:0] blocks_w;
  /* verilator lint_off UNUSEDSIGNAL */  // the level size is used up by now
  info_t b4_info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LevelOffWidth-1:0] b4_offset_q;
  logic [3:0][1:0][11:0] b4_x_q;
  /* verilator lint_off UNUSEDSIGNAL */  // rows beyond the set bits come from the product
  logic [3:0][1:0][11:0] b4_y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0][1:0][20:0] b4_row_q;
  logic [3:0][7:0] b4_fu_q;
  logic [3:0][7:0] b4_fv_q;

  assign blocks_w = 11'((14'(b3_info_q.w) + 14'd3) >> 2);

  always_ff @(posedge clk_i) begin
    if (load[4]) begin
      b4_info_q   <= b3_info_q;
      b4_offset_q <= b3_offset_q;
      b4_x_q      <= b3_x_q;
      b4_y_q      <= b3_y_q;
      b4_fu_q     <= b3_fu_q;
      b4_fv_q     <= b3_fv_q;
      for (int p = 0; p < 4; p++) begin
        for (int j = 0; j < 2; j++) begin
          b4_row_q[p][j] <= 21'(b3_y_q[p][j][11:2]) * 21'(blocks_w);
        end
      end
    end
  end

  // B5: LINE ADDRESSES
  tex_step_t b5_step_d;
  tex_step_t b5_step_q;

  always_comb begin
    b5_step_d = '0;
    b5_step_d.ctx = b4_info_q.ctx;
    b5_step_d.zero = b4_info_q.zero;
    b5_step_d.meta.tag = b4_info_q.tag;
    b5_step_d.meta.zero = b4_info_q.zero;
    b5_step_d.meta.two_level = b4_info_q.two_level;
    b5_step_d.meta.second = b4_info_q.second;
    b5_step_d.meta.mip_w = b4_info_q.mip_w;
    b5_step_d.meta.fu = b4_fu_q;
    b5_step_d.meta.fv = b4_fv_q;
    b5_step_d.meta.fmt = FMT_RGBA8;
    b5_step_d.meta.probe_log = '0;
    b5_step_d.meta.first = !b4_info_q.second;
    b5_step_d.meta.last = !b4_info_q.two_level || b4_info_q.second;
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < 4; k++) begin
        logic [11:0] x;
        logic [ 6:0] y;
        logic [ 5:0] set;
        x = b4_x_q[p][k%2];
        y = b4_y_q[p][k/2][6:0];
        set = block_set(x[6:2], y[6:2]);
        b5_step_d.texel[4*p+k].line = b4_info_q.base + line_addr_t'(b4_offset_q) +
            line_addr_t'(b4_row_q[p][k/2]) + line_addr_t'(x[11:2]);
        b5_step_d.texel[4*p+k].bank = set[1:0];
        b5_step_d.texel[4*p+k].set_hi = set[5:2];
        b5_step_d.texel[4*p+k].offset = {y[1:0], x[1:0]};
      end
    end
    if (b4_info_q.zero) begin
      b5_step_d.texel = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[5]) begin
      b5_step_q <= b5_step_d;
    end
  end

  assign step_valid_o = valid_q[5];
  assign step_o = b5_step_q;
  assign busy_o = (valid_q != '0);

  // ASSERTIONS
  `CHR_ASSERT(step_stable, step_valid_o && !step_ready_i |=> step_valid_o && $stable(step_o))
  `CHR_ASSERT(pop_after_last_level, head_pop_o |-> head_valid_i)
  `CHR_ASSERT_KNOWN(head_valid_known, head_valid_i)
  `CHR_ASSERT_KNOWN(step_ready_known, step_ready_i)

endmodule
