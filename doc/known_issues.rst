============
Known issues
============

Each line is a missed target, a failing test or a weakness that we know of, with its reason.
Figures name the make target that measured them.

Missed targets
==============

- Clock: the small build misses 2.6 ns at the ASAP7 slow corner by 15.8 ps on the RTL of commit
  813e9d0, which differs from the present RTL only in an assertion (``make synth``, Synthesis
  in ``doc/results.rst``), 89.6 ps over 9 endpoints, all in the first depth lane's sample
  depth. The path runs from the plane base through the per-sample 3:2 step,
  a 17-bit ripple in the middle section of the offset sum (about 1.4 ns) and the depth clamp
  into the fragment stage. chr_zs has not changed since the small build met the clock on the
  RTL of commit fb0a324, and the large build meets it on the same path by 37.9 ps. Moving the
  3:2 step into the stage before, at the same latency, met the clock in a trial synthesis of
  the small build (the stage at +439.7 ps, 675 more registers), but it has not been proved
  equal or tested and is not in the RTL. Building the sum's sections with the prefix adder is
  the other way, and was not tried.
- Preemption latency, counted from the doorbell's answer to the first priority quad on quad
  dispatch: in the isolation scene the priority context's first quad comes a worst of 7,781
  and a mean of 4,339 clocks after its two doorbells on the large build, and 21,712 and
  21,437 on the small, against 6,000 (``make test``, ``isolation``, which prints the figure
  and does not check it).
  A stop leaves the victim's blocks already queued in the rasterizer's lanes (up to 16 per
  lane), and they and the drain pass chr_order at the victim's quota and texture pace. In a
  trace of the large build's worst doorbell both victim tiles were stopped within 273 clocks
  of the doorbell, but the victim's 64 quads in flight, held at its quota by texture misses,
  retired 0.0275 quads per clock, so the stopped slot freed 7,465 clocks after the doorbell.
  On the small build the priority tile was fed after 12,551 clocks and its quads then waited
  behind the other stopped slot's 12 blocks until 21,109.
  ``preempt_latency``, ``preempt_wait_restarted``, ``preempt_wait_restore``,
  ``preempt_protected_slots``, ``preempt_protected_train`` and ``preempt_restart`` meet it on
  both builds, and ``preempt_two_restores`` on the large build (``make test``, figures in
  Results). ``preempt_wait_sweep`` meets it on the large build but not on the small, and the
  three ``preempt_next`` tests miss it on both builds by far (Failing tests).
- Isolation passes its 0.90 by a small margin on both builds (``make test``, ``isolation``,
  figures in Results, Performance). By the split of the loss in the same section, which was
  measured on older RTL, most of the small build's loss was the time before context 0's first
  tile enters RASTER while context 1 holds both slots.
- Design review finding T3 is not fixed. Each slot has its own preparation engine, but a
  regulated context's tile enters RASTER before its stream is in and holds the feed, and
  ``shared_prepare_loads`` and ``shared_slot_stream`` fail (Failing tests). Feeding a slot
  only once tile fetch holds its stream, as the RTL before commit 1f79ecb did, lets
  ``shared_prepare_loads`` pass but is not used, for two reasons. It leaves a gap between
  tiles of different contexts longer than the texture latency, so that
  ``texture_fmt_two_contexts`` does not see both contexts' requests in flight together on the
  large build. It also lets a regulated context's 4 KiB store hold the slot at its token
  rate, which DRAIN and STORE do not let a priority tile preempt. With that feed
  ``shared_slot_stream`` took 51,013 clocks a pass beside context 1 against 3,039 alone on
  the large build, which was not measured again.
- ``make coverage`` runs the small build only: the twelve chip runs of ``dv/cov/runs.list``
  and ``tb_chr_tile_buf``. The large build's further instances (a second lane, a second
  texture unit, contexts 2 and 3) and its parameter values (256-bit AXI, 16x anisotropy) are
  not measured, although ``make coverage-unmeasured`` found no line, branch or cover point of
  ``rtl/`` that only the large build elaborates. A large chip model took at least 1,550 s of
  CPU and 6.3 GB to build (``make coverage`` over 93 runs of both builds, on RTL no later
  than commit d10a027, not measured again), which the CPU budget of CI does not hold.
