============
Known issues
============

Each line is a missed target, a failing test or a weakness that we know of, with its reason.
Figures name the make target that measured them.

Missed targets
==============

- Clock: the last synthesis of the whole large build at the ASAP7 slow corner missed 2.6 ns by
  300 ps (``make synth``), before the texture unit, the ROP, chr_zs and the rasterizer were
  re-pipelined. Each of those now meets the clock in unit synthesis (``make synth-unit``,
  ``doc/results.rst``), the rasterizer also together with HiZ. The whole block has not been synthesized
  again since then, so its figure is not known. Placement and routing
  (``make pnr``), the equivalence check of the routed netlist and the gate-level checks are
  not set up yet.
- Isolation on the small build: 0.886 against 0.90 (``make test``, test ``isolation``, a
  known failure there). Context 0's fill pass takes 229,033 clocks alone and 258,552 beside
  context 1. The large build now meets the target at 0.935 (125,199 and 133,882 clocks) on the
  merged RTL, where each change measured alone had left it at 0.857. Which merged change moved
  it was not traced. The loss split of the run (``+iso_split``), measured before the merge,
  put 27,444 of the small build's 30,020 extra clocks before context 0's first tile enters
  RASTER. First, context 1's tiles hold both slots while the rasterizer works through them at
  context 1's pace, because their PRIM_END was sent at once and no preemption can stop them.
  Then context 0's first tile, granted as the next tile of the slot still busy with context 1,
  holds back its second tile, which took the slot that freed first. Context 0's memory-port
  waits are the same alone and shared, and the rest is texture latency (about 3,200 clocks a
  pass). The scheduler causes have not been attempted yet. They need a priority next tile that
  moves to the slot that frees first, and a stop of a tile whose PRIM_END has been sent, which
  for a context without a save area would discard the bank and grant the tile again from its
  start. Both change Preemption in ``doc/interface.rst``.
- Preemption in the isolation scene: the priority context's first tile enters RASTER 17,167
  clocks after its doorbell on the large build, against 6,000 (``+iso_split`` of
  ``isolation``, measured before the merge), for the same two reasons. ``preempt_latency`` meets the target on both
  builds, because its victim has a save area and its tiles can be stopped.
- The bound on a victim pass under frequent priority doorbells (``doc/interface.rst``,
  Preemption) holds in ``preempt_frequent``, but loosely: 18,294 clocks against 515,019 on the
  large build and 368,802 against 781,625 on the small. Its victim triangles are followed by
  back faces that setup culls, so that tile fetch still sends the tile when a doorbell comes,
  and the test now stops, saves and restores the victim on both builds.
- Coverage was not measured on the present test list (``make coverage``). The Verilator build of
  the chip testbench takes about 5 GB in its front end and several more in its C++ compile,
  and it did not finish on the shared machine. So coverage is not yet part of CI, and its
  last figures (lines 96.0%, branches 77.5%) are of an older test list. ``make coverage`` now enforces every CHR_COVER point of the test plan.
- Mutants: m42 (HiZ) survives ``render_hiz_both``, ``review_hiz_shader_depth`` and
  ``review_hiz_stencil``. Its fault only raises a block's maximum, which stays conservative, so
  no image changes; it needs a test of the rejection itself or of the saved HiZ record. Its row
  is left out of the CI subset (``make mutants-ci``), so ``make mutants`` fails on it. m16 and
  m33 are waived with their reasons in ``dv/mutants/mutants.tsv``.

Failing tests
=============

These stay in ``dv/tests/tests.list`` marked ``xfail``, so that the suite reports them and CI
does not fail on them.

- ``isolation`` on the small build (above).
- ``preempt_drop_prepare`` on the small build. One load read of a dropped tile reached the AXI
  port 2 clocks after the drop (clock 519 against 517). Preemption lets a read that was offered
  before the drop be accepted within 4 clocks and completed (Memory port), and the test counts
  every read issued after the drop, so its check is stricter than the specification. Which
  reads the port had accepted is not visible at the ports, and the check has not been
  rewritten yet. It passed before the memory port's per-context read room moved the timing.
- ``closure_reset_busy`` on the small build. Its scene does not always reach a clock with
  quads in flight, texture misses outstanding and a half-sent write burst together, and the
  test then fails its own stimulus check. Whether it does depends on the RTL's timing: on the
  merged RTL it passes on the large build and fails on the small, and before the merge it was
  the other way round.

CI time
=======

