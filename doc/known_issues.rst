============
Known issues
============

Each line is a missed target, a failing test or a weakness that we know of, with its reason.
Figures name the make target that measured them.

Missed targets
==============

- Clock: the large build misses 2.6 ns at the ASAP7 slow corner by 42.6 ps (total negative
  slack 74.3 ps over 2 endpoints) in ``make synth`` on the RTL of commit 70b77cd, in the tile
  buffer, from the store data into the resolve's partial sum (``doc/results.rst``). The same
  path met the clock by 50.1 ps two runs before and missed by 85.0 ps on commit ff3f450, with
  no change to the tile buffer's store between them, so it lies within the run-to-run spread of
  the synthesis tool. The texture cache's tag stage, which missed by 131.0 to 246.6 ps before
  it wrote its lines a clock after the lookup, now meets the clock by 102.1 ps in the whole
  block. The small build misses by 143.5 ps on the same RTL (total negative slack 23,005 ps
  over 394 endpoints). 388 endpoints lie on the path from the scheduler's slot job into the tile
  buffer's clear flags, which runs between the two units and missed by 39.5 ps two runs before,
  and 6 in the texture cache, from the tag stage's registered allocation through the presence
  mask of the lines into a step queue's read pointer (-66.8 ps), a path that had +93.6 ps in
  unit synthesis (``make synth-unit UNIT=chr_tex_unit BUILD=small``). Comparing the pending
  line with each queue head's line in the data stage, instead of masking all 512 lines, would
  shorten the texture path. The cross path needs the slot job registered on the tile buffer's
  side.
- Layout (``make pnr``): each unit of the top is laid out alone. chr_cmd, chr_regs, chr_hiz,
  chr_ctx_sched, chr_tile_fetch, chr_dispatch, chr_zs, chr_mem_port, chr_raster, chr_setup and
  chr_tile_buf meet setup and hold at both corners with no router DRC fault, no unrouted net
  and a proof of equivalence in their last layout (``make pnr-unit``). chr_regs, chr_dispatch
  and chr_mem_port were laid out under the block-port budget, the others before it or with no
  block port. The others miss:

  - chr_order did not route under the block-port budget of its return channel. On the RTL of
    commit 3f24ac1 with the layout settings of commit 4ff2256, the router ended its 64 passes
    after 61 minutes with 295 DRC violations (184 shorts and one open) and an unrouted net, so
    the flow stopped (``make pnr-unit UNIT=chr_order``, 2 threads, 5.7 GB peak). This was one
    attempt, with no time left for a second. Its last passing layout, from the RTL of commit
    c314838 under the old 300 ps budget on those pins, is the row of ``doc/results.rst``.
  - chr_rop meets setup and hold at both corners (worst +673.0 ps setup at WC and +15.8 ps hold
    at BC) with no DRC fault and no unrouted net, but its equivalence has not been proved. The
    reference is 188,156,859 in the equivalence checker's measure of a flat design, past its
    default limit of 2^27, so the check was refused. With the limit raised to 2^29 the check
    held 12 to 17 GB and had no answer after six and a half minutes, and it was stopped to keep
    the shared machine's memory (chr_tile_buf's check needed 16 GB and 14 minutes). The fix is
    to check the unit part by part (chr_rop_fp16, chr_rop_unorm and the rest), each against its
    own netlist.
  - chr_tex_unit has not been laid out. Alone it has 573,634 cells from synthesis and meets the
    clock by 33.5 ps since its tag stage writes its lines a clock after the lookup (``make
    synth-unit UNIT=chr_tex_unit``), a figure taken before its request and return channels
    took the block-port budget. The small build still has 473,747 cells (``BUILD=small``),
    so it is no real reduction. chr_tile_buf, at 312,354 cells, took 58 minutes, so neither
    build fitted the time.
- Preemption latency, counted from the doorbell's answer to the first priority quad on quad
  dispatch: in the isolation scene the priority context's first quad comes 7,773 and 14,973
  clocks after its two doorbells on the large build and 21,162 and 21,391 on the small,
  against 6,000 (``make test``, ``isolation``, which prints the figure and does not check it).
  A stop leaves the victim's blocks already queued in the rasterizer's lanes (up to 16 per
  lane), and they and the drain pass chr_order at the victim's quota and texture pace.
  ``preempt_wait_restarted`` and ``preempt_wait_restore`` miss the target on both builds
  (Failing tests). ``preempt_latency`` and ``preempt_restart`` meet it on both builds.