- The target's 90% holds for the whole RTL, but on the RTL of commit bcd908c, the last one
  measured per unit, five units were below it in lines or branches (``make coverage``):
  ``chr_regs``, ``chr_rop`` and ``chr_zs`` in lines, and ``chr_order``, ``chr_rop`` and
  ``chr_tex_unit`` in branches. ``chr_dispatch`` was at exactly 90.0% of its 10 branches. The
  figures are in Results (Coverage).
- Built with Verilator's ``--unroll-stmts 64``, the large build's ``tb_chr_tile_buf`` failed
  at its first restore (a color word of the restored bank differed), so that option is not
  used. The cause was not found.
- ``preempt_frequent`` passes with little margin on the small build, where the priority passes
  hold both slots for most of the run, and its one-tile victim takes 93% of the bound of
  Preemption (Results, Performance). How much of that comes from suspension in place and how
  much from the protection rules of Preemption was not traced.
- The fourth design review (``doc/design_review.rst``) worked eleven cases by hand. The
  directed tests of ``dv/tests/test_review4.sv`` show the following (``make test``). Their 18
  runs took 989 s of CPU together, two at a time on the shared machine, on the RTL of commit
  ae64bc4.

  - R4-4: ``review4_regulated_protect`` and ``review4_regulated_store`` fail. The victim loads
    at 4 bytes per clock, and after one save its restore and its dropped tile hold both slots,
    both protected, loading from a debt of about 25 KB. The scheduler holds one protected tile
    of a context's oldest pass at a time, holds a restore back while another tile of its
    context is past PREPARE, and suspends a victim tile in place that cannot be stopped
    (Preemption), but the restores load at the victim's token rate. On the RTL of commit
    8f04ae7, not measured again, the second priority pass offered its first quad up to 16,114
    clocks after its doorbell in ``review4_regulated_protect`` and 16,067 in
    ``review4_regulated_store`` on the large build, and 14,771 and 14,246 on the small, against
    6,000.
  - R4-2: ``review4_drop_crawl`` fails on both builds. The victim is regulated to 1/256 byte
    per clock from its first load read on, and a doorbell drops its first two tiles in PREPARE.
    The priority tile takes a slot but is still in PREPARE, with no quad offered, 24,000 clocks
    after the doorbell, when the test lifts the victim's regulator (RTL of commit 5dee0dd, not
    measured again). Whether it waits at tile fetch for the dropped jobs' reads, as R4-2 has
    it, is not seen at the scheduler's ports. In ``review4_regulated_protect`` the doorbell
    after a save found both victim slots protected, so R4-2 does not arise there.
  - R4-11: ``review4_takeback_cut`` and ``preempt_late_stop`` fail on both builds. The pulse
    that takes back a waiting next tile reaches the rasterizer too, so it stops the tile in
    RASTER of that slot, whose PRIM_END has been sent and which has that next tile. In
    ``review4_takeback_cut`` 4 such stops came on each build, and 4 of them on the large build
    and 3 on the small ended in a cut (the fourth tile had nothing left). In
    ``preempt_late_stop`` one came on each build. The cut tiles were saved or restarted, and
    the images match the model. Both tests check a rule at every stop of a victim tile after
    its PRIM_END (no next tile, no tile of its context waiting to be granted again), and that a
    priority tile is never sent to a slot whose tile the rule leaves stoppable. Neither
    requires a take-back beside a tile in RASTER, since a take-back, like a move, needs its
    slot in DRAIN or STORE or stopped already (Cheonan-RBE interface, chr_ctx_sched).
    ``preempt_late_stop`` also requires that its doorbells found both cases, a tile with its
    next tile waiting and a tile without one. The stop counts above were measured on the RTL of
    commit 09c28f9, before suspension in place, and not measured again. The rule the tests
    check is stricter than Preemption. They take a stop after PRIM_END as wrong when the tile
    has any next tile or its context owes a tile, where Preemption allows the stop while the
    tile has no protected or priority next tile. A fail of either is therefore not a finding
    against the RTL until the tests check the rule of Preemption.
  - ``preempt_restart`` counts its stops after PRIM_END and does not require one. Its doorbells
    come at any victim tile whose PRIM_END has been sent, nearly always beside a next tile, so
    the rule does not call for a stop there. On the RTL of commit 09c28f9, not measured again,
    its stops after PRIM_END (1 on the large build, 5 on the small) were all of tiles with a
    next tile or with a tile of their context owed, which breaks the stricter rule above. The
    test passes, and only ``preempt_late_stop`` and ``review4_takeback_cut`` fail on such a
    stop.
  - R4-7: ``review4_texture_drain`` fails on the large build. The victim textures every pixel
    with 16 probes on two levels, and the priority passes offered their first quads 13,666 and
    12,672 clocks after their doorbells, against 6,000. The stopped tiles had no triangle left,
    so nothing was saved, and the wait was their drain of textured quads and their stores. The
    small build, with 4 probes, met the target (5,260 and 4,370 clocks). These figures are of
    the RTL of commit 5dee0dd and were not measured again.
  - R4-5, R4-6 and R4-8 pass their tests (``review4_restore_starve``, ``review4_halt_loads``,
    ``review4_halt_fetch``, ``review4_restore_rate``), and R4-6 does not occur in the RTL, which
    holds a halted slot's release until its reads are back (``doc/design_review.rst``).
  - R4-1 and R4-3 do not apply to the RTL (``doc/design_review.rst``). R4-9 and R4-10 have no
    test, because the specification gives no expected value: its token rule and its window
    bound disagree for a window that starts in debt (R4-9), and the preemption target is not
    stated for a priority context whose bucket is empty (R4-10).

