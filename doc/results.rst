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
     - 7.44
     - 3.82
     - 7.2 and 3.6
     - ``make test`` (``fill_rate``)
   * - fill, covered pixels per clock
     - 5.82
     - 2.99
     - reported only
     - ``make test`` (``fill_rate``)
   * - tiles per context in every 64-grant window, weights 4:2:1:1 (3:1 small)
     - 32, 16, 8 and 8 in each of 133 windows
     - 48 and 16 in each of 133 windows
     - weight share within 5%
     - ``make test`` (``sched_fairness``)
   * - isolation, context 0's mean pass time alone over its mean pass time beside context 1
     - 0.857 (125,562 and 146,512 clocks)
     - 0.884 (228,734 and 258,754 clocks)
     - 0.90
     - ``make test`` (``isolation``)
   * - clocks without a quad at the scoreboard at a tile boundary, over 62 hand-overs
     - 0
     - 0
     - 0
     - ``make test`` (``handover_no_bubble``)
   * - preemption latency, doorbell to the priority tile's RASTER, worst and mean of 18
       doorbells, fill scene at 500 clocks of shader latency
     - 2,273 and 1,527 clocks
     - 3,338 and 2,283 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_latency``)
   * - preemption of a victim at 4 bytes per clock, stop to the save's last data beat
     - 1,595 clocks
     - 4,111 clocks
     - 4,000 clocks (Preemption)
     - ``make test`` (``save_regulated``)
   * - victim pass beside one-tile priority passes rung every 1,000 clocks, alone and beside
     - 7,608 and 11,669 clocks
     - 14,059 and 886,807 clocks
     - the bound of Preemption, 2,055,608 and 2,062,059 clocks
     - ``make test`` (``preempt_frequent``)

Regulators
==========

Bytes per clock that a context received at its regulator rate over a long window with
requests always waiting (``make test``, ``regulator_rates``). The first row includes the initial
1,024-byte bucket.

.. list-table::
   :header-rows: 1

   * - REG_RATE, bytes per clock
     - large build
     - small build
   * - 0.0625
     - 0.0760
     - 0.0760
   * - 0.25
     - 0.2521
     - 0.2521
   * - 0.75
     - 0.7443
     - 0.7523
   * - 1.5
     - 1.4973
     - 1.4973

With the descriptors of context 0 cold at a 400-clock read latency, the worst texture return
of context 1 was 179 clocks against 131 alone on the large build and 123 against 121 on the
small build (``make test``, ``isolation_tex_desc``). A tile store of context 1 took 3,650
clocks alone, 6,277 beside a slot of context 0 held in DRAIN and 6,260 beside context 0's
store held by its regulator on the large build (6,086, 9,487 and 9,494 on the small build;
``make test``, ``isolation_mem_port``).

A victim regulated to 4 bytes per clock and stopped with 64 texture requests open had 693
reads at the memory port during its drain and save on the large build, the longest waiting
142 clocks, and 691 on the small build, the longest waiting 7 clocks. Its first request after
the save waited 15,632 clocks for 61,772 bytes of debt (12,566 clocks for 49,736 bytes on the
small build; ``make test``, ``drain_regulated``).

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
     - The 24 rows with ``ci`` set were run on the merged RTL before its last scheduler
       change and all were killed (``make mutants-ci``). Of the 29 rows, 1 is proved equivalent by eqy and m16, m29, m33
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
(``make synth``). The run was made on the RTL before its last scheduler change, which ends the
exempt window at the save's last write beat and adds two flops. It misses by 300 ps (362 ps
in the run before this round's re-pipelining). Worst slack per unit, as read from the endpoint
report of that run:

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - path
   * - texture unit
     - -300
     - filter operand register into the unorm column products (``u_filter.u_unorm``), -311
       before in the bilinear weights
   * - chr_zs
     - -95
     - late result pointer into the late queue pointer, -207 before
   * - chr_rop
     - -93
     - FP16 destination inverse (``u_fp16``), -362 before in the equation sum
   * - chr_raster
     - -47
     - coverage result into the lane queue, -151 before in the coverage stage
   * - chr_mem_port, chr_ctx_sched, chr_tile_fetch, chr_setup, chr_order, chr_tile_buf,
       chr_dispatch, chr_cmd
     - met
     - -128, -123, -78 and -13 before for the first four

Units not named in the report's 20,000 worst endpoints met the clock. Cell area of the run is
538,455 um2, RAM macros included (518,751 um2 before, the growth mostly the deeper stream
buffer of tile fetch, the wider coverage stage of the rasterizer and the texture filter's
added stages).

Unit synthesis (``make synth-unit UNIT=<module>``, 300 ps at the unit's ports,
``syn/chr_unit.sdc``) is used while re-pipelining one unit. Its figures are not recorded here
because the runs were made with an equivalent script before the target existed.
