==============================================================================
Willemite-HiZ Top-Level Verification
==============================================================================

.. contents::
   :local:
   :depth: 1

==============================================================================
1 Testbench
==============================================================================

The top-level testbench drives every port of ``wz_top`` with a bus-functional
model and checks the block against one transaction-level reference model
written in Python from the Interface Specification. The testbench is
module-based SystemVerilog with tasks and runs on Verilator with assertions
on, random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``)
and a cycle watchdog that fails the test.

1.1 Structure
-------------

The testbench modules are listed in the following table.

==================  ==========================================================
Module              Function
==================  ==========================================================
wz_tb_top           Clock, reset, the design, the models and the command
                    sequencer
wz_tb_pkg           Shared test state and the shader hash
wz_tb_raster        Rasterizer driver with random valid gaps
wz_tb_shader        Shader array: random latency, out-of-order return, discard
                    and shader depth, random backpressure on issue
wz_tb_cbe           Color back end: primitive order, tags and coverage
                    checks, random backpressure
wz_tb_axi_mem       AXI4 slave memory: latency, reordering and interleaving
                    across IDs, backpressure, SLVERR and DECERR by address
                    range, memory load and dump, protocol checks
wz_tb_apb           APB4 master with checked reads and writes
==================  ==========================================================

The Python side is in ``dv/model`` and is listed in the following table. It
needs Python 3 and NumPy only.

==================  ==========================================================
File                Function
==================  ==========================================================
wz_scene.py         Scene parser, triangle setup and tile packet expansion
wz_refmodel.py      Transaction-level model, command and expectation files
wz_zbuffer.py       Per-sample depth and stencil buffer in NumPy
wz_formats.py       Formats, rounding, compare functions, stencil operations
wz_hiz.py           HiZ record codes, tile test table and update rules
wz_shader.py        Shader programs as a pure hash function
wz_surface.py       Independent decoder of memory dumps
wz_top_test.py      Test runner, surface comparison and random scenes
==================  ==========================================================

1.2 Flow of one test
--------------------

The runner expands a scene file into a command file for the sequencer, the
expected quad stream, the initial memory image, the shader program table and
the AXI error ranges. The simulator then runs the commands. Every tile packet
goes to the rasterizer driver, every table write and check goes over APB, and
every ``flush`` of the scene writes CTRL.FLUSH, polls it, checks FLUSH_DONE,
the interrupt, the counters and the fault FIFO, and dumps the memory model to
a file. After the run the decoder reads each surface from each dump through
its tile states and compares it sample by sample with the NumPy buffer of the
same point of the scene. The runner also reads the testbench's log of shader
issues and color back end reports and checks, in every reset segment, that the
quads of each tile reached the shader in primitive order. A test passes when
the simulator reports no error, every dump matches, the issue order holds and
every target and cover point set in the scene is met.

Table writes are ordered with the stream by the commit events. Before a
staging entry is written again while its last commit may still wait, the
model inserts a fence and the sequencer polls FENCE for it, because a commit
copies what the staging entry holds when it takes effect.

==============================================================================
2 Reference Model
==============================================================================

2.1 Triangle setup
------------------

Triangles have three vertices in pixel coordinates on a 1/16-pixel grid and a
depth per vertex in ``[0, 1]``, held as zfix (``2^32`` is 1.0). A sample is
covered when it lies inside all three edges. A sample exactly on an edge is
covered only when the edge is a top edge (horizontal, with the interior
below) or a left edge (the interior to its right), with ``y`` pointing down.
A triangle whose vertices run clockwise on the screen is front-facing, the
other winding sets ``back_facing``, and a triangle of zero area produces no
packet.

The plane slopes B and C are the exact slopes rounded half up to the integer
zfix step per 1/16 pixel. The plane passes exactly through vertex 0, and the
plane constant of each tile is the value of that one plane at the tile's
top-left corner, so neighbouring tiles agree at every sample. The vertex
range of the packet is the minimum and maximum of this plane at the three
vertices, which bounds every covered sample before clamping. A triangle whose
range leaves ``[0, 2^32]``, or whose plane fields do not fit their widths, is
rejected by the scene parser. Tiles are emitted in row order over the
triangle's bounding box, and a tile with no covered sample is not emitted.

2.2 Transaction-level model
---------------------------

The model processes the packets in primitive order, quad by quad, as the
specification defines the outcome (in-order processing whatever the return
order). For every quad it predicts the coverage issued to the shader, the
final coverage reported to the color back end and the poisoned flag, and it
predicts the counters QUADS_ISSUED, SAMPLES_PASSED, EARLY_KILLED,
DEPTH_CLAMPED and DEPTH_NAN, the query results, the FENCE value and the fault
records of injected memory errors. A quad whose issued coverage is empty is
not expected at any port.

A quad of a poisoned tile passes the depth, stencil and bounds tests in every
test mode and writes nothing (Interface Specification, section 12.2). In
EARLY_REJECT and LATE modes it is issued with its whole coverage, and its
final coverage is that coverage less the pixels that the shader discards,
because the discard mask is applied in the late test (section 7.3). Its
shader depth is clamped and counted as for any quad that enters the late
test (section 6.4).

The color back end model matches each report to the expected stream by
position. Its tag must be outstanding at the shader and already returned, the
issue record of that tag must name the expected tile, quad and draw index, and
the issued and final coverage must match. A mismatch prints the scene, the
quad number, the tile, and each differing pixel and sample with the expected
and seen value.

2.3 HiZ and the freedom it has
------------------------------

Whether HiZ culls a tile depends on range reports whose timing is free, so
the model predicts a range rather than one outcome. For every tile packet it
computes two things at the packet's point in primitive order.

* The exact test decides whether a cull is legal. A cull is legal when the
  mode is EARLY or EARLY_REJECT, the safe-reject stencil condition holds, the
  surface is not HiZ-unreliable, and every covered sample fails the depth test
  or the bounds test against the z-buffer. An accept is legal in EARLY mode
  when every covered sample passes both.
* A model HiZ holds, for each tile, the loosest record that a HiZ following
  the update rules can hold: the memory record united with the clear value at
  the first fill, widening by every packet that passes and can write depth,
  full-coverage replacement when accepted, and the lowered maximum (or raised
  minimum) otherwise. Range reports and forwarding only tighten a record, so
  every tile that this record culls or accepts must be culled or accepted by
  the block. The model drops this lower bound for a tile after a fast clear
  of it, and for every tile once more HiZ lines are touched than the smallest
  build holds, because a later fill can then unite an older record.

The memory image holds every tile of a new surface as CLEARED with a HiZ
record at the clear value, or at zero with ``option hiz_memory=zero``, which
the first fill unites with the clear value. A preloaded raw tile gets a record
that bounds its contents, as software must write it.

The model checks its own record against the exact test and stops the scene
if the record would cull a tile with a passing sample or accept one with a
failing sample. The bounds test only takes acceptance away in the model HiZ,
because the specification does not fix how bounds are compared with record
codes. Poisoned tiles are neither culled nor accepted. HiZ may still accept
a packet of a poisoned tile that it tested before the depth cache's poison
request arrived, so within a flush segment such an accept is allowed. Once a
flush has completed after a packet with a tile access reached the poisoned
tile, or after the tile's write-back failed, HiZ holds the tile's poison code
(Interface Specification, sections 12.2 and 13.1), and ACCEPTED_TILES may no
longer count a packet of the tile.

A surface whose every HiZ write fails may drop a line after four failed
writes, which marks it HiZ-unreliable (Interface Specification, section
12.3) at a time the model does not know. Once such a surface has had a line
written at a flush, the model HiZ's culls and accepts on it no longer raise
the lower ends of the counter ranges. A dropped line hands the poison codes
it held to HiZ's table of lost codes, and the next fill of the line installs
them again (Interface Specification, section 12.3), so the model keeps every
later packet of such a tile poisoned. Whether the tile is read again in
between is not fixed, so its further fill records are optional.

A record that the model no longer knows after a fast clear is still bounded
by a full-coverage EARLY writer. Whatever the design holds, the writer lowers
its maximum to the writer's upper code under LESS and LEQUAL (or raises its
minimum under GREATER and GEQUAL), so the model continues from the full range
with that side bounded.

An abort with ABORT_DISCARD or ABORT_INVALIDATE set marks every surface
HiZ-unreliable. From that point the model allows no cull and no accept on the
surface, so CULLED_TILES and ACCEPTED_TILES must not move and the cull
invariant forbids every cull, until a fast clear of the whole surface lifts
the marking. A partial clear leaves it in place. What an abort drops depends
on timing, so the model continues after a discarding abort only when the
scene placed it after ``idle`` or ``flush``, and after an invalidating abort
only when it follows ``flush`` (the depth cache is then clean). Any other
discarding or invalidating abort must be followed by a reset.

A culled packet produces nothing and takes no tag. In EARLY mode, and in
EARLY_REJECT mode without bounds, a legally culled packet would have had every
sample killed by the early test anyway, so the quad stream is exact. Where a
legal cull removes quads that would otherwise be issued (an EARLY_REJECT
packet outside the bounds, or the first packets of a tile whose depth fill
fails before the poison reaches HiZ), the packet's quads form an optional
group that the color back end model accepts either whole or not at all. Once
a packet that cannot be culled has reached a poisoned tile, every later packet
of the tile is handled as poisoned, including one that HiZ tested before the
poisoning reached it, so none of them may be culled by its record.

A provisionally culled packet takes its tags, and a confirmed cull kills its
quads before issue (Interface Specification, section 9.5). A packet culled
against a provisional range fails every covered sample once the writer that
set the range has written, so a legal cull as defined above covers it, and
its quads form the same optional group. A refused provisional cull is
processed as the tile's poisoned packets are, so its quads are expected with
``poisoned = 1`` and issued with their whole coverage.

One case needs more. An uncorrectable error in a bank line of the tile can
be read after provisional culls behind it were confirmed, and those culls
then stand, although the model handles every later packet of the tile as
poisoned and never culled. From the first packet after such a depth-cache
bank injection until the end of the segment, the model therefore also lets
a confirmed provisional cull kill the quads of every packet of the tile that
the tile's provisional range culls. The model keeps that range as section
9.6 sets and widens it, except that the direct range is taken from the
tile's exact contents, which no record undercuts, only packets that cannot
be culled widen it, and the model never gives it up within the segment, so
it allows every such cull that the block can make. Such a packet adds to the
upper ends of the ranges of CULLED_TILES and CULLED_SAMPLES, its quads are an
optional group with ``poisoned = 1``, and it may never be culled by its
record. A fast clear of the tile ends the case.

The counters that depend on culling are checked as ranges, as listed in the
following table.

==========================  =============================================================
Counter                     Range checked at every flush
==========================  =============================================================
CULLED_TILES                From the tiles the model HiZ culls to the legal culls
CULLED_SAMPLES              From the samples of the first to those of the second
ACCEPTED_TILES              From the tiles the model HiZ accepts to the legal accepts
EARLY_KILLED plus           Exact, except that an optional group adds its covered samples
CULLED_SAMPLES              to the upper end
QUADS_ISSUED and the rest   Exact, except that optional groups widen the range
==========================  =============================================================

The Interface Specification's release status says that HiZ is not built, so
a scene is checked against that status (no cull, no accept, counters 0 to 2
at zero, no AXI ID from 48 to 63) unless it sets ``option hiz=built``. The
constant ``HIZ_BUILT_IN_RELEASE`` in ``wz_refmodel.py`` changes the default
together with the specification.

2.4 Cull invariant
------------------

HiZ must never cull a tile that holds a sample the exact test would pass. The
runner checks this after every scene from the color back end stream alone.
Tags are allocated in primitive order, one for each quad with a covered sample
of every packet that is not culled and one for each query, fast-clear and
fence event. The report log names each reported tag and the expected quad it
was matched with, so the tag distance between two consecutive reports must
equal the tags of the packets and events between them, less the tags of the
packets that were culled. The runner solves this modulo the ring size and
fails the scene when the distance can only be explained by culling a packet
whose cull is not legal, or by no set of culls at all. Where many packets lie
between two reports, several sets can explain the distance and the check is
weaker. The CULLED_TILES range above bounds the total.

A provisionally culled packet keeps its tags, so the tag distance cannot tell
a confirmed provisional cull from a packet that passed. Its issued quads are
missing from the reports instead. The runner therefore also fails the scene
when an expected quad between two consecutive reports was not reported and
its packet may neither be culled legally nor be killed by a provisional cull
that a bank-line error left standing. A segment with a discarding abort is
exempt from this part, because the abort retires quads without a report. The
runner's self-check applies both functions to a made-up stream with a
forbidden cull by record, a forbidden provisional cull, a legal one and one
left standing by a bank-line error, and fails every test if any verdict is
wrong.

2.5 Z-buffer and decoder
------------------------

The z-buffer holds depth and stencil per surface as
``[tile_y, tile_x, pixel, sample]`` arrays and applies the bounds, stencil and
depth tests with NumPy over a whole tile. The decoder reads a memory dump
independently of the testbench: tile states, then cleared tiles from the
surface's clear value and raw tiles from the depth tile and, for D32F S8, the
stencil plane. Blocks in state C41 or C21 are decoded by the rules of the
compressed tile formats (Interface Specification, section 9.9): header
fields from the top 64 bits of each beat, one residual (and plane selector)
per sample, and the plane evaluated at the sample position with the floor
taken toward minus infinity. The decoder applies rules 2 to 6 of the block
checker (rule 1, the beat count, is fixed by the tile state), and a block
that they reject is reported as a mismatch of its tile. Every top-level scene
decodes each surface through its tile states after every flush, so every
compressed tile that the design writes is checked against the z-buffer.

The model also holds its own encoder, written from the encoder rules of the
same section: planes W, TL, BR, TR and BL fitted to sample 0 of their pixels,
the usable and held tests, and the choice of C41, then pair A, then pair B,
then RAW. Before every run the runner's self-check decodes a hand-packed 2:1
block, encodes a planar and a two-plane tile at every format and sample
count, decodes each back to its tile, and checks that the decoder rejects the
same blocks with a bad code, a header bit outside the fields, a reserved
residual and a value outside the format. A surface mismatch prints
the scene, flush number, surface, tile and tile state, pixel, sample, and the
expected and seen depth and stencil.

2.6 Shader programs
-------------------

The shader model computes the discard bit and the depth of each pixel as a
hash of the scene seed, the draw-state index and the absolute pixel position,
so the reference predicts them without seeing the return order. A program
gives a discard rate, a depth range drawn uniformly over the float bit
patterns, and a rate of special values (NaN of both signs, infinities, -0.0,
denormals, 1.0 and values just above it). A draw state without a program
returns arbitrary 32-bit depths. A scene keeps one program per draw-state
index. For conservative depth the model checks that the program keeps its
promise against the interpolated depth and rejects the scene otherwise. A
depth that keeps the promise before the viewport clamp keeps it, because the
clamp to a limit on the far side of the interpolated depth is the case that
the HiZ rules must cover.

2.7 Compressed blocks
---------------------

A scene preloads a compressed tile with ``preload_block``. The model draws a
plane (or, for 2:1, two planes split along the tile's anti-diagonal so that
pair A holds them), converts it to the format, encodes it with its own
encoder and stops the scene if the encoder does not choose the requested
state. An ill-formed block is the encoded block with one rule broken. The
block is placed at the depth tile address with the rest of the raw footprint
at zero, the tile state is set to C41 or C21, and the HiZ record is the full
range so that HiZ never decides the tile on contents the fill may not deliver.

The Interface Specification's release status says that a fill of a 4:1 or
2:1 tile is a rejected block in this release. The constant
``CODEC_BUILT_IN_RELEASE`` in ``wz_refmodel.py`` follows it and is false, so
every preloaded block is expected to be rejected at its first fill. A
rejected block, or a fill that ends in SLVERR or DECERR, poisons the tile.
Its quads are reported with the poisoned flag, it writes nothing, and memory
keeps the block while the tile state becomes RAW, so the surface check reads
the block bytes as a raw tile. The record of a rejected block has cause 6 and
the block's address. With an AXI error on the block the record of the error
(cause 4 or 5) may come as well in this release, and it is the required one
once the codec is built. A rejected block without an AXI error is refilled
later as a raw tile at a time the specification leaves free. With HiZ built
the tile's record keeps the poison code, so every later packet on the tile is
predicted poisoned. Without it the model allows one packet on such a tile.

2.8 Fault record timing
-----------------------

With ``fault_watch`` on, the sequencer reads FAULT_COUNT whenever APB is
otherwise free, so each record is known to arrive after the previous read and
no later than the read that first counts it. The testbench collects the first
cycle at which each fault can be detected, as listed in the following table,
and pairs every record read at a flush with an unused detection of its cause
and address. A record passes when its earliest possible arrival is within 64
cycles of its detection. A record that follows no detection seen by the
testbench fails the scene, because its timing cannot be checked.

=============================  ================================================================
Cause                          Detection used
=============================  ================================================================
1, 3, 7, 8, 12 (injected)      The read or check of the corrupted word by the design
4, 5 on a read                 The last beat of the failing burst, with the burst address
4, 5 on a write                The failing write response, with the burst address
6                              The last beat of a fill burst over an ill-formed or, in this
                               release, any compressed block, with the block address
9                              Issue cycle plus the WATCHDOG bound, with the quad's tag
10                             The return of a tag that is not outstanding, with the tag
=============================  ================================================================

For a compressed block the detection is taken at the last beat of its read,
so the decoder's own latency counts against the bound. A fault whose record
the design logs before any of these points is reported as following no
detection.

2.9 Memory write errors
-----------------------

A depth or stencil write error range fails every write of its plane of the
tile, so that plane keeps the image that memory last took, which the surface
check expects at every flush. The other plane of a raw D32F S8 tile is written
by bursts of its own and holds the tile's contents at the failed write-back.
The model takes them from its buffer, which no later draw of the tile changes.
A tile that encodes as C41 or C21 is one block in the depth plane, so both
planes keep memory's image, and a depth range fails the write-back whichever
plane the draws wrote. A stencil write error range needs compression off,
because a compressed tile writes no stencil plane.

A raw tile that memory holds as RAW is written back in its written lines only
(interface specification, sections 9.7 and 10.1), so a range on a D32F S8
plane that no draw has written since the last write-back meets no burst. That
write-back succeeds and logs nothing, and the model takes the tile's contents
as memory's image from then on. A tile that memory holds as CLEARED is written
whole and meets the range. The first write-back that meets the range must
fail and log a record. A write-back that fails during eviction leaves the tile
resident and poisoned until its entry is dropped, and which later packets
reach the tile before its poisoning depends on eviction timing. The model
therefore predicts exactly only until an eviction is possible, which it takes
to be once the tiles drawn since the last flush exceed 16 KB (the smallest
depth cache), each counted in whole 512-byte units because the cache holds one
tile per tag entry of that size (Microarchitecture Specification, section 4),
or once a flush has written the tile back. After that the tile takes only early draws with depth ALWAYS and no
stencil or bounds test, whose quads pass whole, and their poisoned flag is
left free. Later records for the tile are optional. Packets after a flush wait
at the port until it completes, so the flag is expected set for every packet
behind a completed flush, and behind a ``flush_async`` that follows ``idle``,
because the idle point empties the raster queue before the command is written.
Each failing burst logs its own record, and a raw tile above 512 bytes, or a
write-back of several runs of written lines, is several bursts. A fill error
range therefore takes at least one record and any number more, of which up to
one per 512 bytes may be dropped by a full FIFO. A tile whose write-back fails
is poisoned and writes nothing again until a fast clear covers it, so a write
error range takes at most one write-back's records in a flush segment: one per
512 bytes when the segment's exact packets wrote every line of the range, and
one per two 64-byte lines otherwise. A further record is unexpected. A tile
cleared in the segment can fail again and keeps no upper bound. A scene that
must show the poisoned path requires the ``cbe_poisoned`` cover point. With
``option poison_sticky=1`` the flag is free only until the first poisoned
report of the tile, and every later report of the tile must be poisoned,
because every packet behind the poisoned one is handled as poisoned and HiZ
keeps the poison code.

A ``ttab`` range fails the first write of the tile's state line. The line
stays resident and dirty, so at that flush memory holds the old states and the
surface check reads every tile of the line through them (a tile still cleared
in memory reads as the clear value). The next flush writes the line, and the
surface is exact again. The record names no tile. When the failing write
belongs to a surface commit of the line's surface, the commit writes the line
again before the new entry is copied, so memory takes the states at the
commit and only the record is expected.

