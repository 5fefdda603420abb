// Per-triangle constants of the block walk, three stages from the intake queue.
module chr_raster_prep
  import chr_pkg::*;
  import chr_raster_pkg::*;
  import chr_prefix_pkg::*;
(
    input  logic      clk_i,
    input  logic      hiz_disable_i,
    input  logic      p1_load_i,
    /* verilator lint_off UNUSEDSIGNAL */  // quad attributes go to the triangle table instead
    input  tri_t      tri_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tri_idx_t  idx_i,
    input  logic      p2_load_i,
    input  logic      p3_load_i,
    output walk_tri_t walk_o
);

  localparam int unsigned BlockSize = TileSize / BlocksPerSide;

  typedef struct packed {
    logic                       end_mark;
    slot_t                      slot;
    tri_idx_t                   idx;
    logic [15:0]                rec;
    block_t                     first_block;
    logic [7:0]                 state_idx;
    logic                       cut;
    logic [2:0][ConstWidth-1:0] c;
    logic [2:0][ConstWidth-1:0] base;       // c plus the largest a*x + b*y over a block
    coef_mul_t [2:0]            a;
    coef_mul_t [2:0]            b;
    zsum_t                      zlo;
    zsum_t                      zhi;
    zcoef_t                     zx1;
    zcoef_t                     zx3;
    zcoef_t                     zy1;
    zcoef_t                     zy3;
    logic                       zy_below;   // z slope in y below and above zero
    logic                       zy_above;
    logic [TileSize-1:0]        cols;
    logic [TileSize-1:0]        rows;
    logic [TileSize-1:0]        walk_cols;  // clip and bounding box
    logic [TileSize-1:0]        walk_rows;
    hiz_state_t                 hiz;
  } p1_t;

  typedef struct packed {
    logic                      end_mark;
    slot_t                     slot;
    tri_idx_t                  idx;
    logic [15:0]               rec;
    block_t                    first_block;
    logic [7:0]                state_idx;
    logic                      cut;
    edge_walk_t [2:0]          edges;
    logic [2:0][WalkWidth-1:0] base;        // corner value at the tile origin block
    zsum_t                     zlo;
    zsum_t                     zhi;
    zcoef_t                    zx1;
    zcoef_t                    zx3;
    zcoef_t                    zy1;
    zcoef_t                    zy3;
    logic [TileSize-1:0]       cols;
    logic [TileSize-1:0]       rows;
    logic [BlocksPerSide-1:0]  block_cols;
    logic [BlocksPerSide-1:0]  block_rows;
    hiz_state_t                hiz;
  } p2_t;

  function automatic coef_mul_t multiples(input logic signed [25:0] value);
    logic signed [CoefWidth-1:0] v;
    coef_mul_t m;
    v = CoefWidth'(value);
    m.m1 = v;
    m.m3 = (v <<< 1) + v;
    m.m5 = (v <<< 2) + v;
    m.m7 = (v <<< 3) - v;
    return m;
  endfunction

  // Largest product over a block's extent of 2048, in 1/256 pixel
  function automatic logic [ConstWidth-1:0] corner(input logic signed [25:0] value);
    logic signed [ConstWidth-1:0] v;
    v = ConstWidth'(value);
    return (v > 0) ? (v <<< 11) : '0;
  endfunction

  // Block steps stay below 2^39, so saturating at 2^42 keeps every sign in the walk
  function automatic logic [WalkWidth-1:0] saturate(input logic signed [ConstWidth-1:0] value);
    localparam logic signed [ConstWidth-1:0] Max = ConstWidth'((64'd1 << (WalkWidth - 2)) - 1);
    localparam logic signed [ConstWidth-1:0] Min = -ConstWidth'(64'd1 << (WalkWidth - 2));
    if (value > Max) begin
      return WalkWidth'(Max);
    end else if (value < Min) begin
      return WalkWidth'(Min);
    end
    return WalkWidth'(value);
  endfunction

  // Sign test of a three-term walk sum, reduced to two rows for a fast add
  function automatic logic sum_positive(
      input logic [WalkWidth-1:0] a, input logic [WalkWidth-1:0] b, input logic [WalkWidth-1:0] c);
    logic [WalkWidth-1:0] sum;
    logic [WalkWidth-1:0] carry;
    logic [WalkWidth-1:0] total;
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    total = WalkWidth'(prefix_add(prefix_t'(sum), prefix_t'(carry), 1'b0));
    return !total[WalkWidth-1] && (total != '0);
  endfunction

  p1_t p1_d;
  p1_t p1_q;
  p2_t p2_d;
  p2_t p2_q;
  walk_tri_t p3_d;
  walk_tri_t p3_q;

  // STAGE 1
  always_comb begin
    logic signed [ZCoefWidth-1:0] zx;
    logic signed [ZCoefWidth-1:0] zy;
    logic signed [ZSumWidth-1:0] zc;
    logic signed [ZCoefWidth-1:0] zx_twice;
    logic signed [ZCoefWidth-1:0] zy_twice;
    logic signed [ZSumWidth-1:0] zx_step;
    logic stencil_writes;

    p1_d.end_mark = (tri_i.kind == PRIM_END);
    p1_d.slot = tri_i.slot;
    p1_d.idx = idx_i;
    p1_d.rec = tri_i.rec;
    p1_d.first_block = tri_i.first_block;
    p1_d.state_idx = tri_i.state_idx;
    p1_d.cut = tri_i.cut;

    for (int e = 0; e < 3; e++) begin
      logic [ConstWidth-1:0] c;
      logic [ConstWidth-1:0] corner_a;
      logic [ConstWidth-1:0] corner_b;
      logic [ConstWidth-1:0] sum;
      logic [ConstWidth-1:0] carry;
      c = ConstWidth'($signed(tri_i.edges[e].c));
      corner_a = corner(tri_i.edges[e].a);
      corner_b = corner(tri_i.edges[e].b);
      sum = c ^ corner_a ^ corner_b;
      carry = ((c & corner_a) | (c & corner_b) | (corner_a & corner_b)) << 1;
      p1_d.c[e] = c + ConstWidth'(tri_i.edges[e].top_left);
      p1_d.base[e] = ConstWidth'(prefix_add(prefix_t'(sum), prefix_t'(carry),
                                            tri_i.edges[e].top_left));
      p1_d.a[e] = multiples(tri_i.edges[e].a);
      p1_d.b[e] = multiples(tri_i.edges[e].b);
    end

    zx = ZCoefWidth'($signed(tri_i.z.x));
    zy = ZCoefWidth'($signed(tri_i.z.y));
    zc = ZSumWidth'($signed(tri_i.z.c));
    p1_d.zx1 = zx;
    zx_twice = zx <<< 1;
    zy_twice = zy <<< 1;
    zx_step = ZSumWidth'(zx) <<< 7;
    p1_d.zx3 = ZCoefWidth'(prefix_add(prefix_t'(zx_twice), prefix_t'(zx), 1'b0));
    p1_d.zy1 = zy;
    p1_d.zy3 = ZCoefWidth'(prefix_add(prefix_t'(zy_twice), prefix_t'(zy), 1'b0));
    p1_d.zy_below = (zy < 0);
    p1_d.zy_above = (zy > 0);
    p1_d.zlo = ZSumWidth'(prefix_add(prefix_t'(zc), (zx < 0) ? prefix_t'(zx_step) : '0, 1'b0));
    p1_d.zhi = ZSumWidth'(prefix_add(prefix_t'(zc), (zx > 0) ? prefix_t'(zx_step) : '0, 1'b0));

    // Pixel masks
    for (int x = 0; x < TileSize; x++) begin
      p1_d.cols[x] = (16'(x) >= tri_i.clip_x0) && (16'(x) <= tri_i.clip_x1);
      p1_d.rows[x] = (16'(x) >= tri_i.clip_y0) && (16'(x) <= tri_i.clip_y1);
      p1_d.walk_cols[x] = p1_d.cols[x] && (5'(x) >= tri_i.bbox_x0) && (5'(x) <= tri_i.bbox_x1);
      p1_d.walk_rows[x] = p1_d.rows[x] && (5'(x) >= tri_i.bbox_y0) && (5'(x) <= tri_i.bbox_y1);
    end

    // HiZ permissions
    stencil_writes = tri_i.st.zs.stencil_test && (tri_i.st.zs.face.write_mask != '0) &&
        ((tri_i.st.zs.face.sfail != SOP_KEEP) || (tri_i.st.zs.face.zfail != SOP_KEEP));
    p1_d.hiz.func = tri_i.st.zs.z_func;
    p1_d.hiz.allow = !hiz_disable_i && tri_i.st.zs.z_test && !tri_i.st.shader.writes_depth &&
        !stencil_writes;
    p1_d.hiz.may_raise = depth_may_raise(tri_i.st);
    p1_d.hiz.may_lower = depth_may_lower(tri_i.st);
  end

  always_ff @(posedge clk_i) begin
    if (p1_load_i) begin
      p1_q <= p1_d;
    end
  end

  // STAGE 2
  always_comb begin
    logic signed [ZSumWidth-1:0] zy;
    logic signed [ZSumWidth-1:0] zy_step;

    p2_d.end_mark = p1_q.end_mark;
    p2_d.slot = p1_q.slot;
    p2_d.idx = p1_q.idx;
    p2_d.rec = p1_q.rec;
    p2_d.first_block = p1_q.first_block;
    p2_d.state_idx = p1_q.state_idx;
    p2_d.cut = p1_q.cut;

    for (int e = 0; e < 3; e++) begin
      coef_t ax[4];
      coef_t by[4];
      p2_d.edges[e].c = saturate(p1_q.c[e]);
      p2_d.edges[e].a = p1_q.a[e];
      p2_d.edges[e].b = p1_q.b[e];
      p2_d.base[e] = saturate(p1_q.base[e]);

      // Sample s sits at x = 6, 14, 2, 10 and y = 2, 6, 10, 14 in 1/16 pixel
      ax = '{p1_q.a[e].m3, p1_q.a[e].m7, p1_q.a[e].m1, p1_q.a[e].m5};
      by = '{p1_q.b[e].m1, p1_q.b[e].m3, p1_q.b[e].m5, p1_q.b[e].m7};
      for (int s = 0; s < 4; s++) begin
        p2_d.edges[e].offset[s] = (OffsetWidth'($signed(ax[s])) + OffsetWidth'($signed(by[s]))) <<
            5;
      end
    end

    zy = ZSumWidth'($signed(p1_q.zy1));
    zy_step = zy <<< 7;
    p2_d.zlo = ZSumWidth'(prefix_add(prefix_t'(p1_q.zlo), p1_q.zy_below ? prefix_t'(zy_step) : '0,
                                     1'b0));
    p2_d.zhi = ZSumWidth'(prefix_add(prefix_t'(p1_q.zhi), p1_q.zy_above ? prefix_t'(zy_step) : '0,
                                     1'b0));
    p2_d.zx1 = p1_q.zx1;
    p2_d.zx3 = p1_q.zx3;
    p2_d.zy1 = p1_q.zy1;
    p2_d.zy3 = p1_q.zy3;
    p2_d.cols = p1_q.cols;
    p2_d.rows = p1_q.rows;

    for (int k = 0; k < BlocksPerSide; k++) begin
      p2_d.block_cols[k] = |p1_q.walk_cols[k*BlockSize+:BlockSize];
      p2_d.block_rows[k] = |p1_q.walk_rows[k*BlockSize+:BlockSize];
    end

    p2_d.hiz = p1_q.hiz;
  end

  always_ff @(posedge clk_i) begin
    if (p2_load_i) begin
      p2_q <= p2_d;
    end
  end

  // STAGE 3: BLOCK CORNER TESTS
  always_comb begin
    p3_d.end_mark = p2_q.end_mark;
    p3_d.slot = p2_q.slot;
    p3_d.idx = p2_q.idx;
    p3_d.rec = p2_q.rec;
    p3_d.first_block = p2_q.first_block;
    p3_d.state_idx = p2_q.state_idx;
    p3_d.cut = p2_q.cut;
    p3_d.edges = p2_q.edges;
    p3_d.zlo = p2_q.zlo;
    p3_d.zhi = p2_q.zhi;
    p3_d.zx1 = p2_q.zx1;
    p3_d.zx3 = p2_q.zx3;
    p3_d.zy1 = p2_q.zy1;
    p3_d.zy3 = p2_q.zy3;
    p3_d.cols = p2_q.cols;
    p3_d.rows = p2_q.rows;
    p3_d.hiz = p2_q.hiz;

    for (int by = 0; by < BlocksPerSide; by++) begin
      for (int bx = 0; bx < BlocksPerSide; bx++) begin
        logic touched;
        touched = p2_q.block_cols[bx] && p2_q.block_rows[by];
        for (int e = 0; e < 3; e++) begin
          logic signed [WalkWidth-1:0] step_x;
          logic signed [WalkWidth-1:0] step_y;
          step_x = WalkWidth
              '($signed(coef_times(p2_q.edges[e].a.m1, p2_q.edges[e].a.m3, 2'(bx)))) <<< 11;
          step_y = WalkWidth
              '($signed(coef_times(p2_q.edges[e].b.m1, p2_q.edges[e].b.m3, 2'(by)))) <<< 11;
          touched = touched && sum_positive(p2_q.base[e], step_x, step_y);
        end
        p3_d.blocks[by*BlocksPerSide+bx] = touched && !p2_q.end_mark &&
            (block_t'(by * BlocksPerSide + bx) >= p2_q.first_block);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (p3_load_i) begin
      p3_q <= p3_d;
    end
  end

  assign walk_o = p3_q;

endmodule
