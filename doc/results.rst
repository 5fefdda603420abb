=======
Results
=======

Each figure names the make target that measured it. Targets are those of the requirements and
are not changed by these results. Misses stand in ``doc/known_issues.rst``.

Performance
===========

.. list-table::
   :header-rows: 1

   * - figure
     - large build
     - small build
     - target
     - measured by
   * - fill, pixels per clock (four times quads retired)
     - 6.90
     - 3.82
     - 7.2 and 3.6
     - ``make test`` (``fill_rate``)
   * - fill, covered pixels per clock
     - 5.40
     - 2.99
     - reported only
     - ``make test`` (``fill_rate``)
   * - tiles per context in every 64-grant window, weights 4:2:1:1 (3:1 small)
     - 31 to 33, 15 to 17, 7 to 9, 7 to 9; 21 of 139 windows off by more than 5%
     - 47 to 49, 15 to 17; 7 of 141 windows off by more than 5%
     - weight share within 5%
     - ``make test`` (``sched_fairness``)
   * - isolation, context 0's mean pass time alone over its mean pass time beside context 1
     - 0.515 (125,750 and 244,172 clocks)
     - 0.574 (229,326 and 399,434 clocks)
     - 0.90
     - ``make test`` (``isolation``)
   * - clocks without a quad at the scoreboard at a tile boundary, over 62 hand-overs
     - 0
     - 0
     - 0
     - ``make test`` (``handover_no_bubble``)
   * - preemption latency, doorbell to the priority tile's RASTER, worst and mean of 18
       doorbells, fill scene at 500 clocks of shader latency
     - 2,241 and 1,488 clocks
     - 3,859 and 2,191 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_latency``)

Regulators
==========

Bytes per clock that a context received at its regulator rate over a long window with
requests always waiting, both builds (``make test``, ``regulator_rates``). The first row
includes the initial 1,024-byte bucket.

.. list-table::
   :header-rows: 1

   * - REG_RATE, bytes per clock
     - measured
   * - 0.0625
     - 0.0770
   * - 0.25
     - 0.2481
   * - 0.75
     - 0.7523
   * - 1.5
     - 1.5053

With the descriptors of context 0 cold at a 400-clock read latency, the worst texture return
of context 1 was 200 clocks against 128 alone on the large build and 120 against 118 on the
small build (``make test``, ``isolation_tex_desc``).

Verification
============

.. list-table::
   :header-rows: 1

   * - check
     - result
     - measured by
   * - lint, both builds
     - no warning from Verilator ``-Wall`` or slang
     - ``make lint``
   * - synthesis lint, both builds
     - no latch, loop, undriven or multiply driven net
     - ``make elab``
   * - ordering model
     - no violation, 120,262 states
     - ``make model``
   * - proofs
     - texture miss tracker proved (induction depth 8); retirement order per position bounded
       at 16 steps on 8 entries
     - ``make formal``
   * - mutants
     - The 24 rows with ``ci`` set were run on the present RTL and all were killed
       (``make mutants-ci``). Of the 29 rows, 1 is proved equivalent by eqy and m16, m29, m33
       and m39 survived their last run, which for the first three was before the new formats
       and regulators went in.
     - ``make mutants-ci``, ``make mutants``, ``make mutants-equiv``
   * - line and branch coverage
     - lines 96.0%, branches 77.5% (target 90%), over the test list before the review,
       texture, mutant and preemption tests were added
     - ``make coverage``

Synthesis
=========

The large build at the ASAP7 slow corner (RVT, SS) with RAM macros, against a 2.6 ns clock
(``make synth``). The run of the present RTL misses by 362 ps (591 ps in the run before this
round's re-pipelining). Worst slack per unit, as read from the endpoint report of that run:

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - path
   * - chr_rop
     - -362
     - FP16 product into the equation sum (``u_fp16``)
   * - texture unit
     - -311
     - unorm bilinear weights (``u_filter.u_unorm``)
   * - chr_zs
     - -207
     - late result pointer into the late queue count
   * - chr_raster
     - -151
     - coverage stage (``u_cover``), -282 before
   * - chr_mem_port
     - -128
     - write beat charge into the read response credit, -134 before
   * - chr_ctx_sched
     - -123
     - priority time bucket, -98 before
   * - chr_tile_fetch
     - -78
     - table job pointer into the stale flags, -116 before
   * - chr_setup
     - -13
     - plane constant multiply
   * - chr_order, chr_tile_buf, chr_dispatch
     - met
     - chr_order +214 (-591 before), chr_tile_buf +80

Units not named in the report's 20,000 worst endpoints met the clock. Cell area of the run is
518,751 um2, RAM macros included (473,911 um2 before, the growth mostly the second store
engine of the tile buffer, the memory port's per-context queues, the texture units'
per-context queues and the scheduler's waiting tiles).
