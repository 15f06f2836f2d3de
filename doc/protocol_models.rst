===============
Protocol Models
===============

1. Overview
===========

Two Murphi models check the protocols of Willemite-HiZ that keep data and order correct. They are written before the
RTL that implements them and are run by ``make model``. The verifier generator is ``rumur`` (Debian package
``rumur``), and its C output is compiled with ``cc -O2 -mcx16``.

The following table lists the models.

==========================  ===============================  ==============================================
Model                       File                             Style
==========================  ===============================  ==============================================
Depth cache tile lifecycle  ``model/wz_cache_lifecycle.m``   Messages between agents, one step per rule
Ordering tracker            ``model/wz_order_tracker.m``     Clock cycles, every table, registered inputs
==========================  ===============================  ==============================================

Each model is run in several configurations that differ only in size constants. ``model/Makefile`` writes a copy of
the model with the constants of a run replaced, generates the verifier and runs it. A run fails on an invariant or
assertion violation, a deadlock, a liveness violation, a cover that is never reached, a read of an undefined value or a
tool error. The log of every run is kept in ``$(BUILD_DIR)``.

Every workload is finite. When all its packets have retired and no message is in flight, the model returns to a start
state, so a finished workload is not a deadlock. Progress is checked by a liveness property (from every reachable state
a state is reachable in which the workload has completed) in addition to deadlock detection.

2. Depth Cache Tile Lifecycle Model
===================================

2.1 Agents
----------

The model follows tile packets from the rasterizer through the HiZ unit, the depth cache tag stage, the hit and miss
queues, the data stage, the shader and retirement. It also contains the memory, the tile table, the fast clear and the
surface commit. The agents and the state that each holds are listed in the following table.

===================  =====================================================================================
Agent                State
===================  =====================================================================================
Rasterizer           Remaining stream items, tile packets, fast clear and surface commit events
HiZ unit             One entry per tile (state, range, poison, sequence number, dirty), writer count
Tile table           One entry per tile (state, cleared flag, dirty), surface clear value
Depth cache          Tag entries (state, tile, data, dirty, poisoned, pins, reference number, rewritten
                     quads, running range), free units, free miss entries
Memory               Depth data, HiZ record and tile state per tile, one outstanding request per tile and
                     array
Order ring           Packets in primitive order from the tag stage to retirement
===================  =====================================================================================

A tile holds two quads, and a depth value is 0 or 1. A tile packet writes one value to one quad or to both. An early
packet reads and writes the tile at the data stage. A shader-depth packet goes to the shader and writes at retirement.
Every packet writes depth with compare function ALWAYS, so the HiZ test never culls and the check is on the HiZ range
itself.

A response finds its receiver by tile, as AXI read data is steered by ID, and asserts that the receiver is in a state
that expects it. This applies to depth fill data, depth write responses, expansion write responses, HiZ and tile-table
write responses, and the poison acknowledgements. Any outstanding request can complete first, which covers reordering
between IDs.

2.2 Sizes
---------

The size constants of the model are listed in the following table, with the value in the model file.

=============  =======  =====================================================================
Constant       Default  Meaning
=============  =======  =====================================================================
NUM_ITEMS      2        Stream items (tile packets and events) in one workload
NUM_PACKETS    2        Tile packets in one workload
NUM_CLEARS     0        Fast clears in one workload
NUM_COMMITS    0        Surface commits in one workload
NUM_ERRORS     0        Injected faults (fill error, rejected block, write-back error)
START_TILES    1        0 starts with empty caches, 1 also starts with one resident clean tile
LOW_VALUE      0        Lowest depth a packet writes (1 leaves only depth 1)
NUM_TAGS       2        Depth tag entries
UNIT_TILES     1        Data units, counted in tile footprints
NUM_MISS       1        Miss tracker entries
SEQ_SPACE      2        Writer sequence numbers
PATH_DEPTH     1        Descriptors between the HiZ update and the tag stage
=============  =======  =====================================================================

Two tiles, two quads per tile and one surface are fixed. Tiles, tag entries and quads are symmetric (scalarsets), so
states that differ only by a renaming are stored once. The surface starts fast-cleared to depth 0.

