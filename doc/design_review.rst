==============================================================================
Willemite-HiZ Design Review
==============================================================================

==============================================================================
1 Scope
==============================================================================

The plan was reviewed twice before the RTL it describes was written, each time
from the requirements and the plan alone. The reviews worked concrete cases
through the plan (operations that meet on the same state, full queues, errors
and resets in mid-operation) and recomputed its budgets. Only faults that
could be shown with a failing case were kept. Every fault below was fixed in
the plan, and the fixes are part of the interface and microarchitecture
specifications.

Findings O1 to O5 concern ordinary operation, L1 to L4 limits, errors and mode
changes, and B1 to B5 the budgets. Findings R1 to R6 come from the second
review, and H1 from the review of the hit-path amendment. Findings D1 to D10
are defects that verification found after the RTL was written and whose fixes
changed rules of the specification. Severity is critical for a wrong result, a silent corruption, a hang,
a lost write or a target missed by a wide margin, major for a smaller missed
target or a broken confinement, and minor otherwise.

==============================================================================
2 Findings
==============================================================================

The findings are listed in the following table. A test named ``*.scn`` is a
directed test under ``dv/tests/cases/``, and ``make model`` runs the Murphi
models of the depth-cache tile lifecycle and of the ordering tracker. The
status column gives the state of the covering test or run.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 16 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - O1
     - An early packet waits in the miss queue while a younger late packet on
       another tile raises the hazard count of an entry that the early quad
       aliases to. The early quad then waits for a late update that retires
       only after it.
     - Critical
     - A waiting quad proceeds when it is the oldest incomplete quad of the
       ring.
     - ``make model`` (ordering tracker, aliased entry), ``unit-order`` alias case
     - model passes, unit test passes; no top-level scene forces aliasing yet
   * - O2
     - A late quad and a younger early quad on the same position pass the data
       stage back to back. The early quad checks the count before the late
       quad's increment lands and writes first.
     - Critical
     - The count is checked and raised in one stage, in quad order, with
       forwarding to the following cycles.
     - ``make model`` (forwarding), ``hazard_back_to_back.scn``
     - model passes; ``hazard_back_to_back.scn`` and ``hiz_shader_then_early.scn`` pass
   * - O3
     - A stencil EQUAL overlay with depth writes off is accepted by HiZ and
       skips the cache, so samples outside the stencil mask are drawn.
     - Critical
     - The cache is skipped only with the stencil test off.
     - ``stencil_overlay.scn``
     - ``stencil_overlay.scn`` and ``hiz_stencil_overlay.scn`` pass
   * - O4
     - A fast clear after a flush leaves a clean resident tile that the next
       packet hits with its old data. In a variant a write-back in flight
       during the clear later sets the tile to RAW and reinstalls its old
       range.
     - Critical
     - The fast clear waits for write-backs and range reports, drops resident
       tiles of the rectangle, rewrites their HiZ records, then writes the
       tile states.
     - ``make model`` (fast clear in four steps), ``fast_clear.scn``
     - model passes; ``fast_clear_resident.scn`` and ``fast_clear_evicting.scn`` pass
   * - O5
     - A query end written over APB retires before the rest of the draw
       arrives, and a draw-state rewrite changes packets still in the
       rasterizer.
     - Critical
     - Commits, query begin and end, fast clear and fence are event packets in
       the rasterizer stream.
     - ``commits_backpressure.scn``, ``queries_fences.scn``
     - ``commits_backpressure.scn`` and ``queries_fences.scn`` pass
   * - L1
     - A compressed block is rejected while two packets wait behind the fill.
       The miss-queue head waits for a tile that never becomes resident, and
       late quads issued earlier would write the poisoned tile.
     - Critical
     - A fill error leaves the tag entry resident and poisoned. The data stage
       and the late test apply the flag, and the entry is freed only with no
       pins and the poisoning recorded.
     - ``make model`` (poison with queued packets), ``unit-cache`` poison runs, ``axi_read_error.scn``
     - model passes, unit test passes; ``axi_read_error.scn`` passes
   * - L2
     - The writer count advances by exactly the sequence space while a tile is
       idle, so a new writer matches the number of the tile's old range report,
       which then discards the writer's widening.
     - Critical
     - The depth cache drops a tile's reference number after the writer count
       has advanced by half the sequence space.
     - ``make model`` (sequence aging)
     - model passes; ``unit-cache`` seqwrap and ``unit-hiz`` wrapping writer numbers pass
   * - L3
     - A hazard entry with bad parity is zeroed after the older quads retire,
       which erases the count of a younger late quad issued meanwhile from the
       other queue.
     - Critical
     - Both queues stop issuing until no late update is pending, then the
       entry is zeroed.
     - ``make model`` (parity recovery), ``unit-order`` parity and hazard_recovery cases
     - model passes, unit test passes
   * - L4
     - A seventeenth fault with sixteen tiles already poisoned marks the whole
       surface poisoned, which breaks confinement to one tile.
     - Major
     - Poison is a reserved HiZ code per tile, written back like any record,
       and the tile state is set to RAW.
     - none yet
     - ``unit-hiz`` poison requests pass; no top-level scene with more faulty tiles than a list
   * - B1
     - Slots allocated at the tag stage live through a 216-cycle fill and 256
       cycles of shader latency, which caps throughput near 17 samples per
       cycle.
     - Critical
     - A 1,024-entry order ring at the tag stage and 512 late slots taken
       later (at the data stage, see R2).
     - ``perf_throughput_4x.scn``
     - ``perf_throughput_4x.scn`` runs; target missed, see README
   * - B2
     - A 4:1 tile at 4x is 8 beats, and 8 misses of 216 cycles deliver 9.5
       samples per cycle with the bus 30% busy.
     - Critical
     - 32 miss entries share the 128-line fill buffer.
     - none yet
     - codec built but not placed; not covered
   * - B3
     - D32F with S8 at 64 bits per sample makes a 4x quad two lines, and two
       quads take every bank for the early test alone.
     - Major
     - Stencil is kept in a separate plane.
     - ``occluders_d32fs8_4x.scn``
     - ``occluders_d32fs8_4x.scn`` passes
   * - B4
     - A cold tile waits for a HiZ fill and then a depth fill, about 436
       cycles, which a 256-entry packet store cannot cover at the target rate.
     - Major
     - The store has as many entries as quads in flight and is freed at the
       split.
     - ``perf_throughput_4x.scn``
     - ``perf_throughput_4x.scn`` runs; target missed, see README
   * - B5
     - A fixed 8 KB fill buffer and 4 KB encoder buffer sit beside a 16 KB
       cache, and 1 KB units waste most of the array for small tiles.
     - Minor
     - 512-byte units, and fill and encoder buffers that scale with the cache
       size. The per-tile tile-state code is kept, because one code per line
       cannot confine an error to one tile.
     - ``make synth`` area report
     - not run at full size; unit areas in doc/signoff.rst
   * - R1
     - Younger late quads pin every unit of the depth cache while an older
       packet waits for a fill. The fill cannot decode, and the younger quads
       cannot retire before the older packet.
     - Critical
     - A tile's units are reserved at the tag stage in packet order, so a
       waiting packet depends only on older packets.
     - ``make model`` (pinned units with an older miss)
     - model passes, and deadlocks without the rule; no top-level scene yet
   * - R2
     - Younger late quads hold every late slot while an older packet waits for
       a fill. The older quads cannot obtain a slot, and the younger quads
       cannot retire before them.
     - Critical
     - Slots are obtained at the data stage before the early test, one slot is
       kept for the oldest unfinished quad, and a quad without a slot stalls
       only its own queue.
     - ``make model`` (late slots), ``unit-order`` slots_full case
     - model passes, and deadlocks without the rule; unit test passes
   * - R3
     - A surface commit leaves the old surface's tiles in the depth, HiZ and
       tile-table caches, where packets of the new surface hit them.
     - Critical
     - The commit writes back and invalidates every entry of that surface
       index in all three caches, using the old entry, before the copy.
     - ``make model`` (surface commit), ``surface_commit.scn``
     - model passes; ``surface_commit.scn`` and ``hiz_surface_commit.scn`` pass
   * - R4
     - A HiZ fill of a cleared tile installs the union with the clear value,
       but the line stays clean and is later dropped. The next fill reloads
       the stale record and culls a visible tile.
     - Critical
     - A fill that installs a range differing from the memory record marks the
       line dirty.
     - ``make model`` (union fill marked dirty)
     - model passes; ``unit-hiz`` cleared-tile fill union passes
   * - R5
     - A partial fast clear with a new clear value changes every cleared tile
       of the surface outside its rectangle, because their state refers to the
       surface's clear value.
     - Critical
     - The cleared tiles outside the rectangle are first written to memory with
       the old value and set to RAW. The tile table finds them line by line
       and writes each one's raw tile and a full-range HiZ record before the
       rectangle is cleared.
     - ``make model`` (partial clear with a new value), ``fast_clear.scn``,
       ``unit-ttab`` new-value clears
     - fixed; ``unit-ttab`` passes, ``fast_clear.scn`` not rerun on the final
       build (README)
   * - R6
     - An upset in the packet store, fill buffer, encoder or write buffer,
       tags, tables, miss tracker or late slots goes undetected and corrupts a
       tile silently.
     - Critical
     - Every array carries a code, and each names the tile to poison. The
       protection table of the interface specification lists each array and
       whether this release builds it.
     - The injection scenes named in the protection table of the interface
       specification, ``unit-front`` store ECC, ``unit-cache`` protect cases,
       ``unit-order`` parity and vote cases, ``unit-mem`` write-buffer and
       request-register injection, ``unit-common`` voted register, duplicated
       RAM and protected FIFO
     - open: every array of the protection table has its code and a passing
       top-level injection scene, the HiZ and tile-table tags now carry SECDED
       per copy with their double and both-copy scenes, and the address path,
       splitter flags, write-order records and address tables behind the
       memory request registers are voted or coded. The scene that arms
       injections of every source together (``faults_same_window``) passes,
       with corrections of different arrays in one cycle each counted. The
       write-side address tables have no flip test. The line-access unit map
       and the miss tracker are parity only, with the reason in the
       protection table.
   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - B6
     - A cold 4x scene that evicts a dirty tile for every miss runs at 1.85
       samples per cycle. Four write-back slots each hold their tile's units
       until the write response, 200 cycles later.
     - Critical
     - Units return once the data has left the banks, and 32 pending-write
       records (one AXI ID per plane write) wait for the responses.
     - ``unit-cache`` wbdepth (15 writes outstanding at 200 cycles),
       ``perf_throughput_4x.scn``
     - unit test passes; the scene reaches 7.13 samples per cycle, below 24
   * - B7
     - Every tile-table miss stalls all tile lookups for a memory round trip,
       in series with the depth fill that needs its answer.
     - Major
     - Four line misses in flight and a parked queue replayed in order, with
       the fourth miss entry kept for the request at the queue head.
     - ``unit-ttab`` long-latency and any-order runs
     - unit test passes; the depth cache still takes tile-table answers in
       order, and no cold multi-surface scene is written
   * - B8
     - A 4x planar scene with almost every tile resident issues 0.43 quads per
       cycle with the rasterizer stalled 45% of the time.
     - Critical
     - The hit queue's store entries are read ahead so that packets split
       without a gap, and written lines stay held so that back-to-back quads
       on one line share them. Each write port of the held lines takes a new
       line in the cycle its last write is accepted, and groups of other
       tiles pass a group whose read was refused.
     - ``unit-pix`` rate and resident_stream runs, ``perf_resident_4x.scn``
     - unit tests pass (400 groups in 408 cycles in resident_stream); the
       scene reaches 18.21 samples per cycle against 32
   * - M1
     - Early, discard and shader-depth draws interleaved. The ring head moves
       into a partly split packet, whose first tag then looks youngest, and
       with both queue heads refused the split offers only the other queue's
       younger quad, so the ring-head packet is never offered.
     - Critical
     - Split contexts are ordered by the tag of their next quad, a context at
       the ring head goes first, and its refusal is cleared there.
     - ``mixed_modes.scn``, ``unit-pix`` ring_head case
     - passes
   * - M2
     - In every build below 512 quads in flight the split steps quad tags past
       the end of the order ring, and the tracker waits for a tag that never
       comes.
     - Critical
     - Tags wrap at the ring size in the split and in its checker.
     - ``range_1x.scn`` in each reduced build
     - fixed in the split; the reduced builds still fail (README)
   * - M3
     - An eviction waits for HiZ to take its exact range report, HiZ waits
       for the tag stage to take its next descriptor, and the tag stage waits
       for the units that the eviction frees. ``equal_prepass`` and
       ``mesh_d32fs8`` hang once the reports are joined.
     - Critical
     - An exact report waits in its tag entry until the report register takes
       it, and the entry is not reused meanwhile, so eviction never waits for
       HiZ and no report is lost. An earlier fix dropped the report, which
       left HiZ records wider than the tiles.
     - ``equal_prepass.scn``, ``mesh_d32fs8.scn``, ``perf_frame_*.scn``
     - passes
   * - Z1
     - A HiZ request compares its tag in the cycle in which the request ahead
       allocates a line in the same set, then stalls for a fill slot, and its
       stale match hits another surface's line.
     - Critical
     - The waiting request's match is refreshed every cycle, including the
       previous cycle's allocation.
     - ``unit-hiz`` seed 1, planted fault 34
     - passes
   * - Z2
     - A packet range with crossed ends under full coverage replaces the
       record with the poison code.
     - Major
     - Full-coverage updates need the low end at or below the high end,
       otherwise the packet only widens.
     - ``unit-hiz`` crossed ranges
     - passes
   * - Z3
     - A HiZ write error during a surface invalidate drops the line, and the
       next fill reads an older record that need not be conservative. The
       tile table did the same with its lines.
     - Major
     - An error response keeps the HiZ or tile-table line resident, dirty and
       excluded from replacement for every kind of write-back. The pending
       write keeps its line in the RAM until the response.
     - ``hiz_inval_write_error.scn``, ``hiz_axi_write_error.scn``,
       ``unit-ttab`` write-error phase
     - fixed; both scenes pass
   * - Z4
     - A HiZ hit adds 8 cycles in series, against the overlap of the latency
       budget.
     - Major
     - The descriptor leaves the tile front in the packet's first cycle, and
       its range joins it at the HiZ test five cycles later.
     - ``perf_latency.scn``, ``unit-front`` and ``unit-hiz`` latency checks
     - built; 16 cycles against 14, see the microarchitecture specification,
       section 2.2
   * - Z5
     - A running range report, which spans every value written since the last
       report, replaces a record that a fully covering writer had narrowed
       after the first of those writes, so HiZ culls less than the update rules
       allow (``hiz_conservative_depth``, ``range_1x``).
     - Major
     - An applied report narrows the record to its overlap with the reported
       range.
     - ``hiz_conservative_depth.scn``, ``range_1x.scn``, ``unit-hiz``
     - ``unit-hiz`` and both scenes pass in the default build
   * - Z6
     - A fast clear meets a tile-table line whose fill and refill both fail,
       and the tiles of that line stay uncleared with no record.
     - Major
     - The clear request logs a record of cause 3 at the state address of the
       first tile of the rectangle in the line.
     - ``unit-ttab`` unreadable-line clear
     - fixed
   * - T1
     - Bad shader returns arrive faster than the fault port drains, and the
       full tracker queue drops them without a count.
     - Major
     - Lost records are counted in FAULT_OVERFLOW with the interrupt set.
     - ``unit-order`` bad_flood, ``unit-ctrl`` ctrl_lost_records
     - passes
   * - T2
     - A culled tile of 512 samples overflows the 8-bit counter increment.
     - Major
     - Counter increments are 10 bits, and the tile front carries each
       packet's covered-sample count to HiZ.
     - ``unit-ctrl`` counters, ``unit-hiz`` culled samples
     - passes
   * - T3
     - The abort idle bound left out the ring drain after the last return and
       the tile-table flush walk.
     - Major
     - Both terms are added to the bound.
     - ``abort_*.scn``
     - the idle bound holds in every abort scene; the bound now also counts
       the HiZ and tile-table write rounds of 12 lines each
   * - T4
     - An abort that skips the late test leaves the quad's tile pinned.
     - Critical
     - Quads with a late test still pass through the late test, which makes
       no update and unpins.
     - ``unit-order`` abort, ``unit-pix`` abort_discard
     - unit tests pass
   * - K1
     - Interpolated depth is rounded to the format, so a plane fitted from
       stored samples misses by up to about 2 LSB, and residuals sized for one
       LSB send most planar tiles raw.
     - Major
     - Planes use baselines in 1/64 units with exact slopes, and the 4:1
       residuals cover 3 LSB (D16) and 31 LSB.
     - ``unit-codec`` planar and limit tiles
     - passes
   * - K2
     - A fill whose length disagrees with its tile state is decoded from stale
       buffer contents.
     - Critical
     - The decoder counts beats against the state, always returns the raw
       length and rejects the block.
     - ``unit-codec`` short, long and cleared fills
     - passes
   * - K3
     - A compressed D32F S8 tile has no stencil-plane image in memory, so a
       fill that reads the plane installs stale stencil.
     - Critical
     - The decoder rebuilds the stencil plane from the header, and the plane
       is never read or written while the tile is compressed.
     - ``unit-codec`` D32F S8 round trips
     - codec passes; the codec is not yet placed in the depth cache
   * - V1
     - Software writes a raw tile at depth 0.8 with a HiZ record of [0.1, 0.2].
       A LESS packet at 0.5 is culled although every sample passes.
     - Critical
     - The specification requires software to write a record that bounds any
       raw tile it writes.
     - preloaded scenes write bounding records
     - specified
   * - E1
     - The fault record of an uncorrectable depth-cache bank error carries
       address 0.
     - Minor
     - None yet.
     - ``inj_dcache_double.scn``
     - open
   * - E2
     - A hazard-table parity record is logged only after the late updates
       drain, past the 64-cycle bound.
     - Major
     - None yet.
     - ``inj_hazard.scn``
     - open
   * - E3
     - A dirty HiZ line of surface 0 fails its write-back while a surface
       commit moves surface 0 to a new base. The line stays resident with its
       old tag, so the new surface's tiles of that line are tested against the
       old surface's records, and the next flush writes them under the new
       base, while the old surface's memory keeps an older copy.
     - Critical
     - The commit's HiZ walk writes a failed line again to its own address
       before the new entry is copied, at most four writes in all, and then
       drops it. A successful write ends the line's exclusion from
       replacement. The HiZ checker asserts that no line of the surface is
       resident when the invalidate is done.
     - ``unit-hiz`` phase 7 (one failed write, then four), HiZ checker
     - fixed; phase 7 fails on the earlier RTL and ``unit-hiz`` passes seeds
       1 to 3; ``hiz_surface_commit``, ``surface_commit`` and
       ``hiz_axi_write_error`` pass
   * - E4
     - A single-bit error in the cache-entry field of a queued miss word is
       detected by parity, but the residency check, the miss pop and the
       unpins of the packet's quads use the flipped entry, so another tile's
       pin and queue counts go wrong.
     - Critical
     - Queue words carry SECDED over the grant and over the tile fields and
       entry. A head with a non-zero syndrome waits one cycle for its decoded
       copy, which the head then uses. The tags checker asserts that every
       unpin finds a pinned entry.
     - ``unit-cache`` queueflip, ``inj_dc_queue_single.scn``, tags checker
     - fixed; queueflip fails on the earlier RTL (pin underflow, then a
       deadlock); queueflip seeds 1 and 2, protect seeds 1 and 2 and
       ``inj_dc_queue_single`` pass
   * - E5
     - One tile-table write-back finds two uncorrectable states, and only the
       lowest tile is logged and sent to HiZ as poisoned.
     - Major
     - The write-back keeps a mask of the uncorrectable tiles and gives one
       record and one poison request per tile before the next job.
     - ``unit-ttab`` two-tile write-back error; ``unit-hiz`` phase 8 for the
       same case in a HiZ line
     - fixed; the tile-table case fails on the earlier RTL (one record) and
       ``unit-ttab`` passes; the HiZ case passes on both
   * - E6
     - A HiZ line kept after a failed write-back is later written back
       without error and invalidated, but stays excluded from replacement,
       so its way is lost until reset.
     - Major
     - Every write response sets or clears the exclusion, and dropping a line
       clears it. The HiZ checker asserts that only valid lines are excluded.
     - ``unit-hiz`` phase 7, HiZ checker
     - fixed
   * - E7
     - In the 16 KB builds at 1x and 2x, a D24S8 tile is one unit, so a full
       cache frees an entry and a unit together. Every free entry held an
       unsent exact range report while units were free, so no eviction was
       asked for, and HiZ could take the reports only through the lookup
       stage that the waiting packet held. The block stopped accepting
       packets after about 120 with nothing outstanding.
     - Critical
     - Exact reports leave their entries for a report queue with one place
       per tag entry plus 30, which drains to HiZ independently of the tag
       stage, so no entry waits for HiZ and no report is given up. The
       report checker asserts that the queue never refuses a report. (An
       earlier fix gave up a held report after a 16-cycle wait, which lost
       culling.)
     - ``report_queue_1x.scn`` and ``evict_refetch_shader_depth.scn`` in the
       minimum build (``make test``), ``make sweep``
     - fixed; found by ``make sweep`` on every seed, and the scene hangs on
       the earlier RTL at 1x and 2x. ``report_queue_1x`` passes in the
       minimum and default builds. The queue's one-cycle output gap is open
       (microarchitecture specification, section 3.3)
   * - E8
     - Each bank's response stage routed its read data by writing into the
       array of requester outputs at an index taken from its requester code,
       which holds a random value before the first reset edge. The simulator
       carried out a write past the array into the scrub request, and every
       early port-0 line write of the 16 KB build then had 16 bits ORed in.
     - Critical
     - Each requester compares every bank's requester code, so no write
       leaves its array. The depth-cache checker asserts that every bank read
       names an existing requester and that every lane write reaches the
       arbiter exactly as the lane sent it.
     - ``evict_refetch_shader_depth.scn`` in the layout build
       (``make test``)
     - fixed; traced in the failing run, and the new assertions were not run
       on the earlier RTL
   * - E9
     - Two bits flip in one 64-bit word of a fill-buffer line of a raw tile.
       The word's parity passes, and the tile is installed with wrong data,
       unpoisoned and with no record.
     - Critical
     - Each 64-bit word of the fill buffer carries SECDED (72,64). A single
       error is corrected at the buffer read and counted, and an
       uncorrectable word poisons the tile.
     - ``inj_fill_buf_double.scn``, ``inj_fill_buf_single.scn``,
       ``inj_fill_buf_two_words.scn``, ``unit-cache`` poison
     - fixed; ``inj_fill_buf_double`` fails on the earlier RTL and passes
       (record in 30 cycles), the single and two-word scenes and
       ``unit-cache`` (every CI run) pass
   * - E10
     - A double-bit error in the encoder buffer of the only tile written back.
       Its beats leave with no strobe, but the memory interface checker
       requires every beat without strobes to have failed the write buffer's
       own check, and the cause-13 record is logged only when the last write
       response returns, 111 to 117 cycles after the corrupted read.
     - Major
     - The write-back engine poisons the tile at its first failing encoder
       beat, and the poison of its pending-write record then logs nothing
       more. The checker requires only that a failed write-buffer beat leaves
       with no strobe, because the depth cache sends beats without strobes by
       design.
     - ``inj_codec_enc_double.scn``, ``inj_codec_field_double.scn``
     - fixed; ``inj_codec_enc_double`` fails on the earlier RTL (checker, and
       the record 114 to 117 cycles late) and passes with the record in 15
       cycles; ``inj_codec_field_double`` passes with its record in 17 cycles
   * - E11
     - A block that breaks a block rule is read from memory, and its record is
       logged 74 to 92 cycles after the block's last read beat, because the
       block reaches the decoder only after its fill is complete.
     - Major
     - Every beat of a block is checked as it arrives against the rules that
       one beat decides (plane code, header bits, reserved residuals and
       selectors). A block that fails ends its fill at its last beat without
       being decoded. The range rule still needs the decoder. The depth-cache
       checker asserts that a fill ended early frees its miss entry once its
       record and its last decoder beat have both passed.
     - ``codec_reject.scn``, depth-cache checker
     - open; the code, header and residual blocks of ``codec_reject`` are
       logged within 17 cycles, but the range block still takes 85 to 88
       cycles (README). The new assertion was not run on the earlier RTL.
   * - E12
     - A dirty tile-table line of surface 0 fails its write-back while a
       surface commit moves surface 0 to a new base. The line stays resident
       with its old surface index and block, so the new surface's tiles of
       that block read the old surface's states, and the next flush writes
       them under the new base.
     - Critical
     - The invalidate walk notes every failed write of its own jobs and,
       once they are all answered, walks again and writes the kept lines to
       their old addresses, at most four writes in all. The fourth pass drops
       the lines that are still kept.
     - ``unit-ttab`` moving commits (two failures, six failures on two
       surfaces), ``ttab_move_write_error.scn``
     - fixed; the moving commits fail on the earlier RTL (one write, the
       line still resident, the new surface's tiles answered with the old
       states) and pass on seeds 1 to 3 and in the any-order build, and the
       scene fails on the earlier RTL with the new surface tested against
       the old states and passes on this one
   * - E13
     - A packet for a tile that is being evicted waits in a new tag entry,
       whose key copies then disagree. The new entry's RAW tile-state update
       reaches the tile table while the old entry's write-back is still out,
       and the write-back's update with its chosen format follows, so the
       poisoned tile does not end RAW.
     - Major
     - A waiting entry offers its tile-state update only after the old entry
       has been released, which follows the old entry's own update.
     - ``unit-cache`` waitpoison runs, and a testbench check in every
       ``unit-cache`` run that no RAW update of a poisoned tile passes a
       pending write-back update of the same tile
     - fixed; the waitpoison runs fail on the earlier RTL and pass on seeds
       1 and 2 with the protect and wberror runs (64 KB build only)

