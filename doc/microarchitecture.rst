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
wz_hiz             hiz     HiZ cache, tile test and update (not built)      HiZ records, 8-way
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
FIFOs and the reset synchronizer are wrappers in ``rtl/common``. Each unit
has a checker module bound to it that holds its assertions.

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
   frees its store entry and ends here. This stage is not built in this
   release, and the descriptor goes from the tile front to the depth cache.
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

2.2 Hit latency budget
----------------------

The requirement limits the early-test hit latency to 14 cycles, from the cycle
a packet is accepted to the cycle its first quad is valid at the shader port,
with HiZ and depth-cache hits and empty queues. Each stage holds at most one
32-bit add with its muxing, and a RAM read, an ECC decode and a tag compare
each take a stage of their own. The budget for the full design is shown in
the following table. Work in one row runs in parallel.

=====  ====================================  ==================================  ==================================
Cycle  Tile front and HiZ                    Depth cache and data stage          Pixel path
=====  ====================================  ==================================  ==================================
0      Packet accepted
1      Input register, store write, draw
       state, test mode, quad mask. Tile
       coordinates sent to HiZ and tags.
2      Corner minimum and maximum, selected  Depth tag compare (tags in flops)
       by the signs of B and C.
       HiZ tag and record read (RAM)
3      Clamp and vertex range.
       HiZ ECC decode
4      Format conversion, first stage.
       HiZ tag compare and way select
5      Format conversion, second stage,
       floor and ceiling codes
6      HiZ test and update decision
7                                            Ring allocation, hit decision,
                                             hit-queue bypass
8                                            Head arbitration, hazard and slot
                                             grant, store entry forwarded
9                                                                                Interpolation, partial products.
                                                                                 Line read issued.
10                                                                               Interpolation, final add and clamp.
                                                                                 Bank RAM read
11                                                                               Format conversion. Line ECC decode
12                                                                               Bounds, stencil and depth test
13                                                                               Result to the tracker, issue
                                                                                 register
14                                                                               ``shd_issue_valid``
=====  ====================================  ==================================  ==================================

The full budget depends on four overlaps.

* The HiZ and depth-cache tag lookups start from the tile coordinates in
  cycle 1, beside the range computation, and the hit decision waits only for
  the HiZ result.
* The conservative range takes the corner minimum and maximum from the signs
  of B and C instead of comparing four corners.
* When the hit queue is empty, the packet store entry is forwarded from the
  tile front instead of being read back.
* The line read of the early test is issued from the quad position in the
  cycle the quad leaves the data stage, in parallel with interpolation.

This release has no HiZ stage, and its unit contracts place the packet store
read (2 cycles) and the line read (3 cycles) in series with interpolation.
That path is shown in the following table and meets 14 cycles with no
margin.

=====  ======================================================================
Cycle  Work
=====  ======================================================================
1      Tile front input register, store write, mode, descriptor out
2      Depth tag compare, ring allocation, hit-queue bypass
3      Head arbitration, packet store read issued
4      Packet store RAM read
5      Store data, quad selected, hazard and slot grant
6      Interpolation, partial products
7      Interpolation, final add and clamp
8      Format conversion
9      Early test line read accepted
10     Bank RAM read
11     Line ECC decode
12     Response, bounds, stencil and depth test
13     Result to the tracker, issue register
14     ``shd_issue_valid``
=====  ======================================================================

With HiZ added in series to this path the latency would be about 20 cycles,
so the overlaps above are required when HiZ is built.

==============================================================================
3 Units
==============================================================================

Every unit follows the same stream rules. A payload is held stable while valid
is high and ready is low, and a transfer is a cycle with both high. In a
two-lane stream lane 0 is the older quad, lane 1 is never valid without lane 0
(the shader return port excepted), and both valid lanes move together under a
single ready. No unit raises a valid or a ready while it is in reset. A unit
drives exactly the signals whose names begin with its own prefix.

3.1 Tile front
--------------

The tile front accepts one packet per cycle. A tile packet with no covered
sample is dropped. Every other tile packet is written into the packet store
(QUADS_IN_FLIGHT entries of 612 bits in a RAM wrapper with a free list), and a
descriptor is sent to the depth cache. The input stalls while the store is
full. The descriptor carries the surface, format and sample count of the
packet's draw state, the range codes, the quad mask and its population count,
the test mode, and the flags that the later stages need: full coverage,
depth write, stencil write, stencil test and whether the tile is needed at
all (depth test, stencil test or bounds test enabled).