2.3 Runs
--------

The runs of ``make model`` are listed in the following table. Constants not named keep their default.

================  ====================================================  =========================================
Run               Settings                                              Exercised
================  ====================================================  =========================================
lifecycle_order   NUM_PACKETS=2 NUM_ITEMS=2                             One unit, victim choice, pins against
                                                                        tag-stage reservation, re-fill after
                                                                        write-back, reports and aging
lifecycle_units   UNIT_TILES=2 NUM_MISS=2 LOW_VALUE=1                   Two fills in flight, hit passing miss
lifecycle_poison  NUM_ERRORS=1 START_TILES=0 LOW_VALUE=1                Fill error, rejected block, write-back
                                                                        error, packets queued behind the fill
lifecycle_clear   NUM_PACKETS=1 NUM_CLEARS=1 NUM_ERRORS=1               Fast clear with and without a new value,
                                                                        partial rectangle, poisoned tile
lifecycle_commit  NUM_PACKETS=2 NUM_ITEMS=3 NUM_COMMITS=1               Surface commit after traffic
                  START_TILES=0 LOW_VALUE=1
================  ====================================================  =========================================

2.4 Properties
--------------

The properties checked in every run are listed in the following table.

======================================================  ==============================================================
Property                                                Meaning
======================================================  ==============================================================
Unexpected message                                      A response or acknowledgement that its receiver's state does
                                                        not expect is an assertion failure
One request per tile and array                          A second depth, HiZ or tile-state request to a tile while one
                                                        is outstanding is an assertion failure
One tag entry per tile                                  No tile is held by two tag entries, so no fill is duplicated
Units and miss entries conserved                        Free count plus entries holding them equals the size
Hit-queue packets find their tile resident              A packet in the hit queue never waits for a fill
Pins match the packets holding the tile                 Pins of a tile equal its packets from the tag stage to their
                                                        last update
No stale read                                           Data read at the data stage or the late update equals the tile
                                                        contents after every older packet of the tile
Unflagged quad on a poisoned tile                       A quad that reads or writes a poisoned tile carries the
                                                        poisoned flag
HiZ range holds the tile contents                       The HiZ range as a reader would see it (resident entry, or
                                                        memory record with the clear-value union) holds the tile
                                                        contents after every packet that passed the HiZ
HiZ poison only on a poisoned tile                      No HiZ poison code survives on a tile that is not poisoned
No write lost                                           With no packet of the tile in flight, the contents as a reader
                                                        of the surface sees them equal the reference contents
Surface commit                                          When the entry is replaced no line and no request of the
                                                        surface remains
Deadlock and liveness                                   No state in which no rule changes the state, and from every
                                                        state the workload can complete, so no fill is lost
======================================================  ==============================================================

The model also states scenarios that must be reached (covers). The older miss holding the only unit while a younger
shader-depth packet waits, a younger hit passing an older miss, a report that the HiZ applies and one that it drops, a
reference number aged out on a resident tile, a HiZ fill of a cleared tile that installs a range differing from memory,
a re-fill after write-back, each fault kind with a packet queued behind the fill, the poison marker behind a
descriptor, the clear writing out a tile with the old value, dropping a dirty tile, rewriting a resident HiZ entry and
clearing a poisoned tile, and the commit writing back each kind of line are all reached. A scenario of a feature that a
run leaves out is reached trivially in that run.

3. Ordering Tracker Model
=========================

3.1 Cycle
---------

The model advances the tracker one clock per step. Inputs (a quad at the tag stage, a shader return, a fill arrival and
a hazard-table parity error) change between clock edges, and several may arrive between two edges. The clock step
reads only the registered state and performs, in one cycle, retirement of the oldest quad with its late test and
hazard decrement, the data stage of one quad and parity recovery. The tables held are listed in the following table.

==================  ==============================================================================
Table               Content
==================  ==============================================================================
Order ring          Quads in primitive order from the tag stage to retirement, RING_SIZE entries
Hit queue           Quads of resident tiles, in order
Miss queue          Quads of filling tiles, in order, head ready when its tile's fill has arrived
Hazard table        NUM_ENTRIES counts with a parity-error flag, positions 1 and 2 share entry 1
Late slots          NUM_SLOTS slots, a free count and the holder of each
==================  ==============================================================================

