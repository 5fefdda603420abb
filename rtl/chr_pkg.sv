// Shared types, enums and build constants of Cheonan-RBE.
package chr_pkg;

  // Every unit reads only some of the shared constants.
  /* verilator lint_off UNUSEDPARAM */

  // BUILD
`ifdef CHR_SMALL
  localparam int unsigned NumLanes = 1;
  localparam int unsigned NumTexUnits = 1;
  localparam int unsigned NumContexts = 2;
  localparam int unsigned MaxAniso = 4;
  localparam int unsigned AxiDataWidth = 128;
`else
  localparam int unsigned NumLanes = 2;
  localparam int unsigned NumTexUnits = 2;
  localparam int unsigned NumContexts = 4;
  localparam int unsigned MaxAniso = 16;
  localparam int unsigned AxiDataWidth = 256;
`endif

  // WIDTHS
  localparam int unsigned CtxWidth = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned AxiIdWidth = CtxWidth;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;
  localparam int unsigned AddrWidth = 32;
  localparam int unsigned RegAddrWidth = 12;
  localparam int unsigned RegDataWidth = 32;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineBits = 512;

  // TILE GEOMETRY
  localparam int unsigned NumSlots = 2;
  localparam int unsigned TileSize = 32;  // pixels per side
  localparam int unsigned QuadsPerSide = 16;
  localparam int unsigned BlocksPerSide = 4;  // 8x8 pixel blocks
  localparam int unsigned NumBlocks = BlocksPerSide * BlocksPerSide;
  localparam int unsigned SamplesPerQuad = 16;
  localparam int unsigned WordBits = 512;  // one quad of one plane
  localparam int unsigned WordsPerLane = (QuadsPerSide * QuadsPerSide) / NumLanes;
  localparam int unsigned WordAddrWidth = $clog2(WordsPerLane);
  localparam int unsigned PlaneRdLatency = 2;  // read request to data, clocks

  // LOOKUP-TABLE UNITS
  localparam int unsigned RecipLatency = 4;  // input to result, clocks
  localparam int unsigned Log2Latency = 2;

  // ORDERING
  localparam int unsigned ScoreboardDepth = 256;
  localparam int unsigned TagWidth = 8;

  // MEMORY PORT CLIENTS
  localparam int unsigned RdCmd = 0;
  localparam int unsigned RdFetch = 1;
  localparam int unsigned RdTileBuf = 2;
  localparam int unsigned RdTexBase = 3;  // unit u: descriptors 3+2u, lines 4+2u
  localparam int unsigned NumRdClients = RdTexBase + 2 * NumTexUnits;
  localparam int unsigned WrTileBuf = 0;
  localparam int unsigned NumWrClients = 1;
  localparam int unsigned MemTagWidth = 8;
  localparam int unsigned MemLenWidth = 8;  // beats minus one

  // FAULT SOURCES
  localparam int unsigned FaultMemPort = 0;
  localparam int unsigned FaultCmd = 1;
  localparam int unsigned FaultFetch = 2;
  localparam int unsigned FaultTexBase = 3;  // unit u: 3+u
  localparam int unsigned NumFaultSources = FaultTexBase + NumTexUnits;

  // TEXTURE
  localparam int unsigned TexTagWidth = 16;
  localparam int unsigned TexMissEntries = 64;
  localparam int unsigned TexelCntWidth = 10;  // texels of one request, at most 4 x 8 x 16

  // PREEMPTION
  localparam int unsigned SaveRecordOffset = 32768;  // record after the two planes
  localparam int unsigned SaveRecordBytes = 256;
  localparam int unsigned SaveAreaBytes = SaveRecordOffset + SaveRecordBytes;

  // SCALARS
  typedef logic [CtxWidth-1:0] ctx_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [$clog2(NumSlots)-1:0] slot_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [WordBits-1:0] word_t;
  typedef logic [23:0] depth_t;
  typedef logic [3:0] block_t;
  typedef logic [63:0] color_t;  // R, G, B, A in 16-bit fields, R in bits 15:0

  // ENUMS
  typedef enum logic [2:0] {
    CMP_NEVER    = 3'd0,
    CMP_LESS     = 3'd1,
    CMP_EQUAL    = 3'd2,
    CMP_LEQUAL   = 3'd3,
    CMP_GREATER  = 3'd4,
    CMP_NOTEQUAL = 3'd5,
    CMP_GEQUAL   = 3'd6,
    CMP_ALWAYS   = 3'd7
  } cmp_func_e;

  typedef enum logic [2:0] {
    SOP_KEEP      = 3'd0,
    SOP_ZERO      = 3'd1,
    SOP_REPLACE   = 3'd2,
    SOP_INCR      = 3'd3,
    SOP_DECR      = 3'd4,
    SOP_INVERT    = 3'd5,
    SOP_INCR_WRAP = 3'd6,
    SOP_DECR_WRAP = 3'd7
  } stencil_op_e;

  typedef enum logic [2:0] {
    BEQ_ADD     = 3'd0,
    BEQ_SUB     = 3'd1,
    BEQ_REV_SUB = 3'd2,
    BEQ_MIN     = 3'd3,
    BEQ_MAX     = 3'd4
  } blend_eq_e;

  typedef enum logic [3:0] {
    BF_ZERO                     = 4'd0,
    BF_ONE                      = 4'd1,
    BF_SRC_COLOR                = 4'd2,
    BF_ONE_MINUS_SRC_COLOR      = 4'd3,
    BF_DST_COLOR                = 4'd4,
    BF_ONE_MINUS_DST_COLOR      = 4'd5,
    BF_SRC_ALPHA                = 4'd6,
    BF_ONE_MINUS_SRC_ALPHA      = 4'd7,
    BF_DST_ALPHA                = 4'd8,
    BF_ONE_MINUS_DST_ALPHA      = 4'd9,
    BF_CONSTANT_COLOR           = 4'd10,
    BF_ONE_MINUS_CONSTANT_COLOR = 4'd11,
    BF_CONSTANT_ALPHA           = 4'd12,
    BF_ONE_MINUS_CONSTANT_ALPHA = 4'd13,
    BF_SRC_ALPHA_SATURATE       = 4'd14
  } blend_factor_e;

  typedef enum logic [1:0] {
    CULL_NONE  = 2'd0,
    CULL_BACK  = 2'd1,
    CULL_FRONT = 2'd2,
    CULL_ALL   = 2'd3
  } cull_e;

  typedef enum logic [1:0] {
    LOAD_CLEAR     = 2'd0,
    LOAD_LOAD      = 2'd1,
    LOAD_DONT_CARE = 2'd2
  } load_op_e;

  typedef enum logic [3:0] {
    FMT_RGBA8    = 4'd0,
    FMT_SRGB8_A8 = 4'd1,
    FMT_RGB565   = 4'd2,
    FMT_RGBA4    = 4'd3,
    FMT_RGB10A2  = 4'd4,
    FMT_R8       = 4'd5,
    FMT_RG8      = 4'd6,
    FMT_RGBA16F  = 4'd7,
    FMT_D24S8    = 4'd8
  } format_e;

  typedef enum logic [1:0] {
    WRAP_REPEAT = 2'd0,
    WRAP_MIRROR = 2'd1,
    WRAP_CLAMP  = 2'd2
  } wrap_e;

  typedef enum logic [1:0] {
    MIP_NONE    = 2'd0,
    MIP_NEAREST = 2'd1,
    MIP_LINEAR  = 2'd2
  } mip_mode_e;

  typedef enum logic [3:0] {
    FAULT_NONE        = 4'd0,
    FAULT_WIN_READ    = 4'd1,
    FAULT_WIN_WRITE   = 4'd2,
    FAULT_AXI_READ    = 4'd3,
    FAULT_AXI_WRITE   = 4'd4,
    FAULT_BAD_COMMAND = 4'd5,
    FAULT_BAD_RECORD  = 4'd6,
    FAULT_BAD_DESC    = 4'd7
  } fault_cause_e;

  typedef enum logic [2:0] {
    SLOT_FREE    = 3'd0,
    SLOT_PREPARE = 3'd1,
    SLOT_RASTER  = 3'd2,
    SLOT_DRAIN   = 3'd3,
    SLOT_STORE   = 3'd4
  } slot_state_e;

  typedef enum logic [1:0] {
    PRIM_TRI   = 2'd0,
    PRIM_STATE = 2'd1,
    PRIM_END   = 2'd2
  } prim_kind_e;

  // REGISTER BLOCK OUTPUTS
  typedef struct packed {
    addr_t base;
    addr_t limit;  // last byte inside the window
    logic  rd;
    logic  wr;
  } window_t;

  typedef struct packed {
    logic                  enable;
    logic                  priority_ctx;
    logic [3:0]            weight;
    logic [15:0]           prio_burst;
    window_t [3:0]         win;
    logic [15:0]           reg_rate;
    logic [15:0]           reg_burst;
    logic [7:0]            way_mask;
    logic [6:0]            miss_share;
    logic [8:0]            quad_quota;
    addr_t                 save_base;
    addr_t                 save_size;
    addr_t                 ring_base;
    logic [4:0]            ring_log2size;
    logic [15:0]           ring_head;
  } ctx_cfg_t;

  typedef struct packed {logic hiz_disable;} global_cfg_t;

  typedef struct packed {
    logic         valid;
    ctx_t         ctx;
    fault_cause_e cause;
    addr_t        addr;
  } fault_evt_t;

  // RENDER PASS
  typedef struct packed {
    ctx_t        ctx;
    logic [15:0] ring_next;  // ring index after this command
    logic [15:0] width;
    logic [15:0] height;
    logic [7:0]  tiles_x;
    logic [7:0]  tiles_y;
    addr_t       tile_table;
    addr_t       tex_desc_base;
    addr_t       state_base;
    addr_t       color_base;
    addr_t       color_pitch;
    format_e     color_fmt;
    addr_t       depth_base;
    load_op_e    color_load;
    load_op_e    depth_load;
    logic        color_store;
    logic        depth_store;
    logic [63:0] clear_color;  // as stored, RGBA16F uses all 64 bits
    depth_t      clear_depth;
    logic [7:0]  clear_stencil;
  } pass_t;

  // Resume point of a preempted tile
  typedef struct packed {
    logic [15:0] rec;    // first stream record not finished
    block_t      block;  // first 8x8 block of that record not rasterized
    logic [7:0]  state;  // state index in force at rec
  } resume_t;

  typedef struct packed {
    slot_t       slot;
    logic [7:0]  tx;
    logic [7:0]  ty;
    logic [15:0] index;  // tile index k of the pass
    logic        half;   // RGBA16F: lower 32x16 half of the tile
    logic        first_of_pass;
    logic        last_of_pass;
    logic        restore;  // prepare from the save area and resume
    resume_t     resume;
    addr_t       save_base;
    pass_t       pass;
  } tile_job_t;

  // RENDER STATE
  typedef struct packed {
    cmp_func_e   func;
    stencil_op_e sfail;
    stencil_op_e zfail;
    stencil_op_e zpass;
    logic [7:0]  ref_value;
    logic [7:0]  read_mask;
    logic [7:0]  write_mask;
  } stencil_face_t;

  typedef struct packed {
    logic          z_test;
    logic          z_write;
    cmp_func_e     z_func;
    logic          stencil_test;
    stencil_face_t face;  // the face that the triangle shows
  } zs_state_t;

  typedef struct packed {
    logic          enable;
    blend_eq_e     eq_rgb;
    blend_eq_e     eq_alpha;
    blend_factor_e src_rgb;
    blend_factor_e dst_rgb;
    blend_factor_e src_alpha;
    blend_factor_e dst_alpha;
    logic [31:0]   constant;
    logic [3:0]    write_mask;  // R, G, B, A in bits 0 to 3
    logic          dither;
  } blend_t;

  typedef struct packed {
    logic [7:0]  program_id;
    logic [31:0] constant;
    logic        discards;
    logic        writes_depth;
    logic        early_z_off;
  } shader_state_t;

  typedef struct packed {
    logic          z_test;
    logic          z_write;
    cmp_func_e     z_func;
    logic          stencil_test;
    stencil_face_t front;
    stencil_face_t back;
    cull_e         cull;
    logic          front_ccw;
    logic          scissor_en;
    logic [15:0]   scissor_x0;
    logic [15:0]   scissor_y0;
    logic [15:0]   scissor_x1;
    logic [15:0]   scissor_y1;
    blend_t        blend;
    shader_state_t shader;
  } rstate_t;

  // State that travels with every quad after setup.
  typedef struct packed {
    zs_state_t     zs;
    blend_t        blend;
    shader_state_t shader;
  } quad_state_t;

  // PRIMITIVES
  typedef struct packed {
    logic signed [23:0] x;
    logic signed [23:0] y;
    depth_t             z;
    logic [31:0]        inv_w;
  } vertex_t;

  typedef struct packed {
    slot_t          slot;
    ctx_t           ctx;
    prim_kind_e     kind;
    logic [7:0]     tx;
    logic [7:0]     ty;
    logic           split;  // RGBA16F: the tile is rendered in two halves ...
    logic           half;   // ... and this is the lower one
    logic [15:0]    width;
    logic [15:0]    height;
    logic [23:0]    prim_id;
    logic [15:0]    rec;          // stream record index, first record not sent for PRIM_END
    block_t         first_block;  // first 8x8 block to rasterize
    logic [7:0]     state_idx;    // state index in force
    logic           cut;          // PRIM_END of a stopped job
    vertex_t [2:0]  v;
    rstate_t        state;  // for PRIM_STATE
  } prim_t;

  typedef struct packed {
    logic signed [25:0] a;
    logic signed [25:0] b;
    logic signed [51:0] c;
    logic               top_left;
  } edge_t;

  typedef struct packed {
    logic signed [47:0] c;
    logic signed [39:0] x;
    logic signed [39:0] y;
  } plane_t;

  typedef struct packed {
    slot_t         slot;
    ctx_t          ctx;
    prim_kind_e    kind;  // PRIM_TRI or PRIM_END
    logic [7:0]    tx;
    logic [7:0]    ty;
    logic [23:0]   prim_id;
    logic [15:0]   rec;
    block_t        first_block;
    logic [7:0]    state_idx;
    logic          cut;
    edge_t [2:0]   edges;
    plane_t        z;
    plane_t        iw;
    plane_t        p1;
    plane_t        p2;
    logic [7:0]    iw_exp;
    logic [4:0]    bbox_x0;
    logic [4:0]    bbox_y0;
    logic [4:0]    bbox_x1;  // inclusive
    logic [4:0]    bbox_y1;
    logic [15:0]   clip_x0;  // pixel clip rectangle in the tile, inclusive
    logic [15:0]   clip_y0;
    logic [15:0]   clip_x1;
    logic [15:0]   clip_y1;
    quad_state_t   st;
  } tri_t;

  // QUADS
  typedef struct packed {
    slot_t         slot;
    ctx_t          ctx;
    logic [7:0]    tx;
    logic [7:0]    ty;
    logic [3:0]    qx;
    logic [3:0]    qy;
    logic [15:0]   coverage;
    logic [23:0]   prim_id;
    plane_t        z;
    plane_t        iw;
    plane_t        p1;
    plane_t        p2;
    logic [7:0]    iw_exp;
    quad_state_t   st;
  } quad_t;

  typedef struct packed {
    tag_t  tag;
    logic  late;
    quad_t q;
  } tagged_quad_t;

  typedef struct packed {
    slot_t                  slot;
    ctx_t                   ctx;
    logic [3:0]             qx;
    logic [3:0]             qy;
    logic                   late;
    logic                   kill;  // context halted: write nothing
    logic [15:0]            coverage;
    color_t [15:0]          color;
    logic [3:0][23:0]       depth;
    plane_t                 z;
    quad_state_t            st;
  } retire_t;

  // SHADER PORTS
  typedef struct packed {
    tag_t              tag;
    ctx_t              ctx;
    logic [7:0]        program_id;
    logic [31:0]       constant;
    logic [23:0]       prim_id;
    logic [15:0]       x;
    logic [15:0]       y;
    logic [15:0]       coverage;
    logic [3:0][16:0]  b1;
    logic [3:0][16:0]  b2;
    logic [3:0][31:0]  inv_w;
  } shader_quad_t;

  typedef struct packed {
    tag_t              tag;
    color_t [15:0]     color;
    logic [3:0][23:0]  depth;
    logic [15:0]       discard;
  } shader_ret_t;

  typedef struct packed {
    logic [TexTagWidth-1:0] tag;
    ctx_t                   ctx;
    logic [7:0]             desc;
    logic                   explicit_lod;
    logic signed [15:0]     lod;
    logic [3:0][31:0]       s;
    logic [3:0][31:0]       t;
  } tex_req_t;

  typedef struct packed {
    logic [TexTagWidth-1:0] tag;
    color_t [3:0]           texel;
  } tex_rsp_t;

  typedef logic [NumContexts-1:0] tex_ready_t;  // request ready, one bit per context

  // TILE BUFFER PORTS
  typedef struct packed {
    slot_t      slot;
    word_addr_t word;
  } plane_rd_t;

  typedef struct packed {
    slot_t      slot;
    word_addr_t word;
    word_t      data;
  } plane_wr_t;

  typedef struct packed {
    slot_t  slot;
    block_t block;
    depth_t zmin;
    depth_t zmax;
  } hiz_set_t;

  typedef struct packed {
    depth_t zmin;
    depth_t zmax;
  } hiz_bound_t;

  typedef struct packed {
    slot_t  slot;
    block_t block;
    logic   written;  // zmin and zmax hold written depths
    depth_t zmin;
    depth_t zmax;
    logic   rel_raise;  // pending counts released
    logic   rel_lower;
  } hiz_upd_t;

  // MEMORY PORT CLIENTS
  typedef struct packed {
    ctx_t                   ctx;
    addr_t                  addr;
    logic [MemLenWidth-1:0] len;
    logic [MemTagWidth-1:0] tag;
    logic                   exempt;  // drain or save: issued without tokens, still charged
  } mem_rd_req_t;

  typedef struct packed {
    ctx_t                    ctx;
    logic [MemTagWidth-1:0]  tag;
    logic [AxiDataWidth-1:0] data;
    logic                    last;
    logic                    err;
  } mem_rd_rsp_t;

  typedef struct packed {
    ctx_t                   ctx;
    addr_t                  addr;
    logic [MemLenWidth-1:0] len;
    logic                   exempt;
  } mem_wr_req_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } mem_wr_dat_t;

  typedef struct packed {
    ctx_t ctx;
    logic err;
  } mem_wr_rsp_t;

  // SHARED FUNCTIONS
  // These helpers read a few fields of wide arguments.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic depth_may_raise(input quad_state_t st);
    logic writes;
    writes = st.zs.z_test && st.zs.z_write;
    return writes && (st.shader.writes_depth || st.zs.z_func inside {CMP_GREATER, CMP_GEQUAL,
        CMP_NOTEQUAL, CMP_ALWAYS});
  endfunction

  function automatic logic depth_may_lower(input quad_state_t st);
    logic writes;
    writes = st.zs.z_test && st.zs.z_write;
    return writes && (st.shader.writes_depth || st.zs.z_func inside {CMP_LESS, CMP_LEQUAL,
        CMP_NOTEQUAL, CMP_ALWAYS});
  endfunction

  // Log2 of the bytes per pixel or texel of a format
  function automatic logic [1:0] format_bytes_log(input format_e fmt);
    case (fmt)
      FMT_R8:                         return 2'd0;
      FMT_RGB565, FMT_RGBA4, FMT_RG8: return 2'd1;
      FMT_RGBA16F:                    return 2'd3;
      default:                        return 2'd2;
    endcase
  endfunction

  function automatic logic [3:0] format_bytes(input format_e fmt);
    return 4'd1 << format_bytes_log(fmt);
  endfunction

  function automatic logic format_is_target(input format_e fmt);
    return fmt inside {FMT_RGBA8, FMT_SRGB8_A8, FMT_RGB565, FMT_RGBA4, FMT_RGB10A2, FMT_R8,
        FMT_RG8, FMT_RGBA16F};
  endfunction

  function automatic logic quad_is_late_by_state(input quad_state_t st);
    return st.shader.discards || st.shader.writes_depth || st.shader.early_z_off;
  endfunction

  function automatic block_t quad_block(input logic [3:0] qx, input logic [3:0] qy);
    return {qy[3:2], qx[3:2]};
  endfunction

  function automatic word_addr_t quad_word(input logic [3:0] qx, input logic [3:0] qy);
    logic [7:0] linear;
    linear = {qy, qx};
    return word_addr_t'(linear >> $clog2(NumLanes));
  endfunction

  // Unorm code widened by repeating its from_bits from the top until to_bits (up to 16) are
  // filled. Every caller passes constant widths, so this is wiring.
  function automatic logic [15:0] unorm_widen(input logic [15:0] value,
                                              input int unsigned from_bits,
                                              input int unsigned to_bits);
    logic [31:0] top;
    logic [31:0] pattern;
    top = 32'(value) << (32 - from_bits);
    pattern = '0;
    for (int unsigned copy = 0; copy < 16; copy++) begin
      pattern = pattern | (top >> (from_bits * copy));
    end
    return 16'(pattern >> (32 - to_bits));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
