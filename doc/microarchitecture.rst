==============================================================================
Willemite-HiZ Microarchitecture
==============================================================================

.. contents::
   :local:
   :depth: 1

==============================================================================
1 Structure
==============================================================================

The block is a chain of units that pass a tile descriptor, then quads, from
the rasterizer port to the color back end port. A tile packet is written once
into a packet store, and only a small descriptor (store index, tile, surface,
draw index, range, quad mask and flags) travels through the tag stages. The
coverage and plane are read back when the packet is split into quads. A
second path around the shader carries quads that return for a late test, and
a memory path behind the caches serves fills and write-backs.

The units and the storage each one owns are listed in the following table.
Every name carries the ``wz_`` prefix, and the signal prefix is the one used
in ``source_destination_meaning`` names.

=================  ======  ===============================================  ==================================
Module             Prefix  Function                                         Storage
=================  ======  ===============================================  ==================================
wz_tile_front      front   Input port, events, draw-state and surface       Draw-state table (16), surface
                           tables, conservative range, quad mask            table (4), packet store
wz_hiz             hiz     HiZ cache, tile test and update                  HiZ records, 8-way
wz_depth_cache     cache   Tags, miss tracker, hit and miss queues, line    Data banks, tags, miss tracker,
                           access, pins, eviction, flush                    fill buffer
wz_quad_split      split   Head arbitration, packet store read, quad        None
                           split, hazard and slot request
wz_sample_interp   interp  Plane evaluation and format conversion           None
wz_early_test      early   Bounds, stencil and depth test with update       Pipeline only
wz_order_tracker   order   Order ring, late slots, hazard table, shader     Order ring, late slots, hazard
                           ports, retirement, watchdog                      table
wz_late_test       late    Clamp, NaN, discard, late test with update       Pipeline only
wz_tile_table      ttab    Tile-state cache, clear values                   Tile-state lines
wz_mem_if          mem     Addresses, AXI master, ID steering, merging      Request queues, write buffer
wz_control         ctrl    APB registers, interrupt, flush, queries,        Registers, staging tables,
                           counters, fault FIFO                             fault FIFO
=================  ======  ===============================================  ==================================