A quad is early (tested and updated at the data stage), early-reject (read at the data stage, updated at retirement)
or late (updated at retirement). The early test may kill an early or early-reject quad. The data stage takes, among the
two queue heads, the oldest one that is ready and not waiting. A quad waits when it reads the buffer and its hazard
count is not zero, unless it is the oldest quad of the order ring, and when it cannot take a slot. A younger quad takes
a slot only while two are free, so one slot is always kept for the oldest quad.

3.2 Sizes and Runs
------------------

The size constants are listed in the following table.

=============  =======  =====================================================================
Constant       Default  Meaning
=============  =======  =====================================================================
NUM_QUADS      4        Quads in one workload
RING_SIZE      3        Order ring entries
NUM_SLOTS      2        Late slots
NUM_POSITIONS  3        Quad positions, positions 0 and 1 in tile 0 and position 2 in tile 1
NUM_ENTRIES    2        Hazard table entries
NUM_TILES      2        Tiles
RELEASE_BOUND  1        Cycles that the oldest quad may stay queued once its tile is resident
=============  =======  =====================================================================

The runs are ``tracker_two_slots`` (NUM_SLOTS=2) and ``tracker_three_slots`` (NUM_SLOTS=3), both with RING_SIZE=3. With
two slots the younger quads share one slot, which is the late-slot case of the design review. With three slots two
younger quads can be at the shader together, which the same-position hazard between back-to-back quads needs.

3.3 Properties
--------------

The properties are listed in the following table.

===============================================  ===================================================================
Property                                         Meaning
===============================================  ===================================================================
Position updated in primitive order              An update or buffer read of a position finds no older quad of the
                                                 same position with its update pending
Hazard count equals pending late updates         Every entry without a parity error counts exactly the pending late
                                                 updates mapped to it
Hazard count underflow                           A decrement never finds a zero count
Slots conserved                                  Free slots plus held slots equal NUM_SLOTS
Younger quads leave a slot for the oldest        Quads other than the oldest hold at most NUM_SLOTS - 1 slots
Ring never overfills                             At most RING_SIZE quads are in flight
Oldest quad released within the bound            The oldest quad, with its tile resident, leaves its queue within
                                                 RELEASE_BOUND cycles
Deadlock and liveness                            No state in which every step leaves the state unchanged, and every
                                                 quad can retire
===============================================  ===================================================================

The covers of this model are the younger late quads holding every slot but one ahead of an older miss, the oldest quad
meeting a count left by an aliased younger quad, a younger quad waiting on a true same-position hazard, parity recovery
with the oldest quad queued and a younger late update pending, a full order ring and out-of-order shader returns.

4. Results
==========

The results were measured with ``make model`` (``$(MAKE) -C model``), one verifier thread per run, on a shared machine
whose load average was between 14 and 23 on 8 cores. The following table gives the states, the rules fired, the verifier's own
run time and the CPU time of each run, without the compile time of about 25 s per lifecycle verifier and 6 s per
tracker verifier.

===================  =========  ===========  ========  ========  ======
Run                  States     Rules fired  Run time  CPU time  Memory
===================  =========  ===========  ========  ========  ======
lifecycle_order        306,217    1,309,707  36 s      31.4 s    23 MB
lifecycle_units        198,453      923,816  24 s      22.2 s    19 MB
lifecycle_poison       307,605    1,396,344  34 s      25.7 s    23 MB
lifecycle_clear        367,025    1,566,497  38 s      31.2 s    27 MB
lifecycle_commit       188,473      816,328  26 s      24.1 s    14 MB
tracker_two_slots      209,932      737,021  15 s      15.5 s    15 MB
tracker_three_slots    282,030      978,366  22 s      20.4 s    16 MB
===================  =========  ===========  ========  ========  ======