A ``ttab`` read range fails every read of the 32-byte beat that holds the
tile's state line, so both state lines in that beat stay unreadable. Every
tile of those lines that a packet reaches is installed poisoned, so all its
quads are predicted poisoned and it keeps its memory image, and every failing
burst is expected as a cause 4 or 5 record with the beat's address and any
tile. A fast clear that must rewrite such a line leaves it unchanged, so the
model keeps the old depth and state of the rectangle's tiles in that line,
and expects one record of cause 3 at the tile-state byte of the first tile of
the rectangle in the line (the tile with the lowest index). A clear that
changes the clear value over such a line, and surfaces under 8 tiles in
either direction, are not modeled.

With ``ttab every`` each failed line write is a record of the error's cause
in the surface's tile-state region, and one is required at the first flush at
which a state line of the surface is dirty. From that flush on the surface's
memory image is not checked, because a line that keeps failing may be dropped
with its tile states.

A ``ttab`` read range marked ``once`` fails only the first read of the beat,
which the scene must cause by the HiZ line fill of the named tile's first
packet. That tile alone is installed poisoned with state RAW and its HiZ record
takes the poison code, so all its quads are predicted poisoned, and one cause 4
or 5 record must name it. The tile must hold a preloaded block, which memory
keeps and the surface check reads as a raw tile. Every other tile is exact.

2.10 Abort idle bound
---------------------

The abort check evaluates the bound of the Interface Specification, section
13.2, with each term measured at the ports from the CTRL write, as listed in
the following table. Every term is an upper estimate of the specification's,
so the check never fails a design that meets the bound.

=========  ===================================================================
Term       Measured as
=========  ===================================================================
T_R, T_F   Last shader return and last AXI read beat while the abort runs
N_p + N_q  Tags of the packets accepted in the segment (as if none were
           culled) less the quads reported, at the last return or read beat.
           An untagged packet holds at least one such tag
N_depth    AXI write beats of IDs 0 to 31 after the CTRL write, two per line,
           and 0 with ABORT_INVALIDATE
W_t        128
N_hiz      AXI write beats of IDs 48 to 63 after the CTRL write
N_ttab     Strobed halves of the tile-table write beats after the CTRL write
L_w        Longest delay from a last write beat to its response in the window
R          ``ceil(N_hiz/12) + ceil(N_ttab/12) + 1`` from the two counts above
=========  ===================================================================

With ``option abort_dirty_bound=1`` the depth term is not measured. The
model counts every tile with a written sample since the last flush at its raw
footprint, 16 lines for a 4x D24S8 tile, and the testbench prints that count
``N_depth`` beside the lines written. The term ``2*N_depth`` then becomes
``N_depth/2 + 2*N_depth``: each dirty tile passes the encoder at two lines
per clock and is sent at its raw size in AXI beats, as the architecture
states the bound. This is an upper estimate of any write-back that sends each
dirty tile once, whatever format it chooses.

2.12 Write-back check
---------------------

With ``option dirty_check=1`` the testbench logs every AXI read burst, write
burst and write response of IDs 0 to 31 with its ID and cycle, and the end of
every flush and abort, in ``axi.txt`` of the test folder, and the runner
checks the depth write-backs against what the model says each packet wrote.
A written sample is a sample that passes with depth writes on, or any tested
sample of a draw whose stencil operations write. The following rules are
checked.

1. A tile is written back at most once for each packet that wrote a sample of
   it. A tile with no written sample since its fill, or since the flush that
   left it clean, must not be written, so every write-back needs a packet of
   its own.
2. A tile preloaded raw, whose contents do not compress, writes only the
   64-byte lines that hold a written sample.

The bursts of one tile count as one write-back until the tile is read again,
a flush or abort ends, or a burst repeats a beat. This can join two
write-backs but never split one, so the count is a lower estimate and the
check never fails a block that follows the rules. The scenes that turn the
check on take no reset, preload only raw tiles that cannot compress and write
no stencil.

2.11 Array errors
-----------------

The ``inject`` command flips one bit (single) or two bits (double) of the
first word of the named array that the design reads after the packets before
the command have been accepted. The injections of a scene run in scene order,
each after the flip of the one before it, so a hook that waits for a
write-back holds back every later injection until then. Injections marked
``together`` are instead all armed when the first victim packet of their
segment has been accepted, and each then takes the first access of its own
array, so they fire in the same window as each other and as the scene-order
ones. The next tile packet of the scene must lie on
the named tile. The model predicts the outcome as listed in the following
table, and every other tile and quad must come out exactly as without the
error. For every injection with a record, IRQ_STATUS.FAULT is cleared and read
as 0 before the injection, unless an earlier injection of the segment may
still be pending with no idle point between them. The interrupt must rise
within 64 cycles of each corrupted read, and the record's cause, tile,
address, surface and draw index are compared at the flush. The expectation of
an injected record takes exactly one record, so a duplicate record fails the
scene as a missing one does. The same holds for each bad return.

=====================  =====================================================================
Injection              Predicted outcome
=====================  =====================================================================
Any single-bit error   No output changes, COUNTER 8 reads 1, no record
dc_bank double         Quads of the tile poisoned, the tile keeps its last flushed image,
                       cause 1 with the tile's byte address
ttab double            As for dc_bank, cause 3 with the tile-state line address
slot_result,           The one quad of the tile reported poisoned with empty coverage and no
slot_return            late update, cause 7 with the sequence tag
hazard                 No output changes, cause 8 with the quad index, draw index 0
store double           The packet's quads are not issued, its tile is poisoned (HiZ poison
                       code, later quads poisoned), cause 12 with address 0
dc_queue double        The packet's quads and the later quads of its tile poisoned, cause
                       12 with address 0 and the packet's tile
dc_queue single        SECDED: corrected at the queue head, no output changes
dc_queue_entry single  SECDED, on the cache-entry field: corrected at the queue head, no
                       output changes, every tile exact and evicted normally
fill_buf double        Quads of the tile poisoned, the tile keeps its last flushed image,
                       cause 1 with the tile's byte address. Two bits in different 72-bit
                       code words (``bits=``) are two corrected errors, read as one.
codec_enc double,      Every beat of the tile's write-back keeps the bytes memory held, the
codec_field double     tile is poisoned, cause 13 with the tile's first byte address
wbuf double            The first write-back beat of the tile keeps the bytes memory held and
                       the rest of the tile is written, cause 13 with the tile's first byte
                       address and draw index 0
dc_wbuf double         As for codec_enc double, with draw index 0
dc_wbuf_control        A double-bit error as for dc_wbuf double
miss, miss_entry,      Parity only, so a single-bit error poisons the tile as dc_bank double
map_line               does, cause 11
hiz_queue double       As for a HiZ record error: the packet's quads and the later quads of
                       its tile poisoned, cause 12 with the tile's HiZ record address
mem_req double         As for a single-bit error, because the other copy decodes
=====================  =====================================================================

The ``map_free`` flip lands in one copy of the free-path unit map word that is
read first, which a fast clear or an eviction reads when it drops a tile. The
``dc_queue`` flip lands in the head word of the miss queue, and its detection
is the pop of that word. The ``dc_queue_entry`` flip lands in the cache-entry
field of the same head word, located through the grant type of the package
(bit B of the field with ``bits=B``), and the testbench fails the scene when
that head does not read back as the victim's tile. The ``fill_buf`` flip lands in a fill-buffer row
after it is written, and ``bits=`` can place the two bits of a double error in
two 72-bit code words. The ``codec_field`` flip lands in the encoder field
buffer row written first after arming, which holds the fields of the tile's
first beat, so its victim must compress and be the only tile written back. The ``wbuf`` flip lands in the head beat of the memory
write buffer that carries a depth-cache ID, on data bits 0 and 1 of its first
64-bit word, and its detection is the decode of that beat. A ``wbuf`` victim
must be the only tile drawn between the flushes around the injection, so that
its write-back is the first one after it. The ``dc_wbuf`` flip lands in the victim's
first line at the head of the depth cache's write buffer, before its first beat
is read, counting its bits from the line's data field, and its detection is
that read. The ``dc_wbuf_control`` flip lands in the same entry, counting its
bits from the entry's control word (bit 0 is the compression enable, bit 12
the last-line flag, bit 13 the bad-line flag and bit 14 the pair flag). The ``miss_entry`` flip lands in the cache-entry field of the
victim's miss-tracker entry after its first read beat, on the lowest bit that
makes the field name another resident entry, so every line of the fill is
written after the flip. The ``map_line`` flip lands in the victim's unit map
word in every requester's line-access copy once its allocation has written
it, and its detection is the first bank access that names the entry. The
``surface`` flip lands in bit B (``bits=B``) of the depth base address in copy
0 of the named surface entry.

The ``hiz_queue`` flip lands on bits 0 and 1 of the body of the HiZ queue head
that holds the victim's descriptor, while the descriptor waits there for its
line fill, so the victim must miss in HiZ. Its detection is the pop of that
head. The ``mem_req`` flip lands in the first copy of the depth cache's read
request register, in the first cycle that the register holds a request for
the victim tile, so the victim must be a raw tile that the depth cache fills.
The ``ttab_tag`` flip lands in bit 0 (or bit B with ``bits=B``) of the first
copy of the line identity that the victim's tile-table lookup hits, in the
cycle the lookup holds the tag stage, so the victim's line must be resident.
A double error flips bits 0 and 1 of that copy. The ``hiz_tag`` flip lands in
the first copy of the tag of the resident HiZ line that holds the victim tile,
at the injection point. The ``ttab_tag_both`` and ``hiz_tag_both`` targets take
a double error only and flip the same two bits in both copies at once, so the
line keeps no identity. The record then names nothing and is expected at the
next flush. After a HiZ tag is lost, the model marks every surface
HiZ-unreliable. After the identity of a dirty tile-table line is lost, it also
poisons every tile that is drawn later, until a fast clear of the whole
surface. A tile drawn before the loss may still be in the depth cache, so a
scene must not draw it again while the mark holds, and it must clear the whole
surface before its next flush, because the tile states in memory are no longer
known to the model.

A store victim must hold raw data written no later than the last flush and
must not be cullable, because its dirty data is dropped and an entry that HiZ
culls is never read.

2.13 Injection scene audit
--------------------------

Every injection scene is held to the following checks, which the runner and
the model apply to any scene with an ``inject`` command, so a new injection
array gets them as soon as the model names its code and cause.

1. Every tile of every surface is compared sample by sample with the model at
   each flush, so tiles other than the victim must come out exact.
2. Every quad report is compared with the model, coverage and poisoned flag
   included, so exactly the victim's quads are poisoned.
3. A single-bit error leaves every output as without it. COUNTER 8 is read
   once per segment against the sum of the corrected errors that the model
   predicts, and FAULT_COUNT must read 0 at the flush.
4. A record must match its cause, tile, address range, surface and draw
   index. Each expectation takes exactly one record, and a record that matches
   none fails the scene. The packet store and the descriptor queues must give
   address 0 exactly. Every other record is checked against its address range.
5. With ``fault_watch`` on, which every injection scene sets, each record must
   arrive within 64 cycles of the corrupted read (section 2.8).
6. IRQ_STATUS.FAULT must rise within 64 cycles of each corrupted read and read
   1 at the flush.
7. A victim that is poisoned by a tile-poisoning array (depth-cache banks,
   fill buffer, decoder buffer, tile table, HiZ records and queue, packet
   store, hit and miss queues, unit map, miss tracker, tags and the
   write-back buffers), and that no packet draws after the idle point behind
   the victim, must read back with tile state RAW. Where a packet on the same
   coordinates follows, the state is not checked.
8. When more records are due than the 16-entry FIFO holds, FAULT_COUNT must
   read 16, FAULT_OVERFLOW must account for every expected record that is
   missing, and IRQ_STATUS.FAULT_OVERFLOW must be set. With nothing dropped,
   FAULT_OVERFLOW must read 0 and IRQ_STATUS.FAULT_OVERFLOW must be clear.

The address of a cause-7 record is the quad's sequence tag, which the model
does not predict, so any tag passes. The hazard record is checked against the
16 quad indices of the tile. The scenes and what each adds to the common
checks are listed in the following table.

=========================  =========================  ================================================
Scene                      Injection                  Checked beyond the common checks
=========================  =========================  ================================================
inj_dcache_single          dc_bank single             COUNTER 8 reads 1
inj_dcache_double          dc_bank double             Cause 1, the tile's byte range, the victim
                                                      quad poisoned, state RAW
inj_fill_buf_single        fill_buf single            COUNTER 8 reads 1
inj_fill_buf_double        fill_buf double            Cause 1, the tile's byte range, 20 quads
                                                      poisoned, state RAW
inj_fill_buf_two_words     fill_buf, one bit in each  Two corrected words counted as 1, no record
                           of two code words
inj_codec_dec_single       codec_dec single           COUNTER 8 reads 1 or 2
inj_codec_dec_double       codec_dec double           Cause 1, the block's byte range, 20 quads
                                                      poisoned, state RAW
inj_codec_enc_single       codec_enc single           COUNTER 8 reads 1 or 2 after the flush
inj_codec_enc_double       codec_enc double           Cause 13, the tile's first byte, draw 0,
                                                      memory keeps the tile, state RAW
inj_codec_enc_double_draw  codec_enc double under     As inj_codec_enc_double, draw 0 although the
                           draw state 5               tile was drawn under state 5
inj_codec_enc_d32fs8       codec_enc double on a raw  As inj_codec_enc_double, and memory keeps the
                           D32F S8 tile               stencil plane although its burst is sent
inj_codec_field_single     codec_field single         COUNTER 8 reads 1 after the flush
inj_codec_field_double     codec_field double         As inj_codec_enc_double
inj_dc_wbuf_single         dc_wbuf single             COUNTER 8 reads 1 after the flush
inj_dc_wbuf_double         dc_wbuf double             As inj_codec_enc_double
inj_wbuf_single            wbuf single                COUNTER 8 reads 1 after the flush
inj_wbuf_double            wbuf double                Cause 13, the tile's first byte, draw 0,
                                                      the first beat keeps memory, state RAW
inj_ttab_single            ttab single                COUNTER 8 reads 1
inj_ttab_double            ttab double                Cause 3, the tile-state bytes, 20 quads
                                                      poisoned, state RAW
inj_hiz_single             hiz single                 COUNTER 8 reads 1
inj_hiz_double             hiz double                 Cause 2, the HiZ record address, 20 quads
                                                      poisoned, no cull or accept, state RAW
inj_hiz_queue_single       hiz_queue single           COUNTER 8 reads 1
inj_hiz_queue_double       hiz_queue double           Cause 12, the HiZ record address, 20 quads
                                                      poisoned, state RAW
inj_hiz_queue_double_hit   hiz_queue double on a      As inj_hiz_queue_double, and the record
                           resident tile whose        number of the failed descriptor is checked
                           record holds a writer      by ``a_desc_seq_record``
                           number, behind a fill
inj_hiz_tag_single         hiz_tag single             COUNTER 8 reads 1
inj_ttab_tag_single        ttab_tag single            COUNTER 8 reads 1
inj_dc_tag_single          dc_tag single              COUNTER 8 reads 1
inj_dc_dirty_single        dc_dirty single            COUNTER 14 reads 1, tile written whole, no
                                                      record
inj_dc_queue_single        dc_queue single            COUNTER 8 reads 1
inj_dc_queue_entry         dc_queue_entry single      COUNTER 8 reads 1, every tile evicted exact
inj_dc_queue_entry_double  dc_queue_entry double      Cause 12, address 0, 20 quads poisoned,
                                                      state RAW
inj_map_free_single        map_free single            COUNTER 8 reads 1
inj_map_line               map_line single            Cause 11, the tile's byte range, the victim
                                                      quad poisoned, state RAW
inj_miss_tracker           miss single                As inj_map_line
inj_miss_entry             miss_entry single          As inj_map_line, the other dirty tile exact
inj_mem_req_single         mem_req single             COUNTER 8 reads 1
inj_mem_req_double         mem_req double             COUNTER 8 reads 1, no record
inj_order_ring_single      order_ring single          COUNTER 8 reads 1
inj_order_ring_double      order_ring double          COUNTER 8 reads 1, no record
inj_slot_result            slot_result single         Cause 7, draw 1, the quad reported poisoned
                                                      with empty coverage
inj_slot_result_pin        slot_result single on a    As inj_slot_result, and the tile unpinned so
                           late-test quad             that the flush completes
inj_slot_return            slot_return single         As inj_slot_result
inj_slot_return_pin        slot_return single on a    As inj_slot_result_pin
                           late-test quad
inj_slot_ident             slot_ident single          COUNTER 8 reads 0, no record
inj_hazard                 hazard single              Cause 8, the quad index, draw 0, no output
                                                      change
inj_store_single           store single               COUNTER 8 reads 1
inj_store_double           store double               Cause 12, address 0, 10 quads poisoned,
                                                      state RAW
inj_surface_single         surface single             COUNTER 8 reads 1
inj_draw_state_single      draw_state single          COUNTER 8 reads 1
faults_together            every row of the           Fourteen records in the FIFO at once, eight
                           protection table but       corrected errors summed in COUNTER 8, the
                           three (section 5)          dirty-bit count, then the memory, codec,
                                                      HiZ fill, watchdog and bad-return records
=========================  =========================  ================================================

The scenes that other branches add for the HiZ and tile-table tag doubles, the
memory address stage, the packet-store window, the two-line depth-cache write
buffer and the HiZ queue marker take the same checks through the model, as
long as the model lists their array with its code and cause.

==============================================================================
3 Scene Files
==============================================================================

Scene files are in ``dv/tests/cases``. Each line holds one command, ``#``
starts a comment, and fields are given as ``key=value``. Random geometry is
drawn at test time from the seed. The commands are listed in the following
table.

============================================  ============================================================
Command                                       Effect
============================================  ============================================================
``seed N``                                    Scene seed (random geometry and shader hash)
``rng N``                                     Restarts the geometry generator, to draw the same triangles
                                              again
``option key=value``                          Simulator settings (section 8), targets and required cover
                                              points
``surface I key=value``                       Surface staging write and commit (format, samples, log2_w,
                                              log2_h, bases, clear_depth, clear_stencil)
``state I key=value``                         Draw-state staging write and commit (``front.``, ``back.``
                                              and ``both.`` set stencil faces)
``program I key=value``                       Shader program of draw state I (discard, depth, special)
``tri I x0 y0 z0 x1 y1 z1 x2 y2 z2``          One triangle
``rect I x0 y0 x1 y1 z [zx zy]``              Two triangles over a rectangle, planar depth
``mesh I x0 y0 x1 y1 c r z00 z10 z01 z11``    Jittered mesh of c by r cells, depth blended from the
                                              corners, optional jitter last
``random I count min max zlo zhi``            Random triangles, with ``area=`` and ``back=``
``tiles I count|each clo chi zlo zhi``        Tile packets drawn directly, on random tiles or one on each
                                              tile in row order, each a nearly flat plane over a random
                                              share of the pixels between clo and chi. With
                                              ``near=p,zlo,zhi`` a share p takes its depth from that range
``empty I x y``                               Tile packet with no covered sample
``preload S x0 y0 x1 y1``                     Raw tiles with random contents in the initial image
``preload_block S x y c41|c21``               A compressed block from the model's encoder in the initial
                                              image, with ``bad=code|header|residual|range`` for an
                                              ill-formed one and ``z=`` for its depth
``error read|write SLVERR|DECERR S x y``      AXI error range over one tile's depth or stencil, or with
                                              ``hiz`` one failing burst on the tile's HiZ line, or with
                                              ``ttab`` one failing write of the tile's state line or
                                              every read of the beat that holds it. ``hiz every`` or
                                              ``ttab every`` on a write fails every HiZ or tile-table
                                              write of the surface, and ``ttab once`` on a read fails
                                              only the first read of the beat
``clear S [x0 y0 x1 y1]``                     Fast-clear event
``fence V [irq]``                             Fence event
``query_begin S``, ``query_end S``            Query events
``flush``, ``flush_async``, ``idle``          Flush with checks and dump, flush written with traffic, wait
                                              for idle
``flush clean``                               Flush that must find every line clean, with no AXI write
                                              burst after the end of the previous flush
