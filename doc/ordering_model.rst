==============
Ordering model
==============

The per-pixel ordering protocol of chr_order, chr_zs and chr_hiz is checked by an explicit-state
model in Murphi (``dv/model/ordering.m``), run with rumur. The model follows the protocol as
the interface specification states it (Ordering rules and the unit interfaces of chr_order,
chr_zs, chr_hiz, chr_rop and chr_tile_buf). It was written without reference to the RTL, so it
checks the protocol, not an implementation of it.

Every rule firing of the model is one clock of the block. Within a clock the units read the
registered state of the previous clock, as the RTL does, and the few places where a unit must
see a value of the same clock are stated below as decisions.

What is modelled
================

We model the smallest configuration in which requests can collide: one lane, two quad positions
in one HiZ block, both tile slots and three scoreboard entries.

=================== ==========================================================================
unit                modelled behavior
=================== ==========================================================================
raster              quads in submission order, one per clock at most, with free gaps; HiZ
                    pending raise and lower counts per slot, incremented when the quad is
                    rasterized (``depth_may_raise`` and ``depth_may_lower``)
chr_order           allocation of the lowest free tag in submission order; early/late
                    decision in the same stage (late by state, or by a non-zero pending-late
                    count at the position); per-(slot, position) list with head, tail and next
                    pointers; return in any order; retirement of one list head per clock;
                    pending-late count per position; uncommitted-retirement count per slot;
                    ``slot_idle_o``
chr_zs              early stage in allocation order with a depth access before dispatch, late
                    quads passed through; late stage in retirement order with the late access;
                    one plane read and one plane write per clock for both stages and both
                    slots, with retirement traffic first; read-modify-write with a read latency
                    of ``PlaneRdLatency`` (2) and forwarding; ``ezs`` coverage (zero makes the
                    quad a no-op); ``late_done``; HiZ release on the early or the late path
chr_rop             an in-order queue of two quads that commits its oldest quad on any clock
tile buffer         one depth word per (slot, position), cleared when the slot enters RASTER
shader cores        accept every dispatch and return any quad in flight on any clock
slot sequencing     tile 0 on slot 0, tile 1 on slot 1, tile 2 on slot 0 again; DRAIN ends when
                    ``slot_idle_o`` is high, and the store reads the plane at that point
=================== ==========================================================================

Depth is abstracted to 0 to 3 with clear value 3, and each quad covers one sample. A quad has
one of five kinds.

=========== ================================================================================
kind        state and shader
=========== ================================================================================
LESS        early, LESS, Z_WRITE
ALWAYS      early, ALWAYS, Z_WRITE (may raise)
SHADER      WRITES_DEPTH, LESS, Z_WRITE; the shader returns the quad's z (may raise)
KEEP        DISCARDS, LESS, Z_WRITE; the shader keeps the sample
DROP        DISCARDS, LESS, Z_WRITE; the shader discards the sample
=========== ================================================================================

The model runs four streams as start states. The free stream is a two-quad tile on slot 0 in
which each quad takes any position, any of LESS, ALWAYS, SHADER and DROP and a depth of 1 or 2,
followed by a one-quad tile on slot 1. The three review streams are fixed and end with a
one-quad tile on slot 1 and another on slot 0, which reuses the first tile's slot.

=================== =========================================================================
stream              first tile, in submission order (position, kind, z)
=================== =========================================================================
LAST_LATE           (0, LESS, 2), (0, SHADER, 1), (1, KEEP, 0): the tile ends with two late
                    quads whose writes are still in chr_zs when the last quad leaves the
                    return buffer
DISCARD_THEN_EARLY  (1, LESS, 2), (0, KEEP, 1), (0, ALWAYS, 2): a discarding late quad L1
                    leaves the return buffer and the quad E2 behind it at the same position
                    can be allocated the next clock
FULL_SCOREBOARD     (0, LESS, 2), (0, SHADER, 1), (1, ALWAYS, 2), (0, ALWAYS, 2): the fourth
                    quad waits for a free tag, and one list holds three quads
=================== =========================================================================

Timing is left free. On every clock the model chooses whether the raster presents a quad,
which quad in the shader (if any) returns, which ready list head retires, whether the late stage
of chr_zs takes a quad (a stall models chr_rop back-pressure), and whether chr_rop commits. A
ready list head is always retired while the late channel has room, because a retirement stage
that idles with a ready head adds states but no new order.

Checks
======

=============================================== =============================================
property                                        how it is checked
=============================================== =============================================
every quad retires exactly once                 sequence number per position at retirement,
                                                retired equals submitted at the store