Shared types and the register map are in ``wz_pkg``. RAMs, SECDED, parity,
FIFOs, the voted three-copy register and the reset synchronizer are wrappers
in ``rtl/common``. The pools of
memory IDs (HiZ fill slots, HiZ and tile-table write-backs and the tile
table's raw tiles) share ``wz_id_pool``, which sets a busy bit and keeps a
record when an ID is taken and clears the bit when its response returns. Each unit
has a checker module bound to it that holds its assertions.

A module is split once it holds more than about 600 lines of logic. Port and
signal declarations, instance port connections, comments and lone ``begin``
and ``end`` lines are not counted as logic. The largest files are listed in the
following table with the reason each is kept whole.

======================  =====  =====  ==================================================
File                    Lines  Logic  Reason kept whole
======================  =====  =====  ==================================================
wz_top.sv                1105     67  Top level, instances and their connections
wz_dc_miss.sv            1152    467  Miss entries, fill-buffer ring, fill writer and
                                      decoder feed share the fill-slot state
wz_dc_tags.sv             917    345  One tag pipeline: lookup, decision, queue push
                                      and entry updates (victim and notify are split)
wz_codec_enc.sv           859    352  Encoder slots and fit pipeline around one tile
                                      buffer
wz_hiz.sv                 833    197  Unit top, mostly submodule connections
wz_depth_cache.sv         825     94  Unit top, mostly submodule connections
wz_mem_wr.sv              762    257  Write queues and merging (data buffer is split)
wz_tile_front.sv          746    230  Input pipeline (commit sequencing is split)
wz_line_hold.sv           701    325  One held-line table with its read and write ports
======================  =====  =====  ==================================================

==============================================================================
2 Pipeline
==============================================================================

2.1 Flow of a tile packet
-------------------------

A tile packet moves through the stages below. The HiZ queue and the hit queue
are bypassed when they are empty.

1. The tile front writes the packet into the packet store, reads its draw
   state, resolves the test mode and forms the quad mask and the conservative
   range.
2. The HiZ unit looks the tile up. A miss requests a fill and parks the
   descriptor in an in-order queue while later tiles are looked up. At the
   queue head the tile is tested and its record updated. A culled packet
   frees its store entry and ends here, and so does every tile packet tested
   during a discard abort.
3. The depth cache allocates one order-ring tag per quad, looks the tile up
   and places the descriptor in the hit queue or the miss queue. A miss
   reserves the tile's data units, takes a tag entry and a miss entry, and
   requests the fill.
4. The data stage takes the oldest ready queue head, reads the packet store
   once, and splits the quad mask into quads. Each quad obtains a hazard grant
   and a late slot before it is interpolated and tested by the early test.
5. A quad with surviving coverage is issued to the shader. A quad with none is
   killed and frees its slot.
6. Returns are accepted at once. Quads retire in ring order. A quad that needs
   a late test is tested at retirement, then reported.
7. The color back end receives every issued quad in ring order.

2.2 Hit latency
---------------

The requirement limits the early-test hit latency to 14 cycles, from the cycle
a packet is accepted to the cycle its first quad is valid at the shader port,
with HiZ and depth-cache hits and empty queues. Each stage holds at most one
32-bit add with its muxing, and a RAM read, an ECC decode and a tag compare
each take a stage of their own. The cycles of the built path are listed in the
following table, which ``perf_latency.scn`` measures as 16 cycles
(``make test``). The scene also prints the first cycle of each stage after the
accept (``MEASURE latency_stages``), and the table agrees with it. Work in one
row runs in parallel.

=====  ====================================  ==================================  ==================================
Cycle  Tile front and HiZ                    Depth cache and data stage          Pixel path
=====  ====================================  ==================================  ==================================
0      Packet accepted, plane registered
1      Input register, store write, draw
       state, test mode, quad mask.
       Descriptor to HiZ L0, tile index.
       Corner terms summed
2      HiZ L1 tag compare. Clamp and
       vertex range
3      HiZ L2 hit, queue bypass. Format
       conversion, first stage
4      HiZ S1 record read. Format
       conversion, second stage
5      HiZ S2 SECDED decode. Floor and
       ceiling codes
6      HiZ S3 range joins, forwarding,       Tag compare with every entry on
       test and update decision              the key HiZ shows from S3
7      HiZ S4 record write, descriptor to    Tag decision, ring allocation,
       the depth cache (queue bypass)        hit-queue push and bypass to the
                                             split, store read issued,
                                             forward-window compare
8                                            Forwarded entry, quad selected,
                                             hazard and slot grant
9                                                                                Split output register. Line read
                                                                                 issued, plane evaluation starts
10                                                                               Plane evaluation, pixel bases and
                                                                                 sample offsets. Line read accepted
11                                                                               Plane evaluation and clamp. Bank
                                                                                 RAM read
12                                                                               Format conversion, first stage.
                                                                                 Line response
13                                                                               Format conversion, second stage.
                                                                                 Stored samples extracted
14                                                                               Bounds, stencil and depth test
15                                                                               Early result to the tracker
16                                                                               Tracker input register,
                                                                                 ``shd_issue_valid``
=====  ====================================  ==================================  ==================================

The 14-cycle budget depends on four overlaps. Their state in this release is
listed below.

* The HiZ tag and record read start from the tile coordinates in cycle 1,
  beside the range computation, so only the HiZ test (cycle 6) follows the
  range. This is built (section 3.2).
* The depth-cache tag compare runs on the tile key that HiZ shows from S3
  (cycle 6), so the decision, the ring allocation and the hit-queue push take
  place in the cycle HiZ offers the descriptor (cycle 7). This is built
  (section 3.3). The compare starts one cycle ahead of the offer rather than
  in cycle 1, which gains the same cycle.
* The hit queue offers a grant pushed into it while empty as the head in the
  push cycle, so the store read is issued in cycle 7 and the entry arrives
  from the store's forward window in cycle 8, when the quad is selected
  (sections 3.1 and 3.3). This is built.
* The line read of the early test is issued in the cycle the quad leaves the
  split, in parallel with interpolation (cycle 9). This is built, but the
  line reaches the test no sooner than the interpolated depth.

Against the budget, the path loses 2 cycles between the split output and the
test, where interpolation takes five stages (three of plane evaluation and two
of conversion) against three in the budget. The early tag compare and the
hit-queue bypass removed 2 cycles from the 18 of the previous release.

The 2 cycles cannot be removed in the interpolator alone. The stored samples
are extracted in the cycle after the line response, four cycles after the read
is accepted, and the read is accepted one cycle after the quad leaves the
split, so the test cannot come earlier than the fifth cycle after the quad
leaves the split, whatever the interpolator does. Issuing the line read from
the split's selection (cycle 8), with the quad's line address formed there,
brings the extracted samples to cycle 12, but alone it gains nothing, because
the interpolated depth is still ready only in cycle 14.

The interpolator cannot be brought to three stages under the rule of one add
per stage. The 15 terms of a sample can be reduced to two vectors by
carry-save layers, and the 44-bit add that resolves them split over two
stages, which gives two stages of evaluation. The conversion needs the
resolved and clamped sum, because the leading-one search and the unorm
rounding each work on it and each adds to it, so it keeps its two stages. The
interpolator is therefore four stages at best, and whether the first of them
(the sample-position select, six carry-save layers and the low half of the
add) meets 2.22 ns has not been synthesized. The first stage of the present
evaluation, with up to four 44-bit slope terms in series, failed setup in an
earlier release (section 5 of the sign-off document).

With the line read issued from the split's selection and a four-stage
interpolator, the test would move to cycle 13 and the hit latency to 15
cycles. Neither change is built in this release, because neither alone gains
a cycle. The early read would also need the hazard grant of cycle 8 to cover
it, so that a read issued for a quad the split then does not send leaves no
lock and no bank request behind.

==============================================================================
3 Units
==============================================================================

Every unit follows the same stream rules. A payload is held stable while valid
is high and ready is low, and a transfer is a cycle with both high. In a
two-lane stream lane 0 is the older quad, lane 1 is never valid without lane 0
(the shader return port excepted), and both valid lanes move together under a
single ready. No unit raises a valid or a ready while it is in reset. A ready
that must be high in every cycle outside reset (``shd_return_ready``) and
every port enable of the tile front, tracker and memory interface come from
``reset_done``, the out-of-reset flag that the reset synchronizer keeps in a
flop beside its release flop, so the reset net is never used as logic. A unit
drives exactly the signals whose names begin with its own prefix.

3.1 Tile front
--------------

The tile front accepts one packet per cycle. A tile packet with no covered
sample is dropped. Every other tile packet is written into the packet store
(QUADS_IN_FLIGHT entries of 612 bits in a RAM wrapper with a free list), and a
descriptor is sent to HiZ (``front_hiz_desc``), which passes it on to the
depth cache. The descriptor carries the surface, format and sample count of
the packet's draw state, the quad mask and its population count, the test
mode, and the flags that the later stages need: full coverage, depth write,
stencil write, stencil test and whether the tile is needed at all (depth
test, stencil test or bounds test enabled).

The descriptor leaves in the packet's first cycle, before its range is known,
so that the HiZ lookup runs beside the range computation. The range codes and
the covered-sample count follow five cycles later through an in-order range
queue of 32 entries (``front_hiz_range``), which HiZ pops when the descriptor
reaches its test. Descriptors and markers each take one range entry, and a
marker's range is zero. The port reserves a descriptor slot, a range slot and
a store entry for every packet it takes, so it stalls while any of the three
is exhausted and nothing behind it stalls.

The stages from the packet to the descriptor and its range are listed in the
following table. The figures hold with empty queues and are measured by
``unit-front``.

=====  ======================================================================
Cycle  Work
=====  ======================================================================
0      Packet accepted. Plane A and the B and C steps registered at the port
1      Input register, store write, draw state, test mode, quad mask.
       Descriptor valid through the queue bypass. A and the steps of the
       corner minimum and maximum summed
2      Clamp to [0, 1] and intersection with the vertex range
3      Format conversion, first stage
4      Format conversion, second stage
5      Floor and ceiling codes, registered
6      Range valid through the range-queue bypass
=====  ======================================================================

The corner minimum and maximum are taken from the signs of B and C, so each
is a sum of three terms with no compare. The sum is taken in the stage after
the port, because an add behind the port's input delay does not fit the
cycle (section 5 of the sign-off document). The clamp is a select on the sum's top bits
and shares its stage with the vertex-range compare. The two conversion
stages belong to ``wz_depth_convert``, which the early and late tests share.

Events are decoded in stream order, and the port takes no packet after an
event until the event has taken effect. A draw-state commit counts the quads
in flight per draw index (up by the quad count when a descriptor is formed,
down by one per release pulse from the early test or the tracker, up to four
pulses a cycle, and down by the packet's quad count when HiZ culls it) and
copies the staging entry when its index reaches zero. A surface commit waits
until no quad in flight uses a draw state of that surface, asks the depth
cache, then the tile table, then HiZ to write back and invalidate the surface
index (one-cycle request, one-cycle done), and then copies the staging entry.
A fast clear waits until every quad count is zero and the pipeline is empty,
sends the rectangle and clear value of the staging entry to the depth cache,
HiZ and the tile table in turn (valid and ready, then a one-cycle done from
each), and copies the clear value and rectangle into the active entry. Query,
fence and fast-clear events also become marker descriptors with one ring entry
and no quads. The active tables are flops, reset to zero, and are broadcast to
every unit. Each entry of the draw-state and surface tables is a
``wz_vote_reg``, held three times, and every unit reads the bit-by-bit vote,
which costs one gate level on the broadcast where a SECDED decode would cost a
stage. A copy that disagrees with the vote is rewritten from it in the next
cycle. The entries rewritten in a cycle are counted in a register, and the
count is added to COUNTER 8 one cycle later. While control holds the input,
the port is not ready. The tile front reports idle when it holds no packet, no
commit or clear is pending and no fault record waits. The commit and
fast-clear sequence and the two active tables form the module
``wz_front_commit``, which takes the event from the port with the
pipeline-empty and quad-count conditions and drives the invalidate and clear
handshakes and the table broadcast.

The data stage reads a store entry by index, and the data arrives exactly two
cycles later (``STORE_RD_LAT``). The read frees the entry. The four newest
entries are also held in a forward window of flops beside the RAM. A read that
finds its index there is answered one cycle after the read on
``front_split_store_fwd_valid`` and ``front_split_store_fwd_data``, so a
packet that reaches an empty hit queue soon after it was written skips the RAM
round trip. The newest match wins, because an index that was freed and
allocated again can still sit in an older place. The window holds the same
SECDED words as the RAM and is decoded in the read cycle, after the index
compare and before the forward register. A single-bit error in the window is
corrected and counted. A window word that cannot be corrected is not
forwarded, so the read completes from the RAM copy one cycle later, and the
window's error is counted as corrected when that copy decodes. The RAM copy of
a forwarded entry is still decoded, and an error in it is counted as
corrected, because the window's copy was used. The store and the
two side RAMs below are written one cycle after the entry is allocated, so that
the new index reaches the descriptor without driving the address pins of every
RAM macro. No entry is read that early. A HiZ cull frees
the entry through a second free list, because a cull and a read can free two
entries in one cycle. The quad count of each entry is kept in a small RAM
beside the store for the cull. The surface, tile and draw index of each entry
are kept in another, read with the entry, so that an uncorrectable error in
the read data is logged as a FAULT_ECC_STORE record (fault source 5) and
flagged on ``front_split_store_rd_poisoned``. The split keeps that flag with the
packet's context, clears the coverage of every quad of the packet so that each
retires unissued, and sends the packet's cache entry to the tags as a poison
event (``split_cache_poison``). The tag entry shows the poison two cycles
later, so the split also marks the contexts of that entry that it has already
read ahead, and the heads it reads in those two cycles, as poisoned. Every
later packet of the tile therefore completes with the poisoned flag. A
corrected read is counted in COUNTER 8.

3.2 HiZ unit
------------

The HiZ unit holds one record per tile in an 8-way cache of HIZ_ENTRIES
tiles with 8 index-consecutive tiles per line, so 512 lines in 64 sets at the
default size. Tags and line state are flops. The records are held in eight
1R1W RAMs, one per tile position of a line, so that a line is read whole and
a single record is written without a write mask. Each RAM word carries the
32-bit record under SECDED (39,32) and the 12-bit writer number with its
valid bit under a second SECDED code. The number never goes to memory.

Every request passes three lookup stages and then an in-order queue of 16
entries in front of a four-stage record pipeline. The stages are listed in the
following table. A hit found in L2 with nothing queued ahead of it issues into
S1 in the same cycle, and a result that finds the descriptor queue empty is
offered to the depth cache from S4 directly.

=====  ================  ===========================================================
Stage  Module            Work
=====  ================  ===========================================================
L0     wz_hiz_lookup     Choice among held poison requests and the request ports, tile index
L1     wz_hiz_lookup     Tag compare of the 8 ways of the set
L2     wz_hiz_lookup     Hit or allocation, fill request, pin, queue entry or bypass
Q      wz_hiz            In-order queue, head waits until its tile is valid
S1     wz_hiz_pipe       Record read of the whole line, draw-state codes
S2     wz_hiz_pipe       SECDED decode of 8 records and 8 writer numbers
S3     wz_hiz_pipe       Range from the tile front, forwarding, test and update rules
S4     wz_hiz_pipe       SECDED encode, record write, descriptor, cull and counters
=====  ================  ===========================================================

The queue is a ``wz_fifo_ram_ecc``, the RAM FIFO whose words carry SECDED
(72,64), encoded and decoded by ``wz_secded_words_enc`` and
``wz_secded_words_dec``, and a second copy of the tile, packet and marker
fields under a code of their own. Only the zero-syndrome test lies in the head path. A failing
head is withheld for one cycle while its decoded copy is registered, so a
bypassed hit never passes the check and its latency is unchanged. A corrected
word is counted when its operation leaves S4, and an uncorrectable one poisons
its tile at S3 as an uncorrectable record does.

Each poison port has a one-entry intake register, and a request is taken
whenever the register of its port is empty. It enters L0 directly when L0 can
take an operation and nothing is held, and waits in the register otherwise.
Held requests enter L0 at the next cycle in which L0 can take an operation,
the tile-table request first, and no report or descriptor is taken while a
request is held or offered. The take of a depth-cache request therefore never
waits for L0, which waits for the descriptor output. HiZ is not idle while a
request is held.

In the cycle a depth-cache poison request is taken, its tile is compared with
every descriptor that HiZ holds between L0 and its output, and a match marks
the descriptor. The mark is the descriptor's ``poisoned`` bit, which the tile
front sends at 0. The places are listed in the following table.

=========================  =====  ===========================================================
Place                      Marks  Holder of the mark
=========================  =====  ===========================================================
L1                         1      ``l1_op_q``
L2, bypass into S1         1      ``l2_op_q``, applied to the queue or S1 on a move
Operation queue            16     Flop copy of tile and mark per slot (``wz_hiz_mark_queue``)
Queue head                 \-     Mark of the head slot, applied on issue into S1
S1, S2, S3                 3      Operation of the stage, applied on the move
S4 and its direct offer    1      ``s4_poisoned_q`` and ``s4_direct_q``
Descriptor queue           8      Flop tile and mark per slot (``wz_hiz_mark_queue``)
=========================  =====  ===========================================================

The operation queue is a RAM, which cannot be searched, so the flop copy of
each slot is written and read with pointers that follow the queue's own. Each
compare is a flop against the request's tile, registered into a mark bit, and
a descriptor that moves in the cycle of the take is compared on its way into
the next place. L0 needs no compare, because no descriptor is taken in a
cycle that takes a depth-cache request. A marked descriptor is tested at S3
as a poisoned tile: neither culled nor accepted, no record update and no
direct range, with the writer number of a record that has none. A descriptor
compared at S3 or later leaves with ``poisoned = 1``, ``hiz_accept = 0`` and
``direct_update = 0``. A marked descriptor waiting in the descriptor queue
changes only in these fields. Tile-table poison requests mark nothing.
COUNTER 2 counts a descriptor as it leaves for the depth cache with
``hiz_accept = 1``, after any mark, so a descriptor marked after its test is
not counted as accepted.

The intake and the marks close two gaps between HiZ and the depth cache.
The depth cache frees a poisoned entry only after HiZ takes its request, and
HiZ no longer waits for the depth cache to take a descriptor before it takes
the request, so the entry returns within a few cycles. A descriptor that HiZ
tested before the poisoning either meets the depth cache's poisoned entry or
carries the mark, so it never fills the tile from memory unpoisoned.

A descriptor enters L0 in the cycle after its packet is accepted and reaches S3
no earlier than five cycles later, which is the cycle in which the tile front
delivers its range. The range is therefore always waiting when the descriptor
is tested, which the HiZ checker asserts.

A line is pinned from L2 until its request leaves S4, so it cannot be
evicted while a request waits for it. A miss takes a free way, else a clean
unpinned one in round-robin order. When only dirty lines are left, L2 starts
the write-back of one of them and holds until its response frees the way, so
a set full of dirty lines costs one write round trip. A line kept after a
failed write is chosen only when no other way can be freed, and is then
written again in the same way. A tag written by an
allocation in L2 is compared again for the request behind it in L1.

The record pipeline never stalls. An operation enters S1 only when the
descriptor queue, the fault queue, the tile-state update queue and the
write-back queue can take everything already in the pipeline, so a full
downstream queue holds the issue stage and nothing else. Because the RAMs
return the old word when a row is read and written in one cycle, S3 takes
the record from the writes of the three previous cycles when they name the
same line and tile. Every update (widening, report, poison,
install and clear) therefore reaches the test of each later request on its
tile, however close behind it the request is, and the HiZ checker compares
the record used at S3 with a shadow of every record write. A descriptor that
writes no depth carries the writer number of its record as S3 found it to the
depth cache, so that a report which includes it can still be applied, and the
checker compares that number with the shadow too. The writer count itself
goes to the depth cache on ``hiz_cache_writer_count``.

A full-coverage writer under rule 2 of the HiZ update rules only widens the
record at S3. The range that rule 2 gives, computed from the record before
the widening, leaves S4 on the descriptor (``direct_update``, ``direct_lo``,
``direct_hi``) and comes back from the depth cache as an ordinary report with
the writer's number. The record is not narrowed earlier, because the writer's
fill can still be rejected or fail, and the writer then writes nothing.

Until that report arrives, the tile's provisional range carries the direct
range to the test. ``wz_hiz_pend`` holds HIZ_PEND_ENTRIES (32) provisional
ranges in flops, one per value of the low five bits of the tile index, which
are the tile's position in its line and the low two bits of its line index.
Each entry holds the surface, the line index, the range and the number of the
writer that set it. A writer of another tile with the same low bits replaces
the entry, which loses only culls. The table is read at S2, beside the record
read, and the entry's tile is compared there and registered. The operation
ahead, at S3 in that cycle, writes its entry at the same clock edge, so the
index and tile compare with it are registered as well, and S3 takes that
write in place of the read when the indices match. S3 tests the packet
against the provisional range with a second copy of the compare and bounds
conditions, in parallel with the record compare. A packet that is not culled
against the record but is culled against the provisional range leaves S4
with ``cull_pending = 1``, ``hiz_accept = 0`` and ``direct_update = 0``. It is
not a writer, is not counted in COUNTER 0 or 1, keeps its store entry and is
queued for the depth cache as any other packet.

The entry changes on the events listed in the following table. An update from
S3 is applied after a give-up from S4 at the same edge, because the operation
at S3 is the younger one, and a surface give-up is applied last.

========================================================  =====  ==============================
Event                                                     Stage  Entry
========================================================  =====  ==============================
Writer with a direct range (rule 2)                       S3     Set to the direct range
Other writer of the tile                                  S3     Widened by the writer's range
Descriptor marked or tested as poisoned                   S3     Given up
Report applied with the number of the writer that set it  S3     Given up
Record written with the poison code by any operation      S4     Given up
Record rewritten by a fast clear                          S4     Given up
Fast clear or surface invalidate taken                    \-     Every entry of the surface
Surface marked HiZ-unreliable                             \-     Every entry of the surface
Abort, abort mark or lost line tag                        \-     Every entry
========================================================  =====  ==============================

The surface give-ups are registered once in ``wz_hiz`` before they reach the
table. The test ignores the provisional range of a poisoned record, a marked
descriptor and a HiZ-unreliable surface directly, so the extra cycle opens no
window. A descriptor marked after S3 leaves with ``cull_pending`` cleared
together with ``hiz_accept``, so a descriptor with ``poisoned = 1`` never
carries a provisional cull.

The table keeps no state in the HiZ cache. A line that is evicted and filled
again leaves its tiles' provisional ranges in place, and the refilled record,
which holds no writer number, never gives them up through a report. The range
stays conservative because only writers change a tile's samples between the
set and the give-up, and every writer passes S3 and widens the range whether
or not its line is resident. The writer number in an entry only decides when
a report gives the range up, so a number that has wrapped can at worst give
a range up early.

During a discard abort S3 treats no packet as a writer, and S4 drops every
tile packet that it does not cull. A dropped packet leaves through the cull
port, which frees its store entry and its draw-state count, so it takes no
order-ring tag. It is counted neither as culled nor as accepted. The writer
rule and the drop both follow the abort signal of the cycle in S3, so a
packet is never a writer and dropped at once.

Four fill slots keep four line misses in flight, and hits to other lines
pass under them through the queue. The slot offered to the memory interface
is held until it is taken. A fill asks the tile table for the states of the
line's 8 tiles, one slot at a time so that the tile position is the query ID,
and installs the line once its data and all states are in. The requesting
tile is asked first and alone, and the other seven follow its answer, so a
tile-state line read that the fill starts names the requesting tile. When
that answer is poisoned the other tiles are not asked, and the install takes
only the requesting tile, with the poison code, as for a read error. Any
other tile answered poisoned is installed with the poison code. A
cleared tile takes the union of its memory record and the clear value, and a
poison code in the record is then ignored. A line whose installed records
differ from memory becomes dirty. The fill request names the tile that
missed, so a read error is logged against that tile, while the memory
interface reads the whole line beat. A read error installs only the
requesting tile, as poisoned, and sends its RAW state to the tile table. The
other tiles stay invalid, and the first request that meets one at the queue
head reads the line again.

Write-backs read the line through the same pipeline, so they see every
earlier update, and write only the resident records (strobes per record).
The pending-write records, the request queue and the data queue are in
``wz_line_wb``, which the tile table uses as well, with twelve write IDs
here. A line being written back stays resident and valid until its
response, so its data stays in the RAM beside the record, a later miss on it
cannot occur and no read overtakes a write of the same address. After an
eviction response the line is dropped unless it was pinned or written again
meanwhile. An error response keeps the line dirty and excluded from
replacement (``meta_held_q``), so the next request never reads the older
record from memory. A later write response without error ends the exclusion.
``meta_fails_q`` counts the failed writes of each line in a row. The fourth
failure of a write that is not part of a surface invalidate drops the line
once it has no pins, and marks its surface HiZ-unreliable.

``meta_poison_q`` holds one bit per record of each line, set when S4 writes
the poison code into the record and cleared when it writes any other value
or the line is allocated. A dropped line whose bits are not all clear passes
them to ``wz_hiz_lost``, a table of 4 entries of surface, line index and
tile mask, where a drop of a line already in the table merges its mask. The
table is compared with the surface and line index of the fill slot that S3
installs, and a match adds its tiles to the poisoned tiles of the install, so
the refilled line holds the poison code again and is written back with it.
The fast clear removes the tiles of its rectangle when it completes, and a
surface invalidate removes every entry of its surface. A drop that finds the
table full sets a per-surface bit instead, and every descriptor of that
surface issues into S1 marked, until a fast clear of the whole surface.

Flush, surface invalidate and fast clear are walks over all lines, after the
lookup stages, the queue, the pipeline and the fills have drained. The walk
looks at eight lines at a time and moves straight to the next line that needs
work, so it takes one cycle per group of eight lines (64 cycles at 4,096
entries) and one cycle per line it acts on. A fast clear and a surface
invalidate also wait for earlier write-backs to be answered.

A surface invalidate writes back the dirty lines of its surface and drops the
clean ones. The tile front copies the new surface entry only after the walk
reports done, so every write-back of the walk still goes to the old entry's
address. When a write response of the walk carries an error, the walk makes
another pass over all lines once every response is in, and that pass writes
the kept lines of the surface again. After ``HIZ_INVAL_TRIES`` (4) passes with
a failure, a last pass drops the surface's remaining lines without writing
them, so the walk always ends and no line of the old entry is left for the
new one. Each pass costs one cycle per group of eight lines plus a write round
trip. A fast clear also waits for its own write-backs. It rewrites
the resident records of the rectangle to the clear value's range without a
writer number, and a clear of the whole surface ends the surface's
HiZ-unreliable state. An uncorrectable record found by any operation becomes
the poison code, its tile state is set to RAW, and a fault record is queued
in the same cycle. A write-back that finds several queues one note with a
mask of their tiles, which then gives one record and one tile-state update
per tile. A single-bit error is corrected and written back.

Each line tag is held twice, the second copy complemented so that synthesis
keeps both, and each copy has its own SECDED code (6 check bits over the 17
tag bits at 4,096 entries). Both copies of every line are decoded in parallel,
and every reader (the L1 and L2 compares, the walk and the write-back address)
takes the corrected first copy unless it is uncorrectable, and the corrected
second copy otherwise. The choice is made per line in front of the way
multiplexers, so the lookup keeps its stages. The decoder lies in the L1
compare path in place of the former parity tree, and its slack has not been
measured, because the HiZ unit does not yet finish synthesis. One line per
cycle is checked for repair, the line that L2 has just queued a request for or
else the next line of a running pointer, so a resident line is checked at
least once every 512 cycles at 4,096 entries. A line with an error in either
copy has both copies rewritten from the decoded tag one cycle later, counted
as corrected. The rewrite waits for a cycle in which S4 counts no corrected
record and no line is allocated, and an allocation of the line cancels it.

A line whose copies are both uncorrectable, or both decode and disagree, is
lost. It is detected in the cycle the error appears, because every line is
decoded. A lost line never hits, the walk skips it, and the victim choice
treats it as clean, so it is never written back and is replaced once its pins
are released. A victim already queued for eviction is dropped from the
eviction queue without a write-back when its tag is lost. Its tiles cannot be
named, so one record (cause 11, every other field 0) is queued behind the
tile records and every surface is marked HiZ-unreliable. The records that the
line held since its last write-back are lost, which the marking covers until
a fast clear of the whole surface rewrites them.

A descriptor that hits is offered to the depth cache 6 cycles after HiZ takes
it, measured by ``make unit-hiz``, and 7 cycles after its packet is accepted.

3.3 Depth cache
---------------

The tag stage takes one descriptor per cycle. A marker gets one ring entry and
nothing else. A tile packet gets as many consecutive ring entries as it has
quads, starting at the tag the tracker offers, and its tile is looked up.
HiZ shows the tile key of the descriptor in its S3 stage
(``hiz_cache_peek``), and the key is compared with every entry in that cycle.
S3 always moves to S4, so when S4 offers the descriptor directly in the next
cycle (``hiz_cache_desc_direct``) and the decision stage is empty, the
decision, the ring allocation and the queue push take place in the cycle of
the offer. A descriptor offered from HiZ's output queue, or one that finds the
decision stage busy, is compared in the cycle of the offer, registered with
its match and decided in the next cycle. An allocation, a drop or a superseded
entry of the deciding cycle is folded into every match being registered, and
a drop, a superseded entry or a key parity failure into the match that waits
for the decision, so the match always equals a fresh lookup, which the tags
checker asserts. The outcomes are listed in the following table.

===================================================  ============================
Lookup                                               Outcome
===================================================  ============================
Resident tile with no packet in the miss queue       Hit queue
Tile filling, or with packets in the miss queue      Miss queue
Tile absent                                          Miss queue, fill requested
Tile being evicted                                   Miss queue, new entry, fill
                                                     requested after the last
                                                     write response
Tile being written back by a flush                   Tag stage waits for the last
                                                     write response
===================================================  ============================

A packet with no tile access takes no entry, no units and no pin, starts no
fill and makes no range-report touch, so it changes neither the tile's
reference number nor a pending direct range. Such a packet needs no tile and
writes nothing, carries ``poisoned``, finds its tile poisoned in any entry
state, or is a provisional cull (``cull_pending``, which its grant keeps for
the data stage). It joins the queue that holds the older unfinished packets of
its tile, as the following table shows.

===================================================  ============================
Entry of the tile                                    Outcome
===================================================  ============================
Resident with no packet in the miss queue            Hit queue, counted as
                                                     pinless at the entry
Written back by a flush, entry kept                  Hit queue, counted as
                                                     pinless at the entry
Filling, or resident with packets in the miss queue  Miss queue, counted as
                                                     queued at the entry
Absent, a kept poisoned tag, or being dropped        Miss queue, counted at no
                                                     entry
===================================================  ============================

Every unfinished packet of a tile is therefore in one queue. A resident entry
with nothing queued has its unfinished packets in the hit queue, and one that
is filling or has a queued packet has them in the miss queue. An entry that
is absent, kept or leaving has none, because an entry with a pin, a queued
packet or a pinless packet is never chosen as a victim. A pinless count is
raised at the push and lowered when the data stage has granted the packet's
last quad (``split_cache_hit_done_valid`` with the cache entry). While it is
non-zero the entry is not evicted, dropped by a flush, a clear or a surface
invalidate, or freed, so no younger packet of the tile can miss and pass the
pinless packet through the miss queue. The count covers the hit queue and the
data stage's contexts (``2 * HITQ_DEPTH``). The tags checker asserts that the
count neither wraps nor is released at an entry that holds none, that it is
raised only at a resident entry or one kept by a flush, and that no entry with
a non-zero count is picked, left or freed. It also asserts that a packet with
no tile access takes no entry, no units and no report touch, and that a
provisional cull keeps its flag.

The tile key is compared with every entry one cycle before the decision,
either on the key HiZ shows or on the offered descriptor. An allocation, a
drop or a superseded entry in the decision cycle is forwarded into both
registered matches, so a packet compared one cycle behind another packet of
the same tile sees the entry that the first one allocated. The compare starts
one cycle ahead of the offer rather than from the tile coordinates in the tile
front. An earlier start gains no cycle, because the decision cannot come
before HiZ's result, and it would need the match of every descriptor in HiZ's
queues to be kept and forwarded. An entry matched by the shown key is not
chosen as a victim in the next cycle, as for the descriptor that waits for its
decision. The tags checker compares the match used by every decision with a
lookup made in that cycle, and asserts that a direct descriptor carries the
key compared one cycle earlier, that no tile matches two entries, that every
lane write lands in a resident entry and that every poison event of the split
names one. The HiZ checker asserts that a direct offer follows the key shown
for it.

A miss reserves the tile's data units and a free entry at the tag stage, in
packet order. A miss that waits for either starts the eviction of idle
resident entries. For units, evictions start until the free units and those of
the tiles already leaving cover the packet. An evicted entry is free only at
its last write response, so for entries the tag stage keeps a lead of
evictions in flight. While the packet waits with no free entry, an eviction
can start in every cycle as long as fewer than ``EVICT_LEAD`` entries are on
their way out (a dropping write-back, or a dropped entry that waits for its
fault record alone). ``EVICT_LEAD`` is a parameter of the victim choice and is
a quarter of the entries (32 at 64 KB, 16 at 32 KB and 8 at 16 KB). Misses
therefore enter at up to ``EVICT_LEAD`` per write round trip instead of one.
At 64 KB the lead equals the 32 pending-write records of the write-back
engine, and at the engine's pace of about 8 cycles per small tile it covers
the 200-cycle write latency of the performance budget. The count of entries on
their way out is registered, and the evictions picked in that cycle and in the
current one are added to it. No eviction for an entry starts once a free entry
has been offered, so a run of misses that ends leaves at most ``EVICT_LEAD``
entries evicted ahead of need. A dropped entry that waits for HiZ to take its
poison request does not count as leaving, so the wait never depends on HiZ's
descriptor output. If no unit or entry can be freed, the tag stage waits, and
every later packet waits behind it.
A tag entry holds a pin count, raised by the quad count at the tag stage
and lowered by one per unpin pulse from the early or late test. The count is
of unfinished quads, so quads of one packet may finish in any order, and the
tile stays pinned until the last of them has finished. An entry with pins is
never evicted, and the checker asserts that no entry starts a write-back or
leaves the array with pins. The victim checker asserts that every victim is
resident with no pin, no queued packet and no pinless packet, and that an eviction for an entry
alone starts only after a cycle in which the packet waited with no free entry
and only while fewer than ``EVICT_LEAD`` dropping write-backs are outstanding.

A packet for a tile that is being evicted is handled like a miss. It takes a
new tag entry and reserves units in packet order, and the old entry stops
matching, so later packets of the tile find the new one. The old entry
records the new one, and the fill is requested when the old entry's last
write response has been taken. Such a fill has priority over new misses at
the miss tracker. When the write-back fails (SLVERR or DECERR, or a bad line
read on the way out), the new entry becomes resident and poisoned without a
fill, which releases its queued packets. A new entry that is poisoned while it
waits (its key copies failing) sends its RAW tile-state update only after the
old entry has been released, because the old entry's write-back sets the tile
state to its chosen format first. The tag stage therefore never waits
for a memory round trip, except behind a flush, which control starts only
when the pipeline is idle.

A poisoned entry that leaves the array, dropped or at the end of a failed
write-back, keeps its key as a kept tag. It holds no units and no pins and
keeps matching until HiZ has taken the tile's poison request and neither the
decision stage nor the shown key matches it. Only then is the key released,
and the entry is reused once its fault record and tile-table update are out
as well. HiZ marks every descriptor of the tile that it still holds when it
takes the request, so a descriptor that HiZ tested before the poisoning
either meets the kept tag or arrives marked, and it never fills the tile
unpoisoned. A descriptor of a poisoned tile takes no pin, so its quads hold
``needs_tile`` low at the split and ``pinned`` low in the early result, and
neither test unpins for them. The hazard counts still follow
``needs_tile`` of the descriptor, which the tag stage leaves unchanged.

Four waits could otherwise close a loop between HiZ and the tag stage, and
each is removed. HiZ takes a poison request whatever its output is doing, so
a kept tag is released within a few cycles of its tile-table update. The tag
stage accepts every finished write-back record at once, so entries and units
return without waiting for notifications. A packet for a poisoned tile needs
no entry, and a packet that needs an entry starts an eviction.

The two queue heads are offered to the data stage, the hit queue on lane 0 and
the miss queue on lane 1. The miss head is offered only when its tile is
resident, or at once when it is counted at no entry, and a head stays stable
until it is popped. Because every unfinished packet of a tile is in one queue,
the data stage can take the two heads in any order and still keep each
tile's packets in primitive order. A grant pushed into the
empty hit queue is offered as the head in its push cycle, so the data stage
issues its store read then, and it is stored only if the data stage does not
take it. The grant has not passed the queue RAM, so the head check does not
apply to it.

Data is held in 8 single-port banks of 576-bit words (a 64-byte line and 8
SECDED check bytes). Line ``l`` of a tile plane sits in bank ``l mod 8``.
Every write is a whole line with regenerated ECC. A read is answered on the
same lane exactly three cycles after it is accepted (``DC_RD_LAT``). A read
with ``lock`` set takes the line interlock, and the holder releases it with a
write that has ``unlock`` set, carrying the unchanged line if it decided not
to write. The early lanes can hold a lock across several quads on one line
and forward their own pending writes.

Each cycle a bank accepts one read and one write. Reads and writes are
arbitrated separately, each in fixed priority (late lanes, scrub, early
lanes, fill, eviction) with an age limit of 15 cycles that bounds every wait.
The fill and the write-back engine have two requesters each (``fill`` and
``fill1``, ``evict`` and ``evict1``), which carry two consecutive lines and
therefore always name two different banks. The second eviction read is
granted only in a cycle that grants the first, so both lines return together
and in order.
A write enters the bank's write queue of 4 lines, and the lock is released
when it enters. The queue is keyed by RAM word, so a second write to a
queued word replaces the queued data, and a unit that changes owner while a
write to it waits keeps a single copy. The bank performs the read of the
cycle if there is one, and otherwise writes one queued line, or the arriving
line directly when the queue is empty. A read of a word that waits in the
queue, or that is written in the same cycle, returns the queued data with no
ECC check, so it never starts a scrub. A write or a locked read of a line
still cancels an older scrub of that line. A bank whose queue is full,
counting the write in flight to it, refuses locked reads, because each of
them leads to a write. The read that claims a reserved partner lock is
refused as well. The bank still takes reads without a lock and writes. A
write to a full bank is granted only with no read beside it, so the bank
drains a line in the cycle the write arrives and the write takes the drained
slot. A read without a lock is taken in a cycle with no write waiting for
that bank. The queue is part of the bank for the interlock, the
scrub and the ECC, and the depth cache is idle only when every queue is
empty.

Each read lane that locks has its own pool of 16 locks. A lock lives from
the cycle its read is accepted to the cycle its write enters the queue. In
the early test that is 8 cycles when the line is written at its last test
(issue, 6 stages to the test, one cycle for the write request), so a pool
covers twice one quad per clock per lane. A line kept held for later quads
lives longer, and the table of held lines writes it back early when its
locks come within one group of the two pools (section 3.6).

A quad that writes both its depth line and its stencil line (D32F with S8)
must lock them together, because a quad that holds one of them while it
waits for the other can deadlock against the oldest late quad doing the
same in the opposite order. Its first read therefore carries ``pair`` and
the partner line in ``pair_addr``. Such a read is granted only when both
lines are unlocked and its pool has two free locks, and the grant takes
both. The partner line is not read then. Its lock is kept reserved for the
next locked read of that line from the same pipeline (early or late, on
either port), which needs no new lock and is never refused by the
interlock. Because the partner line does not pass its bank in the grant
cycle, a paired read yields to any higher-priority request for the partner
line in that cycle, and lower-priority requests for it yield to the paired
read. The lock parameters are shown in the following table.

==============================  =============================================
Item                            Value
==============================  =============================================
Locks per read port             16 (``DC_PORT_LOCKS``)
Early lock lifetime             8 cycles, read accepted to write queued, for
                                a line written at its last test
Demand per read port            8 locks at one quad per clock, half the pool
Locks taken by a paired read    2, both in the grant cycle
Reserved partner lock           Held from the paired grant to the partner's
                                write
==============================  =============================================

The checker asserts that a paired read is granted only with both lines free,
that both are held by its pool in the next cycle, that a reserved line is
read before any write releases it, and that a new lock goes only into a pool
with room. The ``lockpool`` run of ``unit-cache`` keeps the locks of one early
port until its pool is full and then offers one more locked read, which must
wait. The early and late tests mark the reads of a quad whose depth line holds
other quad positions as pairs (section 3.6).

The accesses each client makes at two quads per clock, 4x MSAA and 32-bit
samples are budgeted in the following table. Beside the budget are the rates
that ``perf_resident_4x`` and the raw-tile frame scene
``perf_frame_layers_d24s8`` measured (``make test-top``, the probe lines
``PROBE bank`` of the scene log). The resident scene ran at 18.07 samples per
clock, so the early lanes used less than two thirds of their budget. The frame
scene ran at 1.73 samples per clock, limited by the encoder (97.4% busy),
which then took a two-line transfer in four cycles. With the two-line encoder
joined, the frame scene ran at 1.76 samples per clock with the encoder holding
a tile in 97.6% of the cycles, because a raw tile leaves it at one beat per
clock; the bank columns were not measured again. A late client is busy only
while quads of a shader-depth or discard draw retire, and fill and eviction
only while tiles move. The last column is the case of the frame target with
every tile visit a miss (4x D24S8, 24 samples per clock, 256 samples per
visit), in which the early lanes and both tile movers run at three quarters of
their rate and take 6 of the 8 bank cycles per clock. Bank occupancy is the
share of bank cycles with a RAM read or a RAM write.

=====================  ====================  ==================  ==================  ======================
Client                 Budget, lines/clock   perf_resident_4x    Frame scene, raw    Frame target, all miss
=====================  ====================  ==================  ==================  ======================
Early reads            2.0                   1.20                0.17                1.5
Early writes           2.0                   1.20                0.17                1.5
Late reads             2.0                   0                   0                   0
Late writes            2.0                   0                   0                   0
Fill (two ports)       2.0                   0                   0.35                1.5
Eviction (two reads)   2.0                   0                   0.34                1.5
Scrub                  0 (corrected errors)  0                   0                   0
Bank occupancy         100% (early draw),    15.0% reads,        6.4% reads,         75% (6 of 8)
                       150% (both lanes)     15.0% writes        6.6% writes
=====================  ====================  ==================  ==================  ======================

The fill client has two write ports, ``fill`` and ``fill1``, which carry the
two lines of one decoder transfer or two lines of a raw or cleared plane. The
write-back engine reads two lines per clock on ``evict`` and ``evict1``.
Writes go to the bank write queues and reads win the bank, so the
fill ports take bank cycles only in the cycles the early and late lanes leave.
The early lanes alone with fills and eviction at full rate take all 8 bank
cycles per clock. When an early draw overlaps the late tests of an earlier
shader-depth draw, or tiles move while both lanes run, the demand exceeds 8
accesses per clock and the early lanes slow down, which the age limit keeps
fair.

A miss asks the tile table for the tile's state, and the states come back in
request order with any latency. Fills are sized by the tile state. A cleared
tile is built from the clear value with no memory read. A raw tile is read
through the memory interface with the miss entry's ID, and a 4:1 or 2:1 tile
reads only its block, a quarter or a half of the depth plane. Read data arrives
per beat with no ready, and a miss therefore requests only what the fill buffer
can take. The fill buffer is held in four RAMs, by the parity of the ring
line and the half of the line, so two consecutive lines are read in one
cycle, and the ring length is even. Raw and cleared lines go to the banks
directly, two lines per cycle. A block is read from the fill buffer one beat
per cycle into the decoder, which returns up to two lines per transfer. The
two ports carry either the two lines of a decoder transfer or two direct
lines, and the two sources take turns when both wait. A source whose first
line has been granted keeps the ports until its second line is in. Each
64-bit word of the fill buffer carries
SECDED, corrected at the buffer read and counted in COUNTER 8. Each beat of
a block is checked as it arrives against the block rules that one beat
decides (``wz_codec_arrival``), and a block that fails is not sent to the
decoder. Its fill ends at its last beat and the buffer lines are released.
A read error response, an uncorrectable fill-buffer word, an uncorrectable
decoder buffer error and a rejected block (cause 6)
all leave the tag entry resident and poisoned, which releases the packets
queued behind it. A block that the decoder flags before its last beat is
not expanded into the banks any further. Its fill ends as soon as the lines
already paired have been written, and the miss entry stays allocated, taking
and dropping the decoder's remaining beats, until the block's last beat.

Every tag entry holds a dirty bit per line and one parity bit over them. A
lane write carries a ``modified`` flag, set by the table of held lines when a
test wrote a byte of the line since it was read, so a write that only
releases the lock leaves the line clean. A modified lane write granted by the
bank arbiter sets the bit of its line, and the
parity bit is toggled for each bit that changes from clear to set, so a bit
flipped by an upset stays visible after later writes. The bits are cleared
when the tile is allocated and when its write-back starts. The entry also
records whether memory holds the tile raw, which is the tile state of its fill
and, after a flush, the format that the flush wrote. The fields are listed in
the following table.

=======================  =====================================================
Field                    Meaning
=======================  =====================================================
Line dirty bits          40 bits: depth-plane lines 0 to 31, then stencil-plane
                         lines 0 to 7
Dirty parity             Even parity over the line dirty bits
Raw in memory            Memory holds the tile in the RAW format
=======================  =====================================================

A tile is dirty when a dirty bit is set or the parity fails. A flush writes
back the dirty tiles only. An eviction for a miss takes every idle tile,
clean or dirty, through the write-back engine, so the exact range of every
evicted tile reaches HiZ. The engine reads a clean tile's depth plane through
the range trees at two lines per cycle and sends nothing to the encoder, and the
tile leaves once its range is out. The exception is a clean tile that holds no
reference number, which would send no report and is dropped at once. Poisoned
tiles, and the tiles that a fast clear, an
invalidating flush or a surface invalidate drops, leave without the engine. A
parity failure is counted in COUNTER 14 when the write-back starts, and the
job then carries every dirty bit set, so the tile is written whole.

The write-back engine reads two consecutive lines of a tile per cycle through
the bank arbiter. The pair enters a buffer of 8 entries of two lines and
leaves as one two-line transfer (``pair`` set) in every cycle the encoder is
ready. An entry holds one line only when a plane has an odd line left or the
arbiter granted the first read alone. Each line of a pair passes its own
range tree, and the two results are joined in a stage of their own before
the running minimum and maximum, so every stage holds one compare. The next
tile is taken in the cycle the current one reads its last lines. A clean
tile's lines take no buffer entry, so its reads go ahead while the buffer
still holds the tile before it. The last two
depth lines of a tile wait while the range of the tile before is still in the
trees or not yet taken, so one finished range is held at most. Tiles of two
or four depth lines are therefore paced by the range latency, about 8 cycles
per tile, and not by the reads. The write side takes each encoded tile
in order and walks it in segments. A tile that memory holds raw and that
encodes raw again is walked line by line, each run of dirty lines is one
write request, and the beats of clean lines are taken from the encoder and
dropped. Any other dirty tile is written whole, as one block for 4:1 and 2:1
and as one request per plane for a raw tile. A clean tile keeps its tile
state. The requests of a tile do not wait for each other's responses, so when
one fails the others still write their data (interface specification, section
12.3).
The buffer holds each 64-bit word under SECDED (``wz_secded_words_enc`` and
``wz_secded_words_dec``), and a single-bit error is corrected as the entry
leaves and counted in COUNTER 8. A tile with a bad line (uncorrectable bank
error or an uncorrectable buffer word) is still encoded, its beats go out with
no strobe set and it is poisoned. A buffer word poisons the tile as its line
leaves, so the record does not wait for the write responses. The entry's
control word (pair, last and bad flags, cache entry, tile format) has a SECDED
(21,15) code of its own, and the pair flag has a second copy with a (4,1) code.
As the engine issues a dirty tile's first read, it pushes a feed record (cache
entry, format, line count) with a SECDED (25,19) code into a queue of
``TILE_DEPTH`` records. The feed takes the tile's entry, format and last
transfer from the head record and a line counter. The pair flag comes from the
control word, or from its copy when the control word fails, and the entry,
format and last flag come from the control word when the record fails. A
single-bit error in any of these codes is corrected and counted in the same
way as a data word, and a double-bit error is handled as a failing data word,
so the tile is poisoned with its own entry and the encoder still sees its
exact length.

Each tile takes one of 32 pending-write records, and the record index is the
AXI ID of its first request. The memory interface takes one request per ID
at a time, so every later request of the tile takes a record of its own,
which names the tile's record and is freed by its response. The tile's record
counts the requests of the tile still unanswered, and only when the count is
zero after the last request has been sent does the tile move on, so a
response that arrives early, late or out of order never ends the evicting
state before the last write has landed. An error response on any request of
the tile marks its record. The engine starts the next tile as soon as the
last line of the current one has been read, so write-backs overlap their
responses. When an evicted tile's last line has left the banks, its units
return to the free pool, and only the records and the tag entry (state
evicting) wait for the responses. A written tile then sets its tile state to
the chosen format (RAW for a poisoned tile), and the entry is dropped or, for
a flush, returns to resident and clean. A flush is requested by control only
when the pipeline is idle, and it signals done after the last write response.
A surface invalidate writes back and drops every tile of that surface index.
Every corrected bank error is scrubbed and counted.

The depth cache keeps the following state per tag entry for the HiZ range
reports.

=======================  =====================================================
Field                    Meaning
=======================  =====================================================
Reference number         ``hiz_seq`` of the newest descriptor that reached the
                         tile, with a valid bit
Running range            Minimum floor code and maximum ceiling code of the
                         depth lines written since the last report
Written lines            One bit per depth-plane line written since the last
                         report
Direct range             Direct range codes of the newest descriptor that
                         reached the tile with ``direct_update`` = 1, with a
                         valid bit
=======================  =====================================================

The running range is taken from the whole lines that the early and late lanes
write, through a two-stage minimum and maximum tree per lane, and needs no bank
read. Because a lane write carries every sample of its line, the running range
holds every value of the tile once each depth line has been written since the
last report. The entry is then reported (``exact`` = 0) when it is resident,
has no pins and no queued packet, and none of its lane writes is still in the
tree. A line written more than once since the last report keeps the values of
its older writes in the range, so a tile that two triangles share is reported
with the values that the second one replaced. A write-back reports the exact
range (``exact`` = 1) from the lines as they leave the banks. A report clears
the running range and the written lines.
The reference number is aged by ``hiz_cache_writer_count`` and not by the
numbers that descriptors carry, which repeat and go back as records are
passed. A number that arrives with age 0 or at least 2,048 is not kept, a kept
number is dropped at age 2,048, and a tile without a reference number sends no
report. A poisoned tile sends no report.

A direct range is kept under the reference number that its descriptor set. A
descriptor with another number, the entry's poisoning, the loss of the number
and the entry being freed all clear it. Once the entry is resident and not
poisoned, which for a miss is after its fill is installed and for a hit is at
once, the range is picked into the report port and sent with ``exact`` = 0.
It does not restart the running range. The report checker keeps its own
shadow of each entry's direct writer and asserts that a direct report is sent
once, under that writer's number, from an entry that is installed and has not
been poisoned since the writer reached it.

An exact report is written into the exact report queue (tile, range codes and
reference number) in the cycle the write-back's range tree finishes, so its
entry can be reused at once and eviction never waits for HiZ. The queue drains
to the report port independently of the tag stage. Exact reports go ahead of
direct ones, and direct ones ahead of running ones. A direct or running report that is already offered stays on the port
until HiZ takes it. This breaks the cycle in which an eviction waits for HiZ,
HiZ waits for the tag stage and the tag stage waits for the units or the entry
that the eviction frees.

The queue holds one report per tag entry plus 30 (62 in the 16 KB build, 158
in the 64 KB build) and never refuses one. HiZ gives a waiting report priority over
descriptors, so while the queue holds a report no new descriptor passes HiZ's
request choice. Only the descriptors already between that point and the tag
stage's allocation can then take entries, at most 27 of them (HiZ lookup 2,
in-order queue 16, record pipeline and output queue 8, tag stage 1), plus two
taken while the first report of a run is on its way to the port, and one
place is spare. Each exact
report empties an entry that was resident when the run started or was taken
since, so a run of queued reports never exceeds that depth. The report
checker asserts that a report always finds room and that a queued report is
always offered. The queue is a ``wz_fifo_ram``.