``reset N``                                   Reset N cycles after this point, with traffic. With
                                              ``keep=1`` the shader keeps its quads across the reset and
                                              returns one of them under its old tag once a new quad takes
                                              the same ring index, holding back the new quad's own return
                                              for 3000 cycles. The old return is one more bad return
``inject A single|double S x y [bits=B,B]``   Bit error in array A on the next read (section 2.11),
``[together]``                                armed with the others of the segment marked together
``abort discard= invalidate= delay=``         Abort in the given mode, delay cycles after the packets
                                              before it were queued. With ``reset=N`` a reset is made N
                                              cycles after the CTRL write, before the abort ends. With
                                              ``access=1`` a packet with no covered sample waits at the
                                              held port and must be taken in the first cycle that reads
                                              ABORT_DONE
``busy start|stop``                           BUSY_CYCLES window between two idle points
``watchdog W``, ``bad_return``                Watchdog bound, a return of an unused tag
``measure start|stop``, ``latency``           Throughput window, latency probe
``apb read|write A [V]``                      Register access with its expected outcome (``mask=``,
                                              ``strb=``, ``error``)
============================================  ============================================================

==============================================================================
4 Checks
==============================================================================

The checks made in every test are listed in the following table. Protocol
rules are concurrent assertions or ``$error`` calls. The runner lets the
simulation continue past them and fails the scene on any of them. Data checks
are counted and reported.

=============================  ===============================================================
Check                          Rule
=============================  ===============================================================
Per-quad results               Issued and final coverage, flags, tag and position of every
                               report, in primitive order
Surface                        Every sample of every surface after every flush
Shader port                    Tag unique while outstanding and inside the ring, at most
                               QUADS_IN_FLIGHT outstanding, coverage not empty, lane 0 first,
                               payload held under backpressure, quads of one tile in
                               primitive order (checked by the runner from the order log)
Color back end port            Each issued quad reported once, after its return, at its
                               expected position, and each tag at the distance from the
                               previous report that the tags allocated between them give
                               (section 2.4)
Streams                        Valid and payload held until ready on every stream
AXI                            INCR, 32-byte beats, at most 16 beats, no 4 KB crossing,
                               32-byte aligned, fixed cache, prot and qos values, WLAST on the
                               last beat, strobes by requester, no HiZ IDs, no read and write
                               or two writes outstanding on the same bytes, no unknown values
APB                            No wait state, PSLVERR and read data per the register map
Reset                          No port accepts or offers a transfer and irq is 0 until the
                               second edge with ``rst_n`` high. A packet, an APB access and a
                               shader return offered in the first cycle after that are
                               accepted in it, and the return, whose tag is not outstanding,
                               is logged as a bad return
Counters                       Counters 0 to 9, 14 and 15 against the model, BYTES_READ and
                               BYTES_WRITTEN against the memory model
Commands and interrupt         FLUSH clears within ``4 * stall_limit`` cycles of the later of
                               the CTRL write and the last report, and only after every quad
                               accepted before the write has been reported (Interface
                               Specification, section 13.1, which bounds no flush time because
                               the reports follow the shader). FLUSH_DONE is set, ``irq``
                               equals the OR of the enabled status bits, IDLE after a flush,
                               no AXI transaction outstanding after a flush
Faults                         Every record matches an expected cause, tile and address (and
                               surface and draw index for an injected record), every expected
                               fault appears, one record per injection or bad return, and a
                               full FIFO accounts for each missing record as dropped
HiZ                            Culled and accepted tiles within the legal range, the cull
                               invariant from the tag gaps, tags allocated as the
                               specification gives
Fault delay                    With ``fault_irq=N``, the interrupt within N cycles of every AXI
                               error response
Fault timing                   With ``fault_watch=1``, and in every scene with an injection,
                               each record arrives within 64 cycles of a detection of its cause
                               (section 2.8), and the interrupt is low before each injection
Write-back                     With ``dirty_check=1``, no write-back of a tile without a
                               written sample, and raw tiles writing only written lines
                               (section 2.12)
Abort                          The idle bound of the specification from the CTRL write
                               (section 2.10), STATUS reading IDLE alone when ABORT_DONE is
                               seen, rasterizer and shader return ready in the first cycle
                               after idle, no AXI transaction open at idle and none started
                               before the next packet is accepted, aborted reports with empty
                               coverage. A commit or fast clear left on the wire and taken in
                               the cycle that reads ABORT_DONE holds the port (Interface
                               Specification, sections 4.4 and 9.8), so the rasterizer check
                               then waits for the port to return within ``stall_limit``
                               cycles. With ``access=1`` the held packet is taken in the
                               first cycle that reads ABORT_DONE. After a reset during an
                               abort, CTRL reads 0 and ABORT_DONE stays clear
Progress                       A handshake on some port within ``stall_limit`` cycles while
                               quads are still expected, and the whole test within
                               ``timeout`` cycles
=============================  ===============================================================

==============================================================================
5 Tests
==============================================================================

The scenes run by ``make test-top`` are listed in the following table.

=============================  ================================================================
Scene                          Purpose
=============================  ================================================================
planar_d24s8_4x                Planar draws over the whole target, crossing planes
occluders_d32fs8_4x            Occluder first, then many hidden triangles
mesh_d16                       Overlapping meshes at 1x, 2x, 4x and 8x (D16)
mesh_d24s8                     The same at D24S8
mesh_d32fs8                    The same at D32F S8
stencil_d24s8_4x               Every stencil operation and function, faces, masks
stencil_d32fs8_8x              Stencil plane at 8x, bounds on float depth
stencil_overlay                Stencil-masked overlays with depth writes off
equal_prepass                  Depth prepass then EQUAL passes, with and without discard
mixed_modes                    Early, early-reject and late modes interleaved, conservative
                               depth in both directions, reverse-Z, early override
hazard_back_to_back            Shader-depth quad followed back to back by early quads on the
                               same pixels
compare_funcs_d16              Every compare function, reverse-Z, bounds, depth test off
shader_depth                   NaN, infinities, -0.0, values outside narrow viewports, counters
commits_backpressure           Draw-state commits between draws under input backpressure
queries_fences                 Query slots and fences, fence interrupt
registers                      Access rules, reserved bits and strobes of the register map
preload_raw                    Fills of raw tiles in every format
cache_eviction                 A surface far larger than the depth cache, then 4:1 tiles of a
                               second surface refilled several at a time
surface_commit                 Surface commits with resident tiles, a new region
tile_index_shapes              Non-square surfaces and the tile index
axi_read_error                 SLVERR and DECERR on fills, poisoned quads, fault records
axi_write_error                Failed write-backs leave the memory image
fast_clear                     Fast-clear events (depth-cache and HiZ steps not built)
reset_midtraffic               Reset with traffic in flight, first-cycle transfers
watchdog_bad_return            Overdue returns and a return of an unused tag
flush_with_traffic             Flush written while packets arrive
perf_throughput_4x             Samples per clock, visible draws on cold tiles
perf_occluded_4x               Samples per clock, occluder-heavy
perf_latency                   Early-test hit latency
hiz_occluders_order_4x         Occluder layers front to back and back to front, cull ratio target
hiz_cull_direct_*              One 4x4-tile surface. Sixteen full-coverage EARLY LESS writers
                               at 1/8 of the range, one per tile, then right behind them 300
                               packets on random tiles with 40 to 100% of the pixels covered,
                               nine in ten between 1/3 and 5/6 of the range and the rest in
                               front of the occluders. The cull ratio must reach 89%, which
                               needs provisional culls against the occluders' unconfirmed
                               direct ranges. The 300 packets write depth in
                               hiz_cull_direct_<f>_write_<n>x (f is d16, d24s8 or d32fs8, n is
                               4, 2 or 1) and do not in hiz_cull_direct_<f>_nowrite_4x. The 2x
                               scenes also run on the MSAA_MAX 2 build and the 1x scenes on the
                               minimum build
hiz_conservative_depth         Conservative depth in both directions, zmin culling off
hiz_shader_then_early          Shader-depth quads followed by early quads on the same pixels
lock_pairs_d32fs8_2x           Shader-depth and early draws with stencil writes on the same 2x
                               D32F S8 tiles, paired lock reads required from both test pipelines
hiz_compare_funcs              Every compare function with and without reverse-Z, record updates
hiz_stencil_overlay            Accepted overlays masked by the stencil test
hiz_surface_commit             Surface commits with HiZ lines resident
hiz_bounds_discard             Early-reject draws outside the depth bounds, optional culls
hiz_axi_read_error             SLVERR and DECERR on HiZ line fills, one tile poisoned each
hiz_axi_write_error            SLVERR and DECERR on HiZ line write-backs
ttab_axi_write_error           SLVERR and DECERR on tile-table line write-backs, memory keeping
                               the old states until the next flush
wb_error_queued_packet         Depth-tile write-backs that fail during eviction while packets
                               for the tile follow closely, poisoned path required
wb_error_stencil_plane         D32F S8 write-backs that fail on one plane: a raw tile keeps
                               the other plane's write, a compressed one keeps both planes
wb_error_one_plane_clean       D32F S8 write error ranges on a plane that the draws leave
                               unwritten, which meet no burst, and a compressed tile that fails
                               after such a write-back
fast_clear_evict               A fast-cleared tile partly covered, then evicted
fast_clear_resident            Fast clears after a flush with tiles and records resident
fast_clear_evicting            A fast clear with write-backs in flight
abort_drain                    Abort in drain mode with fills, write-backs and returns outstanding
abort_discard                  The same in discard mode, followed by a reset
abort_drain_invalidate         Drain with the depth cache invalidated, followed by a reset
abort_discard_invalidate       Discard with the depth cache invalidated, followed by a reset
fault_overflow                 Twenty bad returns against a sixteen-record fault FIFO
busy_cycles                    BUSY_CYCLES over a window of traffic and while idle
mixed_random_2721              to 2723  Early, early-reject, late, discard and shader depth with stencil on
                               and off, random geometry on three seeds
inj_*                          (31 scenes)          Single and double errors in the depth-cache banks, the tile table,
                               the HiZ records, the packet store, the memory write buffer, the
                               fill buffer, the free-path unit map, the miss queue and its
                               cache-entry field, the miss tracker, the tag keys,
                               the draw-state table and the codec buffers, late-slot result and
                               return parity and hazard parity, each on one victim tile
planar_traffic_d24s8_4x        Planar frame at 4x D24S8 with compression on, traffic figure
codec_reject                   Ill-formed blocks (residual, header, code, range) and a
                               well-formed one, each poisoning only its tile, records timed
codec_axi_error                SLVERR and DECERR on fills of 4:1 and 2:1 tiles with packets
                               queued behind each fill
abort_hiz_unreliable           Discarding and invalidating aborts on an idle block, HiZ neither
                               culling nor accepting until a whole-surface fast clear
abort_fast_clear               A drain while a fast clear is under way in the depth cache, then
                               a discard that drops a partial clear waiting at the tile front
faults_together                Every row of the storage protection table in one segment,
                               except the memory write buffer and the encoder and encoder
                               field buffers, whose hooks take the first write-back of any
                               tile. Fourteen records wait in the FIFO together and each is
                               timed. A second segment holds AXI read and write errors, a HiZ
                               line fill error, a rejected block, a bad return and the
                               watchdog, because with the watchdog records the two groups
                               could overfill the 16-entry fault FIFO
faults_same_window             Seventeen injections armed together in three segments. The
                               fill side has map, tracker, HiZ queue, request and address
                               errors with surface, draw-state, free-path map and order-ring
                               errors, the surface and draw-state flips landing in one
                               cycle. The write-back side has both write-buffer lines, the
                               encoder and the memory write buffer and write address
                               copies. The third segment puts the memory write buffer,
                               field buffer and write address errors on one tile that
                               compresses, because a failed tile never reaches the field
                               buffer
dc_same_tile_gap1              to 3     Packets for one cold depth tile one, two and three cycles apart at
                               the tag stage with its HiZ line resident, one fill per tile
                               checked on TILES_FILLED
dc_same_tile_run               Three packets for one cold depth tile back to back, then two cold
                               tiles alternating five times, one fill per tile checked
inj_fill_buf_two_words         One flipped bit in each of two 64-bit words of a fill-buffer line,
                               both corrected
