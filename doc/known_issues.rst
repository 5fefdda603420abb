============
Known issues
============

Each line is a feature not yet built, a missed target, a failing test or a weakness that we know
of, with its reason. Figures name the make target that measured them.

Not built
=========

- Preemption by a priority doorbell, the save area and restore. The rules, the save area
  (SAVE_BASE, SAVE_SIZE and the record) and the error outcomes are specified in
  ``doc/interface.rst`` (Preemption, Save area), and the tests are planned in
  ``doc/test_plan.rst``. SAVE_SIZE is stored and has no effect. The memory port honours the
  ``exempt`` bit of a request, but no client sets it yet, so the exemption is not exercised at
  the top. The priority time bucket of the grant order is built.

Missed targets
==============

- Clock: synthesis of the large build at the ASAP7 slow corner misses 2.6 ns by 591 ps
  (``make synth``), in the scoreboard's coverage read, with the texture unit's probe offset and
  FP16 filter, the ROP's FP16 sum, the rasterizer, the memory port, tile fetch, chr_zs, the
  scheduler and the tile buffer's load also short. The units and paths are in
  ``doc/results.rst``. The scoreboard met the clock within 4 ps in the run before this one. Placement and routing (``make pnr``)
  and the equivalence check of the routed netlist are not set up yet.
- Fill rate of the large build: 6.75 pixels per clock against 7.2 (``make test``, test
  ``fill_rate``), down from 6.84 before the new formats, the regulators and the per-context
  memory queues went in. The cause of the drop has not been isolated. The test stays in the
  suite, marked as a known failure. The small build reaches 3.68 against 3.6. The rest of the
  loss is the cold phase of the texture cache and a hand-over bubble of about 45 to 60 clocks
  between tiles inside RASTER.
- Isolation: 0.615 on the large build and 0.634 on the small build against 0.90 (``make
  test``, test ``isolation``, a known failure on both builds). Context 0's fill pass takes
  127,509 clocks alone and 207,278 beside context 1 on the large build. Half the texture ways
  make context 0's solo fill pass about 2.9 times slower than with all ways, and context 1
  still holds memory-port clients that context 0 needs (``isolation_mem_port`` below).
- Preemption: not measured, because preemption is not built.

Failing tests
=============

These stay in ``dv/tests/tests.list`` marked ``xfail``, so that the suite reports them and CI
does not fail on them.

- ``fill_rate`` on the large build (above).
- ``isolation`` on both builds (above). A run takes about 15 minutes of simulation, far longer
  than the 5 minutes we aim for, because the solo pass with half the ways is about 127,000
  clocks on the large build and 235,000 on the small.
- ``isolation_mem_port`` on both builds. A throttled context still holds a memory-port client
  for another context: a client hands its requests and write data to the port in order, so
  once a context's two-burst queue or 4 KiB write buffer at that client is full, the client
  waits for every context. Context 1 took 255,801 clocks beside a regulated context against
  8,942 beside an idle one (small build). Review row S6 stays open for the memory port.
- ``texture_multi_context`` on the large build. Every texel return and image matches the
  model, but the test's own check that the two contexts' texture requests overlap in time
  fails, so the run no longer shows the case it was written for (review row R6). The scene
  must be changed so that the contexts texture at once with the new memory-port timing.
- ``regulator_fault`` on the large build and ``regulator_reset`` on both builds. Both check
  that no burst leaves a regulated context's bucket below zero while the context faults or is
  reset. The specification (Regulators) now lets the requests still queued for a halted
  context go without tokens, so that the halt ends in bounded time, and the design does so.
  The checks of these two tests must be changed to that rule.

Weaknesses
==========

- A regulated context issues at most one burst every second clock, because a burst is charged
  the clock after it is issued. Rates above half a bus beat per clock are therefore not reached
  with one-beat bursts.
- The memory port reserves a 4 KiB response buffer per read client and a 4 KiB write buffer
  per write client and context, which is a large share of the block's RAM.
- A texture line read that takes more than about 3,000 clocks, as it can for a context at a low
  regulator rate, trips the age assertion ``waits_below_half_range`` of
  ``chr_tex_cache_data``. AXI latency has no bound in the specification, so the age counter
  must be made safe for any wait.
- A context with more than 16 texture requests waiting for its descriptor still holds the
  texture unit's request port for every context, and descriptor fills are served one at a time
  across contexts.
- The clear of a slot's HiZ bounds for an RGBA16F half job clears all 16 blocks. The blocks of
  the other half are never queried by that job, so no result depends on it.
- The probe positions of anisotropic filtering are not saturated to the signed 32-bit range
  when a coordinate lies near its end. The specification does not state the rule.
- ``chr_cmd`` has one ring read in flight per context, so a ring full of NOPs advances at one
  entry per memory round trip.
- QUAD_COUNT depends on timing: an early-state quad behind a pending late quad becomes late, and
  HiZ may reject late quads. The reference model returns a range for it.
- Coverage misses its target: branches at 77.5% against 90% (``make coverage``, measured before
  the review, texture and mutant tests were added, and not measured since). Because it misses,
  it is not yet part of CI. The CHR_COVER points are reported and not enforced.
- Mutants: m07, m16, m29, m33 and m39 survive their tests, each with the stimulus it needs in
  the note column of ``dv/mutants/mutants.tsv``. They run outside CI. The first four were not
  run again on the present RTL. The table was run once before it was first committed, which the
  requirements do not allow.
- A quad quota or scheduler configuration written while the block runs takes effect a few
  clocks later, because those fields are registered at the units' inputs.
- The ordering proof of ``chr_order`` is bounded at 16 steps on a scoreboard of 8 entries, which
  does not reach tag reuse. Simulation covers reuse.
