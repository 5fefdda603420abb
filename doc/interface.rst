==========================
Cheonan-RBE interface
==========================

Cheonan-RBE renders the tiles of a render pass into an on-chip tile buffer and stores the
resolved tiles to memory. Software queues render passes in per-context command rings and
rings a doorbell register. The block reads the pass command, the tile table and each tile's
primitive stream, rasterizes the triangles with 4x MSAA, tests depth and stencil, dispatches
the covered quads to the shader cores, takes their results back in any order, blends them in
strict submission order per sample and stores the tile. The shader cores send texture
requests to the block's texture units and get filtered texels back.

This document is the contract at the block's ports and registers and between its units. The
types named here are those of the package ``chr_pkg``. Every multi-byte value in memory is
little-endian, and word *k* of a record is the 32-bit value at byte offset 4k.

Builds
======

Two builds come from one source. The small build is selected by the macro ``CHR_SMALL``.

=============================== ======= =======
constant                        large   small
=============================== ======= =======
``NumLanes`` (quads per clock)  2       1
``NumTexUnits``                 2       1
``NumContexts``                 4       2
``MaxAniso``                    16      4
``AxiDataWidth``                256     128
``AxiIdWidth`` (context number) 2       1
scoreboard entries              256     256
texture cache per unit          32 KiB  32 KiB
outstanding misses per unit     64      64
=============================== ======= =======

The block runs on one clock of 2.6 ns (384 MHz) with one active-low asynchronous reset.

Top ports
=========

Clock, reset and interrupts
---------------------------

============ === ================= ===================================================
port         dir width             meaning
============ === ================= ===================================================
clk_i        in  1                 core clock, also the clock of both AXI ports
rst_ni       in  1                 asynchronous reset, active low, released synchronously
irq_o        out NumContexts       per context, ``|(IRQ_STATUS & IRQ_ENABLE)``
============ === ================= ===================================================

Register slave (AXI4-Lite)
--------------------------

The slave has the standard AXI4-Lite channels with prefix ``s_axil_``: ``awvalid_i``,
``awready_o``, ``awaddr_i[11:0]``, ``awprot_i[2:0]``, ``wvalid_i``, ``wready_o``,
``wdata_i[31:0]``, ``wstrb_i[3:0]``, ``bvalid_o``, ``bready_i``, ``bresp_o[1:0]``,
``arvalid_i``, ``arready_o``, ``araddr_i[11:0]``, ``arprot_i[2:0]``, ``rvalid_o``,
``rready_i``, ``rdata_o[31:0]``, ``rresp_o[1:0]``. The address and data channels of a write are
independent and either may come first. The slave accepts one write and one read at a time and
may hold every ready low. The protection bits are ignored.

Memory master (AXI4)
--------------------

The master has the standard AXI4 channels with prefix ``m_axi_``: ``aw*`` (``awid``,
``awaddr[31:0]``, ``awlen``, ``awsize``, ``awburst``, ``awcache``, ``awprot``), ``w*``
(``wdata``, ``wstrb``, ``wlast``), ``b*`` (``bid``, ``bresp``), ``ar*`` (as ``aw*``) and ``r*``
(``rid``, ``rdata``, ``rresp``, ``rlast``), with ``_o`` for outputs and ``_i`` for inputs.

- The ID of every transaction is the context number.
- Bursts are INCR, of full bus width (``awsize`` and ``arsize`` = log2 of the bus bytes), of 1
  to 256 beats, aligned to the bus width, and never cross a 4 KiB boundary.
- ``awcache`` and ``arcache`` are 0011 (normal, non-cacheable, bufferable), ``awprot`` and
  ``arprot`` are 000.
- Write data may be sent before or after its address, in address order.
- The master accepts read data and write responses of any ID in any order that AXI allows.
  It holds ``rready`` and ``bready`` high except while its own queues are full.
- A response of SLVERR or DECERR faults the context of its ID (Errors).

Quad dispatch and return
------------------------

Per lane ``l`` (0 to NumLanes-1) there is a dispatch channel and a return channel.

==================== === =============== ============================================
port                 dir type            meaning
==================== === =============== ============================================
disp_valid_o[l]      out 1               dispatch valid
disp_ready_i[l]      in  1               shader core accepts
disp_o[l]            out shader_quad_t   quad to shade
ret_valid_i[l]       in  1               return valid
ret_ready_o[l]       out 1               block accepts
ret_i[l]             in  shader_ret_t    shaded quad
==================== === =============== ============================================

``shader_quad_t``:

============= ====== ================================================================
field         width  meaning
============= ====== ================================================================
tag           8      scoreboard tag, to be returned with the result
ctx           ctx    context
program_id    8      shader program (state word 9)
constant      32     program constant (state word 10)
prim_id       24     primitive identifier (triangle record)
x, y          16+16  render-target coordinates of the quad's top-left pixel
coverage      16     bit 4p+s: sample s of pixel p is covered, for an early quad after
                     its early depth and stencil test
b1, b2        4x17   per pixel, perspective-correct barycentrics of vertices 1 and 2,
                     unsigned with 16 fraction bits (65536 is 1.0)
inv_w         4x32   per pixel, interpolated 1/w as FP32
============= ====== ================================================================

Pixel p of a quad is at (x + (p & 1), y + (p >> 1)). Packed arrays are indexed by pixel, so
``b1[p]``. ``shader_ret_t`` carries ``tag``, ``color[16]`` (one ``color_t`` per sample),
``depth[4]`` (24-bit unorm per pixel, used when the state says the shader
writes depth) and ``discard`` (bit 4p+s discards sample s of pixel p). A ``color_t`` is 64 bits
with R, G, B and A in 16-bit fields, R in bits 15:0. For an RGBA16F target the fields are FP16
values, and for every other target they are unorm16 values, where 65535 is 1.0 (Color formats).

Once ``disp_valid_o[l]`` is high, it stays high with ``disp_o[l]`` unchanged until
``disp_ready_i[l]`` is high, as in AXI. A quad must be returned exactly once, on the lane that
dispatched it, and in any order. The block never dispatches a tag that is still in flight.

Texture request and return
--------------------------

Per texture unit ``u`` there is a request channel and a return channel.

=================== === ============= ====================================================
port                dir type          meaning
=================== === ============= ====================================================
tex_req_valid_i[u]  in  1             request valid
tex_req_ready_o[u]  out tex_ready_t   bit c: the unit accepts a request of context c
tex_req_i[u]        in  tex_req_t     request
tex_rsp_valid_o[u]  out 1             return valid
tex_rsp_ready_i[u]  in  1             shader core accepts
tex_rsp_o[u]        out tex_rsp_t     filtered texels
=================== === ============= ====================================================

``tex_req_t`` carries a 16-bit ``tag`` chosen by the shader core, ``ctx``, the descriptor
index ``desc`` (8 bits), ``explicit_lod``, ``lod`` (signed 8.8: the LOD when explicit, else the
bias) and the four pixels' ``s[p]`` and ``t[p]`` as FP32, pixel order as for dispatch.
``tex_rsp_t`` carries the ``tag`` and ``texel[p]``, one ``color_t`` per pixel in the form that
Texture formats gives for the descriptor's format. Returns of one unit leave in request order
within a context and in any order across contexts. Once ``tex_rsp_valid_o[u]`` is high, it
stays high with ``tex_rsp_o[u]`` unchanged until ``tex_rsp_ready_i[u]`` is high, as in AXI.

The request handshake is per context. ``tex_ready_t`` has one bit per context, and a request
is accepted in a clock in which ``tex_req_valid_i[u]`` and ``tex_req_ready_o[u][c]`` are both
high, where c is the request's ``ctx``. The ready bits depend on no input of the request
channel in the same clock. The shader core presents the requests of one context in the order
it wants them answered. While the bit of the request's context is low, the core may keep the
request, withdraw it or present a request of another context in its place, so a context
whose requests wait in the unit never holds the channel for another context.

After a hardware reset the bits rise as Resets gives for every ready output. After that the
bit of context c falls only while 16 requests of context c wait in the unit for their
descriptor lookup, and the requests of other contexts never lower it.

A context may send texture requests while none of its quads is at the shader cores, once a
quad of one of its passes has been dispatched. A request is answered with the descriptors of
the context's pass in progress, or of its last pass when none is in progress. The texture
units drop a context's descriptors and lines when one of its passes starts (when its previous
pass ends, or when its pass command is read while no other pass of the context is in
progress) and when its context reset completes, and no request of the context may be in
flight then. A core that returns each quad only after the texels of its requests meets this
for those requests, because both happen only after every quad of the context has returned.

Registers
=========

The register space is 4 KiB. Context ``c`` owns the page at ``0x100 * c``, and the global
page is at ``0xF00``. Every register is 32 bits wide. Unlisted bits read as zero and are
ignored on write.

Context page
------------

=========== =============== ====== ======= =================================================
offset      name            access reset   fields
=========== =============== ====== ======= =================================================
0x00        RING_BASE       RW     0       [31:6] ring base address, 64-byte aligned
0x04        RING_SIZE       RW     0       [4:0] LOG2_ENTRIES, 0 to 16
0x08        RING_HEAD       RW     0       [15:0] index of the next entry software writes
0x0C        RING_TAIL       RO     0       [15:0] index of the oldest entry not completed
0x10        CTRL            RW     0       [0] ENABLE, [1] PRIORITY, [2] RESET
0x14        WEIGHT          RW     1       [3:0] tile weight, 1 to 15
0x18        PRIO_BURST      RW     0       [15:0] priority time-bucket limit, clocks
0x20+0x10w  WIN_BASE(w)     RW     0       first byte of window w (w = 0 to 3)
0x24+0x10w  WIN_LIMIT(w)    RW     0       last byte of window w
0x28+0x10w  WIN_PERM(w)     RW     0       [0] READ, [1] WRITE
0x60        REG_RATE        RW     0       [15:0] regulator rate, bytes per clock, 8.8
0x64        REG_BURST       RW     0       [15:0] regulator bucket size, bytes
0x68        TEX_WAYS        RW     0xFF    [7:0] texture cache way mask
0x6C        MISS_SHARE      RW     64      [6:0] miss entries per texture unit, 1 to 64
0x70        QUAD_QUOTA      RW     256     [8:0] quads in flight, 1 to 256
0x74        SAVE_BASE       RW     0       [31:6] save area, 64-byte aligned
0x78        SAVE_SIZE       RW     0       [31:6] save area size in bytes
0x80        IRQ_STATUS      RW1C   0       [0] DONE, [1] FAULT
0x84        IRQ_ENABLE      RW     0       [0] DONE, [1] FAULT
0x88        FAULT_CAUSE     RO     0       [3:0] cause (``fault_cause_e``)
0x8C        FAULT_ADDR      RO     0       address of the faulting access or record
0x90        TILE_COUNT      RO     0       tiles stored
0x94        QUAD_COUNT      RO     0       quads dispatched
0x98        TEXEL_COUNT     RO     0       texels fetched
=========== =============== ====== ======= =================================================

Global page
-----------