- Isolation passes by a small margin: 0.918 on the large build and 0.908 on the small against
  0.90 (``make test``, ``isolation``). At 0.902 on the small build the rest of the loss was the
  time before context 0's first tile enters RASTER, with context 1 in both slots (14,052 clocks
  of the 24,886 extra per pass, ``+iso_split``).
- Design review finding T3 is not fixed. Each slot now has its own preparation engine, but
  ``shared_prepare_loads`` passed only together with the feed rule below and fails again
  without it. A regulated context's tile still enters RASTER before its
  stream is in and holds the feed. A feed of a slot only once tile fetch held its stream was
  built and taken out again, because it left a gap between tiles of different contexts longer
  than the texture latency, and ``texture_fmt_two_contexts`` no longer saw both contexts'
  requests in flight together on the large build. It also left a regulated context's 4 KiB
  store holding the slot at its token rate, which DRAIN and STORE do not let a priority tile
  preempt, and ``shared_slot_stream`` then took 51,013 clocks a pass beside context 1 against
  3,039 alone on the large build.
- ``make coverage`` runs the ten runs of ``dv/cov/runs.list``: nine of the small build and
  the small build's ``tb_chr_tile_buf``. They were chosen from the runs of ``make
  coverage-points``' small build and the tile buffer bench on the RTL of commit 3f24ac1, and
  gave lines 94.8% and branches 93.0% with every cover point that those runs hit. The large
  build is not in the target, so code elaborated only there is not measured. An end-to-end run
  of the target itself was not made, and its CPU time is the sum below
  (``doc/results.rst``).
- The 22 small build runs of ``make coverage-points`` gave lines 95.1% and branches 93.5%, and
  every one passed. ``tb_chr_tile_buf`` now prepares both slots together and hit
  ``both_done``, ``both_bounds``, ``both_clears``, ``drop_pulse_waits`` and ``bound_held`` on
  the small build. It passes on the large build too. Built with Verilator's
  ``--unroll-stmts 64`` the large bench failed at its first restore (a color word of the
  restored bank differed), so that option is not used. The cause was not found.
- ``preempt_frequent`` holds its bound, but on the small build the priority passes hold both
  slots for most of the run. Its one-tile victim took 236,641 clocks beside them against a
  bound of 391,594, and the two-tile victim it had before took 663,631 against 781,625 (85%).
  The large build keeps two victim tiles and took 31,128 clocks against 515,019. Victim tiles
  without a save area are now restarted from their start.