Failing tests
=============

These stay in ``dv/tests/tests.list`` marked ``xfail``, so that the suite reports them and CI
does not fail on them.

- ``texture_fmt_two_contexts`` on both builds: the two contexts' texture requests did not
  overlap. Whether they overlap depends on which context's pass is ready first and on how long
  the other's first tile waits in PREPARE, and so on the random draws of the models as well as
  on the scene. On the large build the test passed at seeds 1, 2 and 3 of seeds 1 to 6 on the
  testbench before commit 76ade8f, which changed only those draws, and at seed 5 alone on the
  testbench of commit b222162. Neither was measured again. On the testbench of commit eda9ed8
  the small build's run at its listed seed passes and the large build's fails (``make test``).
  The specification does not require the contexts' texture work to overlap, and the test's
  scene does not force it.

- ``shared_tex_lines`` on both builds. Context 0's texture misses beside a context regulated to
  1 byte per clock take about three times as long as alone (Results, Regulators). Both contexts
  keep MISS_SHARE at its reset value of 64 and all their misses fall in one cache bank, so the
  regulated context can hold that bank's 16 entries. With MISS_SHARE 32 each the test met its
  bounds in a trial run. Whether isolation of the miss entries is owed without partitioned miss
  shares is not stated.
- ``shared_prepare_loads`` on both builds: context 1 prepared no tile beside context 0 and its
  pass 2 did not end within the test's limit (43,660 clocks on the large build, on the RTL of
  commit cc61fb0), with both slots in PREPARE. It passed on both builds with a feed of a slot
  only once tile fetch held its stream, which the RTL does not have (T3, above).
- ``shared_slot_stream`` on both builds: design review finding T3 (above). Besides its
  throughput, the test requires that context 1 never issues a burst without tokens and that
  its QUAD_COUNT matches the model exactly, so neither a stop of context 1's tile nor an
  exempt store can make it pass.
- ``shared_port_fetch`` on both builds. Context 1 has no save area, so its fed tiles are
  stopped and restarted, and their table and stream are read again. Context 0 waits longer
  at tile fetch beside it (Results, Regulators), and on the small build its worst wait was
  346 clocks against 257 alone (RTL of commit ca0b35e). The test takes context 1's
  QUAD_COUNT and TEXEL_COUNT up to twice the model's, as Preemption allows for restarted
  tiles, and those checks pass.

- ``review4_regulated_protect`` and ``review4_regulated_store`` on both builds: design review
  finding R4-4 (above).
