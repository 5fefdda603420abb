=======
Results
=======

Each figure names the make target that measured it and the commit whose RTL it was measured
on. The RTL is the same from commit f743100 on, and "present" marks a figure measured there. A
figure of an older commit was not measured again on later RTL. Targets are those of the
requirements and are not changed by these results. Misses stand in ``doc/known_issues.rst``.

Performance
===========

.. list-table::
   :header-rows: 1

   * - figure
     - large build
     - small build
     - target
     - measured by
     - RTL
   * - fill, pixels per clock (four times quads retired). A 256x256 RGBA8 target, color
       stored and depth not, is covered three times, back to front, by 64-pixel triangles with
       depth LESS, textured bilinear from a 64x64 RGBA8 texture at one texel per pixel that the
       cache holds after the first tiles. Shader latency is 100 clocks and memory latency 256.
       The span runs from the first color write burst of the first tile to that of the
       second-to-last, which mark the ends of their rendering.
     - 7.44
     - 3.82
     - 7.2 and 3.6
     - ``make test`` (``fill_rate``)
     - 3d0571c (large), 3e6dc0d (small)
   * - fill, covered pixels per clock, same scene and span
     - 5.82
     - 2.99
     - reported only
     - ``make test`` (``fill_rate``)
     - 3d0571c (large), 3e6dc0d (small)
   * - tiles per context in every 64-grant window, weights 4:2:1:1 (3:1 small)
     - 32, 16, 8 and 8 in each of 53 windows
     - 48 and 16 in each of 60 windows
     - weight share within 5%
     - ``make test`` (``sched_fairness``)
     - c844f62
   * - isolation, context 0's mean pass time alone over its mean pass time beside context 1
     - 0.965 (125,310 and 129,870 clocks)
     - 0.912 (232,246 and 254,610 clocks)
     - 0.90
     - ``make test`` (``isolation``)
     - eda9ed8
   * - clocks without a quad at the scoreboard at a tile boundary, over 30 hand-overs of the
       upper half of the fill scene
     - 0
     - 0
     - 0
     - ``make test`` (``handover_no_bubble``)
     - 3e6dc0d
   * - preemption latency, from the doorbell's answer to the first priority quad on quad
       dispatch, worst and mean of 18 doorbells, upper half of the fill scene rendered twice
       as the victim, at 500 clocks of shader latency
     - 2,305 and 1,644 clocks
     - 3,312 and 1,698 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_latency``)
     - eda9ed8
   * - preemption latency, worst and mean of 12 doorbells rung after the victim's PRIM_END,
       victim without a save area, each priority pass ending with a triangle that no test
       removes
     - 1,540 and 1,297 clocks
     - 1,584 and 1,310 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_restart``)
     - eda9ed8
   * - preemption latency of two doorbells, victim of one tile of 14 layers without a save
       area, the second doorbell 1,000 clocks after the first priority pass's first quad
     - 878 and 878 clocks
     - 886 and 1,605 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_wait_restarted``)
     - eda9ed8
   * - preemption latency of two doorbells, victim of 2x2 tiles (2x1 on the small build) of 9
       layers with a save area, the first doorbell 600 clocks after its first quad and the
       second at its first restore read
     - 2,229 and 1,468 clocks
     - 3,632 and 2,677 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_wait_restore``)
     - eda9ed8
   * - preemption latency, worst of 16 doorbells rung at victim tiles loading, rasterizing,
       draining, storing, restoring, restarted, and 300 clocks after another doorbell
     - 4,495 clocks
     - 6,523 clocks (one of 16 over the target, ``doc/known_issues.rst``)
     - 6,000 clocks
     - ``make test`` (``preempt_wait_sweep``)
     - eda9ed8
   * - preemption latency of the second doorbell in two rounds, rung 100 and 3,000 clocks
       after a restarted tile's first quad, victim of 2x2 tiles (2x1 on the small build) of 16
       layers without a save area
     - 1,021 and 1,278 clocks
     - 1,228 and 972 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_protected_slots``)
     - eda9ed8
   * - preemption latency, worst of five doorbells each 100 to 2,500 clocks after the previous
       priority pass ended, beside a victim of 2x2 tiles (2x1 on the small build) of 10 layers
       without a save area and then with one
     - 1,397 and 2,827 clocks
     - 994 and 3,307 clocks
     - 6,000 clocks
     - ``make test`` (``preempt_protected_train``)
     - eda9ed8
   * - preemption latency of two doorbells, the second while two victims with save areas
       each hold a restore in PREPARE, one in each slot
     - 3,245 and 3,633 clocks
     - not run (two contexts)
     - 6,000 clocks
     - ``make test`` (``preempt_two_restores``)
     - 813e9d0
   * - preemption latency beside a victim tile of 16 full-tile layers in RASTER after its
       PRIM_END with a next tile, without a save area, with one, and with a protected next
       tile
     - 23,063, 22,293 and 22,214 clocks (missed)
     - 21,896, 21,953 and 21,985 clocks (missed)
     - 6,000 clocks
     - ``make test`` (``preempt_next_open``, ``_saved``, ``_protected``)
     - f6aeb44
   * - preemption latency of context 0's two passes beside context 1 in the isolation scene,
       worst and mean
     - 7,781 and 4,339 clocks
     - 21,712 and 21,437 clocks
     - 6,000 clocks
     - ``make test`` (``isolation``)
     - eda9ed8
   * - preemption of a victim at 4 bytes per clock, stop to the save's last data beat
     - 1,677 clocks
     - 2,968 clocks
     - the preemption cost C of Preemption, 4,000 and 6,064 clocks
     - ``make test`` (``save_regulated``)
     - 8f04ae7
   * - a restore's reads at 256 clocks of read latency, from its first read's address to its
       record's last beat, with the victim's own stream reads that returned meanwhile
     - 1,602 clocks, 320 beats of stream reads
     - 3,332 clocks, 1,024 beats of stream reads
     - the save or restore figure of Preemption plus 400 clocks of latency, 1,432 and 2,464
       clocks (missed), and that bound plus the stream's beats (met)
     - ``make test`` (``shared_restore_time``, ``shared_restore_bus``)
     - a6804d9
   * - victim pass beside one-tile priority passes rung every 1,000 clocks, alone and beside,
       two victim tiles on the large build and one on the small
     - 3,019 and 43,106 clocks
     - 3,498 and 362,589 clocks
     - the bound of Preemption, 515,019 and 391,594 clocks
     - ``make test`` (``preempt_frequent``)
     - eda9ed8
   * - victim tiles stopped in RASTER before and after their PRIM_END in that run
     - 9 and 3
     - 14 and 3
     - at least one before
     - ``make test`` (``preempt_frequent``)
     - eda9ed8

