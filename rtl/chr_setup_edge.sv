// Geometry stages of triangle setup: differences, clip window, products, edge constants.
module chr_setup_edge
  import chr_pkg::*;
  import chr_setup_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        en_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the state table takes prim_i.state
    input  prim_t                       prim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gen_t                        gen_i,    // state table entry of prim_i
    input  rstate_t  [     NumGens-1:0] table_i,
    output geom_t                       geom_o,   // stage 4
    output product_t [NumWProducts-1:0] wprod_o   // 1/w products, one stage later
);

  typedef logic signed [17:0] pix_t;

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
    s0_d.meta.gen = gen_i;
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

  assign s0_scissor_en = table_i[s0_q.meta.gen].scissor_en;
  assign s0_scissor_x0 = table_i[s0_q.meta.gen].scissor_x0;
  assign s0_scissor_y0 = table_i[s0_q.meta.gen].scissor_y0;
  assign s0_scissor_x1 = table_i[s0_q.meta.gen].scissor_x1;
  assign s0_scissor_y1 = table_i[s0_q.meta.gen].scissor_y1;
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
  coord_t   first_a[NumFirst];
  coord_t   first_b[NumFirst];
  product_t first_p[NumFirst];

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
        .en_i (en_i),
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
  coord_t second_a[NumWProducts];
  coord_t second_b[NumWProducts];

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

  for (genvar i = 0; i < NumWProducts; i++) begin : g_second
    chr_setup_mul #(
        .AWidth(25),
        .BWidth(25)
    ) u_mul (
        .clk_i(clk_i),
        .en_i (en_i),
        .a_i  (second_a[i]),
        .b_i  (second_b[i]),
        .c_i  ('0),
        .p_o  (wprod_o[i])
    );
  end

  // STAGE 4: AREA, EDGE CONSTANTS, Z NUMERATORS
  geom_t s4_d;
  geom_t s4_q;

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

  assign geom_o = s4_q;

  // REGISTERS
  // Data is not reset
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      s0_q <= s0_d;
      s1_q <= s1_d;
      s2_q <= s2_d;
      s3_q <= s3_d;
      s4_q <= s4_d;
    end
  end

endmodule