- The fourth design review (``doc/design_review.rst``) worked eleven cases by hand. The
  directed tests of ``dv/tests/test_review4.sv`` show the following (``make test``). Their 18
  runs took 989 s of CPU together, two at a time on the shared machine.

  - R4-4: ``review4_regulated_protect`` and ``review4_regulated_store`` fail. The victim
    loads at 4 bytes per clock, and after one save its restore and its dropped tile hold both
    slots, both protected, loading from a debt of about 25 KB. The second priority pass
    offered its first quad 31,307 clocks after its doorbell in ``review4_regulated_protect``
    and 31,295 in ``review4_regulated_store`` on the large build, and 33,613 and 32,152 on the
    small, against 6,000. A trial scheduler that lets a context hold one protected tile at a
    time, and lets a priority tile in PREPARE enter RASTER ahead of an older tile still in
    PREPARE, passed ``review4_regulated_protect`` on both builds (412 and 536 clocks, then
    counted to the priority tile's RASTER) and the preemption tests.
    It was not merged, because the specification keeps tiles in grant order into RASTER and the
    victim's cost bound was not rechecked with its grant held back.
  - R4-2: ``review4_drop_crawl`` fails on both builds. The victim is regulated to 1/256 byte
    per clock from its first load read on, and a doorbell drops its first two tiles in
    PREPARE. The priority tile takes a slot but is still in PREPARE, with no quad offered,
    24,000 clocks after the doorbell, when the test lifts the victim's regulator. Whether it waits at tile fetch for
    the dropped jobs' reads, as R4-2 has it, is not seen at the scheduler's ports. In
    ``review4_regulated_protect`` the doorbell after a save found both victim slots
    protected, so R4-2 does not arise there.
  - R4-11: ``review4_takeback_cut`` fails. Every take-back of a waiting next tile also cut
    the tile in RASTER beside it, whose PRIM_END had been sent (2 of 2 on the large build, 3
    of 3 on the small). The cut tiles were saved and restored, and the images match the
    model. A scheduler that keeps such a tile, as Preemption requires, takes the next tile
    back only once its slot is in DRAIN, as for a move (Cheonan-RBE interface, chr_ctx_sched).
    With it the test sees no take-back pulse beside a tile in RASTER and fails its own check
    that one came, and ``preempt_restart`` fails on both builds, because the one stop after a
    PRIM_END that it requires was, on each build, of a tile that had a next tile or whose
    context had a tile to grant again. The other preemption tests pass with it, so the
    scheduler is left as it is until both tests follow the rule.
  - R4-7: ``review4_texture_drain`` fails on the large build. The victim textures every
    pixel with 16 probes on two levels, and the priority passes offered their first quads
    13,666 and 12,672 clocks after their doorbells, against 6,000. The stopped tiles had no
    triangle left, so nothing was saved, and the wait was their drain of textured quads and
    their stores. The small build, with 4 probes, met the target (5,260 and 4,370 clocks).
  - R4-5, R4-6 and R4-8 pass their tests (``review4_restore_starve``, ``review4_halt_loads``,
    ``review4_halt_fetch``, ``review4_restore_rate``), and R4-6 does not occur in the RTL, which
    holds a halted slot's release until its reads are back (``doc/design_review.rst``).
  - R4-1 and R4-3 no longer apply. R4-9 and R4-10 have no test, because the specification
    gives no expected value: its token rule and its window bound disagree for a window that
    starts in debt (R4-9), and the preemption target is not stated for a priority context
    whose bucket is empty (R4-10).

Failing tests
=============

These stay in ``dv/tests/tests.list`` marked ``xfail``, so that the suite reports them and CI
does not fail on them.

- ``texture_fmt_two_contexts`` on both builds: the two contexts' texture requests did not
  overlap. The test passed until the fourth review's tests were added to the testbench, which
  changed the random draws of the models without changing the scene. With the RTL and
  testbench before that change it passes at seeds 1, 2 and 3 and fails at 4, 5 and 6 on the
  large build, and after it passes at seed 5 only of seeds 1 to 6, so its overlap depends on
  the draw. Whether the two contexts overlap depends on which context's pass is ready first
  and on how long the other's first tile waits in PREPARE. The specification does not require
  the contexts' texture work to overlap, and the test's scene does not force it.

- ``shared_tex_lines`` on both builds. Context 0's texture misses take a mean of 324.6 clocks
  (worst 520) beside a context regulated to 1 byte per clock, against 110.0 alone (330.6 and
  526 against 112.0 on the small build). Both contexts keep MISS_SHARE at its reset value of
  64 and all their misses fall in one cache bank, so the regulated context can hold that
  bank's 16 entries. With MISS_SHARE 32 each the test met its bounds in a trial run. Whether
  isolation of the miss entries is owed without partitioned miss shares is not stated.
- ``shared_prepare_loads`` on both builds: context 1 prepared no tile beside context 0 and
  its pass 2 did not end within the test's limit (43,660 clocks on the large build), with
  both slots in PREPARE. It passed on both builds with the stream-ready feed, which was taken
  out (T3, above).
- ``shared_slot_stream`` on both builds: design review finding T3 (above). Besides its
  throughput, the test requires that context 1 never issues a burst without tokens and that
  its QUAD_COUNT matches the model exactly, so neither a stop of context 1's tile nor an
  exempt store can make it pass.
- ``shared_port_fetch`` on both builds. Context 1 has no save area, so its fed tiles are
  stopped and restarted, and their table and stream are read again. Context 0 waits longer
  at tile fetch beside it, with a mean of 130.2 against 93.0 clocks on the large build and of
  208.8 against 144.3 (worst 346 against 257) on the small. The test now takes context 1's
  QUAD_COUNT and TEXEL_COUNT up to twice the model's, as Preemption allows for restarted
  tiles, and those checks pass.

- ``review4_regulated_protect`` and ``review4_regulated_store`` on both builds: design review
  finding R4-4 (above).
- ``review4_takeback_cut`` on both builds: design review finding R4-11 (above).
- ``review4_texture_drain`` on the large build: design review finding R4-7 (above).
- ``review4_drop_crawl`` on both builds: design review finding R4-2 (above).
- ``preempt_wait_restarted`` and ``preempt_wait_restore`` on both builds (``make test``) miss
  the preemption latency of 6,000 clocks, counted to the first priority quad on quad
  dispatch. In ``preempt_wait_restarted`` the victim has no save area and one tile of 14
  layers, and the second doorbell, rung 1,000 clocks after the first priority pass's first
  quad, waited 15,405 clocks on the large build and 16,356 on the small (the first waited
  1,253 and 1,049, with a slot free). In ``preempt_wait_restore`` the victim has a save area
  and a pass of 2x2 tiles (2x1 on the small build) of 9 layers. The doorbell 600 clocks after
  its first quad waited 10,716 and 12,778 clocks, and the doorbell rung at its first restore
  read 14,344 on the large build and 4,388 on the small. On both builds two stops of victim
  tiles in RASTER ended in saves and no victim tile was dropped in PREPARE. Images, counters
  and pass ends match the model.

- ``regulator_reset`` on the small build: context 1 had no request waiting for tokens when it
  was halted, so the test's case was not reached and the test fails its own check that it was.
  It passed before this round of changes and fails on the merged RTL with the memory port's
  4 KiB load buffer too. Which change moved its timing (the texture tag stage's wake-up rule or
  the register block's refused values) was not traced.

CI time
=======

We aim at about 6,500 s of CPU for ``.ci/run`` without coverage, so that CI with coverage fits
two cores well inside its 120 minutes. That is not met. The steps were measured on the shared
8-core machine with ``/usr/bin/time`` (user and system seconds), with the load that the other
work on the machine gave at the time.

================ ============== ==============================================
step             CPU            measured
================ ============== ==============================================
``make lint``    143 s          at a load of about 10
``make elab``    6.5 s          at a load of about 10
``make formal``  99 s           at a load of about 10, 132 s of wall time
``make mutants`` 754 s          ``JOBS=3`` at a load of about 10 after
                                ``make test``, whose folder gave 23 of the 25
                                baselines, 202 s of wall time
``make test``    7,769 s        ``JOBS=3`` at a load of 8 to 27, 2,373 s of
                                wall time, 340 passed and 24 known failures
================ ============== ==============================================

- The same 23 runs took 354 s of CPU at a load of about 10 and 505 s at 24, so a figure taken
  at one load does not compare with one taken at another. ``make test`` took 7,718 s on an
  idle machine before (``.ci/run``), and the figure above at its load does not show what the
  two-state runs saved. ``.ci/run`` was not measured pinned to two cores, because the machine
  was never quiet. By the figures above, ``.ci/run`` needs about 8,770 s of CPU without
  coverage and 10,800 to 11,600 s with it, that is 90 to 97 minutes on two cores kept busy.
  Before the mutant table took its baselines from ``make test``, it took 1,764 s at a load of
  about 10.
- ``make mutants`` takes the passed runs of ``make test`` as the baselines of its rows, and
  ``.ci/run`` runs ``make test`` first for that. 23 of the 25 baselines come from there. The
  rows of m29 (``closure_fault_pairs`` at seed 2) and m42 (``preempt_hiz_record`` at seed 4)
  name runs that the list does not hold, so their baselines still run. A mutant's run ends at
  its first error, which took m05 from 51 s to 4 s and m30 from 51 s to 7 s of wall time.
- m08 and m37 are killed only by the testbench's cycle watchdog, so they run for their test's
  whole budget (119,200 and 124,560 clocks) and are the longest rows. ``format_fp16_late``
  also kills m37, but its budget is 390,480 clocks and its run was not shorter, so the row
  keeps ``format_blend_fp16``.
- What remains of ``make test`` is the design's simulation and the simulator's start of about
  4.5 s of CPU a run over 323 top-level runs. Running several tests of one build and seed
  in one simulation (``+test=NAME,NAME``, which the testbench supports) would save most of the
  starts, but it changes the list's runs and the state in which each test begins, and it was
  not tried. The testbench costs little. Formatting the shader model's messages only on a
  failure took ``render_random_1`` from 20.2 to 19.6 s of CPU, within the scatter.
- The runs named in ``dv/tests/tests.two_state`` (231 of them) start the block in two states
  from a random state (``tools/README.rst``). In pairs run at the same time, two states took
  ``shared_restore_regulated`` (large build) from 148 to 113 s of CPU,
  ``review4_regulated_protect`` from 60 to 37 s (large) and from 44 to 24 s (small), and
  ``shared_slot_stream`` (large) from 55 to 29 s. The known failures among them failed with
  the same figures in both states. The regs, reset, unit and gate-level runs keep the
  four-state start, so that reset values and unknowns at the ports are still checked. In two
  states the block's own checks for unknown values cannot fire.
- The small build's ``isolation`` passed in two states, but its ratio was 0.912 against 0.908
  in four, so it keeps the four-state start. ``shared_port_loads``,
  ``shared_drop_generation``, ``shared_restore_unaligned`` and ``shared_restore_regulated``
  passed in two states with figures other than those of ``doc/results.rst`` (the dropped load
  reads answered after 575 clocks against 507, 72 and 54 restore reads against 56), and keep
  the four-state start until it is known whether the start state or a later change of the RTL
  moved them.
- ``fill_rate`` keeps the whole fill scene. A trial of the test on the scene's upper left
  128x128 pixels measured 6.21 pixels per clock on the large build and 3.32 on the small,
  because the cold texture lines of the first tiles weigh more in a shorter window.
- ``.ci/run`` does not run coverage yet. The parts of ``make coverage`` took about 2,820 s of
  CPU on a machine with a load of about 20 on 8 cores: 1,787 s for the small chip model (126 s
  Verilator, 1,661 s compile, 6.6 GB peak), 131 s for the tile buffer bench (built with
  ``--unroll-stmts 64``, and not measured with the target's own options) and 901 s for the
  ten runs. That is over the 2,500 s we aimed at. The same chip model took 1,181 s on a
  quieter machine before.

Weaknesses
==========

- A restore reads at about a third of the bus rate at 256 clocks of read latency, because the
  memory port gives the tile buffer's load client a 4 KiB response buffer and a burst takes
  its beats at issue. A 16 KiB buffer for that client took a restore's reads from 3,281 to 1,569
  clocks on the large build and from 4,193 to 2,873 on the small (a probe in a copy of
  ``shared_restore_unaligned``), but it made ``shared_port_loads`` (both builds) and
  ``regulator_reset`` (small build) fail in ``make test``, and it was taken out again.
- ``preempt_frequent`` on the small build (seed 2, two-state start) took 381,271 clocks beside
  the priority passes against its bound of 391,594 (97%), in 381 doorbells, where 236,641
  clocks were measured before. It passes with little margin (its list entry run with
  ``tools/sim_tests.sh``).
- ``drain_regulated`` bounds the time from the stop to the save's last beat by the texture
  lines and quads that the drain carried, and that bound is loose. With the memory port's
  exempt input forced low the run still met it, and only its check of each exempt read's
  wait at the port failed. That check is the one that catches a held drain.
- ``save_regulated`` bounds only the drain and the save against the preemption cost. On the
  small build they took 3,831 clocks, and a restore at the full rate adds 2,064 clocks. The
  restore and the waiting are not measured.
- A restart throws away the first attempt's work and repeats its reads. The restarted tile is
  protected until its ``raster_done``, which prevents a livelock under frequent doorbells but
  can hold a priority tile back for a whole tile of a slow context. Any test that checks
  QUAD_COUNT or TEXEL_COUNT exactly for a context without a save area beside a priority
  context will disagree, as Preemption allows.
- A next tile that moves to the other slot reads its table entry and stream again. A next
  tile granted to a non-priority context before a priority doorbell is still taken back.
- A tile without priority waits in PREPARE until tile fetch holds its stream, 120 records of
  a longer one, and holds its slot meanwhile. A tile that is protected after a drop, a save or
  a restart cannot be dropped while it waits. A stream longer than 120 records can still hold
  the feed at its context's token rate once it is fed.
- Tile fetch keeps one dropped job's stream reads apart per slot. A second drop of the slot
  while they are in flight makes its next job wait for them, at their context's token rate.
- Tile fetch reads table entries in grant order, so a job whose table line waits for its
  context's tokens delays the entry of the next job of another context. Passing such a job was
  tried and raised ``isolation`` on the large build from 0.918 to 0.963, but the job choice in
  front of the line compares and the request grant missed the unit's synthesis by 132 ps, so
  it was left out. Keeping the chosen job in registers, as the single head job is now, should
  remove that path.
- A tile of another context waits behind an older tile held for its previous pass, unless the
  older tile waits on it or it has priority. This costs some time between passes.
- ``sched_fairness`` and ``sched_weights_small`` start their 64-grant windows one round after
  every context has been granted once. A context whose next pass is still being fetched is not
  eligible and keeps its credit (Scheduling), and eligibility is not visible at the ports, so
  the test cannot tell such a legal shift from a wrong grant.
- The scheduler holds each open pass once, in a record of three passes per context, because a
  context's waiting tiles and its tile iterator can belong to three different open passes. It
  has 8,998 registers, and its waiting-tile store holds three tiles per context. Pass sequence
  numbers count modulo 3, and a tile in STORE can carry the number of an ended pass that a
  younger pass reuses. That tile is never compared again, which a comment states and no
  assertion checks.
- The memory port reserves a 4 KiB response buffer per read client and a 4 KiB write buffer
  per write client and context, and the tile buffer has one store engine per bank. Both are a
  large share of the block's area. The write path still handles requests longer than its
  buffer, which no client may now make. The 4 KiB request limit is checked by assertions only.
- The tile buffer's wait for old load reads, once a slot's generation has gone round, is bounded
  in words only ("memory latency and the port's queues"), and no test measures it.
  ``shared_drop_generation`` passes when dropped reads are answered promptly, so on the present
  RTL it does not reach the wrap. The unit test ``tb_chr_tile_buf`` does.
- The texture cache lets at most four steps of other contexts pass a ready head step. This
  raised ``isolation_tex_age``'s mean on the large build by about 15 clocks in both phases.
  ``isolation_tex_age`` reaches the cache's age pause on the large build only, because the
  small build's two contexts leave no third to flood the unit.
- With MISS_SHARE at its reset value of 64, the contexts share every miss entry, so one
  context's misses can fill a bank. Isolation of the miss entries needs shares in multiples of
  4 that add up to 64 or less. The descriptor client's room check is never exercised at the
  top, because each context has at most one descriptor read outstanding.
- Unit synthesis results move by a few hundred ps between runs of nearly the same RTL,
  because the synthesis tool spends spare time on area, so small margins are not a guarantee.
  The FP16 filter's texel weight product moved from -51.3 ps to +340.9 ps on the large build
  when only the tag stage had changed. A regrouping of its operands gave +50.9 ps on the large
  build and -152.3 ps on the small, against +270.1 ps and +368.4 ps without it.
- One context's descriptor fill can wait a few clocks per level for another context's level
  walk, which the fills share.
- The clear of a slot's HiZ bounds for an RGBA16F half job clears all 16 blocks. The blocks of
  the other half are never queried by that job, so no result depends on it.
- The probe positions of anisotropic filtering are not saturated to the signed 32-bit range
  when a coordinate lies near its end. The specification does not state the rule.
- ``chr_cmd`` has one ring read in flight per context, so a ring full of NOPs advances at one
  entry per memory round trip.
- QUAD_COUNT depends on timing: an early-state quad behind a pending late quad becomes late, and
  HiZ may reject late quads. The reference model returns a range for it.
- A quad quota or scheduler configuration written while the block runs takes effect a few
  clocks later, because those fields are registered at the units' inputs.
- The ROP writes in stage 10, so a blend to a word waits while an older access to it is within
  six stages.
- The ordering proof of ``chr_order`` is bounded at 14 steps on a scoreboard of 4 entries. It
  reaches tag reuse (a tag issued again at step 11 and a retirement after it at step 12), but
  not the retirement of the reused quad, and an induction proof did not converge in 30
  minutes. Its cover task took 478 s of its 600 s limit at a load of about 30.
- ``preempt_grant_order`` takes its scene from the shared random preemption set-up, at the
  seed that once deadlocked the scheduler with both slots in PREPARE. It was not run on the
  earlier RTL that hung, and a change to the shared set-up now moves its scene too.
- ``preempt_hiz_record`` compares the saved HiZ bounds with the model's after sorting both,
  because the specification does not say how ``quad_block`` numbers the blocks of a tile. It
  kills m42 only at some seeds, because that fault shows only where updates of different
  depths reach one block in the same clock before a cut: on the present RTL seeds 4 and 6 kill
  it, seeds 2 and 7 do not, and the others were not run (``tools/mutants.sh`` on a table of
  those four rows). m42's row runs seed 4. Any change to the preemption timing can move it.
- ``closure_fault_pairs`` kills m29 only at some seeds, because that fault loses a context's
  fault record only where another context's fault is held in the same clocks. On the present
  RTL seeds 2 to 7 kill it and seeds 1 and 8 do not, so m29's row runs seed 2. The
  restructured memory port queue moved the fault times, and seed 1 killed it before.
- ``preempt_drop_prepare`` never saw a load request offered before a drop and accepted after
  it, so that branch of its check is not exercised.
- The shared client tests use a worst-wait bound of 64 clocks over the solo run at the memory
  port's clients, which the specification does not give. Waits inside a client, before its
  first offer, are caught only by the room rule, and pass times there are reported, not
  checked.
- The cover points are checked over the runs of ``dv/cov/runs.list`` only. Coverage
  exclusions are by line number and the run list was picked on the RTL of commit 3f24ac1, so
  both drift when the RTL or the tests change (``dv/cov/pick_runs.py`` picks the list again).
- Verilator 5.052 keeps the first of two nonblocking writes to one variable in the time step
  in which a clock edge resumed the process, where the language keeps the last. A bench that
  clears a valid after a clock and sets it again for the next transfer loses that transfer in
  Verilator only. ``tb_chr_tile_buf`` and ``tb_chr_rop`` failed in Verilator for this reason
  and now write each valid once a clock. The other unit benches were not searched for the
  pattern.
- The port clock of a unit's layout has one latency for both corners, the soonest and the last
  arrival of the slow corner's tree, so the fast corner's port paths are held to a tree about
  half as late as that. Hold repair pads them, and 42,361 of chr_zs's 109,251 cells and 88,341
  of chr_order's 346,516 are hold buffers (``make pnr-unit``). A timing mode per corner would
  give each corner its own latency.
- The layout's RAM macro libraries have one corner, so RAM timing is the same at both corners.
- A unit's pins that are block ports are laid out with the whole 1,510 ps that the block's
  constraints leave inside the block (``doc/results.rst``). The top's wire from the block's pin
  to the unit's pin gets no share of it, so the block's floorplan must put these units at the
  edge beside their ports, or those paths miss by the wire's delay. Their port clock also
  follows the unit's clock tree, as for the pins between units, while ``syn/chr_rbe.sdc`` gives
  the block's port delays against ``core_clk`` with no latency. No layout of the whole block
  has been made, so neither has been measured.
- RAMs of type fakeregfile_128x64 are routed against a copy of the platform's abstract whose M4
  supply straps keep 0.072 um from the signal pins (``doc/results.rst``). The platform's own
  abstract breaks that rule at its pins, so a RAM built to it would need the same change.
  The fast corner's hold margins are thin (9.6 ps on chr_mem_port, 10.5 ps on chr_hiz).
- ``tools/mutants.sh`` copies ``rtl/`` for each row but compiles the testbench as it stands,
  so editing the testbench during ``make mutants`` changes what runs.
- Mutant m43, which puts m22's subtract on the count of a lookup's allocations in the split
  texture tag stage, survives and is waived. That count is two bits wide and wraps, so the
  fault never lets a context exceed its miss share. It only lowers the allocations of one
  lookup to one when two or three entries of the share are left, and the lookup takes the
  rest on later turns. Only timing changes, and the specification gives no figure that bounds
  it, so no test at the ports can fail on it, and it is not equivalent, so no proof can be
  given. It survived the texture cache unit bench on both builds, four texture isolation
  tests and ``fill_rate`` (``make mutants``).
- Some simulations restart after an internal fault of the simulator (``tools/README.rst``),
  which can triple their time, and a few were seen to make no progress under a heavy load.