hiz_same_tile_gaps             Same-tile packets back to back and one or two offers apart
                               (another tile's packet or an idle cycle between them), on
                               resident HiZ records and on cold depth tiles
fast_clear_ttab_error          A partial fast clear whose edge block's tile-state line fails
                               its fill and every refill: cause 3 for the line, the line left
                               unchanged, and every later draw on its tiles poisoned
hiz_move_write_error           SLVERR on the HiZ line write-back of a surface commit that
                               moves the surface: the same tiles of the new surface are neither
                               culled nor accepted by the kept line's records
ttab_move_write_error          SLVERR on the tile-table line write-back of a surface commit that
                               moves the surface: the line is written again to its old address,
                               and the tiles of the new surface read their own states
inj_dc_queue_entry             A single-bit error in the cache-entry field of a miss-queue word
                               while 32 other tiles hold pins: the word is corrected, every tile
                               exact and evicted, the scene ends idle
inj_dc_queue_entry_double      A double-bit error in the cache-entry field of a miss-queue word,
                               which defeats the grant code and the tile code: the word's copy of
                               the tile fields names the tile, the tile is poisoned and its pins
                               released, and the flush after it completes
inj_miss_tracker               A flipped bit in the tile record of the miss-tracker entry of a
                               preloaded tile during its fill: the record fails its parity check
                               at completion, the tile is installed poisoned and a cause-11
                               record names it
inj_miss_entry                 A flipped bit in the cache-entry field of the same entry after its
                               first read beat, so that the field names another resident, dirty
                               entry: every line still reaches the victim's units, and the other
                               tiles are written back exact
inj_dc_wbuf_single,            A single-bit and a double-bit error in the first line of the only
inj_dc_wbuf_double             tile written back, at the head of the depth cache's write buffer
inj_dc_wbuf_control            A double-bit error in the control word of that line (compression
                               enable and bad-line flag): every beat without strobes, cause 13
inj_map_line                   A flipped bit in the line-access unit map word of a preloaded tile
                               in every requester's copy: the tile is poisoned (cause 11)
inj_surface_single             A flipped depth-base bit in one copy of an active surface entry:
                               outvoted, counted once, no output change
inj_codec_enc_double_draw      inj_codec_enc_double drawn under draw state 5: the cause-13
                               record names draw 0
abort_access_drain             A drain abort in mid-traffic with a packet held at the port, taken
                               in the first cycle that reads ABORT_DONE
abort_access_discard           The same for a discarding abort, followed by a reset
abort_outstanding_*            An abort in each of the four modes while depth, HiZ and
                               tile-table line fills, write-backs and shader returns are
                               outstanding, with packets waiting at the port. The CTRL
                               write waits for a tile-table line fill of a new surface
                               (``abort_on_fill=1``), and each scene requires the six
                               ``abort_with_*`` cover points. A fast clear runs shortly
                               before, but no cover point shows it outstanding
abort_access_*_invalidate      The same two with the depth cache invalidated
                               (abort_access_drain_invalidate and
                               abort_access_discard_invalidate), each followed by a reset
abort_clear_pending            An abort in each of the four modes 150 cycles after a fast clear
                               that changes the clear value, with the next packet queued behind
                               the clear and shader returns outstanding. The ``abort_with_clear``
                               cover point is printed for each abort but not required, because
                               the delay decides whether the clear still holds the port
abort_reset_drain              A reset 200 cycles into a drain abort with fills, write-backs and
                               returns outstanding: no ABORT_DONE follows, CTRL reads 0, and
                               the next segment is exact
abort_reset_discard            The same 100 cycles into a discarding abort
miss_units_cleared_16k         One raw miss with a 400-cycle fill, followed back to back by
                               misses on 127 cleared tiles, more than any cache holds. It
                               is also run on the 16 KB layout build, where the cleared
                               misses would take every unit ahead of the raw one
evict_partial_responses        Raw tiles with two quad rows written in each tile row, so a
                               write-back of only the written lines is several bursts, whose
                               responses come back up to 800 cycles apart, while packets
                               for the tile row four rows back follow closely
hiz_clean_evict_range          A wall, then a shader-depth draw behind it that widens every
                               HiZ record to the viewport range and writes nothing, then a
                               larger surface that evicts the clean tiles, then hidden
                               draws with the 90% cull-ratio target
hiz_conservative_clamp         Shader-depth writers with conservative depth clamped to a
                               viewport limit whose bits below the HiZ code are not zero, at
                               D32F S8 and D24S8 in both directions, then probes between the
                               stored value and the code boundary, which must be issued
hiz_report_newest_writer       A full-tile writer and two non-writers on one D16 tile, 32 to 38
                               packets of another tile, then a writer that raises part of the
                               tile and a LESS probe above the old range, four times, on the
                               minimum build: a running report labelled with the non-writers'
                               number must not narrow the second writer's record
hiz_wb_error_persistent        Every HiZ write of a 32x32-tile D16 surface fails (SLVERR) after
                               one writer per tile, then two draws over a second surface of the
                               same size on the minimum build: its packets are processed with
                               the failures logged, and its image is exact
ttab_wb_error_persistent       Every tile-table write of a 128x128-tile D16 surface fails
                               (SLVERR) while one tile row in every row of state-line blocks is
                               drawn, then two draws over a 32x32-tile surface: every packet is
                               processed with the failures logged, and the second surface is
                               exact
hiz_fill_request_stable        EARLY and EARLY_REJECT draws over a 16x16-tile D16 and a
                               32x32-tile D24S8 surface with fixed 200-cycle reads, 150-cycle
                               write responses and a 40-cycle shader on the minimum build, so
                               that HiZ line fills of both surfaces wait together: the design's
                               own check that a waiting fill request holds must not fire
test_mode_depth_off            Draws with the depth test off, shader depth, a conservative-
                               depth mode and the bounds test over preloaded raw D24S8 tiles
                               (LESS with GREATER_EQUAL, GEQUAL with LESS_EQUAL, reverse-Z):
                               LATE mode, every covered sample issued
poison_window_reject           A rejected 4:1 block (code 0) on one D16 tile of a compressed
                               surface with 120-cycle reads, a full-coverage writer on it and
                               two more packets with its plane accepted while its fill is
                               outstanding: all three issued whole and reported poisoned, none
                               culled
poison_window_axi_error        The case of poison_window_reject with a valid 4:1 block whose
                               depth fill ends in SLVERR: all three packets issued whole and
                               reported poisoned, none culled
poison_window_wb_error         Three tiles whose depth write-backs fail (SLVERR, DECERR) during
                               eviction with 800-cycle write responses, and ALWAYS packets for
                               them at every distance before and after the failure, on the
                               minimum build: once a report of such a tile is poisoned, every
                               later one must be (poison_sticky)
ttab_fill_error_hiz            The first read of a compressed D16 surface's tile-state line
                               fails while the HiZ line fill of tile 1,0 asks for the states of
                               its tiles: tile 1,0 alone poisoned with one record naming it,
                               tile 0,0 and the others unchanged after the flush and drawn
                               exact
abort_dirty_line_per_tile      A full 64 KB cache of clean tiles, one written line in each,
                               then a drain abort against the bound with every dirty tile at
                               its raw footprint (``abort_dirty_bound=1``)
dirty_clean_evict              Tiles filled, passed by draws that write nothing, evicted and
                               flushed, with the write-back check (section 2.12)
dirty_raw_lines                Raw tiles of two formats with a few quad rows written, written
                               back by eviction and flush, with the write-back check
inj_store_window,              A single-bit and a double-bit error in the forward-window copy
inj_store_window_double        of one packet's store entry as it is written, which must still
                               be in the window at its read: corrected in the window, or
                               answered from the RAM copy, counted once, no output change
inj_store_forwarded            A double-bit error in the RAM copy of a store entry that the
                               window answers: counted once, nothing poisoned or logged
inj_hiz_queue_marker           A double-bit error in the body of a fence marker's HiZ queue
                               word while it waits behind a packet's line fill: rebuilt from
                               the key copy, counted once, no output change
inj_hiz_queue_report           A double-bit error in the body of a range report's HiZ queue
                               word while it waits behind another tile's line fill: the
                               tile's HiZ record is poisoned and a cause-12 record logged,
                               the tile's depth and quads exact
inj_mem_addr_single,           A single-bit and a double-bit error in the page bits of one of
inj_mem_addr_double            the three copies of a depth read address in the memory
                               interface's last address stage: outvoted at the AR port,
                               counted once, no output change
inj_mem_waddr_double           The same double-bit error on the write side, on a write-back
                               address: outvoted at the AW port, counted once
inj_mem_rsplit_single          The valid flag flipped in one of the three copies of the read
                               splitter's control while it holds a depth read: outvoted,
                               counted once, no output change
inj_mem_wsplit_double          The first and half flags flipped in one copy of the write
                               splitter's control while it holds a depth write-back:
                               outvoted, counted once, no output change
inj_mem_worder_double          Two ID bits flipped in one copy of the write-order record at
                               the head of the order FIFO, for a depth write-back: outvoted,
                               counted once, no output change
inj_mem_rinfo_single           A single-bit error in the read address table entry of a depth
                               fill, after it is written: corrected at every beat, counted
                               once, no output change
inj_dc_wbuf_enc_together       A double-bit error in the encoder buffer of the first tile
                               written back, then the two write-buffer lines of
                               inj_dc_wbuf_two_lines in the next two tiles: three tiles
                               poisoned, each with its own cause-13 record
inj_dc_wbuf_enc_close          A double-bit error in the encoder buffer of the first tile
                               written back and one in the first write-buffer line of the
                               next, checked within two cycles of each other: both tiles
                               poisoned, each with its own cause-13 record
inj_dc_wbuf_two_lines          Double-bit errors in the last write-buffer line of one tile and
                               the first line of the next tile written back, so the two lines
                               leave the buffer back to back: both tiles poisoned, each with
                               its own cause-13 record
poison_request_deadlock        Minimum build. Depth-tile and HiZ line write-backs that fail in
                               flushes and evictions on a D16 and a D32F S8 surface, with
                               packets for the failing tiles close behind, so that a poisoned
                               entry leaves the depth cache while a descriptor waits for that
                               entry. The scene must end with every packet reported and the
                               surfaces exact
poison_window_fill_error_1x,   Depth and stencil fills that end in SLVERR or DECERR, on 4:1,
poison_window_fill_error_4x    2:1 and raw tiles of D16, D24S8 and D32F S8 surfaces at 1x and
                               4x with 120-cycle reads, each under a full-coverage LESS writer
                               followed by two packets with its plane while the fill is
                               outstanding: every packet of such a tile issued whole and
                               reported poisoned, none culled, also after the flush
poison_window_reject_kinds     Rejected blocks of every kind that a preloaded block can carry
                               (code, header bit, reserved residual, decoded range), 4:1 and
                               2:1, on D16 2x, D24S8 4x and D32F S8 1x surfaces with 150-cycle
                               reads, each under a full-coverage LESS writer with two packets
                               of its plane close behind: all issued whole and reported
                               poisoned, none culled, the tiles still poisoned after the flush
poison_flush_wb_run            Minimum build and default. Ten D24S8 depth write-backs and one
                               D16 HiZ line write-back that fail in one flush, written while
                               packets of other tiles and of a second surface arrive, then
                               full-coverage packets on the poisoned tiles between exact
                               traffic: no stop, every later packet of a poisoned tile
                               reported with ``poisoned = 1``, other tiles exact
poison_clear_commit            A rejected 4:1 block, a rejected 2:1 block and fills that end in
                               SLVERR or DECERR on D16 1x and D32F S8 4x tiles under
                               full-coverage writers, then fast clears of the rejected tiles
                               (one with a new clear value) with packets of them in flight,
                               and a commit of the D16 surface: packets before each clear
                               poisoned, cleared tiles exact afterwards, the other failed
                               tiles still poisoned after the commit
poison_all_entries_min         Minimum build. Every tile of an 8x8 D24S8 surface (16 KB of raw
                               tiles) made dirty by one packet, then at an idle point a flush
                               whose 64 depth write-backs all end in SLVERR or DECERR, with
                               packets of a D16 surface and of the poisoned tiles waiting at
                               the port: no stop, every later quad of a poisoned tile issued
                               whole with ``poisoned = 1``, the D16 tiles exact
poison_all_entries_4x          The flush of poison_all_entries_min on an 8x8 D24S8 4x surface
                               (64 KB of raw tiles, the default cache), with 48 of the 64
                               records dropped by the full fault FIFO
poison_evict_wb_4x             Eight dirty D24S8 4x tiles whose write-backs fail when
                               whole-target D32F S8 4x draws (80 KB) evict them, with 800-cycle
                               write responses and packets of the eight tiles at every distance:
                               no stop, every report after the first poisoned one of a tile
                               poisoned (poison_sticky), all of them after the flush
poison_backed_up_path          Three rejected blocks (code, reserved residual, decoded range) and
                               two failed fills (SLVERR on a 4:1 block, DECERR on a raw tile) of
                               a D16 2x surface under full-coverage writers, with 400-cycle reads,
                               a 200 to 500-cycle shader and LATE packets of a D24S8 4x surface
                               queued between each writer and the later packets of its plane:
                               those are issued whole and poisoned, none culled, and after the
                               flush the failing tiles take packets with no fill and no second
                               record
poison_random_blocks_1x,       Rejected blocks of every kind, valid blocks and raw tiles whose
poison_random_blocks_4x,       every depth or stencil fill fails, on a D24S8 1x, D16 4x or
poison_random_blocks_8x        D32F S8 8x surface under random EARLY, EARLY_REJECT (shader
                               discard), LATE (storage writes) and stencil draws, with
                               whole-target draws of a second surface evicting its tiles, one
                               failing HiZ line write and a fast clear over some of the
                               poisoned tiles: every quad of a poisoned tile issued whole and
                               reported poisoned, none culled once a packet has reached it,
                               cleared tiles exact afterwards
poison_random_wb_4x            Depth write-backs that fail by eviction and by flush on a 4x
                               D24S8 surface (ALWAYS draws on the failing tiles, LESS and LATE
                               draws beside them), rejected blocks on a 4x D16 surface under
                               random draws of three modes, failing HiZ line writes on both and
                               whole-target D32F S8 draws evicting between them, 400 to
                               600-cycle write responses: every report after the first poisoned
                               one of a tile poisoned (poison_sticky), other tiles exact
poison_random_wb_8x            The mix of poison_random_wb_4x at 8x, with D24S8 failing tiles,
                               D32F S8 blocks under a stencil-writing EARLY_REJECT draw and
                               whole-target D16 draws evicting
poison_random_blocks_min,      Minimum build and default. The mixes of poison_random_blocks_1x
poison_random_wb_min           and poison_random_wb_4x at 1x, with at least 16 KB of surface
                               tiles and 16 KB of evicting D16 tiles, so that the smallest
                               cache evicts throughout
poison_accept_counter          Tiles poisoned by failed write-backs, failed depth and stencil
                               fills and rejected blocks, then, after the flush, full-coverage
                               ALWAYS draws that HiZ accepts on every other tile:
                               ACCEPTED_TILES counts no packet of a tile whose poison code HiZ
                               holds, every quad of a poisoned tile is reported poisoned, and
                               a fast-cleared tile is accepted again
poison_hiz_line_dropped        A raw tile whose every fill fails and a 4:1 block whose every
                               read fails on a surface whose every HiZ write fails, so that its
                               two HiZ lines are dropped after the fourth flush: every later
                               quad of the two tiles still reported poisoned, nothing culled,
                               the other tiles exact
lock_cross_early_late          Late packets with shader depth and storage writes on quads 3 to
                               13 of one D16 tile, each followed at once by an early packet
                               with depth writes on quads 2 and 8, so that both test pipelines
                               read groups that straddle the tile's two depth lines. Every quad
                               must be reported and the surface exact
unpin_multiline_8x             D32F S8 at 8x, where each quad spans two depth lines and a
                               stencil line, with small triangles of mixed modes spread over a
                               surface far larger than the depth cache and short shader and
                               memory latencies, so that tiles are evicted while the last lines
                               of their quads may still wait for a bank. The surface must be
                               exact
tile_order_no_access           Raw D24S8 tiles that are not resident, with 300-cycle reads,
                               each drawn by a packet that tests and writes depth and then by a
                               packet with the depth test off and no stencil test, which needs
                               no tile access. The runner's issue-order check requires every
                               quad of a tile to reach the shader in primitive order
tile_order_resident_1x         Four resident D16 tiles at 1x with no gap between packets.
                               Packets with the depth test off and no stencil or bounds test,
                               which need no tile access, follow LESS, GREATER and shader-depth
                               LESS packets on the same tile, directly and behind quads that
                               wait for a late write or a late slot. The issue-order check and
                               the surface check apply
tile_order_resident_4x,        The same mix on D24S8 tiles at 4x and on D32F S8 tiles at 8x
tile_order_resident_8x
tile_order_poison_block_4x     The same mix at 4x on four resident tiles, a tile whose 4:1
                               block is rejected and a tile whose fill ends in SLVERR. Every
                               quad of the two poisoned tiles, those that need no tile access
                               included, must be reported poisoned
tile_order_evict               Two hot D24S8 tiles at 4x take the mix while bands of 16 other
                               tiles and random triangles keep the cache evicting, with
                               shader latencies of 40 to 220 cycles. Run at 1x in the minimum
                               build, where 128 one-unit tiles meet 32 units
tile_order_fast_clear          The mix on eight resident D24S8 tiles at 4x, with a fast clear
                               of four tiles straight behind it, the mix again, and a clear of
                               the whole surface before the last packets
tile_order_access_kinds        Every kind of packet that needs no tile access (depth test off,
                               ALWAYS without depth writes, LESS without depth writes that HiZ
                               accepts) beside packets with the depth test off that read the
                               tile for a bounds or stencil test, behind shader-depth packets on
                               four resident D24S8 tiles at 4x
flush_late_traffic             Late packets with shader depth and storage writes alternating
                               with early packets with depth writes on one D16 tile, and a
                               flush written with their quads in flight. The flush must
                               complete
abort_discard_drop_untagged    Minimum build. A discarding abort while quads are at the shader
                               and full-coverage packets that write no depth wait untagged in
                               the packet store, followed by a reset. ABORT_DONE must come
                               within the idle bound (section 2.10)
abort_discard_tagged_drain     A discarding abort with invalidation while the order ring is
                               full of quads of full-coverage 8x packets that write no depth,
                               tagged and not issued, followed by a reset. ABORT_DONE must come
                               within the idle bound (section 2.10)
abort_discard_late_read        Minimum build. Late draws with shader depth whose depths all
                               fail against cleared D16 tiles, each layer cut by a discarding
                               abort at a different delay and followed by a reset. A quad
                               reported after the CTRL write must come either with its late
                               test applied (empty coverage, not aborted) or aborted with empty
                               coverage. The surface after such an abort is not checked,
                               because the model continues only after the reset
clear_after_late               Groups of five late packets with storage writes on a D24S8
                               surface of 2x2 tiles, each followed by a fast clear of part of
                               the surface that holds the tile drawn last. The clear's staging
                               write waits for a fence, so the late writes have landed before
                               the clear is taken. The design assertion a_clear_unpinned and
                               the surface check apply
clear_after_late_8x            The same groups with stencil writes on a D32F S8 surface at 8x,
                               each after a flush, so that the clear's staging write needs no
                               fence. The clear is taken while the late test still writes the
                               three lines of the last quads and pins their tile, which the
                               required cover point clear_pin_wait counts. The design
                               assertion a_clear_unpinned and the surface check apply
reset_old_return               A reset while quads are at the shader, which keeps them (reset
                               keep=1). After the reset one old quad returns under the tag it
                               was issued with, once a new quad takes its ring index, while the
                               new quad's own return is held back for 3000 cycles. The old
                               return must be logged as a bad return (cause 10) and ignored,
                               and the new quad must wait for its own return
flush_twice_ttab               Compressed surfaces larger than the depth cache with
                               backpressure on every output and long AXI stalls, each flush
                               followed at once by a flush clean, which must see no AXI write
                               burst because the first flush left every line clean
hiz_pending_fill_error_1x,     Full-coverage LESS occluders on every tile of a 4x4-tile D16 1x,
hiz_pending_fill_error_4x,     D24S8 4x or D32F S8 8x surface with 150-cycle reads, three of
hiz_pending_fill_error_8x      whose fills end in SLVERR, in DECERR and in a rejected 4:1 block,
                               then about 120 packets behind them, most on the failing tiles:
                               every packet of a failing tile issued whole and reported
                               poisoned, none culled
hiz_pending_store_error        A double-bit packet-store error in a packet behind a
                               full-coverage D32F S8 8x writer that fails everywhere and waits
                               for its fill, on a tile whose record an EQUAL writer widened:
                               the entry is read and logged (cause 12), the next packet of the
                               tile is reported poisoned (store_victim_window)
hiz_pending_fast_clear         Full-coverage occluders at 0.125 on a D24S8 4x surface, then a
                               fast clear of half of it to 0.5 and packets between the two
                               depths: on the cleared tiles these pass and must not be culled
hiz_pending_second_writer      An occluder at 0.2 and, right behind it on the same tile, a
                               partial ALWAYS writer or a full-coverage GREATER writer at 0.6,
                               then packets at 0.3 to 0.5: those that meet the second writer's
                               samples pass and must not be culled
hiz_pending_evict_min          Minimum build and default. Occluders on three D16 tiles, second
                               writers at 0.7 before and after small packets on 200 other HiZ
                               lines (more than the minimum build's 128), then packets at 0.5,
                               which pass on the second writers' samples
hiz_pending_abort_drain,       Occluders on every tile of a preloaded D24S8 4x surface and 46
hiz_pending_abort_discard      packets behind and in front of them, with a drain or discard
                               abort written while the depth fills are outstanding
                               (abort_with_depth_fill), the discard followed by a reset: every
                               issued quad reported exactly once, ABORT_DONE within the idle
                               bound
hiz_pending_alias              Full-coverage occluders at 0.8 on D24S8 4x tiles whose indices
                               share their low bits with another tile of the surface (0,0 and
                               0,4 of 8x8 tiles) or with a tile of a second surface, each
                               followed at once by an occluder at 0.2 on that tile: packets at
                               0.5 on the first tiles pass and must not be culled
hiz_pending_funcs              Full-coverage occluders under LESS, LEQUAL, GREATER, GEQUAL and
                               reverse-Z in both directions, each followed by packets behind
                               it, at its depth and in front: packets at the occluder's depth
                               pass under LEQUAL and GEQUAL and must not be culled
=============================  ================================================================

5.1 Depth-cache unit testbench
------------------------------

``make unit-cache`` runs the test and seed pairs of ``CACHE_RUNS`` on the
64 KB build and a shorter list on the 32 KB and 16 KB builds. Seed 12 of
``ecc`` was added because in an earlier release it showed that the testbench
left the split's poison input open, so that under random initial state one
entry was poisoned whenever it was allocated. The tags checker now asserts
that a split poison event names a resident entry, and with the port left open
that assertion fails on ``ecc`` seed 12 in the first cycles after reset. The
tests ``ecc``, ``random``, ``evict``,
``clear`` and ``wbdepth`` were then run on seeds 3 to 20 of the 64 KB and
16 KB builds outside CI, and all 180 runs passed. Every seed of ``poison``
holds well-formed blocks on the first two tiles of each surface, so every
seed takes one.

Every run checks that the queue heads of one tile leave in packet order,
including packets that need no tile access.

Every run checks that no RAW tile-state update of a poisoned entry is taken
while the write-back record of the same tile has not yet sent its own
update. The ``waitpoison`` test makes that case happen. Write responses take
150 cycles, and whenever an entry waits for its tile's write-back, two bits of
its key copy are flipped (at most once in 300 cycles), so the copy passes its
parity and disagrees with the key. Each such tile must be logged, poisoned at
HiZ and end RAW in the testbench's tile table.

The ``pwait`` and ``pfill`` tests use one surface of one-unit tiles (D16 at
2x), 300 tiles against the entries of the build, so entries run short while
units are free. ``pwait`` fails 10% of the write responses, which take 150
cycles, and ``pfill`` fails 6% of the fills. In both the testbench's HiZ
takes a poison request only in a cycle in which the descriptor port is not
stalled, which is the strictest order a HiZ can impose, and from the cycle
it takes a request it marks every descriptor of the tile that it still
holds or sends later with ``poisoned = 1``. The run fails if a tile is
filled after HiZ took its poison request, if no packet of a poisoned tile
left the tag stage, or on the progress watchdog. The tags checker asserts
that a packet marked poisoned, or one that finds its tile poisoned, takes no
entry and no hit, leaves marked, and that a kept tag holds no pin, is not
reused and is not filled.

The ``lead`` test uses the same surface with 400 cleared tiles and write
responses of 800 cycles, so every new tile waits for an entry. It requires at
least 800 packets to leave the queues in a run of 20,000 traffic cycles. With
one eviction at a time for a packet short of an entry, 262 and 220 left on
seeds 1 and 2.
The victim checker asserts that an eviction for an entry starts with fewer
than ``EVICT_LEAD`` dropping write-backs outstanding.

The ``encfirst`` test holds write responses back for 200 cycles and flips two
bits in every beat of the first encoder slot that fills after reset, so the
first write-back after reset leaves with failing beats. It requires the
cause-13 record and the HiZ poison request of that tile within 64 cycles of its
first failing beat, which only the early poison meets, because the record of
the write-back waits for its responses. The early poison sends the tile's RAW
state while its write-back record has yet to send its own update, so for a
tile poisoned that way the check above instead requires the record's later
update to carry RAW as well. Every other poison keeps the check as stated.

Every run also keeps its own record of the lines each tile has had written
since its fill or its last write-back, from the lane writes that the bank
arbiter grants with the ``modified`` flag. A write-back request for a tile
with no such line fails the run, and so does a request that starts inside a
plane and covers a line that was not written. The ``dirtyflip`` test fills
raw tiles and clears one set dirty bit of a resident tile every 211 cycles.
It requires at least 10 upsets, at least one parity error counted and no more
counted than upsets, at least one request that writes only part of a plane,
and the memory image after the final flush.

The ``protect`` test also flips bits in the entry at the tail of the
write-back buffer, taking in turn two bits of one data word, one bit of the
control word or its check bits, and two bits among the check bits and the
bad-line flag. Each double-bit control error must be detected as the entry
leaves and a cause-13 poison must follow within 64 cycles. The ``wbufctl``
test makes the double-bit control errors hit the pair and last-line flags,
which set the tile's length at the encoder, and flips two bits of the line
count in the newest feed record, behind the head, in every second of them.
Every flipped feed record must be detected with a cause-13 poison within 64
cycles, and the encoder input checker requires each tile's exact length.
A feed record queues behind the head only while the write-back engine starts
the next tile before the encoder has taken the last lines of the one before.
When a feed-record flip is due, the test therefore holds the handshake between
the write buffer and the encoder shut on both sides and opens it every fourth
cycle, for up to 600 cycles. The run fails if no feed record was flipped or
none was detected.

Every fourth injection of the ``protect`` test flips two bits (the
``tile_poisoned`` bit and a grant check bit) of the newest miss-queue word,
and every tile so hit must be logged and poisoned at HiZ. The ``protectq``
test instead flips the newest word, at least two words behind the head, of a
packet that needs no tile access. Such a packet poisons the entry it is
counted at, or its tile goes through the depth cache's poison queue. The run
fails unless both happened at least once. Every protect run prints how many
tiles went through the poison queue, how many of them were sent to HiZ from
it and how many entries it poisoned.

Every run prints two rates of the write-back engine. The read rate counts
the lines granted to ``evict`` and ``evict1`` over the cycles in which the
engine reads a clean tile, which passes no encoder, once over all clean tiles
and once over planes of 16 lines or more. The transfer size is the mean
number of lines per transfer taken by the encoder. Neither figure is a pass
condition, because the lane traffic of the random tests shares the banks. In
the runs of ``make unit-cache`` the engine read clean tiles at 1.53 to 1.88
lines per clock, and planes of 16 lines or more at 1.90 to 1.99, and the
encoder took 1.96 to 2.00 lines per transfer. The rest of a run's write-back
time is the encoder, which takes a two-line transfer in four cycles. Every run
also prints the bank cycles in which a write queue was full, and the
requester cycles in which a full queue refused a locked read or granted a
read without a lock. The ``queuefull`` test makes these happen. Its packets
cover only the quads whose first line sits in bank 0, on 24 tiles per surface
with every port ready, and the run fails unless a full queue both refused a
locked read and granted a read without a lock. Every other check of the run
applies, including the read data and the memory image. Seeds 1 and 2 reached a
full queue in 26 and 16 bank cycles, refused locked reads in 7 and 9
requester cycles and granted 1 and 3 reads without a lock. The margin is
small, and with 8 tiles per surface (``+tiles=8``, seed 7) no queue filled.
At the top level only inj_dc_queue_entry reached a full queue (cover point
``queue_full_read``).

5.2 Pixel path unit testbench
-----------------------------

``make unit-pix`` runs each testbench of ``UNIT_PIX_BENCHES`` on seeds 1 and
7, and then each named case of ``UNIT_PIX_CASES`` on the same seeds. The early
and late test testbenches have their model of the depth cache's line ports
count the pins of each entry as quads are handed over. An unpin of an
entry with no pin fails the run, and so does a lane write into an entry with no
pin left after the unpins of the same cycle. When the last pin of an entry
leaves while a line of that entry is still held, the run fails as well,
because the tile can be evicted in the next cycle. The late test testbench
also marks each line that a handed-over quad writes depth into or changes the
stencil of, from its own model, and a write of the line clears the mark. An
entry's last unpin with a marked line fails the run, whatever the unit locked.
A write of the line on behalf of an older quad clears the mark too, so a
younger quad whose update goes into a later write of the same line is not
checked by the mark.

The named case ``unpin_multiline`` of the early test testbench sends D32F S8
quads at 8x, each of which holds two depth lines and, with the stencil test on,
a stencil line. Every quad is an early quad and unpins in the early test. The
model refuses each write of an odd depth line for 16 cycles, as a busy bank
would, so the first line of a quad is written well before its second. The case
fails unless at least one write cycle per group was held and at least one group
in eight brought an entry to its last unpin.

The named case ``unpin_multiline`` of the late test testbench sends late quads
at 8x in four phases of 300 groups, two on D32F S8 and two on D24S8 surfaces.
Depth writes are on in nine draws of ten and the stencil test in half of them.
Reads are refused in a fifth of the cycles and lines are taken now and then by
another requester. In the first phase of each format every write of an odd
depth line is refused for 16 cycles. In the second every line write, stencil
lines included, is refused for a number of cycles drawn from 0 to 12 for each
write, so any line of a quad can be written last. Each phase has the same two
floors as the early case.

5.3 HiZ unit testbench
----------------------

``make unit-hiz`` runs seeds 1, 2 and 3. Each request port that the
testbench drives (descriptors, range reports, both poison ports and fast
clears) has one driver. It offers the head of its queue from a falling edge
and removes it only at the rising edge where valid and ready are both 1, so
a task that sends a request returns once the unit has taken it. Every phase
ends by comparing the requests sent on each port with those taken, and the
fill reads, line writes and tile-state lookups of the unit with the answers
of the memory and tile-table models. Any difference fails the run. Phase 1
must see at least 200 provisional culls and 120 direct reports that meet a
held provisional range (248 and 154 were the least over seeds 1 to 40).

In every cycle after a fill read was offered and not taken, the testbench
requires the same request to be offered again. In phase 13 the memory
model answers reads after 60 cycles and holds fill-read ready low once the
first line's read is taken.
A second line then waits in slot 1, the first line's slot is freed, and a
third line starts to wait in the lower slot 0. After ready returns, the two
reads must be taken in the order in which they were offered, and the memory
image after a flush must match the model. A request that moves to the lower
slot fails both checks and the assertion ``a_read_stable``.

A descriptor whose HiZ queue word fails its check meets its record as the
poison code, so it must leave poisoned and carry the number of a record that
holds none (section 9.6 of the interface specification). One phase sends such
a descriptor to a tile whose record holds a writer number, and the descriptor
waits behind a line fill of another surface, so that its own line hits. The
testbench compares its number with the model, and ``a_desc_seq_record`` of
``wz_hiz_pipe_chk`` compares it with the checker's shadow of the records.

Phases 15 and 16 cover kept poison codes and the accepted-tile counter.
In the first, each of the 8 lines of one set holds the
poison code of one tile, every HiZ write fails, and a miss in the set drops
one of the lines after its fourth failed write. A packet on the dropped
line's poisoned tile must then leave poisoned, twice, and a packet on
another tile of that line unpoisoned. A fast clear of the poisoned tile alone
must empty the kept entry, and a packet after it must leave unpoisoned. In
the second, four EARLY packets that HiZ accepts wait in the descriptor queue
while a depth-cache poison request for their tile is taken, and the
accepted-tile counter must count exactly the descriptors that leave with
``hiz_accept = 1``. The assertions ``a_drop_kept`` and ``a_clear_ends`` of
``wz_hiz_lost_chk`` check every drop and every whole-surface clear.

==============================================================================
6 Cover Points
==============================================================================

The testbench counts the events listed in the following table and prints them
at the end of each test. A scene names the events it must reach with
``option cover=``, and a count of zero then fails the scene.

=====================  ======================================================  ======================
Cover point            Event                                                   Required by
=====================  ======================================================  ======================
raster_stall           Packet offered and not accepted                         commits_backpressure
issue_stall            Shader issue held by backpressure                       commits_backpressure
cbe_stall              Color back end report held by backpressure              commits_backpressure
issue_pair             Two quads in one issue transfer                         (counted)
cbe_pair               Two reports in one transfer                             (counted)
return_lane1_only      Return on lane 1 with lane 0 empty                      hazard_back_to_back
cbe_poisoned           Report with the poisoned flag                           axi_read_error
axi_read_reorder       Several IDs with read data ready at once                cache_eviction
axi_read_interleave    Read data of another ID inside a burst                  cache_eviction
axi_w_before_aw        Write data accepted before its address                  (counted)
queue_full_read        Read granted to a bank whose write queue is full        (counted)
evict_read_pair        Both write-back reads granted in one cycle              cache_eviction
fill_direct_pair       Two raw or cleared fill lines written in one transfer   cache_eviction
axi_read_error         Read beat with SLVERR or DECERR                         axi_read_error
axi_write_error        Write response with SLVERR or DECERR                    axi_write_error
abort_with_reads       AXI reads outstanding at the abort write                abort_* (4 scenes)
abort_with_writes      AXI writes outstanding at the abort write               abort_* (4 scenes)
abort_with_returns     Issued quads not yet returned at the abort write        abort_* (4 scenes)
abort_with_depth_fill  Read of IDs 0 to 31 outstanding at the abort write      abort_outstanding_*
abort_with_ttab_fill   Read of IDs 32 to 47 outstanding at the abort write     abort_outstanding_*
abort_with_hiz_fill    Read of IDs 48 to 63 outstanding at the abort write     abort_outstanding_*
abort_with_clear       A fast clear was the last packet taken and the next     (counted)
                       packet waits at the abort write, so the clear holds
                       the port
=====================  ======================================================  ======================

==============================================================================
7 Measured Figures
==============================================================================

The cull ratio is COUNTER 0 (CULLED_TILES) at the last flush of a scene over
the legal culls that the model counts for it (section 2.3), and the runner
sums both over the occluder-heavy scenes perf_occluded_4x,
occluders_d32fs8_4x and hiz_occluders_order_4x. Each of the three carries the
90% target as a pass condition of its own.

The compressed-traffic figure is the number of bytes moved on the AXI read
and write data channels under IDs 0 to 31, which carry the depth and stencil
tiles, counted as 32 bytes per beat over the whole scene. It is taken with
compression on, over the same count for the same scene with ``compress_en``
at 0 on every surface. A scene takes part with ``option measure_traffic=1``
and must set ``compress=1`` on its surfaces. The runner then runs it a second
time with compression off, which must pass its checks as well, and prints the
ratio with the scene. The verdict ``perf_traffic_planar`` passes when every
such scene is at or below 55%. The planar scenes are planar_traffic_d24s8_4x
and perf_frame_planar_d32fs8. HiZ and tile-table traffic are not counted.

The other figures are measured
by ``make test-top`` at 4x MSAA with a 200-cycle read latency and no
backpressure. Samples per clock are the covered samples of
the tile packets accepted in the window over the cycles from the first of
them to the cycle STATUS.IDLE is read back as 1. The hit latency is the
number of cycles from the acceptance of a packet at the rasterizer port to the
first cycle ``shd_issue_valid`` is 1 for it, measured after a draw to the
same tile and an idle block. The results are listed in the following table.

=============================  ==========  ==========  ===============================
Figure                         Target      Measured    Scene
=============================  ==========  ==========  ===============================
Samples per clock              >= 24       1.70        perf_throughput_4x (see below)
Samples per clock              >= 24       0.46        perf_occluded_4x
Early-test hit latency         <= 14       24          perf_latency
Cull ratio (HiZ over exact)    >= 90%      0%          perf_occluded_4x,
                                                       occluders_d32fs8_4x,
                                                       hiz_occluders_order_4x
=============================  ==========  ==========  ===============================

The perf_throughput_4x figure counts accepted samples, but in the same run the
early test killed every quad of that D24S8 scene (section 9), so it does not
yet show the block's throughput.

==============================================================================
8 Running
==============================================================================

``make test-top`` builds the testbench into ``$(BUILD_DIR)/tb`` and runs every
scene, two at a time. Each scene prints ``PASS`` or ``FAIL`` with its reasons,
and the run ends with ``N passed, N failed`` and a non-zero exit status when
any scene fails. The make variables are listed in the following table.

==================  ==========================================================
Variable            Effect
==================  ==========================================================
TB_FILTER           Regular expression on scene names
TB_JOBS             Scenes run at once (2)
TB_PLUSARGS         Extra simulator plusargs, for example ``+trace``
TB_RANDOM           Number of random scenes for ``make test-top-random``
TB_RANDOM_SEED      First seed of the random scenes (1)
SWEEP_SEEDS         Seeds of ``make sweep`` (9101 to 9120)
SWEEP_BUILDS        Builds of ``make sweep`` (default min layout msaa2 msaa4)
SWEEP_SCENES        Scenes of ``make sweep`` (section 11)
SWEEP_JOBS          Scenes run at once by ``make sweep`` (2)
==================  ==========================================================

The runner takes ``--seed N``, which replaces the ``seed`` line of every
scene and can be repeated to run each scene once per seed, and
``--clamp-samples``, which runs every surface above ``--max-samples`` at that
ceiling instead of failing the scene. A seeded run prints one line
``SWEEP build scene seed verdict`` as soon as it ends, and a clamped run adds
the surfaces and the sample counts it clamped.

The scene options that become simulator plusargs are listed in the following
table.

===================  ========  ===================================================
Option               Default   Meaning
===================  ========  ===================================================
mem_rd_lat           200       Read latency in cycles, address to first beat
mem_rd_jitter        40        Extra random read latency
mem_wr_lat           30        Write response latency after the last beat
mem_wr_jitter        20        Extra random write latency
mem_ready            70        Percent of cycles with AXI ready or response valid
mem_interleave       30        Percent chance to switch ID inside a read burst
mem_wr_spread        0         Extra random delay, up to this many cycles, for the
                               response of each depth write burst (IDs 0 to 31), so
                               that the bursts of one write-back are answered far
                               apart and, on different IDs, in any order
dirty_check          0         At 1, the depth write-backs are checked against the
                               samples the scene wrote (section 2.12)
abort_dirty_bound    0         At 1, ``N_depth`` of the abort bound is taken from the
                               model (section 2.10)
abort_on_fill        0         At 1, each abort is written after its delay only once a
                               tile-table line fill (IDs 32 to 47) is outstanding, and
                               the scene fails when none comes within ``stall_limit``
fault_watch          0         At 1, every fault record is timed (section 2.8). It is
                               on in every scene with an injection.
check_fills          0         At 1, TILES_FILLED is checked at every flush against
                               the tiles drawn, which must fit the smallest depth
                               cache, with no clear, abort, reset or error in the scene
measure_traffic      0         At 1, the scene runs again with compression off
                               (section 7)
poison_sticky        0         At 1, a free poisoned flag must stay set for a tile
                               once one of its reports has it (section 2.9)
store_victim_window  0         At 1, a packet-store victim that the exact test culls
                               is still read and fails, because the scene tests it
                               while its tile's record is widened and the
                               full-coverage writer ahead of it waits for its fill.
                               The quads of that tile since the last flush that pass
                               whole and write nothing then have a free poisoned
                               flag, because they may still be split or tested when
                               the entry fails
shd_ready            80        Percent of cycles with shader issue ready
shd_lat_min          1         Shortest shader latency
shd_lat_max          300       Longest shader latency
cbe_ready            80        Percent of cycles with color back end ready
rast_gap             20        Percent of cycles with no packet offered
timeout              scaled    Cycle watchdog, by default scaled to the scene's work
stall_limit          20000     Cycles with no handshake on any port, while quads
                               are still expected, before the test fails
===================  ========  ===================================================

==============================================================================
9 Results
==============================================================================

The first ``make test-top`` run against the integrated RTL passed no scene.
The behaviors that caused the failures are listed in the following table,
each with the scene that shows it and the section of the Interface
Specification that it breaks. The last four rows were seen only after the
D24S8 fault was worked around, with clear values whose upper byte is set, in
a run outside the project. That run is not part of ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Behavior seen
     - Scene
     - Specification
   * - Ports are active at the first rising edge after ``rst_n`` falls
       (``irq``, ``shd_return_ready`` and ``m_axi_wvalid`` at 1), and the
       block's own checkers report it too
     - every scene
     - 2.1
   * - Internal reset ends one cycle late. ``shd_return_ready`` and
       ``apb_pready`` are 0 in the first cycle after the second edge with
       ``rst_n`` high, so the packet, the APB access and the shader return
       offered in that cycle wait one cycle
     - every scene, reset_midtraffic
     - 2.1, 3.7
   * - COUNTER 9 (BUSY_CYCLES) counts, where it must read 0
     - every scene with a flush
     - 11.6
   * - A cleared D24S8 tile holds the sample word 0x00FFFF00 for
       ``clear_depth`` 0x00FFFFFF and ``clear_stencil`` 0, instead of
       ``{clear_depth[23:0], clear_stencil}`` = 0xFFFFFF00, so LESS draws
       against a cleared tile are all killed
     - every D24S8 scene
     - 9.7
   * - A failed depth write-back is logged with cause 13 and address 0,
       instead of cause 4 or 5 with the burst address
     - axi_write_error
     - 12.1, 12.3
   * - A failed fill is logged with address 0, and a DECERR with cause 4
     - axi_read_error
     - 12.1, 12.3
   * - With early, discard and shader-depth draws interleaved, reports stop
       after 319 of 1,135 quads with 16 quads returned and never reported,
       and the flush never completes
     - mixed_modes, queries_fences
     - 8.3, 13.1
   * - DEPTH_CLAMPED and DEPTH_NAN skip discarded pixels (799 and 87
       against 827 and 92)
     - shader_depth
     - 6.4
   * - Fewer watchdog records than overdue quads (90 against at least 96)
     - watchdog_bad_return
     - 12.6

The fast_clear scene fails because fast clear is not built in this release.

9.1 Scenes for HiZ, errors and abort
------------------------------------

The scenes added for HiZ, fast clear, errors and abort were run by the
``make test-top`` runner against the RTL in which HiZ, fast clear and abort
are not built, including the fix of the mixed-mode hang. All 50 scenes gave
28 passes and 22 failures, and the existing scenes kept their verdicts with
the HiZ range checks and the tag-gap check in place. The results of the new
scenes are listed in the following table.

==========================  ======  =====================================================
Scene                       Result  Reason
==========================  ======  =====================================================
fault_overflow              pass
busy_cycles                 pass    BUSY_CYCLES within the window and unchanged while
                                    idle
mixed_random_2721 to 2723   pass
hiz_* (9 scenes)            fail    CULLED_TILES, CULLED_SAMPLES and ACCEPTED_TILES read
                                    0 below the lower bound of the model HiZ. The HiZ
                                    line errors are never seen, so no fault record is
                                    logged and no quad is poisoned. HiZ is not built.
hiz_occluders_order_4x      fail    Also 0 of 461 exactly culled tiles culled, against
                                    the 90% target
fast_clear_* (3 scenes)     fail    Surface and coverage mismatches after the clear.
                                    Fast clear is not built.
abort_* (4 scenes)          fail    The abort never reports done, because abort is not
                                    built. Fills, write-backs and shader returns are
                                    outstanding at the abort write in all four.
==========================  ======  =====================================================

The HiZ culled-tile figure over the three occluder-heavy scenes is 0 of 1,283
exactly culled tiles (0%) against the 90% target, because HiZ is not built.

9.2 Scenes for compression, fault timing and the HiZ-unreliable marking
-----------------------------------------------------------------------

The scenes added for compression, fault record timing, aborts on an idle
block and same-tile packets were run by the ``make test-top`` runner against
the RTL of this release, in which the codec is not placed in the fill and
eviction path. The results are listed in the following table.

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
planar_traffic_d24s8_4x    pass    Both runs pass, 577,536 bytes with and without
                                   compression (100.0%)
perf_frame_planar_d32fs8   pass    Both runs pass, 793,600 bytes with and without
                                   compression (100.0%)
perf_traffic_planar        fail    100.0% against at most 55%, every tile is written
                                   raw because the codec is not placed
hiz_same_tile_gaps         pass
codec_reject               fail    Every block tile is poisoned alone and its quads are
                                   reported poisoned, but the records carry address 0
                                   and no block is read, so the records follow no
                                   detection seen at the ports
codec_axi_error            fail    As codec_reject, and no SLVERR or DECERR is ever
                                   returned, because the compressed fill is not read
abort_hiz_unreliable       fail    No cull and no accept while the surface is
                                   HiZ-unreliable, culls again after the whole-surface
                                   clear, but the first abort on an idle, clean block
                                   ends after 522 cycles against a bound of 328
faults_together            fail    12 records within the bound (at most 19 cycles), the
                                   hazard record 133 to 135 cycles after its check,
                                   COUNTER 8 at 0 after the corrected store error, the
                                   depth-cache and rejected-block records at address 0
=========================  ======  ==================================================

With ``fault_watch`` on in every injection scene, inj_slot_result,
inj_slot_return and inj_ttab_double log their records within 7, 10 and 22
cycles of the corrupted read.

The injection and write-error scenes added since were run by the runner of
``make test-top`` on the testbench that ``make tb-build`` built from the RTL of
this release. Their results are listed in the following table.

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
inj_wbuf_single            pass    COUNTER 8 reads 1 after the flush
inj_wbuf_double            fail    Record in 7 cycles with the tile's address, but
                                   only the failing 64-bit word loses its strobes
inj_map_free_single        pass    COUNTER 8 reads 1, no output change
inj_dc_queue_single        fail    Record in 7 cycles, but the packet's quads are
                                   tested normally and reported unpoisoned
inj_fill_buf_double        fail    Two flips in one 64-bit word pass the word's
                                   parity, no record, the tile is used as read
inj_fill_buf_two_words     pass    Record in 29 cycles, quads poisoned
inj_store_double           fail    The next packet's quads on the poisoned tile are
                                   reported unpoisoned
inj_dc_tag_single,         fail    No injection hook in this release
inj_draw_state_single
inj_codec_* (3 scenes)     fail    The codec is not placed
wb_error_queued_packet     pass    150 quads reported poisoned, surface exact
ttab_axi_write_error       pass    Old states in memory after the failed line write,
                                   exact after the next flush
dc_same_tile_gap1 to 3     pass    One fill per tile on TILES_FILLED
faults_together            fail    Every record within 18 cycles, except the
                                   rejected-block record, which is logged before any
                                   read beat of the block is seen
=========================  ======  ==================================================

9.3 Codec and fill-path error scenes
------------------------------------

The fill buffer's SECDED, the write-back poison at the first failing encoder
beat and the arrival check of block beats were run by the runner of
``make test-top`` on a testbench that ``make tb-build`` built from the RTL of
this release. The earlier figures come from the same scenes on the RTL
before the change. The results are listed in the following table.

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
inj_fill_buf_double        pass    Record in 30 cycles, the tile poisoned. Failed
                                   before the change, with no record and the tile
                                   used as read
inj_fill_buf_single        pass    COUNTER 8 reads 1, no output change
inj_fill_buf_two_words     pass    Both words corrected, COUNTER 8 reads 1
inj_codec_enc_double       pass    Record in 15 cycles, every beat of the tile without
                                   strobes. Failed before the change (memory
                                   interface checker, record 114 to 117 cycles late)
inj_codec_enc_single       pass
inj_codec_field_double     pass    Record in 17 cycles, every beat of the tile without
                                   strobes
inj_codec_field_single     pass    COUNTER 8 reads 1 after the flush
inj_codec_dec_single       pass    COUNTER 8 reads 1, no output change
inj_codec_dec_double       pass    Record in 19 cycles
codec_reject               fail    Code, header and residual blocks logged within 17
                                   cycles of their last read beat. The range block
                                   is logged after 85 to 88 cycles against 64
                                   (before the change, 74 to 77 and 90 to 92 cycles
                                   for two blocks)
codec_axi_error            pass
=========================  ======  ==================================================

Every other inj_* scene and faults_together passed on the same testbench. The
frame figures were unchanged by the change: perf_frame_layers_d24s8 ran at
1.94 samples per clock and perf_frame_planar_d32fs8 at 5.40 before and after,
and planar_traffic_d24s8_4x and perf_frame_planar_d32fs8 both measured 26.1%
compressed traffic before and after.

9.4 Depth-cache containment scenes
----------------------------------

The checked line writes of the miss tracker, the write buffer's SECDED, the
ordered HiZ poison request and the write-back record's draw index were run by
the runner of ``make test-top`` on a testbench that ``make tb-build`` built
from the RTL of this release. The record delay is counted from the corrupted
read to the rise of ``IRQ_STATUS.FAULT``. The results are listed in the
following table.

==========================  ======  ==================================================
Scene                       Result  Reason
==========================  ======  ==================================================
inj_miss_entry              pass    Entry 8 flipped to 0, a resident dirty entry.
                                    Record in 8 cycles, the other tiles exact
inj_miss_tracker            pass    Record in 8 cycles
inj_dc_wbuf_single          pass    COUNTER 8 reads 1 after the flush
inj_dc_wbuf_double          pass    Record in 10 cycles, the tile keeps its preloaded
                                    image
inj_map_line                pass    Record in 10 cycles, the tile poisoned
inj_surface_single          pass    COUNTER 8 reads 1, no output change
inj_codec_enc_double_draw   pass    Record in 11 cycles with draw index 0
==========================  ======  ==================================================

Every other inj_*, abort_* and faults_together scene passed on the same
testbench (52 scenes), with every record of faults_together within 18 cycles.

The same runner was run on a testbench built with the miss tracker, the tag
notification and the poison ordering of the previous release and the checker
of this one. There inj_miss_entry failed with 256 samples of tile (0, 0)
overwritten by the victim's lines, inj_codec_enc_double_draw failed with a
record naming draw 5, and ``a_hiz_poison_after_ttab`` failed in each of the
four scenes run (inj_miss_entry, inj_miss_tracker, inj_dcache_double and
inj_codec_enc_double_draw).

9.5 Two-line codec transfers
----------------------------

The decoder's two-line output, its expansion as the block arrives and the
second fill port were run with the runner of ``make test-top`` on a testbench
built from the RTL of this release. The results are listed in the following
table, and the figures were the same on the RTL before the decoder's gap-free
change of slot. The fill client wrote 0.45 lines
per clock on perf_frame_planar_d32fs8 (0.362 on ``fill`` and 0.088 on
``fill1``), the same total as with one beat per clock, because the tag stage
waits for units that the write-back frees at 0.41 lines per clock through an
encoder that takes one beat per cycle (``evict`` in the bank probe, the tag
stage stalled 92.9% of the window, the AXI read channel 10.8% busy).

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
codec_reject               pass    The four records at most 60 cycles after their
                                   detection, against 64 (85 to 88 cycles for the
                                   range block before)
codec_axi_error            pass
inj_codec_dec_double       pass    Record in 20 cycles
inj_codec_dec_single       pass
inj_codec_enc_double       pass    Record in 14 cycles
inj_codec_enc_single       pass
inj_codec_field_double     pass    Record in 16 cycles
inj_codec_field_single     pass
inj_fill_buf_double        pass    Record in 30 cycles
inj_fill_buf_single        pass
inj_fill_buf_two_words     pass
planar_traffic_d24s8_4x    pass    26.1% compressed traffic with the scene below
perf_frame_planar_d32fs8   pass    5.41 samples per clock, as before
cache_eviction             pass
=========================  ======  ==================================================

On the same testbench perf_frame_layers_d24s8, range_1x,
evict_refetch_shader_depth, fast_clear_evict, abort_drain, stencil_d32fs8_8x,
report_queue_1x, shader_depth, equal_prepass, mesh_d32fs8, preload_raw and
faults_together passed. perf_throughput_4x (6.37 samples per clock) and
occluders_d32fs8_4x failed as known issues. occluders_d32fs8_4x culled 252 of
312 tiles (80.8%), against the 256 of 312 recorded for the known issue. The
base RTL was not run beside it, so whether the fill timing moved the
figure is not known. On the raw frames the fill client wrote about 0.4 lines
per clock with the AXI write channel 76 to 77% busy (perf_frame_layers_d24s8,
perf_throughput_4x), so those scenes are bound by the write-back of every
filled line.

9.6 Scenes for the codec-rate findings
--------------------------------------

The scenes written for the findings of the review of the codec-rate
amendment, the write-back check and the abort scenes were run on the default
testbench with the runner of ``make test-top``, first on the RTL before the
dirty-line write-back and then on the joined RTL of this release (the results
below), and miss_units_cleared_16k
also on the layout build (16 KB cache) with the runner of
``make test-range-layout``. The results are listed in the following table.

==================================  ======  ==============================================
Scene                               Result  Note
==================================  ======  ==============================================
miss_units_cleared_16k              pass    Default and layout builds
evict_partial_responses             pass    Before the dirty-line write-back each raw
                                            tile went out as two bursts on one ID, with
                                            responses up to 740 cycles apart. The spread
                                            was not measured on the joined RTL
hiz_clean_evict_range               pass    223 of 223 exactly culled tiles culled
abort_dirty_line_per_tile           pass    2,900 cycles against a bound of 4,741, with
                                            64 tiles of 1,024 raw lines taken by the
                                            write-back engine and 128 beats written
dirty_clean_evict                   pass    No tile written back without a written
                                            sample since its fill or last flush. On the
                                            RTL before the dirty-line write-back each of
                                            the 64 tiles was written back three times
dirty_raw_lines                     pass    Raw tiles write their written lines only.
                                            Before the dirty-line write-back every line
                                            was written
abort_outstanding_* (4 scenes)      pass    Every ``abort_with_*`` cover point reached
abort_access_*_invalidate           pass
==================================  ======  ==============================================

Before the CTRL write waited for a tile-table line fill, none of the four
abort_outstanding scenes had a tile-table line fill or a depth fill
outstanding at the abort write, although their titles said so. Only HiZ line
fills were in flight.


9.7 HiZ queue and memory request register scenes
------------------------------------------------

The HiZ queue and memory request register scenes were run by the runner of
``make test-top`` on a testbench that ``make tb-build`` built from the RTL of
this release, together with every hiz_* and ttab_* scene and the inj_hiz,
inj_ttab and inj_wbuf scenes. The results are listed in the following table.

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
inj_hiz_queue_single       pass    COUNTER 8 reads 1, no output change
inj_hiz_queue_double       pass    Record in 7 cycles of the pop of the failing head,
                                   the tile's later quads poisoned
inj_mem_req_single         pass    COUNTER 8 reads 1, no output change
inj_mem_req_double         pass    Corrected from the second copy, COUNTER 8 reads 1,
                                   no output change
hiz_occluders_order_4x     fail    The cull target, as listed in the known issues
=========================  ======  ==================================================

Every other scene of the run passed. ``make unit-common`` checks the protected
RAM FIFO alone with one- and two-bit flips in the body and the key of random
heads, and ``make unit-mem`` flips one or two bits of one copy of random held
requests of both directions and requires every one to be counted as
corrected, with every address and data beat exact. ``make unit-hiz`` flips
one and then two bits of the queue head that holds a descriptor waiting for
its line fill, and requires one count for the first and, for the second, a
cause-12 record naming the tile, its draw index and its HiZ record address
within 64 cycles of the pop, with the tile's state set to RAW.

9.8 HiZ and tile-table tag scenes
---------------------------------

The tag scenes were run by the runner of ``make test-top`` on a testbench that
``make tb-build`` built from the RTL of this release, together with every
hiz_*, inj_hiz_*, ttab_*, inj_ttab_* and fast_clear* scene and
faults_together. The results of the tag scenes are listed in the following
table.

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
inj_hiz_tag_single         pass    COUNTER 8 reads 1, no output change
inj_hiz_tag_double         pass    COUNTER 8 reads 1, no output change
inj_hiz_tag_both           pass    Record of cause 11 and interrupt 3 cycles after
                                   the flips, the surface HiZ-unreliable until the
                                   clear of the whole surface, every quad exact
inj_ttab_tag_single        pass    COUNTER 8 reads 1, no output change
inj_ttab_tag_double        pass    COUNTER 8 reads 1, no output change
inj_ttab_tag_both          pass    Record of cause 11 and interrupt 4 cycles after
                                   the flips, the two tiles drawn after the loss
                                   poisoned, every other quad and the image after
                                   the clear of the whole surface exact
hiz_occluders_order_4x     fail    The cull target, as listed in the known issues
=========================  ======  ==================================================

Every other scene of the run passed. ``make unit-hiz`` flips one bit of each
tag copy of a resident line, then two bits of one copy, and requires one
correction for each, both copies rewritten and an exact flush. It then flips
two bits of both copies of a dirty line and requires one record of cause 11
with every other field 0 within 64 cycles, every surface HiZ-unreliable, and
no HiZ line written by the next flush. ``make unit-ttab`` flips one bit or two
bits of a random identity copy of a random resident line every 20 cycles under
traffic and requires one identity correction per flip and an exact flush. It
then flips two bits of both copies of a clean valid line and requires exactly
one record of cause 11 with every other field 0, no surface marked, and an
exact flush after more traffic. At its end it flips two bits of both copies of
a dirty line and requires every surface to be marked, every one of 16 lookups
to be answered poisoned with a HiZ poison request and no record of its own, the
mark to end after a whole-surface clear of every surface, and an exact flush.
The HiZ checker asserts that every write-back address comes from a tag copy
that decodes (``a_wb_tag_checked``), and the tile-table checker that no
write-back job starts on a line whose identity is lost (``a_wb_key_checked``).

9.9 Injection audit and abort scenes
------------------------------------

After the checks of section 2.13 were added, every inj_*, abort_* and
fault scene was run by the runner of ``make test-top`` on one testbench that
``make tb-build`` built from the RTL of this release. Every inj_* scene
passed, each record within the bound, and every abort_* scene passed within
its idle bound. The results that the new checks and scenes add are listed in
the following table.

=========================  ======  ==================================================
Scene                      Result  Note
=========================  ======  ==================================================
faults_together            pass    24 injections, 14 records held together in the
                                   FIFO at the first flush and every one timed,
                                   longest 30 cycles. The second segment's 8
                                   records also within 30 cycles
inj_* (47 scenes)          pass    Every record matched on surface and draw index
                                   and taken once, longest arrival 29 cycles
                                   (inj_fill_buf_double), every poisoned victim
                                   RAW where checked
abort_clear_pending        pass    Idle in 347, 2,810, 704 and 272 cycles against
                                   bounds of 1,303, 4,180, 1,544 and 1,341. The
                                   clear held the port at the abort write only in
                                   the drain abort with invalidation
abort_* (16 other scenes)  pass    No scene had a fast clear holding the port at
                                   its abort write (``abort_with_clear`` 0)
watchdog_bad_return,       pass    The bad-return records taken one each
fault_overflow
=========================  ======  ==================================================

Runs of the testbench on the command files of passing scenes, each edited so
that one expectation can no longer be met, failed as they must: surface 1
instead of 0 for the inj_dcache_double record, draw index 2 instead of 1 for
the inj_slot_result record, the inj_hazard record expected twice, and an
added cause-2 record in inj_dcache_double. The unedited inj_dcache_double and
inj_hazard files passed in the same way.

9.10 Address copies, store window and HiZ queue word scenes
-----------------------------------------------------------

These scenes were run by the runner of ``make test-top`` on a testbench that
``make tb-build`` built from the RTL of this release. Every other inj_* scene
and faults_together were run on the same RTL, and all 48 passed. The results
of the new scenes are listed in the following table.

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
inj_store_window           pass    COUNTER 8 reads 1, no output change
inj_store_window_double    pass    Answered from the RAM copy, COUNTER 8 reads 1,
                                   no output change
inj_store_forwarded        pass    COUNTER 8 reads 1, no record, nothing poisoned
inj_hiz_queue_marker       pass    Rebuilt from the key copy, COUNTER 8 reads 1
inj_hiz_queue_report       pass    Interrupt 8 cycles after the flip, record within
                                   11, the tile's depth and quads exact
inj_mem_addr_single        pass    COUNTER 8 reads 1, no output change
inj_mem_addr_double        pass    COUNTER 8 reads 1, no output change
inj_mem_waddr_double       pass    COUNTER 8 reads 1 after the flush, memory exact
inj_dc_wbuf_two_lines      pass    The two failing lines left the buffer two cycles
                                   apart, and both records came within 14 cycles
=========================  ======  ==================================================

The back-to-back scene does not bring an encoder error of a third tile into the
same cycles, which is the case in which the single poison register lost a
request. Section 9.11 gives the scenes that do. ``make unit-front`` flips one or two bits of the window copy of
random forwarded entries, beside the flips of their RAM copies, and requires
one correction count per forwarded read with any flip, the RAM copy's answer
when the window copy fails, and a record only for two flips in the RAM copy
of an entry that the window did not answer.

9.11 Splitter flags, write order, address table and poison queue scenes
-----------------------------------------------------------------------

These scenes were run by the runner of ``make test-top`` on a testbench that
``make tb-build`` built from the RTL of this release, together with every
other inj_mem_*, inj_wbuf_*, inj_dc_wbuf_* and inj_codec_enc_* scene,
faults_together and the eight AXI error scenes, and all 28 passed. The other
inj_* scenes were not run on this RTL. The results of the new scenes are listed
in the following table.

=========================  ======  ==================================================
Scene                      Result  Reason
=========================  ======  ==================================================
inj_mem_rsplit_single      pass    COUNTER 8 reads 1, no output change
inj_mem_wsplit_double      pass    COUNTER 8 reads 1 after the flush, memory exact
inj_mem_worder_double      pass    COUNTER 8 reads 1 after the flush, memory exact
inj_mem_rinfo_single       pass    COUNTER 8 reads 1, no output change
inj_dc_wbuf_enc_together   pass    Encoder check 20 cycles before the first failing
                                   line, three records within 14 cycles
inj_dc_wbuf_enc_close      pass    Encoder and write-buffer checks two cycles apart,
                                   both records within 14 cycles
=========================  ======  ==================================================

No scene reaches an uncorrectable read-table entry or either write table, and
the model does not predict a record with address and tile zero. ``make
unit-mem`` was run on this RTL and passed, and it injects no flip in the
tables.

9.12 Injections armed together
------------------------------

faults_same_window, faults_together, fault_overflow and every inj_* scene (70
scenes) were run by the runner of ``make test-top`` on a testbench that ``make
tb-build`` built from the RTL of this release, and all passed. faults_together
timed 14 and then 21 records, each within 22 cycles. faults_same_window took
the three records of its fill segment within 43 cycles (cause 12 for tile 4,0
and cause 11 for tiles 0,0 and 2,0) and the three cause-13 records of its
write-back segment within 14 cycles. Its surface and draw-state flips are
corrected in the same cycle, and CORRECTED reads 6, 2 and 3 after the three
segments, as the model expects.

``make unit-front`` case front_table_votes flips copy 0 of one entry, of three
entries and of all 20 draw-state and surface entries in one cycle, then of
random sets, and checks that the count of corrections equals the number of
entries flipped and that the voted tables read unchanged. It passes, and on a
copy of the RTL with the voted entries merged into one flag it fails on every
round that flips more than one entry.

The injection hooks of a segment run in processes of their own, and the
testbench fails the scene when any armed injection has not reached its access
by the end of the scene. The three segments hold six records, so the 16-entry
fault FIFO does not overflow and its overflow rule is not exercised by this
scene. The tag-key hooks are left out, because they need their victim resident
when they are armed.

9.13 Scenes for ordering, poisoning, numbering and write-error defects
----------------------------------------------------------------------

The scenes in the following table were written for defects of the earlier
release from the specification alone. Each was run on the earlier release's
RTL with the simulators that ``make tb-build`` and the minimum build's rule
built from it (``earlier``), and on this release's joined RTL (``now``), each
on its own seed line. A minimum-build scene runs with ``--max-samples 1
--clamp-samples`` as ``test-range-min`` does.

===========================  =======  ==============================================  =====================
Scene                        Build    Earlier                                         Now
===========================  =======  ==============================================  =====================
hiz_report_newest_writer     min      395 of 404 quads reported, one probe culled     passes
hiz_conservative_clamp       default  16 tiles culled, none culled by the exact test  passes
test_mode_depth_off          default  issued coverage 0c02070b, expected 0f020f0b     passes
ttab_fill_error_hiz          default  tile (0,0) poisoned instead of (1,0)            passes
hiz_wb_error_persistent      min      progress watchdog, 16,512 of 41,344 reported    passes
ttab_wb_error_persistent     min      progress watchdog, 4,032 of 33,024 reported     passes on min, stops
                                                                                      on default (listed)
lock_cross_early_late        default  progress watchdog, 940 of 960 reported          passes
abort_discard_late_read      min      issued coverage reported without a late test    passes on min (listed
                                                                                      on default)
abort_discard_drop_untagged  min      idle after 870 cycles against 803               passes
abort_discard_tagged_drain   default  idle after 1,627 cycles against 1,207           passes
reset_old_return             default  tag 313 reported before its own return          passes
tile_order_no_access         default  quad 39 of tile (0,0) issued before quad 0      passes
poison_window_reject         default  two packets culled on the rejected tile         fails (listed)
poison_window_wb_error       min      progress watchdog after failed write-backs      fails (listed)
poison_request_deadlock      min      progress watchdog, 118 of 11,346 reported       passes
unpin_multiline_8x           default  passes                                          passes
clear_after_late             default  passes                                          passes
clear_after_late_8x          default  earlier checker condition: a_clear_unpinned     passes
                                      fails 5 times, first at cycle 1,172
flush_twice_ttab             default  passes                                          passes
hiz_fill_request_stable      min      passes                                          passes
===========================  =======  ==============================================  =====================

Four scenes pass on the earlier RTL as well, so they do not show the defect
they were written for. unpin_multiline_8x never puts a quad's second line
behind its first line's write (at 8x the issue port does not pair quads), and
the mend of the unpin, which waits for every line that the quad locked, rests
on the checker assertion ``a_write_pinned`` and reasoning. clear_after_late
does not make ``a_clear_unpinned`` fire on the earlier RTL, because the fence
and the staging writes before each clear leave time for the late writes to
land. clear_after_late_8x was run on a copy of this release's RTL with the
earlier condition of ``a_clear_unpinned`` put back, and the assertion failed
there on its own seed and on seeds 11 to 14 (two to five times in each run).
All five runs pass now. The assertion now checks that a fast clear drops no pinned, queued or
filling entry. flush_twice_ttab wrote no burst in its second flush on the
earlier RTL. The tile-table unit testbench's rounds of flushes right behind
state updates fail 29 checks on the earlier RTL (seed 1) and pass now (seeds 1
to 3). poison_request_deadlock ran to the end on both builds but differed from
the model in one stencil byte, because a failed depth-plane write-back still
writes the stencil plane. The model now expects that plane (section 2.9), and
the RTL is unchanged.

9.14 Scenes for the poisoning windows and the write-error stops
---------------------------------------------------------------

The scenes in the following table were run on the previous release's RTL
(``earlier``) and on this release's RTL (``now``) with the default build's
simulator, or the minimum build's where the table says so, each on its own
seed line.

===========================  =======  ==============================================  ======================
Scene                        Build    Earlier                                         Now
===========================  =======  ==============================================  ======================
ttab_wb_error_persistent     default  progress watchdog, 4,124 of 33,024 reported     passes (also on min)
abort_discard_late_read      default  rasterizer port not ready after the abort       passes
poison_window_reject         default  packets culled on the rejected tile             passes
poison_window_axi_error      default  packets culled on the tile whose fill fails     passes
poison_window_reject_kinds   default  quad 288 culled                                 passes
poison_window_fill_error_1x  default  quad 179 culled                                 passes
poison_window_fill_error_4x  default  quad 184 culled                                 passes
poison_clear_commit          default  quads 162 to 177 reported with poisoned = 0     passes
poison_flush_wb_run          min      progress watchdog at cycle 22,438               passes
===========================  =======  ==============================================  ======================

The ``Now`` column is this release's RTL, on which a poisoned descriptor
makes no tile access and HiZ marks the descriptors it holds when it takes a
poison request. The two fill-error scenes therefore log no second record for
the failed tile after the first flush. In the abort scene a
commit taken in the cycle the abort reaches idle holds the port for one
cycle, as the interface specification allows, and the testbench now waits for
it.

Two unit cases were written for mends that no scene had shown. The early-test
case ``unpin_multiline`` of ``make unit-pix`` fails on seeds 1 and 7 with the
quad's wait for its other lines taken out of ``wz_ds_pipe`` (last unpin of an
entry while one of its lines is still held) and passes on this release's RTL.
The late-test case ``unpin_multiline`` fails on seeds 1 and 7, and the full
late test testbench on seed 1, on each of four scratch copies of
``wz_ds_pipe`` or ``wz_line_hold``: the wait for the quad's other lines
removed, the wait for its stencil line alone removed, the unpin sent before
the first line's write is accepted, and the unpin sent directly from the test
stage. Each run stops on the last unpin of an entry while one of its lines is
still held. The late test testbench without pin counting passes all four
copies on seeds 1 and 7.
Phase 13 of ``make unit-hiz`` fails on seeds 1 to 3 with the held fill
offer taken out of ``wz_hiz_mem`` (``a_read_stable`` and the testbench's own
checks) and passes now. Both earlier copies were scratch copies of this
release's files with only the mend removed, because the files of the release
before the mends no longer fit the surrounding RTL.
hiz_fill_request_stable did not make ``a_read_stable`` fire in 16 runs.

The HiZ unit testbench checks the record number of every descriptor, and
fails seeds 1 to 3 on the earlier RTL (110 failures each) and passes them
now. The depth-cache unit testbench checks the per-tile order of every packet
and failed ``smoke:1``, ``random:1``, ``random:2`` and ``evict:1`` on the
earlier RTL. The ordering unit testbench's ``reset_old_return`` fails on a
copy with the epoch compare removed and passes on the RTL.

9.15 Scenes for many poisoned tiles and a backed-up descriptor path
--------------------------------------------------------------------

The scenes in the following table were run with the default build's simulator
and with the minimum build's, the latter with ``--max-samples 1
--clamp-samples``, on the previous release's RTL and on this release's.

=========================  ==============================================  ==============================================
Scene                      Previous release                                This release
=========================  ==============================================  ==============================================
poison_all_entries_min     default passes; minimum stops before the idle   passes in both builds
                           point, 512 of 1,024 quads reported
poison_all_entries_4x      default passes, 112 of 128 records dropped      passes
poison_evict_wb_4x         22 records for eight failing tiles, at most 16  passes
                           allowed
poison_backed_up_path      cause-4 records for tile (3,2) after the flush  passes
=========================  ==============================================  ==============================================

In poison_evict_wb_4x on the previous release the AXI log showed tiles (0,0),
(1,0) and (3,0) written at their eviction, read again after the error
response and written back a second time. Poisoned reports are not flagged
wrong there, because until a report of the tile is poisoned the flag is free.
The culling window does not show in poison_backed_up_path: its later packets
are issued whole and reported poisoned.

9.16 Scenes for provisional culls and poisoning
-----------------------------------------------

The ``hiz_pending_*`` scenes were run on the previous release's RTL with the
default, minimum and MSAA_MAX 2 simulators (the latter two with
``--max-samples 1`` or ``2`` and ``--clamp-samples``), and with the default
build's simulator on RTL whose HiZ culls provisionally while the depth cache
still processes a provisionally culled packet as an ordinary one. Every scene
passed in every run listed in the following table.

=================================  ===========================================  ==============
Scene                              Previous release                             Provisional
=================================  ===========================================  ==============
hiz_pending_fill_error_1x, 4x, 8x  passes (8x only on default, seeds 11 to 13)  passes
hiz_pending_store_error            passes in all three builds                   passes
hiz_pending_fast_clear             passes, 123 of 123 exact culls culled        passes
hiz_pending_second_writer          passes in all three builds                   passes
hiz_pending_evict_min              passes on min and default                    passes
hiz_pending_abort_drain, discard   passes in all three builds                   passes
hiz_pending_funcs                  passes in all three builds                   passes
hiz_pending_alias                  passes on default                            passes
poison_window_* (five scenes)      passes                                       passes
=================================  ===========================================  ==============

COUNTER 0 does not count a provisional cull in that RTL, and no port shows
the cull-pending flag, so those runs do not show how many packets were culled
provisionally. On this release, whose data stage confirms provisional culls,
every ``hiz_pending_*`` scene passes in the default build, and the MSAA_MAX 2
subset passes. hiz_pending_fill_error_8x clamped to 1x or 2x fails on the
previous release in every build. Its D32F preload is mostly small values, so
the memory record of a tile whose fill fails already culls the packets behind
the occluder before the poison code reaches HiZ, and the model forbids every
cull of a tile once a packet has reached its poisoning.

The ``hiz_pending_report_*`` scenes put a full-coverage EARLY writer at depth
0 on raw tiles whose fills take 300 cycles, so that each tile's direct range
report reaches the HiZ test stage while the writer's provisional range is
still held. The later packets of the tile have the depth test off (D24S8 at
1x, 4x and 8x, D16 at 1x, D32F S8 at 2x), are culled against the provisional
range and confirmed (``hiz_pending_report_culled_1x``) or pass it
(``hiz_pending_report_passed_2x``), and ``hiz_pending_report_tiles_2x`` has
writers on all sixteen tiles of its surface in flight together. The writer is
placed at depth 0 because its provisional range then ends at code 0, and a
range report, whose descriptor fields are zero, meets such a range at the test
stage as a cull would. The checkers ``a_pend_cull_alone`` and
``a_direct_writer`` must take no verdict from it. The 1x and 2x scenes are
part of the range subsets of the minimum and MSAA_MAX 2 builds.

9.17 Scenes for tile order at the shader port
---------------------------------------------

The scenes in the following table mix packets that need no tile access with
packets that test and write depth on tiles that are already resident. They
were run with the simulators of the previous release (default, minimum and
MSAA_MAX 2 builds, the last two with ``--max-samples`` at their ceiling and
``--clamp-samples``) on their own seed lines, which were chosen among failing
seeds. The last column counts the failing runs in a sweep of eight seeds per
build, given as default, minimum and MSAA_MAX 2. The Build column names the
builds whose ``make test`` targets run the scene.

==========================  =======  ================================================  ==========
Scene                       Build    First failure on its own seed                     Sweep
==========================  =======  ================================================  ==========
tile_order_resident_1x      all      quad 49 of tile (0,0) issued before quad 14       2, 3, 3
tile_order_resident_4x      default  late test of quad 138 passes two samples more     8, 3, 4
                            and      than in-order processing
                            msaa2
tile_order_resident_8x      default  quad 164 issued with coverage 72ff0072, not       2, 3, 5
                                     8d00ff8d
tile_order_poison_block_4x  default  quad 115 of the rejected tile reported with       8, 8, 8
                            and min  ``poisoned = 0``
tile_order_evict            default  quad 124 of tile (0,0) issued before quad 38,     3, 2, 3
                            and min  and quad 2245 before quad 2202 in min
tile_order_fast_clear       default  quad 133 of tile (0,0) issued before quad 53      8, 0, 2
                            and
                            msaa2
tile_order_access_kinds     default  quad 111 of tile (0,0) issued before quad 82      3, 3, 3
==========================  =======  ================================================  ==========

In every disorder seen the younger quad belongs to a packet with the depth
test off and the older quads to a packet of the same tile that tests depth,
in most runs a shader-depth packet that waits for a late slot or for an older
late write. The coverage failures of
tile_order_resident_4x and tile_order_resident_8x come from packets of the
tile that were tested out of primitive order, which the issue-order check
cannot report once the color back end check has failed. In
tile_order_poison_block_4x the quads are issued in primitive order, and only
the quads of packets that need no tile access lose the poisoned flag, on both
the rejected tile and the tile whose fill fails. The minimum build passes
tile_order_fast_clear on twelve seeds. On this release every ``tile_order_*`` scene passes in
the default build and in the range subsets of the minimum and MSAA_MAX 2
builds, tile_order_poison_block_4x included.

9.18 Seed campaign with slow fills
----------------------------------

Top-level runs with 300-cycle memory reads were made with the simulators of
the previous release and of this one. The runner's random scenes were given
``+mem_rd_lat=300 +mem_rd_jitter=0``, which a scene that sets its own latency
overrides, and the ``hiz_pending_*``, ``hiz_cull_direct_*`` and
``tile_order_*`` scenes and the three occluder scenes were run on new seeds.
In the reduced builds the scenes of their range lists were also run on new
seeds, with scenes written for the campaign (a full-coverage EARLY writer
followed by other packets of its tile) that are not kept. The runs are listed
in the following table, given as runs, passes and failures of
``a_pend_cull_alone``.

===========  ===========================  ================  ================
Build        Scenes                       Previous release  This release
===========  ===========================  ================  ================
default      random and seeded            252, 217, 1       420, 366, 0
minimum      listed, random and written   186, 161, 16      209, 197, 0
MSAA_MAX 2   listed, random and written   189, 153, 18      212, 188, 0
===========  ===========================  ================  ================

Every other failure was the same on both releases, down to the cycle of its
first error, and the figure-only failures of the occluder and performance
scenes are known issues. The random scene of seed 7127 with 300-cycle reads,
which stopped on ``a_pend_cull_alone`` with the previous release, is kept as
``hiz_pending_report_random``. The failures that were not target misses fall
into three groups, each listed in the known issues of the README. First,
HiZ culls no D16 tile under a draw state with an unsafe stencil state,
although a D16 surface ignores its stencil state
(``hiz_cull_d16_stencil_state``). Second, the model's safe reject of an
EARLY_REJECT draw looks at the depth test alone
(``early_reject_bounds_discard``, ``early_reject_stencil_never``). Third, a
few seeds of existing scenes fail in the reduced builds. The three new scenes
fail and are listed in ``dv/known_issues.tsv``.

==============================================================================
10 Performance Scenes and Probes
==============================================================================

10.1 Frame scenes
-----------------

The samples-per-clock target is an average over the scenes listed in the
following table. Each draws one frame at 4x MSAA as an application would, with
a fast clear at frame start, 200-cycle memory, no backpressure and a shader
latency of 40 to 200 cycles. The measured window runs from the clear to the
cycle STATUS.IDLE is read back as 1. The scenes carry
``option average_samples_per_clock=24``, and the two earlier throughput scenes
(perf_throughput_4x and perf_occluded_4x) count in the average as well.

===========================  ========  ============================================================
Scene                        Format    Frame
===========================  ========  ============================================================
perf_frame_mesh_d24s8        D24S8     Three jittered mesh layers with triangles from a quarter
                                       tile to whole tiles, mostly front to back
perf_frame_occluders_d32fs8  D32F S8   Two large occluders first, then 120 small and mid-size
                                       triangles and a mesh, mostly hidden
perf_frame_planar_d32fs8     D32F S8   A planar room: floor, back wall and three boxes, depth
                                       complexity about three
perf_frame_layers_d24s8      D24S8     Four layers of random triangles of 4 to 32 pixels in any
                                       depth order
perf_resident_4x             D24S8     Sixteen resident tiles filled before the window, then eight
                                       full-coverage draws that all pass (target 32 samples per
                                       clock)
===========================  ========  ============================================================

``make test-top`` prints each scene's samples per clock, their average
against 24 as the verdict ``perf_average_4x``, the resident scene against 32
and the hit latency of perf_latency against 14. A missed target fails the
scene or the average, and the failure is listed as a known issue.

10.2 Probes
-----------

``wz_tb_probes`` is bound into ``wz_top`` by the testbench and holds no
product logic. For each unit boundary from the rasterizer port to the shader
port and back to the color back end it counts the cycles with valid and not
ready (stall) and the cycles without valid (idle). A stream with one valid per
lane is valid when any lane is, and stalled when a valid lane is not taken. It
also averages the AXI read bursts and write responses outstanding and counts
the transfer cycles of each AXI channel. The counts cover the measured window
when the scene has one, and every cycle out of reset otherwise. The runner
prints them for every ``perf_`` scene. ``wz_tb_bank_probe`` counts the bank
reads and writes, and ``wz_tb_codec_probe``, bound to the decoder and the
encoder, counts the cycles in which each is not idle (``codec_dec_idle`` and
``codec_enc_idle`` at 0) and the beats it takes and gives per clock.

The boundaries are listed in the following table, in stream order.

======================  =======================================================
Boundary                Ready side
======================  =======================================================
rast_pkt                Tile front accepts a packet
front_cache_desc        Depth-cache tag stage accepts a descriptor
cache_order_alloc       Order ring allocates tags for the packet's quads
cache_split_head        Split pops a queue head
split_order_hz          Tracker grants the hazard check and late slot
split_early             Early test accepts a quad pair
early_cache_rd          Depth-cache bank accepts a line read
early_order_result      Tracker accepts an early result
shd_issue               Shader array accepts an issue
shd_return              Tracker accepts a shader return
order_late_req          Late test accepts a request
late_cache_rd           Depth-cache bank accepts a late line read
cbe                     Color back end accepts a report
cache_mem_rd            Memory interface accepts a depth-cache fill request
======================  =======================================================

The latency probe of a ``latency`` item also prints ``MEASURE latency_stages``,
the cycle after the accept at which each of the following first happens:
the descriptor leaves the tile front (``front_hiz_desc``), the tag stage takes
it (``hiz_cache_desc``), a queue head is offered (``cache_split_head``), the
split reads the packet store (``split_store_read``), the early test takes a
quad (``split_early``), the tracker takes its result (``early_order_result``)
and ``shd_issue_valid`` rises. The queues are empty, so each figure belongs to
the probed packet. A probe bound into the split prints ``PROBE miss_queue``:
the miss-queue packets completed, the cycles in which a miss packet with a
resident tile waited while the split offered no quad (``idle_cycles``), the
packets that finished while the next miss packet's tile was already resident
(``back_to_back``), and the cycles in which the split offered no quad between
such a packet and the first quad of the next one (``gap_cycles``).

The internal cover points added by the probes are listed in the following
table. Each prints a ``COVER`` line like the testbench's own.

===================  ===========================================================
Cover point          Event (cycles)
===================  ===========================================================
dc_miss              Depth-cache miss allocated
dc_evict             Entry picked for eviction to make room (write-back or drop)
ring_full            Allocation offered while the order ring has no room for a
                     whole packet
late_slots_full      Hazard request outside the late-slot window
late_quad            Late-test request taken
clear_pin_wait       Fast clear held in the depth cache while a tile of its
                     rectangle is pinned (required by clear_after_late_8x)
===================  ===========================================================

10.3 Build range
----------------

Every shipped build other than the default builds its own testbench with the
build's parameters and runs a short subset of scenes (``make test-range-<build>``,
part of ``make test``). Each build must reach dc_miss, dc_evict, late_quad,
raster_stall, issue_stall and cbe_stall over its subset, and the smallest build
must also reach ring_full and late_slots_full. The subsets are listed in the
following table. The scene range_1x draws at 1x on a surface larger than the
16 KB cache with shader-depth draws and backpressure on every port, so it fits
every build. The scene report_queue_1x draws D24S8 at 1x, where a tile is one
data unit, so a full cache frees an entry and a unit with every eviction and
exact range reports queue up behind a tag stage that waits for an entry. It is
the write_queue_full_evict scene at 1x on seed 9001, on which the minimum
build hung before exact reports had a queue of their own.

