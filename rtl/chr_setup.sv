// Triangle setup: facing, culling, edges, attribute planes and the clipped box.
module chr_setup
  import chr_pkg::*;
(
    input  logic  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // rst_ni also disables the assertions
    input  logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic  prim_valid_i,
    output logic  prim_ready_o,
    input  prim_t prim_i,
    output logic  tri_valid_o,
    input  logic  tri_ready_i,
    output tri_t  tri_o
);

  `include "chr_assert.svh"

  // The whole pipeline advances together whenever the output queue has room.
  // The reciprocal unit has no enable, so its results wait in a queue that is
  // read RecipLatency + 1 stages after the issue stage.
  localparam int unsigned RecipLat = RecipLatency;
  localparam int unsigned AreaWidth = 51;  // signed area and plane numerators
  localparam int unsigned AbsWidth = AreaWidth - 1;
  localparam int unsigned ExpWidth = $clog2(AbsWidth);
  localparam int unsigned NumGens = 8;  // state table entries
  localparam int unsigned GenWidth = $clog2(NumGens);
  localparam int unsigned NumPlanes = 4;  // z, 1/w, P1, P2
  localparam int unsigned NumSlopes = 2 * NumPlanes;

  // Stage numbers
  localparam int unsigned IssueStage = 5;  // |A| enters the reciprocal unit
  localparam int unsigned WaitStage = 6;  // plane numerators ready
  localparam int unsigned RecipStage = WaitStage + RecipLat;  // reciprocal read
  localparam int unsigned PlaneLatency = 9;
  localparam int unsigned LastStage = RecipStage + PlaneLatency;
  localparam int unsigned RecipQueueDepth = 2 ** $clog2(RecipStage - IssueStage);  // power of two

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic signed [24:0] coord_t;
  typedef logic signed [AreaWidth-1:0] area_t;
  typedef logic signed [17:0] pix_t;

  typedef struct packed {
    prim_kind_e  kind;
    slot_t       slot;
    ctx_t        ctx;
    logic [7:0]  tx;
    logic [7:0]  ty;
    logic        split;  // RGBA16F: one half of the tile's rows ...
    logic        half;   // ... rows 16 to 31, else rows 0 to 15
    logic [23:0] prim_id;
    logic [15:0] rec;
    block_t      first_block;
    logic [7:0]  state_idx;
    logic        cut;
    gen_t        gen;
  } meta_t;

  typedef struct packed {
    meta_t         meta;
    logic [15:0]   width;
    logic [15:0]   height;
    vertex_t [2:0] v;
  } s0_t;

  typedef struct packed {
    meta_t              meta;
    coord_t [2:0]       xr;     // tile-relative, 1/256 pixel
    coord_t [2:0]       yr;
    coord_t             dx1;
    coord_t             dy1;
    coord_t             dx2;
    coord_t             dy2;
    coord_t [2:0]       ea;     // edge coefficients before orientation
    coord_t [2:0]       eb;
    coord_t             dz1;
    coord_t             dz2;
    logic [23:0]        z0;
    logic [7:0]         e_max;
    logic [2:0][7:0]    shift;
    logic [2:0][22:0]   frac;
    logic signed [15:0] xmin;   // pixels, screen
    logic signed [15:0] xmax;
    logic signed [15:0] ymin;
    logic signed [15:0] ymax;
    logic [15:0]        lo_x;   // render area and scissor, screen pixels
    logic [15:0]        hi_x;   // exclusive
    logic [15:0]        lo_y;
    logic [15:0]        hi_y;
  } s1_t;

  typedef struct packed {
    meta_t            meta;
    coord_t           x0;
    coord_t           y0;
    coord_t           dx1;
    coord_t           dy1;
    coord_t           dx2;
    coord_t           dy2;
    coord_t [2:0]     ea;
    coord_t [2:0]     eb;
    logic [23:0]      z0;
    logic [7:0]       e_max;
    logic [2:0][23:0] m;
    pix_t             cx0;    // tile pixels
    pix_t             cx1;
    pix_t             cy0;
    pix_t             cy1;
    pix_t             bx0;
    pix_t             bx1;
    pix_t             by0;
    pix_t             by1;
  } s2_t;

  typedef struct packed {
    meta_t            meta;
    coord_t           x0;
    coord_t           y0;
    coord_t           dx1;
    coord_t           dy1;
    coord_t           dx2;
    coord_t           dy2;
    coord_t [2:0]     ea;
    coord_t [2:0]     eb;
    logic [23:0]      z0;
    logic [7:0]       e_max;
    logic [2:0][23:0] m;
    coord_t           dm1;
    coord_t           dm2;
    logic [4:0]       bbx0;
    logic [4:0]       bbx1;
    logic [4:0]       bby0;
    logic [4:0]       bby1;
    logic [4:0]       cx0;
    logic [4:0]       cx1;
    logic [4:0]       cy0;
    logic [4:0]       cy1;
    logic             empty;
  } s3_t;

  typedef struct packed {
    meta_t        meta;
    coord_t       x0;
    coord_t       y0;
    coord_t [2:0] ea;
    coord_t [2:0] eb;
    area_t [2:0]  ec;
    area_t        area;
    area_t        nzx;
    area_t        nzy;
    logic [23:0]  z0;
    logic [23:0]  m0;
    logic [7:0]   e_max;
    logic [4:0]   bbx0;
    logic [4:0]   bbx1;
    logic [4:0]   bby0;
    logic [4:0]   bby1;
    logic [4:0]   cx0;
    logic [4:0]   cx1;
    logic [4:0]   cy0;
    logic [4:0]   cy1;
    logic         empty;
  } s4_t;

  // Fields that ride from the issue stage to the end, the last few only as far as
  // the plane unit
  typedef struct packed {
    meta_t       meta;
    coord_t      x0;
    coord_t      y0;
    edge_t [2:0] edges;
    logic [23:0] z0;
    logic [23:0] m0;
    logic [7:0]  e_max;
    logic [4:0]  bbx0;
    logic [4:0]  bbx1;
    logic [4:0]  bby0;
    logic [4:0]  bby1;
    logic [4:0]  cx0;
    logic [4:0]  cx1;
    logic [4:0]  cy0;
    logic [4:0]  cy1;
    logic        keep;
    logic        front;
    logic        neg;
  } carry_t;

  typedef struct packed {
    logic                zero;
    logic [23:0]         mant;
    logic [ExpWidth-1:0] n;
  } recip_t;

  function automatic logic signed [15:0] min3(
      input logic signed [15:0] a, input logic signed [15:0] b, input logic signed [15:0] c);
    logic signed [15:0] ab;
    ab = (a < b) ? a : b;
    return (ab < c) ? ab : c;
  endfunction

  function automatic logic signed [15:0] max3(
      input logic signed [15:0] a, input logic signed [15:0] b, input logic signed [15:0] c);
    logic signed [15:0] ab;
    ab = (a > b) ? a : b;
    return (ab > c) ? ab : c;
  endfunction

  // ADVANCE AND STATE TABLE
  logic advance;
  logic accept;
  logic [LastStage:0] valid_d;
  logic [LastStage:0] valid_q;
  gen_t gen_d;
  gen_t gen_q;
  logic [GenWidth:0] states_d;  // PRIM_STATE items inside the pipeline
  logic [GenWidth:0] states_q;
  rstate_t [NumGens-1:0] table_d;
  rstate_t [NumGens-1:0] table_q;
  logic state_in;
  logic state_out;
  prim_kind_e last_kind;

  logic fifo_push_valid;
  logic fifo_push_ready;
  tri_t fifo_push_data;

  assign advance = fifo_push_ready;

  // A new state may not reuse a table entry that an item in flight still reads.
  assign prim_ready_o = advance && (states_q < (GenWidth + 1)'(NumGens - 1));
  assign accept = prim_valid_i && prim_ready_o;
  assign state_in = accept && (prim_i.kind == PRIM_STATE);
  assign state_out = advance && valid_q[LastStage] && (last_kind == PRIM_STATE);

  always_comb begin
    gen_d   = gen_q;
    table_d = table_q;
    if (state_in) begin
      gen_d = gen_q + 1'b1;
      table_d[gen_d] = prim_i.state;
    end
  end

  always_comb begin
    states_d = states_q;
    if (state_in && !state_out) begin
      states_d = states_q + 1'b1;
    end else if (state_out && !state_in) begin
      states_d = states_q - 1'b1;
    end
  end

  assign valid_d = advance ? {valid_q[LastStage-1:0], accept} : valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      gen_q    <= '0;
      states_q <= '0;
      table_q  <= '0;
    end else begin
      valid_q  <= valid_d;
      gen_q    <= gen_d;
      states_q <= states_d;
      table_q  <= table_d;
    end
  end

  // STAGE 0: INPUT
  s0_t s0_d;
  s0_t s0_q;

  always_comb begin
    s0_d.meta.kind = prim_i.kind;
    s0_d.meta.slot = prim_i.slot;
    s0_d.meta.ctx = prim_i.ctx;
    s0_d.meta.tx = prim_i.tx;
    s0_d.meta.ty = prim_i.ty;
    s0_d.meta.split = prim_i.split;
    s0_d.meta.half = prim_i.half;
    s0_d.meta.prim_id = (prim_i.kind == PRIM_TRI) ? prim_i.prim_id : '0;
    s0_d.meta.rec = prim_i.rec;
    s0_d.meta.first_block = prim_i.first_block;
    s0_d.meta.state_idx = prim_i.state_idx;
    s0_d.meta.cut = prim_i.cut;
    s0_d.meta.gen = gen_d;
    s0_d.width = prim_i.width;
    s0_d.height = prim_i.height;
    s0_d.v = (prim_i.kind == PRIM_TRI) ? prim_i.v : '0;
  end

  // STAGE 1: DIFFERENCES, EXPONENT, CLIP WINDOW
  s1_t s1_d;
  s1_t s1_q;
  logic s0_scissor_en;
  logic [15:0] s0_scissor_x0;
  logic [15:0] s0_scissor_y0;
  logic [15:0] s0_scissor_x1;
  logic [15:0] s0_scissor_y1;
  logic signed [15:0] s0_px[3];
  logic signed [15:0] s0_py[3];
  logic [7:0] s0_exp[3];
  logic [20:0] s0_ox;  // tile origin, 1/256 pixel
  logic [20:0] s0_oy;

  assign s0_scissor_en = table_q[s0_q.meta.gen].scissor_en;
  assign s0_scissor_x0 = table_q[s0_q.meta.gen].scissor_x0;
  assign s0_scissor_y0 = table_q[s0_q.meta.gen].scissor_y0;
  assign s0_scissor_x1 = table_q[s0_q.meta.gen].scissor_x1;
  assign s0_scissor_y1 = table_q[s0_q.meta.gen].scissor_y1;
  assign s0_ox = {s0_q.meta.tx, 13'b0};
  assign s0_oy = {s0_q.meta.ty, 13'b0};

  always_comb begin
    s1_d.meta = s0_q.meta;
    for (int i = 0; i < 3; i++) begin
      s1_d.xr[i] = coord_t'(s0_q.v[i].x) - coord_t'(s0_ox);
      s1_d.yr[i] = coord_t'(s0_q.v[i].y) - coord_t'(s0_oy);
      s0_px[i] = s0_q.v[i].x[23:8];
      s0_py[i] = s0_q.v[i].y[23:8];
      s0_exp[i] = s0_q.v[i].inv_w[30:23];
      s1_d.frac[i] = s0_q.v[i].inv_w[22:0];
    end
    s1_d.dx1 = coord_t'(s0_q.v[1].x) - coord_t'(s0_q.v[0].x);
    s1_d.dy1 = coord_t'(s0_q.v[1].y) - coord_t'(s0_q.v[0].y);
    s1_d.dx2 = coord_t'(s0_q.v[2].x) - coord_t'(s0_q.v[0].x);
    s1_d.dy2 = coord_t'(s0_q.v[2].y) - coord_t'(s0_q.v[0].y);

    // Edge k runs from vertex k+1 to vertex k+2
    for (int k = 0; k < 3; k++) begin
      s1_d.ea[k] = coord_t'(s0_q.v[(k+1)%3].y) - coord_t'(s0_q.v[(k+2)%3].y);
      s1_d.eb[k] = coord_t'(s0_q.v[(k+2)%3].x) - coord_t'(s0_q.v[(k+1)%3].x);
    end

    s1_d.dz1 = coord_t'({1'b0, s0_q.v[1].z}) - coord_t'({1'b0, s0_q.v[0].z});
    s1_d.dz2 = coord_t'({1'b0, s0_q.v[2].z}) - coord_t'({1'b0, s0_q.v[0].z});
    s1_d.z0 = s0_q.v[0].z;

    s1_d.e_max = (s0_exp[0] > s0_exp[1]) ? s0_exp[0] : s0_exp[1];
    s1_d.e_max = (s1_d.e_max > s0_exp[2]) ? s1_d.e_max : s0_exp[2];
    for (int i = 0; i < 3; i++) begin
      s1_d.shift[i] = s1_d.e_max - s0_exp[i];
    end

    s1_d.xmin = min3(s0_px[0], s0_px[1], s0_px[2]);
    s1_d.xmax = max3(s0_px[0], s0_px[1], s0_px[2]);
    s1_d.ymin = min3(s0_py[0], s0_py[1], s0_py[2]);
    s1_d.ymax = max3(s0_py[0], s0_py[1], s0_py[2]);

    s1_d.lo_x = '0;
    s1_d.lo_y = '0;
    s1_d.hi_x = s0_q.width;
    s1_d.hi_y = s0_q.height;
    if (s0_scissor_en) begin
      s1_d.lo_x = s0_scissor_x0;
      s1_d.lo_y = s0_scissor_y0;
      if (s0_scissor_x1 < s0_q.width) begin
        s1_d.hi_x = s0_scissor_x1;
      end
      if (s0_scissor_y1 < s0_q.height) begin
        s1_d.hi_y = s0_scissor_y1;
      end
    end
  end

  // STAGE 2: MANTISSAS, TILE CLIP, FIRST PRODUCTS
  s2_t  s2_d;
  s2_t  s2_q;
  pix_t s1_ox;
  pix_t s1_oy;
  pix_t s1_row_lo;
  pix_t s1_row_hi;

  assign s1_ox = pix_t'({s1_q.meta.tx, 5'b0});
  assign s1_oy = pix_t'({s1_q.meta.ty, 5'b0});

  // Rows of the job: the whole tile, or one half of an RGBA16F tile
  assign s1_row_lo = (s1_q.meta.split && s1_q.meta.half) ? pix_t'(TileSize / 2) : '0;
  assign s1_row_hi = (s1_q.meta.split && !s1_q.meta.half) ? pix_t'(TileSize / 2 - 1) :
      pix_t'(TileSize - 1);

  always_comb begin
    s2_d.meta = s1_q.meta;
    s2_d.x0 = s1_q.xr[0];
    s2_d.y0 = s1_q.yr[0];
    s2_d.dx1 = s1_q.dx1;
    s2_d.dy1 = s1_q.dy1;
    s2_d.dx2 = s1_q.dx2;
    s2_d.dy2 = s1_q.dy2;
    s2_d.ea = s1_q.ea;
    s2_d.eb = s1_q.eb;
    s2_d.z0 = s1_q.z0;
    s2_d.e_max = s1_q.e_max;
    for (int i = 0; i < 3; i++) begin
      s2_d.m[i] = (s1_q.shift[i] >= 8'd24) ? '0 : ({1'b1, s1_q.frac[i]} >> s1_q.shift[i]);
    end

    s2_d.cx0 = pix_t'({1'b0, s1_q.lo_x}) - s1_ox;
    s2_d.cy0 = pix_t'({1'b0, s1_q.lo_y}) - s1_oy;
    s2_d.cx1 = pix_t'({1'b0, s1_q.hi_x}) + ~s1_ox;  // hi - origin - 1
    s2_d.cy1 = pix_t'({1'b0, s1_q.hi_y}) + ~s1_oy;
    s2_d.cx0 = (s2_d.cx0 < 0) ? '0 : s2_d.cx0;
    s2_d.cy0 = (s2_d.cy0 < s1_row_lo) ? s1_row_lo : s2_d.cy0;
    s2_d.cx1 = (s2_d.cx1 > pix_t'(TileSize - 1)) ? pix_t'(TileSize - 1) : s2_d.cx1;
    s2_d.cy1 = (s2_d.cy1 > s1_row_hi) ? s1_row_hi : s2_d.cy1;

    s2_d.bx0 = pix_t'(s1_q.xmin) - s1_ox;
    s2_d.bx1 = pix_t'(s1_q.xmax) - s1_ox;
    s2_d.by0 = pix_t'(s1_q.ymin) - s1_oy;
    s2_d.by1 = pix_t'(s1_q.ymax) - s1_oy;
  end

  // Area, edge constants and z plane numerators, from stage 1
  localparam int unsigned NumFirst = 12;
  coord_t first_a[NumFirst];
  coord_t first_b[NumFirst];
  logic signed [49:0] first_p[NumFirst];

  always_comb begin
    first_a[0] = s1_q.dx1;
    first_b[0] = s1_q.dy2;
    first_a[1] = s1_q.dx2;
    first_b[1] = s1_q.dy1;
    // c of edge k: X(k+1) Y(k+2) - X(k+2) Y(k+1)
    for (int k = 0; k < 3; k++) begin
      first_a[2+2*k] = s1_q.xr[(k+1)%3];
      first_b[2+2*k] = s1_q.yr[(k+2)%3];
      first_a[3+2*k] = s1_q.xr[(k+2)%3];
      first_b[3+2*k] = s1_q.yr[(k+1)%3];
    end
    first_a[8]  = s1_q.dz1;
    first_b[8]  = s1_q.dy2;
    first_a[9]  = s1_q.dz2;
    first_b[9]  = s1_q.dy1;
    first_a[10] = s1_q.dz2;
    first_b[10] = s1_q.dx1;
    first_a[11] = s1_q.dz1;
    first_b[11] = s1_q.dx2;
  end

  for (genvar i = 0; i < NumFirst; i++) begin : g_first
    chr_setup_mul #(
        .AWidth(25),
        .BWidth(25)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (advance),
        .a_i  (first_a[i]),
        .b_i  (first_b[i]),
        .c_i  ('0),
        .p_o  (first_p[i])
    );
  end

  // STAGE 3: MANTISSA DIFFERENCES, CLIPPED BOX
  s3_t  s3_d;
  s3_t  s3_q;
  pix_t s2_bbx0;
  pix_t s2_bbx1;
  pix_t s2_bby0;
  pix_t s2_bby1;

  always_comb begin
    s3_d.meta = s2_q.meta;
    s3_d.x0 = s2_q.x0;
    s3_d.y0 = s2_q.y0;
    s3_d.dx1 = s2_q.dx1;
    s3_d.dy1 = s2_q.dy1;
    s3_d.dx2 = s2_q.dx2;
    s3_d.dy2 = s2_q.dy2;
    s3_d.ea = s2_q.ea;
    s3_d.eb = s2_q.eb;
    s3_d.z0 = s2_q.z0;
    s3_d.e_max = s2_q.e_max;
    s3_d.m = s2_q.m;
    s3_d.dm1 = coord_t'({1'b0, s2_q.m[1]}) - coord_t'({1'b0, s2_q.m[0]});
    s3_d.dm2 = coord_t'({1'b0, s2_q.m[2]}) - coord_t'({1'b0, s2_q.m[0]});

    s2_bbx0 = (s2_q.bx0 > s2_q.cx0) ? s2_q.bx0 : s2_q.cx0;
    s2_bbx1 = (s2_q.bx1 < s2_q.cx1) ? s2_q.bx1 : s2_q.cx1;
    s2_bby0 = (s2_q.by0 > s2_q.cy0) ? s2_q.by0 : s2_q.cy0;
    s2_bby1 = (s2_q.by1 < s2_q.cy1) ? s2_q.by1 : s2_q.cy1;
    s3_d.empty = (s2_bbx0 > s2_bbx1) || (s2_bby0 > s2_bby1);
    s3_d.bbx0 = s2_bbx0[4:0];
    s3_d.bbx1 = s2_bbx1[4:0];
    s3_d.bby0 = s2_bby0[4:0];
    s3_d.bby1 = s2_bby1[4:0];
    s3_d.cx0 = s2_q.cx0[4:0];
    s3_d.cx1 = s2_q.cx1[4:0];
    s3_d.cy0 = s2_q.cy0[4:0];
    s3_d.cy1 = s2_q.cy1[4:0];
  end

  // 1/w plane numerators, from stage 3
  localparam int unsigned NumSecond = 8;
  coord_t second_a[NumSecond];
  coord_t second_b[NumSecond];
  logic signed [49:0] second_p[NumSecond];

  always_comb begin
    second_a[0] = s3_q.dm1;
    second_b[0] = s3_q.dy2;
    second_a[1] = s3_q.dm2;
    second_b[1] = s3_q.dy1;
    second_a[2] = s3_q.dm2;
    second_b[2] = s3_q.dx1;
    second_a[3] = s3_q.dm1;
    second_b[3] = s3_q.dx2;
    second_a[4] = coord_t'({1'b0, s3_q.m[1]});
    second_b[4] = s3_q.dy2;
    second_a[5] = coord_t'({1'b0, s3_q.m[1]});
    second_b[5] = s3_q.dx2;
    second_a[6] = coord_t'({1'b0, s3_q.m[2]});
    second_b[6] = s3_q.dy1;
    second_a[7] = coord_t'({1'b0, s3_q.m[2]});
    second_b[7] = s3_q.dx1;
  end

  for (genvar i = 0; i < NumSecond; i++) begin : g_second
    chr_setup_mul #(
        .AWidth(25),
        .BWidth(25)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (advance),
        .a_i  (second_a[i]),
        .b_i  (second_b[i]),
        .c_i  ('0),
        .p_o  (second_p[i])
    );
  end

  // STAGE 4: AREA, EDGE CONSTANTS, Z NUMERATORS
  s4_t s4_d;
  s4_t s4_q;

  always_comb begin
    s4_d.meta = s3_q.meta;
    s4_d.x0   = s3_q.x0;
    s4_d.y0   = s3_q.y0;
    s4_d.ea   = s3_q.ea;
    s4_d.eb   = s3_q.eb;
    s4_d.area = area_t'(first_p[0]) - area_t'(first_p[1]);
    for (int k = 0; k < 3; k++) begin
      s4_d.ec[k] = area_t'(first_p[2+2*k]) - area_t'(first_p[3+2*k]);
    end
    s4_d.nzx = area_t'(first_p[8]) - area_t'(first_p[9]);
    s4_d.nzy = area_t'(first_p[10]) - area_t'(first_p[11]);
    s4_d.z0 = s3_q.z0;
    s4_d.m0 = s3_q.m[0];
    s4_d.e_max = s3_q.e_max;
    s4_d.bbx0 = s3_q.bbx0;
    s4_d.bbx1 = s3_q.bbx1;
    s4_d.bby0 = s3_q.bby0;
    s4_d.bby1 = s3_q.bby1;
    s4_d.cx0 = s3_q.cx0;
    s4_d.cx1 = s3_q.cx1;
    s4_d.cy0 = s3_q.cy0;
    s4_d.cy1 = s3_q.cy1;
    s4_d.empty = s3_q.empty;
  end

  // STAGE 5: FACING, CULLING, EDGE ORIENTATION
  carry_t carry_d[IssueStage:LastStage];
  carry_t carry_q[IssueStage:LastStage];
  logic [AbsWidth-1:0] abs_d;
  logic [AbsWidth-1:0] abs_q;
  area_t nzx_q;
  area_t nzy_q;
  cull_e s4_cull;
  logic s4_front_ccw;
  logic s4_neg;
  logic s4_zero;
  logic s4_front;
  logic s4_culled;

  assign s4_cull = table_q[s4_q.meta.gen].cull;
  assign s4_front_ccw = table_q[s4_q.meta.gen].front_ccw;
  assign s4_neg = s4_q.area < 0;
  assign s4_zero = s4_q.area == '0;
  assign s4_front = s4_front_ccw ? s4_neg : !s4_neg && !s4_zero;

  always_comb begin
    unique case (s4_cull)
      CULL_NONE:  s4_culled = 1'b0;
      CULL_BACK:  s4_culled = !s4_front;
      CULL_FRONT: s4_culled = s4_front;
      default:    s4_culled = 1'b1;
    endcase
  end

  assign abs_d = AbsWidth'(s4_neg ? -s4_q.area : s4_q.area);

  carry_t issue_carry;

  always_comb begin
    issue_carry.meta = s4_q.meta;
    issue_carry.x0   = s4_q.x0;
    issue_carry.y0   = s4_q.y0;
    for (int k = 0; k < 3; k++) begin
      issue_carry.edges[k].a = s4_neg ? -26'(s4_q.ea[k]) : 26'(s4_q.ea[k]);
      issue_carry.edges[k].b = s4_neg ? -26'(s4_q.eb[k]) : 26'(s4_q.eb[k]);
      issue_carry.edges[k].c = s4_neg ? -52'(s4_q.ec[k]) : 52'(s4_q.ec[k]);
      // Top-left: a > 0, or a = 0 and b > 0, after orientation
      issue_carry.edges[k].top_left =
          s4_neg ? ((s4_q.ea[k] < 0) || ((s4_q.ea[k] == '0) && (s4_q.eb[k] < 0)))
                 : ((s4_q.ea[k] > 0) || ((s4_q.ea[k] == '0) && (s4_q.eb[k] > 0)));
    end
    issue_carry.z0 = s4_q.z0;
    issue_carry.m0 = s4_q.m0;
    issue_carry.e_max = s4_q.e_max;
    issue_carry.bbx0 = s4_q.bbx0;
    issue_carry.bbx1 = s4_q.bbx1;
    issue_carry.bby0 = s4_q.bby0;
    issue_carry.bby1 = s4_q.bby1;
    issue_carry.cx0 = s4_q.cx0;
    issue_carry.cx1 = s4_q.cx1;
    issue_carry.cy0 = s4_q.cy0;
    issue_carry.cy1 = s4_q.cy1;
    issue_carry.keep = (s4_q.meta.kind == PRIM_TRI) && !s4_zero && !s4_culled && !s4_q.empty;
    issue_carry.front = s4_front;
    issue_carry.neg = s4_neg;
  end

  // RECIPROCAL OF |A|
  logic   recip_valid;
  recip_t recip_out;
  logic   recip_push_ready;
  logic   recip_pop_valid;
  logic   recip_pop;
  recip_t recip_head;

  chr_recip #(
      .InWidth(AbsWidth)
  ) u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(advance && valid_q[IssueStage]),
      .value_i(abs_q),
      .valid_o(recip_valid),
      .zero_o (recip_out.zero),
      .mant_o (recip_out.mant),
      .exp_o  (recip_out.n)
  );

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  chr_fifo #(
      .Width($bits(recip_t)),
      .Depth(RecipQueueDepth)
  ) u_recip_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(recip_valid),
      .push_ready_o(recip_push_ready),
      .push_data_i (recip_out),
      .pop_valid_o (recip_pop_valid),
      .pop_ready_i (recip_pop),
      .pop_data_o  (recip_head),
      .count_o     (),
      .full_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign recip_pop = advance && valid_q[RecipStage];

  // STAGE 6: 1/W NUMERATORS
  area_t [NumSlopes-1:0] wait_num;
  area_t [NumSlopes-1:0] num_d[WaitStage:RecipStage];
  area_t [NumSlopes-1:0] num_q[WaitStage:RecipStage];

  // Slopes are ordered z, 1/w, P1, P2 with x before y
  always_comb begin
    wait_num[0] = nzx_q;
    wait_num[1] = nzy_q;
    wait_num[2] = area_t'(second_p[0]) - area_t'(second_p[1]);
    wait_num[3] = area_t'(second_p[2]) - area_t'(second_p[3]);
    wait_num[4] = area_t'(second_p[4]);
    wait_num[5] = -area_t'(second_p[5]);
    wait_num[6] = -area_t'(second_p[6]);
    wait_num[7] = area_t'(second_p[7]);
  end

  for (genvar k = WaitStage; k <= RecipStage; k++) begin : g_wait
    if (k == WaitStage) begin : g_first_wait
      assign num_d[k] = wait_num;
    end else begin : g_next_wait
      assign num_d[k] = num_q[k-1];
    end
  end

  // Carried fields move on unchanged except where a stage fills them
  for (genvar k = IssueStage; k <= LastStage; k++) begin : g_carry
    if (k == IssueStage) begin : g_issue
      assign carry_d[k] = issue_carry;
    end else begin : g_move
      assign carry_d[k] = carry_q[k-1];
    end
  end

  // PLANES
  plane_t [NumPlanes-1:0] planes;
  chr_setup_plane #(
      .NumPlanes(NumPlanes),
      .NumWidth (AreaWidth),
      .ExpWidth (ExpWidth)
  ) u_plane (
      .clk_i  (clk_i),
      .en_i   (advance),
      .num_i  (num_q[RecipStage]),
      .mant_i (recip_head.mant),
      .n_i    (recip_head.n),
      .neg_i  (carry_q[RecipStage].neg),
      .x0_i   (carry_q[RecipStage].x0),
      .y0_i   (carry_q[RecipStage].y0),
      .a0_i   ({24'd0, 24'd0, carry_q[RecipStage].m0, carry_q[RecipStage].z0}),
      .plane_o(planes)
  );

  // REGISTERS
  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (advance) begin
      s0_q  <= s0_d;
      s1_q  <= s1_d;
      s2_q  <= s2_d;
      s3_q  <= s3_d;
      s4_q  <= s4_d;
      abs_q <= abs_d;
      nzx_q <= s4_q.nzx;
      nzy_q <= s4_q.nzy;
    end
  end

  for (genvar k = IssueStage; k <= LastStage; k++) begin : g_carry_ff
    always_ff @(posedge clk_i) begin
      if (advance) begin
        carry_q[k] <= carry_d[k];
      end
    end
  end

  for (genvar k = WaitStage; k <= RecipStage; k++) begin : g_num_ff
    always_ff @(posedge clk_i) begin
      if (advance) begin
        num_q[k] <= num_d[k];
      end
    end
  end

  // OUTPUT
  /* verilator lint_off UNUSEDSIGNAL */  // plane inputs are spent by now
  carry_t  last;
  rstate_t last_state;  // scissor, cull and the unused face are spent too
  /* verilator lint_on UNUSEDSIGNAL */

  assign last = carry_q[LastStage];
  assign last_kind = last.meta.kind;
  assign last_state = table_q[last.meta.gen];

  always_comb begin
    fifo_push_data = '0;
    fifo_push_data.slot = last.meta.slot;
    fifo_push_data.ctx = last.meta.ctx;
    fifo_push_data.kind = last.meta.kind;
    fifo_push_data.tx = last.meta.tx;
    fifo_push_data.ty = last.meta.ty;
    fifo_push_data.rec = last.meta.rec;
    fifo_push_data.first_block = last.meta.first_block;
    fifo_push_data.state_idx = last.meta.state_idx;
    fifo_push_data.cut = last.meta.cut;
    if (last.meta.kind == PRIM_TRI) begin
      fifo_push_data.prim_id = last.meta.prim_id;
      fifo_push_data.edges = last.edges;
      fifo_push_data.z = planes[0];
      fifo_push_data.iw = planes[1];
      fifo_push_data.p1 = planes[2];
      fifo_push_data.p2 = planes[3];
      fifo_push_data.iw_exp = last.e_max;
      fifo_push_data.bbox_x0 = last.bbx0;
      fifo_push_data.bbox_y0 = last.bby0;
      fifo_push_data.bbox_x1 = last.bbx1;
      fifo_push_data.bbox_y1 = last.bby1;
      fifo_push_data.clip_x0 = 16'(last.cx0);
      fifo_push_data.clip_y0 = 16'(last.cy0);
      fifo_push_data.clip_x1 = 16'(last.cx1);
      fifo_push_data.clip_y1 = 16'(last.cy1);
      fifo_push_data.st.zs.z_test = last_state.z_test;
      fifo_push_data.st.zs.z_write = last_state.z_write;
      fifo_push_data.st.zs.z_func = last_state.z_func;
      fifo_push_data.st.zs.stencil_test = last_state.stencil_test;
      fifo_push_data.st.zs.face = last.front ? last_state.front : last_state.back;
      fifo_push_data.st.blend = last_state.blend;
      fifo_push_data.st.shader = last_state.shader;
    end
  end

  assign fifo_push_valid = valid_q[LastStage] &&
      ((last.meta.kind == PRIM_END) || ((last.meta.kind == PRIM_TRI) && last.keep));

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
  chr_fifo #(
      .Width($bits(tri_t)),
      .Depth(2)
  ) u_out_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fifo_push_valid),
      .push_ready_o(fifo_push_ready),
      .push_data_i (fifo_push_data),
      .pop_valid_o (tri_valid_o),
      .pop_ready_i (tri_ready_i),
      .pop_data_o  (tri_o),
      .count_o     (),
      .full_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
  `CHR_ASSERT_KNOWN(prim_valid_known, prim_valid_i)
  `CHR_ASSERT_KNOWN(tri_ready_known, tri_ready_i)
  `CHR_ASSERT(prim_payload_known, prim_valid_i |-> !$isunknown(prim_i.kind))
  `CHR_ASSERT(prim_held, prim_valid_i && !prim_ready_o |=> prim_valid_i && $stable(prim_i))
  `CHR_ASSERT(recip_queue_room, recip_valid |-> recip_push_ready)
  `CHR_ASSERT(recip_ready_in_time, recip_pop |-> recip_pop_valid)
  `CHR_ASSERT(zero_area_dropped, recip_pop && recip_head.zero |-> !carry_q[RecipStage].keep)
  `CHR_ASSERT(states_bounded, states_q <= (GenWidth + 1)'(NumGens - 1))
  `CHR_ASSERT(
      kept_triangle_has_box,
      fifo_push_valid && (last.meta.kind == PRIM_TRI) |-> (last.bbx0 <= last.bbx1) && (last.bby0 <= last.bby1))
  `CHR_COVER(culled_triangle, valid_q[LastStage] && (last.meta.kind == PRIM_TRI) && !last.keep)
  `CHR_COVER(stalled, valid_q[LastStage] && !advance)

endmodule