- ``review4_takeback_cut`` and ``preempt_late_stop`` on both builds: design review finding
  R4-11 (above).
- ``review4_texture_drain`` on the large build: design review finding R4-7 (above).
- ``review4_drop_crawl`` on both builds: design review finding R4-2 (above).
- ``preempt_wait_sweep`` on the small build misses the same target in one of its 16 doorbells
  (``make test``). Its victim passes are of 2x1 tiles of 3 layers. The second doorbell rung 300
  clocks after the first one's answer waited 6,523 clocks with a save area. That includes the
  rest of the priority context's first pass, since a pass waits for the previous pass of its
  context (Passes and tiles). The other 15 doorbells waited 1,167 to 4,438 clocks, and the
  large build met the target in all 16 (Results, Performance). Images, counters and pass ends
  match the model, and no victim tile was restarted twice. In a trace, about 2,390 clocks of
  the 6,523 are the wait for the previous priority pass to end, and about 3,470 are the
  victim's stop, drain and save. The rest comes from the doorbell before it. There the
  priority tile waited as the next tile of a stopped slot while the victim's tile in the other
  slot, which could not be stopped because its context was saving a tile, rasterized 17 more
  blocks ahead of it for 628 clocks. Suspension covers a priority next tile only in the slot
  fed last. A scheduler that also suspended that tile met the target in the sweep (worst 5,930
  clocks) in a trial, but ``preempt_late_z`` failed on the large build with it, and it is not
  in the RTL.

- ``preempt_next_open``, ``preempt_next_saved`` and ``preempt_next_protected`` on both builds.
  The victim's tile of 16 full-tile layers at a QUAD_QUOTA of 64 is in RASTER after its
  PRIM_END, with most of its triangles still queued in setup and the rasterizer, and the next
  tile of its slot, of the victim's second pass, has been granted and its stream read. The
  doorbell drops the victim's tile in PREPARE in the other slot, and the priority tile takes
  that slot and is fed at once, behind the queued triangles. The tile in RASTER is neither
  stopped nor suspended. A stop of a tile whose PRIM_END has been sent is allowed only while no
  slot is free, which the drop ends, and a suspension is not made while the slot has a next
  tile, because tile fetch keeps one job per slot. That job is the next tile's by then, so the
  pulse would drop it and the suspended tile could not be resumed there. The first priority
  quad came 23,063, 22,293 and 22,214 clocks after the doorbell on the large build and 21,896,
  21,953 and 21,985 on the small (``make test``), against 6,000. In ``preempt_next_protected``
  that was its first doorbell, and the state its second doorbell needs (a tile after its
  PRIM_END whose next tile is protected) was not reached. Taking the next tile back with the
  suspension, as a stop does, also needs the suspended tile's job sent to tile fetch again from
  its resume point, which the scheduler does not do.

- ``shared_restore_time`` on both builds: a restore's reads at 256 clocks of read latency take
  longer than the save or restore figure of Preemption plus 400 clocks of latency (``make
  test``, figures in Results, Performance). Tile fetch reads the restored tile's stream at the
  same time, and reads of one context return in order on its AXI ID, so the stream's beats
  come back among the restore's. Counting them, the bus returned a beat every clock after the
  first read's latency, and ``shared_restore_bus``, which adds them to the bound, passes. The
  figure of Preemption does not allow for the stream.

CI time
=======

We aim at about 6,500 s of CPU for ``.ci/run`` without coverage, so that CI with coverage fits
two cores well inside its 120 minutes. That is not met. On a clean clone of commit eda9ed8
with an empty HOME, ``.ci/run`` took 2,104 s of wall time and 10,920 s of CPU (user and
system seconds from ``/usr/bin/time``) on the shared 8-core machine, with no other heavy work
running. That is about 91 minutes on two cores kept busy, and 9,299 s without coverage.

================== ============== ==============================================
step               CPU            measured
================== ============== ==============================================
``make test``      8,494 s        the 405 runs' own user and system seconds
``make coverage``  1,621 s        960 s to build the two models, 661 s of runs
lint, elab, proofs 805 s          the rest of the whole run
and mutants
================== ============== ==============================================