==========  ======  ======  ========  =======  ================================
Build       MSAA    Quads   Cache     HiZ      Scenes
==========  ======  ======  ========  =======  ================================
min         1x      64      16 KB     1,024    range_1x,
                                               evict_refetch_shader_depth,
                                               report_queue_1x,
                                               hiz_cull_direct_<f>_write_1x

                                               tile_order_resident_1x,
                                               tile_order_poison_block_4x,
                                               tile_order_evict
layout      8x      64      16 KB     1,024    range_1x, stencil_d32fs8_8x,
                                               evict_refetch_shader_depth,
                                               miss_units_cleared_16k
msaa2       2x      128     32 KB     2,048    range_1x, commits_backpressure,
                                               hiz_cull_direct_<f>_write_2x

                                               tile_order_resident_1x,
                                               tile_order_resident_4x,
                                               tile_order_fast_clear
msaa4       4x      256     64 KB     4,096    range_1x, shader_depth
==========  ======  ======  ========  =======  ================================

In the layout build, evict_refetch_shader_depth found a fault of the
simulation model that the RTL made possible. Before the first reset edge the
response stage of each depth-cache bank holds a random valid bit and a random
4-bit requester code, and the bank responses were demultiplexed by using that
code as an index into the 11 requester outputs. Verilator compiles that write
without a range check, so a code above 10 wrote past the response array into
the storage of the scrub request, which is never reset, and left bits set
above its top bit. The arbiter's request array then took those bits into
bits 15:0 of every early lane-0 line write, which made stored depth slightly
farther (by a constant OR of 0x5EE1 in the failing run). Whether the stray
write lands there depends on the random initial values and on the simulator's
storage layout, so the failure came and went with unrelated changes. The
banks now compare each requester with each bank's code, so no code addresses
anything outside the array. A pattern search of the other RTL for writes
indexed by a register field found only indices that cannot leave their
array. The depth-cache checker asserts that every bank read names an existing
requester (``a_bank_requester``) and that every early and late lane write
reaches the arbiter as the lane sent it (``a_early_write_intact``,
``a_late_write_intact``). In a trace of the unfixed RTL on this scene, 2,958 of
the 3,168 early lane-0 writes reached the arbiter altered this way, and the
others already had the stray bits set.

