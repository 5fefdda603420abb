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
     - 6.75
     - 3.68
     - 7.2 and 3.6
     - ``make test`` (``fill_rate``)
   * - fill, covered pixels per clock
     - 5.28
     - 2.87
     - reported only
     - ``make test`` (``fill_rate``)
   * - tiles per context in every 64-grant window, weights 4:2:1:1 (3:1 small)
     - 32, 16, 8, 8 in all 139 windows
     - 48, 16 in all 143 windows
     - weight share within 5%
     - ``make test`` (``sched_fairness``)
   * - isolation, context 0's mean pass time alone over its mean pass time beside context 1
     - 0.615 (127,509 and 207,278 clocks)
     - 0.634 (234,710 and 370,098 clocks)
     - 0.90
     - ``make test`` (``isolation``)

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
     - 0.0760
   * - 0.25
     - 0.2501
   * - 0.75
     - 0.7483
   * - 1.5
     - 1.4893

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
     - 24 of 30 killed, 1 proved equivalent by eqy, 5 survive (each with the stimulus it
       needs in the table's note column). The 25 rows with ``ci`` set were run on the present
       RTL. The survivors m07, m16, m29 and m33 were last run before the new formats and
       regulators went in.
     - ``make mutants``, ``make mutants-equiv``
   * - line and branch coverage
     - lines 96.0%, branches 77.5% (target 90%), over the test list before the review,
       texture and mutant tests were added
     - ``make coverage``

Synthesis
=========

The large build at the ASAP7 slow corner (RVT, SS) with RAM macros, against a 2.6 ns clock
(``make synth``). The run of the present RTL misses by 591 ps. Worst slack per unit, as read
from the endpoint report of that run:

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - path
   * - chr_order
     - -591
     - issue register into the coverage RAM read of lane 0
   * - texture unit
     - -322
     - probe offset multiply (``u_addr.u_texel``), and -258 in the FP16 filter accumulator
   * - chr_rop
     - -292
     - FP16 product into the equation sum (``u_fp16``)
   * - chr_raster
     - -282
     - remaining-block count into the coverage stage
   * - chr_mem_port
     - -134
     - read queue head into the response credit
   * - chr_tile_fetch
     - -116
     - table job pointer into the stream chunk count
   * - chr_zs
     - -113
     - late result pointer into the late queue count
   * - chr_ctx_sched
     - -98
     - priority time bucket
   * - chr_tile_buf
     - -64
     - HiZ bound fold of the load
   * - chr_setup, chr_dispatch
     - met
     -

Units not named in the report's 20,000 worst endpoints met the clock. Cell area of the run is
473,911 um2, RAM macros included, against 314,798 um2 before the new formats, the FP16 paths,
the sRGB tables and the memory port's per-context buffers.