- The same runs took 354 s of CPU at a load of about 10 and 505 s at 24 in an earlier
  measurement, so a figure taken at one load does not compare with one taken at another.
  ``.ci/run`` was not measured pinned to two cores.
- ``make mutants`` takes the passed runs of ``make test`` as the baselines of its rows, and
  ``.ci/run`` runs ``make test`` first for that. m29, m42 and m46 name
  ``mutants_fault_pairs``, ``mutants_hiz_fold`` and ``preempt_protected_slots`` at the seeds
  of the list, so their baselines come from there too. A mutant's run ends at its first
  error.
- m08 and m37 are killed only by the testbench's cycle watchdog, so they run for their test's
  whole budget (119,200 and 124,560 clocks) and are the longest rows. ``format_fp16_late``
  also kills m37, but its budget is 390,480 clocks and its run was not shorter, so the row
  keeps ``format_blend_fp16``.
- What remains of ``make test`` is the design's simulation and the simulator's start of about
  4.5 s of CPU a run over 339 top-level runs. Running several tests of one build and seed
  in one simulation (``+test=NAME,NAME``, which the testbench supports) would save most of the
  starts, but it changes the list's runs and the state in which each test begins, and it was
  not tried. The testbench costs little.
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
- ``make coverage`` took 1,471 s of CPU and 20 minutes of wall time in a fresh clone of commit
  bcd908c with two jobs, at a load of about 25 on 8 cores, and 1,549 s before at a load of
  1 to 10 (``doc/results.rst``). Its compile of the small chip model took 727 s in one run and
  926 s in the next at the same load, so its CPU figure scatters by about a quarter on the
  shared machine. Keeping the register access tasks apart from their callers took the
  testbench's dispatcher from 390 to 297 s of CPU, compiled alone, and the 2,000 s we aimed at
  holds on these figures, but the whole target was not measured on an idle machine.
  The chip model peaks at 6.3 GB, which a 2-core CI machine must hold. Three further cuts
  were tried and not kept. Clang 14 needed 18.8 GB for the testbench's dispatcher and was
  stopped by the kernel. GCC's ``-Og`` compiled one group of the model 23% faster than
  ``-O1``, but its run speed was not measured. Keeping ``render_execute`` and
  ``render_check_context`` apart from their callers too shrank the dispatcher from 53.2 to
  41.9 MB of C++ in a trial, but the render tests were left as they are.
- ``mutants_hiz_fold`` and ``mutants_fault_pairs`` add four runs to ``make test``. They took
  64.8 s and 46.0 s (large and small build) and 26.2 s and 9.7 s of CPU, two at a time with
  ``tools/sim_tests.sh`` on the shared machine.
- ``preempt_late_stop`` and ``preempt_wait_sweep`` add four runs to that group. Two at a
  time at a load of about 22 on 8 cores they took 44 and 32 s of CPU (``preempt_late_stop``,
  large and small build) and 75 and 58 s (``preempt_wait_sweep``). The large build's sweep
  took 50 s at a lower load, so it stays near the 60 s we allow it only while the machine is
  not crowded. Their wall seconds in ``tests.weights`` were measured at the load of 22.

Weaknesses
==========

- Layout (``make pnr``): each unit of the top is laid out alone, and chr_tex_unit as its three
  parts (``doc/results.rst``). Every unit meets setup and hold at both corners with no router
  DRC fault, no unrouted net and a proof of equivalence, chr_rop by parts, on the RTL of
  commit 0694852, chr_ctx_sched on that of 0dcd904 and chr_tile_buf on that of a027cb4, which
  differ in ``rtl/`` only in the scheduler. These weaknesses remain:

  - chr_tile_buf's proof of equivalence peaks at 19.0 GB and gives no answer under a cap of
    8 or 14 GB (``make pnr-unit UNIT=chr_tile_buf``, ``PNR_EQ_RSS_GB``), so it needs nearly all
    of a 24 GB machine.
  - The texture unit as a whole is neither timed nor routed, so the wires between its three
    parts are checked only against the budget between two units.
  - chr_rop's parts are proved on the synthesized netlist, and the routed netlist against that
    netlist, not against the RTL directly.
  - Hold margins are thin in places. chr_mem_port has 5.9 ps at the slow corner, and chr_order
    7.8 ps and chr_tex_cache 10.9 ps at the fast one.