10.4 Results
------------

The frame scenes were run on the default testbench with the runner of
``make test-top``, whose wall-clock limit per scene was raised for this run
because the host was shared. The figures are listed in the following table
(window as in section 10.1). Every scene passed its functional checks. The
average over the six scenes with target 24 is 0.98 samples per clock.

===========================  ===========  ==========  =======================================
Scene                        Samples per  Target      Largest stall (share of window cycles)
                             clock
===========================  ===========  ==========  =======================================
perf_frame_mesh_d24s8        1.85         average 24  front_cache_desc 93.9%
perf_frame_occluders_d32fs8  0.46         average 24  front_cache_desc 99.2%
perf_frame_planar_d32fs8     0.73         average 24  front_cache_desc 99.3%
perf_frame_layers_d24s8      0.54         average 24  front_cache_desc 98.9%
perf_throughput_4x           1.85         24          front_cache_desc 98.4%
perf_occluded_4x             0.46         24          front_cache_desc 99.2%
perf_resident_4x             13.86        32          cache_split_head 83.9%, split_early 44.5%
===========================  ===========  ==========  =======================================

On every cold frame the depth-cache tag stage refuses descriptors for most of
the window while fewer than three read bursts are outstanding on average, so
the frame time follows the number of misses times the 200-cycle read latency.
With all tiles resident the queue heads wait for the split, and the split
waits for the early test.