Events are decoded in stream order. A draw-state commit counts the quads in
flight per draw index (up by the quad count when a descriptor leaves, down by
one per release pulse from the early test or the tracker, up to four pulses a
cycle) and copies the staging entry when its index reaches zero. A surface
commit waits until no quad in flight uses a draw state of that surface, asks
the depth cache and then the tile table to write back and invalidate the
surface index (one-cycle request, one-cycle done), and then copies the staging
entry. Query, fence and fast-clear events become marker descriptors with one
ring entry and no quads. The active tables are flops, reset to zero, and are
broadcast to every unit. While control holds the input for a flush, the port
is not ready. The tile front reports idle when it holds no packet and no
commit is pending.

The data stage reads a store entry by index, and the data arrives exactly two
cycles later (``STORE_RD_LAT``). The read frees the entry.

3.2 HiZ unit
------------

The HiZ unit is not built in this release. It will hold one record per tile
in an 8-way cache of HIZ_ENTRIES tiles, with 8 tiles per line, and test one
tile per cycle. Its tags are banked by the low set bits, so that the 8 lines
of one 8x8-tile block are looked up in one cycle. A miss parks the descriptor
in an in-order queue while later tiles are looked up, and several fills are in
flight. A test and an update of one tile in consecutive cycles are forwarded.
Range reports from the depth cache carry the sequence number of the newest
packet they include, and each record keeps the number of the last writer
that passed it. The depth cache drops a tile's reference number once the
writer count has advanced by half the sequence space, so a wrapped number
cannot match.

3.3 Depth cache
---------------

The tag stage takes one descriptor per cycle. A marker gets one ring entry and
nothing else. A tile packet gets as many consecutive ring entries as it has
quads, starting at the tag the tracker offers, and its tile is looked up. The
outcomes are listed in the following table.

===================================================  ============================
Lookup                                               Outcome
===================================================  ============================
No tile needed and nothing written                   Hit queue, no tile reference
Resident tile with no packet in the miss queue       Hit queue
Tile filling, or with packets in the miss queue      Miss queue
Tile absent                                          Miss queue, fill requested
Tile evicting                                        Miss queue, fill after the
                                                     last write response
===================================================  ============================

A miss reserves the tile's data units at the tag stage, in packet order. If
no unit can be freed, the tag stage waits, and every later packet waits behind
it. A tag entry holds a pin count, raised by the quad count at the tag stage
and lowered by one per unpin pulse from the early or late test. An entry with
pins is never evicted.

The two queue heads are offered to the data stage, the hit queue on lane 0 and
the miss queue on lane 1. The miss head is offered only when its tile is
resident, and a head stays stable until it is popped.

Data is held in 8 single-port banks of 576-bit words (a 64-byte line and 8
SECDED check bytes). Line ``l`` of a tile plane sits in bank ``l mod 8``.
Every write is a whole line with regenerated ECC. A read is answered on the
same lane exactly three cycles after it is accepted (``DC_RD_LAT``). A read
with ``lock`` set takes the line interlock, and the holder releases it with a
write that has ``unlock`` set, carrying the unchanged line if it decided not
to write. The late lanes win conflicts with the early lanes. The early lanes
can hold a lock across several quads on one line and forward their own
pending writes.

A miss asks the tile table for the tile's state, and the states come back in
request order with any latency. Fills are sized by the tile state. A cleared
tile is built from the clear value with no memory read. A raw tile is read
through the memory interface with the miss entry's ID. Read data arrives per
beat with no ready, and a miss therefore requests only what the fill buffer can
take. A 4:1 or 2:1 state, a read error response, and an uncorrectable bank
error all leave the tag entry resident and
poisoned, which releases the packets queued behind it. A poisoned entry is
dropped without write-back once it has no pins.

Eviction and flush write a tile raw (request, then the beats, then the
response) and then set its tile state to RAW. A flush is requested by control
only when the pipeline is idle. It writes back every dirty tile, leaves the
tiles resident and clean, and signals done after the last write response. A
surface invalidate writes back and drops every tile of that surface index.
Every corrected bank error is scrubbed and counted.

3.4 Data stage
--------------