The argument has one gap. When a report is pushed while the queue's RAM is
returning its last word, the word goes into the RAM and the output buffer is
empty for one cycle, so the port drops valid and HiZ can take one descriptor.
Each such cycle follows a push, so the count above is not strictly closed.
The check ``a_exact_offered`` reports it (``cache_eviction`` in the minimum
build). The fix is a level signal from the queue into HiZ's request choice,
which is not made.

Every poisoned tile is sent once to HiZ (``cache_hiz_poison``) and once to the
tile table as a RAW update. The HiZ request waits until the tile table has
taken the update (checker ``a_hiz_poison_after_ttab``). A poisoned entry is dropped without write-back as
soon as it has no pins, no queued packet and both requests have been taken,
and a free entry is not reused while its fault record or a poison request is
still waiting. A
write-back whose data fails a check (a double-bit bank error, or an
uncorrectable word in the write buffer) writes the affected beats with no strobe set and
poisons the tile with cause 1 or 13. The write-buffer poison requests wait in
a two-entry queue, because an encoder error of another tile takes the poison
port first, and the write buffer stops while that queue is full, so a second
failing tile right behind the first never overwrites its request. A failed write response poisons the tile
without a record of its own, because the memory interface logs it.

The tag key is held twice, each copy with its own parity bit, and the second
copy is stored inverted so that synthesis cannot merge the two. The compare
uses the copy that passes, and a copy that fails is rewritten from the other in
the next cycle and counted in COUNTER 8. An entry whose copies both fail, or
both pass and disagree, stops matching and is poisoned. A hit or
miss queue word carries two SECDED codes: one over the whole grant and one
over its tile fields (surface, tile, cache entry and the three flags that say
whether the packet uses the tile). The two codes overlap, so a single-bit
error in the tile fields is corrected by either. Two flipped bits in the tile
fields defeat both, so the word also holds a copy of the tile fields under a
third code, stored in bits of its own. At the queue head only the
zero-syndrome test gates the head's valid. A head that fails it is held back
for one cycle while ``wz_dc_queues`` registers the decoded grant, and the
registered copy is the head until its pop, so the residency check, the miss
pop and the unpins of the packet's quads all use the corrected cache entry.
An uncorrectable grant is offered with its tile fields taken from the tile
code, or from the copy when the tile code fails too, logged with cause 12 at
the pop, and its quads complete with the poisoned flag. The tile is poisoned
as well, because the packet's writes are lost, and the quads release the pins
that the packet took. Only when all three codes fail, which is outside the
fault model, is the head offered with no tile reference (``needs_tile``,
``writes_depth`` and ``writes_stencil`` cleared). Its quads then touch no line
and unpin no entry, the miss pop names no entry, and the entry stays pinned
until reset. Every copy
of the unit map carries a parity bit. A bad word on a line access poisons the
entry (cause 11). The free path reads a copy of its own that is held twice
(``wz_ram_dup``), so a word that fails in one copy is taken from the other and
counted in COUNTER 8. A word that fails in both logs cause 11 for the entry's
tile and frees the units found in an owner table, which holds the owning entry
of every unit taken (flops, because a failed free compares every unit at
once). No unit is then lost until reset, and no unit of another tile is freed.

