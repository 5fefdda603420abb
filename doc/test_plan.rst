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
     - window and permission faults on ring reads and stores, store faults beside other
       contexts' passes of one tile each, AXI error responses, malformed commands, random
       passes, ring wrap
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
       effects, the depth unit alone from the first clock after reset, HiZ queries 1 to 8 clocks
       after a commit to their block
     - ``render_depth_funcs``, ``render_stencil``, ``render_state_changes``,
       ``render_hiz_both``, ``review_hiz_*``, ``tb_chr_zs``, ``tb_chr_hiz``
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
       footprint joining two lines of one set with a one-way mask, a refused TEX_WAYS write of
       zero that keeps the earlier mask while two contexts texture under a quota of 64 quads
     - ``texture_multi_context``, ``texture_texel_count``, ``texture_back_to_back``,
       ``texture_wrap_260``, ``texture_ways_zero``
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
       or reset with requests queued, a throttled context beside one that renders, reads and
       writes of a throttled context and a free one on one port client, read room that falls
       only when a request of its context is taken, reads of a throttled context that go
       without tokens once their client drops them while later ones wait again, a descriptor
       miss beside another context's hits, and the isolation benchmark, whose loss can be split by cause
       (``+iso_split``)
     - ``regulator_*``, ``isolation_mem_port``, ``isolation_tex_desc``, ``isolation``,
       ``tb_chr_mem_port``
   * - texture unit isolation
     - texture requests put on unit 0 directly beside a context that floods the request port
       with requests waiting for a slow descriptor, that waits on slow descriptor fills, whose
       line reads stall for longer than the cache's age window and the measured requests while
       two other contexts flood the unit with hits, that reads at one byte per clock from an
       empty bucket and raises 32 line misses at once in the cache bank of the measured
       context's misses, or that sends
       16x anisotropic trilinear requests (4x on the small build) on cold lines read in 1,500
       clocks, with its step queue full for at least half of the measured clocks. The contexts
       own disjoint ways in these last two, and half the miss entries each in the line test.
       The cache unit test checks that a ready step lets at most four reads of other contexts
       go first, and otherwise goes in age order. The measured context's latency, from the
       queueing of a request in the shader-core model to its texels, is compared with its
       figure from the same test without the flooding context. Its mean may exceed that figure
       by at most 8 clocks and its worst by at most 40. Returns must keep request order within
       a context and match the model. The small build has no contexts to flood the unit beside
       the stalled one, so there ``isolation_tex_age`` does not reach the age pause.
     - ``isolation_tex_port``, ``isolation_tex_fills``, ``isolation_tex_age``,
       ``isolation_tex_lines``, ``isolation_tex_aniso``, ``tb_chr_tex_cache``
   * - shared client isolation
     - one context, regulated or with slow reads, fills its own queue at a shared client while
       another context's waits there are compared with its figures from the same test
       without it: texture misses of a context whose burst queue at the line client is full,
       descriptor reads of a context that waits for tokens, anisotropic trilinear misses that
       fill a context's step queue, tile table and stream reads, and load reads. Waits at a
       memory-port client run from a read's first offer to its first data beat, with the same
       bounds as the texture tests. Throughout, no client may offer a read or write of a
       context whose room is low, and a read offered with its room high must be taken within
       4 clocks. A priority context must keep 0.90 of its solo throughput beside a regulated
       context whose tile is fed before its stream is in. The load reads of a dropped tile of a
       context regulated to 1/256 byte per clock must be answered within 4,000 clocks of the
       drop, or else outlive 16 more drops of its slot, and the images must match the model.
       A restore from a save area 64 bytes short of a 4 KiB boundary, unregulated and at 1 byte
       per clock, must end and match the model. A context's tiles must take as long from grant
       to RASTER beside another context's tile held in PREPARE by its tokens as they take alone. Stores are
       covered by ``isolation_mem_port``. The small build has no third context to drop a slot
       again, so ``shared_drop_generation`` runs on the large build alone.
     - ``shared_tex_*``, ``shared_port_*``, ``shared_slot_stream``, ``shared_drop_generation``,
       ``shared_prepare_loads``, ``shared_restore_*``
   * - preemption
     - priority doorbells at random points of victim tiles, a stop with texture misses
       outstanding, a PREPARE tile dropped with load reads outstanding at 256 to 400 clocks,
       after which the tile buffer may offer no load read of the dropped tile and a read it
       offered before must be accepted within 4 clocks, the HiZ bounds of each save record
       against the depths its blocks held since their clear (as the model draws the tile up
       to the cut, compared sorted because the record numbers its blocks by ``quad_block``),
       a restore while the save's write responses are held back, doorbells every 1,000
       clocks that stop a victim tile before its PRIM_END on both builds, the delay from the
       doorbell's answer to the first priority quad on quad dispatch, also for a doorbell
       during a victim tile's restart or restore and for doorbells rung at each victim state
       seen on the ports (a tile loading, fed, draining, storing, restoring or restarted, and
       a second doorbell 300 clocks after the first), with and without a save area, where no
       victim tile may be restarted twice, a second doorbell 100 and 3,000 clocks after the
       first quad of a restarted tile, while that tile rasterizes and the tile dropped beside
       it waits to be granted again (``preempt_protected_slots``), a train of five doorbells
       each 100 to 2,500 clocks after the previous priority pass ended, beside a victim pass
       without a save area and then one with it, where at least one doorbell must find a
       restarted tile in RASTER whose quads are dispatched again (``preempt_protected_train``),
       a doorbell while two victims with save areas each hold a restore in PREPARE, one in
       each slot, which the scheduler's ports must show at the doorbell's answer
       (``preempt_two_restores``, large build only, because the small build has two
       contexts),
       the victim faulting or
       reset around its save, the priority context faulting while the victim drains, a stop
       in a tile of late-Z, discarding and blending quads, a save of a regulated victim, the
       random doorbells of one seed at which an earlier scheduler stopped both slots in PREPARE, the older
       holding a guarded victim tile of a later pass and the younger a priority tile, and a
       victim without a save area whose tiles are stopped and restarted, none twice, checked by
       its discarding stores, TILE_COUNT and images. A victim tile after its PRIM_END may be
       stopped only while it has no next tile and its context owes no tile, and a priority
       tile is never sent to the slot of a tile that the rule leaves stoppable, with doorbells
       rung where both cases stand side by side (``preempt_late_stop``). A victim tile of 16
       full-tile layers at a QUAD_QUOTA of 64, in RASTER after its PRIM_END, must not hold a
       priority tile past the target when its doorbell comes 100 to 1,100 clocks after the
       stream of the tile's next tile is read, without a save area and with one, and again for
       a second doorbell once a tile of that pass after its PRIM_END has a protected next tile
       (``preempt_next_*``, which fails if that state is not reached). Every
       test checks from the scheduler's ports and the bus that its preemption happened, that
       no restore read precedes the save's last write response, that a context holds one saved
       tile, and that both images match the model. A regulated victim stopped with texture
       misses outstanding must issue every drain read and save write within a few clocks of
       its acceptance at the memory port, and repay the debt afterwards. At the tile buffer,
       every load and restore read is at most 4 KiB, every dropped job tells the port once,
       and after 32 drops of one slot with the read data held back, the slot's next job waits
       for the old reads and then loads its own data. A load whose beats are held for up to
       600 clocks is not done before they return, and after its discarding release the slot's
       next job, of another context, loads only its own data.
     - ``preempt_*``, ``save_regulated``, ``drain_regulated``, ``tb_chr_tile_buf``,
       ``tb_chr_mem_port``
   * - resets and errors in mid-traffic
     - hardware reset with quads in flight, texture misses outstanding and a write burst half
       sent, and during a preemption save, each followed by an access in the first clock after
       the release; a context reset of each context with its quads in flight and texture
       misses outstanding, and of a victim during its save; an error response to a texture
       fill while the context's quads wait for it; a window fault in mid-tile of the priority
       context during a preemption; faults of every context within a few clocks of each
       other; a context reset while its texture requests are in the filter; invalid
       descriptors of formats that lack channels. The other contexts' images match the model
       byte for byte, and the reset or faulted context reads clean and renders again.
     - ``closure_*``
   * - fill rate and hand-over
     - the benchmark of the architecture's budget table, both builds, and no clock without a
       quad at the scoreboard at a tile boundary when the next tile is in RASTER, over the
       upper half of the benchmark scene
     - ``fill_rate``, ``handover_no_bubble``
   * - HiZ fold
     - the HiZ bounds of a save record, cut after every block of the victim's tile was written
       by a triangle scissored to the block whose depth rises or falls with x, so that the
       quads of both lanes bring different depths to one block in each clock. The target is
       cleared to the middle depth and each tile has blocks whose maximum and blocks whose
       minimum is the farthest depth, on either lane. The bounds must equal the depth span the
       model gives each block, compared sorted. The small build has one lane, so there the
       test checks the bounds without that pairing.
     - ``mutants_hiz_fold``
   * - faults in the same clocks
     - half of the contexts fault on a window and the others on an SLVERR of their ring reads,
       with the doorbells back to back in context order and the read latency stepped by one
       clock a round over 24 rounds, for each way to share the two causes. Every context must
       report its own cause and address.
     - ``mutants_fault_pairs``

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