==============================================================================
4 Review of the Hit-Path Amendment
==============================================================================

The hit-path amendment (bank write queues, lock pools sized from the lock
lifetime, refused reads that stall only their own line, evicting tiles that no
longer stop the tag stage, and a HiZ lookup that starts beside the range
computation) was reviewed from the plan alone. Its findings carry the
identifiers of that review, which are separate from the HiZ build findings of
section 3. The depth-cache findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 16 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - H1
     - Packets T, U and T arrive in consecutive cycles. The first T widens the
       HiZ minimum one cycle after the second T read its record, and the
       second T writes back its stale copy. Two packets for an absent depth
       tile arrive back to back, both miss an early tag lookup, and two
       entries are allocated for one tile.
     - Critical
     - Every HiZ update is forwarded by tile to each packet whose record read
       it follows, up to that packet's test, and the HiZ checker keeps a copy
       of every record write. The depth-cache tag compare runs on the key
       HiZ shows from S3, one cycle before a direct offer, or on the offered
       descriptor, and every allocation, drop and superseded entry is folded
       into the match of each descriptor compared before it. The tags checker
       compares every decision's match with a fresh lookup, asserts one entry
       per tile and asserts that a direct offer carries the key compared one
       cycle earlier.
     - ``hiz_forward_gap1.scn``, ``hiz_forward_gap2.scn``,
       ``hiz_forward_gap3.scn``, ``hiz_same_tile_gaps.scn``,
       ``dc_same_tile_gap1.scn`` to ``dc_same_tile_gap3.scn`` and
       ``dc_same_tile_run.scn`` (one fill per cold tile on TILES_FILLED),
       ``unit-hiz``, ``unit-cache`` random runs,
       depth-cache tags checker
     - HiZ part passes; open for the early depth-cache lookup
   * - H2
     - A packet for an evicting tile waits in the miss queue while a younger
       miss decodes into the freed units, and younger hits pin every other
       tile until their late updates, which retire only after the older
       packet.
     - Critical
     - A packet for a tile being evicted takes a new entry and reserves its
       units at the tag stage in packet order, like any miss. Its fill is
       requested when the old entry's last write response has been taken.
     - ``evict_refetch_shader_depth.scn`` in the default and layout builds
     - passes
   * - H3
     - A packet waits for its evicting tile, the write response is SLVERR,
       and the fill then reads the older image, so the packet's quads are
       tested against stale data and leave unpoisoned.
     - Critical
     - A failed write-back makes the waiting entry resident and poisoned with
       no fill, which releases its packets with the poisoned flag.
     - ``wb_error_queued_packet.scn``, ``hiz_axi_write_error.scn``,
       ``ttab_axi_write_error.scn``
     - passes; the model leaves the poisoned flag of quads after a possible
       eviction free and requires that some quad is poisoned
   * - H4
     - Quad 1 of a packet passes its refused quad 0 and, as the last quad,
       releases the tile's pin, so the tile is evicted before quad 0 writes.
     - Critical
     - The pin count is raised by the packet's quad count and lowered by one
       per finished quad, in any order. The checker asserts that no tile
       starts a write-back or leaves the array with pins, and that no unpin
       names a free entry.
     - ``write_queue_full_evict.scn``, depth-cache checker
     - passes
   * - H5
     - At 2x D32F with S8 and stencil writes, an early quad holds the stencil
       line and waits for the depth line, while the oldest late quad holds
       the depth line and waits for the stencil line.
     - Critical
     - A quad's depth and stencil locks are granted together or not at all.
       Its first read names the partner line, the depth cache takes both locks
       in one grant and keeps the partner reserved for the quad's own read,
       and the depth-cache checker asserts that a pair is never taken in
       part. The early and late tests send a paired read for every quad whose
       depth line holds other quad positions (1x and 2x), follow it with the
       partner read, and hold a quad at their input while one of its lines is
       held and the other is not. The held-line checker asserts each of these.
     - ``lock_pairs_d32fs8_2x.scn`` (cover points ``early_lock_pair`` and
       ``late_lock_pair``), ``unit-cache`` random and eviction runs (paired
       reads from the line agents)
     - fixed

