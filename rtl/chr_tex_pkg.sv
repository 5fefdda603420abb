// Types and constants private to the texture path.
package chr_tex_pkg;

  import chr_pkg::*;

  // Every unit reads only some of the constants.
  /* verilator lint_off UNUSEDPARAM */

  // CACHE GEOMETRY
  localparam int unsigned TexBanks = 4;  // set[1:0] selects the bank
  localparam int unsigned TexSetsPerBank = 16;
  localparam int unsigned TexWays = 8;
  localparam int unsigned TexLinesPerBank = TexSetsPerBank * TexWays;
  localparam int unsigned TexTexels = 16;  // texels of one level step
  localparam int unsigned LineAddrWidth = AddrWidth - 6;
  localparam int unsigned BankWidth = $clog2(TexBanks);
  localparam int unsigned SetHiWidth = $clog2(TexSetsPerBank);
  localparam int unsigned WayWidth = $clog2(TexWays);
  localparam int unsigned LineIdxWidth = $clog2(TexLinesPerBank);
  localparam int unsigned BeatsPerLine = LineBits / AxiDataWidth;
  localparam int unsigned BeatWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;

  // QUEUES
  localparam int unsigned TexStepInDepth = 16;  // level steps per context ahead of the split
  localparam int unsigned TexInDepth = 4;  // split steps per context ahead of the tag stage
  localparam int unsigned TexStepDepth = 64;  // tagged steps per context ahead of the data stage
  localparam int unsigned TexOutDepth = 4;
  localparam int unsigned PinWidth = $clog2(NumContexts * TexStepDepth + 4) + 1;
  localparam int unsigned AgeWidth = $clog2(NumContexts * TexStepDepth + 4) + 3;

  // MISS TRACKER
  localparam int unsigned MissPerBank = TexMissEntries / TexBanks;
  localparam int unsigned MissCountWidth = $clog2(TexMissEntries + 1);
  localparam int unsigned MissBankCountWidth = $clog2(MissPerBank + 1);

  // DESCRIPTORS
  localparam int unsigned DescPerContext = 4;  // entries that only the context fills
  localparam int unsigned DescEntries = NumContexts * DescPerContext;
  localparam int unsigned DescSlotWidth = $clog2(DescPerContext);
  localparam int unsigned DescIdxWidth = $clog2(DescEntries);
  localparam int unsigned MaxLevels = 16;
  localparam int unsigned LevelWidth = 4;
  localparam int unsigned LevelOffWidth = 22;  // level start, in lines from BASE
  localparam int unsigned DescBeats = (32 + AxiBeatBytes - 1) / AxiBeatBytes;

  // FORMATS AND PROBES
  localparam int unsigned TexelBits = 64;  // bits of one texel in the cache's return
  localparam int unsigned ProbeLogWidth = 3;  // log2 of the probe count, 0 to 4
  localparam int unsigned MaxProbeLog = $clog2(MaxAniso);
  localparam int unsigned DiffWidth = 33;  // quad difference of a 16.16 coordinate

  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [TexWays-1:0] way_mask_t;  // TEX_WAYS of a context
  typedef logic [MissCountWidth-1:0] miss_share_t;  // MISS_SHARE of a context
  typedef logic [TexBanks-1:0][MissBankCountWidth-1:0] bank_count_t;  // miss entries per bank

  // DESCRIPTOR
  typedef struct packed {
    line_addr_t  base;
    format_e     fmt;
    logic [ProbeLogWidth-1:0] aniso_log;  // MAX_ANISO limited to the build
    logic [12:0] width;
    logic [12:0] height;
    wrap_e       wrap_s;
    wrap_e       wrap_t;
    logic        mag_linear;
    logic        min_linear;
    mip_mode_e   mip;
    logic [3:0]  levels;
    logic [7:0]  min_lod;
    logic [7:0]  max_lod;
  } tex_desc_t;

  // LEVEL CHOICE OF A REQUEST
  typedef struct packed {
    logic                  linear;
    logic                  two_level;
    logic [LevelWidth-1:0] l0;
    logic [LevelWidth-1:0] l1;
    logic [7:0]            mip_w;
    logic [ProbeLogWidth-1:0] probe_log;
    logic                  major_y;  // probes along the quad's y difference
  } tex_lod_t;

  // REQUEST WAITING FOR ITS LEVEL CHOICE
  typedef struct packed {
    ctx_t                    ctx;
    logic [TexTagWidth-1:0]  tag;
    logic                    zero;
    logic                    holds_entry;  // counted in the entry's use count
    logic [DescIdxWidth-1:0] entry;
    tex_desc_t               desc;
    logic [3:0][31:0]        s;      // signed 16.16
    logic [3:0][31:0]        t;
    logic [1:0][DiffWidth-1:0] ds;   // pixel 1 - pixel 0, pixel 2 - pixel 0
    logic [1:0][DiffWidth-1:0] dt;
  } tex_coord_t;

  // LEVEL STEP, ADDRESS UNIT TO CACHE
  // Texel 4p+k of pixel p: k = 0 (x0, y0), 1 (x1, y0), 2 (x0, y1), 3 (x1, y1).
  typedef struct packed {
    line_addr_t            line;
    logic [BankWidth-1:0]  bank;
    logic [SetHiWidth-1:0] set_hi;
    logic [3:0]            offset;
  } tex_texel_t;

  // Fields that ride with a step to the filter. The steps of a request are
  // probe 0 (first level, then second level when two_level), probe 1, and so
  // on. Steps of other contexts may come between them.
  typedef struct packed {
    logic [TexTagWidth-1:0] tag;
    logic                   zero;       // answer with zero texels
    logic                   two_level;  // one of two mip levels
    logic                   second;     // the second level
    logic [7:0]             mip_w;
    logic [3:0][7:0]        fu;
    logic [3:0][7:0]        fv;
    format_e                fmt;
    logic [TexTexels-1:0][1:0] byte_sel;   // first byte of the texel in its word
    logic [ProbeLogWidth-1:0]  probe_log;  // log2 of the probe count
    logic                   first;      // first step of the request
    logic                   last;       // last step of the request
  } tex_meta_t;

  typedef struct packed {
    ctx_t                       ctx;
    logic                       zero;   // no lines
    tex_texel_t [TexTexels-1:0] texel;
    tex_meta_t                  meta;
  } tex_step_t;

  // SPLIT STEP, AT MOST ONE LINE PER BANK
  typedef struct packed {
    logic                  valid;
    line_addr_t            line;
    logic [SetHiWidth-1:0] set_hi;
    logic [TexTexels-1:0]  mask;
  } tex_sub_line_t;

  typedef struct packed {
    logic                         last;    // last part of the level step
    tex_sub_line_t [TexBanks-1:0] lines;
    logic [TexTexels-1:0][3:0]    offset;
    tex_meta_t                    meta;
  } tex_sub_t;

  // AGE OF A TAGGED STEP
  // The major count stops while a head has waited long, and the minor count then numbers the
  // steps tagged in the pause, so they still leave oldest first.
  typedef struct packed {
    logic [AgeWidth-1:0] major;
    logic [AgeWidth-1:0] minor;
  } tex_age_t;

  // WHAT A BLOCKED CONTEXT WAITS FOR
  typedef struct packed {
    logic way;    // a free way of its set, released by a last unpin in its mask
    logic entry;  // a free miss entry of a bank, released by any fill
    logic share;  // room in its own share or bank limit, released by its own fill
  } tex_block_cause_t;

  // TAGGED STEP, TAG STAGE TO DATA STAGE
  typedef struct packed {
    logic                                last;
    logic [TexBanks-1:0]                 line_valid;
    logic [TexBanks-1:0][SetHiWidth-1:0] set_hi;
    logic [TexBanks-1:0][WayWidth-1:0]   way;
    logic [TexTexels-1:0]                use_texel;
    logic [TexTexels-1:0][BankWidth-1:0] texel_bank;
    logic [TexTexels-1:0][3:0]           offset;
    tex_age_t                            age;
    tex_meta_t                           meta;
  } tex_ref_t;

  // TEXELS, CACHE TO FILTER
  typedef struct packed {
    ctx_t                       ctx;
    tex_meta_t                  meta;
    logic [TexTexels-1:0][TexelBits-1:0] texel;
  } tex_data_t;

  // BLOCK SHAPE
  // log2 of the block's width and height in texels, from format_bytes_log
  function automatic logic [1:0] block_width_log(input logic [1:0] bytes_log);
    unique case (bytes_log)
      2'd0, 2'd1: return 2'd3;
      default:    return 2'd2;
    endcase
  endfunction

  function automatic logic [1:0] block_height_log(input logic [1:0] bytes_log);
    unique case (bytes_log)
      2'd0:    return 2'd3;
      2'd3:    return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // SET HASH
  // Neighbouring block columns and rows differ in the bank, and the block row
  // is folded into the column bits so a column of blocks spreads over sets.
  // Set of a block, bank in the low bits.
  function automatic logic [SetHiWidth+BankWidth-1:0] block_set(input logic [4:0] bx,
                                                                input logic [4:0] by);
    return {bx[4:1] ^ by[4:1], by[0], bx[0]};
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
