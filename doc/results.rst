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
     - 0.935 (125,199 and 133,882 clocks)
     - 0.886 (229,033 and 258,552 clocks)
     - 0.90
     - ``make test`` (``isolation``)
   * - clocks without a quad at the scoreboard at a tile boundary, over 62 hand-overs
     - 0
     - 0
     - 0
     - ``make test`` (``handover_no_bubble``)
   * - preemption latency, doorbell to the priority tile's RASTER, worst and mean of 18
       doorbells, upper half of the fill scene rendered twice as the victim, at 500 clocks of
       shader latency
     - 2,167 and 1,213 clocks
     - 3,444 and 2,268 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_latency``)
   * - preemption of a victim at 4 bytes per clock, stop to the save's last data beat
     - 1,812 clocks
     - 3,485 clocks
     - the preemption cost C of Preemption, 4,000 and 6,064 clocks
     - ``make test`` (``save_regulated``)
   * - victim pass beside one-tile priority passes rung every 1,000 clocks, alone and beside
     - 3,019 and 18,294 clocks
     - 5,433 and 368,802 clocks
     - the bound of Preemption, 515,019 and 781,625 clocks
     - ``make test`` (``preempt_frequent``)

The isolation loss, split into its causes by ``+iso_split`` of ``isolation`` (context 0's pass,
alone against the mean of two passes beside context 1). It was measured on each branch before
the merge, where the large build stood at 0.857, and not again on the merged RTL:

.. list-table::
   :header-rows: 1

   * - build
     - alone
     - beside
     - extra
     - extra before context 0's first tile enters RASTER
   * - large
     - 125,568
     - 146,518
     - 20,950
     - 20,578 (12,106 with context 1 in both slots, 8,735 with context 0's first tile in the
       slot that frees last)
   * - small
     - 228,740
     - 258,760
     - 30,020
     - 27,444 (9,654 and 17,790)

Context 0's waits per request at every memory-port client are within one clock alone and
beside. Its texture path adds about 930 clocks a pass on the large build and 3,200 on the
small.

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
of context 1 was 131 clocks against 131 alone on the large build and 123 against 121 on the
small build (``make test``, ``isolation_tex_desc``). A tile store of context 1 took 3,661
clocks alone, 6,297 beside a slot of context 0 held in DRAIN and 6,280 beside context 0's
store held by its regulator on the large build (6,090, 9,507 and 9,513 on the small build;
``make test``, ``isolation_mem_port``).

The texture isolation tests measure context 1's texture latency, mean and worst, without and
beside a context that floods unit 0 (``make test``). Each failed on the RTL before the request
port's per-context ready, the per-context descriptor fills and the cache's minor age count:

.. list-table::
   :header-rows: 1

   * - test
     - large build, without and beside
     - small build, without and beside
     - before the change (large)
   * - ``isolation_tex_port`` (16 waiting requests of another context)
     - 56.0/56 and 56.0/56
     - 56.0/56 and 56.0/56
     - 55.0/55 and 2,696.7/2,787
   * - ``isolation_tex_fills`` (slow descriptor fills of another context)
     - 176.7/179 and 176.7/179
     - 183.3/188 and 183.5/188
     - 174.7/177 and 14,896.6/17,615
   * - ``isolation_tex_age`` (another context's line reads stalled past the age window)
     - 285.9/552 and 284.9/551
     - 272.1/552 and 272.1/552 (the pause is not reached)
     - 284.9/551 and 360.8/551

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
       at 14 steps on a scoreboard of 4 entries, with covers of a reused tag at step 11 and a
       retirement after it at step 12; every proved property also runs as a concurrent
       assertion in the simulations, and each fired on a copy of the RTL with its fault planted
     - ``make formal`` (about 3 minutes in ``.ci/run`` on 8 cores: 29 s and 107 s for the
       ordering proof's two tasks, 21 s and 4 s for the miss tracker's)
   * - mutants
     - 30 rows. In ``.ci/run`` (``make mutants-ci``, 29 rows) 25 were killed, m03 is proved
       equivalent by eqy, and m16 and m33 survived and are waived with their reasons. m30 ran
       to the wall-clock limit because its run went on after its first failed assertion; with
       runs now ended at their 100th error it is killed in under two minutes (``tools/mutants.sh
       --only m30``). m42 survives its HiZ tests and is left
       out of the CI subset (``doc/known_issues.rst``).
     - ``make mutants-ci``, ``make mutants``, ``make mutants-equiv``
   * - CI time, 8 cores
     - ``.ci/run`` on a clean clone: lint, elab, formal and the CI subset of the mutants
       1,259 s, of which 600 s was m30's wall-clock limit before runs ended at their 100th
       error; ``make test`` 2,145 s with 8 jobs (294 runs, a synthesis run beside it)
     - ``.ci/run``, ``make test``
   * - line and branch coverage
     - not measured on the present test list; the last figure, lines 96.0% and branches 77.5%
       (target 90%), is from the list before the review, texture, mutant and preemption tests
     - ``make coverage``

Synthesis
=========

The large build at the ASAP7 slow corner (RVT, SS) with RAM macros, against a 2.6 ns clock
(``make synth``). The last whole-block run was made before the texture unit, the ROP, chr_zs,
the rasterizer, the scheduler, tile fetch and the tile buffer's loads were re-pipelined or
split, so its figures are of the earlier RTL. It missed by 300 ps. Worst slack per unit, as
read from the endpoint report of that run:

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
``syn/chr_unit.sdc``) was used while re-pipelining each unit. The whole block has not been
synthesized again since these changes. Worst slack at 2.6 ns:

.. list-table::
   :header-rows: 1

   * - unit
     - before (ps)
     - after (ps)
     - note
   * - chr_tex_unit
     - -243
     - 0 (met)
     - registered column weights, products by bytes, FP16 sums in three parts, probe multiple
       scaled ahead of the multiply; worst endpoint +7.9 ps in the cache tag, filter +120,
       address +122, LOD +183; area 107,755 um2 (106,140 before)
   * - chr_rop
     - -5.8
     - +1.2
     - a tenth stage; FP16 equation sum is the worst path; area 38,239 um2 (36,824 before)
   * - chr_zs
     - +34
     - +58
     - retired quads pass to the ROP through a two-entry queue; paths from the ROP's ready
       have at least +2,008 ps; the unit's port budget hides the block's -95 ps path
   * - chr_raster
     - +101.9
     - +124.2
     - lane entries registered ahead of the lane queues; together with chr_hiz the HiZ path
       has +205 ps and the lane queue +746 ps
   * - chr_order
     - +148.5
     - +148.5
     - the -591 ps coverage read of an earlier run is gone; the split changed nothing
   * - chr_ctx_sched
     - +39
     - +26
     - 8,558 registers, 35,735 cells and 5,315 um2 (9,078, 38,554 and 6,060 um2 before)

The synthesis tool spends spare time on area, so every path lands near zero, and the same
logic was seen to move by up to about 200 ps between runs.