- The tile buffer's load client holds at most 32 bursts in flight at the memory port. A color
  row of 32 RGBA8 pixels is a burst of 4 beats on the large build, so color loads keep at most
  128 beats in flight there and read below the bus rate once the read latency passes about 128
  clocks. The limit is needed because short color reads otherwise stand in the memory's
  queue, and ``shared_port_loads`` failed its mean-wait check on the small build in a trial
  without it (406.2 clocks beside the flood against 397.2 alone, with 8 allowed). With the
  limit it passes that check with little margin (370.6 against 367.9), because context 1's
  dropped reads, issued just before context 0's pass starts, add 34 clocks to each of context
  0's first 32 reads.
- The load buffer covers 256 clocks of read latency at one beat per clock. Between 256 and the
  400 clocks of Preemption a restore reads more slowly than the bus rate, which was not
  measured.
- Preemption says that a doorbell preempts every non-priority tile that holds a slot, but the
  tests check only the slot that the priority tile is sent to. Run with color and depth
  loaded in every round and 4 layers (seed 1, large build), ``preempt_wait_sweep`` saw a
  priority tile sent four times to a victim slot in DRAIN or STORE while the victim's other
  tile, in RASTER after its PRIM_END with no next tile and no tile owed, went on, and none
  of its 10 drops of a tile in PREPARE came with a stop of a victim tile in RASTER. Whether
  every such tile must stop, or only the tile whose slot the priority tile takes, is not
  settled by the specification, so no test fails on it.
- The preemption monitor counts a waiting tile as owed by its context only once it is seen
  not to be sent again for the other slot, and a stopped tile only once its save or
  discarding store is issued. A stop after PRIM_END in those few clocks is not counted as
  breaking the rule.
- ``drain_regulated`` bounds the time from the stop to the save's last beat by the texture
  lines and quads that the drain carried, and that bound is loose. With the memory port's
  exempt input forced low the run still met it, and only its check of each exempt read's
  wait at the port failed. That check is the one that catches a held drain.
- ``save_regulated`` bounds only the drain and the save against the preemption cost. On the
  small build they took 3,831 clocks on the RTL of commit ca0b35e, not measured again, and a
  restore at the full rate adds 2,064 clocks. The restore and the waiting are not measured.
- A restart throws away the first attempt's work and repeats its reads. The restarted tile is
  protected until its ``raster_done`` and is suspended, not stopped, for a priority tile, which
  prevents a livelock under frequent doorbells. Until then no dropped, saved or restarted tile
  of any context is granted, so the other victims' taken-back tiles wait for it. Any test that
  checks QUAD_COUNT or TEXEL_COUNT exactly for a context without a save area beside a priority
  context will disagree, as Preemption allows.
- ``preempt_latency`` and the ``review4_*`` tests measure their latency on a random one-tile
  priority pass. By the reference model 175 of 2,000 such passes give no quad (every triangle
  off the tile, culled, scissored or failing its depth or stencil test), and a doorbell
  without a priority quad measures no latency and fails its test. At seeds 1 to 7 the model
  gives no quad for 8 runs of these tests, among them ``preempt_latency`` at the small
  build's listed seed 2, which passes only because HiZ leaves some quads. A change of the
  simulator's random stream can move a listed run onto such a draw. ``preempt_restart`` ends
  its priority pass with a triangle that no test removes and checks that the model gives it a
  quad. The other tests were left as they are.
- A next tile that moves to the other slot reads its table entry and stream again. A next
  tile granted to a non-priority context before a priority doorbell is taken back.
- Tile fetch signals no drop to the memory port. A dropped job closes only once its stream
  reads are back, and the slot takes no next job before that, so those reads can hold the
  slot's next job (R4-2).