After the depth cache's pending-write records, the non-blocking tile table,
the split's read-ahead and HiZ were joined, the same scenes were run again with
``make test-top``. The figures are listed in the following table. The largest
stall is now at the rasterizer port and the HiZ-to-depth-cache boundary.

===========================  ===========  ==========  =======================================
Scene                        Samples per  Target      Largest stall (share of window cycles)
                             clock
===========================  ===========  ==========  =======================================
perf_frame_mesh_d24s8        10.78        average 24  rast_pkt 66.0%, hiz_cache_desc 44.5%
perf_frame_occluders_d32fs8  11.17        average 24  rast_pkt 79.2%, hiz_cache_desc 79.1%
perf_frame_planar_d32fs8     5.91         average 24  hiz_cache_desc 90.4%, rast_pkt 88.3%
perf_frame_layers_d24s8      2.05         average 24  hiz_cache_desc 94.3%, rast_pkt 94.2%
perf_throughput_4x           7.31         24          rast_pkt 91.9%, hiz_cache_desc 90.4%
perf_occluded_4x             9.95         24          rast_pkt 90.6%, hiz_cache_desc 87.6%
===========================  ===========  ==========  =======================================

The average over the six scenes is 7.86 samples per clock. On
``perf_throughput_4x`` the AXI write data channel is now 87.6% busy and the
read data channel 64.9%, with 9.3 reads and 12.5 write responses outstanding
on average, so the cold scenes are bound by raw tile traffic. The codec, which
is not yet placed in the fill and eviction path, is what the budget relies on
to lift this limit.

