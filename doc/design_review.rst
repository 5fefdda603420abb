=============
Design review
=============

The plan was reviewed against the requirements by working concrete cases through it: operations
that meet on the same state, full queues, errors and resets in mid-operation, and the budgets.
Each fault below could be shown with a failing case and has been fixed in the specification.
The last column names the test or run that covers it. Where that test does not exist yet, it
says so, and the case stands in doc/known_issues.rst.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 28 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The last quad of a tile leaves the return buffer, the slot enters STORE a clock later
       and resolve reads the word while that quad's late-Z and ROP writes are still about ten
       clocks from the plane. The stored tile misses the last draw. A save races the same way.
     - data corruption
     - A per-slot count of plane writes from retirement to commit. DRAIN ends, and a save
       starts, only when it is zero.
     - ``review_last_late`` (last quads of each tile are late and blend at the first words
       resolve reads), and the chr_order unit test's slot-idle check.
   * - R2
     - A discarding quad L1 leaves the return buffer, and an opaque quad E2 at the same position
       is allocated the next clock, finds no late quad in the list, goes early and writes its
       depth before L1's late write. Strict order keeps L1's depth.
     - data corruption
     - A late quad stays pending at its position until its late depth/stencil write reaches the
       plane, after its entry is freed, and the early/late decision reads that count.
     - ``review_discard_then_early``, the chr_order unit test's directed case, and the
       ordering model (``make model``, scenario DISCARD_THEN_EARLY).
   * - R3
     - A quad needs more lines of one cache set than its context has ways (vertically adjacent
       blocks of a 1024- or 2048-wide level share a set), so the whole-quad lookup stalls or
       evicts its own line and the in-order unit stops every context.
     - hang, isolation breach
     - The set index hashes the block row into the column bits, and the tag stage works in steps
       of at most one line per set, pinned per step, so one way is enough to progress.
     - ``texture_multi_context`` (a 1024-wide level read down one block column by a context
       with one way), ``tb_chr_tex_cache`` (one and two ways) and the miss-tracker proof
       (``make formal``).
   * - R4
     - A context faults on an error response while its quad waits for a texture miss. The fill
       data is dropped, the miss entry leaks, and every quad behind it stops, of every context.
     - hang, isolation breach
     - Every response reaches its client, with zero data for a faulted context, and lines filled
       that way are not left valid.
     - ``mem_*_window_fault``, ``mem_*_axi_error``, ``fault_mid_tile`` and
       ``axi_error_mid_tile`` at the top, ``closure_tex_axi_error`` (error responses to texture
       fills while the context's quads wait for the miss, beside another context's pass) and
       ``tb_chr_tex_cache``.
   * - R5
     - An RGBA16F quad has two words but one clear flag. Its first write clears the flag and the
       second word then resolves the previous occupant's data.
     - isolation breach, data corruption
     - One clear flag per word and plane. Resolve, store and save read a flagged word as the
       clear value.
     - ``format_review_r5`` (context A renders RGBA8 in a slot, then context B renders RGBA16F
       with quads that cover only one word of their pair, in the same slot; the test fails if
       no such quad occurs) and ``tb_chr_tile_buf`` (reads of flagged words per word).
   * - R6
     - The texture unit is in order across contexts, so one context's throttled misses sit
       ahead of another context's hits for thousands of clocks.
     - target missed, cross-context stall
     - Per-context queues between tag and data stages. Returns are in order within a context and
       free across contexts.
     - ``texture_multi_context`` (a one-way context with a miss share of one beside a context
       that hits, with the two contexts texturing at once), ``isolation_tex_desc``,
       ``isolation_tex_port``, ``isolation_tex_fills``, ``isolation_tex_age`` and
       ``tb_chr_tex_cache``. The request port's ready is per context and each context has its
       own descriptor fill. The isolation run (``isolation``) meets its target on the
       large build and misses it on the small build, listed in doc/known_issues.rst.
   * - R7
     - A victim regulated to 4 bytes per clock with an empty bucket needs over 8,000 clocks to
       save 32 KiB.
     - target missed
     - Drain and save traffic of a preempted context are not throttled and are charged
       afterwards, with debt allowed.
     - ``save_regulated`` (a victim at 4 bytes per clock with an empty bucket must finish its
       drain and save within its build's preemption cost of doc/interface.rst, Preemption,
       4,000 clocks on the large build and 6,064 on the small, and its later requests wait for
       the debt) and ``drain_regulated`` (a regulated victim stopped with texture
       misses outstanding: every drain read and save write is issued within a few clocks of
       its acceptance at the memory port, and no request goes without tokens outside the
       drain and save).
   * - R8
     - A non-priority tile in PREPARE enters RASTER as soon as the preempted tile leaves it and
       holds it for thousands of clocks.
     - target missed
     - At a priority doorbell a non-priority tile in PREPARE is dropped and its slot handed over.
     - ``preempt_drop_prepare`` and ``preempt_random`` (PREPARE tiles dropped at priority
       doorbells, counted from the scheduler's ports), ``preempt_latency`` (the delay from
       the doorbell's answer to the first priority quad against the 6,000-clock target) and
       ``preempt_wait_sweep`` (the same delay for doorbells rung at each victim state seen on
       the ports, a tile loading among them).
   * - R9
     - HiZ rejects a block for a state whose shader writes a nearer depth, and skips a
       stencil-fail INCR that strict order would apply.
     - data corruption
     - No rejection for states that write shader depth or have stencil side effects on fail.
     - ``review_hiz_shader_depth`` and ``review_hiz_stencil``.
   * - R10
     - Prefetching one tile ahead costs two dependent round trips (table, then stream), so
       tiles start late and fill drops to about 6 pixels per clock.
     - target missed
     - The tile table is read a line at a time several tiles ahead and the next tile's stream
       starts when its slot enters PREPARE.
     - ``fill_rate`` on both builds. The gap between tiles was measured with a probe outside
       the suite: no clock passes without a slot in RASTER.
   * - R11
     - A thrashing victim's 256 quads in flight need about 96 KiB of misses at its miss share,
       far past the preemption bound.
     - target missed
     - The rasterizer stops at the next 8x8 block, and the quad quota and miss share bound the
       drain.
     - ``preempt_tex_miss`` (a stop with texture misses outstanding on a cold cache and a
       minified texture larger than the cache) and ``preempt_latency`` (fill scene at 500 clocks
       of shader latency).
   * - R12
     - Priority credit counted in grants starves the cluster when co-runner tiles are slow.
     - target missed
     - Credit is a time bucket, filled by the weight share each clock and charged per clock in
       RASTER.
     - ``isolation``, which passes on the large build and misses on the small build
       (doc/known_issues.rst).
   * - R13
     - After a pass's last tile the context has nothing ready for about 1,500 clocks while the
       next pass is fetched, so it loses a turn every 128 grants.
     - target missed
     - The next pass's command, tile table and first primitives are fetched during the current
       pass. Only loads and texture reads wait for the previous pass to end.
     - ``sched_fairness`` with passes of a few tiles.
   * - R14
     - A 64-pixel triangle touches 22 to 29 quads, so covered pixels per clock cannot approach 8
       at two quads per clock.
     - other (definition)
     - Pixels per clock is four times the quads retired per clock. Covered pixels per clock are
       reported beside it.
     - ``fill_rate`` reports both figures on both builds.

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 28 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A non-priority tile in PREPARE is dropped for a priority doorbell while its load reads
       are outstanding. The late load beats land in the bank that the priority context now
       renders, clearing flags as they go, and another guest's pixels are stored.
     - isolation breach
     - On a drop no further load reads are issued, and outstanding load beats carry the slot's
       generation, so the tile buffer discards stale beats without touching the bank or flags.
     - ``preempt_drop_prepare`` (a dropped PREPARE tile's load reads outstanding at 256 to
       400 clocks of latency, both images against the model, no load read of a dropped tile
       offered at the tile buffer's read client after its drop, and one offered before it
       accepted within 4 clocks) and the tile buffer unit test's drop case.
   * - S2
     - Pass 1's first tile rasterizes while pass 0 of the same context drains. A pass 1 texture
       request waits for pass 0 to end and, returns being in order per context, blocks pass 0's
       last request, so neither pass ends. Descriptors of the two passes are also confused.
     - hang, data corruption
     - A new pass's first tile is held in PREPARE until the previous pass of its context has
       ended, and the texture units then drop the context's descriptors and lines.
     - Rule in doc/interface.rst (Passes and tiles), and ``texture_back_to_back``.
   * - S3
     - A repeat-wrapped bilinear footprint joins block columns 0 and 64 of a 260-texel-wide
       level, which share a set. With one way the step cannot allocate its second line and
       holds its first pinned for ever.
     - hang
     - The tag stage splits a step wherever two different lines share a set.
     - ``texture_wrap_260`` (a 260-wide repeat texture with one way) and
       ``tb_chr_tex_cache``.
   * - S4
     - A preempted tile's slot is granted to the same context again and its restore reads are
       issued while the save's writes are unanswered, so AXI lets the reads return old data.
     - data corruption
     - A saved tile becomes eligible for restore only after every write response of its save
       has returned.
     - ``preempt_restore_held`` (the save's write responses held back by the memory model,
       no restore read before the last of them) and the restore check of every preemption
       test.
   * - S5
     - Priority doorbells every 1,000 clocks each drop the victim's tile from PREPARE before its
       2,300-clock restore completes, so the victim never rasterizes again.
     - starvation
     - A tile that has been dropped or preempted is protected from preemption at its next grant
       until it has rasterized one block. The priority context takes the other slot meanwhile.
     - ``preempt_frequent`` (one-tile priority passes every 1,000 clocks, the victim pass
       against the bound of doc/interface.rst, Preemption) and the protection check of every
       preemption test. A protected tile ahead of a priority tile is suspended in place rather
       than kept running: ``preempt_wait_restarted`` (a restarted tile) and
       ``preempt_wait_restore`` (a restore and a dropped tile of one victim) hold the priority
       tile's first quad to the 6,000-clock target. ``preempt_protected_slots`` holds it at a
       restarted tile whose context's dropped tile waits to be granted again, and
       ``preempt_protected_train`` for five doorbells beside a victim pass without a save area
       and five beside one with it, at least one of them rung while a restarted tile draws
       again. ``preempt_restart``, ``preempt_late_stop``, ``preempt_wait_sweep``,
       ``preempt_protected_slots`` and ``preempt_protected_train`` check that no victim tile is
       restarted twice.
   * - S6
     - A context out of miss entries stops the single tag stage, and hits of the cluster
       context behind it wait. A request waiting for tokens likewise holds its client's
       channel.
     - target missed
     - Texture requests are queued per context ahead of the tag stage, memory requests per
       context at each client, and only contexts with entries, ways and tokens to proceed take
       part in arbitration.
     - Texture part: ``texture_multi_context`` and ``isolation_tex_desc`` (a descriptor miss
       of one context at 400 clocks of latency beside another context's hits). Memory-port
       part: ``isolation_mem_port`` (a tile store of a context regulated to 1/16 byte per clock
       beside another context's stores and beside a slot held in DRAIN) and the memory-port
       unit test, whose read-room phase checks that a read client offers a context's request
       only while the port has room for that context.
   * - S7
     - Context 0 holds its one miss entry on a line read of 4,000 clocks, and its next lookups
       allocate nothing. Every release of a last pin woke it, context 1's releases on its own
       ways included, so it retried in one turn of three and context 1, which hits on every
       clock, kept 76% of its requests.
     - isolation breach
     - A blocked context records whether it lacked a way, a free entry of a bank or room in
       its own share, and only a release in its ways, a fill's end or its own fill's end
       wakes it, as doc/interface.rst (Texture units) states.
     - ``mutants_tex_blocked`` and ``mutants_tex_blocked_half`` (4,000 of 4,000 and 2,000 of
       2,000 requests kept on both builds), ``tb_chr_tex_cache``.

Third review
============

The per-context texture request port, the per-context descriptor fills, the cache's step order
in an age pause and the per-context read room of the memory port were reviewed from the
requirements and the specification alone. T1, T2, T4 and T5 are fixed. T3 is not, and it
stands in doc/known_issues.rst.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 28 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - Context 1 (ways 0xF0, 1 byte per clock, empty bucket) raises 32 texture misses. Its
       burst queue at the texture line client fills, and the texture unit, which has no read
       room input, keeps offering context 1's next miss. Context 0's misses wait behind it at
       context 1's token pace.
     - isolation breach
     - The descriptor and line clients keep a request path per context and offer a read only
       while the port has room for its context. Fixed, with a per-bank limit on each context's
       miss entries added, because one context could take all 16 entries of a bank.
     - ``isolation_tex_lines``, ``shared_tex_desc``, ``shared_tex_lines`` (a known failure,
       see doc/known_issues.rst), ``tb_chr_tex_cache`` and the miss tracker proof.
   * - T2
     - Context 1 sends 16x anisotropic trilinear requests whose lines all miss at a low rate.
       Its step queue fills, the single address stage cannot place the next step and stalls,
       and context 0's hits wait for context 1's lines.
     - isolation breach
     - The address stage starts a request only when its context's step queue has room for all
       of its steps, and otherwise takes another context's request. The step queue depth is
       stated. The stall is in the cache's data stage, which serves ready steps oldest first,
       and not in the address stage, which places steps one at a time against each context's
       room (a 16x trilinear request has 32 steps against 16 places). A ready head step lets
       at most four steps of other contexts pass.
     - ``isolation_tex_aniso``, ``shared_tex_steps``, ``tb_chr_tex_cache``.
   * - T3
     - A regulated context's tile enters RASTER as soon as it is prepared and no slot is fed,
       and its stream then arrives at its token rate. Context 0's next tile, already prepared,
       waits for it. Loads of a regulated context hold a slot in PREPARE the same way.
     - target missed
     - Each slot has its own preparation engine. Not fixed: a regulated context's tile holds
       the feed while its stream arrives (doc/known_issues.rst gives why a feed only once the
       stream is in is not used).
     - ``tb_chr_tile_buf``. ``shared_prepare_loads`` and ``shared_slot_stream`` are known
       failures. The loss split of ``isolation`` (``+iso_split``) measures the slot waits.
   * - T4
     - Load reads of a dropped tile wait for tokens at the port. After enough later drops of the
       same slot its generation wraps, and the late beats are written into the bank of the tile
       then in the slot.
     - data corruption, isolation breach
     - Reads of a dropped job still queued at the port go without tokens and are charged, as
       for a halted context. The generation width and the bound it gives are stated. Fixed: the
       tile buffer signals the drop to the port, and a slot's new job waits before its clear
       once its 5-bit generation has gone round with old reads outstanding.
     - ``tb_chr_mem_port`` (dropped reads), ``tb_chr_tile_buf`` (32 drops of one slot with read
       data held back), ``shared_drop_generation``.
   * - T5
     - A restore reads a 16 KiB plane from a save area that is not 4 KiB aligned, so one read
       splits into five bursts while the port has room for one.
     - hang or isolation breach
     - Reads are limited to 4 KiB, and the queue depth and the clock at which room rises are
       stated. Fixed.
     - ``tb_chr_tile_buf`` (every load and restore read at most 4 KiB), the port's
       ``request_in_limit`` assertion, ``shared_restore_unaligned``,
       ``shared_restore_regulated``. ``shared_restore_bus`` checks that a restore's reads
       hold the bus at one beat per clock at 256 clocks of read latency, and
       ``shared_restore_time`` (xfail) bounds them by the save figure of Preemption.


Fourth review
=============

The per-slot preparation engines, the feed of a slot only once its stream is in, the
generation bit of tile fetch's stream reads and the store acknowledgement by the job's context
were reviewed from the requirements and the specification alone. The feed rule and the
generation bit are not in the RTL (T3 above), so R4-1 and R4-3 do not apply to it, and in R4-2
a dropped job at tile fetch also waits for its stream reads. Each case below was worked by
hand from the specification's text, and a case counts as confirmed only once a directed
top-level test shows it (last column). They stand in doc/known_issues.rst.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 26 20

   * - #
     - failing case
     - severity
     - proposed fix
     - covered by
   * - R4-1
     - A context at 1 byte per clock has a 1,000-record stream. Its tile is fed after 120
       records, and the other 880 arrive at its token rate, about 52,000 clocks in which no
       other slot is fed.
     - isolation breach
     - End a starved feed with a resumable PRIM_END and feed it again later, or fetch the rest
       of a fed stream exempt and charged.
     - no test, because the RTL has no such feed rule
   * - R4-2
     - A dropped tile's table-entry read waits at tile fetch's read client for the dropped
       context's tokens (about 7,200 clocks after a save's debt), because that client never
       signals a drop, and the priority job for the slot is taken only after it closes.
     - target missed
     - Tag the table read with the generation bit and signal the drop to the port, as the tile
       buffer does.
     - ``review4_drop_crawl`` (xfail). Seen on both builds with a victim at 1/256 byte per
       clock, though the ports the test reads do not show where the priority tile waits.
   * - R4-3
     - ``stream_ready`` is high for a slot whose job tile fetch has not yet taken, so a
       clear-only tile can be fed with nothing fetched.
     - isolation breach
     - Lower it from the clock a job for the slot is offered.
     - no test, because the RTL has no such feed rule
   * - R4-4
     - After one preemption the dropped tile and the restore can hold both slots, both
       protected, and the next priority doorbell waits for the victims' token rates (over
       8,000 clocks in the worked case).
     - target missed
     - Allow one protected slot at a time, and issue a protected tile's reads exempt and
       charged.
     - ``review4_regulated_protect`` and ``review4_regulated_store`` (xfail). Confirmed on both
       builds. One protected tile per context is applied (Preemption), and the worst latency is
       above the target because the restores load at the token rate. Two protected restores of
       two unregulated victims, one in each slot, hold a priority tile 3,633 clocks on the large
       build (``preempt_two_restores``).
   * - R4-5
     - "A restore can itself be dropped in PREPARE" contradicts the protection rule. If it can,
       priority passes every 1,000 clocks starve a victim whose restore needs 1,288 clocks.
     - hang, unclear specification
     - State that protection covers PREPARE and apply the fix of R4-4.
     - ``review4_restore_starve`` passes on both builds. No restore was dropped.
   * - R4-6
     - A slot released by a fault or reset in PREPARE keeps its generation, so the halted
       context's late load beats can be written into the next context's bank. Tile fetch's
       halted job has the same hole.
     - data corruption, isolation breach
     - Advance the generation and signal the drop when a halt or reset releases a PREPARE slot
       or ends a fetch job, or hold the release until the reads are back.
     - Does not occur in the RTL, which holds the release. A halted tile is never dropped, and
       its slot leaves PREPARE only after the tile buffer's done, which waits for every load
       beat. Tile fetch takes a slot's next job only once the last job's stream reads are back.
       ``tb_chr_tile_buf`` (halt during loads) and the assertion ``prepare_freed_by_drop`` of
       chr_ctx_sched, and ``review4_halt_loads`` and ``review4_halt_fetch``, which pass on both
       builds.
   * - R4-7
     - The drain allowance of the preemption cost C ignores texture work. 256 quads at 16x
       trilinear need at least 4,596 clocks to drain, and the priority tile enters RASTER no
       earlier than 6,132 clocks after its doorbell.
     - target missed
     - Bound the texture steps a context may have in flight and restate C from that bound.
     - ``review4_texture_drain`` (xfail on the large build). Confirmed on the large build, and
       the small build meets the target.
   * - R4-8
     - C takes the restore at one beat per clock, but restore reads start from the save's debt
       at the victim's rate (about 7,700 clocks at 8 bytes per clock against 1,032).
     - wrong bound
     - Add the restore at the victim's rate to C, or issue restores exempt.
     - ``review4_restore_rate`` passes on both builds. The pass bound holds at 8 bytes per
       clock, and the cost of each preemption is not measured alone.
   * - R4-9
     - The regulator's window bound fails after a save's debt, and the per-context drop and
       exempt signals also free the context's live reads in its other slot.
     - wrong bound, bounded bypass
     - State the bound for windows that start with a non-negative bucket, and name the slot's
       generation in the drop and the victim slot in the exemption.
     - no test, because the specification gives no expected value after a debt
   * - R4-10
     - A priority doorbell stops and saves a victim even when the priority bucket is empty,
       and the freed slot then goes by round-robin, so the save can be wasted.
     - target missed, unclear specification
     - Preempt only while the bucket is positive and give a slot freed by a preemption to the
       priority context.
     - no test, because the target is not stated for an empty bucket
   * - R4-11
     - The pulse that takes back a waiting next tile also reaches the rasterizer and stops the
       current tile, which has a next tile and must not be stopped.
     - unclear specification
     - Apply the move rule to take-backs and state the order of the two re-grants.
     - ``review4_takeback_cut``, ``preempt_late_stop`` (both xfail). Confirmed on both
       builds.

Rules the review found unstated: the tile fetch buffer's size and split, the priority bucket's
units and start value, whether two contexts may both be priority contexts, when a slot's job
changes relative to its store, how a save's acknowledgement is told from a store's, whether the
generation wait applies to loads and restores, whether a second stop of a stopped slot is
ignored, the write data buffered per context at the port, and where a restore job's 120
records count from.