- Tile fetch reads table entries in grant order, so a job whose table line waits for its
  context's tokens delays the entry of the next job of another context. Letting a later job
  pass such a job gave ``isolation`` 0.963 on the large build against 0.918 without it, on
  the RTL of commit 8a02d65 and not measured again, but the job choice in front of the line
  compares and the request grant missed the unit's synthesis by 132 ps, so it is not used.
  Keeping the chosen job in registers, as the single head job is, should remove that path.
- A tile of another context waits behind an older tile held for its previous pass, unless the
  older tile waits on it or it has priority. This costs some time between passes.
- ``sched_fairness`` and ``sched_weights_small`` start their 64-grant windows one round after
  every context has been granted once. A context whose next pass is still being fetched is not
  eligible and keeps its credit (Scheduling), and eligibility is not visible at the ports, so
  the test cannot tell such a legal shift from a wrong grant.
- The scheduler holds each open pass once, in a record of three passes per context, because a
  context's waiting tiles and its tile iterator can belong to three different open passes. It
  had 8,998 registers in unit synthesis on the RTL of commit ca0b35e, and its waiting-tile
  store holds three tiles per context. Pass sequence numbers count modulo 3, and a tile in
  STORE can carry the number of an ended pass that a younger pass reuses. That tile is never
  compared again, which a comment states and no assertion checks.
- The memory port reserves a 4 KiB response buffer per read client (the tile buffer's loads
  256 beats more) and a 4 KiB write buffer per write client and context, and the tile buffer
  has one store engine per bank. Both are a large share of the block's area. By the RAM table
  of ``chr_ram_pkg`` the larger load buffer takes 10 more RAMs on the large build and 6 on the
  small. The unit synthesis figures of chr_mem_port in ``doc/results.rst`` were taken with the
  4 KiB load buffer and have not been measured again, and its layout is of the present RTL
  (Layout). The write path handles
  requests longer than its buffer, which no client may make. The 4 KiB request limit is
  checked by assertions only.
- The tile buffer's wait for old load reads, once a slot's generation has gone round, is bounded
  in words only ("memory latency and the port's queues"), and no test measures it.
  ``shared_drop_generation`` passes when dropped reads are answered promptly, so on the present
  RTL it does not reach the wrap. The unit test ``tb_chr_tile_buf`` does.
- The texture cache lets at most four steps of other contexts pass a ready head step. This
  added about 15 clocks to ``isolation_tex_age``'s mean on the large build in both phases, on
  the RTL of commit ca0b35e, and was not measured again.
  ``isolation_tex_age`` reaches the cache's age pause on the large build only, because the
  small build's two contexts leave no third to flood the unit.
- With MISS_SHARE at its reset value of 64, the contexts share every miss entry, so one
  context's misses can fill a bank. Isolation of the miss entries needs shares in multiples of
  4 that add up to 64 or less. The descriptor client's room check is never exercised at the
  top, because each context has at most one descriptor read outstanding.
- Unit synthesis gives every pin between units 300 ps, so a path that spends most of the clock
  on both sides of a boundary is seen only in whole-block synthesis. The scheduler's
  ``prep_drop_o`` comes from about 1.2 ns of logic (+1,033.8 ps at the port in ``make
  synth-unit UNIT=chr_ctx_sched BUILD=small`` on the RTL of commit 7617cb7, not measured
  again), and the tile buffer's preparation engines use it in the clock it arrives, to stop
  their reads, writes and done.
- Unit synthesis results move by a few hundred ps between runs of nearly the same RTL,
  because the synthesis tool spends spare time on area, so small margins are not a guarantee.
  The FP16 filter's texel weight product moved from -51.3 ps to +340.9 ps on the large build
  in two runs where only the tag stage differed (recorded in commit 6c3f103).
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
  seed that deadlocked an earlier scheduler with both slots in PREPARE. It was never run on
  the RTL that deadlocked, so it is not shown to catch that fault, and a change to the shared
  set-up moves its scene.
- ``preempt_hiz_record`` compares the saved HiZ bounds with the model's after sorting both,
  because the specification does not say how ``quad_block`` numbers the blocks of a tile, and
  so does ``mutants_hiz_fold``. A fault that exchanged the bounds of two blocks of one tile
  would pass both.
