// Types shared by the rasterizer's own modules.
package chr_raster_pkg;

  import chr_pkg::*;

  // SIZES
  localparam int unsigned TriEntries = 16;  // triangles between intake and the lanes
  localparam int unsigned TriIdxWidth = $clog2(TriEntries);
  localparam int unsigned TriRefWidth = 6;  // lane entries of one triangle, up to 2 * 16
  localparam int unsigned LaneDepth = 16;  // block entries queued per lane
  localparam int unsigned QuadsPerBlock = 16;
  localparam int unsigned CandPerLane = QuadsPerBlock / NumLanes;
  localparam int unsigned ColsPerLane = 4 / NumLanes;
  localparam int unsigned CandIdxWidth = $clog2(CandPerLane);
  localparam int unsigned QuadCountWidth = 5;  // 0 to 16 quads of a block

  // ARITHMETIC WIDTHS
  localparam int unsigned CoefWidth = 29;  // a or b times 1, 3, 5 or 7
  localparam int unsigned OffsetWidth = 36;  // sample offset inside a pixel
  localparam int unsigned ConstWidth = 54;  // c with bias and block terms
  localparam int unsigned WalkWidth = 44;  // c saturated for the walk
  localparam int unsigned EdgeWidth = 40;  // block-local edge values
  localparam int unsigned ZCoefWidth = 42;  // z slope times 1 or 3
  localparam int unsigned ZSumWidth = 52;  // z plane at a block corner

  typedef logic [TriIdxWidth-1:0] tri_idx_t;
  typedef logic [CoefWidth-1:0] coef_t;
  typedef logic [ZCoefWidth-1:0] zcoef_t;
  typedef logic [ZSumWidth-1:0] zsum_t;
  typedef logic [EdgeWidth-1:0] edge_val_t;

  // Odd multiples of one edge coefficient
  typedef struct packed {
    coef_t m1;
    coef_t m3;
    coef_t m5;
    coef_t m7;
  } coef_mul_t;

  typedef struct packed {
    logic [WalkWidth-1:0]        c;       // c plus one on a top-left edge, saturated
    coef_mul_t                   a;
    coef_mul_t                   b;
    logic [3:0][OffsetWidth-1:0] offset;  // per sample, from the pixel corner
  } edge_walk_t;

  // Per-block HiZ inputs of a triangle
  typedef struct packed {
    cmp_func_e func;
    logic      allow;
    logic      may_raise;
    logic      may_lower;
  } hiz_state_t;

  // Triangle as the block walker holds it
  typedef struct packed {
    logic                 end_mark;  // PRIM_END of the tile
    slot_t                slot;
    tri_idx_t             idx;
    logic [15:0]          rec;
    block_t               first_block;
    logic [7:0]           state_idx;
    logic                 cut;       // PRIM_END of a stopped job
    logic [NumBlocks-1:0] blocks;    // blocks to visit, none below first_block
    edge_walk_t [2:0]     edges;
    zsum_t                zlo;       // z range terms at the tile origin
    zsum_t                zhi;
    zcoef_t               zx1;
    zcoef_t               zx3;
    zcoef_t               zy1;
    zcoef_t               zy3;
    logic [TileSize-1:0]  cols;      // pixel columns inside the clip rectangle
    logic [TileSize-1:0]  rows;
    hiz_state_t           hiz;
  } walk_tri_t;

  // Coefficients times the coordinates of the walked block
  typedef struct packed {
    coef_t [2:0] x;   // a of each edge times bx
    coef_t [2:0] y;   // b of each edge times by
    zcoef_t      zx;  // z slope in x times bx
    zcoef_t      zy;
  } block_step_t;

  typedef enum logic [1:0] {
    ITEM_BLOCK = 2'd0,
    ITEM_NULL  = 2'd1,  // closes a triangle that visits no block
    ITEM_END   = 2'd2
  } item_kind_e;

  // One step of the walk
  typedef struct packed {
    item_kind_e kind;
    logic       last;  // last item of its triangle
    slot_t      slot;
    tri_idx_t   idx;
    logic [1:0] bx;
    logic [1:0] by;
    hiz_state_t hiz;
  } walk_item_t;

  // Block result at the push stage
  typedef struct packed {
    walk_item_t                                   item;
    depth_t                                       zmin;
    depth_t                                       zmax;
    logic [QuadsPerBlock-1:0][SamplesPerQuad-1:0] coverage;  // quad 4*qy+qx of the block
  } block_cov_t;

  // Tile end as it waits for the lanes
  typedef struct packed {
    slot_t   slot;
    logic    cut;
    resume_t resume;
  } tile_end_t;

  // Work queued for one lane
  typedef struct packed {
    logic                                       end_mark;
    slot_t                                      slot;
    tri_idx_t                                   idx;
    logic [1:0]                                 bx;
    logic [1:0]                                 by;
    logic [CandPerLane-1:0][SamplesPerQuad-1:0] coverage;
  } lane_entry_t;

  // Triangle fields copied into every quad
  typedef struct packed {
    slot_t       slot;
    ctx_t        ctx;
    logic [7:0]  tx;
    logic [7:0]  ty;
    logic [23:0] prim_id;
    plane_t      z;
    plane_t      iw;
    plane_t      p1;
    plane_t      p2;
    logic [7:0]  iw_exp;
    quad_state_t st;
  } tri_attr_t;

  // BLOCK COORDINATE MULTIPLES
  function automatic coef_t coef_times(input coef_t one, input coef_t three, input logic [1:0] k);
    case (k)
      2'd0: return '0;
      2'd1: return one;
      2'd2: return one << 1;
      default: return three;
    endcase
  endfunction

  function automatic zcoef_t zcoef_times(input zcoef_t one, input zcoef_t three,
                                         input logic [1:0] k);
    case (k)
      2'd0: return '0;
      2'd1: return one;
      2'd2: return one << 1;
      default: return three;
    endcase
  endfunction

endpackage