An uncorrectable queue word of a packet that holds no counted entry hands its
tile to a four-entry poison queue in ``wz_dc_queues``. The queue head compares
its tile with every entry that is not free. A match is poisoned through the
queue's entry poison port, whose own requests then keep the tile table ahead of
HiZ. With no match, the head sends the RAW update and then the HiZ request,
each merged in ``wz_depth_cache`` with the tag stage's requests on a port that
the first source offered keeps until it is taken. The compare keeps running
until a cycle after HiZ has taken the request in which the tag stage can
accept a descriptor, so any entry opened for the tile by a descriptor that HiZ
tested earlier is poisoned before its fill is used. A tile can then be sent
to HiZ and the tile table twice, which changes nothing. The pop does not wait
for room, because HiZ takes a second poison request only while its
descriptor output moves, and that output can wait for room in the miss queue.
A request that finds the poison queue full is dropped after its record.

Records of the depth cache name a tile, and ``wz_top`` passes them through a
second instance of the memory interface's address pipeline (``wz_mem_addr``),
which fills in the tile's byte address. Queue records (cause 12) keep address 0.

A fast clear command (``front_cache_clear``) is taken only while the poison
queue of ``wz_dc_queues`` is empty, so no tile of an older packet is poisoned
after the clear has covered it. It then waits until no tile is being
written back and no range report is pending, drops every resident tile of
the surface inside the rectangle without write-back, and pulses
``cache_front_clear_done``. The checker asserts that none of these tiles is
pinned, filling or has a queued packet. A flush with ``ctrl_cache_flush_inval``
set drops every tile without write-back, waits for write-backs already under
way and for fills in flight, and signals done once the tag array is empty.

