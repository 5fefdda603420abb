// Widths, stage numbers and types shared by the modules of triangle setup.
package chr_setup_pkg;

  import chr_pkg::*;

  // SIZES
  localparam int unsigned AreaWidth = 51;  // signed area and plane numerators
  localparam int unsigned AbsWidth = AreaWidth - 1;
  localparam int unsigned ExpWidth = $clog2(AbsWidth);
  localparam int unsigned ProductWidth = 50;  // 25x25 products
  localparam int unsigned NumGens = 8;  // state table entries
  localparam int unsigned GenWidth = $clog2(NumGens);
  localparam int unsigned NumPlanes = 4;  // z, 1/w, P1, P2
  localparam int unsigned NumSlopes = 2 * NumPlanes;
  localparam int unsigned NumWProducts = 8;  // 1/w plane numerator products

  // STAGES
  // The reciprocal unit has no enable, so its results wait in a queue that is
  // read RecipLatency + 1 stages after the issue stage.
  localparam int unsigned IssueStage = 5;  // |A| enters the reciprocal unit
  localparam int unsigned WaitStage = 6;  // plane numerators ready
  localparam int unsigned RecipStage = WaitStage + RecipLatency;  // reciprocal read
  localparam int unsigned PlaneLatency = 9;
  localparam int unsigned LastStage = RecipStage + PlaneLatency;

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic signed [24:0] coord_t;
  typedef logic signed [AreaWidth-1:0] area_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  typedef struct packed {
    prim_kind_e  kind;
    slot_t       slot;
    ctx_t        ctx;
    logic [7:0]  tx;
    logic [7:0]  ty;
    logic        split;        // RGBA16F: one half of the tile's rows ...
    logic        half;         // ... rows 16 to 31, else rows 0 to 15
    logic [23:0] prim_id;
    logic [15:0] rec;
    block_t      first_block;
    logic [7:0]  state_idx;
    logic        cut;
    gen_t        gen;
  } meta_t;

  // Triangle after the geometry stages: edges before orientation, signed area,
  // z plane numerators and the clipped box in tile pixels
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
  } geom_t;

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

endpackage
