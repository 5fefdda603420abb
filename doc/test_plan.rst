=========
Test plan
=========

We check the block at its ports against the reference model (``dv/model/chr_ref_pkg.sv``),
a transaction-level renderer written from ``doc/interface.rst``. A render test builds a memory
image of rings, tile lists, states, descriptors and textures, runs the model on it, renders the
same image on the block and compares the render targets and depth stores byte for byte. The
shader-core model returns quads out of order and sends the texture requests of textured
programs to the block, and every texel return is checked against the model's filter. Register,
reset and memory-port tests use the register model and the AXI memory model's protocol checks.

The scoreboard (``chr_order``), the texture cache and filter, the ROP's blend arithmetic and
the tile buffer with its resolve have unit testbenches of their own, each against a model of
the specification written inside the testbench, together with the common library and the
register block, which are checked against the C header. Every test runs in the simulator with assertions on, both builds where the test applies.
``dv/tests/tests.list`` lists every run and its seed.

Test groups
===========

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - group
     - what it checks
     - tests
   * - registers
     - reset values, access outcomes and SLVERR cases of every register, W1C, interrupts,
       random traffic with backpressure on every channel
     - ``regs_*``, ``tb_chr_regs``
   * - resets
     - ports quiet in reset, an access in the first cycle after reset, hardware reset in
       mid-traffic, context reset alone and in mid-traffic, writes refused during a context
       reset
     - ``reset_*``
   * - memory port
     - window and permission faults on ring reads and stores, AXI error responses, malformed
       commands, random passes, ring wrap
     - ``mem_*``, ``fault_mid_tile``, ``axi_error_mid_tile``
   * - coverage and edges
     - one triangle, shared edges and vertices covered exactly once (additive blending shows
       double coverage), edges through sample points in every orientation, culling, scissor,
       huge triangles crossing negative coordinates, render areas not a multiple of 32
     - ``render_flat_one_tile``, ``render_shared_edges``, ``render_sample_edges``,
       ``render_cull``, ``render_scissor``, ``render_large_negative``, ``render_odd_sizes``
   * - depth and stencil
     - every depth function, every stencil function and operation on both faces, state changes
       in mid-tile, HiZ on and off with the same image, HiZ with shader depth and stencil side
       effects
     - ``render_depth_funcs``, ``render_stencil``, ``render_state_changes``,
       ``render_hiz_both``, ``review_hiz_*``
   * - ordering
     - discard and depth-writing shaders mixed with early quads at the same pixels, return
       latency 0 to 500 in any order, the last quads of a tile late, a discarding quad followed
       at once by an early quad
     - ``render_late_early_mix``, ``render_shader_latency``, ``review_last_late``,
       ``review_discard_then_early``, ``tb_chr_order``
   * - blending and tiles
     - every blend equation and factor and color mask, clear, load and store ops for color and
       depth, empty tiles, back-to-back passes
     - ``render_blend``, ``render_load_store``, ``render_empty_tiles``,
       ``render_back_to_back``
   * - texturing
     - magnification, minification, every wrap mode on both axes, non-power-of-two textures with
       the LOD clamped at their 1x1 level, bias and explicit LOD, nearest and linear mip
       selection, malformed descriptors
     - ``render_texture_*``, ``render_bad_desc``, ``tb_chr_tex_cache``
   * - texture isolation and accounting
     - two contexts texturing at once with different way masks and miss shares on a texture
       larger than the cache, texels per pixel for bilinear and trilinear read from
       TEXEL_COUNT, back-to-back passes with different descriptor tables, a repeat-wrapped
       footprint joining two lines of one set with a one-way mask
     - ``texture_multi_context``, ``texture_texel_count``, ``texture_back_to_back``,
       ``texture_wrap_260``
   * - malformed input
     - bad records, bad state records, bad commands fault their context alone
     - ``render_bad_record``, ``render_bad_state``, ``mem_bad_command``
   * - random scenes
     - random triangles and states on fixed seeds under random memory latency and backpressure
     - ``render_random_*``, ``render_cases``, ``render_multi_context``
   * - scheduling
     - tile share of saturated contexts in every 64-grant window (4:2:1:1, and 3:1 on the small
       build), passes of a few tiles
     - ``sched_fairness``, ``sched_weights_small``
   * - target formats
     - clear, load, resolve and store of every target format on odd render areas and padded
       pitches, every blend equation and factor in every format with color masks, every sRGB
       code, dither on and off, FP16 specials, denormals and overflow, RGBA16F with late Z,
       discards and blending, the first write to one word of a cleared RGBA16F quad after
       another context's RGBA8 tile, formats back to back and in several contexts at once
     - ``format_*``, ``tb_chr_rop``, ``tb_chr_tile_buf``, ``tb_chr_tile_buf_resolve``
   * - texture formats and anisotropy
     - every texture format under nearest, bilinear and trilinear filtering, every sRGB code,
       FP16 specials, RGB10A2 extremes, D24S8 depth and stencil, two contexts with different
       formats and way masks, anisotropy at 1 to 16 probes (4 on the small build) along both
       axes and diagonals with MAX_ANISO limiting, TEXEL_COUNT with probes
     - ``texture_fmt_*``, ``texture_aniso_*``, ``texture_texel_count``, ``tb_chr_tex_filter``
   * - regulators and isolation
     - bytes per clock of a regulated context over a long window, a burst larger than the
       bucket, rate changes in mid-pass, a regulator turned off, a regulated context faulting
       or reset with requests queued, a throttled context beside one that renders, a
       descriptor miss beside another context's hits, and the isolation benchmark
     - ``regulator_*``, ``isolation_mem_port``, ``isolation_tex_desc``, ``isolation``
   * - texture unit isolation
     - texture requests put on unit 0 directly beside a context that floods the request port
       with requests waiting for a slow descriptor, that waits on slow descriptor fills, or
       whose line reads stall for longer than the cache's age window while two other contexts
       flood the unit with hits. The measured context's latency, from the queueing of a
       request in the shader-core model to its texels, is compared with its figure from the
       same test without the flooding context. Its mean may exceed that figure by at most 8
       clocks and its worst by at most 40. Returns must keep request order within a context
       and match the model. The small build has no contexts to flood the unit beside the
       stalled one, so there ``isolation_tex_age`` does not reach the age pause.
     - ``isolation_tex_port``, ``isolation_tex_fills``, ``isolation_tex_age``
   * - preemption
     - priority doorbells at random points of victim tiles, a stop with texture misses
       outstanding, a PREPARE tile dropped with load reads outstanding at 256 to 400 clocks,
       a restore while the save's write responses are held back, doorbells every 1,000
       clocks, the delay from doorbell to the priority tile's RASTER, the victim faulting or
       reset around its save, the priority context faulting while the victim drains, a stop
       in a tile of late-Z, discarding and blending quads, a save of a regulated victim. Every
       test checks from the scheduler's ports and the bus that its preemption happened, that
       no restore read precedes the save's last write response, that a context holds one saved
       tile, and that both images match the model. A regulated victim stopped with texture
       misses outstanding must issue every drain read and save write within a few clocks of
       its acceptance at the memory port, and repay the debt afterwards.
     - ``preempt_*``, ``save_regulated``, ``drain_regulated``, ``tb_chr_tile_buf``,
       ``tb_chr_mem_port``
   * - fill rate and hand-over
     - the benchmark of the architecture's budget table, both builds, and no clock without a
       quad at the scoreboard at a tile boundary when the next tile is in RASTER
     - ``fill_rate``, ``handover_no_bubble``