=========== =============== ====== ============ ============================================
offset      name            access reset        fields
=========== =============== ====== ============ ============================================
0xF00       ID              RO     0x43485242   block identifier
0xF04       BUILD           RO     build        [3:0] lanes, [7:4] texture units,
                                                [11:8] contexts, [16:12] maximum anisotropy,
                                                [27:20] AXI bytes per beat
0xF08       GCTRL           RW     0            [0] HIZ_DISABLE
0xF0C       IRQ_SUMMARY     RO     0            bit c is ``irq_o[c]``
=========== =============== ====== ============ ============================================

Access outcomes
---------------

An access gets OKAY unless one of the rules below applies, in which case it gets SLVERR,
a read returns zero and a write has no effect.

- The address is not 4-byte aligned, or names no register of the tables above (including any
  page of a context at or above ``NumContexts``).
- A write has a strobe other than 0xF.
- A write to a register marked RO.
- A write to any register of a context whose CTRL.RESET reads 1.
- A write of an out-of-range value: RING_SIZE above 16, RING_HEAD not below the ring's entry
  count, WEIGHT of 0, TEX_WAYS of 0, MISS_SHARE of 0 or above 64, QUAD_QUOTA of 0 or above
  256.

Writing 1 to IRQ_STATUS bits clears them. Writing 1 to CTRL.RESET starts a context reset
(Resets). Writing 0 to it has no effect. The order between a pending read and a pending write
is free, and a write's response is sent only after the write has taken effect.

Counters count up from zero and wrap at 2^32. TILE_COUNT counts a tile when its store starts,
also when its writes then fault and when the pass has COLOR_STORE and DEPTH_STORE both 0. A
save is not counted. QUAD_COUNT counts quads sent on the dispatch ports and TEXEL_COUNT texels
fetched as defined in Texture filtering. From a fault of a context until its reset,
TEXEL_COUNT may or may not count the context's requests in flight. The counters of a context
are cleared by its reset.

Command ring
============

A ring holds 2^LOG2_ENTRIES entries of 64 bytes at RING_BASE + 64i. Software writes entries
at RING_HEAD and then writes the new RING_HEAD (the doorbell). While CTRL.ENABLE is 1 the
block fetches the entries from its own fetch index up to RING_HEAD, wrapping at the ring
size. RING_TAIL is the index of the oldest entry not yet completed. A NOP completes once it
has been fetched and every older entry has completed. A render pass completes when the pass
ends (Passes and tiles). Software must not let RING_HEAD overtake RING_TAIL.

The low byte of word 0 is the opcode: 0x00 is NOP and 0x01 is RENDER_PASS. Any other opcode
faults the context with BAD_COMMAND, and FAULT_ADDR is the entry's address.

Render-pass command
-------------------

======= ========= =========================================================================
word    bits      field
======= ========= =========================================================================
0       7:0       OPCODE = 0x01
0       9:8       COLOR_LOAD: 0 clear, 1 load, 2 don't care
0       11:10     DEPTH_LOAD: 0 clear, 1 load, 2 don't care
0       12        COLOR_STORE
0       13        DEPTH_STORE
1       15:0      WIDTH of the render area in pixels, 1 to 4096
1       31:16     HEIGHT, 1 to 4096
2       31:0      TILE_TABLE, 64-byte aligned
3       31:0      TEX_DESC_BASE, 64-byte aligned
4       31:0      STATE_BASE, 64-byte aligned
5       31:0      COLOR_BASE, aligned to 32 times the format's bytes per pixel
6       31:0      COLOR_PITCH in bytes, a non-zero multiple of 32 times the format's bytes
                  per pixel
7       3:0       COLOR_FORMAT (``format_e``, any format but D24S8)
8       31:0      DEPTH_BASE, 64-byte aligned
9       31:0      CLEAR_COLOR, as stored in the render target (bits 31:0 for RGBA16F)
10      23:0      CLEAR_DEPTH
10      31:24     CLEAR_STENCIL
11      31:0      CLEAR_COLOR_HI, bits 63:32 of an RGBA16F clear color, ignored otherwise
12-15             reserved, ignored
======= ========= =========================================================================

A load op of 3, a size out of range, a misaligned address, a zero or misaligned pitch, or a
color format of D24S8 or above 8 faults the context with BAD_COMMAND. The pass covers
``tiles_x = ceil(WIDTH/32)`` by ``tiles_y = ceil(HEIGHT/32)`` tiles, rendered in row-major
order of the tile index ``k = ty * tiles_x + tx``. A "don't care" load behaves as a clear.

Tile table
----------