3.4 Data stage
--------------

The data stage reads the packet store once per packet and splits the quad
mask in ascending quad index, two quads per cycle up to 4x and one at 8x. The
tag of a quad is the first tag plus the rank of the quad in the mask. Each
queue has its own four packet contexts. Each queue is popped when its store
entry is read, so the next entry is read while the current packet is split
and packets of either queue follow each other with no gap once their tiles
are resident. A miss-queue packet is reported to the tag stage
(``split_cache_miss_done_valid`` with its cache entry) only when its last quad
is granted, and the tag entry counts it as queued until then, because the tag
stage sends a later packet of the same tile to the hit queue as soon as none
is queued. The single store read port goes to the older head.

Each quad is offered to the tracker for a hazard check and a late slot. The
tracker answers in the same cycle. A granted lane moves on, a refused lane
stays, and lane 1 is granted only together with lane 0. When both queues have
a packet ready, the choice is made in the following order.

1. A context whose next quad is the ring head, unless it was refused there.
2. A context that was not refused over one that was, because a refusal must
   stall only the queue that the quad came from.
3. The context whose next quad is older, where the age is the tag minus the
   ring head, modulo the ring size.

The age is taken from the next quad of the context, not from the first tag
of its packet. Once the first quads of a packet have retired, the ring head
lies inside the packet and its first tag would look like the youngest. The
order and the ring-head match are registered, so they can be one cycle late,
which changes only the priority of that cycle.

A packet that HiZ culled provisionally (``cull_pending``) holds no pin and
reaches the data stage like a packet that needs no tile access. Its cull is
decided when the first quad of the packet is granted, with the outcome listed
in the following table.

==========================================  =============================================  ====================
Condition at the first granted quad         Quads of the packet                            Counted
==========================================  =============================================  ====================
Descriptor ``poisoned``, tile poisoned in   Leave as quads of a poisoned tile, with        No
the grant or by a store-error mark, or      ``poisoned`` set and their coverage (empty
store entry failing its check               after a store error)
Otherwise                                   Leave with empty coverage, so the early test   COUNTER 0 by 1,
                                            kills them with no line read or unpin and      COUNTER 1 by
                                            they retire through the ring unissued          ``sample_count``
==========================================  =============================================  ====================

Every quad of a provisionally culled packet leaves with ``needs_tile`` clear
and asks for no hazard wait and no late update, whichever way the cull is
decided, because it reads and writes no line. The decision is held in a flop
per queue until the packet's last quad is granted. A store error of a younger
packet of the same tile can mark the context poisoned while the packet is
being split, and a confirmed cull must stand. The kill is formed from the
registered context and the held decision, and the store check result gates
only the count, so the decision adds no logic to the grant path.

A store-error mark reaches a provisionally culled packet only when the packet
is counted at a cache entry (``entry_counted``), because the entry field of any
other such grant names no tile. For the same reason a store error of the
provisionally culled packet itself poisons its tile through that entry only
when the packet is counted there. The later packets of the tile are then
refused, as behind a store error of a packet that uses the tile. A store error
of a packet that is counted at no entry, or that makes no tile access for any
other reason, poisons no tile.

A confirmed cull is reported one cycle after its first quad is granted, on the
outputs listed in the following table. The top level adds them to the HiZ
culls of the same cycle.

=============================  =====  ================================================
Signal                         Width  Meaning
=============================  =====  ================================================
``split_ctrl_culled_tile``     1      One provisional cull confirmed
``split_ctrl_culled_samples``  10     Its ``sample_count``, and 0 in any other cycle
=============================  =====  ================================================

During a discard abort the cull is decided in the same way, so a provisional
cull with no refusal cause is still confirmed and counted. Its quads leave
with empty coverage, as every quad does during the abort.

During a discard abort (``ctrl_all_abort_discard``) every quad is still
offered for its slot, so that it retires through the ring, but with
``needs_tile`` and ``late_update`` clear, and it leaves with empty coverage.
The early test kills it without reading a line, which releases its pin and
its draw-state reference.

3.5 Sample interpolator
-----------------------

The interpolator evaluates 32 samples per cycle, which is two quads at 4x or
one quad at 8x, and converts each value into the surface format. It produces
the format value of each sample (D16 in [15:0], D24 in [31:8] with zero
stencil, D32F float bits). Its evaluation and conversion core is a separate
module, and the late test uses a second instance of it, so that early and
late interpolation agree bit for bit.

A sample value is the sum of 15 terms: the plane constant, the slope
multiples of the quad's place in the tile, of the pixel in the quad and of
the sample position. Evaluation takes three stages of one 44-bit add each.
The first stage adds pairs of shifted slopes. The second reduces the four
terms of each pixel base and of each sample offset with two carry-save
layers ahead of its add. The third adds base and offset and clamps the sum to
[0, 1]. Conversion to the surface format takes two more stages, so a quad's
depth is ready five cycles after it leaves the split.

3.6 Early test
--------------

The early test reads each quad's lines, locking them when it may write,
applies the bounds, stencil and depth tests in that order, writes the lines
back, and sends a result to the tracker. EARLY quads are tested with update.
EARLY_REJECT quads only lose samples that fail depth with no stencil write at
stake. LATE quads are not tested. Both of the latter carry the late flag. A
quad with no surviving sample is killed, which sends a release pulse to the
tile front and an unpin pulse to the depth cache. A surviving EARLY quad
unpins after its write. A quad's unpin is counted on the held entry of its
first line, and that entry also records the other held entries of the quad
(the second depth line at 8x with 32-bit samples, and the stencil line). The
unpin is sent only once each of them has been written, because the tile can
be evicted in the cycle after its pin count reaches zero. A poisoned quad passes every test and writes nothing.

Lines are kept in a table of held lines, 32 entries in the early test and 16
in the late test. A quad whose line is already held and locked shares that
entry, and the test stage forwards the values written by the quad tested one
cycle earlier, so back-to-back quads on one line run without a stall. A locked
line is written back in the cycle its last quad is tested when the table or
the lock pools run short, and otherwise after 2 idle cycles, so that a quad
arriving a little later still finds it held. The limits that force an early
write are shown in the following table.