The data stage arbitrates between the two heads by age, where the age of a
head is its first tag minus the ring head, modulo the ring size. It reads the
packet store once per packet and splits the quad mask in ascending quad index,
two quads per cycle up to 4x and one at 8x. The tag of a quad is the first tag
plus the rank of the quad in the mask.

Each quad is offered to the tracker for a hazard check and a late slot. The
tracker answers in the same cycle. A granted lane moves on, a refused lane
stays, and lane 1 is granted only together with lane 0. When a head's quad is
refused, the data stage can switch to the other head and keep the refused
packet's remaining mask, because a refusal must stall only the queue that the
quad came from.

3.5 Sample interpolator
-----------------------

The interpolator evaluates 32 samples per cycle, which is two quads at 4x or
one quad at 8x, and converts each value into the surface format. It produces
the format value of each sample (D16 in [15:0], D24 in [31:8] with zero
stencil, D32F float bits). Its evaluation and conversion core is a separate
module, and the late test uses a second instance of it, so that early and
late interpolation agree bit for bit.

3.6 Early test
--------------

The early test reads each quad's lines, locking them when it may write,
applies the bounds, stencil and depth tests in that order, writes the lines
back, and sends a result to the tracker. EARLY quads are tested with update.
EARLY_REJECT quads only lose samples that fail depth with no stencil write at
stake. LATE quads are not tested. Both of the latter carry the late flag. A
quad with no surviving sample is killed, which sends a release pulse to the
tile front and an unpin pulse to the depth cache. A surviving EARLY quad
unpins after its write. A poisoned quad passes every test and writes nothing.

3.7 Ordering tracker
--------------------

The order ring has ``2 * QUADS_IN_FLIGHT`` entries and is allocated at the tag
stage. Markers are complete when allocated. The ring head is the oldest entry
that has not retired.

The hazard table keeps, per hashed quad position, the count of quads whose
late update is still pending. A quad that will update in the late test raises
its count when it is granted. A quad that needs the tile waits while its
count is not zero, unless it is the oldest incomplete quad of the ring. The
count falls when the late write holds the line interlock. Every granted quad
takes a late slot, and one slot is always kept for the oldest unfinished
quad.

Early results that are killed complete at once and free their slot (and their
hazard count, if they raised one). Other quads are issued in arrival order,
two per transfer. Returns are always accepted. Retirement runs in ring order,
two quads per cycle. A returned quad with the late flag goes to the late test
and completes with its late result. Any other returned quad completes with its
issued coverage. Completed quads are reported to the color back end, markers
go to control, and every retired quad sends a release pulse to the tile front
and adds its final covered samples to the passed-sample count. A return whose
tag is not outstanding is logged as a bad return and dropped.
The watchdog compares the age of each outstanding quad, taken from the issue
time in its slot, with the programmed bound.

3.8 Late test
-------------

The late test takes requests at retirement. It replaces NaN and clamps shader
depth (counting both per pixel), or re-evaluates the plane when the shader
does not write depth, removes discarded pixels, runs the same tests with
update, and writes the lines. For a quad that raised a hazard count, it
signals the decrement when its write holds the line interlock. It then unpins
the tile and returns results in request order.

3.9 Tile table
--------------

The tile table caches 2-bit tile states with a SECDED (6,2) code each, in
lines of 64 tiles (16 bytes in memory) for 8,192 tiles. Lookups return states
in order. Updates write one state, reading the line first if it is absent.
Lines are written back on eviction, flush and surface invalidate. An evicting
line stays until its write response, and a miss on it waits. A read error
installs only the requesting tile, as poisoned with state RAW, and leaves the
rest of the line invalid. Its memory IDs are 32 to 47.

3.10 Memory interface
---------------------

The memory interface serves the depth cache (IDs 0 to 31), the tile table (32
to 47) and HiZ (48 to 63, tied off in this release). It builds addresses from
the active surface table, splits objects into INCR bursts of at most 16 beats
that do not cross 4 KB, steers read data by ID, merges partial writes of one
beat, and captures every error response into a fault record while flagging the
requester. Read data has no ready, and it therefore issues a read only when the
client has reserved room for it. It never drops a transaction. A tile-state
request names the first tile of its 64-tile block and moves 16 bytes, which the
memory interface places in the right half of a beat with strobes.

3.11 Control
------------

