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
review. Severity is critical for a wrong result, a silent corruption, a hang,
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
     - model passes; ``hazard_back_to_back.scn`` not run
   * - O3
     - A stencil EQUAL overlay with depth writes off is accepted by HiZ and
       skips the cache, so samples outside the stencil mask are drawn.
     - Critical
     - The cache is skipped only with the stencil test off.
     - ``stencil_overlay.scn``
     - ``stencil_overlay.scn`` not run; HiZ accept path not built
   * - O4
     - A fast clear after a flush leaves a clean resident tile that the next
       packet hits with its old data. In a variant a write-back in flight
       during the clear later sets the tile to RAW and reinstalls its old
       range.
     - Critical
     - The fast clear waits for write-backs and range reports, drops resident
       tiles of the rectangle, rewrites their HiZ records, then writes the
       tile states. Fast clear is not built in this release.
     - ``make model`` (fast clear in four steps), ``fast_clear.scn``
     - model passes; fast clear not built, ``fast_clear.scn`` not run
   * - O5
     - A query end written over APB retires before the rest of the draw
       arrives, and a draw-state rewrite changes packets still in the
       rasterizer.
     - Critical
     - Commits, query begin and end, fast clear and fence are event packets in
       the rasterizer stream.
     - ``commits_backpressure.scn``, ``queries_fences.scn``
     - ``commits_backpressure.scn`` not run; ``queries_fences.scn`` not run
   * - L1
     - A compressed block is rejected while two packets wait behind the fill.
       The miss-queue head waits for a tile that never becomes resident, and
       late quads issued earlier would write the poisoned tile.
     - Critical
     - A fill error leaves the tag entry resident and poisoned. The data stage
       and the late test apply the flag, and the entry is freed only with no
       pins and the poisoning recorded.
     - ``make model`` (poison with queued packets), ``unit-cache`` poison runs, ``axi_read_error.scn``
     - model passes, unit test passes; ``axi_read_error.scn`` not run
   * - L2
     - The writer count advances by exactly the sequence space while a tile is
       idle, so a new writer matches the number of the tile's old range report,
       which then discards the writer's widening.
     - Critical
     - The depth cache drops a tile's reference number after the writer count
       has advanced by half the sequence space. HiZ is not built in this
       release.
     - ``make model`` (sequence aging)
     - model passes; HiZ not built, no RTL test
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
     - HiZ poison code not built; not covered
   * - B1
     - Slots allocated at the tag stage live through a 216-cycle fill and 256
       cycles of shader latency, which caps throughput near 17 samples per
       cycle.
     - Critical
     - A 1,024-entry order ring at the tag stage and 512 late slots taken
       later (at the data stage, see R2).
     - ``perf_throughput_4x.scn``
     - ``perf_throughput_4x.scn`` not run; target missed, see README
   * - B2
     - A 4:1 tile at 4x is 8 beats, and 8 misses of 216 cycles deliver 9.5
       samples per cycle with the bus 30% busy.
     - Critical
     - 32 miss entries share the 128-line fill buffer.
     - none yet
     - codec not built; not covered
   * - B3
     - D32F with S8 at 64 bits per sample makes a 4x quad two lines, and two
       quads take every bank for the early test alone.
     - Major
     - Stencil is kept in a separate plane.
     - ``occluders_d32fs8_4x.scn``
     - ``occluders_d32fs8_4x.scn`` not run
   * - B4
     - A cold tile waits for a HiZ fill and then a depth fill, about 436
       cycles, which a 256-entry packet store cannot cover at the target rate.
     - Major
     - The store has as many entries as quads in flight and is freed at the
       split.
     - ``perf_throughput_4x.scn``
     - ``perf_throughput_4x.scn`` not run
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
     - model passes; ``surface_commit.scn`` not run
   * - R4
     - A HiZ fill of a cleared tile installs the union with the clear value,
       but the line stays clean and is later dropped. The next fill reloads
       the stale record and culls a visible tile.
     - Critical
     - A fill that installs a range differing from the memory record marks the
       line dirty. HiZ is not built in this release.
     - ``make model`` (union fill marked dirty)
     - model passes; HiZ not built
   * - R5
     - A partial fast clear with a new clear value changes every cleared tile
       of the surface outside its rectangle, because their state refers to the
       surface's clear value.
     - Critical
     - The cleared tiles outside the rectangle are first written to memory with
       the old value and set to RAW. Fast clear is not built in this release.
     - ``make model`` (partial clear with a new value)
     - model passes; fast clear not built
   * - R6
     - An upset in the packet store, fill buffer, encoder or write buffer,
       tags, tables, miss tracker or late slots goes undetected and corrupts a
       tile silently.
     - Critical
     - Every array carries a code, and each names the tile to poison. The
       protection table of the interface specification lists each array and
       whether this release builds it.
     - ``unit-front`` store ECC, ``unit-cache`` bank, fill buffer and map flips
     - unit tests pass; packet-store double errors are detected but not reported, and several arrays are not yet injected

The budget review also found that the 14-cycle hit latency holds only if the
empty HiZ and hit queues are bypassed. The hit-queue bypass is built and the
latency is measured by ``perf_latency.scn`` (``make test``). The measured figure
is given in the README.
