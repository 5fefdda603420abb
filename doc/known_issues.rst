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

- Clock: synthesis of the large build at the ASAP7 slow corner misses 2.6 ns. The figures of
  each run are in ``doc/results.rst`` (``make synth``).
- Fill rate: 4.91 pixels per clock on the large build against 7.2, and 3.04 on the small build
  against 3.6 (``make test``, test ``fill_rate``). The test stays in the suite, marked as a known
  failure.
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
- Line and branch coverage and the formal proofs are not yet part of CI. Their targets are in
  ``dv/cov/coverage.mk`` and ``dv/formal/formal.mk``.
- The ordering proof of ``chr_order`` is bounded at 16 steps on a scoreboard of 8 entries, which
  does not reach tag reuse. Simulation covers reuse.