The lifecycle runs take 135 s of CPU time together and the tracker runs 36 s, so each model runs in well under five minutes
on one core. The whole ``make model``, with generation and compilation, took 5 min 54 s of wall time and
5 min 23 s of CPU time.

Every run reports no error and reaches every cover, trivially where the run leaves the feature out.

5. What the Models Leave Out
============================

The lifecycle model leaves out the following.

* Line granularity. A HiZ line of 8 tiles, a tile-table line of 64 tiles, depth lines, banks, the bank arbiter and
  the line interlock are not modeled. One HiZ entry and one tile-table entry stand for each tile.
* Compressed formats. A rejected block is injected on any fill read from memory. Tile states are cleared or raw.
* ECC, scrub, abort, flush, queries and fences, the watchdog, stencil, culling and the cache bypass. Packets use
  compare function ALWAYS and no conservative-depth mode, so a shader-depth packet widens the range to the whole
  viewport range.
* HiZ and tile-table write-back errors. Such a line stays resident and cannot be replaced, so a surface commit could
  not complete. The specification must say how a commit treats it (see decision 21 in section 6).
* Arbitration. Any ready queue head may go first, which is a superset of the oldest-first arbiter.
* Timing of local steps. A memory access and its response are one step. HiZ and tile-table fills are one step. The
  aging of reference numbers is done with the writer-count increment.
* Larger workloads. At most three stream items and two tile packets per workload are checked, and one surface.

The tracker model leaves out the following.

* Two quads per clock. The data stage and retirement handle one quad per cycle each.
* Parity on the order ring and late slots, the watchdog, abort, discard and query markers.
* The depth cache. A miss-queue head becomes ready at a fill event, and the late decrement is made in the retirement
  cycle with no line interlock.
* The packet split. Every packet is one quad.

6. Decisions for the Specification
==================================

Writing the models required the following decisions. Each one holds in the models and is checked by them at the sizes
of section 4.

1.  A tag-stage miss reserves its units, a tag entry and a miss entry at the tag stage, in packet order, once the
    tile's state has been read from the tile table. With no free unit the tag stage waits until an unpinned resident
    tile is evicted. Packets behind it wait.
2.  A packet whose tile is evicting waits at the tag stage until the tile's state has been written after the last
    write response, and packets behind it wait.
3.  The tile state of an evicted tile is written in the tile table before its tag entry is freed, so a re-fill reads
    the new state.
4.  A dirty tile is evicted with its exact range report. A clean tile is dropped with no report. A dirty eviction waits
    while a report of the same tile is pending, so at most one report per tile is in flight.
5.  The HiZ applies pending range reports and poison updates before it tests the next descriptor.
6.  A report is applied only to a resident, unpoisoned HiZ entry whose sequence number equals the report's, and it then
    replaces the range. A report for a line that is not resident is dropped.
7.  The tag stage stores a descriptor's sequence number as the tile's reference number only if fewer than half the
    sequence space of writers have passed since. The tag array drops a stored number once the writer count has
    advanced by half the sequence space.
8.  Half the sequence space must exceed the number of descriptors that can be held between the HiZ update and the tag
    stage. The HiZ stalls while that path is full.
9.  Poisoning sets the tile state to raw first. The HiZ poison code is written only after the tile table has taken the
    new state.
10. The HiZ acknowledges a poisoning through the descriptor stream, behind every descriptor that passed the HiZ before
    the poison code was written. A poisoned tag entry is freed only with no pins, the tile-table acknowledgement and
    that marker received.
11. A depth write-back error turns the evicting entry into a resident, poisoned entry without data, which packets of
    the tile then hit. It is freed as in decision 10.
12. A poisoned entry releases its units and its miss entry when it is poisoned. Its quads read no data.
13. A HiZ fill of a cleared tile reads the tile state at install. The tile-table line is held from the fill request to
    the install.
14. A HiZ line is held while a descriptor in the HiZ queue, a poison update or a clear expansion waits for it. A
    tile-table line is held while a HiZ fill, a tag-stage miss, a poison update, the state write of an evicted tile or
    a clear step waits for it.
15. Fast clear step 1 also waits until no poisoning is in flight, that is no poison update pending and no poisoned
    entry waiting for an acknowledgement.