retirement order per position is submission     the retiring quad's sequence number is the
order                                           next one expected at its position
final depth equals the in-order result          a shadow in-order depth per (slot, position),
                                                compared with the plane at the store
no stale read                                   every early and late test compares the read
                                                data (after forwarding) with the in-order
                                                depth ahead of that quad
pending counts never underflow                  assertion at every decrement (pending-late,
                                                uncommitted, HiZ raise and lower)
pending counts are zero at slot idle            assertions when the slot leaves DRAIN
HiZ release exactly once                        each quad carries a counted flag, cleared at
                                                release and required clear at commit
slot idle never with a plane write pending      invariant: a slot in DRAIN with
                                                ``slot_idle_o`` high has no quad in chr_zs or
                                                chr_rop
no deadlock                                     rumur's stuttering check; the final state
                                                toggles a bit so that the end is not flagged
=============================================== =============================================

Each transition other than a stutter moves a quad or a tile forward, so the state graph has no
cycles apart from stutters, and the absence of stuck states means that the end of the run can
be reached from every state. Two cover properties confirm that the review timings occur: a late
write in flight while its slot holds no quad, and a quad allocated at a position the clock after
a late quad there retired.

Decisions
=========

The specification leaves the following points open. The model takes the choice below, and the
RTL must be at least as strict.

- A plane read returns the word as it was at the start of the request clock, so a write in the
  same clock is not seen. chr_zs forwards every write to the same (slot, word) that is issued
  from the request clock up to the clock the data returns.
- The write of a read-modify-write is issued in the clock its read data returns. Because there
  is one read per clock, the single write port never sees two writes in a clock, and the model
  asserts this.
- Late quads pass the early stage in their allocation place, through the same two-clock stage
  without a plane access. A late quad always reads at retirement, even when the shader discards
  every sample.
- chr_zs sends ``late_done`` for every late quad, including one that is discarded, fails the
  test or writes nothing, in the clock its write reaches the plane or would have.
- chr_zs hands a retired quad to chr_rop in the clock of its depth write, so ``commit_valid_i``
  never comes before the quad's depth write has reached the plane.
- The allocation stage reads the registered pending-late count, so a ``late_done`` in the same
  clock is seen one clock later. This can make a quad late without need, but never early.
- When the only quad of a list retires in the clock that a new quad is appended to the same
  list, the new quad becomes the head. Retirement reads the next pointer of the previous clock,
  so this case needs an explicit bypass.
- HiZ counts are released on the early path at the early test (also for a no-op) and on the
  late path at the late test (also for a fully discarded quad).

Left out
========

- Free streams of three or more quads. ``make model-deep`` checks a three-quad free stream with
  every quad at depth 1 (730,000 states, about 70 s). Longer streams are covered only by the
  fixed review streams.
- Stencil, which shares the depth word and its access pattern.
- Color values and the color plane. chr_rop is an in-order queue, so blend order equals
  retirement order, which is checked.
- Multiple samples per quad, HiZ culling and bounds, context halt and kill, QUAD_QUOTA,
  dispatch back-pressure, the second lane of the large build, and quads with Z_WRITE 0.

Results
=======

``make model`` explores 120,262 states with 378,217 rule firings in about 10 s on one thread,
and finds no error. Both cover properties are hit. The specified protocol therefore has no
counterexample in this configuration.

To show that the checks can fail, ``make model-mutants`` seeds one fault at a time and expects
the named failure. Each is found in under 5 s.

===== ========================================= ==============================================
run   seeded fault                              failure
===== ========================================= ==============================================
1     slot idle ignores uncommitted retirements slot idle with a plane write pending
2     pending-late count released when the      stale read at the early test
      entry is freed (review case R2)
3     no forwarding in chr_zs                   stale read at the early test
4     no bypass for append and retire of one    retirement out of submission order
      list in a clock
6     ``late_done`` only for a late quad that   pending-late count not zero at slot idle
      writes
===== ========================================= ==============================================

Run 5 moves early traffic ahead of retirement traffic at the plane read port. It passes, so the
priority is needed for throughput and not for correctness.

Seeded-fault cases
------------------

These are the shortest traces found, reduced to their events. Clock 1 is the clock in which
the slot enters RASTER.

**Slot idle without the uncommitted count (run 1).** Stimulus: the LAST_LATE tile. Its three
quads are allocated in clocks 3 to 5. A (LESS) is returned at clock 7, B (SHADER) and C (KEEP)
at clocks 8 and 9, and they retire at clocks 8, 9 and 10 while the late stage of chr_zs is held
until clock 10. Expected: ``slot_idle_o[0]`` stays low until chr_rop commits C. Seen: with no
quad left in the return buffer, ``slot_idle_o[0]`` is high after clock 10 while B and C have not
yet read or written the depth plane.