Planted faults
==============

``make mutants`` runs the table of planted faults, ``dv/mutants/mutants.tsv``. Each row names
a line, its old and new text and the test that must fail once the new text is applied to a
copy of the RTL. A row marked equivalent is proved instead, by a yosys script of its own
(``dv/mutants/<id>.ys``) that pairs the registers and wires of one name in the two copies and
proves each pair, over five clocks and then by induction for m03, and over one clock after the
identical logic of the two copies is merged for m16. The target prints how many rows were
killed, proved, waived and survived. It fails on a survivor without a waiver, a missing or
failed proof, a timeout, a build error, a line that is gone and a test that fails on the
unchanged RTL. A row's runs start in the same state as the same run of ``make test``, in two
or in four states, and the run with the fault ends at its first error. In CI the test's run on
the unchanged RTL is the one that ``make test`` made, when its options and sources are the
same (``tools/README.rst``). At most two rows may be waived, each with its reason. The directed tests
written for faults that the other tests let through are the ``mutants_*`` tests of
``dv/tests/test_mutants.sv``. ``mutants_hiz_tie`` checks the HiZ bounds of the save records
as the preemption tests do, with the victim's target cleared to the farthest depth and flat
rectangles, so that tied minima reach the HiZ fold. ``mutants_tex_blocked`` and
``mutants_tex_blocked_half`` require a context to keep 90% of the texture requests it was
served alone, at one request every clock and every other clock, beside a context whose
lookups allocate nothing because its miss share of one entry waits on a slow line read.