10.5 Bounds of the frame scenes
-------------------------------

For every scene with a samples-per-clock target the runner prints its memory
bound beside its figure, over the measured window. The bytes per sample are
the AXI read and write data beats of all IDs times 32 bytes over the samples
of the window. The busy share of a channel is its share of window cycles with
a transfer. The bank occupancy is the share of bank cycles with a RAM read or
write, over the eight banks. The decoder and encoder occupancy is the share of
cycles in which the unit is not idle, which includes cycles in which it waits
for its output. The bound is the samples per clock that the busier AXI data
channel allows at one 32-byte beat per clock, that is the window's samples
over the beats of the busier channel. A scene that reaches at least 80% of its
bound is limited by the memory, and any other scene by the block.

The figures of ``perf_frame_*``, perf_throughput_4x, perf_occluded_4x and
perf_resident_4x, run on the default testbench of this release with the
runner of ``make test-top``, are listed in the following table (read and write in bytes
per sample, busy shares of the R and W channels, bank reads and writes, and
encoder occupancy, and ``none`` where the window has no AXI traffic). The
decoder was idle on every scene but perf_frame_planar_d32fs8, where it was
busy for 33% of the window.

===========================  =========  ============  ============  ============  =======  =====  =====  =========
Scene                        Samples    Read,         R, W busy     Bank reads,   Encoder  AXI    Limit  Limiting
                             per clock  write                       writes        busy     bound         unit
===========================  =========  ============  ============  ============  =======  =====  =====  =========
perf_frame_layers_d24s8      1.76       11.59, 5.29   63.6%, 29.0%  6.6%, 6.7%    97.6%    2.76   block  encoder
perf_frame_planar_d32fs8     11.53      0.64, 1.22    23.0%, 44.1%  20.2%, 21.4%  84.5%    26.16  block  encoder
perf_throughput_4x           6.17       2.84, 3.74    54.7%, 72.1%  10.0%, 10.4%  96.0%    8.56   block  encoder
perf_frame_mesh_d24s8        13.06      0.01, 1.00    0.2%, 40.8%   9.0%, 9.8%    52.1%    32.00  block  tag stage
perf_frame_occluders_d32fs8  10.62      0.24, 1.72    7.8%, 57.1%   7.8%, 8.4%    83.8%    18.61  block  encoder
perf_occluded_4x             7.75       0.21, 2.65    5.1%, 64.3%   7.9%, 8.6%    92.8%    12.06  block  encoder
perf_resident_4x             18.27      0, 0          0%, 0%        15.2%, 15.2%  0%       none   block  split
===========================  =========  ============  ============  ============  =======  =====  =====  =========

No scene is limited by the memory. The encoder and decoder take two lines per
clock and the write-back engine reads two lines per clock, which lifted
perf_frame_planar_d32fs8 from 5.41 to 11.53 samples per clock. On the cold
frames the encoder still holds a tile in 84% to 98% of the window, because a
raw tile leaves it at one beat per clock, the AXI write rate, and a tile waits
in its slot until its beats are out. perf_throughput_4x comes closest to its
bound (72%), with the AXI write channel 72.1% busy. On perf_frame_mesh_d24s8
and perf_resident_4x neither the memory nor the encoder is the limit: on the
mesh frame the depth-cache tag stage refuses descriptors, and on the resident
scene the queue heads wait for the split, as its known issue says.

The resident figure depends on the seed as much as on a change of one cycle in
the hit path. The testbench draws the shader latency (40 to 200 cycles), the
issue ready and the return choices from one random generator in every cycle,
so a quad that is issued a cycle earlier or later can receive a different
latency. Over the scene's own seed and seeds 1 to 7 (``--seed``), the previous
release gave 18.24 to 19.55 samples per clock (mean 18.87) and this release
gives 18.04 to 20.33 (mean 19.27). A difference of less than one sample per
clock on a single seed is therefore not a measured change of the design.

==============================================================================
11 Seed Sweep
==============================================================================

``make sweep`` runs the random and eviction-heavy scenes on seeds that no CI
scene uses, in every shipped build, outside ``make test`` and ``make ci``. It
takes the scenes mixed_random_2721, cache_eviction, evict_refetch_shader_depth,
shader_depth, fast_clear, fast_clear_evict, fast_clear_evicting,
fast_clear_resident and write_queue_full_evict, and seeds 9101 to 9120. The
seed replaces the scene's ``seed`` line, so it changes the random geometry, the
shader's depth and discard hash and the testbench's latencies and
backpressure. mixed_random_2722 and 2723 differ from 2721 only in their seed
line, so under the override they are the same scene and are left out.

Scenes whose surfaces exceed a build's MSAA ceiling are run with those
surfaces clamped to the ceiling (``--clamp-samples``), rather than kept as 1x
and 2x copies, so that one scene file serves every build. A clamped run keeps
the scene's geometry, formats and draw states and covers fewer samples per
pixel, and its verdict line names the surfaces it clamped. In the min build
every scene runs at 1x, in msaa2 at 2x or less, and in msaa4 cache_eviction,
fast_clear_evict and fast_clear_evicting run at 4x.

11.1 Runs
---------

The planned sweep is 900 runs (20 seeds, nine scenes, five builds), with
seeds 9101 to 9120, which no earlier run used, and the options that
``make sweep`` passes. It ran in two parts, both listed in the following
table. The first part ran on the design before the exact report queue, the
tile-table commit retry, the fill-buffer SECDED and the queue-word copy were
joined. The second part ran the remaining seeds on the design of this release,
with the five testbenches that its CI run had built.

=======  ===========  ========  ==========  ====  ========  =====  =====
Part     Build        Scenes    Seeds       Runs  Failures  Cause  Fix
=======  ===========  ========  ==========  ====  ========  =====  =====
first    min          all nine  9101-9104   36    0         none   none
first    layout       all nine  9101-9106   54    0         none   none
first    msaa2        all nine  9101-9104   36    0         none   none
first    msaa4        all nine  9101-9102   18    0         none   none
first    default      all nine  9101-9108   72    0         none   none
second   min          all nine  9105-9120   144   0         none   none
second   layout       all nine  9107-9120   126   0         none   none
second   msaa2        all nine  9105-9120   144   0         none   none
second   msaa4        all nine  9103-9120   162   0         none   none
second   default      all nine  9109-9120   108   0         none   none
=======  ===========  ========  ==========  ====  ========  =====  =====

All 900 runs passed. The second part took 48 minutes on the otherwise idle
8-core host, with two or three runs at a time per build. A run passes only
with a passing simulator verdict, no assertion failure, exact depth and
stencil surfaces, a clean issue order and cull check and the scene's required
cover points, so no run showed a wrong depth, a wrong quad result or a checker
assertion. No seed exposed a fault, so none was added to ``make test``.

In the min build on seeds 9101 and 9102, and in the layout build on seeds
9101 to 9106, cache_eviction ran in its earlier form, without the second
surface of section 11.2.

11.2 Read reordering in cache_eviction
--------------------------------------

cache_eviction must reach the cover point ``axi_read_reorder``, which counts
cycles in which read data of more than one ID is ready. In its earlier form
the scene drew only raw 8x D32F S8 tiles. A 16 KB build has a fill buffer of
40 lines, which is exactly one such tile, so two of its depth fills cannot be
in flight together and reordering needs another read, such as a tile-state
line read, to meet a depth fill. In the layout build the count was 2 to 11 on
seeds 9101 to 9106, and the earlier sweep of section 11.3 found it at 0 on
seeds 9004 and 9009, where the scene failed.

The scene now ends with a second surface at 8x D32F S8 with compression on,
drawn twice with a constant-depth rectangle of 8 by 8 tiles. The first pass
leaves compressed tiles, and the second refills them with short reads, so
several fills of different IDs can be in flight at once. The counts measured
with the new form are listed in the following table. It was not traced which
reads make up each count.

=======  ======================  ====================
Build    Seeds                   ``axi_read_reorder``
=======  ======================  ====================
layout   9004, 9009, 9101, 9102  34, 36, 43, 28
min      9103, 9104              486, 471
msaa2    9101 to 9104            608 to 986
msaa4    9101, 9102              1252, 1487
default  2001 (scene seed)       1290
default  9101 to 9108            604 to 1524
=======  ======================  ====================


11.3 Exact report queue
-----------------------

After the tag stage's held reports were replaced by the exact report queue,
the tag checker's ``a_held_entry_wait`` was removed with the condition it
watched, and the report checker took its place. The min build then ran
write_queue_full_evict, evict_refetch_shader_depth and mixed_random_2721 on
seeds 9001 and 9002 with the options of ``make sweep``, and all six runs
passed with no assertion. The runs of section 11.1 were made on the tag stage
that still gave up held reports, before the queue was joined.

The exact report queue was run in the min build on range_1x,
evict_refetch_shader_depth, report_queue_1x and hiz_conservative_depth,
which passed, and on cache_eviction, which ended with a passing verdict and
clean checks but one failure of the report checker's ``a_exact_offered`` at
cycle 2,193. The queue's output buffer was empty for one cycle while a
report waited in its RAM (the microarchitecture specification,
section 3.3, names the case), so the port dropped valid for that cycle.
No report was lost, and ``a_exact_queued`` did not fire in any run. The FIFO
wrapper now lets a push skip its RAM beside a RAM word in flight, so a word
held for a second cycle is always offered, which the FIFO checker's
``a_out_no_gap`` asserts. cache_eviction, report_queue_1x,
write_queue_full_evict, range_1x and evict_refetch_shader_depth then passed in
the min build with no checker failure.

In the default build the HiZ scenes, the occluder scenes, range_1x,
report_queue_1x, perf_latency, cache_eviction, evict_refetch_shader_depth,
write_queue_full_evict and the fast-clear eviction scenes ran with the queue
(``make test-top`` with those scenes), and no report checker assertion fired.
The cull ratios of the occluder-heavy scenes before and after the queue are
listed in the following table. The earlier figures are those of the release
before the change, measured by ``make test``.

=======================  ===============  ===============
Scene                    Before           After
=======================  ===============  ===============
perf_occluded_4x         508 of 510       508 of 510
hiz_occluders_order_4x   394 of 461       394 of 461
occluders_d32fs8_4x      252 of 312       256 of 312
All three                1,154 of 1,283   1,158 of 1,283
                         (89.9%)          (90.3%)
=======================  ===============  ===============

The lower bound of the reference model held in every run above.
hiz_conservative_depth and range_1x were run in the default and min builds
only.

11.4 Earlier runs
-----------------

An earlier sweep of five scenes (mixed_random_2721,
evict_refetch_shader_depth, cache_eviction, write_queue_full_evict and
fast_clear_evict) ran in the min and msaa2 builds on seeds 9001 to 9008
(80 runs). 36 runs failed, every one on the depth-cache tag checker's
``a_held_entry_wait``, which required that no packet wait 24 cycles for an
entry that only exact range reports hold. No run showed a wrong depth or a
wrong quad result. The check also counted waits that a held report cannot
end (for the packet's sequence tags, with a free entry already registered
for the packet, and for entries kept by a fault record, a poison request or a
successor), and it was narrowed to the condition that the tag stage's release
waits on. After that, min ran mixed_random_2721, evict_refetch_shader_depth
and write_queue_full_evict on seeds 9001 and 9008 and all six runs passed.
The other failing runs were not run again.

A sweep before that, with the same five scenes, covered 124 runs (min seeds
9001 to 9006, layout 9001 to 9009, msaa2, msaa4 and default 9001 to 9003, and
the other four scenes on default seed 9001). Every D24S8 scene at 1x in the
min and layout builds, and evict_refetch_shader_depth and
write_queue_full_evict at 2x in msaa2, hung after 100 to 180 packets with
nothing outstanding on any port, because every free tag entry held an unsent
exact range report while HiZ could take reports only through the lookup stage
that the waiting packet held. The tag stage then gave up a held report after
16 cycles, which the exact report queue of section 11.3 has since replaced. The same run found the cache_eviction cover miss of section 11.2.

==============================================================================
12 Planted Faults
==============================================================================

A planted fault is a deliberate test bug, one line of RTL changed by one
operator from a fixed list. It is applied to a copy of the repository, never
to the product, and run against one single test of its unit. The rows are kept
in ``dv/mutants/mutants.tsv`` with the old and new text of the line, the
killing test, whether the row runs in CI and any waiver. ``scripts/mutants.py
draw`` picks the lines with shuf, half of them in control logic, and only
appends rows. A row leaves the table only when it does not build or its line
is gone. ``make mutant-<id>`` runs one row, and ``make mutants-ci`` runs every
row that has joined.

A fault is killed when its test fails, and a stop on the testbench's cycle
watchdog counts as a failure. A build error or a wall-clock time-out is not a
kill. A row joins CI once its unit's own tests pass and its test kills it. A
survivor gets a new test, or is waived with its reason when it cannot change
an output, and at most two rows are waived.

12.1 Rows per unit
------------------

Each unit holds rows in proportion to its size. Size is counted as logic lines
(lines of the unit's file list that are neither blank nor comment, checkers
excluded) and as mutable lines (lines that an operator of the list can change).
The table holds 46 rows, which are shared out as in the following table. The
sizes were counted on this release's RTL.

=======  ===========  =======  ====  ======  ======
Unit     Logic lines  Mutable  Rows  Joined  Waived
=======  ===========  =======  ====  ======  ======
order    2,083        334      3     3       0
mem      2,031        296      4     4       0
ttab     3,540        487      6     6       0
pix      3,231        536      6     6       0
front    1,337        184      5     5       0
ctrl     926          155      2     2       0
cache    5,710        1,064    8     7       0
hiz      2,835        443      5     5       0
codec    2,454        401      7     5       2
total    24,147       3,900    46    43      2
=======  ===========  =======  ====  ======  ======

Row 78 of the depth cache has not joined, because no test kills it yet. The
two codec waivers (rows 49 and 76) are argued as equivalent, not proved with
eqy. At 46 rows for 3,900 mutable lines the depth cache's share is 12.5 rows
and the tile table's 5.7, so the depth cache holds fewer rows than its size
gives. No rows were drawn in this release.

12.2 Rows run in this release
-----------------------------

The rows in the following table were run in this release, each on a fresh
copy. Rows 28 to 30 were run against the one test in the table, and the codec
rows against the runs 8:1, 2:3 and 8:2 in that order until one failed. The CPU
time is that of the killing test's make
command in the copy, which builds the unit testbench through the shared
compiler cache and runs it, as ``make mutant-<id>`` does after its lint step.
It was measured on the shared 8-core host under load. The other rows were not
run again. On the unchanged RTL the same runs pass: ``make unit-cache
CACHE_BUILDS=64 CACHE_SMALL= CACHE_RUNS='lockpool:1 raw:1 evict:1'`` and
``make unit-codec`` (runs 8:1, 8:2 and 2:3). ``make mutant-53`` and ``make
mutant-29`` then passed (fault killed) in 17 and 45 CPU seconds, with the
compiler cache already holding the mutated objects, so the table's figures are
the cost of a first run.

===  =====  ===========================  =======================================  ======
Id   Unit   Killing test                 Failure seen                             CPU s
===  =====  ===========================  =======================================  ======
28   cache  ``CACHE_RUNS=raw:1``         checker ``a_fill_complete``              306
29   cache  ``CACHE_RUNS=lockpool:1``    checker ``a_pool_room``, lock granted    283
                                         to a full pool
30   cache  ``CACHE_RUNS=evict:1``       testbench cycle watchdog                 243
52   codec  ``UNIT_CODEC_RUNS=8:1``      checker ``a_full_is_busy``               79
53   codec  ``UNIT_CODEC_RUNS=8:1``      round trips of 4:1 and 2:1 tiles         72
                                         rejected by the decoder
===  =====  ===========================  =======================================  ======

Row 49 (the decoder's input-stage load enable widened from a take to any cycle
without a raw block) survived ``UNIT_CODEC_RUNS=8:1``, ``2:3`` and ``8:2``
again with the runner of section 12.3, and keeps its waiver. It is equivalent
by reasoning, not proved with eqy, because the input-stage registers are read
only in the cycle after a take. Rows 44, 48, 50 and 51 were killed under the
earlier codec runner, which failed a run only on a simulator error exit, a
missing throughput line or a failed reference check. The present runner fails
a run in each of those cases, so they were not run again.

The depth-cache runs that ``scripts/mutants.py pick`` tries leave out
``lockpool`` and ``queueflip``, so ``pick`` cannot find the killing run of
row 29. The ``lockpool`` run fills the lock pool of one early port and then offers one more locked
read, and the checker fails it on the first grant into the full pool.

12.3 Codec unit runner
----------------------

Row 53 first survived every codec run, although the simulator reported 768
failed checks. The runner of ``make unit-codec`` took a run as passed when the
simulator printed its throughput lines, whatever its check count. Each run now
requires ``N passed, 0 failed`` from both the simulator and the reference
check, the simulator ends with an error on any failed check, and every run
prints one verdict line (``RESULT PASS codec.msaa8.seed1``).

Each run prints a second verdict for the rates (``codec_rate.msaa8.seed1``),
so that a missed rate cannot hide a wrong result or the reverse. The one-plane
and raw rate runs stream tiles at the sample ceiling back to back with no
backpressure. The encoder's run streams its tiles six times over, so that its
eight tile slots cannot take the whole run at the input rate. The encoder's
rate is the raw lines it took over the cycles from its first to its last
input transfer, against two lines per clock or, where lower, the rate at
which its output side writes the tiles at one beat per clock (a tile needs the
larger of its input transfers and its output beats in cycles). The runner
prints which bound applies. The output bound was added because a raw tile
writes two beats per line and the memory's write channel takes one beat per
clock, so no encoder can take raw tiles at two lines per clock for longer
than its buffers last. The earlier bound of two lines per clock on the raw run
could only be met by a run shorter than the buffers. The
decoder's rate is the raw lines it wrote over the cycles from its first to its
last output transfer, against two lines per clock or, where lower, the rate at
which its block beats arrive at one per clock (a tile needs the larger of its
block beats and half its lines in cycles). The verdict fails when either rate
is below its bound, and the simulator prints ``RATE MISSED`` with the run's
name. The decoder is also timed alone on the planar D16 and D24S8 blocks of
each sample count below the ceiling, back to back (``decoder 1x blocks
rate``), because short blocks are where a setup per block would leave gaps.
Its bound is the sum over the blocks of the larger of block beats and
transfers. Tiles that encode raw are left out of that run, because the depth
cache sends only blocks to the decoder. A decoder window ends with the cycle
of its last transfer, which the runner had read one clock edge too early, so
decoder rates measured before this was fixed counted one cycle too few. Because the rate verdicts are known issues, ``scripts/mutants.py`` takes
a run whose only failing verdicts are listed in ``dv/known_issues.tsv`` as a
survivor, as the test runner does, so that a planted fault is killed only by
a verdict that passes without it. Row 65 was killed by
``codec.msaa8.seed1`` (``make mutant-65``, 60 s).

With that runner the encoder's double-error check failed at 8x on seeds 1 and
2 and at 2x on seed 3. The fault was in the testbench. The encoder has four
buffer slots, but the injection chose among three branches, so a tile taken
into slot 3 had its word flipped in slot 2, away from the tile under test.
With the flip in the right slot the RTL flags the tile. Every slot now has
its own branch, and a slot without one stops the simulation. The check
requires the error flag on every output beat from the first beat of the
flipped row on, a row holding one transfer of four beats. It
also counts the reads of that word in the tile's slot after the flip and
fails when there are none, so a flip made after the encoder's last read of
the word cannot pass. The top-level injection task had the same three branches and was fixed
in the same way. The double-error check runs in every default run.