=================================  ===========================================
Condition                          Limit
=================================  ===========================================
Free entries                       fewer than 6 (one group's lines)
Locked entries                     more than 26 (two read ports with 16
                                   locks each in the depth cache, less one
                                   group)
Quads that shared the line         63
=================================  ===========================================

A group whose reads are not all accepted parks in one of two park slots of the
early test (one in the late test), and younger groups keep entering while a
slot is free. A younger group leaves before a parked one when it shares no
tile with any older parked group, so only the quads of the refused line's tile
wait, and quads of one tile still reach the shader in primitive order. A group
that shares a tile with an older parked group neither reads nor leaves before
it, which also keeps two reads of one line out of one cycle.

A parked group can hold a line that the late test needs, while it waits for a
line that the late test holds. The bank arbiter therefore shows, for each late
read port, the line that the read finds locked by an early pool, either its
own line or the partner line of a pair (``cache_early_yield_valid`` and
``cache_early_yield_addr``). The early test registers these and gives up a
matching held entry whose data has arrived and whose every reference comes
from a group in the park slots. It writes the entry back through its write
port, keeps it in the table with its references, and then reads it again
with a plain locked read. An entry with no reference at all is simply written
back. The late read is granted ahead of that read, because late lanes have
the higher priority. A re-read takes a port only in a cycle in which no group
request is shown on it, and keeps the port until it is accepted, so no shown
request is withdrawn. A group that references an entry being given up or read
again does not leave the park slots until that read is accepted. No such cycle
forms within the early test, because a line that the table holds is shared
rather than read again, and a group never reads ahead of an older parked group
of its tile. Within the late test only the one parked group can wait, and every
other late group has all its lines.

Groups of one tile are never reordered in the early test, even when their
lines differ. The interface specification (section 8.1) requires quads of one
tile to reach the shader in primitive order, and the tracker issues quads in
the order they leave the early test, so a quad that passed an older quad of
its tile would reach the shader ahead of it. A refused read therefore stalls
the younger groups of its tile, while groups of other tiles pass it as above.
Letting the younger groups of the tile issue their reads while they wait,
which would hide part of the stall, is not built. It would need a lock kept
free for each parked group, because a younger group of the tile that takes
the last locks of its pool cannot leave before the older group, which may be
waiting for one of those locks.

A quad whose depth line also holds other quad positions (1x and 2x on a D32F
surface with its stencil plane) takes its depth and stencil locks together.
Its lead read carries the partner line as a pair, the depth cache takes both
locks in one grant, and the partner read follows in a later cycle and claims
the reserved lock. A quad whose lines are both held in the table shares them,
and a quad that would find one line held and the other not waits at the input
until the held line has been written back. No quad therefore holds one of the
two lines while it waits for the other, which excludes the deadlock of review
finding H5 between the early and late tests. At 4x and 8x every depth line
belongs to one quad position, and the hazard table keeps two quads of one
position from taking their locks at the same time, so those quads read their
lines one at a time. The checker of the held-line table asserts that a lead
read carries its partner, that a partner read is never accepted before its
lead, and that a quad never enters with one line held and one to read. The
paired reads cost a cycle for each quad that needs them.

Each read port
shows the request of the oldest group with a read pending on that port, so a
refused request stays on its port until it is accepted. A parked group holds a
result credit like a group in the stages. Each write port of the held-line
table takes a new line in the cycle its previous write is accepted, so the two
ports write back two lines per cycle.

The early and late tests share the line pipeline ``wz_ds_pipe``. In it
``wz_sample_unpack`` takes the stored samples of a quad out of its lines before
the test, and ``wz_sample_pack`` places the updated samples back into line
words with byte enables after it. A quad's samples are contiguous in its
plane, so for each format and sample count the mapping from samples to line
units is fixed wiring (at 4x with 32-bit samples, sample i is word i of the
line), and the low quad-index bits only choose the quad's place among those
that share a line. The places per line are listed in the following table.

===========================  ======  ======  ======  =================
Plane                        1x      2x      4x      8x
===========================  ======  ======  ======  =================
Depth, 32-bit (16 words)     4       2       1       one quad, 2 lines
Depth, D16 (32 half words)   8       4       2       1
Stencil, D32F S8 (64 bytes)  16      8       4       2
===========================  ======  ======  ======  =================

3.7 Ordering tracker
--------------------

The order ring has ``2 * QUADS_IN_FLIGHT`` entries and is allocated at the tag
stage. Markers are complete when allocated. The ring head is the oldest entry
that has not retired.

The hazard table keeps, per hashed quad position, the count of quads whose
late update is still pending. A quad that will update in the late test raises
its count when it is granted. A quad that needs the tile waits while its
count is not zero, unless it is the oldest incomplete quad of the ring. The
count falls when the late write holds the line interlock. A quad that raises a
count waits in the same way, so an entry holds at most the count of one quad
granted at zero and those of ring heads, and a count of 3 bits is enough. The
tracker's checker asserts that no count passes 7. Every granted quad
takes a late slot, and one slot is always kept for the oldest unfinished
quad.

The grant is answered in the cycle of the request. To keep the table read
short, every entry forms a hold bit (count not zero, or parity failing) from
its own flops, and each lane reads that one bit at its hashed position. Lane
1 is granted only with lane 0, so its check against lane 0's increment leaves
out lane 0's grant. Lane 1 is held by a parity error on either lane, and lane
0 by its own only. When lane 1 alone finds a parity error, lane 0 is still
granted in that cycle, because it is the older quad and its entry read
correctly, and its count joins the late updates that the recovery waits for.

Early results that are killed complete at once and free their slot (and their
hazard count, if they raised one). Other quads are issued in arrival order,
two per transfer. Returns are always accepted. Retirement runs in ring order,
two quads per cycle. A returned quad with the late flag goes to the late test
and completes with its late result. Any other returned quad completes with its
issued coverage. Completed quads are reported to the color back end, markers
go to control, and every retired quad sends a release pulse to the tile front
and adds its final covered samples to the passed-sample count. Control adds a
cycle's samples to the open queries before it applies that cycle's marker, so
a marker at the ring head retires alone and the quad behind it waits a cycle.
A return whose
tag is not outstanding, or whose epoch is not the current one, is logged as a
bad return and dropped. The epoch is a 2-bit flop outside reset that steps in
the first cycle out of every reset and is issued above the ring tag, so that
a return of a quad issued before a reset cannot complete the quad that holds
its ring tag after it. Bad returns wait
for the fault port in a queue of 8 transfers, and a transfer that finds it
full is counted by control as dropped records. A hazard-table parity record
carries the position of the quad that read the entry, and it is sent as soon
as the error is found, while the recovery drains the late updates. The four
record sources of the tracker (hazard table, slot parity, watchdog and bad
returns) take turns at its fault port, so a burst from one of them cannot hold
another past the fault deadline.

Each ring slot holds one word of state flags (granted, result, killed,
issued, returned), the lap bit of its tag, the flag that the quad raised a
hazard count, and the lane of its return. The word is held three times and
read through a bitwise vote, and a slot whose copies disagree is rewritten
from the vote in the next cycle. The copies are written inline rather than
through ``wz_vote_reg``, although the vote, the rewrite and the kept copies
match it. The testbenches flip a bit in a slot chosen at run time through the
ring's ``inject_error``, and a separate register per slot could be reached only
at a constant index. A ``wz_vote_reg`` with a word count and a word address on
its injection call would serve the ring. The ring keeps no hazard index. A
killed quad releases its count at the position hashed from its early result, and a
quad whose slot words fail at retirement releases it at the position of its
identity copy.

Each late slot keeps a second copy of its tile identity (tile, quad index,
cache entry, draw index and late flag) under its own parity bit. When the
early result of a retiring quad fails parity, the copy names the tile in the
record, and a quad with the late flag is still sent to the late test,
poisoned, with no coverage and with its mode given as early. The late test
then unpins the tile and writes nothing, and the tracker releases the count
at the position that the copy names. A failed shader-return word is handled
the same way with the early result itself. The watchdog keeps the issue time
of every shader transfer in issue order and checks only the oldest one
against the programmed bound, so no search is needed.

While control drives ``ctrl_all_abort_discard``, every quad that reaches the
retirement read is reported with empty coverage and the aborted flag. A quad
with the late flag is still sent to the late test, because the late test
unpins its tile and releases its hazard count. The aborted flag goes with the
late request, and the late test makes no update for a request that carries
it, so the report and the late update always follow one decision. Quads not
yet issued are killed by the split, which sees the same signal, and retire
silently.

3.8 Late test
-------------

The late test takes requests at retirement. It replaces NaN and clamps shader
depth (counting both per pixel), or re-evaluates the plane when the shader
does not write depth, removes discarded pixels, runs the same tests with
update, and writes the lines. For a quad that raised a hazard count, it
signals the decrement when its write holds the line interlock. It then unpins
the tile and returns results in request order. A request marked aborted
reads and writes no line and keeps its coverage, and its hazard count and pin
are released as usual.

3.9 Tile table
--------------

The tile table caches 2-bit tile states with a SECDED (6,2) code each, in
lines of 64 tiles (16 bytes in memory), 8 ways by 16 sets for 8,192 tiles.
Requests from the depth cache and HiZ, and fast-clear lines, enter one
pipeline (input queue, index, tag compare, line read and answer). Fast-clear
lines go first, then updates, then lookups, and the two sources take turns.
The modules of the unit are listed in the following table.

=================  ==============================================================
Module             Work
=================  ==============================================================
wz_tile_table      Line RAM, corrected-error count, idle
wz_ttab_input      Choice among the request ports, input queue, tile index
wz_ttab_tags       Tag compare, victim choice, miss start and the request's fate
wz_ttab_park       Parked requests, their lines and the replay of the head
wz_ttab_miss       Four line misses in flight with their fills and refills
wz_ttab_access     Tile decode, update and scrub, answers, fill encode
wz_ttab_lines      Line tags, their two checked copies, and states
wz_ttab_walk       Flush and invalidate walk, write-back jobs
wz_ttab_wb         Line read and decode for write-back, on ``wz_line_wb``
wz_ttab_clear      Fast-clear line requests
wz_ttab_raw        Raw tiles of the old clear value
wz_ttab_write      Write side: walk, write-back, fast clear, raw tiles, write
                   port and faults
wz_ttab_wr_port    Memory write port shared by write-backs and raw tiles
wz_ttab_fault      Fault records and poison requests to HiZ
=================  ==============================================================

A request whose line is missing starts a line read in one of 4 miss entries
(AXI IDs 32 to 35) and is parked. Requests to other lines continue and are
answered under the misses. Parked requests are replayed in arrival order from
the head of an 8-entry queue once their miss has written the line. A new
request to a line with a miss in flight or a request parked parks behind it,
so requests to one tile keep their order. New requests use 3 of the miss
entries. The fourth is kept for the request at the head of the queue, which
may need a miss while the other entries wait on requests queued behind it. A
new request enters the tag stage only with room to park it, and one that
finds no free entry is parked without a miss and looks again from the head,
so the queue always drains. With CACHE_IN_ORDER set, which ``wz_top``
sets because the depth cache matches answers in order, depth-cache requests
and HiZ updates also park behind any parked depth-cache request. HiZ lookups
are answered by id in any order.

A dirty victim is written back first, and its line is handed to the waiting
miss when the write response arrives. An evicting line stays until its write
response, and a request to it parks and retries, so the line data stays in
the RAM for as long as its pending-write record waits. Write-backs use IDs 32
to 43. An error response keeps the line dirty and excluded from replacement.
A miss whose set has nothing else writes a kept line again as its victim. The
fourth failed write of a line in a row, outside a surface invalidate, drops
the line, and its surface is marked as having lost tile states and
HiZ-unreliable, as for a lost dirty line below but for that surface only.
During a surface invalidate the walk notes every failed write of its own jobs.
When its jobs have all been answered and a write failed, it walks the lines
again and writes the kept lines of the surface to their old addresses, because
the new entry is copied only after the walk. The fourth pass drops the lines
that are still kept instead of writing them, so a line is written at most four
times and never serves the new entry. A read error installs only
the requesting tile, as poisoned with state RAW, and the miss reads the line
once more to fill the other tiles. If that read fails too, the rest of the
line stays invalid.

An uncorrectable state found by a request or by a write-back gives a fault
record and a poison request to HiZ for the tile. A write-back decodes the 64
states of its line at once and keeps a mask of the uncorrectable ones. The mask
gives one record per tile, lowest tile first and one per cycle, and the next
write-back job waits until the mask is empty. Both leave one merge point
together, so a full poison queue holds the record, and the record queue holds
the requests behind it.

A fast clear waits until no line is being written back. When the clear
value changes, ``wz_ttab_clear`` first walks the whole surface, one line per
cycle, and sends a materialize request for every line that has tiles outside
the rectangle, with a mask of those tiles. The request reads the line like
any other (filling it if needed), and the tile stage decodes all 64 states,
rewrites the cleared tiles of the mask as RAW and hands the line's mask to
``wz_ttab_raw``. That engine writes each tile's raw depth tile, the stencil
tile for D32F S8 and the full-range HiZ record on IDs 44 to 47, beside the
line write-backs through one write port. The port queues the owner of each
request taken so that the data follows in request order. A failed raw write
sends a poison request for its tile. The rectangle starts once every raw
write has been answered. Then one request per 8x8-tile block of the rectangle
carries a mask of the tiles inside it. A resident line takes the mask in a
read-modify-write. A block wholly inside the rectangle that is not resident
takes a clean way and is written as cleared without a fill. An edge block
that is not resident is filled first. On surfaces narrower or shorter than 8
tiles the requests go one tile at a time. A block request names the first
tile of the rectangle in its block, or the block's first tile when the block
holds none, because a clear or materialize request whose line refill failed
writes nothing and logs a record of cause 3 at the state address of the tile
it names.
Lines are written back on eviction, flush and surface invalidate. A flush or
invalidate walk stops the request ports at its start and begins once every
request already taken (queued, in the pipeline or parked) has been applied,
so a state update taken before the walk is in the line that the walk writes
back and leaves it clean.

The identity of each line (surface and block) is held twice in
``wz_ttab_lines``, the second copy complemented so that synthesis keeps both,
each copy under its own SECDED code. The tag compare, the victim choice and
the walk read the corrected first copy unless it is uncorrectable, so the
check adds a decoder and a copy select to the tag stage and no cycle. A line
with an error in either copy has both copies rewritten from the decoded name
in the next cycle, one line per cycle, counted with the state corrections. A
resident line whose copies both fail, or decode and disagree, is shown
invalid at once, dropped in the next cycle, and its record (cause 11, every
other field 0) waits behind the access faults at the fault merge point. A
clean line matches memory and loses nothing. A dirty line loses the tile
states written since its last write-back, and it may have held any surface,
so every surface is marked as having lost tile states, and HiZ marks every
surface HiZ-unreliable. A depth-cache lookup on a marked surface is answered
RAW and poisoned, its state is written RAW and a HiZ poison request is sent,
with no record of its own. That request is dropped while two entries wait in
the access fault queue, because every request that hits needs room in that
queue, and a HiZ lookup must not wait for HiZ to take poison requests while
HiZ waits for its answer. HiZ uses no record of a HiZ-unreliable surface, so
the dropped request changes no HiZ decision. A HiZ lookup on a marked surface
is answered RAW. A fast clear of the whole surface in which every line was
read ends the mark.

3.10 Memory interface
---------------------

The memory interface serves the depth cache (IDs 0 to 31), the tile table (32
to 47) and HiZ (48 to 63). It builds addresses from
the active surface table, splits objects into INCR bursts of at most 16 beats
that do not cross 4 KB, steers read data by ID, merges partial writes of one
beat, and captures every error response into a fault record while flagging the
requester. Each requester's request register holds the request twice, the
second copy complemented so that synthesis keeps it, each copy under its own
SECDED code, and a request that fails the check is rewritten
from the copy that decodes before it can be granted. Behind the request
register, the address stage, the burst splitter and the AR and AW registers
hold the request fields and the address three times. The copies are taken from
the two copies of the granted request, computed side by side, and voted bit by
bit where the burst leaves for the AXI port, one gate level after the AR or AW
register. Each splitter step and every control decision of the splitter start
from the vote, so a copy that was hit is set right at the next step. The stage
valid flags are held once per copy and voted as well, so the copies never fall
out of step. The splitter's own flags (valid, and on the write side the line,
half, first and wait count) are held in a ``wz_vote_reg`` that is rewritten
from its vote every cycle. Each write-order record, which steers the write
data by requester, ID and half, is pushed three times into a FIFO three records
wide and voted at the head. A burst whose copies disagree at the port, a flag
copy that disagrees with the vote and an order record whose copies disagree
when it is popped are each counted in COUNTER 8. The same bit flipped in two copies is neither corrected nor
detected. The write buffer holds
each beat with a SECDED code per 64-bit word
and its strobes, and the request ID and last flag under a code of their own.
The decode has its own stage before the AXI register, and the buffer with its
codes is the module ``wz_mem_wbuf``. A beat whose data cannot
be corrected is written with no strobe set, its request is answered with a
write error, and a FAULT_WB_ERROR record is read from a copy of the request
address table. The read address table and both write tables store a SECDED
code with each entry, decoded where the entry is used. On the read side the
decode lies between the table's output register and the half select of the
returned beat, and a per-ID flag makes a request's correction count once and
its uncorrectable entry log one FAULT_WB_ERROR record. AXI valid and ready signals are enabled by ``reset_done``, a
flag that the reset synchronizer sets at the edge that ends internal reset
and that the input reset clears at once. Read data has no ready, and it therefore issues a read only when the
client has reserved room for it. It never drops a transaction. A tile-state
request may name any tile of its 64-tile block and moves 16 bytes, which the
memory interface places in the right half of a beat with strobes.