**Pending-late released at free (run 2).** Stimulus: the DISCARD_THEN_EARLY tile. X (position 1,
LESS, z 2) and L1 (position 0, KEEP, z 1) are allocated at clocks 3 and 4, X retires at clock 8
and L1 at clock 9, and the late stage is held from clock 8 on. E2 (position 0, ALWAYS, z 2) is
allocated at clock 10, the clock after L1 left the return buffer. Expected: E2 is late, because L1's write has not reached the plane, and
the final depth at position 0 is 2. Seen: E2 is early, its early test at clock 13 uses 3 where
the in-order value is 1, and L1 later overwrites E2's depth with 1.

**No forwarding (run 3).** Stimulus: two LESS quads with z 1 at position 0, allocated at clocks
3 and 4, which request their reads at clocks 4 and 5. Expected: the second quad's early test at
clock 7 uses the 1 that the first quad wrote at clock 6. Seen: it uses 3, because the write came
after its read request.

**Append and retire in one clock (run 4).** Stimulus: the FULL_SCOREBOARD tile. A (position 0,
LESS) retires at clock 8, the clock in which B (position 0, SHADER) is appended behind it.
Expected: B becomes the head of position 0. Seen: the list is left empty, B is never retired and
D (position 0, ALWAYS) retires first.

**late_done only on a write (run 6).** Stimulus: a LESS quad with z 1 and a DROP quad, both at
position 0. Expected: the DROP quad's pending-late count is released at its late test, clock
12. Seen: the count stays at 1 when slot 0 goes idle, so the tile on slot 0 that follows would
send all its quads at position 0 down the late path, and a later ``late_done`` could release
the count of one of its own late quads too early.

Directed cases
==============

Each case is written for the top-level testbench with one lane (small build). A shader core
stall is a hold of the return of one tag, and late-stage back-pressure is a hold of the chr_rop
input, for example by a burst of retirements at other positions.

- Run 1. One tile with three quads: quad (0,0) LESS at z 0.5, then quad (0,0) with WRITES_DEPTH
  at z 0.25, then quad (1,0) with DISCARDS that keeps every sample at z 0.1. Return the first
  quad last, so that all three retire in a burst, and stall chr_rop for 20 clocks from the first
  retirement. Expected: DRAIN ends only after the last commit, and the stored depth is 0.25 at
  quad (0,0) and 0.1 at quad (1,0). Assert that ``slot_idle_o`` is low while any plane write of
  the slot is pending.
- Run 2. One tile: quad (1,0) LESS at z 0.5, then quad (0,0) with DISCARDS that keeps every
  sample, LESS at z 0.25, then, after a gap that places its allocation one clock after the
  discarding quad retires, quad (0,0) opaque with Z_FUNC ALWAYS at z 0.5. Hold chr_rop so that
  the discarding quad's late access waits at least 4 clocks after its retirement. Expected: the
  opaque quad is allocated late, and the stored depth at (0,0) is 0.5. Repeat with gaps of 0 to
  4 clocks.
- Run 3. Two LESS quads at z 0.25 on the same quad position in consecutive clocks, both early,
  then a third at z 0.1 one clock later. Expected: the second quad fails, the third passes, and
  the stored depth is 0.1. Repeat with the same pattern on the late path (all three with
  DISCARDS, keeping every sample).
- Run 4. Quad (0,0) LESS, returned at once, and a second quad (0,0) with WRITES_DEPTH whose
  allocation is delayed by raster gaps of 0 to 6 clocks so that it meets the retirement of the
  first. Then a third quad (0,0) with ALWAYS. Expected: the three retire in submission order and
  the stored depth is the third quad's.
- Run 6. A tile whose last quad at (0,0) has DISCARDS and discards every sample, followed on the
  same slot by a tile with one quad at (0,0) with WRITES_DEPTH and one opaque LESS quad at (0,0)
  behind it. Expected: the first tile's pending-late count is zero when its slot goes idle, and
  the second tile's result equals the in-order result.

The cases of runs 1 and 2 are written, with scenes of their own, as ``review_last_late`` and
``review_discard_then_early`` (``doc/design_review.rst``, R1 and R2). The cases of runs 3, 4
and 6 have no directed test (``doc/known_issues.rst``).

Running
=======

``make model`` needs rumur (the ``rumur`` package) and a C compiler. It generates the verifier
in ``build/model``, compiles it with ``cc -O2 -mcx16``, runs it for at most 300 s and fails on
any error, on a cover property that is not hit, or on a run that does not complete.
``make model-mutants`` and ``make model-deep`` run the seeded faults and the three-quad stream.