==============================================================================
5 Review of the Codec-Rate Amendment
==============================================================================

The codec-rate amendment (a decoder that writes up to two lines per clock, a
write-back engine that reads through the encoder at two lines per clock, a
dirty bit per line, and raw tiles that write only their dirty lines) was
reviewed from the plan alone. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 16 8

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - C1
     - In the 16 KB build a raw miss P0 is followed by sixteen misses on
       cleared tiles. Units taken when decoding starts go to the cleared
       tiles, which pin them behind P0 in the in-order miss queue, so P0's
       fill finds no unit.
     - Critical
     - A miss reserves its units at the tag stage in packet order, and the
       tag stage waits while none can be freed. The depth cache already
       reserved units there, so no RTL change was needed.
     - ``miss_units_cleared_16k.scn`` in the layout build
     - fixed; the scene passes on the joined RTL in the default build and is
       run in the layout build by CI
   * - C2
     - A raw tile with lines 0 and 10 dirty goes out as two bursts, the
       first response ends the evicting state, and the waiting fill reads
       the old line 10.
     - Critical
     - The tile's pending-write record counts its unanswered requests, and
       only the response that brings the count to zero after the last
       request moves the tile on. Each later request takes a record of its
       own for its AXI ID.
     - ``evict_partial_responses.scn``, ``unit-cache`` runs (responses in
       random order)
     - passes
   * - C3
     - A triangle behind a wall widens the tile's HiZ range and writes
       nothing. The clean tile is dropped without a range report, so the
       wide range stays and later hidden triangles are not culled.
     - Major
     - An eviction for a miss takes a clean tile through the write-back
       engine too, which reads its depth plane through the range tree (not
       the encoder), so its exact range is reported and no write is made. A
       clean
       tile with no reference number, whose report HiZ could not apply, is
       dropped at once.
     - ``hiz_clean_evict_range.scn``, ``dirty_clean_evict.scn``
     - passes
   * - C4
     - With one dirty line in each of 64 resident tiles, each tile is read
       and written whole, 512 clocks and up to 2,048 beats, against a bound
       that counted 64 lines.
     - Major
     - The abort bound counts every tile the write-back engine takes at its
       raw footprint, 4 cycles per raw line, plus one cycle per tile and the
       encoder's hold of the largest tile. The derivation is in the
       specification's abort section.
     - ``abort_dirty_line_per_tile.scn``, the abort scenes
     - passes; the scene waits for its draws before the abort, so all 64
       tiles are dirty when it starts (2,900 cycles against a bound of 4,741)
   * - C5
     - A flipped dirty bit on the only dirty line of a raw tile drops the
       tile without a write, and no check fires.
     - Major
     - The dirty bits of a tag entry carry one parity bit, updated for each
       bit that changes. A parity error sets every dirty bit of the
       write-back job, so the tile is written whole, and is counted in
       COUNTER 14.
     - ``inj_dc_dirty_single.scn``, ``unit-cache`` run ``dirtyflip``
     - passes
   * - D1
     - A non-writing packet left HiZ with the number the next writer would
       take, so a running range report labelled with it narrowed that
       writer's record, and a later packet was culled over a stored sample
       that passes.
     - Critical
     - A descriptor carries its record's number (a writer its own), and the
       depth cache ages its numbers by HiZ's writer count.
     - ``hiz_report_newest_writer.scn``, ``unit-hiz``
     - passes
   * - D2
     - A shader-depth writer with conservative depth LESS_EQUAL, clamped up to
       the lower viewport limit, got the range ``[vlo, vlo]``, one code short
       of the stored value (GREATER_EQUAL mirrors it).
     - Critical
     - The narrowed end takes the ceiling code of the lower limit's high value
       (the floor code of the upper limit's low value).
     - ``hiz_conservative_clamp.scn``
     - passes
   * - D3
     - A quad read for retirement before a discard abort and taken by the late
       test after it was reported normally with neither its late test nor
       its late update.
     - Critical
     - The retirement's aborted decision travels with the late request, and
       the late test acts on it alone.
     - ``abort_discard_late_read.scn``
     - passes
   * - D4
     - With every HiZ line write failing, every way ended excluded from
       replacement and the next line miss waited for ever.
     - Critical
     - A miss in a set of excluded lines writes one again, and a line is
       dropped after four failed writes in a row with its surface marked.
     - ``hiz_wb_error_persistent.scn``, ``ttab_wb_error_persistent.scn``,
       ``unit-hiz``, ``unit-ttab``
     - passes on the minimum and default builds
   * - D5
     - A tile-state fill made for a HiZ line fill was requested by the line's
       first tile, which was poisoned instead of the requesting tile.
     - Major
     - The requesting tile's state is asked first and alone, and every tile
       installed poisoned gets the poison code in HiZ.
     - ``ttab_fill_error_hiz.scn``
     - passes
   * - D6
     - A late group held line 0 of a tile and waited for line 1, which a
       parked early group held while it waited for line 0.
     - Critical
     - The early test gives up a line that a late read finds locked by a
       parked group, and reads it again.
     - ``lock_cross_early_late.scn``
     - passes
   * - D7
     - A quad spanning two lines unpinned its tile when its first line was
       written, so the tile could be evicted before the second.
     - Critical
     - The unpin waits until every line the quad locked is written.
     - ``unpin_multiline_8x.scn``, ``unit-pix`` cases ``unpin_multiline``
       of the early and late test testbenches, checker ``a_write_pinned``
     - passes; both unit cases fail with the unpin wait removed
   * - D8
     - A shader return of a tag issued before a reset completed the new quad
       that took the same ring index.
     - Critical
     - The shader tag carries an epoch that steps once per reset, and a
       return is good only in the current epoch.
     - ``reset_old_return.scn``, ``unit-order``
     - passes
   * - D9
     - A discarding abort tagged the packets waiting untagged and drained
       tagged quads slower than the idle bound assumed.
     - Major
     - HiZ drops untagged packets during a discarding abort, and the bound
       counts one split cycle per packet.
     - ``abort_discard_drop_untagged.scn``, ``abort_discard_tagged_drain.scn``
     - passes
   * - D10
     - Packets of a tile that HiZ tests between a full-coverage writer's
       replacement and the tile's poisoning are culled.
     - Critical
     - The writer widens the record, and its direct range is sent back by the
       depth cache as a report once the tile is resident and unpoisoned.
     - ``poison_window_reject.scn``, ``poison_window_axi_error.scn``,
       ``poison_window_reject_kinds.scn``
     - passes
   * - D11
     - A descriptor can reach the depth cache after its tile's poisoned entry
       was dropped and is filled unpoisoned. A dropped tile's poison request
       waits behind a descriptor that waits for the tile's entry.
     - Critical
     - Not fixed in this release.
     - ``poison_window_wb_error.scn``, ``poison_clear_commit.scn``,
       ``poison_request_deadlock.scn``, ``poison_flush_wb_run.scn``
     - fail (known issues), except ``poison_request_deadlock.scn``, which
       passes
   * - D12
     - A surface that lost tile states filled the tile table's fault queue
       with HiZ poison requests, whose hits then waited on HiZ, which waited
       on a tile-state answer.
     - Critical
     - Such a surface's poison request is queued only while fewer than two
       wait and is dropped otherwise.
     - ``ttab_wb_error_persistent.scn`` (default build)
     - passes
   * - D13
     - A packet that needs no tile access, a poisoned packet or a
       provisionally culled packet on a resident tile left through the miss
       queue and was issued ahead of older quads of its tile in the hit
       queue.
     - Critical
     - Such a packet joins the queue that holds the older packets of its
       tile. In the hit queue it is counted at its entry until its last quad
       is granted, and the entry is not evicted while counted.
     - ``tile_order_resident_1x.scn``, ``_4x``, ``_8x``,
       ``tile_order_evict.scn``, ``tile_order_fast_clear.scn``,
       ``tile_order_access_kinds.scn``, unit runs ``noaccess``,
       ``noevict`` and ``cullpend``
     - passes
   * - D14
     - Packets behind a full-coverage writer were tested against the widened
       record until the depth cache confirmed the writer's direct range, so
       the cull ratio fell.
     - Major
     - HiZ keeps a provisional range per tile and culls provisionally
       against it. The data stage confirms the cull, or refuses it for a
       poisoned tile, whose quads are then reported poisoned.
     - ``hiz_cull_direct_*.scn``, ``hiz_pending_*.scn``, ``make unit-hiz``
       phase 17, ``make unit-pix`` provisional-cull cases
     - passes