``dv/mutants/draw.py`` drew the first 30 rows. A row whose line left the RTL was replaced by
a new draw, so the numbers have gaps. m43, m44 and m45 put the faults of m22, m23 and m14 on
the lines that do those jobs in the RTL. m07 and m12 have no line to go on. m07 set the found
flag of a search for the highest credit, where the grant compares every pair of contexts at
once with no such flag. m12 set the top bit of a widened block row, where the block row is a
two-bit select of the coefficient multiples.

Gate level
==========

``make gate`` runs the testbench on the large build's netlist from ``make synth``, with the
ASAP7 cell models and the RAM macros' models of ``dv/models``, without timing. It is not part
of CI. The testbench is built with ``CHR_GATE_LEVEL``, which gives it a test list that reaches
the block through its ports only. Two tests run:

- ``gate_reset_known``: every flop starts unknown, and once the reset is released every
  valid, ready and interrupt output must be 0 or 1. This is checked on every clock of the run
  with the reset released, the render test included.
- ``render_texture_random``: random states with texturing and blending, checked against the
  reference model as in the RTL runs.

``make gate GATE_BUILD=small`` runs them on the small build's netlist, with the testbench built
for the small build (``dv/gate/tb_gate_small.f``). ``make gate GATE_UNITS="chr_setup chr_rop"``
runs the same tests with the named units' netlists from ``make synth-unit`` inside the RTL of the
rest of the large build, for use where no whole-block netlist exists.

Coverage
========

``make coverage`` measures line and branch coverage of ``rtl/`` in Verilator over the runs of
``dv/cov/runs.list`` and fails when either is below 90%, when a run fails or when a cover point
below is missed. The testbench is not instrumented. Every exclusion in
``dv/cov/exclusions.txt`` gives its reason, and is placed by the text of its first line and a
digest of its lines. An excluded span that only moved is still excluded and reported as moved,
and one whose text changed is reported as stale, is not applied and fails the target. The runs
are of the small build only. ``make coverage-unmeasured`` lists the lines, branches and cover
points that only the large build elaborates.

Cover points
============

Every ``CHR_COVER`` property of the RTL is a cover point. ``make coverage`` reads the table
below, fails when a point is never hit over its runs (``dv/cov/runs.list``), when a point of
the RTL is missing here or when the named test is not in ``dv/tests/tests.list``, and reports
the run that first hit each point (``build/cov/covers_by_run.txt``). The test named is the one meant to hit the point, and other
tests may hit it too. Points are named by the file's module and the property.