Control decodes APB with no wait states, holds the staging tables, counters,
query results and interrupt state, and arbitrates the four fault sources
(depth cache, memory interface, tile table, tracker) round robin into a
16-record FIFO. A record reaches the FIFO within 8 cycles of its source
raising valid, which leaves the rest of the 64-cycle fault budget to the
source. A flush holds the input, waits for every unit to be idle, then flushes
the depth cache and then the tile table, each by a one-cycle request and a
one-cycle done. Retired markers update the query slots and the fence register.
Fast-clear markers are ignored in this release.

3.12 Codec
----------

The codec (``wz_codec``) holds an encoder and a decoder that work
independently. Both take and give one 32-byte beat per transfer on
valid/ready streams, so the depth cache can place the encoder between its
banks and the write buffer and the decoder between the fill buffer and its
banks. The codec is not yet instantiated in ``wz_top``. Its ports are listed
in the following table.

==========================  ======  =====================  ====================================
Port                        Dir     Type                   Content
==========================  ======  =====================  ====================================
cache_codec_enc_valid       in      logic                  Raw beat offered
cache_codec_enc_ready       out     logic                  Raw beat taken
cache_codec_enc_tile        in      wz_codec_enc_tile_t    Format, samples, compression enable
cache_codec_enc_beat        in      wz_codec_beat_t        Raw beat, last beat of the tile
codec_cache_enc_valid       out     logic                  Written beat offered
codec_cache_enc_ready       in      logic                  Written beat taken
codec_cache_enc_info        out     wz_codec_enc_info_t    State, beat count, range codes
codec_cache_enc_beat        out     wz_codec_enc_beat_t    Beat, stencil-plane flag, last, error
cache_codec_dec_valid       in      logic                  Memory beat offered
cache_codec_dec_ready       out     logic                  Memory beat taken
cache_codec_dec_tile        in      wz_codec_dec_tile_t    Format, samples, tile state of the fill
cache_codec_dec_beat        in      wz_codec_beat_t        Memory beat, last beat of the fill
codec_cache_dec_valid       out     logic                  Raw beat offered
codec_cache_dec_ready       in      logic                  Raw beat taken
codec_cache_dec_beat        out     wz_codec_dec_beat_t    Beat, stencil-plane flag, last,
                                                           reject, error
codec_cache_corrected       out     logic [1:0]            Corrected buffer errors this cycle
codec_cache_idle            out     logic                  No tile held
==========================  ======  =====================  ====================================

The encoder takes the raw tile in memory order, the depth plane and then,
for D32F S8, the stencil plane, with ``last`` on the final beat. It writes
the tile into one of two slots of its tile buffer (``10 * MSAA_MAX`` beats
each, SECDED per 64-bit word), and on the way captures the 15 plane points,
checks that the stencil is uniform and reduces the exact depth range, one
compare level per stage. The residual pass then reads the slot once. Eight
cycles first fit the planes (slopes, the slope tables of
``wz_codec_plane_tab``, the base and the field check), and the five planes
of section 9.9 of the interface specification are then evaluated on 16
lanes. For every raw beat the pass reduces the verdicts and writes the
fields of all three candidates (4:1, and 2:1 with either plane pair) into
one of two slots of a field buffer (``8 * MSAA_MAX`` entries each, SECDED
per 64-bit word). When the pass ends the format is chosen and the tile is
handed to the output side, which packs the chosen fields and adds the
header chunks. A compressed tile frees its tile slot at the hand-over, so
the next tile's residual pass runs while the previous tile is written out.
A raw tile (compression disabled, a mixed stencil, or no fit) skips or
finishes the pass and is read again from its tile slot by the output side,
and the next residual pass waits for that read port. The encoder info
(state, beat count and the HiZ range codes of section 9.4) is stable with
every beat of the tile. Raw beats of the stencil plane carry the
stencil-plane flag. An uncorrectable buffer error sets ``error`` on the
beats from that point and on the last beat, and the depth cache must then
poison the tile.

The decoder takes the fill in memory order with the tile state that sized
it and always returns the full raw tile, depth plane first, with the
verdict on the last beat. A C41 or C21 block (or a fill whose state is not
RAW) is written into one of two slots of its buffer (``4 * MSAA_MAX`` beats
each, SECDED per 64-bit word), and header chunks of the first four beats
are captured as they arrive. After six cycles of setup (header checks,
plane tables) the slot is expanded at one raw beat per cycle. A RAW fill
passes straight through once every earlier block has left. A raw fill that
ends early is padded with zero beats and rejected, and one that runs long
is cut at the raw length and rejected.