- ``.ci/run`` took about 56 minutes on 8 cores (``doc/results.rst``), about 46 without m30's
  wall-clock limit, against the half hour we aim for, and it does not yet include coverage.
  It was not measured on 2 cores, where the same CPU time would exceed CI's 120-minute
  limit. The isolation runs (641 and 518 s) and the format runs set the end of ``make test``.

Open design review findings
===========================

- T1 to T5 of ``doc/design_review.rst`` (Third review) have no fix and no test yet: a texture
  line or descriptor client held by a context whose burst queue is full, the texture unit's
  single address stage held by a context whose step queue is full, a regulated context's tile
  entering RASTER before its stream is in, the slot generation wrapping under dropped load
  reads that wait for tokens, and a restore read larger than the port's read room.

Weaknesses
==========

- ``drain_regulated`` bounds the time from the stop to the save's last beat by the texture
  lines and quads that the drain carried, and that bound is loose. With the memory port's
  exempt input forced low the run still met it, and only its check of each exempt read's
  wait at the port failed. That check is the one that catches a held drain.
- ``save_regulated`` bounds only the drain and the save against the preemption cost. On the
  small build they took 3,657 clocks, and a restore at the full rate adds 2,064 clocks. The
  restore and the waiting are not measured.
- A next tile that moves to the other slot reads its table entry and stream again. A next
  tile granted to a non-priority context before a priority doorbell is still taken back.
- A tile of another context waits behind an older tile held for its previous pass, unless the
  older tile waits on it or it has priority. This costs some time between passes.
- ``sched_fairness`` and ``sched_weights_small`` start their 64-grant windows one round after
  every context has been granted once. A context whose next pass is still being fetched is not
  eligible and keeps its credit (Scheduling), and eligibility is not visible at the ports, so
  the test cannot tell such a legal shift from a wrong grant.
- A stop that reaches tile fetch while the fed tile's PRIM_END is already on its way to setup
  is ignored there, but the rasterizer still cuts the fully sent tile, which is then saved and
  restored. The result is correct and the save is not needed.
- The scheduler holds each open pass once, in a record of three passes per context (4,368 of
  its 8,558 flops), because a context's two waiting tiles and its tile iterator can belong to
  three different open passes. Each slot's job and next tile still hold a whole tile job
  (1,844 flops). Pass sequence numbers count modulo 3, and a tile in STORE can carry the number
  of an ended pass that a younger pass reuses. That tile is never compared again, which a
  comment states and no assertion checks.
- The memory port reserves a 4 KiB response buffer per read client and a 4 KiB write buffer
  per write client and context, and the tile buffer has one store engine per bank. Both are a
  large share of the block's area. Tile fetch's read queue is now three entries per context.
  A request that fills a context's 4 KiB write buffer waits for the previous burst's issue,
  which costs about 8 clocks per 4 KiB request.
- The texture cache serves steps with the contexts in turn, rather than oldest first, only
  when two contexts' line reads both wait beyond the cache's age window at once.
  ``isolation_tex_age`` reaches the cache's age pause on the large build only, because the
  small build's two contexts leave no third to flood the unit.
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
  six stages (five before its re-pipelining).
- The ordering proof of ``chr_order`` is bounded at 14 steps on a scoreboard of 4 entries. It
  reaches tag reuse (a tag issued again at step 11 and a retirement after it at step 12), but
  not the retirement of the reused quad, and an induction proof did not converge in 30
  minutes. Its simulation counterpart checks the order where an entry is freed, which equals
  the order at the late output only because the output queue is a FIFO.
- ``preempt_grant_order`` holds preempt_random's scene at the seed that once deadlocked the
  scheduler with both slots in PREPARE. It was not run on the earlier RTL that hung, so it is
  not shown to fail there, and the present scheduler's rule that lets a priority tile leave
  PREPARE ahead of a blocked older slot may keep it from failing on that RTL too.
- The test named for each cover point in ``doc/test_plan.rst`` was chosen from the point's
  name and has not been checked against coverage data. Three exclusions of
  ``dv/cov/exclusions.txt`` cover assertion-support code that does run in simulation.
- ``chr_setup`` is still past the 600-line limit (about 730 lines of logic).
- Unit synthesis results move by up to about 200 ps between runs of nearly the same RTL,
  because the synthesis tool spends spare time on area. A margin under about 150 ps in one run
  is not a guarantee, and chr_rop met with 1.2 ps.
- Some simulations restart after an internal fault of the simulator (``tools/README.rst``),
  which can triple their time, and a few were seen to make no progress under a heavy load.