.. list-table::
   :header-rows: 1
   :widths: 38 40 22

   * - point
     - condition
     - test
   * - ``chr_cmd.bad_command_seen``
     - a ring entry that is not a valid command
     - ``mem_bad_command``
   * - ``chr_cmd.nop_seen``
     - a NOP ring entry
     - ``mem_bad_command``
   * - ``chr_ctx_sched.both_slots_busy``
     - both slots hold tiles
     - ``render_multi_context``
   * - ``chr_ctx_sched.next_pass_waits``
     - a context's next pass waits for its previous one
     - ``render_back_to_back``
   * - ``chr_ctx_sched.two_in_raster``
     - tiles of both slots in RASTER at a hand-over
     - ``handover_no_bubble``
   * - ``chr_ctx_sched.slot_dropped``
     - a PREPARE tile dropped for a priority tile
     - ``preempt_drop_prepare``
   * - ``chr_ctx_sched.next_tile_dropped``
     - a waiting next tile taken back for a priority tile
     - ``preempt_random``
   * - ``chr_ctx_sched.next_tile_granted``
     - a slot's next tile granted while it works
     - ``render_random_1``
   * - ``chr_ctx_sched.slot_stopped``
     - a tile in RASTER stopped for a priority tile
     - ``preempt_tex_miss``
   * - ``chr_ctx_sched.unfed_slot_stopped``
     - a tile stopped after its PRIM_END was sent
     - ``preempt_restart``
   * - ``chr_ctx_sched.stop_drops_next_tile``
     - a stop that takes back the victim slot's next tile
     - ``preempt_random``
   * - ``chr_ctx_sched.tile_restarted``
     - a stopped tile of a context without a save area sent for a restart
     - ``preempt_restart``
   * - ``chr_ctx_sched.priority_next_tile_moved``
     - a priority tile moved to the slot that frees first
     - ``preempt_random``
   * - ``chr_ctx_sched.tile_saved``
     - a stopped tile saved
     - ``preempt_tex_miss``
   * - ``chr_ctx_sched.tile_restored``
     - a saved tile restored
     - ``preempt_tex_miss``
   * - ``chr_hiz.rejected``
     - a block rejected by HiZ
     - ``fault_mid_tile``
   * - ``chr_hiz.skipped_for_pending``
     - a HiZ answer held back by pending writers
     - ``review_hiz_shader_depth``
   * - ``chr_mem_port_rd.internal_answer``
     - a faulted read answered inside the block
     - ``mem_ring_window_fault``
   * - ``chr_mem_port_rd.contention``
     - an internal answer and an AXI beat ready in one clock
     - ``cover_read_contention``
   * - ``chr_mem_port_rd.load_flight_full``
     - a tile buffer load held by the limit on its bursts in flight
     - ``cover_read_contention``
   * - ``chr_mem_port_wr.write_dropped``
     - a faulted write's data consumed and dropped
     - ``mem_store_window_fault``
   * - ``chr_order_list.cover_retire_chain``
     - retirement passing down a chain of entries at one position
     - ``fault_mid_tile``
   * - ``chr_order_list.cover_retire_tail_append``
     - an entry appended at the tail of a position as another retires
     - ``fault_mid_tile``
   * - ``chr_order_lane.cover_late_by_position``
     - a quad made late by a pending late quad at its position
     - ``render_late_early_mix``
   * - ``chr_rop.blend_wait``
     - a blend waiting for its destination
     - ``render_blend``
   * - ``chr_rop.wide_second_wait``
     - the second half of an RGBA16F quad waiting
     - ``format_fp16_late``
   * - ``chr_rop.forward_into_read``
     - a bank write forwarded into a read
     - ``render_blend``
   * - ``chr_rop.forward_nine_ahead``
     - a bank write forwarded nine stages ahead
     - ``fault_mid_tile``
   * - ``chr_rop.forward_into_merge``
     - a bank write forwarded into a merge
     - ``preempt_random``
   * - ``chr_setup.culled_triangle``
     - a culled triangle
     - ``render_cull``
   * - ``chr_setup.stalled``
     - setup stalled by the rasterizer
     - ``render_random_1``
   * - ``chr_tile_buf_load_data.lone_last_row``
     - a load whose last row stands alone
     - ``render_load_store``
   * - ``chr_tile_buf_load_data.queue_backpressure``
     - load beats held back by a full queue
     - ``render_load_store``
   * - ``chr_tile_buf_load_data.stale_beat``
     - a load beat of a dropped tile discarded
     - ``preempt_drop_prepare``
   * - ``chr_tile_buf_load_slot.orphan_read``
     - a load read left by a dropped tile
     - ``tb_chr_tile_buf``
   * - ``chr_tile_buf_load_slot.reuse_wait_seen``
     - a slot's next load waiting for the reads of its dropped jobs
     - ``tb_chr_tile_buf``
   * - ``chr_tile_buf_load_slot.bound_held``
     - a slot's HiZ bound held for the HiZ port
     - ``tb_chr_tile_buf``
   * - ``chr_tile_buf_load.both_slots_loading``
     - both slots preparing tiles at once
     - ``render_load_store``
   * - ``chr_tile_buf_load.drop_pulse_waits``
     - a read drop waiting behind a read already offered to the port
     - ``tb_chr_tile_buf``
   * - ``chr_tile_buf_load.both_done``
     - both slots finishing their preparation in one clock
     - ``tb_chr_tile_buf``
   * - ``chr_tile_buf_load.both_bounds``
     - HiZ bounds of both slots in one clock
     - ``tb_chr_tile_buf``
   * - ``chr_tile_buf_load.both_clears``
     - HiZ clears of both slots in one clock
     - ``tb_chr_tile_buf``
   * - ``chr_tile_buf_store.depth_burst_crosses_page``
     - a depth store request across a 4 KiB page
     - ``render_load_store``
   * - ``chr_tile_buf_store.half_pair``
     - both halves of an RGBA16F tile stored
     - ``format_clear_load``
   * - ``chr_tile_buf_store.arrivals_together``
     - store data of both banks arriving in one clock
     - ``format_blend_fp16``
   * - ``chr_tile_buf_store.save_record_sent``
     - a save record written
     - ``preempt_tex_miss``
   * - ``chr_tile_fetch_record.state_miss``
     - a state record missing in the state cache
     - ``render_state_changes``
   * - ``chr_tile_fetch_record.state_hit``
     - a state record found in the state cache
     - ``render_state_changes``
   * - ``chr_tile_fetch_record.record_fault``
     - a tile table entry or stream record that faults
     - ``render_bad_record``
   * - ``chr_tile_fetch_record.job_killed``
     - a tile job ended by its context's fault
     - ``fault_mid_tile``
   * - ``chr_tile_fetch.job_dropped``
     - a PREPARE tile job dropped
     - ``preempt_drop_prepare``
   * - ``chr_tile_fetch_record.job_cut``
     - a RASTER tile job cut
     - ``preempt_tex_miss``
   * - ``chr_tile_fetch_record.stop_trimmed``
     - queued records of a stopped job dropped
     - ``preempt_random``
   * - ``chr_tile_fetch_record.restore_sent``
     - the resume of a restored tile sent
     - ``preempt_tex_miss``
   * - ``chr_tile_fetch_state.hint_allocated``
     - a state cache line taken for a hint
     - ``render_state_changes``
   * - ``chr_tile_fetch_state.miss_allocated``
     - a state cache line taken for a miss
     - ``render_state_changes``
   * - ``chr_tile_fetch_table.prefetched``
     - a tile table entry read ahead
     - ``handover_no_bubble``
   * - ``chr_tile_fetch_table.entry_on_chip``
     - a tile table entry found on chip
     - ``render_random_1``
   * - ``chr_zs.forward_one_ahead``
     - a depth read with a write to its word one stage ahead
     - ``preempt_random``
   * - ``chr_zs.forward_two_ahead``
     - a depth read with a write to its word two stages ahead
     - ``fault_mid_tile``
   * - ``chr_zs.forward_four_ahead``
     - a depth read with a write to its word four stages ahead
     - ``fault_mid_tile``
   * - ``chr_zs.early_blocked_by_late``
     - an early quad held behind a late quad
     - ``render_late_early_mix``

The following conditions have no cover point of their own. The review tests check that their
own stimulus reached their case and fail otherwise. For the others, the test named is the one
meant to reach the condition, and nothing counts whether it does.

- A sample exactly on an edge, for a top-left and for another edge (``render_sample_edges``).
- A quad retired as a no-op after failing every sample in the early test
  (``render_depth_funcs``).
- A late quad whose pending write holds a younger quad at its position late
  (``review_last_late``).
- A tile store of a render area that ends inside the tile (``render_odd_sizes``).
- A texture footprint that wraps around a repeat texture (``texture_wrap_260``).
- A context fault while another context renders (``fault_mid_tile``).