The isolation loss, split into its causes by ``+iso_split`` of ``isolation`` (context 0's pass
alone against the mean of two passes beside context 1), in clocks. It was measured on the RTL
of commit e5b6b10, before the texture unit's and the memory port's isolation changes were
merged, and was not measured again:

.. list-table::
   :header-rows: 1

   * - build
     - alone
     - beside
     - extra per pass
     - of it, a prepared context 0 tile waiting with nothing fed
     - of it, context 0 needing a slot while context 1 holds both
   * - large
     - 125,205
     - 129,744
     - 4,545
     - 0
     - 3,985
   * - small
     - 229,039
     - 253,919
     - 24,886
     - 0
     - 14,052

In the same run context 0's waits per request at every memory-port client were within one
clock alone and beside, and the descriptors' within 25. Its texture path added about 360
clocks a pass on the large build and 3,000 on the small. Context 0's fed time on the small
build was 8,818 clocks a pass longer beside context 1 than on the RTL before the scheduler's
stop after PRIM_END, which was not traced.

Regulators
==========

Bytes per clock that a context received at its regulator rate with requests always waiting,
over windows of 32,000, 16,000, 8,000 and 4,000 clocks (``make test``, ``regulator_rates``, on
the RTL of commit 2d5dd12).
The first row includes the initial 1,024-byte bucket.

.. list-table::
   :header-rows: 1

   * - REG_RATE, bytes per clock
     - large build
     - small build
   * - 0.0625
     - 0.0920
     - 0.0920
   * - 0.25
     - 0.2481
     - 0.2481
   * - 0.75
     - 0.7527
     - 0.7527
   * - 1.5
     - 1.5066
     - 1.5066

With the descriptors of context 0 cold at a 400-clock read latency, the worst texture return
of context 1 in a 64x64 pass of four layers was 135 clocks against 135 alone on the large build
and 127 against 125 on the small build (``make test``, ``isolation_tex_desc``, commit
ecc6695). A 64x64 pass of context 1 took 2,793
clocks alone, 4,369 beside a slot of context 0 held in DRAIN and 4,355 beside context 0's
store held by its regulator on the large build (4,473, 6,527 and 6,526 on the small build;
``make test``, ``isolation_mem_port``, commit 13aaa0f).

The texture isolation tests measure context 1's texture latency, mean and worst, without and
beside a context that floods unit 0 (``make test``). The figures of ``isolation_tex_port``,
``isolation_tex_fills`` and ``isolation_tex_age`` are of the RTL of commit e2d7221, and those
of ``isolation_tex_lines`` and ``isolation_tex_aniso`` of commit ca0b35e:

.. list-table::
   :header-rows: 1

   * - test
     - large build, without and beside
     - small build, without and beside
   * - ``isolation_tex_port`` (16 waiting requests of another context, whose reads take 1,500
       clocks)
     - 56.0/56 and 56.0/56
     - 56.0/56 and 56.0/56
   * - ``isolation_tex_fills`` (slow descriptor fills of another context, 1,500 clocks each)
     - 176.7/179 and 176.7/179
     - 183.3/188 and 183.3/188
   * - ``isolation_tex_age`` (another context's line reads stalled for 8,000 clocks, past the
       age window and the measured requests)
     - 301.3/552 and 299.9/553
     - 272.1/552 and 272.1/552 (the pause is not reached)
   * - ``isolation_tex_lines`` (32 misses of a context regulated to 1 byte per clock)
     - 110.0/110 and 110.0/111
     - 112.0/112 and 112.1/115
   * - ``isolation_tex_aniso`` (16x anisotropic trilinear misses of another context)
     - 56.0/56 and 56.1/60
     - 56.0/56 and 56.1/60

Beside a context whose lookups allocate nothing, because its miss share of one entry waits on
a line read of 4,000 clocks, a context that offers a trilinear request on warm lines of its own
ways every clock kept all 4,000 requests it was served alone in 4,000 clocks, and at one
request every other clock all 2,000, on both builds (``make test``, ``mutants_tex_blocked``
and ``mutants_tex_blocked_half``, commit 9b6e47c).

