// Texel selection of a texture request: probes, wrap, texel coordinates, weights and line addresses.
module chr_tex_addr_texel
  import chr_pkg::*;
  import chr_tex_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // REQUEST AND ITS LEVEL CHOICE PER CONTEXT, POPPED TOGETHER
    input  logic       [NumContexts-1:0] head_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the entry's use count is kept outside
    input  tex_coord_t [NumContexts-1:0] coord_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tex_lod_t   [NumContexts-1:0] lod_i,
    output logic       [NumContexts-1:0] head_pop_o,

    // LEVEL TABLE
    output logic                               level_re_o,
    output logic [DescIdxWidth+LevelWidth-1:0] level_raddr_o,
    input  logic [          LevelOffWidth-1:0] level_rdata_i,

    // LEVEL STEPS
    output logic                   step_valid_o,
    input  logic                   step_ready_i,
    output tex_step_t              step_o,
    input  logic [NumContexts-1:0] step_free_i
);

  `include "chr_assert.svh"

  localparam int unsigned Stages = 8;
  localparam int unsigned OffsetShift = MaxProbeLog + 1;  // the offset is product / 2^OffsetShift
  localparam int unsigned DiffLowBits = 11;
  localparam int unsigned LowProductWidth = DiffLowBits + 7;
  localparam int unsigned DiffMidBits = 11;
  localparam int unsigned CoordLowBits = 17;  // probe coordinate bits below the held carry
  localparam int unsigned CoordHighBits = 34 - CoordLowBits;
  localparam int unsigned ProbeWidth = 4;
  localparam int unsigned OwedWidth = $clog2(TexStepInDepth + 1);

  typedef struct packed {
    ctx_t                     ctx;
    logic [TexTagWidth-1:0]   tag;
    logic                     zero;
    logic                     linear;
    logic                     two_level;
    logic                     second;
    logic                     first;
    logic                     last;
    logic [7:0]               mip_w;
    logic [ProbeLogWidth-1:0] probe_log;
    line_addr_t               base;
    format_e                  fmt;
    wrap_e                    wrap_s;
    wrap_e                    wrap_t;
    logic [12:0]              w;          // level size
    logic [12:0]              h;
  } info_t;

  // Fraction of a wrapped coordinate, which may exceed the 16.16 range after
  // the probe offset.
  function automatic logic [15:0] wrap_frac(input logic [33:0] s, input wrap_e mode);
    unique case (mode)
      WRAP_MIRROR: return s[16] ? ~s[15:0] : s[15:0];
      WRAP_CLAMP: begin
        if (s[33]) return 16'h0000;
        if (s[32:16] != '0) return 16'hFFFF;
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
  logic [NumContexts-1:0] eligible;  // heads with a step's credit
  logic [Stages:1] valid_q;
  logic [Stages:1] valid_d;
  logic [Stages:1] load;

  always_comb begin
    load[Stages] = !valid_q[Stages] || step_ready_i;
    for (int k = Stages - 1; k >= 1; k--) begin
      load[k] = !valid_q[k] || load[k+1];
    end
    valid_d[1] = load[1] ? (eligible != '0) : valid_q[1];
    for (int k = 2; k <= Stages; k++) begin
      valid_d[k] = load[k] ? valid_q[k-1] : valid_q[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // STEP CREDIT
  // A context's steps in this pipeline and in its queue at the cache never
  // outnumber the queue's entries, so a step is always taken at the end and
  // one context's stall in the cache never holds the pipeline.
  logic [NumContexts-1:0][OwedWidth-1:0] owed_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the index is enough
  logic [NumContexts-1:0] gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CtxWidth-1:0] sel;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      eligible[c] = head_valid_i[c] && (owed_q[c] != OwedWidth'(TexStepInDepth));
    end
  end

  // P0: PROBE AND LEVEL OF THE CHOSEN HEAD
  // A request stays at its context's head for one step per probe and level,
  // probe by probe, the two levels of a probe back to back. The contexts
  // take turns step by step, so each keeps its own place in its request.
  logic [NumContexts-1:0][ProbeWidth-1:0] probe_q;
  logic [NumContexts-1:0] second_q;
  logic take;
  /* verilator lint_off UNUSEDSIGNAL */  // the entry's use count is kept outside
  tex_coord_t coord;
  /* verilator lint_on UNUSEDSIGNAL */
  tex_lod_t lod;
  logic [ProbeWidth-1:0] probe;
  logic second;
  logic two_level;
  logic [ProbeLogWidth-1:0] probe_log;
  logic [ProbeWidth-1:0] last_probe;
  logic step_last;
  logic [5:0] multiple;  // 2j + 1 - N, signed
  logic [5:0] scale;  // 2j + 1 - N times 2^MaxProbeLog / N, signed
  logic [DiffWidth-1:0] major_ds;
  logic [DiffWidth-1:0] major_dt;
  info_t p0_info;

  chr_rr_arb #(
      .N(NumContexts)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .accept_i (take),
      .gnt_o    (gnt),
      .gnt_idx_o(sel)
  );

  assign take = load[1] && (eligible != '0);
  assign coord = coord_i[sel];
  assign lod = lod_i[sel];
  assign probe = probe_q[sel];
  assign second = second_q[sel];
  assign two_level = lod.two_level && !coord.zero;
  assign probe_log = coord.zero ? '0 : lod.probe_log;
  assign last_probe = ProbeWidth'((5'd1 << probe_log) - 5'd1);
  assign step_last = (probe == last_probe) && (!two_level || second);
  assign multiple = {1'b0, probe, 1'b1} - 6'(6'd1 << probe_log);
  assign scale = multiple << (ProbeLogWidth'(MaxProbeLog) - probe_log);
  assign major_ds = lod.major_y ? coord.ds[1] : coord.ds[0];
  assign major_dt = lod.major_y ? coord.dt[1] : coord.dt[0];

  always_comb begin
    head_pop_o = '0;
    head_pop_o[sel] = take && step_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_q  <= '0;
      second_q <= '0;
      owed_q   <= '0;
    end else begin
      if (take) begin
        if (two_level && !second) begin
          second_q[sel] <= 1'b1;
        end else begin
          second_q[sel] <= 1'b0;
          probe_q[sel]  <= step_last ? '0 : probe + 1'b1;
        end
      end
      for (int c = 0; c < NumContexts; c++) begin
        owed_q[c] <= owed_q[c] + OwedWidth'(take && (sel == CtxWidth'(c))) -
            OwedWidth'(step_free_i[c]);
      end
    end
  end

  always_comb begin
    p0_info.ctx = coord.ctx;
    p0_info.tag = coord.tag;
    p0_info.zero = coord.zero;
    p0_info.linear = lod.linear;
    p0_info.two_level = two_level;
    p0_info.second = second;
    p0_info.first = (probe == '0) && !second;
    p0_info.last = step_last;
    p0_info.mip_w = lod.mip_w;
    p0_info.probe_log = probe_log;
    p0_info.base = coord.desc.base;
    p0_info.fmt = coord.desc.fmt;
    p0_info.wrap_s = coord.desc.wrap_s;
    p0_info.wrap_t = coord.desc.wrap_t;
    p0_info.w = coord.desc.width;
    p0_info.h = coord.desc.height;
  end

  // P1: PROBE OFFSETS
  info_t p1_info_q;
  logic [DescIdxWidth-1:0] p1_entry_q;
  logic [LevelWidth-1:0] p1_level_q;
  logic [3:0][31:0] p1_s_q;
  logic [3:0][31:0] p1_t_q;
  logic [DiffWidth-1:0] p1_ds_q;
  logic [DiffWidth-1:0] p1_dt_q;
  logic [5:0] p1_scale_q;

  always_ff @(posedge clk_i) begin
    if (load[1]) begin
      p1_info_q  <= p0_info;
      p1_entry_q <= coord.entry;
      p1_level_q <= second ? lod.l1 : lod.l0;
      p1_s_q     <= coord.s;
      p1_t_q     <= coord.t;
      p1_ds_q    <= major_ds;
      p1_dt_q    <= major_dt;
      p1_scale_q <= scale;
    end
  end

  // The difference is multiplied in three parts, so no product holds a carry chain of
  // more than 18 bits. The scale already holds the division by the probe count, so the
  // offset needs only a fixed shift.
  localparam int unsigned DiffHighLow = DiffLowBits + DiffMidBits;  // low bit of the high part
  localparam int unsigned MidProductWidth = DiffMidBits + 7;
  localparam int unsigned HighProductWidth = DiffWidth - DiffHighLow + 6;

  logic signed [LowProductWidth-1:0] low_product_s;
  logic signed [LowProductWidth-1:0] low_product_t;
  logic signed [MidProductWidth-1:0] mid_product_s;
  logic signed [MidProductWidth-1:0] mid_product_t;
  logic signed [HighProductWidth-1:0] high_product_s;
  logic signed [HighProductWidth-1:0] high_product_t;

  assign low_product_s  = $signed({1'b0, p1_ds_q[DiffLowBits-1:0]}) * $signed(p1_scale_q);
  assign low_product_t  = $signed({1'b0, p1_dt_q[DiffLowBits-1:0]}) * $signed(p1_scale_q);
  assign mid_product_s  = $signed({1'b0, p1_ds_q[DiffHighLow-1:DiffLowBits]}) * $signed(p1_scale_q);
  assign mid_product_t  = $signed({1'b0, p1_dt_q[DiffHighLow-1:DiffLowBits]}) * $signed(p1_scale_q);
  assign high_product_s = $signed(p1_ds_q[DiffWidth-1:DiffHighLow]) * $signed(p1_scale_q);
  assign high_product_t = $signed(p1_dt_q[DiffWidth-1:DiffHighLow]) * $signed(p1_scale_q);

  // P2: PROBE PRODUCTS
  info_t p2_info_q;
  logic [DescIdxWidth-1:0] p2_entry_q;
  logic [LevelWidth-1:0] p2_level_q;
  logic [3:0][31:0] p2_s_q;
  logic [3:0][31:0] p2_t_q;
  logic signed [LowProductWidth-1:0] p2_low_product_s_q;
  logic signed [LowProductWidth-1:0] p2_low_product_t_q;
  logic signed [MidProductWidth-1:0] p2_mid_product_s_q;
  logic signed [MidProductWidth-1:0] p2_mid_product_t_q;
  logic signed [HighProductWidth-1:0] p2_high_product_s_q;
  logic signed [HighProductWidth-1:0] p2_high_product_t_q;

  always_ff @(posedge clk_i) begin
    if (load[2]) begin
      p2_info_q           <= p1_info_q;
      p2_entry_q          <= p1_entry_q;
      p2_level_q          <= p1_level_q;
      p2_s_q              <= p1_s_q;
      p2_t_q              <= p1_t_q;
      p2_low_product_s_q  <= low_product_s;
      p2_low_product_t_q  <= low_product_t;
      p2_mid_product_s_q  <= mid_product_s;
      p2_mid_product_t_q  <= mid_product_t;
      p2_high_product_s_q <= high_product_s;
      p2_high_product_t_q <= high_product_t;
    end
  end

  // P3: PROBE COORDINATES, LEVEL SIZES AND WRAPPED FRACTIONS
  // The offset stays below 2^31, so 34 bits hold its sum with the coordinate. The weights
  // of the middle and high parts are multiples of 2^OffsetShift, so only the low part is
  // rounded down. The sum is registered as a low and a high part, and the carry of up to 3
  // between them is added ahead of the wrap, which needs few bits of it.
  logic [33:0] p2_offset_low_s;
  logic [33:0] p2_offset_low_t;
  logic [33:0] p2_offset_mid_s;
  logic [33:0] p2_offset_mid_t;
  logic [33:0] p2_offset_high_s;
  logic [33:0] p2_offset_high_t;

  assign p2_offset_low_s  = 34'(p2_low_product_s_q >>> OffsetShift);
  assign p2_offset_low_t  = 34'(p2_low_product_t_q >>> OffsetShift);
  assign p2_offset_mid_s  = 34'(p2_mid_product_s_q) << (DiffLowBits - OffsetShift);
  assign p2_offset_mid_t  = 34'(p2_mid_product_t_q) << (DiffLowBits - OffsetShift);
  assign p2_offset_high_s = 34'(p2_high_product_s_q) << (DiffHighLow - OffsetShift);
  assign p2_offset_high_t = 34'(p2_high_product_t_q) << (DiffHighLow - OffsetShift);

  info_t p3_info_q;
  logic [DescIdxWidth-1:0] p3_entry_q;
  logic [LevelWidth-1:0] p3_level_q;
  logic [3:0][CoordLowBits+1:0] p3_s_low_q;  // with its carry out
  logic [3:0][CoordLowBits+1:0] p3_t_low_q;
  logic [3:0][CoordHighBits-1:0] p3_s_high_q;
  logic [3:0][CoordHighBits-1:0] p3_t_high_q;

  always_ff @(posedge clk_i) begin
    if (load[3]) begin
      p3_info_q  <= p2_info_q;
      p3_entry_q <= p2_entry_q;
      p3_level_q <= p2_level_q;
      for (int p = 0; p < 4; p++) begin
        logic [33:0] s;
        logic [33:0] t;
        s = 34'($signed(p2_s_q[p]));
        t = 34'($signed(p2_t_q[p]));
        p3_s_low_q[p] <= (CoordLowBits + 2)'(s[CoordLowBits-1:0]) +
            (CoordLowBits + 2)'(p2_offset_high_s[CoordLowBits-1:0]) +
            (CoordLowBits + 2)'(p2_offset_mid_s[CoordLowBits-1:0]) +
            (CoordLowBits + 2)'(p2_offset_low_s[CoordLowBits-1:0]);
        p3_t_low_q[p] <= (CoordLowBits + 2)'(t[CoordLowBits-1:0]) +
            (CoordLowBits + 2)'(p2_offset_high_t[CoordLowBits-1:0]) +
            (CoordLowBits + 2)'(p2_offset_mid_t[CoordLowBits-1:0]) +
            (CoordLowBits + 2)'(p2_offset_low_t[CoordLowBits-1:0]);
        p3_s_high_q[p] <= s[33:CoordLowBits] + p2_offset_high_s[33:CoordLowBits] +
            p2_offset_mid_s[33:CoordLowBits] + p2_offset_low_s[33:CoordLowBits];
        p3_t_high_q[p] <= t[33:CoordLowBits] + p2_offset_high_t[33:CoordLowBits] +
            p2_offset_mid_t[33:CoordLowBits] + p2_offset_low_t[33:CoordLowBits];
      end
    end
  end

  info_t p3_info;
  logic [3:0][15:0] p3_fs;
  logic [3:0][15:0] p3_ft;

  always_comb begin
    p3_info = p3_info_q;
    p3_info.w = (p3_info_q.w >> p3_level_q) | 13'((p3_info_q.w >> p3_level_q) == '0);
    p3_info.h = (p3_info_q.h >> p3_level_q) | 13'((p3_info_q.h >> p3_level_q) == '0);
    for (int p = 0; p < 4; p++) begin
      logic [33:0] s;
      logic [33:0] t;
      s = {p3_s_high_q[p] + CoordHighBits'(p3_s_low_q[p][CoordLowBits+1:CoordLowBits]),
           p3_s_low_q[p][CoordLowBits-1:0]};
      t = {p3_t_high_q[p] + CoordHighBits'(p3_t_low_q[p][CoordLowBits+1:CoordLowBits]),
           p3_t_low_q[p][CoordLowBits-1:0]};
      p3_fs[p] = wrap_frac(s, p3_info_q.wrap_s);
      p3_ft[p] = wrap_frac(t, p3_info_q.wrap_t);
    end
  end

  assign level_re_o = load[4] && valid_q[3];
  assign level_raddr_o = {p3_entry_q, p3_level_q};

  // B1: REGISTERED FRACTIONS, LEVEL TABLE READ
  info_t b1_info_q;
  logic [3:0][15:0] b1_fs_q;
  logic [3:0][15:0] b1_ft_q;

  always_ff @(posedge clk_i) begin
    if (load[4]) begin
      b1_info_q <= p3_info;
      b1_fs_q   <= p3_fs;
      b1_ft_q   <= p3_ft;
    end
  end

  // B2: U AND V ON THE LEVEL, BY FRACTION BYTES
  // The level size fans out to all four pixels, so each product is kept to a carry chain
  // of about 21 bits. B3 adds the two bytes' products ahead of the texel choice.
  info_t b2_info_q;
  logic [1:0] b1_width_log;
  logic [10:0] b2_blocks_w_q;
  logic [3:0][1:0][20:0] b2_u_q;  // low, high byte
  logic [3:0][1:0][20:0] b2_v_q;
  logic [LevelOffWidth-1:0] b2_offset_q;

  assign b1_width_log = block_width_log(format_bytes_log(b1_info_q.fmt));

  always_ff @(posedge clk_i) begin
    if (load[5]) begin
      b2_info_q     <= b1_info_q;
      b2_offset_q   <= level_rdata_i;
      b2_blocks_w_q <= 11'((14'(b1_info_q.w) + (14'd1 << b1_width_log) - 14'd1) >> b1_width_log);
      for (int p = 0; p < 4; p++) begin
        for (int j = 0; j < 2; j++) begin
          b2_u_q[p][j] <= 21'(b1_fs_q[p][8*j+:8]) * 21'(b1_info_q.w);
          b2_v_q[p][j] <= 21'(b1_ft_q[p][8*j+:8]) * 21'(b1_info_q.h);
        end
      end
    end
  end

  // B3: TEXEL COORDINATES AND WEIGHTS
  info_t b3_info_q;
  logic [LevelOffWidth-1:0] b3_offset_q;
  logic [3:0][12:0] b3_blocks_w_q;  // blocks per row, times 0 to 3
  logic [3:0][1:0][11:0] b3_x_q;
  logic [3:0][1:0][11:0] b3_y_q;
  logic [3:0][7:0] b3_fu_q;
  logic [3:0][7:0] b3_fv_q;
  logic [3:0][1:0][11:0] b3_block_row_q;
  logic [1:0] b2_height_log;
  logic [3:0][28:0] b2_u;
  logic [3:0][28:0] b2_v;
  logic [3:0][31:0] b2_pair_x;
  logic [3:0][31:0] b2_pair_y;

  assign b2_height_log = block_height_log(format_bytes_log(b2_info_q.fmt));

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      b2_u[p] = 29'(b2_u_q[p][0]) + (29'(b2_u_q[p][1]) << 8);
      b2_v[p] = 29'(b2_v_q[p][0]) + (29'(b2_v_q[p][1]) << 8);
      b2_pair_x[p] = texel_pair(b2_u[p], b2_info_q.w, b2_info_q.linear, b2_info_q.wrap_s);
      b2_pair_y[p] = texel_pair(b2_v[p], b2_info_q.h, b2_info_q.linear, b2_info_q.wrap_t);
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[6]) begin
      b3_info_q     <= b2_info_q;
      b3_offset_q   <= b2_offset_q;
      b3_blocks_w_q <= {13'(b2_blocks_w_q) + (13'(b2_blocks_w_q) << 1), 13'(b2_blocks_w_q) << 1,
                        13'(b2_blocks_w_q), 13'd0};
      for (int p = 0; p < 4; p++) begin
        {b3_x_q[p][0], b3_x_q[p][1], b3_fu_q[p]} <= b2_pair_x[p];
        {b3_y_q[p][0], b3_y_q[p][1], b3_fv_q[p]} <= b2_pair_y[p];
        b3_block_row_q[p][0] <= b2_pair_y[p][31:20] >> b2_height_log;
        b3_block_row_q[p][1] <= b2_pair_y[p][19:8] >> b2_height_log;
      end
    end
  end

  // B4: BLOCK ROWS
  // The row picks one of the registered multiples of the row length per bit pair, so
  // the length's fan-out to all eight products drives the selects directly.
  function automatic logic [21:0] block_rows(input logic [11:0] row,
                                             input logic [3:0][12:0] multiples);
    logic [21:0] sum;
    sum = '0;
    for (int d = 0; d < 6; d++) begin
      sum = sum + (22'(multiples[row[2*d+:2]]) << (2 * d));
    end
    return sum;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the level size and base are used up by now
  info_t b4_info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_addr_t [3:0][1:0] b4_start_q;  // start of the level plus the texel's block column
  logic [3:0][1:0][11:0] b4_x_q;
  /* verilator lint_off UNUSEDSIGNAL */  // rows beyond the set bits come from the product
  logic [3:0][1:0][11:0] b4_y_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0][1:0][21:0] b4_row_q;
  logic [3:0][7:0] b4_fu_q;
  logic [3:0][7:0] b4_fv_q;
  logic [1:0] b3_width_log;

  assign b3_width_log = block_width_log(format_bytes_log(b3_info_q.fmt));

  always_ff @(posedge clk_i) begin
    if (load[7]) begin
      b4_info_q <= b3_info_q;
      b4_x_q    <= b3_x_q;
      b4_y_q    <= b3_y_q;
      b4_fu_q   <= b3_fu_q;
      b4_fv_q   <= b3_fv_q;
      for (int p = 0; p < 4; p++) begin
        for (int j = 0; j < 2; j++) begin
          b4_start_q[p][j] <= b3_info_q.base + line_addr_t'(b3_offset_q) +
              line_addr_t'(10'(b3_x_q[p][j] >> b3_width_log));
          b4_row_q[p][j] <= block_rows(b3_block_row_q[p][j], b3_blocks_w_q);
        end
      end
    end
  end

  // B5: LINE ADDRESSES AND PLACES IN THE LINE
  logic [1:0] b4_bytes_log;
  logic [1:0] b4_width_log;
  logic [1:0] b4_height_log;
  tex_step_t b5_step_d;
  tex_step_t b5_step_q;

  assign b4_bytes_log = format_bytes_log(b4_info_q.fmt);
  assign b4_width_log = block_width_log(b4_bytes_log);
  assign b4_height_log = block_height_log(b4_bytes_log);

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
    b5_step_d.meta.fmt = b4_info_q.fmt;
    b5_step_d.meta.probe_log = b4_info_q.probe_log;
    b5_step_d.meta.first = b4_info_q.first;
    b5_step_d.meta.last = b4_info_q.last;
    for (int p = 0; p < 4; p++) begin
      for (int k = 0; k < 4; k++) begin
        logic [11:0] x;
        logic [11:0] y;
        logic [4:0] column;  // low bits of the block column
        logic [4:0] row;
        logic [5:0] set;
        logic [5:0] place;  // byte in the block
        x = b4_x_q[p][k%2];
        y = b4_y_q[p][k/2];
        column = 5'(x >> b4_width_log);
        row = 5'(y >> b4_height_log);
        set = block_set(column, row);
        unique case (b4_bytes_log)
          2'd0: place = {y[2:0], x[2:0]};
          2'd1: place = {y[1:0], x[2:0], 1'b0};
          2'd3: place = {y[0], x[1:0], 3'b000};
          default: place = {y[1:0], x[1:0], 2'b00};
        endcase
        b5_step_d.texel[4*p+k].line = b4_start_q[p][k%2] + line_addr_t'(b4_row_q[p][k/2]);
        b5_step_d.texel[4*p+k].bank = set[1:0];
        b5_step_d.texel[4*p+k].set_hi = set[5:2];
        b5_step_d.texel[4*p+k].offset = place[5:2];
        b5_step_d.meta.byte_sel[4*p+k] = place[1:0];
      end
    end
    if (b4_info_q.zero) begin
      b5_step_d.texel = '0;
      b5_step_d.meta.byte_sel = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[Stages]) begin
      b5_step_q <= b5_step_d;
    end
  end

  assign step_valid_o = valid_q[Stages];
  assign step_o = b5_step_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumContexts-1:0] free_unowed;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      free_unowed[c] = step_free_i[c] && (owed_q[c] == '0);
    end
  end
`endif

  `CHR_ASSERT(step_stable, step_valid_o && !step_ready_i |=> step_valid_o && $stable(step_o))
  `CHR_ASSERT(pop_after_last_step, (head_pop_o & ~head_valid_i) == '0)
  `CHR_ASSERT(probe_in_count, take |-> (probe <= last_probe))
  `CHR_ASSERT(probe_log_in_build, take |-> (32'(probe_log) <= MaxProbeLog))
  `CHR_ASSERT(free_of_owed_step, free_unowed == '0)
  `CHR_ASSERT(eight_byte_texels_aligned, step_valid_o && (format_bytes_log(step_o.meta.fmt) == 2'd3)
                                         |-> (step_o.texel[0].offset[0] == 1'b0))
  `CHR_ASSERT_KNOWN(head_valid_known, head_valid_i)
  `CHR_ASSERT_KNOWN(step_ready_known, step_ready_i)

endmodule