Entry k is 8 bytes at TILE_TABLE + 8k. Word 0 is the tile's stream address (64-byte aligned)
and word 1 bits 15:0 the stream's RECORD_COUNT, the number of 64-byte records including the
final END record. A count of zero marks an empty tile, whose stream is not read. A misaligned
stream address faults the context with BAD_RECORD (FAULT_ADDR is the entry's address).

Primitive stream
----------------

Record j of a tile is at stream + 64j. Word 0 bits 3:0 give its type.

==== ========= ==============================================================================
type name      contents
==== ========= ==============================================================================
1    TRIANGLE  word 0 bits 31:8 PRIM_ID; vertex i (0 to 2) in words 1+4i to 4+4i: X and Y as
               signed 16.8 fixed point in bits 23:0, Z as 24-bit unorm in bits 23:0, and
               INV_W as FP32
2    STATE     word 0 bits 15:8 STATE_INDEX: the state record at STATE_BASE + 64 *
               STATE_INDEX applies to the following triangles of the tile
3    END       last record of the stream
==== ========= ==============================================================================

State index 0 applies at the start of every tile. A record of another type, an END that is
not the last record, a last record that is not END, an INV_W that is negative, zero,
denormal, infinite or NaN, or a state record with an invalid field faults the context with
BAD_RECORD. FAULT_ADDR is the stream record's address, and for a state record with an invalid
field the state record's own address, ``STATE_BASE + 64 * STATE_INDEX``.

State record
------------

======= ========= ===========================================================================
word    bits      field
======= ========= ===========================================================================
0       0         Z_TEST
0       1         Z_WRITE
0       4:2       Z_FUNC (``cmp_func_e``)
0       5         STENCIL_TEST
0       7:6       CULL (``cull_e``)
0       8         FRONT_CCW
0       9         SCISSOR_EN
0       10        DITHER
1       2:0       front stencil FUNC (``cmp_func_e``)
1       5:3       front SFAIL (``stencil_op_e``)
1       8:6       front ZFAIL
1       11:9      front ZPASS
1       23:16     front REF
2       7:0       front READ_MASK
2       15:8      front WRITE_MASK
3, 4              back face, as words 1 and 2
5       0         BLEND_EN
5       3:1       EQ_RGB (``blend_eq_e``, 0 to 4)
5       6:4       EQ_ALPHA
5       11:8      SRC_RGB (``blend_factor_e``, 0 to 14)
5       15:12     DST_RGB
5       19:16     SRC_ALPHA
5       23:20     DST_ALPHA
5       27:24     COLOR_MASK (R, G, B, A in bits 24 to 27)
6       31:0      BLEND_CONSTANT (RGBA8)
7       15:0      SCISSOR_X0
7       31:16     SCISSOR_Y0
8       15:0      SCISSOR_X1 (exclusive)
8       31:16     SCISSOR_Y1 (exclusive)
9       7:0       PROGRAM
9       8         DISCARDS: the shader may discard samples
9       9         WRITES_DEPTH: the shader returns depth
9       10        EARLY_Z_OFF
10      31:0      PROGRAM_CONSTANT
11-15             reserved, ignored
======= ========= ===========================================================================

An equation above 4 or a factor of 15 is invalid. The enumerations have these codes.

==== ====== ========== ============ ========== ========================
code cull_e cmp_func_e stencil_op_e blend_eq_e blend_factor_e
==== ====== ========== ============ ========== ========================
0    NONE   NEVER      KEEP         ADD        ZERO
1    BACK   LESS       ZERO         SUB        ONE
2    FRONT  EQUAL      REPLACE      REV_SUB    SRC_COLOR
3    ALL    LEQUAL     INCR         MIN        ONE_MINUS_SRC_COLOR
4           GREATER    DECR         MAX        DST_COLOR
5           NOTEQUAL   INVERT                  ONE_MINUS_DST_COLOR
6           GEQUAL     INCR_WRAP               SRC_ALPHA
7           ALWAYS     DECR_WRAP               ONE_MINUS_SRC_ALPHA
8                                              DST_ALPHA
9                                              ONE_MINUS_DST_ALPHA
10                                             CONSTANT_COLOR
11                                             ONE_MINUS_CONSTANT_COLOR
12                                             CONSTANT_ALPHA
13                                             ONE_MINUS_CONSTANT_ALPHA
14                                             SRC_ALPHA_SATURATE
==== ====== ========== ============ ========== ========================

Texture descriptor
------------------

Descriptor d is 32 bytes at TEX_DESC_BASE + 32d.

======= ========= ===========================================================================
word    bits      field
======= ========= ===========================================================================
0       31:0      BASE, 64-byte aligned
1       15:0      WIDTH, 1 to 4096
1       31:16     HEIGHT, 1 to 4096
2       3:0       FORMAT (``format_e``)
2       5:4       WRAP_S (``wrap_e``)
2       7:6       WRAP_T
2       8         MAG_LINEAR
2       9         MIN_LINEAR
2       11:10     MIP_MODE (``mip_mode_e``)
2       15:12     LEVELS, 1 to the full chain length
2       20:16     MAX_ANISO: 1, 2, 4, 8 or 16
3       7:0       MIN_LOD, unsigned 4.4
3       15:8      MAX_LOD, unsigned 4.4
4-7               reserved, ignored
======= ========= ===========================================================================

The full chain length is ``floor(log2(max(WIDTH, HEIGHT))) + 1``. A misaligned base, a size
or level count out of range, a wrap mode of 3, a mip mode of 3, a MAX_ANISO that is not a
power of two up to 16, or a format above 8 faults the context with BAD_DESC, and the
request is answered with zero texels. A MAX_ANISO above the build's ``MaxAniso`` is limited to
it. A descriptor read that gets an error response answers the request with zero texels and
raises no BAD_DESC, because the memory port has already faulted the context.

The enumerations of the descriptor have these codes.

==== ======== ====== ==========
code format_e wrap_e mip_mode_e
==== ======== ====== ==========
0    RGBA8    REPEAT NONE
1    SRGB8_A8 MIRROR NEAREST
2    RGB565   CLAMP  LINEAR
3    RGBA4
4    RGB10A2
5    R8
6    RG8
7    RGBA16F
8    D24S8
==== ======== ====== ==========

Texture layout
--------------

Level l is ``w_l = max(1, WIDTH >> l)`` by ``h_l = max(1, HEIGHT >> l)`` texels, stored in
64-byte blocks of BW x BH texels: 8x8 for formats of 1 byte per texel, 8x4 for 2 bytes, 4x4
for 4 bytes and 4x2 for 8 bytes. A level has ``bw_l = ceil(w_l/BW)`` by ``bh_l = ceil(h_l/BH)``
blocks in row-major order. Level 0 starts at BASE and level l+1 starts ``64 * bw_l * bh_l``
bytes after level l. Texel (x, y) of level l, with b bytes per texel, is at
``level_l + 64*((y/BH)*bw_l + x/BW) + b*(BW*(y%BH) + x%BW)``. A texel holds the fields of
Color formats.

Render target and depth layout
------------------------------

The resolved color of pixel (x, y) is at ``COLOR_BASE + y*COLOR_PITCH + b*x``, with b the
format's bytes per pixel, in the fields of Color formats. Depth and stencil are stored per
sample in a tile-major layout: tile k at ``DEPTH_BASE + 16384k``, quad (qx, qy) of the tile at
offset ``64*(16*qy + qx)``, and sample s of pixel p of the quad at ``4*(4p + s)`` within it,
with depth in bits 23:0 and stencil in bits 31:24.

A store writes the color of the pixels inside the render area only. Each row of a tile below
HEIGHT is written in one burst over the tile's 32 pixels, with the strobes of the pixels at or
beyond WIDTH low, and a color load reads the same rows in full. Windows are checked over whole
bursts, so they must cover these rows to the tile's right edge. The depth store writes the
depth plane of the whole tile (of the half's rows for RGBA16F), pixels outside the render
area included.

Save area
---------

A preempted tile is saved in its context's save area of 33,024 bytes at SAVE_BASE. The color
plane comes first (16 KiB, word i of the bank at ``64i``, words in the order of
``quad_word`` over both lanes, so quad (qx, qy) at ``64*(16*qy + qx)``), then the depth plane in
the same order at offset 16,384, then a 256-byte record at offset 32,768.

======= ========= ===========================================================================
word    bits      field
======= ========= ===========================================================================
0       15:0      tile index k of the pass
0       16        half (RGBA16F passes)
1       15:0      resume record, the index in the tile's stream of the first triangle not
                  finished
2       3:0       resume block, the first 8x8 block of that triangle not yet rasterized
3       7:0       state index in force at the resume record
8-15              color clear flags, bit i of the 256 for bank word i
16-23             depth clear flags
24+2b   23:0      HiZ minimum of block b (b = 0 to 15)
25+2b   23:0      HiZ maximum of block b
other             zero
======= ========= ===========================================================================

A context whose SAVE_SIZE is below 33,024 is never preempted in RASTER. Save writes and
restore reads are checked against the context's windows like every other access.

Arithmetic
==========

Positions and samples
---------------------

Vertex positions are in units of 1/256 pixel. Pixel (x, y) spans ``[x, x+1) x [y, y+1)``. The
4x sample pattern, in 1/16 pixel from the pixel's top-left corner, is

====== ===== =====
sample x     y
====== ===== =====
0      6     2
1      14    6
2      2     10
3      10    14
====== ===== =====

Inside a tile whose origin is ``(32 tx, 32 ty)`` the tile-relative sample position in 1/16
pixel is ``qx = 16*(x - 32 tx) + sx`` and ``qy`` likewise. A pixel center is at offset (8, 8).

Setup and culling
-----------------

With vertex positions ``(x_i, y_i)`` in 1/256 pixel, let ``dx1 = x1-x0``, ``dy1 = y1-y0``,
``dx2 = x2-x0``, ``dy2 = y2-y0`` and the signed area ``A = dx1*dy2 - dx2*dy1``. A positive
A is clockwise on screen (y grows downward). A triangle is front-facing when ``A < 0`` and
FRONT_CCW is 1, or ``A > 0`` and FRONT_CCW is 0. A triangle with ``A = 0`` is always culled.
CULL removes back-facing (BACK), front-facing (FRONT) or all (ALL) triangles. The stencil
face used for the triangle is the front face for a front-facing triangle and the back face
otherwise.

Edges and the top-left rule
---------------------------

Edge 0 runs from vertex 1 to vertex 2, edge 1 from 2 to 0 and edge 2 from 0 to 1. For the
edge from a to b, ``E(p) = (x_b - x_a)*(p_y - y_a) - (y_b - y_a)*(p_x - x_a)``, evaluated
exactly in integers with p in 1/256 pixel (a sample position is 16 times its 1/16 position).
When ``A < 0`` every E is negated, so that inside is ``E > 0``. Written as ``E = a*p_x +
b*p_y + c``, the edge is top-left when ``a > 0``, or ``a = 0`` and ``b > 0``. A sample is
covered by the triangle when, for all three edges, ``E > 0``, or ``E = 0`` on a top-left edge.

A sample of pixel (x, y) is also covered only if ``x < WIDTH``, ``y < HEIGHT``, and, when
SCISSOR_EN is 1, ``SCISSOR_X0 <= x < SCISSOR_X1`` and ``SCISSOR_Y0 <= y < SCISSOR_Y1``.

Planes
------

A plane holds ``c`` (signed, 48 bits), ``x`` and ``y`` (signed, 40 bits), each with 16
fraction bits, over tile-relative positions in 1/16 pixel. From vertex values ``a0, a1, a2``
(unsigned 24 bits) setup computes, with ``da1 = a1-a0`` and ``da2 = a2-a0``:

- ``nx = da1*dy2 - da2*dy1`` and ``ny = da2*dx1 - da1*dx2``, exactly;
- ``(m, n) = recip(|A|)`` from the reciprocal unit, and ``s = sign(A)``;
- ``P.x = s * ((nx*m + 2^(n+3)) >>> (n+4))`` and likewise ``P.y`` from ny, each saturated to
  the signed 40-bit range;
- ``P.c = (a0 << 16) - ((P.x*X0 + P.y*Y0) >>> 4)``, saturated to the signed 48-bit range,
  where ``(X0, Y0)`` is vertex 0 relative to the tile origin in 1/256 pixel.

Here ``>>>`` is an arithmetic shift (rounding toward minus infinity). A plane evaluated at
``(qx, qy)`` is ``clamp((P.c + P.x*qx + P.y*qy + 2^15) >>> 16, 0, 2^24 - 1)``.

The z plane uses ``a_i = Z_i`` and is evaluated at each sample position. For 1/w, let
``e_max`` be the largest biased exponent of the three INV_W values and
``m_i = (2^23 + frac_i) >> (e_max - e_i)`` (zero when the shift is 24 or more), so that
``INV_W_i ~ m_i * 2^(e_max-150)``. The IW plane uses ``(m0, m1, m2)``, the P1 plane
``(0, m1, 0)`` and the P2 plane ``(0, 0, m2)``. They are evaluated at pixel centers.

Barycentrics and 1/w
--------------------

For each pixel of a dispatched quad, with ``iw``, ``p1`` and ``p2`` the IW, P1 and P2 planes
at its center:

- if ``iw = 0``, ``b1 = b2 = 0`` and ``inv_w = +0.0``;
- otherwise ``(m, n) = recip(iw)``, ``b1 = min(65536, (p1*m) >> (n+8))``,
  ``b2 = min(65536, (p2*m) >> (n+8))``, and ``inv_w`` is the FP32 value
  ``iw * 2^(e_max-150)``: with h the position of iw's leading one, the biased exponent is
  ``h + e_max - 23`` and the fraction is the 23 bits below the leading one of
  ``iw << (23-h)``, and a biased exponent of zero or less gives +0.0.

Reciprocal and log2 units
-------------------------

Both units normalize their unsigned input on its leading one at bit position n and look up a
table on the bits below it, then correct by the exponent n.

- ``recip(v)`` for ``v >= 1``: idx is the 10 bits below the leading one and f the next 12
  bits (zero where they fall below bit 0). ``T[0] = 2^24 - 1``, ``T[i] = floor(2^34 /
  (1024+i))`` for ``1 <= i <= 1024`` and ``D[i] = T[i] - T[i+1]``. The result is
  ``m = T[idx] - ((D[idx]*f) >> 12)`` and n, with ``1/v ~ m * 2^-(n+24)``.
- ``log2(v)`` for ``v >= 1``: idx is the 8 bits below the leading one.
  ``LT[i] = floor(256*log2(1 + i/256) + 1/2)``. The result is ``L = 256n + LT[idx]``, so
  ``log2(v) ~ L/256``.

Depth and stencil
-----------------

For each covered sample, the fragment depth is the z plane at the sample, or for a late quad
whose state has WRITES_DEPTH the shader's depth of the sample's pixel. Samples that the
shader discards are removed first, with no stencil or depth update. Then:

1. When STENCIL_TEST is 1, the test passes when ``(REF & READ_MASK) FUNC (stencil &
   READ_MASK)`` holds (LESS passes when the reference is less than the stored value). When it
   fails, SFAIL is applied and the sample is removed.
2. When Z_TEST is 1, the test passes when ``fragment FUNC stored`` holds. When it fails, ZFAIL
   is applied and the sample is removed.
3. Otherwise ZPASS is applied, and the depth is written when Z_TEST and Z_WRITE are both 1.

A disabled test passes. A stencil operation is applied only when STENCIL_TEST is 1, and it
writes ``(old & ~WRITE_MASK) | (op(old) & WRITE_MASK)``. INCR and DECR saturate at 255 and
0, INCR_WRAP and DECR_WRAP wrap, INVERT is the bitwise inverse and REPLACE writes REF.

Color formats
-------------

Render targets and textures store their fields at these bit positions of the little-endian
pixel or texel value. D24S8 is a texture format only.

=========== ===== ===================================================== =========== =========
format      bytes fields                                                blend B     filter F
=========== ===== ===================================================== =========== =========
RGBA8       4     R 7:0, G 15:8, B 23:16, A 31:24                       8           8
SRGB8_A8    4     as RGBA8, R, G and B sRGB-encoded                     12 RGB, 8 A 12 RGB, 8 A
RGB565      2     B 4:0, G 10:5, R 15:11                                8           8
RGBA4       2     A 3:0, B 7:4, G 11:8, R 15:12                         8           8
RGB10A2     4     R 9:0, G 19:10, B 29:20, A 31:30                      10          10 RGB, 8 A
R8          1     R 7:0                                                 8           8
RG8         2     R 7:0, G 15:8                                         8           8
RGBA16F     8     R 15:0, G 31:16, B 47:32, A 63:48, FP16               FP16        FP16
D24S8       4     depth 23:0, stencil 31:24                             \-          24 depth
=========== ===== ===================================================== =========== =========

A channel that a format lacks reads as 0 for G and B and as 1.0 for A. Unorm values change
width in three ways, all per channel:

- Widening an n-bit value to m bits repeats its bit pattern from the top until m bits are
  filled (5 to 8 bits is ``(v << 3) | (v >> 2)``, 8 to 16 bits is ``v * 257``).
- A unorm16 source c becomes ``(c * (2^B - 1) + 2^15) >> 16`` at precision B.
- A blend result r of precision B is stored in n bits as it is when n equals B, and otherwise
  as ``(r * (2^n - 1) + t) >> B`` with ``t = 2^(B-1)``, or with DITHER set
  ``t = (2*M[y & 3][x & 3] + 1) << (B - 5)`` for the sample's pixel (x, y) and the ordered
  matrix M = ((0, 8, 2, 10), (12, 4, 14, 6), (3, 11, 1, 9), (15, 7, 13, 5)), indexed by row.

The sRGB channels go through two tables. ``DEC[c] = round(4095 * lin(c/255))`` gives 12-bit
linear values, with ``lin(x) = x/12.92`` for ``x <= 0.04045`` and ``((x + 0.055)/1.055)^2.4``
above. ``ENC[l] = round(255 * enc(l/4095))`` gives the code of a 12-bit linear value, with
``enc(y) = 12.92*y`` for ``y <= 0.0031308`` and ``1.055*y^(1/2.4) - 0.055`` above. Rounding is
half up. ``ENC[DEC[c]] = c`` for every code. The tables are generated by the committed script.

FP16 arithmetic in blending and resolve takes a denormal operand as zero of its sign. A result
is the exact value rounded to FP16 to nearest, ties to even, with an unbounded exponent. A
rounded magnitude of 2^16 or more becomes infinity and one below 2^-14 becomes zero with the
result's sign. Every NaN result is 0x7E00. An operation on a NaN, ``inf * 0`` and the sum of
opposite infinities give NaN. An exact zero sum is -0 only when every term is -0 (or a
denormal taken as -0), and +0 otherwise. The sign of a product is the exclusive or of its
factors' signs, for a zero and an underflow too, as in IEEE 754.

Blending
--------

For each surviving sample the ROP blends the source s (the shader's color), the destination d
(the stored color, decoded) and the constant k (BLEND_CONSTANT, RGBA8). Each channel is
computed at its precision B from the table above: s is converted from unorm16, d and k are
widened to B bits, and for sRGB8_A8 the destination's R, G and B are ``DEC[d]``. A factor that
uses another channel's value (such as SRC_ALPHA for R) converts that value to the precision of
the channel being computed.

- When BLEND_EN is 0 the result is s.
- Factors are ZERO 0, ONE ``2^B - 1``, SRC_COLOR s, DST_COLOR d, SRC_ALPHA s.a, DST_ALPHA d.a,
  CONSTANT_COLOR k, CONSTANT_ALPHA k.a, each ONE_MINUS_X as ``2^B - 1 - X``, and
  SRC_ALPHA_SATURATE as ``min(s.a, 2^B - 1 - d.a)`` for R, G and B and ``2^B - 1`` for A. For
  the alpha channel the COLOR factors take the alpha component.
- ADD gives ``min(2^B - 1, div(s*fs + d*fd))``, SUB ``div(max(0, s*fs - d*fd))``, REV_SUB
  ``div(max(0, d*fd - s*fs))``, MIN ``min(s, d)`` and MAX ``max(s, d)``, where
  ``div(x) = (x + 2^(B-1) + ((x + 2^(B-1)) >> B)) >> B``. For B = 8 this is ``div255``.
- The result is stored as Color formats says, and for sRGB8_A8 R, G and B are stored as
  ``ENC[r]``, without dither.
- A channel whose COLOR_MASK bit is 0 keeps its stored bits, and so does a channel that the
  format lacks.

For RGBA16F every value is FP16, with s taken as it is and k as the FP16 value nearest
``k/255``. Factors are ZERO 0, ONE 1.0, the values as above, ONE_MINUS_X as ``1 - X`` rounded
to FP16, and SRC_ALPHA_SATURATE as ``min(s.a, 1 - d.a)`` for R, G and B and 1.0 for A. With
``ps = s*fs`` and ``pd = d*fd``, each rounded to FP16, ADD gives ``ps + pd``, SUB ``ps - pd`` and
REV_SUB ``pd - ps``, each rounded to FP16. MIN and MAX compare numerically (NaN if either is NaN,
and s when the two are equal). When BLEND_EN is 0 the result is s, bit for bit.

Resolve
-------

The resolved pixel is, per stored channel and over the four samples, ``(c0 + c1 + c2 + c3 + 2)
>> 2`` for unorm formats, ``ENC[(DEC[c0] + DEC[c1] + DEC[c2] + DEC[c3] + 2) >> 2]`` for the sRGB
channels of SRGB8_A8, and for RGBA16F the exact mean rounded to FP16 (NaN when a sample is NaN
or the samples hold both infinities, else an infinity when one is present). A color load writes
the loaded pixel to all four samples, and a clear writes CLEAR_COLOR (with CLEAR_COLOR_HI for
RGBA16F) to all four.

Texture coordinates and LOD
---------------------------

A coordinate is first converted to signed 16.16 fixed point: ``S = floor(s * 65536)``,
saturated to the signed 32-bit range, with NaN and denormals taken as zero. For pixel p,
``U_p = S_p * WIDTH`` and ``V_p = T_p * HEIGHT`` (level-0 texels, 16 fraction bits). The
derivatives are ``dux = U1 - U0``, ``dvx = V1 - V0``, ``duy = U2 - U0`` and ``dvy = V2 - V0``,
each reduced to ``sat24(d >>> 8)`` (1/256 texel, signed 24-bit saturation). Then
``rx = dux^2 + dvx^2``, ``ry = duy^2 + dvy^2``, ``rmax = max(rx, ry)`` and
``rmin = min(rx, ry)``, in units of 2^-16 texels squared.

- Here ``log2`` is the log2 unit's output L, with 8 fraction bits.
- Isotropic LOD, signed 8.8: ``lambda = (log2(rmax) - 4096) >>> 1``, or -32768 when rmax is 0.
- Anisotropy, when the descriptor's limited MAX_ANISO is above 1 and rmin is not zero:
  ``k = (log2(rmax) - log2(rmin) + 511) >> 9``, the probe count is
  ``N = 2^min(k, log2 MAX_ANISO)``, and ``lambda = ((log2(rmax) - 4096) >>> 1) - 256*log2(N)``.
  Otherwise N is 1.
- With ``explicit_lod`` the LOD is ``lod``, and N is 1. Otherwise ``lambda + lod``.
- The LOD is clamped to ``16*MIN_LOD`` from below, then to ``16*MAX_LOD`` from above, so
  MAX_LOD wins when MIN_LOD is larger.

A LOD of 0 or below is magnification: one level (0), filtered by MAG_LINEAR. Above 0 it is
minification, filtered by MIN_LINEAR, and the levels are: level 0 for MIP_NONE; level
``min(LEVELS-1, (lod + 128) >> 8)`` for MIP_NEAREST; levels ``l0 = min(LEVELS-1, lod >> 8)``
and ``l1 = min(LEVELS-1, l0 + 1)`` with weight ``w = lod & 255`` (0 when l0 is LEVELS-1) for
MIP_LINEAR.

With N probes, probe j (0 to N-1) of a pixel is at ``S + ((dS*(2j + 1 - N)) >>> (log2(N) +
1))`` and likewise for T, where (dS, dT) is the pixel's quad difference along the major axis
(``S1 - S0, T1 - T0`` when ``rx >= ry``, else ``S2 - S0, T2 - T0``).

Each probe at each level is one step through the cache. A texture unit takes one step per
clock for every format, so a quad of N probes takes N clocks bilinear and 2N clocks trilinear.

Wrap and texel selection
------------------------

On level l of size ``w_l`` and for the fraction ``F = S & 0xFFFF``:

- REPEAT uses ``F``; MIRROR uses F when ``S >>> 16`` is even and ``0xFFFF - F`` when it is
  odd; CLAMP uses ``clamp(S, 0, 0xFFFF)``.
- ``u = F' * w_l`` with 16 fraction bits.
- Nearest: texel ``u >> 16``.
- Linear: ``u' = u - 0x8000``, ``x0 = u' >>> 16``, ``x1 = x0 + 1`` and weight
  ``fu = (u' >> 8) & 255``. Texel indices outside ``[0, w_l - 1]`` wrap to the other end for
  REPEAT and are clamped for MIRROR and CLAMP.

T is treated the same with ``h_l``.

Texture filtering
-----------------

Each texel is decoded to its channels at the filter precision F of Color formats: unorm fields
are widened to F bits, the sRGB channels of SRGB8_A8 become ``DEC[c]`` and missing channels
take their defaults. Per channel, bilinear filtering gives
``(top*(256-fv) + bottom*fv + 32768) >> 16`` with ``top = c00*(256-fu) + c10*fu`` and
``bottom = c01*(256-fu) + c11*fu``, where c00 is (x0, y0), c10 (x1, y0), c01 (x0, y1) and c11
(x1, y1). Nearest filtering returns the texel. MIP_LINEAR combines the two levels as
``(c_l0*(256-w) + c_l1*w + 128) >> 8``, per probe, and the N probes are then combined as
``(sum + N/2) >> log2(N)``. Each result of F bits is returned widened to unorm16.

RGBA16F texels are filtered with the same weights but without rounding. The result is the
exact weighted mean of the texels' values (denormals included), rounded once to FP16 to
nearest, ties to even, keeping denormal results, for nearest filtering too. It is NaN
(0x7E00) when a texel that the filter reads for the pixel (one of weight zero included) is NaN
or the texels read hold both infinities, else an infinity when one is read. A zero result is
+0.

D24S8 filters its depth as a 24-bit channel with the formulas above. Its stencil is that of the
texel that nearest filtering would read at the first probe and the first level: with linear
filtering, c00, c10, c01 or c11 as chosen by ``fu >= 128`` and ``fv >= 128``. The return is
``{32'b0, stencil, depth}``.

TEXEL_COUNT adds, per pixel of a request, 1 texel for nearest and 4 for linear filtering, times
2 for MIP_LINEAR minification, times N.

Shader programs of the testbench
--------------------------------

The testbench's shader-core model and reference model share these programs. K is the program
constant, (x, y) the quad's top-left pixel and p the pixel index. K and the 32-bit colors of
the table are RGBA8 values with R in bits 7:0.

========== =======================================================================================
program    result
========== =======================================================================================
0 FLAT     every sample has color K
1 BARY     per pixel, with ``b0 = max(0, 65536 - b1 - b2)``: R = min(255, b0 >> 8),
           G = min(255, b1 >> 8), B = min(255, b2 >> 8), A = K[31:24]
2 TEXTURE  one request per quad on unit ``lane mod NumTexUnits`` with descriptor K[7:0],
           ``s = (x_p + 0.5) * 2^-K[11:8]`` and ``t = (y_p + 0.5) * 2^-K[15:12]`` (negated
           when K[25], resp. K[26], is set), ``lod`` = the signed 4.4 value K[23:16] shifted
           left by 4, ``explicit_lod`` = K[24]; the color of every sample of pixel p is
           ``texel[p]`` as it is returned
3 DISCARD  color ``{0xFF, K[23:0]}``; sample i = 4p+s is discarded when bit
           ``(i + x/2 + y/2) & 7`` of K[31:24] is set
4 DEPTH    color R = prim_id[7:0], G = prim_id[15:8], B = 0x80, A = 0xFF; the depth of pixel p is
           ``(K[23:0] + p*K[31:24]) mod 2^24``
5 WIDE     every sample has the 16-bit channels R = K[15:0], G = K[31:16], B = prim_id[15:0] and
           A = K[31:16]
========== =======================================================================================

Any other program number behaves as FLAT. Programs other than TEXTURE and WIDE give 8-bit
channel values v, returned as the unorm16 value ``v * 257``.

Passes and tiles
================

Each context runs its passes in ring order. A pass's tiles are granted to tile slots one at
a time (Scheduling). A granted tile is prepared (cleared or loaded), rasterized, drained of
its quads in flight, resolved and stored, and its slot is freed after the last write beat has
been accepted. A pass ends when its last tile has been stored and every write response of the
pass have returned. Only then are IRQ_STATUS.DONE set and RING_TAIL advanced past the pass.

A pass whose COLOR_FORMAT is RGBA16F needs twice the color storage of a bank, so each of its
tiles is rendered as two halves, rows 0 to 15 (half 0) and then rows 16 to 31 (half 1). Each
half is a tile job of its own. It is granted a slot, prepared, rasterized over the tile's whole
primitive stream with coverage limited to its rows, drained and stored, and TILE_COUNT counts
it. Depth is cleared, loaded and stored per half.

The next pass of a context is fetched, and its tile table and primitives read, while the
current pass runs. Its first tile may be granted a slot before the current pass ends, but it
is held in PREPARE, with no load issued, until the previous pass of its context has ended.
Its texture requests therefore never meet the previous pass's, and the texture units drop the
context's cached descriptors and lines at that point.

Scheduling
----------

Tile grants use smooth weighted round-robin over the contexts that have a tile ready and no
halt. Each grant adds every eligible context's WEIGHT to its credit, grants the eligible
context with the highest credit (the lowest context number on a tie), and subtracts the sum
of the eligible weights from the granted context's credit. A context that is not eligible
keeps its credit. With all contexts saturated the sequence repeats every sum of weights, so
each window of 64 grants gives each context its weight share.

A priority context (CTRL.PRIORITY) has a time bucket that fills by its weight share each
clock up to PRIO_BURST and is charged one per clock while its tile is in RASTER. While its
bucket is positive it is granted ahead of the round-robin order.

Preemption
----------

A doorbell of a priority context (CTRL.PRIORITY) that leaves one of its tiles ready while no
slot is free preempts every non-priority tile that holds a slot, except tiles that are
protected:

- A tile in PREPARE is dropped and its slot goes to the priority context at once. The tile
  buffer hands no further load reads of it to the memory port. Reads the port has already
  accepted are completed without waiting for tokens (Regulators). The tile buffer keeps a
  generation per slot, which a drop advances, and discards returning load beats of an older
  generation without writing the bank or its clear flags. The dropped tile is granted again
  later, before any other tile of its context.
- A tile in RASTER stops. Tile fetch sends no further records of it and ends its job with a
  PRIM_END marked ``cut``. The rasterizer finishes the 8x8 block it is working on, drops the
  tile's triangles not yet started, and reports the resume point with ``raster_done``. The
  quads in flight drain normally, texture misses included. The bank is then saved with its
  record (Save area), and the slot is freed when the save's last write beat is accepted.
- A tile in RASTER whose PRIM_END has already been sent stops the same way in the
  rasterizer. It is stopped only while it has no protected or priority next tile. Its
  triangles stand ahead of the fed tile's in the rasterizer, so of two tiles that can be
  stopped it is stopped first.
- A tile in DRAIN or STORE completes normally. So does a stopped tile whose rasterizer
  reports that nothing was left.

A context whose SAVE_SIZE is below 33,024 has no save area. Its stopped tile is restarted
instead: after the drain the bank is released with a discarding store, which writes nothing
and does not count in TILE_COUNT, and the tile is granted again from its start (cleared or
loaded), before any other tile of its context. Because nothing of the tile was stored, the
load reads what the first attempt read. The quads and texels of the first attempt stay
counted in QUAD_COUNT and TEXEL_COUNT. A restarted tile is protected until its rasterizer
reports ``raster_done``, so every tile is restarted at most once.

The resume point is the stream record of the first triangle not finished, the first 8x8 block
of that triangle not yet rasterized, and the state index in force at that record. The
rasterizer visits the blocks of a triangle in increasing block index (``quad_block``), so
every block below the resume block is complete and none above it has started.

A context holds at most one saved tile. It is restored at the context's next grant, before any
other tile of the context, and only after every write response of its save has returned and no
other tile of the context is in RASTER, DRAIN or STORE. The restore reads the two planes and
the record from the save area, sets the clear flags and HiZ bounds from the record, and tile
fetch resumes the stream at the resume record with a PRIM_STATE of the saved state index. The
triangle at the resume record is rasterized from the resume block on. A restore can itself be
dropped in PREPARE, and stays a restore.

A tile that has been dropped or saved is protected at its next grant until it has
rasterized one 8x8 block. A context holds at most one protected tile of its oldest open
pass: none of its dropped, saved or restarted tiles is granted again while a protected tile
of that pass holds a slot or waits as a next tile. A protected tile that waits in PREPARE
for an older pass of its context has loaded nothing, and it is dropped like a tile that is
not protected.

A restarted tile is suspended rather than stopped, and it keeps its slot. Until its
``raster_done``, no dropped, saved or restarted tile of any context is granted while it
holds a slot or waits as a next tile, so that a priority tile can take the other slot by a
drop or a stop. The restarted tile is then suspended for the priority tile.

Suspension
~~~~~~~~~~

A non-priority tile in RASTER that stands ahead of a priority tile and cannot be stopped is
suspended in place. It cannot be stopped while it is protected, or while its context has a
save area and is stopping a tile or holds a saved tile. It stands ahead of a priority tile
that waits in PREPARE, of a priority tile that entered RASTER after it and has not yet
rasterized a block, and of a priority tile that waits as the next tile of a slot in RASTER
that was fed after it. It is suspended only after it has rasterized a block since it was last
fed, and not while it has a next tile or a job waiting for tile fetch.

- The suspension is a preempt pulse for its slot. Tile fetch ends the fed job with a cut
  PRIM_END, and the rasterizer drops the tile's triangles not yet started and reports the
  resume point with ``raster_done`` as for a stop.
- The tile keeps its slot, its bank and its state RASTER. Its quads in flight drain
  normally. Nothing is saved, stored, restored or restarted, and it takes no next tile.
- Tile fetch reopens the job at the resume record, with a PRIM_STATE of the resume point's
  state index, and the triangle at the resume record is rasterized from the resume block on.
  The tile is fed again once no priority tile waits in PREPARE or as the next tile in the
  other slot. A tile in PREPARE of a context that is neither a priority context nor halted
  does not enter RASTER ahead of it.
- The resumed tile is protected until it has rasterized one block.
- A suspended tile whose rasterizer reports that nothing was left completes normally.

Each stop or suspension of a tile, and each drop of a tile dropped or saved before that does
not wait for an older pass, is therefore preceded by at least one block of its progress, and a
victim pass whose triangles cover B blocks in all is preempted at most B times. With one-tile
priority passes rung every 1,000 clocks or more, each preemption costs the victim at most C
clocks of drain, save, restore and waiting at the usual memory latency (below 400 clocks), so
the victim pass ends within its time alone plus ``C * B`` clocks. A suspension costs the
victim only its dropped triangles, which tile fetch reads again, and the wait for the priority
tile's feed. A victim without a save area loses at most one attempt of each of its tiles,
because a restarted tile is suspended and never stopped again.

C allows 1,936 clocks for the drain and the waiting, plus the save and the restore, each of
which moves the 33,024 bytes of the save area at one bus beat per clock (32 bytes on the large
build and 16 on the small).

=================================== ======= =======
figure                              large   small
=================================== ======= =======
save or restore, clocks             1,032   2,064
C, clocks per preemption            4,000   6,064
=================================== ======= =======

From the preemption until the save's last write beat is accepted, the victim context's
drain and save requests carry the ``exempt`` bit to chr_mem_port (``ctx_exempt`` to the
texture units, and the save writes of the tile buffer), so its regulator does not hold them,
and their bytes are charged to its bucket, which may go into debt (Regulators).

The preemption latency is counted from the clock in which the priority doorbell's register
write is answered to the clock in which the first quad of the priority context's first tile of
the pass is offered on quad dispatch (``disp_valid_o``). The slot state is not the measure,
because a slot enters RASTER while the previous tile's triangles still stand ahead of it in
setup and the rasterizer.

Errors during a preemption end as follows.

- The victim faults during its drain or save. The save stops, the slot is released without a
  store, the context is faulted as Errors states, and the priority context's tile goes ahead.
- The victim is reset by CTRL.RESET while it holds a saved tile. The save is discarded, and
  the context's next pass starts from a cleared state.
- The priority context faults while the victim drains. The priority context is halted, the
  victim's drain and save complete, and the saved tile is restored at the victim's next grant.

Regulators
----------

Each context has a token bucket, counted in 1/256 byte, which holds between -65,536 bytes and
REG_BURST bytes. A REG_RATE of zero turns the regulator off: the context's requests never
wait, nothing is charged and the bucket stays at REG_BURST. Otherwise the bucket gains
``REG_RATE/256`` bytes every clock up to REG_BURST. Reads and writes share the bucket.

- An AXI burst of L beats costs ``L * AxiBeatBytes`` bytes, charged in the clock in which the
  burst is issued on AR or AW (after the 4 KiB split). The refill of a clock is capped at
  REG_BURST before that clock's charge is taken.
- A burst is issued only while the bucket holds at least its cost, or while the bucket is full
  and REG_BURST is below the cost, so that a burst larger than the bucket still goes out and
  leaves the bucket in debt.
- A request with the ``exempt`` bit is issued without waiting and still charged. A charge
  below -65,536 bytes stops there. While a context is halted (``ctx_halt_i``, faulted or in
  reset), its requests, queued or new, are issued the same way, so that the halt ends in
  bounded time.
- While a preempted context drains and saves (``ctx_exempt_i``, Preemption), its requests,
  queued or new, are issued the same way, and so is a request queued at a client ahead of an
  exempt request of its context. An exempt request therefore never waits behind a regulated
  one of its own context.
- Reads that their client has dropped (``rd_drop_i``, chr_mem_port) are issued the same way.
- A write of REG_RATE or REG_BURST applies no later than 4 clocks after its response. A
  bucket above a lowered REG_BURST is cut to it then, and a bucket whose rate changes from
  zero starts full. The hardware reset and a context reset fill the bucket.

Over any window of T clocks in which a context always has a request waiting and issues no
exempt request, the bytes issued for it differ from ``REG_RATE * T / 256`` by at most REG_BURST
plus its largest burst.

Requests wait at their client, queued per context, and the port's arbiters choose only among
contexts whose head request can be issued. A context that waits for tokens therefore never
holds a client's channel for another context. A read burst is issued only when its client has
room for the whole response, and a write burst only when its data is ready to follow.

Ordering
========

- Per sample, the depth, stencil and blend results equal those of drawing the triangles of
  the tile in stream order, whatever the shader return order and the mix of early and late
  depth testing. The rules that guarantee this are in Ordering rules below.
- Texture returns leave a unit in request order within a context. Across contexts the order
  is free.
- The block relies only on AXI ordering per ID. It never reads an address whose write it has
  not seen answered: a pass's tile loads wait for the previous pass of their context to end.
  Two contexts that write the same bytes leave them in a free order.
- The order between register reads and writes in flight at once is free.

Ordering rules
--------------

Quads are 2x2-aligned, so order at a pixel is order at a quad position. The scoreboard keeps
for every (slot, quad position) a list of its quads in flight in submission order. A quad
retires only when it has returned and heads its position's list.

- A quad is late when its state has DISCARDS, WRITES_DEPTH or EARLY_Z_OFF, or when its
  position has a pending late quad. A late quad is pending from its allocation until its late
  depth/stencil write has reached the plane. Every other quad is early.
- An early quad is depth and stencil tested before dispatch, in allocation order. A quad left
  with no samples is not dispatched and retires as a no-op in its turn.
- A late quad is depth and stencil tested at retirement, after the shader's discard mask and
  depth are applied.
- Every retired quad is blended into the color plane in retirement order at its position.
- A slot's tile is resolved only after every plane write of its retired quads has reached the
  plane.

Resets
======

The hardware reset clears every register and all state. No port accepts a transfer while the
block is in reset, and every valid and ready output is low during reset. The release of
rst_ni passes through a two-stage synchronizer. With rst_ni released just after a rising clock
edge, every ready output of the block (``s_axil_awready_o``, ``s_axil_wready_o``,
``s_axil_arready_o``, ``m_axi_rready_o``, ``m_axi_bready_o``, ``ret_ready_o`` and
``tex_req_ready_o``) is low in that clock and the next two, and high from the third rising
edge on.

rst_ni must be asserted together with the resets of the memory interconnect, the register
master and the shader cores, because the block keeps no record of transfers begun before its
reset. AXI4 write data carries no ID, so after a reset of the block alone in the middle of a
write burst the interconnect would finish the old burst with the block's next write data. Read
data and write responses of bursts issued before the reset, and shader returns and texture
requests of quads dispatched before it, would find no record in the block.

A context reset (CTRL.RESET written with 1) stops the context as a fault does, without the
interrupt: its tile in RASTER stops, its quads in flight still return and retire but write
nothing, its slots are released without a store, and every memory request it has outstanding
completes at its client. A tile of the context whose store has already started when the
context faults or its reset is written finishes that store, which TILE_COUNT counts, and the
reset waits for the store's write responses. Then RING_HEAD, RING_TAIL, CTRL.ENABLE,
IRQ_STATUS, FAULT_CAUSE, FAULT_ADDR and the counters of the context are cleared, its cached
texture lines and descriptors are dropped, and CTRL.RESET reads 0 again. Every other register
keeps its value. Writes to the context's registers get SLVERR while CTRL.RESET reads 1.

Errors
======

A fault stops its context alone. FAULT_CAUSE and FAULT_ADDR record the first fault until the
context is reset, and IRQ_STATUS.FAULT is set. The context fetches nothing more, and its work
in flight ends as for a context reset. Other contexts continue unaffected.

================== ========================================================================
cause              when
================== ========================================================================
WIN_READ (1)       a read is not inside one window with READ permission (address of the read)
WIN_WRITE (2)      a write is not inside one window with WRITE permission
AXI_READ (3)       a read response of SLVERR or DECERR
AXI_WRITE (4)      a write response of SLVERR or DECERR
BAD_COMMAND (5)    a ring entry that is not a valid command
BAD_RECORD (6)     a tile table entry or stream record that is not valid
BAD_DESC (7)       a texture descriptor that is not valid
================== ========================================================================

An access is inside a window when its first and last bytes both lie in ``[WIN_BASE,
WIN_LIMIT]``. A read that faults is not issued and is answered inside the block with zero
data. A write that faults is not issued and its data is consumed and dropped. A texture
request of a halted context is answered with zero texels.

Unit interfaces
===============

Every transfer between units is valid/ready with a payload type from ``chr_pkg`` unless it is
marked as a pulse (valid only, always accepted). A unit never drops a transfer it has
accepted. Arrays are indexed by lane, slot, context or client as named.

chr_regs
--------

================== === ====================================== ==============================
port               dir type                                   meaning
================== === ====================================== ==============================
s_axil_*               as the top                             register slave
cfg_o              out ctx_cfg_t [NumContexts]                context registers
gcfg_o             out global_cfg_t                           global control
ctx_reset_o        out [NumContexts]                          CTRL.RESET reads 1
ctx_reset_done_i   in  [NumContexts] pulse                    context reset complete
ring_tail_i        in  [NumContexts][15:0]                    RING_TAIL value
pass_done_i        in  [NumContexts] pulse                    sets IRQ_STATUS.DONE
fault_rec_i        in  fault_evt_t [NumContexts] pulse        first fault of a context
tile_cnt_i         in  [NumContexts] pulse                    TILE_COUNT + 1
quad_cnt_valid_i   in  [NumLanes] pulse                       QUAD_COUNT + 1 ...
quad_cnt_ctx_i     in  ctx_t [NumLanes]                       ... of this context
texel_cnt_valid_i  in  [NumTexUnits] pulse                    TEXEL_COUNT + texel_cnt_i ...
texel_cnt_ctx_i    in  ctx_t [NumTexUnits]                    ... of this context
texel_cnt_i        in  [NumTexUnits][TexelCntWidth-1:0]       texels
irq_o              out [NumContexts]                          interrupts
================== === ====================================== ==============================

``fault_rec_i`` sets IRQ_STATUS.FAULT and records cause and address. ``ctx_reset_done_i``
clears the registers named in Resets and CTRL.RESET.

chr_mem_port
------------

================== === ====================================== ==============================
port               dir type                                   meaning
================== === ====================================== ==============================
cfg_i              in  ctx_cfg_t [NumContexts]                windows, REG_RATE, REG_BURST
ctx_reset_i        in  [NumContexts]                          context reset, fills the bucket
ctx_halt_i         in  [NumContexts]                          context faulted or in reset
ctx_exempt_i       in  [NumContexts]                          context drains and saves
rd_req_*_i/o           mem_rd_req_t [NumRdClients]            read requests (valid, ready)
rd_drop_i          in  [NumRdClients][NumContexts] pulse      the client dropped its reads
rd_rsp_*_o/i           mem_rd_rsp_t [NumRdClients]            read data (valid, ready)
wr_req_*_i/o           mem_wr_req_t [NumWrClients]            write addresses
wr_dat_*_i/o           mem_wr_dat_t [NumWrClients]            write data
wr_rsp_*_o/i           mem_wr_rsp_t [NumWrClients]            one response per write request
m_axi_*                as the top                             memory master
fault_o            out fault_evt_t pulse                      window or response fault
ctx_busy_o         out [NumContexts]                          requests of the context in flight
rd_room_o          out [NumRdClients][NumContexts]            read room for the context
wr_room_o          out [NumWrClients][NumContexts]            write room for the context
================== === ====================================== ==============================

Each client has a queue of six bursts per context, and a context that waits for tokens fills
only its own queue. A request's bursts take their places in the queue in the clock in which
the request is accepted, and free them when they are issued. ``rd_room_o[k][c]`` is high
while the queue of context c at client k has two places free, enough for the longest read.
It rises in the clock after the issue of the burst that frees the second place. While it is
high, a read request of context c at client k is accepted within 4 clocks, without waiting
for tokens or for any other context. While ``wr_room_o[w][c]`` is high, a write request of
context c at client w of at most 4 KiB is accepted in the same way with all its data. Either
room falls only when the port accepts a request of that context at that client.

A client that serves several contexts keeps a request path per context up to the port. It
presents a context's request only while that context's room is high, and it keeps the request
until it is accepted, so a context that waits for tokens never holds the client for the
others. Within a context, requests are presented in the order the client made them. The
command rings (``RdCmd``), tile fetch (``RdFetch``) and the tile buffer's loads
(``RdTileBuf``) work this way. The tile buffer's write client keeps its store progress per
slot and switches slots at request boundaries, after the request's data. A save's request
goes ahead of a store's.

A read request asks for ``len + 1`` beats of the bus width from a bus-aligned ``addr``, at
most 4 KiB (128 beats on the large build and 256 on the small). It may cross a 4 KiB
boundary, and the port then splits it into two bursts. Its beats return with the request's
``tag`` and ``ctx``, ``last`` on the final beat, and ``err`` with zero data when the read
faulted or got an error response. Responses to one client return in request order within a
context, and in any order across contexts. Write requests are at most 4 KiB too and are split
in the same way. A write request is followed by ``len + 1`` data beats of that client in
request order, and gets one response, with ``err`` when it faulted or any of its bursts got
an error response. A request's ``exempt`` bit is set only for the drain and save
of a preempted context (Regulators). Clients: ``RdCmd``, ``RdFetch``, ``RdTileBuf``, texture unit u's
descriptors ``RdTexBase + 2u`` and lines ``RdTexBase + 2u + 1``, and ``WrTileBuf``. The port
sustains one beat per clock in each direction.

Each read client has a response buffer of 4 KiB, and a read burst takes its room there when it
is issued. The buffer of ``RdTileBuf`` holds 256 beats more, so that a restore's reads stream
at one beat per clock through 256 clocks of read latency. ``RdTileBuf`` has at most 32 bursts
in flight, from issue until their last beat is in its buffer.

A client that no longer needs the reads it has made pulses ``rd_drop_i[k][c]``. Every read of
context c that the port has accepted at client k up to and including that clock is then
issued without waiting for tokens and still charged, as for a halted context, and its beats
return as usual. Reads accepted later wait for tokens again. The tile buffer's loads
(``RdTileBuf``) use it when a job is dropped, and the other clients tie it low.

chr_cmd
-------

================== === ====================================== ==============================
port               dir type                                   meaning
================== === ====================================== ==============================
cfg_i              in  ctx_cfg_t [NumContexts]                ring registers, enable
ctx_halt_i         in  [NumContexts]                          stop fetching
ctx_reset_i        in  [NumContexts]                          clear ring state
rd_req_*, rd_rsp_*     RdCmd client                           ring reads
rd_room_i          in  [NumContexts]                          chr_mem_port's rd_room_o[RdCmd]
pass_valid_o       out [NumContexts]                          decoded pass ...
pass_ready_i       in  [NumContexts]
pass_o             out pass_t [NumContexts]
pass_done_i        in  [NumContexts] pulse                    oldest handed-over pass ended
ring_tail_o        out [NumContexts][15:0]                    RING_TAIL
fault_o            out fault_evt_t pulse                      BAD_COMMAND
================== === ====================================== ==============================

chr_ctx_sched
-------------

==================== === ====================================== ==============================
port                 dir type                                   meaning
==================== === ====================================== ==============================
cfg_i                in  ctx_cfg_t [NumContexts]
pass_*_i/o               per context, from chr_cmd              passes
pass_done_o          out [NumContexts] pulse                    to chr_cmd and chr_regs
ctx_reset_i          in  [NumContexts]                          from chr_regs
ctx_reset_done_o     out [NumContexts] pulse
fault_i              in  fault_evt_t [NumFaultSources]          fault events
fault_rec_o          out fault_evt_t [NumContexts] pulse        first fault, to chr_regs
ctx_halt_o           out [NumContexts]                          context faulted or in reset
tile_cnt_o           out [NumContexts] pulse                    a tile's store was issued
fetch_job_*_o/i          tile_job_t                             slot entered PREPARE
raster_go_o          out 1                                      a slot is in RASTER ...
raster_slot_o        out slot_t                                 ... this one
raster_done_i        in  pulse                                  rasterizer finished ...
raster_done_slot_i   in  slot_t                                 ... this slot
prep_*_o/i               tile_job_t                             clear or load the slot
prep_done_i          in  pulse, with prep_done_slot_i
store_*_o/i              slot_t with store_discard_o            store or release the slot
store_sent_i         in  pulse, with store_sent_slot_i          last write beat accepted
store_acked_i        in  pulse, with store_acked_ctx_i          all write responses returned
slot_idle_i          in  [NumSlots]                             no quad or plane write pending
ctx_busy_i           in  [NumContexts]                          chr_mem_port's ctx_busy_o
slot_state_o         out slot_state_e [NumSlots]
slot_job_o           out tile_job_t [NumSlots]                  job held by each slot
preempt_valid_o      out pulse, with preempt_slot_o             stop or drop this slot's job
fetch_done_i         in  pulse, with fetch_done_slot_i          PRIM_END of the slot sent
raster_done_cut_i    in  1, with raster_done_i                  stopped with work left ...
raster_done_resume_i in  resume_t                               ... resuming here
raster_block_i       in  pulse, with raster_block_slot_i        an 8x8 block finished
prep_drop_o          out pulse, with prep_drop_slot_o           drop the slot's preparation
store_save_o         out 1, with store_valid_o                  save instead of store ...
store_resume_o       out resume_t                               ... with this resume point
ctx_exempt_o         out [NumContexts]                          drain or save under way
tex_pass_valid_o     out pulse                                  a pass starts for ...
tex_pass_ctx_o       out ctx_t                                  ... this context ...
tex_pass_desc_o      out addr_t                                 ... with this TEX_DESC_BASE
==================== === ====================================== ==============================

A slot moves FREE, PREPARE, RASTER, DRAIN, STORE and back to FREE. At most one slot is fed,
which is the slot named by ``raster_slot_o`` while ``raster_go_o`` is high. A slot enters
RASTER, and is fed, when its preparation is done and no slot is fed. Feeding ends at
``fetch_done_i`` for the slot, when tile fetch has sent its PRIM_END, so the next slot can
enter RASTER while the rasterizer still works on the previous one, and two slots can be in
RASTER at once. A slot enters DRAIN at ``raster_done_i`` and STORE when ``slot_idle_i`` is
high in DRAIN. ``raster_done_i`` is sent only after every quad of the slot has been accepted
by chr_order, so ``slot_idle_i`` cannot be high early. ``raster_done_cut_i`` with it means the
tile was stopped with work left, and the slot's store is then a save (``store_save_o``) with
the resume point ``store_resume_o``, or a discarding store when the tile is restarted. ``prep_drop_o`` drops a PREPARE slot (Preemption), and
the slot is FREE in the next clock. A ``prep_done_i`` for that slot in the clock of the drop
is ignored, and none follows it. A halted context's tile is never dropped, so a slot whose
preparation has been sent leaves PREPARE only after its ``prep_done_i``, which chr_tile_buf
gives once every load read of the job has returned.

A slot's next tile is granted while the slot drains and stores, so that its table entry and
stream are read early. It is sent to tile fetch for the slot that the feed left last, one tile
at a time, and no tile of a non-priority context is granted as a next tile while a priority
tile waits in PREPARE, because a tile with a next tile is not suspended. A priority tile goes
instead to the slot that is likely to free first: one in STORE, then one in DRAIN, then the
older of two slots in RASTER, because the rasterizer's lanes pass quads in feed order. It
never goes to a slot whose tile can still be stopped for it, which is stopped first, nor to a
slot whose restarted tile is in RASTER, which is suspended for it instead (Preemption). If the
other slot becomes free first, the tile moves there: a preempt pulse for the old slot drops
the job at tile fetch, which has not started sending it, and the job is sent again for the
free slot and protected like a dropped tile. A move needs the old slot in DRAIN or STORE, or
stopped already, because the pulse also reaches the rasterizer. Restores are never moved, and
a priority tile moves before a ready priority tile is granted the free slot. A waiting next
tile of a non-priority context is taken back the same way when a priority tile is ready and no
slot is free, and it is granted again before any other tile of its context.

chr_tile_fetch
--------------

================== === ====================================== ==============================
port               dir type                                   meaning
================== === ====================================== ==============================
ctx_halt_i         in  [NumContexts]
job_*_i/o              tile_job_t                             tiles in grant order
raster_go_i        in  1
raster_slot_i      in  slot_t
rd_req_*, rd_rsp_*     RdFetch client                         table, stream and state reads
rd_room_i          in  [NumContexts]                          chr_mem_port's rd_room_o[RdFetch]
prim_*_o/i             prim_t                                 to chr_setup
preempt_valid_i    in  pulse, with preempt_slot_i             stop or drop the slot's job
fetch_done_o       out pulse, with fetch_done_slot_o          the job's PRIM_END was sent
fault_o            out fault_evt_t pulse                      BAD_RECORD
================== === ====================================== ==============================

Every PRIM_TRI and PRIM_STATE carries its record index ``rec`` and the state index in force
``state_idx``. A PRIM_END carries in ``rec`` the index of the first record not sent, and
``cut`` when the job was stopped before its END record. A preempt pulse for a job that has
not started sending drops the job without any PRIM_END or ``fetch_done_o``, and a pulse for a
job whose PRIM_END has been sent is ignored. A restore job (``tile_job_t.restore``) starts
with a PRIM_STATE of ``resume.state`` and then sends records from ``resume.rec`` on, the first
triangle with ``first_block = resume.block`` and every later one with zero.

For each job it sends a PRIM_STATE with state index 0, then the tile's records in stream
order (a STATE record as PRIM_STATE with the decoded state), then PRIM_END. An empty tile
sends PRIM_END alone. A state record with an invalid field faults with the state record's
address. It prefetches the
next job's stream but sends a job's primitives only while ``raster_go_i`` is high and
``raster_slot_i`` is the job's slot. A halted context's job ends at once with PRIM_END.

chr_setup
---------

``prim_*_i/o`` in, ``tri_*_o/i`` out (``tri_t``, kinds PRIM_TRI and PRIM_END). One triangle
per clock. Culled and fully clipped triangles produce nothing. ``rec``, ``first_block``,
``state_idx`` and ``cut`` pass through with the triangle or PRIM_END, and triangles of the next
slot may follow a PRIM_END at once.

chr_raster and chr_hiz
----------------------

chr_raster takes ``tri_*`` and sends ``quad_valid_o[l]``, ``quad_ready_i[l]``,
``quad_o[l]`` (``quad_t``) per lane, with lane = qx mod NumLanes, and pulses
``raster_done_o`` with ``raster_done_slot_o`` at each PRIM_END once every quad of the tile has
been accepted. It reads ``gcfg_i.hiz_disable``. Quads of one triangle precede those of the
next on every lane. Triangles of the next slot may enter while the previous slot's are still
rasterized, so the lanes see no gap at a tile boundary when the next stream is ready.

At ``preempt_valid_i`` for a slot the rasterizer finishes its current 8x8 block of that
slot's triangle, skips the rest of it, drops the slot's triangles up to its PRIM_END, and
pulses ``raster_done_o`` once every quad of the slot has been accepted. ``raster_done_cut_o``
is high with it when a triangle was cut or dropped or the PRIM_END was ``cut``, and
``raster_done_resume_o`` gives the first of these: the cut triangle's record and next block,
else the first dropped triangle's record with its ``first_block``, else the PRIM_END's ``rec`` with block
0, each with its ``state_idx``. The rasterizer also takes ``raster_go_i`` and
``raster_slot_i`` from chr_ctx_sched. A pulse for the fed slot always stops it, even before
its first triangle has arrived. A pulse for another slot with no triangle in the rasterizer
and no PRIM_END pending is ignored. ``raster_block_o`` pulses with the slot when the rasterizer
finishes an 8x8 block of a triangle, covered or not. Blocks below ``first_block`` of a
triangle are skipped.

chr_hiz takes ``hiz_upd_valid_i`` / ``hiz_upd_i`` (``hiz_upd_t``, two per lane: early then
late, index ``2l + path``) from chr_zs, and ``hiz_clr_valid_i``, ``hiz_clr_slot_i``,
``hiz_clr_z_i`` and ``hiz_set_valid_i`` / ``hiz_set_i`` from chr_tile_buf. Every quad counted
as a pending writer (by ``depth_may_raise`` and ``depth_may_lower``) is released exactly once
by chr_zs.

chr_raster asks chr_hiz about one block per clock with ``hiz_qry_slot``, ``hiz_qry_block``,
the triangle's conservative depth range over the block (``hiz_qry_zmin``, ``hiz_qry_zmax``),
``hiz_qry_func``, ``hiz_qry_allow`` and the number of the block's covered quads that may raise
or lower depth (``hiz_qry_raise``, ``hiz_qry_lower``, 0 to 16). chr_hiz answers on
``hiz_reject`` in the same clock. In the clock of ``hiz_qry_valid`` the rasterizer commits to
the answer, and chr_hiz adds both counts to the block's pending counters unless it rejects.
Bounds start at the full range after reset, so nothing is rejected before a clear or load.
After a clear, every block's bounds are the clear depth, and a restore sets them from the save
record. A depth write widens the bounds of its block to take in the written depth and no
further. The bounds therefore always contain every depth stored in the block and never reach
beyond the depths the block has held since its clear. ``bounds_o`` shows every block's bounds
(``hiz_bound_t``) for the save record.

chr_order
---------

================== === ====================================== ==============================
port               dir type                                   meaning
================== === ====================================== ==============================
cfg_i              in  ctx_cfg_t [NumContexts]                QUAD_QUOTA
ctx_halt_i         in  [NumContexts]                          retire with kill
quad_*_i/o             quad_t [NumLanes]                      from chr_raster
early_*_o/i            tagged_quad_t [NumLanes]               to chr_zs, allocation order
ezs_valid_i        in  [NumLanes] pulse, with ezs_tag_i and   early test done; coverage
                       ezs_cov_i                              left (zero: a no-op)
ret_*_i/o              shader_ret_t [NumLanes]                from the top's return ports
late_*_o/i             retire_t [NumLanes]                    retirement, to chr_zs
late_done_valid_i  in  [NumLanes] pulse                       late write reached the plane,
                                                              with late_done_slot_i,
                                                              late_done_qx_i, late_done_qy_i
commit_valid_i     in  [NumLanes] pulse, with commit_slot_i   chr_rop finished a quad
slot_idle_o        out [NumSlots]
================== === ====================================== ==============================

Every retired quad, no-op or not, goes through ``late_*`` to chr_zs and on to chr_rop, which
pulses ``commit_valid_i`` once for it after its color write (if any) has reached the plane.
A quad retires on the lane of its position.

chr_zs (per lane)
-----------------

================== === ====================================== ==============================
port               dir type                                   meaning
================== === ====================================== ==============================
early_*_i/o            tagged_quad_t                          from chr_order
disp_*_o/i             tagged_quad_t                          to chr_dispatch
ezs_valid_o        out pulse, with ezs_tag_o, ezs_cov_o       to chr_order, per early quad
late_*_i/o             retire_t                               from chr_order
rop_*_o/i              retire_t                               to chr_rop
late_done_valid_o  out pulse, with slot, qx, qy               to chr_order
zrd_valid_o        out pulse, with zrd_o (plane_rd_t)         depth plane read
zrd_data_i         in  word_t                                 PlaneRdLatency clocks later
zwr_valid_o        out pulse, with zwr_o (plane_wr_t)         depth plane write
hiz_upd_valid_o    out [2] pulse, with hiz_upd_o [2]          early, late
================== === ====================================== ==============================

Late quads pass the early stage untouched. For every early quad, chr_zs reports the coverage
left after the early test on ``ezs_*``, no later than the quad's dispatch. Every late quad,
killed or not and whether or not it writes, gets exactly one ``late_done`` pulse. chr_zs
passes a late quad to chr_rop no earlier than its depth write, so the quad's commit always
follows that write. A quad left with none is not passed to chr_dispatch.
chr_order blends an early quad's samples only where that coverage and the shader's discard
mask allow. chr_zs orders every access to one word: it
forwards or waits for any write to the same (slot, word) still in its pipeline.

chr_dispatch (per lane)
-----------------------

``in_*`` (``tagged_quad_t`` from chr_zs), ``disp_*`` to the top's dispatch port, and
``cnt_valid_o`` with ``cnt_ctx_o`` to QUAD_COUNT.

chr_rop (per lane)
------------------

``in_*`` (``retire_t`` from chr_zs), ``crd_valid_o`` / ``crd_o`` / ``crd_data_i`` and
``cwr_valid_o`` / ``cwr_o`` for the color plane as chr_zs does for depth, ``commit_valid_o``
with ``commit_slot_o`` to chr_order, and ``slot_fmt_i`` (``format_e [NumSlots]``).

A color plane word holds 16 samples of 32 bits in the format's stored layout (the low bits of
each 32-bit field for formats of 1 and 2 bytes). In an RGBA16F slot, quad (qx, qy) of the half
has two words: word w holds pixels 2w and 2w + 1, with sample s of pixel p at bits
``64*(4*(p - 2w) + s)``, at the plane address ``quad_word(qx, {qy[2:0], w})``. Each word has its
own clear flag, so a write clears only the flag of the word it writes.

chr_tile_buf
------------

``prep_*`` and ``store_*`` from chr_ctx_sched with ``prep_done_o``, ``store_sent_o`` and
``store_acked_o`` back; per lane ``zrd_*``, ``zwr_*``, ``crd_*`` and ``cwr_*``; the
``RdTileBuf`` and ``WrTileBuf`` clients with ``rd_room_i`` and ``wr_room_i`` from
chr_mem_port and ``rd_drop_o`` to it; ``hiz_clr_*`` and ``hiz_set_*`` to chr_hiz and
``hiz_bounds_i`` from it; ``prep_drop_*``; and ``store_save_i`` with ``store_resume_i``. A
store, discarding, saving or not, gets exactly one ``store_acked`` pulse, whose
``store_acked_ctx_o`` is the ``store_ctx_i`` given with the store. The top drives
``store_ctx_i`` with the context of the slot's job (``slot_job_o[store_o].pass.ctx``), because a
tile that skipped its preparation leaves the slot described by an earlier tile, which may be of
another context. A save writes both
planes and the record to ``tile_job_t.save_base`` with ``exempt`` set, whatever the pass's
store flags. A restore job reads them back instead of clearing or loading. Load and restore
reads are at most 4 KiB each: a row of the color plane, the depth plane and the two saved
planes in 4 KiB pieces, and the 256-byte record.

A read of a plane word returns its data ``PlaneRdLatency`` clocks after the request, the
clear value while the word's clear flag is set. A write clears the flag. A read in the clock
of a write to the same word returns the old data, so the writers forward their own writes. A
lane's plane ports serve both slots, one read and one write per clock in all.

Each slot has its own preparation, so the two slots clear, load and restore at the same time,
and a slot whose load reads wait for tokens holds back no preparation of the other slot. The
two take the ``RdTileBuf`` client in turns, one read offered at a time, and share the HiZ
ports, one clear and one bound a clock. ``prep_ready_o`` is the readiness of the slot that
``prep_i`` names, and ``prep_done_o`` pulses for one slot a clock.

After a drop the slot can be prepared again in the next clock. A load read that the tile
buffer has not yet offered to the port when its job is dropped is not offered at all. One
that it has offered is kept until the port takes it. In the clock after the drop, or after
that last read is taken, the tile buffer pulses ``rd_drop_o`` for the job's context
(``[NumContexts]``, chr_mem_port's ``rd_drop_i[RdTileBuf]``), and it offers no read in that
clock. While a read of the other slot is offered, the pulse waits until the clock after the
port takes it.

Every load read carries the slot's generation, which is 5 bits wide. A drop advances it, so
up to 31 dropped jobs of a slot can have reads outstanding while a new job uses the slot. A
preparation of a slot whose generation has advanced 32 times or more since the slot last had
no load read outstanding waits before its clear until every such read has returned. Those
reads go without tokens, so the wait is bounded by the memory latency and the port's queues,
and a returning beat is never taken for the running job.

Texture units
-------------

chr_tex_addr, chr_tex_cache and chr_tex_filter are instanced once per texture unit. They
take ``cfg_i``, ``ctx_halt_i``, ``ctx_exempt_i`` and the ``tex_pass_*`` pulse from
chr_ctx_sched, whose ``ctx_exempt`` sets ``exempt`` on the context's reads, the unit's
``tex_req_*`` and ``tex_rsp_*`` top ports, the unit's two read clients with their read room
(``desc_rd_room_i`` and ``line_rd_room_i``, chr_mem_port's ``rd_room_o`` of the two clients), a
fault source, and ``texel_cnt_*`` to chr_regs. Their internal interfaces are private to the
texture path.

Each context has its own queues in a texture unit, so that a context that waits holds back
only its own requests:

- Requests wait for their descriptor lookup in a queue of 16 per context.
- Each context has its own descriptor fill. Fills of different contexts are outstanding at the
  memory port together, and their read requests take the descriptor client in turn. The
  level walk that ends a fill takes a few clocks per level and is shared, in turn.
- The address unit places the level steps of the contexts' requests in turn, one step at a
  time, and each context keeps its own place in its request. A context takes a turn only
  while its step queue at the cache has a free entry. That queue holds 16 level steps per
  context, and the steps still in the address unit's pipeline are counted against it, so the
  pipeline never waits for the cache.
- The cache queues each context's level steps apart, and a step waiting for its line holds
  only the steps of its own context behind it. Each context has 64 entries for tagged steps
  ahead of the data stage.
- Every line fill in flight keeps its context. A context holds at most MISS_SHARE of the
  unit's 64 miss entries, and at most a quarter of MISS_SHARE, rounded up, of the 16 entries
  of each cache bank. With shares that are multiples of 4 and add up to 64 or less, no
  context waits for an entry that another context holds.
- The tag stage looks up the contexts' steps in turn. A context whose lookup could neither
  hit nor allocate a line takes no further turn until an event that may give it what it
  lacked:

  - a line of one of its ways loses its last pin, if it lacked a free way,
  - any line fill ends, if the bank had no free miss entry,
  - one of its own line fills ends, if it held MISS_SHARE entries or its limit in the bank,
  - any context's lines are invalidated, or its TEX_WAYS or MISS_SHARE changes.

  A context that waits for a line fill therefore takes no turn from a context whose lines
  are present.
- Both read clients work as chr_mem_port describes for a client that serves several
  contexts: a fill's read is offered only while the port has room for its context at that
  client, so a context that waits for tokens never holds a client. The line reads of one
  context may be offered in any order, because each read's tag names its fill.

The cache serves the level steps whose lines are present oldest first across contexts, by the
order in which they were tagged, and the steps of one context in their own order. A step's
age is a major and a minor count. The major count advances with every tagged step, and stops
while the head of a context's queue has waited 2^(AgeWidth-2) tagged steps, where AgeWidth is
``$clog2(NumContexts*64 + 4) + 3``. The steps tagged while it stands take the next minor count
each, so they too leave oldest first. The minor count stops in the same way while a step
tagged in the pause waits at a head for 2^(AgeWidth-2) minor counts. Only steps tagged while
both counts stand share an age, and they are served with the contexts in turn.

The step at the head of a context's queue, once its lines are present, lets at most 4 steps
of other contexts go first. It is then served next whatever the ages, and heads in that state
are served with the contexts in turn. When the lines of many older steps of another context
arrive together, the step therefore waits for 4 of them rather than for all.

Lookup-table units
------------------

``chr_recip #(InWidth)`` has ``clk_i``, ``rst_ni``, ``valid_i``, ``value_i[InWidth-1:0]``,
``valid_o``, ``zero_o``, ``mant_o[23:0]`` and ``exp_o[$clog2(InWidth)-1:0]``, with a fixed
latency of ``RecipLatency`` clocks and one input per clock. ``chr_log2 #(InWidth)`` has
``valid_i``, ``value_i``, ``valid_o``, ``zero_o`` and ``log_o`` (unsigned, 8 fraction bits, width
``$clog2(InWidth) + 9``), with a latency of ``Log2Latency`` clocks. Both follow Reciprocal
and log2 units above.

RAM wrappers
------------

Both wrappers take ``Width`` and ``Depth``, with ``clk_i`` and ``rst_ni``. Their contents are
not reset, and an address must be below ``Depth``.

================ ==============================================================================
module           behaviour
================ ==============================================================================
``chr_ram_1rw``  Single-port RAM (``req_i``, ``we_i``, ``addr_i``, ``wdata_i``, ``rdata_o``).
                 Read data appears the clock after a request with ``we_i`` low and holds until
                 the next read, and a write leaves it unchanged.
``chr_ram_1r1w`` RAM with one read port (``re_i``, ``raddr_i``, ``rdata_o``) and one write port
                 (``we_i``, ``waddr_i``, ``wdata_i``). Read data appears the clock after
                 ``re_i`` and holds until the next read, and a read and a write of the same
                 address in one clock return the old data.
================ ==============================================================================

An array of more than 4096 bits is built from the PDK's memory macros when ``CHR_USE_MACROS``
is defined, as it is for synthesis, and from flops otherwise.
