============
Known issues
============

Each line is a feature not yet built, a missed target, a failing test or a weakness that we know
of, with its reason. Figures name the make target that measured them.

Not built
=========

- Preemption by a priority doorbell, the save area and restore. The rules are specified in
  ``doc/interface.rst`` (Preemption), and the tests are planned in ``doc/test_plan.rst``.
  The priority time bucket of the grant order is built.
- Regulators (token buckets). REG_RATE and REG_BURST are stored and have no effect. Requests are
  not yet queued per context at each memory-port client.
- Anisotropic filtering. A descriptor with MAX_ANISO above 1 is filtered with one probe at the
  isotropic LOD. ``texel_cnt`` is 8 bits wide, which is too narrow for 16 probes.
- Render-target formats other than RGBA8 (a pass naming another format faults with
  BAD_COMMAND), texture formats other than RGBA8 (BAD_DESC), sRGB encode, dither and FP16
  blending.

Missed targets
==============

- Clock: synthesis of the large build at the ASAP7 slow corner misses 2.6 ns by 289 ps after
  two rounds of re-pipelining (``make synth``). The failing units and paths are in
  ``doc/results.rst``. Placement and routing (``make pnr``) and the equivalence check of the
  routed netlist are not set up yet.
- Fill rate of the large build: 6.84 pixels per clock against 7.2 (``make test``, test
  ``fill_rate``). The test stays in the suite, marked as a known failure. The small build
  reaches 3.68 against 3.6. A probe outside the suite shows the rest of the loss in the cold
  phase of the texture cache and in a hand-over bubble of about 45 to 60 clocks between tiles
  inside RASTER, while setup and the rasterizer refill for the next tile.
- Isolation and preemption targets are not measured, because preemption, regulators and the
  isolation scene are not built.

Weaknesses
==========

- A read client of the memory port that holds its ready low for more than two beats stalls the
  read data channel for every client. A write client that is late with its data holds W for
  later bursts.
- ``chr_cmd`` has one ring read in flight per context, so a ring full of NOPs advances at one
  entry per memory round trip.
- A texture descriptor miss stalls the address stage for every context until its fill and
  level walk finish.
- QUAD_COUNT depends on timing: an early-state quad behind a pending late quad becomes late, and
  HiZ may reject late quads. The reference model returns a range for it.
- Coverage misses its target: branches at 77.5% against 90% (``make coverage``, over the list
  before the review, texture and mutant tests were added). Because it misses, it is not yet
  part of CI. The CHR_COVER points are reported and not enforced.
- Mutants: m07, m16, m29 and m33 survive their tests, each with the stimulus it needs in the
  note column of ``dv/mutants/mutants.tsv``. They run outside CI. The table was run once before
  it was first committed, which the requirements do not allow.
- A quad quota or scheduler configuration written while the block runs takes effect a few
  clocks later, because those fields are registered at the units' inputs.
- The ordering proof of ``chr_order`` is bounded at 16 steps on a scoreboard of 8 entries, which
  does not reach tag reuse. Simulation covers reuse.