Proofs
======

``make formal`` runs two proofs with SymbiYosys, each limited to 600 seconds. Every property
they prove is also written as a concurrent assertion, so that every top-level test checks it
in simulation.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - proof
     - bound
     - in simulation
   * - retirement order of ``chr_order`` (each retirement is the oldest unretired quad of its
       position, and the early or late flag follows the quad's state)
     - 14 steps on a scoreboard of 4 entries, which reaches tag reuse (a tag issued a second
       time at step 11 and a retirement after it at step 12, shown by the cover task)
     - ``retire_oldest_of_position``, ``retire_has_unretired``, ``retire_in_place`` and
       ``early_late_by_state`` in ``chr_order_lane``
   * - texture miss tracker (``chr_tex_cache_miss``, two banks of two entries)
     - unbounded, induction depth 8, and 24 steps of BMC
     - ``dv/formal/tex_cache/chr_tex_cache_miss_sva.sv``, bound into every tracker

Each of these assertions was seen to fire on a copy of the RTL with a planted fault.

Cover points
============

The following conditions must be seen by the suite. The review tests check that their own
stimulus reached their case and fail otherwise. For the rest, the RTL carries ``CHR_COVER``
properties, but their hits are not yet collected into a report (``doc/known_issues.rst``).

- A sample exactly on an edge, for a top-left and for another edge.
- A quad retired as a no-op after failing every sample in the early test.
- A late quad whose pending write holds a younger quad at its position late.
- A read of a word with a write to it one and two stages ahead (forwarding).
- A tile store of a render area that ends inside the tile.
- A texture footprint that wraps around a repeat texture.
- A context fault while another context renders.