The shared client tests (``make test``, ``shared_*``) flood one client of the texture units or
the memory port from a regulated context and time context 0 there, alone and beside it (mean
and worst clocks, or the throughput ratio). The figures of ``shared_slot_stream`` and
``shared_prepare_loads`` are of the RTL of commit cc61fb0, and the others of commit ca0b35e:

.. list-table::
   :header-rows: 1

   * - test
     - large build
     - small build
     - result
   * - ``shared_tex_lines``
     - 110.0/110 and 324.6/520
     - 112.0/112 and 330.6/526
     - known failure
   * - ``shared_tex_desc``
     - 174.2/179 and 175.3/180
     - 180.7/188 and 181.6/190
     - pass
   * - ``shared_tex_steps``
     - 56.2/60 beside
     - 56.1/61 beside
     - pass
   * - ``shared_port_fetch``
     - 93.0 and 130.2 mean
     - 144.3 and 208.8 mean
     - known failure (the wait at tile fetch)
   * - ``shared_port_loads``
     - 164.0/608 and 164.7/662
     - 294.2/963 and 294.7/963
     - pass
   * - ``shared_slot_stream``
     - 3,039, then 17,708 and 22,382 clocks a pass
     - 4,337, then 18,881 and 24,242 clocks a pass
     - known failure (T3)
   * - ``shared_drop_generation``
     - dropped load reads answered 507 clocks after the drop
     - not run (no third context)
     - pass
   * - ``shared_prepare_loads`` (context 1's PREPARE to RASTER)
     - 1,078.2/1,724 alone, no tile prepared beside
     - not recorded
     - known failure (T3)
   * - ``shared_restore_unaligned``, ``shared_restore_regulated``
     - 56 restore reads; priority loads 271.3/462 during restores
     - 72 restore reads; 366.0/779
     - pass

A victim regulated to 4 bytes per clock and stopped with 64 texture requests open had 693
reads at the memory port during its drain and save on the large build, the longest waiting
142 clocks, and 691 on the small build, the longest waiting 7 clocks. Its first request after
the save waited 15,632 clocks for 61,772 bytes of debt (12,566 clocks for 49,736 bytes on the
small build; ``make test``, ``drain_regulated``, commit 3d0571c).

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
       ordering proof's two tasks, 21 s and 4 s for the miss tracker's, on the RTL of commit
       66c9ce9)
   * - hardware reset in mid-traffic
     - both rounds of quads in flight, texture misses outstanding and a write burst half sent
       reached that state on both builds (reset in clocks 1,917 and 10,573 on the large build,
       1,870 and 10,241 on the small, commit 94bd894), and the third round reset during a
       save
     - ``make test`` (``closure_reset_busy``)
   * - mutants (deliberate test bugs on a copy of the RTL)
     - 34 rows on the RTL of commit eda9ed8: 31 killed, m03 and m16 proved equivalent by yosys proofs
       (77 s and 14 s of CPU on the RTL of commit fa2ff89), and m43 survived and is waived with its reason (``doc/known_issues.rst``). The m16
       proof fails when the reset value of ``s2_valid_q`` or the mux of m15 is changed instead,
       and the m03 proof fails with m04's fault. m33 is killed by the unit bench
       ``tb_chr_hiz``, m44 by ``mutants_tex_blocked_half`` (1,420 of 2,000 requests kept,
       against 2,000 on the RTL), m45 by ``mutants_hiz_tie`` and m46 by
       ``preempt_protected_slots``. m42 and m29 are killed by ``mutants_hiz_fold`` and
       ``mutants_fault_pairs`` at every seed tried (``doc/known_issues.rst``). ``.ci/run`` runs
       the whole table with its proofs.
     - ``make mutants``
   * - CI time
     - missed, in ``doc/known_issues.rst`` (CI time)
     - ``.ci/run``, ``make test``
   * - line and branch coverage
     - the thirteen runs of ``dv/cov/runs.list`` (twelve of the small build and the small
       build's ``tb_chr_tile_buf``) on the RTL of commit eda9ed8: lines 94.9%, branches 93.8%
       and 62 of 62 cover points, against 90% and every point, in 960 s of builds and 661 s
       of runs. Only the small
       build is run, and the large build elaborates no further line, branch or point
       (Coverage below)
     - ``make coverage``, ``make coverage-unmeasured``
   * - gate level, large build
     - ``gate_reset_known`` and ``render_texture_random`` pass on the whole-block netlist
       (3,056,573 cells) of the RTL of commit ff3f450, twice, in 165 s and 219 s with 206 s
       and 235 s of CPU, and were not run on later RTL. The simulator's first process peaked at 6.6 GB, and with its compile
       process beside it the run held at least 11.7 GB. With the netlists of all 14 units from
       unit synthesis inside the RTL of the top, the same tests pass in 140 s and 147 s of CPU
       on the RTL of commit 940ead3
     - ``make synth``, ``make gate``; ``make gate GATE_UNITS="<the 14 units>"`` after
       ``make synth-unit`` of each
   * - gate level, small build
     - ``gate_reset_known`` and ``render_texture_random`` pass on the whole-block netlist
       (1,661,437 cells) of the RTL of commit ff3f450, twice, in 287 s and 181 s with 206 s
       and 175 s of CPU, and were not run on later RTL. The first process peaked at 3.6 GB, and the run held at least 6.4 GB
     - ``make synth BUILDS=small``, ``make gate GATE_BUILD=small``

Coverage
========

Line and branch coverage of ``rtl/`` in Verilator over the runs of ``dv/cov/runs.list``, chip
runs of the small build and the small build's ``tb_chr_tile_buf`` (``make coverage``). The
result on the present RTL is given under Verification. Coverage per unit was last taken on
the RTL of commit bcd908c (a fresh clone with an empty HOME), over the eleven runs that the
list held then, and was not taken again. Those runs gave lines at 94.9% (4,204 of 4,431),
branches at 93.4% (1,820 of 1,948) and 61 cover points. The three excluded constant functions
hold 20 further points. Per unit on that RTL:

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - chr_cmd
     - 100.0% (47 of 47)
     - 100.0% (58 of 58)
   * - chr_ctx_sched
     - 100.0% (248 of 248)
     - 99.0% (208 of 210)
   * - chr_dispatch
     - 97.3% (71 of 73)
     - 90.0% (9 of 10)
   * - chr_hiz
     - 100.0% (97 of 97)
     - 97.5% (39 of 40)
   * - chr_mem_port
     - 97.8% (182 of 186)
     - 91.7% (187 of 204)
   * - chr_order
     - 98.5% (197 of 200)
     - 89.0% (105 of 118)
   * - chr_raster
     - 96.4% (406 of 421)
     - 96.6% (85 of 88)
   * - chr_rbe (top)
     - 100.0% (3 of 3)
     - 100.0% (0 of 0)
   * - chr_regs
     - 74.2% (112 of 151)
     - 89.1% (41 of 46)
   * - chr_rop
     - 86.3% (341 of 395)
     - 85.0% (68 of 80)
   * - chr_setup
     - 95.7% (287 of 300)
     - 97.4% (111 of 114)
   * - chr_tex_unit
     - 95.3% (1,178 of 1,236)
     - 85.5% (359 of 420)
   * - chr_tile_buf
     - 99.2% (502 of 506)
     - 99.7% (301 of 302)
   * - chr_tile_fetch
     - 98.3% (291 of 296)
     - 95.5% (128 of 134)
   * - chr_zs
     - 83.8% (155 of 185)
     - 95.2% (59 of 62)
   * - common
     - 100.0% (87 of 87)
     - 100.0% (62 of 62)

The target is set on the whole RTL, and the units below 90% are listed in
``doc/known_issues.rst``. The runs that first hit each cover point are listed in
``build/cov/covers_by_run.txt``.

``make coverage-points`` gave lines at 95.1% and branches at 93.5% over its 22 small build
runs on the RTL of commit 69d5ce2, and every run passed. It was not run again.

``make coverage-unmeasured`` runs Verilator on both builds and found no line, branch or cover
point of ``rtl/`` that the large build elaborates and the small build does not, on the RTL of
commit 0aab060. Both declare the same 4,448 lines and 1,949 branches (exclusions taken out).
The large build declares 17,822 points against 17,076, because it holds more instances of the
same code (a second lane, a second texture unit, contexts 2 and 3). Counts are merged per
source line over instances, and what this leaves unmeasured is given in
``doc/known_issues.rst``. The target took 205 s of CPU and peaked at 3.8 GB.

The cost of ``make coverage`` in CPU seconds (user and system) and peak memory was taken per
step on the RTL of commit bcd908c, from the ``build-<model>.time`` and run ``.time`` files of
its logs and from the whole make under ``/usr/bin/time``, in a fresh clone at a load of about
25 on the shared 8-core machine. It was not taken per step again:

.. list-table::
   :header-rows: 1

   * - step
     - CPU and peak memory
   * - Verilator, chip model
     - 83 s, 2.4 GB
   * - C++ compile, chip model
     - 926 s, 6.3 GB
   * - Verilator and compile, ``tb_chr_tile_buf``
     - 107 s, 0.6 GB
   * - runs
     - 354 s (eleven)
   * - whole target
     - 1,471 s, 20 minutes, passed

The testbench's test dispatcher is compiled without optimization as one file of 53.2 MB of
C++, which took 297 s of CPU and 6.3 GB compiled alone at a load of 15 to 25. The compile of
the chip model scatters by about a quarter between runs at the same load on the shared
machine (``doc/known_issues.rst``, CI time).

Synthesis
=========

The whole block is synthesized at the ASAP7 slow corner (RVT, SS) with RAM macros against a
2.6 ns clock (``make synth``). On the RTL of commit 813e9d0, which differs from the present
RTL only in an assertion, the large build meets it and the small build misses it by 15.8 ps
(``doc/known_issues.rst``).
The last runs of each build, and the runs whose netlists the gate-level tests take, are these:

.. list-table::
   :header-rows: 1

   * - RTL
     - build
     - worst slack (ps)
     - total negative slack
     - cells
     - area (um2)
     - CPU and memory
   * - 813e9d0
     - large
     - +37.9 (depth and stencil)
     - 0
     - 3,081,414
     - 562,572
     - 1,876 s, 9.8 GB
   * - 813e9d0
     - small
     - -15.8 (depth and stencil)
     - 89.6 ps over 9 endpoints
     - 1,666,944
     - 308,396
     - 643 s, 4.5 GB
   * - fb0a324
     - small
     - +61.8 (tile fetch)
     - 0
     - 1,660,765
     - 305,296
     - 343 s, 4.5 GB
   * - 70b77cd
     - large
     - -42.6 (tile buffer)
     - 74.3 ps over 2 endpoints
     - 3,067,248
     - 557,576
     - not recorded
   * - ff3f450
     - large
     - -131.0 (texture unit)
     - 2,829 ps over 57 endpoints
     - 3,056,573
     - 557,495
     - 1,321 s, 11.0 GB
   * - ff3f450
     - small
     - -42.2 (texture unit)
     - 100 ps over 5 endpoints
     - 1,661,437
     - 305,887
     - 418 s, 5.5 GB

The large build's run on the RTL of commit 813e9d0 used 2 threads and took 25 minutes. Its
worst path is the second depth lane's sample depth, from the plane base through the offset sum
and the depth clamp into the fragment stage. chr_mem_port meets by 40.2 ps, chr_tex_unit by
40.8 ps, chr_dispatch by 79.0 ps, chr_setup by 128.5 ps, chr_tile_buf by 139.3 ps (its load
engine's pitch multiply, with the resolve at +381.9 ps), chr_raster by 143.3 ps, chr_ctx_sched
by 184.9 ps and the rest by more than 200 ps. 172 endpoints have less than 100 ps.

The small build's run on the RTL of commit 813e9d0 used 2 threads and took 7 minutes. Its 9
failing endpoints are bits of one sample's depth in the first depth lane, on the path of the
large build's worst. chr_mem_port meets by 103.1 ps, chr_tex_unit by 104.1 ps, chr_raster by
117.9 ps, chr_tile_buf by 144.9 ps and the rest by more than 145 ps.

The small build's run on the RTL of commit fb0a324 used 2 threads instead of the core count
and took 13 minutes on the shared machine. There the tile buffer meets by 144.8 ps (its pitch
multiply), its flags are not among the 20,000 worst endpoints (above +666.6 ps), its paths
from the scheduler meet by 558.8 ps or more, and the resolve by 409.0 ps. The texture unit
meets by 119.2 ps.

Both endpoints that miss in the large build's run on the RTL of commit 70b77cd lie in the tile
buffer, from the store data into the resolve's partial sum. Every other unit meets the clock:
chr_mem_port by 10.1 ps, chr_tex_unit by 102.1 ps (its FP16 filter's weight into a partial
product), chr_dispatch by 120.2 ps, chr_zs by 143.4 ps and the rest by more than 150 ps.

In the runs on the RTL of commit ff3f450, 43 of the large build's endpoints that miss lie in
the memory port, from the read credit into the queue heads of read client 4, 12 in the texture
cache's tag stage, from the head register into the pin counts, and 2 in the tile buffer, from
the store data into the resolve's partial sum. Of the small build's, two lie in the first
texture unit's tag stage on the same path, and three in the first depth lane's evaluation,
from the stage 1 plane into the x multiples. Worst slack per unit:

.. list-table::
   :header-rows: 1

   * - unit
     - large build (ps)
     - small build (ps)
   * - chr_tex_unit
     - -131.0
     - -42.2
   * - chr_tile_buf
     - -85.0
     - +80.2 (scheduler slot job into the tile buffer's flags)
   * - chr_mem_port
     - -59.6
     - +36.7
   * - chr_setup
     - +83.7
     - +155.3
   * - chr_dispatch
     - +91.7
     - +130.9
   * - chr_zs
     - +133.1
     - -16.8
   * - chr_raster
     - +162.7
     - +166.9
   * - chr_tile_fetch
     - +167.6
     - +58.3
   * - chr_order
     - +186.5
     - +259.2
   * - chr_ctx_sched
     - +193.6
     - +308.6
   * - chr_rop
     - +222.2
     - +233.4
   * - chr_cmd, chr_hiz, chr_regs
     - met, not among the 20,000 worst endpoints
     - met, not among the 20,000 worst endpoints

Each unit of the top alone at the ASAP7 slow corner (RVT, SS) with RAM macros, 2.6 ns and 300 ps at its
ports (``make synth-unit UNIT=<module>``, ``BUILD=small`` for the small build,
``syn/chr_unit.sdc``), worst slack:

.. list-table::
   :header-rows: 1

   * - unit
     - large build (ps)
     - small build (ps)
     - worst path, large build
     - cells, large build
   * - chr_setup
     - +131.5
     - +131.5
     - 1/w product into the facing stage
     - 171,952
   * - chr_raster
     - +140.4
     - +129.4
     - intake read pointer into the preparation stage
     - 165,236
   * - chr_hiz
     - +476.6
     - +605.8
     - query port to the rejection output
     - 22,475
   * - chr_order
     - +208.6
     - +176.7
     - early write pointer into a head flag
     - 229,815
   * - chr_zs
     - +288.8 (corner term +710.4)
     - +293.5
     - stage 4 hit flag into the changed flag
     - 55,546
   * - chr_dispatch
     - +140.8
     - +125.9
     - reciprocal into the piece stage
     - 62,283
   * - chr_rop
     - +317.8 (source inverse +1,024.7)
     - +336.8 (source inverse +987.7)
     - FP16 equation sum, stage 8 to 9
     - 308,829
   * - chr_tile_fetch
     - +90.2
     - +129.7
     - fed slot number into the chunk count
     - 38,865, with 14 RAMs
   * - chr_cmd
     - +429.9
     - +682.5
     - port to register
     - 7,837
   * - chr_regs
     - +397.7
     - +641.8
     - port to the texel count
     - 10,058
   * - chr_tile_buf
     - +196.3 (resolve +599.1)
     - +266.6 (resolve +555.8)
     - pitch multiply
     - 319,514
   * - chr_mem_port
     - +15.4
     - not run
     - 
     - 126,282
   * - chr_tex_unit
     - +42.4
     - +125.3
     - unorm filter's row sum
     - 571,542
   * - chr_ctx_sched
     - met, +95 at the worst endpoint
     - not run
     - 
     - 38,070 cells, 8,998 registers

The spread of unit synthesis between runs is given in ``doc/known_issues.rst``.

Each row is the unit's last unit synthesis. chr_ctx_sched, chr_mem_port and chr_tile_fetch
have changed since their rows were taken and have not been synthesized again. chr_setup,
chr_zs and chr_rop have changed since only by the carry-save step that commit b31b5a1 moved
into ``chr_prefix_pkg``, and chr_regs by the refused TEX_WAYS value of commit 1af890f.
chr_dispatch's row was taken before its reciprocal table was written as a constant array,
which gave the same result in the runs below. The area of chr_rop on the large build is
40,139 um2, on the RTL of commit 579c8e1.

The paths of setup, the scoreboard, the rasterizer and tile fetch's request queue hold at most
a 24-bit add in a stage, and the request that tile fetch's queue presents to the memory port
comes from a register. Slack at the worst endpoint of each path in unit synthesis on the RTL
of commit 5a07d01, not measured again (``make synth-unit UNIT=<module>``, ``BUILD=small``),
large and small build:

.. list-table::
   :header-rows: 1

   * - path
     - unit
     - slack (ps)
   * - plane constant, slope products to the constant register
     - chr_setup
     - +879.9 and +880.0
   * - retired or no-op tag into the issue stage's ready queue
     - chr_order
     - no worst path starts at the tags. The ready queue's worst endpoints are at +351.5 and
       +324.0
   * - edge step into coverage stage 1
     - chr_raster
     - +378.8 and +469.7
   * - coverage stage 1 into stage 2
     - chr_raster
     - +1,015.5 and +985.2 (stage 2 into stage 3: +537.8 and +529.6)
   * - request queue to the memory port's read client, at tile fetch's outputs
     - chr_tile_fetch
     - +1,865.1 and +1,895.3

The lookup tables are written as constant arrays. Unit synthesis gave the same result with a
case item per entry, in runs of both forms made one after the other on the RTL of commit
6498d3c (``make synth-unit UNIT=<module>``): chr_dispatch (reciprocal) 62,439 cells,
9,462.8 um2 and +246.2 ps in both forms, chr_tile_buf_resolve (sRGB decode and encode) 39,577
cells, 4,615.8 um2 and +403.0 ps in both, and chr_tex_addr_lod (log2) 10,210 cells,
1,531.1 um2 and +355.0 ps against 10,288 cells, 1,536.8 um2 and +376.7 ps.

Layout
======

Each unit of the top is laid out alone at 2.6 ns from its synthesized netlist by the stock flow,
with 50 ps setup and 20 ps hold uncertainty (``make pnr-unit UNIT=<module>``, large build). Port
delays are given on a virtual clock that follows the clock tree. The period is split between the
unit and the logic and wire outside its pins as below (``syn/chr_unit.sdc``).

.. list-table::
   :header-rows: 1

   * - pins
     - maximum delay outside
     - minimum delay outside
     - left inside the unit
   * - between two units
     - 300 ps
     - 50 ps
     - 2,250 ps
   * - ports of the block
     - 1,040 ps
     - 20 ps
     - 1,510 ps

The block's ports keep the budget of ``syn/chr_rbe.sdc``, 0.4 of the period outside the block.
Its 50 ps minimum under 50 ps of hold uncertainty is given as 20 ps under the unit's 20 ps, which
asks the same hold. These pins are the register slave and ``irq_o`` of chr_regs, the memory
master of chr_mem_port, the dispatch channel of chr_dispatch, the return channel of chr_order and
the request and return channels of chr_tex_unit. The units' reset comes from the reset
synchronizer, a register of the block, and keeps the unit budget.

chr_tex_unit has 573,634 cells from synthesis, too many for one layout on the shared machine, so
it is laid out as its three parts, chr_tex_addr, chr_tex_filter and chr_tex_cache, which hold all
of its logic. Each part is laid out alone under ``syn/chr_unit.sdc`` like a unit of the top. Its
request channel is a block port at chr_tex_addr and its return channel at chr_tex_filter, so
those pins take the block's budget, and the pins between the parts take the budget between two
units.

Every unit is placed at 45% core utilization and a placement density of 0.60 with no cell
padding, except chr_order and chr_tile_buf, which take 35%, 0.50 and one site of padding on each
side of a cell in detailed placement (``syn/config.mk``). chr_order's return channel's tag decode
and the scoreboard writes behind it are drawn toward the channel's pins, and at the common
settings the router left shorts there. chr_tile_buf's 64 RAMs are also fenced 40 um inside the
core before macro placement (``syn/pnr_macro_fence.tcl``). Without the fence the macro placer
puts them in rows along the core's edges, under the read and write data pins, and the hold
buffers of those port paths crowd the strip between the rows and the pins. At the common
settings global routing ended on congestion there, with 7.2% of the die above what detailed
routing can fill, and with the fence at 38% utilization 5,525 tracks still overflowed after the
router's repair (``make pnr-unit UNIT=chr_tile_buf`` on commits 0694852 and 14ede75).
Hold is repaired to 20 ps past the SDC's hold uncertainty, once more behind the clock tree
with three times the flow's cap on hold buffers (``syn/pnr_hold.tcl``), because the port clock
has one latency for both corners and so asks for padding on nearly every port path at the fast
corner.

The platform's abstract of fakeregfile_128x64 puts its M4 supply straps 0.024 um from its signal
pins, against the 0.072 um that M4 asks beside a wide shape, so a wire on any pin next to a strap
is a fault that no placement avoids. With that abstract chr_tile_fetch kept 1,553 router faults,
even with wires allowed off their tracks, and chr_order 8,675 after six router passes, 8,608 of
them at its 92 such RAMs (``make pnr-unit``). Every layout therefore reads a copy with the
straps pulled back to 0.096 um from the edge, as in the other register files
(``syn/pnr_ram_lef.py``). The layout has no other change to a macro or to the routed metal.

A unit passes when every net is routed, the router reports no DRC violation, no setup or hold
slack is negative at either corner and its routed netlist is proved equal to the RTL. ``make
pnr-unit`` and ``make pnr`` fail otherwise, and also on a figure that is missing or cannot be
read. WC is the slow corner and BC the fast one. Cells exclude fill, decap and tap cells, and
area includes taps and RAM macros. Slack is in ps. The RTL column gives the commit whose RTL was
laid out. A run writes it to ``rtl.txt``, marked ``+changes`` where ``rtl/`` or ``syn/`` differed
from that commit, and the table fails a run so marked.

.. list-table::
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - area um2
     - utilization
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
     - equivalence
   * - chr_cmd
     - 0694852
     - 10,723
     - 1,402.6
     - 54.8%
     - +927.2
     - +24.3
     - +1,545.4
     - +19.5
     - 0
     - 0
     - proved
   * - chr_regs
     - 0694852
     - 13,595
     - 1,903.1
     - 53.7%
     - +977.6
     - +24.2
     - +1,269.2
     - +21.0
     - 0
     - 0
     - proved
   * - chr_hiz
     - 0694852
     - 28,794
     - 4,176.6
     - 51.0%
     - +580.6
     - +36.4
     - +1,217.5
     - +19.2
     - 0
     - 0
     - proved
   * - chr_dispatch (9 RAMs)
     - 0694852
     - 74,491
     - 10,725.1
     - 50.6%
     - +628.2
     - +51.3
     - +1,035.3
     - +15.8
     - 0
     - 0
     - proved
   * - chr_ctx_sched
     - 0dcd904
     - 51,112
     - 6,840.4
     - 54.2%
     - +757.6
     - +26.9
     - +1,380.0
     - +18.6
     - 0
     - 0
     - proved
   * - chr_tile_fetch (14 RAMs)
     - 0694852
     - 48,932
     - 10,944.2
     - 49.4%
     - +741.9
     - +32.2
     - +1,422.4
     - +18.0
     - 0
     - 0
     - proved
   * - chr_zs (48 RAMs)
     - 0694852
     - 101,719
     - 16,768.7
     - 59.0%
     - +595.8
     - +21.7
     - +1,499.8
     - +16.0
     - 0
     - 0
     - proved
   * - chr_mem_port (69 RAMs)
     - 0694852
     - 180,572
     - 43,251.4
     - 50.8%
     - +225.3
     - +5.9
     - +998.5
     - +13.9
     - 0
     - 0
     - proved
   * - chr_order (92 RAMs)
     - 0694852
     - 363,499
     - 73,485.4
     - 42.5%
     - +595.1
     - +28.9
     - +778.6
     - +7.8
     - 0
     - 0
     - proved
   * - chr_raster
     - 0694852
     - 199,225
     - 26,164.1
     - 50.5%
     - +536.5
     - +33.5
     - +1,433.2
     - +17.3
     - 0
     - 0
     - proved
   * - chr_setup
     - 0694852
     - 200,102
     - 26,883.2
     - 49.5%
     - +525.9
     - +47.5
     - +1,549.9
     - +16.9
     - 0
     - 0
     - proved
   * - chr_rop
     - 0694852
     - 349,546
     - 43,883.3
     - 49.9%
     - +311.6
     - +42.6
     - +1,169.1
     - +15.9
     - 0
     - 0
     - proved by parts, x as don't care
   * - chr_tile_buf (64 RAMs)
     - a027cb4
     - 464,422
     - 73,649.5
     - 42.3%
     - +226.0
     - +35.6
     - +997.7
     - +15.1
     - 0
     - 0
     - proved, x as don't care
   * - chr_tex_addr (51 RAMs)
     - 0694852
     - 92,392
     - 18,694.8
     - 49.5%
     - +712.5
     - +33.6
     - +1,073.3
     - +13.3
     - 0
     - 0
     - proved
   * - chr_tex_filter (6 RAMs)
     - 0694852
     - 248,663
     - 35,975.6
     - 49.0%
     - +639.1
     - +34.7
     - +1,011.3
     - +15.4
     - 0
     - 0
     - proved
   * - chr_tex_cache (116 RAMs)
     - 0694852
     - 352,414
     - 67,631.7
     - 50.3%
     - +721.0
     - +41.8
     - +1,342.9
     - +10.9
     - 0
     - 0
     - proved, x as don't care

chr_ctx_sched is laid out on the RTL of commit 0dcd904, chr_tile_buf on that of a027cb4 and the
other units on that of 0694852. In ``rtl/`` the three differ only in chr_ctx_sched, so every row
is of the same RTL. a027cb4 adds chr_tile_buf's own layout settings (above), which leave the
other units' layouts as they were.

The runs took the figures below (``make pnr-unit UNIT=<module> PNR_CORES=2``), most of them
three at a time on the shared 8-core machine. Hold buffers added are those of the flow's repair
after the clock tree, of ``syn/pnr_hold.tcl`` and of the repair after global routing. Minutes
are of the whole run, with the flow and the equivalence check given apart, and memory is the
peak of the flow's steps and of the check as the equivalence checker reports it.

.. list-table::
   :header-rows: 1

   * - unit
     - cells from synthesis
     - hold buffers added
     - minutes
     - of them, flow and check
     - peak GB, flow and check
   * - chr_cmd
     - 7,839
     - 531
     - 1.3
     - 1.1 and 0.1
     - 0.4 and 0.4
   * - chr_regs
     - 10,052
     - 550
     - 1.4
     - 1.2 and 0.1
     - 0.5 and 0.6
   * - chr_hiz
     - 23,378
     - 1,571
     - 1.8
     - 1.6 and 0.2
     - 0.6 and 0.6
   * - chr_dispatch
     - 62,272
     - 8,829
     - 6.7
     - 4.0 and 2.2
     - 1.1 and 2.8
   * - chr_ctx_sched
     - 38,589
     - 6,219
     - 2.1
     - 1.6 and 0.3
     - 0.9 and 1.3
   * - chr_tile_fetch
     - 38,269
     - 5,534
     - 1.9
     - 1.4 and 0.4
     - 1.0 and 1.2
   * - chr_zs
     - 55,546
     - 34,795
     - 2.5
     - 2.1 and 0.3
     - 1.4 and 1.2
   * - chr_mem_port
     - 127,143
     - 33,848
     - 5.2
     - 4.3 and 0.8
     - 2.9 and 2.6
   * - chr_order
     - 230,290
     - 102,639
     - 23.8
     - 20.4 and 2.9
     - 4.7 and 4.3
   * - chr_raster
     - 165,236
     - 17,774
     - 7.3
     - 5.3 and 1.6
     - 2.8 and 4.2
   * - chr_setup
     - 171,952
     - 18,378
     - 5.1
     - 3.4 and 1.3
     - 2.6 and 4.9
   * - chr_tile_buf
     - 323,891
     - 94,685
     - 31.0
     - 14.4 and 16.0
     - 6.1 and 19.0
   * - chr_rop
     - 301,759
     - 31,173
     - 42.7
     - 5.8 and 36.1
     - 4.4 and 3.6
   * - chr_tex_addr
     - 73,862
     - 9,966
     - 4.0
     - 3.1 and 0.7
     - 1.6 and 1.7
   * - chr_tex_filter
     - 217,416
     - 18,370
     - 14.8
     - 10.7 and 3.4
     - 3.4 and 4.6
   * - chr_tex_cache
     - 270,395
     - 41,381
     - 16.4
     - 9.8 and 6.1
     - 5.4 and 6.3

Where a reference holds x (a read past the end of an array, an undriven net or a case that names
no default), its proof takes x as don't care, and the netlist may give any value there. This
applies to chr_tex_cache, whose reference holds an x as an index of the cache, to chr_tile_buf,
whose reference holds an x constant, and to chr_rop_unorm (the rank of a store word, for
example). chr_tile_buf's check ran on 4 threads with no memory cap (``PNR_FROM=eqcheck make
pnr-unit UNIT=chr_tile_buf PNR_CORES=4``), after it gave no answer under caps of 8 and 14 GB.

chr_rop's flat reference is too large for one equivalence check on the shared machine, so it is
checked part by part (``PNR_PARTS_chr_rop`` in the Makefile). Synthesis keeps chr_rop_unorm,
chr_rop_fp16 and the sRGB decode and encode tables as modules with the ports of the RTL, and the
layout itself is flat. Each part of the synthesized netlist is checked against its own RTL and
the rest of chr_rop against its RTL, each with the other parts compared at their pins, and the
routed netlist against the whole synthesized netlist. The checks of its run gave the following
(``make pnr-unit UNIT=chr_rop``, seconds and peak memory as the checker reports them).

.. list-table::
   :header-rows: 1

   * - job
     - result
     - seconds
     - peak GB
   * - routed netlist against the synthesized one
     - equivalent
     - 8.4
     - 1.0
   * - chr_rop less its parts
     - equivalent
     - 6.0
     - 0.5
   * - chr_srgb_dec_table
     - equivalent
     - 2.5
     - 0.5
   * - chr_srgb_enc_table
     - equivalent
     - 22.7
     - 0.7
   * - chr_rop_fp16
     - equivalent
     - 102.7
     - 3.6
   * - chr_rop_unorm
     - equivalent, x as don't care
     - 2,020.8
     - 2.2