3.11 Control
------------

Control decodes APB with no wait states, holds the staging tables, counters,
query results and interrupt state, and arbitrates the six fault sources
(depth cache, memory interface, tile table, tracker, HiZ, tile front) round
robin into a 16-record FIFO. A record reaches the FIFO within 8 cycles of its
source raising valid, which leaves the rest of the 64-cycle fault budget to
the source. Records lost in the tracker's bad-return queue arrive as a count
and are added to the overflow counter. Counter increments are 11 bits per
counter per cycle, because HiZ and the data stage can each count a culled tile
of 512 samples in the same cycle, and the top level adds the two increments of
COUNTER 0 and of COUNTER 1. The busy counter is driven inside control from
STATUS.IDLE. The tile front, the depth
cache and both memory directions report the corrected errors of a cycle as a
count of ``CORRECTED_W`` (5) bits, and the increment of COUNTER 8 is the sum of
every unit's count and correction flag at the top level.

One command sequencer runs flushes and aborts. It holds the input, waits until
every unit has been idle for 4 cycles in a row, flushes the depth cache, and
then flushes HiZ and the tile table together, each by a one-cycle request and
a one-cycle done. An abort latches its mode at the start, drives
``ctrl_all_abort_discard`` for its whole length in discard mode and
``ctrl_cache_flush_inval`` with bit 3, pulses ``ctrl_hiz_abort_mark`` when the
table flushes complete if depth writes were dropped, and then waits until the
memory interface has been idle for 2 cycles before it ends. With bit 3 the
table flushes are requested in the same cycle as the invalidation, because the
depth cache drops its tiles without a range report or a tile-state update. The
invalidation, at one tag entry per cycle, then runs beside the tile-table walk
of 128 lines and the HiZ walk, and neither is added to the other.

HiZ and tile-table line write-backs are bound by their 12 write IDs each,
because the memory interface keeps one write per ID, so a walk over many
dirty lines takes one write round trip per 12 lines. An abort that writes the
depth cache back therefore requests a HiZ flush in the same cycle as the
depth-cache flush, and the two run side by side. The table flush requests
that follow wait until that HiZ walk has reported done, so that each done
pulse answers its own request, and the second HiZ walk writes only the lines
that the depth tiles' range reports dirtied. The tile table is not flushed
early, because its walk holds tile-state lookups while it runs.

``apb_pready`` and ``irq`` are qualified by an out-of-reset flag that the reset
synchronizer keeps in a flop beside its release flop. Two stages synchronize
``rst_n``, and both the release flop (the reset of every unit) and the flag
sample the second stage, so they rise at the same edge even when ``rst_n``
rises inside the recovery window of the first stage. The flag falls with
``rst_n`` and rises at the edge that ends internal reset, so APB is ready in the
first cycle out of reset and the reset net is not used as logic. An abort written
during a flush is kept pending until the flush ends. Retired markers update the
query slots and the fence register. Fast-clear markers are ignored in this
release.

3.12 Codec
----------

The codec (``wz_codec``) holds an encoder and a decoder that work
independently on valid/ready streams. Raw tiles cross its ports at up to two
64-byte lines per transfer, and memory blocks at one 32-byte beat per
transfer. It is instantiated in ``wz_depth_cache``, with the
encoder between the write-back engine's bank reads and its memory writes and
the decoder between the fill buffer and the banks. Its ports are listed in the
following table.

==========================  ======  =====================  ====================================
Port                        Dir     Type                   Content
==========================  ======  =====================  ====================================
cache_codec_enc_valid       in      logic                  Raw lines offered
cache_codec_enc_ready       out     logic                  Raw lines taken
cache_codec_enc_tile        in      wz_codec_enc_tile_t    Format, samples, compression enable
cache_codec_enc_lines       in      wz_codec_lines_t       Two lines (one unless ``pair``),
                                                           last transfer of the tile
codec_cache_enc_valid       out     logic                  Written beat offered
codec_cache_enc_ready       in      logic                  Written beat taken
codec_cache_enc_info        out     wz_codec_enc_info_t    State, beat count, range codes
codec_cache_enc_beat        out     wz_codec_enc_beat_t    Beat, stencil-plane flag, last, error
cache_codec_dec_valid       in      logic                  Memory beat offered
cache_codec_dec_ready       out     logic                  Memory beat taken
cache_codec_dec_tile        in      wz_codec_dec_tile_t    Format, samples, tile state of the fill
cache_codec_dec_beat        in      wz_codec_beat_t        Memory beat, last beat of the fill
codec_cache_dec_valid       out     logic                  Raw lines offered
codec_cache_dec_ready       in      logic                  Raw lines taken
codec_cache_dec_lines       out     wz_codec_dec_lines_t   Two lines (one unless ``pair``),
                                                           stencil-plane flag, last, reject,
                                                           error
codec_cache_corrected       out     logic [1:0]            Corrected buffer errors this cycle
codec_cache_enc_idle        out     logic                  Encoder holds no tile
codec_cache_dec_idle        out     logic                  Decoder holds no block
==========================  ======  =====================  ====================================

The encoder takes the raw tile in memory order, the depth plane and then,
for D32F S8, the stencil plane, with ``last`` on the final transfer. A
transfer holds two lines or one, and the encoder takes one transfer per cycle
in every format and sample count. A lone line that does not end its tile
waits in the input side for the next one, so every row holds four beats but
the odd last line of a plane (the stencil plane of a 1x tile), and a pair must
start on a row. Each row is written into one of eight tile slots, each its own buffer of
``ceil(10 * MSAA_MAX / 4)`` rows behind the RAM wrapper with SECDED per 64-bit
word. On the way the input side captures the 15 plane points, checks that the
stencil is uniform over all four beats and reduces the exact depth range of
the 64 lanes in six compare levels, one per stage. At the last transfer the
points, the stencil and the tile go into a record queue of four entries, and
the range follows into a range queue once its last level is out. The input
waits while the record queue could not take a tile that the transfer might
end.

The fit is a pipeline of five stages that takes one tile per cycle and holds
as a whole while its result waits. It forms the slopes, then the multiples 3,
5, 6 and 7 of each slope in two halves, then the carry-save sums of the base
and of every lane's offset with the low half of their adds, and finally the
high halves. No slope table is built. A lane's offset is the part of the plane
sum that depends on the lane alone (the pixel bits below the beat's first
pixel and the sample slot), which is the slope times a 7-bit position in
sixteenths of a pixel and is formed from three multiples per axis. A tile whose
compression is off or whose stencil is not uniform passes the fit unused and
is written raw without a residual pass.

The residual pass starts a tile with the last read of the one before and
reads one row per cycle. It evaluates the five planes of section 9.9 of the
interface specification on 64 lanes. The beat part of each of the four beats
(the base and the pixel terms of the beat's first pixel, seven carry-save
inputs) is summed in the read cycle, so one evaluation per lane and plane
remains. It reduces the beat part, the lane offset and the negated stored
value to two words and adds their low 22 bits. The high 22 bits are never
added. They are compared with all zeros and all ones by a carry-free sum
test, which is all that the residual limits need, because no field is wider
than 11 bits. The lane offsets move into the lane stage's register in the
cycle after the tile's first read, so a tile of one transfer (1x D16) holds
the next tile back by one cycle. The pass writes the fields of all three
candidates for the four beats as one row into the tile's field slot (eight
slots of ``2 * MSAA_MAX`` rows, SECDED per 64-bit word) and accumulates the
verdicts, which enter a queue at the tile's last row.

The format choice takes the tiles in order, each once its range, its verdicts
(unless the tile was skipped) and the output side are ready. A queue of six
entries holds the slopes and bases of the tiles between the start of their
residual pass and the choice. A compressed tile frees its tile slot at the
choice and its field slot at its last read. A raw tile frees them the other
way round. The output side takes the next tile in the cycle of the current
tile's last read and writes one beat per cycle, the rate of the memory's
write channel. A C41 beat reads one field row, two C21 beats share one, and
four raw beats share one tile row. Each beat carries its tile's format, header
chunk and info down the read pipeline. The encoder info (state, beat count and
the HiZ range codes of section 9.4) is stable with every beat of the tile. An
uncorrectable buffer error sets ``error`` on the beats from that point, and
the depth cache then poisons the tile.

The decoder writes each C41 or C21 block into a ring of buffer rows and keeps
the block's tile, header chunks, beat count and first row in one of four block
records. A buffer row holds the fields of two block beats (``4 * MSAA_MAX``
rows, SECDED per 64-bit word), so a C21 transfer reads one row. A block is
taken when a record and the rows of its declared length are free, and beats
beyond that length are counted for the verdict but not written. Expansion
follows the block in. A transfer of four raw beats (two lines) is read once
its row and the header chunks holding its plane fields are written, and the
last transfer waits for the whole block, because the block length decides the
verdict. A C41 block therefore leaves at two lines per cycle and a C21 block
at one line per cycle, the rate at which its beats arrive, depth plane first.
The first transfer of a D32F S8 block also waits until the block has one
beat more than it has stencil transfers, so that a C21 block leaves within as
many cycles as it has beats. A record and its
rows are freed at the block's last row read, and each transfer carries its
tile, header verdicts and plane slopes down the read pipeline, so the next
block can take the record at once. There is no setup per block, and a block
of one beat (D16 at 1x in C41) can follow another in every cycle. The reject
flag is set on the transfer at which a rule first fails and on every later
transfer of the block. Header chunks that have not arrived read as zero and
are checked by the later transfers. A RAW fill passes through once every
earlier block has left, four beats to a transfer. The depth cache sends only
compressed blocks through the decoder.