16. No depth tile eviction starts between the end of step 1 and the end of step 4. A HiZ line in write-back during
    step 3 is not rewritten, and its next fill takes the union with the clear value.
17. Step 3 marks every rewritten HiZ entry dirty and clears its sequence number.
18. Step 4 writes whole tile-table lines without reading them and waits for a line in write-back.
19. A partial clear that changes the clear value writes out, after step 1 and before step 2, every cleared tile of the
    surface outside the rectangle. Its HiZ entry is made resident first (the fill installs the union with the old
    value). A resident depth tile is then marked dirty, and any other tile is written as a raw tile of the old value,
    and its state is set to raw after the write response. The new value takes effect with step 4.
20. A surface commit waits for every earlier packet to retire. The depth cache is then written back and emptied, then
    the HiZ (after its pending reports and poison updates), then the tile table, each after the last write response of
    the one before. The new entry takes effect only then.
21. Open point. A HiZ or tile-table line held after a write-back error blocks decision 20. The specification must
    state whether the commit drops such a line and marks the surface HiZ-unreliable. The models do not cover this
    case.
22. A quad whose early stage reads the buffer (early and early-reject modes) waits on a non-zero hazard count.
    Late-mode quads only increment the count.
23. The oldest unfinished quad is the oldest quad of the order ring that has not retired. The hazard exemption and the
    reserved late slot both use it.
24. A younger quad takes a late slot only while at least two slots are free.
25. Both queue heads read the hazard table every cycle. The arbiter takes the oldest head that is ready and not
    waiting.
26. A hazard check sees every increment of earlier cycles. An increment made in cycle n is seen by a check in cycle
    n + 1.
27. A quad killed by the early test makes no hazard increment and returns its slot in the same cycle.
28. A hazard parity error is detected when a queue head or a retiring late update reads the entry. During recovery the
    oldest quad still issues. Its increment and decrement of the bad entry are dropped, and the entry is zeroed when
    no late update is pending anywhere.
29. The oldest quad, once its tile is resident, leaves its queue within one cycle.

7. Counterexamples and Directed Tests
=====================================

The following table lists every counterexample found while the models were written, each with the change it forced
and the directed top-level test that should cover it. Rows C1 to C4 and T1 came from the first version of the models,
which followed the architecture as written. Rows C5 to C8, T2 and T3 came from copies of the finished models with one
rule removed (the committed models never contain such a switch), and show that the rule is needed. C6 needs three
packets and two units, and its copy was limited to early packets that cover the whole tile to keep it small.