- ``mutants_hiz_fold`` pairs the quads of the two lanes in one block only while the lanes run
  in step, so it sets the shader model's dispatch ready to 100%. It killed m42 at seeds 1, 2,
  3, 5 and 7 of the large build on the RTL of commit 7a3dde7 (``tools/mutants.sh`` on a table
  of those rows). The small build has one lane, so there it checks the bounds without that
  pairing, and m42 was not run against it.
- ``closure_fault_pairs`` kills m29 only at some seeds (2 to 7, not 1 and 8), because that
  fault loses a context's fault record only where another context's fault is held in the same
  clocks, and the test draws its doorbell order at random. ``mutants_fault_pairs`` rings the
  doorbells in context order and steps the read latency over 24 values for each of the two ways
  to share the causes, and killed m29 at seeds 1, 2, 3 and 8 of the large build on the RTL of
  commit e4c69e1 (``tools/mutants.sh`` on tables of those rows). Whether every offset between
  the faults is reached depends on the doorbells' spacing on the register bus, which the test
  does not measure.
- The directed cases of runs 3, 4 and 6 of the ordering model (``doc/ordering_model.rst``,
  Directed cases) are not written as tests.
- ``preempt_drop_prepare`` never saw a load request offered before a drop and accepted after
  it, so that branch of its check is not exercised.
- The shared client tests use a worst-wait bound of 64 clocks over the solo run at the memory
  port's clients, which the specification does not give. Waits inside a client, before its
  first offer, are caught only by the room rule, and pass times there are reported, not
  checked.
- The cover points are checked over the runs of ``dv/cov/runs.list`` only, and that list was
  picked on the RTL of commit 3f24ac1. It drifts when the RTL or the tests change
  (``dv/cov/pick_runs.py`` picks the list again). The two ROP points that need two accesses
  to meet in the pipeline are the most sensitive, so their runs were chosen on the RTL of
  commit 1f35c52. There ``chr_rop.wide_second_wait`` is hit by ``format_fp16_late`` on the
  small build at seed 1 but not at seed 6, nor by ``format_blend_fp16`` at seeds 1, 2, 3 and
  6, and ``chr_rop.forward_into_merge`` is hit by ``preempt_random`` but not by
  ``preempt_drop_prepare``. ``chr_ctx_sched.priority_next_tile_moved`` is hit by
  ``preempt_random`` on the small build at seeds 1, 3 and 4 but not at seed 2, nor by
  ``preempt_restart`` at seeds 1, 2 and 3, on the RTL of commit 0dcd904, because a priority
  tile never waits as the next tile of a restarted tile. The seed 1 run of
  ``format_fp16_late`` and the seed 4 run of ``preempt_random`` are not in ``make test``'s
  list.
- A coverage exclusion is placed by the text of its first line and a digest of its lines, so
  an edit inside an excluded span makes it stale and fails ``make coverage`` until its row
  is made again (``cov_report.py --anchor``). An edit that leaves the span's text as it was
  but changes what it means, through a parameter or a macro, is not seen.
- In ``dv/tb/chr_test_list.svh`` the review4 test names are read into the list of all test
  names and then overwritten, so ``+test=all`` and ``+test=review4*`` select none of the
  review4 tests. A run by exact name is not affected.
- Verilator 5.052 keeps the first of two nonblocking writes to one variable in the time step in
  which a clock edge resumed the process, where the language keeps the last. A bench that
  clears a valid after a clock and sets it again for the next transfer loses that transfer in
  Verilator only. ``tb_chr_tile_buf`` and ``tb_chr_rop`` write each valid once a clock to avoid
  it. The other unit benches were not searched for the pattern.
- The port clock of a unit's layout has one latency for both corners, the soonest and the last
  arrival of the slow corner's tree, so the fast corner's port paths are held to a tree about
  half as late as that. Hold repair pads them, so that 34,795 of chr_zs's 101,719 cells are
  hold buffers, and hold repair added 102,639 of chr_order's 363,499 (``make pnr-unit``, Layout
  of ``doc/results.rst``). A timing mode per corner would give each corner its own latency.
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