The encoder's residual pass never stalls. Its output side and the
decoder's read side each stall as a whole: every pipeline register and the
buffer read advance when the output register is empty or taken. The stages
are listed in the following table.

=====  ==========================================  ======================  ======================================
Stage  Encoder residual pass                       Encoder output side     Decoder
=====  ==========================================  ======================  ======================================
1      Tile buffer RAM read                        Field or tile buffer    Block buffer RAM read
                                                   RAM read
2      SECDED correction                           SECDED correction       SECDED correction
3      Base plus x term, y term plus sample term   Packing, output         Field extraction, selected plane's
                                                   register                two sums
4      Three-input sum less the stored value,                              Three-input sum with the residual,
       floor                                                               floor
5      Residual limits, selectors, fields                                  Range and field checks, word format,
                                                                           output register
6      Verdicts, field buffer write
=====  ==========================================  ======================  ======================================

The evaluation sums are 44 bits wide, and stage 4 is a carry-save level in
front of one 44-bit add. That is wider than the 32-bit add of the stage
budget and has not been timed, because synthesis was not run on the codec.

A compressed tile of ``T`` raw beats holds the residual pass for about
``T + 16`` cycles and the output side for about ``T + 3``, and the two
overlap across tiles, so back-to-back compressed tiles stream at about
``T / (T + 16)`` of a raw beat per cycle. A raw tile holds the tile buffer's read port for
its own write-out as well, so a stream of raw tiles takes about one raw
beat every two cycles. The decoder gives one raw beat per cycle within a
tile and adds the setup cycles between tiles when the next block arrives
late.

The figures measured by ``make unit-codec`` at MSAA_MAX 8 are listed in the
following table. Its planar tiles use steep random planes and random edges,
and five of every eight hold two planes, so the ratios describe that tile
mix. The one-plane run streams the one-plane D16 and D24S8 tiles at 8x
back to back with no backpressure. The compressed-traffic target applies to
the block's planar scenes, which cannot be run until the depth cache uses
the codec.

=================================================  ================  ================
Figure                                             Seed 1            Seed 2
=================================================  ================  ================
Encoder, all tiles, raw beats over cycles          6,210 / 10,650    6,210 / 10,623
Encoder, one-plane run, raw beats over cycles      288 / 511         288 / 511
Decoder, one-plane run, raw beats over cycles      288 / 369         288 / 369
Compressed over raw bytes, one-plane tiles         35.4%             38.5%
Compressed over raw bytes, two-plane tiles         76.4%             70.6%
Compressed over raw bytes, clear beside a plane    50.3%             58.2%
Compressed over raw bytes, all planar tiles        57.7%             57.0%
Decoder output gaps inside a tile, ready held      0                 0
=================================================  ================  ================

The one-plane run holds three 8x D16 tiles of 32 raw beats and three 8x
D24S8 tiles of 64, and its cycles include the first tile's input and the
last tile's write-out. The fixed cost per tile is the fit and the pipeline
drain of the residual pass (about 16 cycles) in the encoder, and the setup
and pipeline (about 11 cycles) in the decoder.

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
Encoder buffer              2 x 10 x MSAA_MAX beats      160 x 288 bits    160 x 288 bits
Encoder field buffer        2 x 8 x MSAA_MAX entries     128 x 288 bits    128 x 288 bits
Decoder block buffer        2 x 4 x MSAA_MAX beats       64 x 288 bits     64 x 288 bits
==========================  ===========================  ================  ================

A tile takes as many 512-byte units as its raw footprint, for example two at
4x D24S8 and three at 4x D32F S8 (two for depth, one for stencil).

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
4x D24S8 at 4:1 (not built)    4            32               256            256
=============================  ===========  ===============  =============  ==================

Every raw case covers the 216-cycle fill. For compressed tiles the limit is the
32 miss entries, not the buffer. Because units are reserved at the tag stage,
fills in flight hold cache space. At the default size, 8 raw 4x D24S8 misses
hold 16 of the 128 units. The layout build's 32-line buffer holds two raw 4x
tiles, which covers about 64 cycles. That build is not sized for throughput at
200-cycle memory.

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