.. list-table::
   :header-rows: 1
   :widths: 5 30 15 50

   * - Id
     - Failing case
     - Fix
     - Directed test stimulus
   * - C1
     - A tile is drawn and evicted, its write-back returns SLVERR and a fast clear covering it is next in the stream.
       The clear drops the poisoned entry while its poison updates are still in flight.
     - Decision 15
     - Draw a tile, force its write-back with SLVERR, and send a fast clear of the tile right behind. Check the fault
       record, that the tile reads back as the clear value and that no quad after the clear is poisoned.
   * - C2
     - A descriptor waits between the HiZ and the tag stage while the writer count wraps. Its number looks new, and the
       range report it enables overwrites a newer widening.
     - Decisions 7 and 8
     - In a build with the smallest sequence width, hold the tag stage (pinned tiles and no free unit) while packets of
       other tiles pass the HiZ, then evict the waiting packet's tile. Check that no later packet that passes the exact
       test is culled, and assert the width rule at elaboration.
   * - C3
     - A fill error poisons tile T while a second packet of T has passed the HiZ but not the tag stage. Both
       acknowledgements arrive, the entry is freed, and the second packet re-fills T and writes it unflagged.
     - Decision 10
     - Send two packets of a cold tile back to back and return SLVERR on the fill. Check that every quad of both
       packets carries the poisoned flag and that one fault record is logged.
   * - C4
     - A write-back error poisons tile T. The HiZ poison code lands and its line is evicted and re-filled while the
       tile table still says cleared, so the fill drops the poison and the next packet of T runs unflagged.
     - Decision 9
     - Draw a cleared tile, evict it with SLVERR on its write-back, force its HiZ line out and back in (draw tiles of the
       same HiZ set), then draw the tile again. Check the poisoned flag on its quads.
   * - T1
     - A hazard parity error is detected while the oldest quad waits in the miss queue and a younger early-reject quad
       is at the shader. Recovery waits for the younger late update, which waits for the oldest quad.
     - Decision 28
     - Inject a hazard-table parity error while an early packet waits for a fill and a younger late-mode packet of
       another tile is at the shader. Check that both retire and that the final buffer is correct.
   * - T2
     - Without the reserved slot, younger late-mode quads from the hit queue take every slot ahead of an older miss,
       whose quad then has no slot when its fill lands.
     - Decision 24
     - Send an early packet of a cold tile followed by enough late-mode packets of resident tiles to take every slot,
       and hold shader returns. Check that the older quad issues when its fill lands and that all quads retire.
   * - T3
     - Without forwarding, an early quad checks the count before the increment of the late quad of the same position
       issued one cycle earlier, and updates first.
     - Decision 26
     - A shader-depth quad followed by an early quad on the same pixel, issued back to back from the hit queue. Check
       the final buffer against in-order processing.
   * - C5
     - With units reserved at decode, an older early packet misses on tile A, a younger shader-depth packet hits and
       pins resident tile B, and the decode of A waits for B's unit.
     - Decision 1
     - Fill the cache with resident tiles, send an early packet of a cold tile and then shader-depth packets of the
       resident tiles, and hold shader returns until the fill lands. Check that all quads retire.
   * - C6
     - Without aging, a packet writes 0 to tile T and completes, a packet of another tile advances the writer count,
       and a packet writing 1 to T gets the first packet's number again. T's eviction report of range 0 carries that
       number and removes the widening to 1.
     - Decision 7
     - In a build with the smallest sequence width, keep T resident and idle while other tiles take the writer count
       around once, then draw T and evict it. Check that no later packet that passes the exact test is culled.
   * - C7
     - A HiZ fill of a cleared tile installs the union with the clear value but is left clean. The line is dropped, the
       tile is written back as raw, and the next fill installs a record without the clear value.
     - The union line is marked dirty
     - Fast-clear a tile whose HiZ record is stale, draw part of it, force its HiZ line out, then force the depth tile
       out. Check that a packet the exact test passes on the undrawn part is not culled.
   * - C8
     - A partial clear with a new value leaves a cleared tile outside the rectangle in the cleared state, so it reads
       back with the new value.
     - Decision 19
     - Fast-clear the whole surface to one value, then clear a rectangle to another value. Check that tiles outside
       the rectangle read back with the first value.

The traces of C1 to C4 and T1 were taken from the first model versions. The trace of T2 is reproduced in section 8
because it is the case the design review raised.

8. Late-Slot Deadlock Trace
===========================

The tracker model with the slot rule replaced by "a slot is free when one is free" deadlocks in the following steps,
with NUM_SLOTS=2 and RING_SIZE=3. In that copy parity injection is off and the release-bound invariant, which fails
first, is removed, so that deadlock detection reports the case.

======  ==================================================  ====================================================
Step    Event                                               State after
======  ==================================================  ====================================================
1       Quad 0, early, position 0, enters the miss queue    Tile 0 filling
2       Quad 1, early-reject, position 2, hit queue
3       Quad 2, late, position 2, hit queue
4       Clock                                               Quad 1 takes a slot and issues, count 1
5       Shader returns quad 1                               Quad 1 waits for retirement
6       Clock                                               Quad 2 takes the last slot and issues, count 2
7       Shader returns quad 2
8       Fill of tile 0 arrives                              Quad 0 ready, no slot free
9       Clock, clock                                        No change, deadlock
======  ==================================================  ====================================================

Quads 1 and 2 retire only after quad 0, and quad 0 needs a slot that only their retirement frees. With the rule, quad 2
cannot take the last slot at step 6 because it is not the oldest quad, so quad 0 takes it at step 9.