The decoder splits a sample's plane sum as the encoder does, but forms the
lane part in the lane. In the read cycle it reduces, for each plane, the
transfer part (the base and the slope multiples of the transfer's first pixel)
and the eight sample-slot terms (the slopes times the sample position) to
carry-save words built from shifted slopes, and adds them over the next two
stages. A lane then reduces nine words to two: its plane's transfer part and
slot term, the slopes shifted by the lane's own pixel bits, and the residual.
The lane's pixel bits and slot depend only on the lane, the format and the
sample count, so no lane looks up a table. Lanes 8 to 15 of each raw beat are
used by D16 alone and keep 28 bits of the sum, because a D16 plane sum
(26-bit base, 18-bit slopes over at most 127 sixteenths of a pixel, and the
residual) stays within that width. Lane offsets held per block, as in
the encoder, were not used, because a 1x D16 block is one beat long and its
64 lanes would need new offsets for both planes in every cycle.

Every evaluation sum is reduced by carry-save levels to two 44-bit words, and
the 44-bit add is split into a 22-bit low half and a high half that takes the
carry in the next stage. The encoder's base and lane offsets, its 36-bit slope
multiples and the decoder's transfer and slot sums use the same split, and the encoder's residual pass adds only the
low half, so no stage holds an add wider than 22 bits. The stages of the
streaming paths are listed in the following table. The encoder's residual
pass never stalls, and its output side and the decoder's read side each stall
as a whole.

=====  ==========================================  ======================  ======================================
Stage  Encoder residual pass                       Encoder output side     Decoder
=====  ==========================================  ======================  ======================================
1      Tile buffer RAM read, beat sums             Field or tile buffer    Block buffer RAM read, header checks,
                                                   RAM read                transfer and slot sums to carry-save
2      SECDED correction, lane offsets loaded      SECDED correction,      SECDED correction, low half of the
                                                   packing, output         transfer and slot sums
                                                   register
3      Carry-save sums with the lane offset, low                           High half of the transfer and slot
       half of the add, high half compared                                 sums
4      Residual limits, selectors, fields                                  Field extraction, carry-save sums on
                                                                           64 lanes
5      Verdicts, field buffer write                                        Low half of the add
6                                                                          High half, floor, value
7                                                                          Range and field checks, word format,
                                                                           output register
=====  ==========================================  ======================  ======================================

The figures measured by ``make unit-codec`` at MSAA_MAX 8, seed 1, are listed
in the following table. Each rate run streams the one-plane (or the random,
raw) D16 and D24S8 tiles at 8x back to back with no backpressure, the
encoder's run six times over, and its cycles include the first tile's input
and the last tile's write-out. Input stalls are the cycles in which a transfer
was offered and not taken. The rates are taken over the windows of section
12.3 of the verification plan, against two lines per clock or, where lower,
against the encoder's output at one beat per clock or the arrival of the
decoder's block beats at one per clock. A missed rate fails the run's rate
verdict.
Every output gap inside a tile with ready held beyond the arrival of its
block beats fails the test, as does a fast-cleared tile covered beyond its
anti-diagonal that is not written 2:1.

=================================================  ================  ==========
Figure                                             Seed 1            Bound
=================================================  ================  ==========
Encoder, all tiles, raw beats over cycles          6,550 / 4,013
Encoder, one-plane run, raw beats over cycles      1,728 / 478
Encoder, one-plane run, input stall cycles         0
Encoder, one-plane run, lines per clock            2.00              2.00
Encoder, raw run, lines per clock                  1.21              0.50
Decoder, one-plane run, raw beats over cycles      288 / 82
Decoder, one-plane run, lines per clock            2.00              2.00
Decoder, raw run, lines per clock                  0.51              0.50
Decoder, 1x blocks alone, input stall cycles       0                 0
Decoder, 2x blocks alone, input stall cycles       0                 0
Decoder, 4x blocks alone, input stall cycles       0                 0
Decoder, 1x blocks alone, lines per clock          1.20              1.24
Decoder, 2x blocks alone, lines per clock          1.25              1.23
Decoder, 4x blocks alone, lines per clock          1.30              1.29
Compressed over raw bytes, one-plane tiles         37.0%
Compressed over raw bytes, two-plane tiles         71.4%
Compressed over raw bytes, clear beside a plane    55.8%
Compressed over raw bytes, all planar tiles        56.5%
=================================================  ================  ==========

The encoder and decoder were synthesized alone at full size (MSAA_MAX 8) with
``make -C syn unit-wz_codec_enc`` and ``unit-wz_codec_dec``, with the results
listed in the following table. Setup is timed at the slow corner at 450 MHz,
before placement. The decoder row was measured on 2026-12-21 on the RTL
described above before its D16 lanes were narrowed to 28 bits, and the
encoder row is from an earlier run.

=============  =======  ======  ======  ==========  ===========  ==========
Unit           Cells    Flops   Macros  Area (um2)  Setup slack  Synthesis
=============  =======  ======  ======  ==========  ===========  ==========
wz_codec_enc   393,155  66,787  25      64,541      +939.9 ps    25 min
wz_codec_dec   224,852  20,278  10      29,912      +284.2 ps    11 min
=============  =======  ======  ======  ==========  ===========  ==========

The encoder row is the one-beat encoder that this release replaced. The
two-line encoder was synthesized with the same target on 2026-12-21, and the
run had not finished when this document was written, so its size and timing
are not known.

The decoder had
295,421 cells and 29,470 flops (+687.8 ps) before its lanes shared the
transfer sums, most of them in the 64 lanes' own table lookups, each of which
selected three 44-bit terms out of two slots, two planes and eight entries,
and in four sets of plane tables. Its count was not broken down by module
either. By reading the RTL, most of what remains is the 64 lanes' nine-word
carry-save trees, their two-stage adds and the registers between them. The
decoder's worst setup path runs from the tile record on its input port,
through the row count of the block, to its ready output.

The decoder expands blocks of every sample count at the rate their beats
arrive. At MSAA_MAX 2 (seed 3) the one-plane run reached 2.00 lines per clock,
and the 1x blocks alone took a block beat in every cycle. The blocks alone at
1x, 2x and 4x have no more transfers than beats, so their bound is the
decoder's input, and their output windows are printed beside the sum of each
block's larger count of beats and transfers. The 1x window exceeds that sum
by one cycle, because the run starts with a one-beat block, whose transfer
leaves a cycle sooner after its beat than that of a two-beat block.

The encoder takes one transfer per cycle as long as a tile slot is free. A
compressed tile holds its slot for about twice its transfers plus 13 cycles,
so the eight slots keep the full rate for tiles of two transfers and more. A
C21 tile writes as many beats as it has lines and a raw tile twice as many, so
a stream of them is limited by the output side at one beat per clock. A tile
of one transfer (1x D16) is encoded at most every other cycle, which was
argued from the RTL and not measured, because the rate runs use the tiles at
the sample ceiling. By the stage counts,
the first beat of an encoded tile leaves the encoder about ``T + 15`` cycles
after the last of its ``T`` depth transfers was taken (record queue 2, fit 5,
residual pass ``T`` plus 5 stages, choice and output side 3), and a transfer
leaves the decoder 9 cycles after the beat that completes its row and plane
fields (input register 1, beat count 1, read side 7). One-plane D16 and D24S8 tiles land in 4:1. A
one-plane D32F tile lands in 4:1 only when its float bits share one exponent,
which the unit test's steep planes often cross, so most of the planar
shortfall comes from D32F and from two-plane tiles.

==============================================================================
4 Storage
==============================================================================

The arrays are sized from the build parameters as shown in the following
table, for the default build and for the layout build (16 KB, 64 quads,
1,024 HiZ tiles).

==========================  ===========================  ================  ================
Array                       Size rule                    Default           Layout build
==========================  ===========================  ================  ================
Packet store                QUADS_IN_FLIGHT x 612 bits   512 entries       64 entries
Order ring                  2 x QUADS_IN_FLIGHT          1,024 entries     128 entries
Late slots                  QUADS_IN_FLIGHT              512 entries       64 entries
Depth data                  DCACHE_KB, 8 banks           1,024 lines       256 lines
Depth tag entries           one per 512-byte unit        128               32
Miss tracker                fill lines / 4               32 entries        8 entries
Fill buffer                 max(32, 2 x DCACHE_KB)       128 lines         32 lines
                            lines
HiZ records                 HIZ_ENTRIES, 8 per line      4,096             1,024
Tile states                 8,192, 64 per line           128 lines         128 lines
Fault FIFO                  fixed                        16 records        16 records
Encoder buffer              8 x 10 x MSAA_MAX beats,     160 x 1,152 bits  160 x 1,152 bits
                            4 beats per row
Encoder field buffer        8 x 2 x MSAA_MAX rows        128 rows          128 rows
Decoder block buffer        4 x MSAA_MAX rows of two     32 x 432 bits     32 x 432 bits
                            beats' fields
==========================  ===========================  ================  ================

A tile takes as many 512-byte units as its raw footprint, for example two at
4x D24S8 and three at 4x D32F S8 (two for depth, one for stencil).

Some tables stay in flops rather than behind a RAM wrapper. The ASAP7 macros
have one read-write port (fakeram) or one read and one write port
(fakeregfile), and the register files are at least 32 words deep, so a table
stays in flops when it is read or written at more than one index per cycle,
when every entry is evaluated in every cycle, or when it is too small for a
macro. The tables are listed in the following table with their size in the
default build (entries x bits per entry). Their synthesized size is reported
by ``make -C syn unit-<module>``.

==========================  ==================  ==================================================
Table                       Size                Reason
==========================  ==================  ==================================================
Early held lines            32 x 549            Every entry's address is compared against the 6
                                                slots in each cycle, and in one cycle the line
                                                data is read by 6 slots, merged by 6 finishing
                                                slots and filled by 2 read responses. Not yet
                                                rebuilt. Any entry can take 8 reads and 8
                                                writes in one cycle, so a banked RAM form first
                                                needs each entry tied to one slot position,
                                                with sharing only within that position, and the
                                                read moved one stage ahead of extraction with
                                                the merges of two groups forwarded.
Late held lines             16 x 549            As the early held lines.
Split contexts              2 queues x 4 x 834  8 entries, a quarter of the smallest macro depth,
                                                and the front entry is read in the cycle that
                                                the packet store's data arrives.
HiZ tags                    512 x 17            Read in one cycle for all 8 ways of the first
                                                lookup stage's set, for one way of the second
                                                stage's set and at the write-back line, and
                                                by the walk at a group of 8 lines.
HiZ line state (valid,      512 x 18            Read for the 8 ways of a set and for 8 lines of
dirty, tile-valid,                              the walk in one cycle, and written by up to five
filling, evicting, held,                        sources per cycle. Not yet rebuilt. The planned
pins)                                           form banks the state by way, so that each way's
                                                64 lines take one read per stage, and gives
                                                each writer a decoder per way in place of a
                                                per-line compare.
Depth-cache report state    128 x 157           Every entry's readiness (written lines covering
                                                the needed lines) and sequence age are evaluated
                                                in every cycle to pick the next report and to
                                                drop stale sequence numbers, which no macro
                                                serves. Not yet rebuilt. The per-entry compares
                                                against the report lane ports are to become one
                                                decoder per port, as in the hazard table.
Depth-cache tag entries     128 entries         Read and updated per entry in parallel, as a
                                                content-addressable memory. Not yet rebuilt.
                                                The pins, queue counts, dirty and poison bits
                                                are compared per entry against 4 unpin, 4 dirty
                                                and 8 bank-poison ports, and are to take one
                                                decoder per port instead.
Order-ring slot words       512 x 8, three      Written at up to 10 slots per cycle (grant,
                            copies              result, issue, return and retirement on both
                                                lanes) and read at 8 (scan, result, return and
                                                watchdog lanes) in the cycle they are needed.
Hazard table counts         512 x 4             Every entry can take up to 8 updates in one
                                                cycle.
Tile-table line state       128 x 56            Read per way in the tag stage and written by
                                                fills, responses and the walk in one cycle.
ID pool records             at most 12 entries  Below any macro size.
==========================  ==================  ==================================================

==============================================================================
5 Budgets
==============================================================================

5.1 Late slots
--------------

A slot is taken when the data stage grants a quad, before the early test. It is
held through interpolation and the early test (about 7 cycles), the issue
register, the shader round trip, and for a late quad the wait for in-order
retirement and the late test (about 8 cycles). With a fixed shader latency of
256 cycles a late quad holds its slot for about 272 cycles. One of the 512
slots is kept for the oldest quad, which gives a sustained rate of 511 / 272 =
1.88 quads per cycle, or 30 samples per cycle at 4x. The target of 24 samples
per cycle at 4x needs 1.5 quads per cycle, which occupies 408 slots. Taking slots
at the data stage instead of at issue costs about 16 slots at the peak rate,
and buys the guarantee that no quad leaves the early test without a slot.

5.2 Order ring
--------------

A ring entry lives from the tag stage until its report. For a miss it spans a
216-cycle fill, the data stage and early test (about 10 cycles), 256 cycles
of shader latency and retirement with the late test (about 10 cycles), which
is about 492 cycles. At two quads per cycle that is 984 entries, within the
1,024 of the default build. At the 1.5 quads per cycle of the target it is
738.

5.3 Miss tracker and fill buffer
--------------------------------

Each miss entry's tile record (cache entry, surface, tile, format, samples and
draw index) carries a parity bit written at allocation, and the cache entry is
held a second time. Every line that the fill writes, from the buffer or from
the decoder, takes its cache entry from the record, or from the copy when the
record fails its parity, so a flip in the record never writes into another
entry's units (``inj_miss_entry``). The record is checked again when the fill
completes. A record that fails completes the fill as poisoned with cause 11,
at the cache entry of the copy, so the tag stage logs the tile and poisons it
(``inj_miss_tracker``).

Covering 200 cycles of memory latency at 32 bytes per cycle needs 6,400 bytes
in flight, which is 100 lines. The default fill buffer has 128 lines. The
number of fills it can hold for each tile footprint is shown in the following
table, together with the beats in flight and the cycles of latency they cover
at one beat per cycle.

=============================  ===========  ===============  =============  ==================
Tile                           Lines        Tiles in flight  Beats          Covers (cycles)
=============================  ===========  ===============  =============  ==================
4x D24S8 raw                   16           8                256            256
4x D32F S8 raw                 20           6                240            240
8x D32F S8 raw                 40           3                240            240
4x D24S8 at 4:1                4            32               256            256
=============================  ===========  ===============  =============  ==================

Every raw case covers the 216-cycle fill. For compressed tiles the limit is the
32 miss entries, not the buffer. Because units are reserved at the tag stage,
fills in flight hold cache space. At the default size, 8 raw 4x D24S8 misses
hold 16 of the 128 units. The layout build's 32-line buffer holds two raw 4x
tiles, which covers about 64 cycles. That build is not sized for throughput at
200-cycle memory.

Write-back needs the same depth. At 200 cycles of write-response latency and
one beat per cycle, a raw 4x D24S8 tile (32 beats) leaves every 32 cycles, so
about 7 tiles wait for their responses at once, and the 32 pending-write
records also cover compressed tiles of 8 beats. The ``wbdepth`` run of
``make unit-cache`` measured at most 15 write requests outstanding at a
200-cycle response latency, which is the bus limit for raw tiles.

5.4 Packet store
----------------

The store is freed at the split, and an entry spans a HiZ fill followed by a
depth fill, about 436 cycles for a cold tile. With QUADS_IN_FLIGHT entries the
default build holds 512 packets across that window, which is more than one
packet per cycle.

==============================================================================
6 Ordering Rules
==============================================================================

The block produces the result of in-order processing by the following rules.

* Quads of one tile are processed in primitive order at every stage that reads
  or writes the tile. Packets of different tiles can pass each other between
  the tag stage and the data stage.
* Tags are allocated in primitive order, and the ring retires, late-tests and
  reports in tag order.
* The hazard count is checked and raised in one stage, in quad order, with the
  increment forwarded to the checks of the next cycles.
* A tile's units are reserved at the tag stage in packet order, so a packet
  waiting for space depends only on older packets.
* Late slots are obtained at the data stage with one kept for the oldest
  unfinished quad, so the oldest quad always proceeds and a quad without a slot
  stalls only its own queue.
* A surface commit writes back and invalidates the surface index in the depth
  cache, the HiZ cache and the tile table using the old entry, before the new
  entry is copied.
* A tile, HiZ line or tile-state line being written back stays in its cache
  until the write response, and a miss on it waits. No read overtakes a
  write to the same address.
