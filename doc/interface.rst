==============================================================================
Willemite-HiZ Interface Specification
==============================================================================

.. contents::
   :local:
   :depth: 1

==============================================================================
1 Overview
==============================================================================

Willemite-HiZ is the depth and stencil back end of a GPU core. It takes coarse
8x8-pixel tile packets from the rasterizer, tests each covered sample against
the depth and stencil buffer, sends the surviving 2x2-pixel quads to the shader
array, applies the late test to the results that return out of order, and
reports the final coverage of each issued quad to the color back end in
primitive order. Depth and stencil are held in memory as 8x8 tiles and cached
on chip. A corrupted tile is poisoned, reported and kept from affecting any
other tile.

This document specifies everything that can be observed at the ports and
registers. The testbench and the reference model are written from it without
reference to the RTL.

1.1 Release status
------------------

Every feature specified here is built in this release. Where a behavior is
not yet met, the README lists it as a known issue.

1.2 Build parameters
--------------------

The block has four parameters that are tested across their range. They are
read back in the BUILD register (section 11.4).

================  =================  ========  =========================
Parameter         Legal values       Default   Effect
================  =================  ========  =========================
MSAA_MAX          1, 2, 4, 8         8         Highest sample count
QUADS_IN_FLIGHT   64, 128, 256, 512  512       Late slots, packet store
DCACHE_KB         16, 32, 64         64        Depth cache size
HIZ_ENTRIES       1024, 2048, 4096   4096      HiZ cache tiles
================  =================  ========  =========================

Two sizes follow from QUADS_IN_FLIGHT and are visible at the ports. The order
ring holds ``2 * QUADS_IN_FLIGHT`` quads, which is the sequence-tag space, and
at most QUADS_IN_FLIGHT quads are outstanding at the shader.

==============================================================================
2 Clock, Reset and Handshakes
==============================================================================

2.1 Clock and reset
-------------------

The block has one clock (``clk``, 450 MHz target) and one reset (``rst_n``,
active low). All ports, including APB, are synchronous to ``clk``. Because
there is only one clock domain, a reset of one domain is a reset of the whole
block.

``rst_n`` is asserted asynchronously and is released through a three-flop
synchronizer inside the block. Internal reset ends at the third rising edge
of ``clk`` at which ``rst_n`` is sampled high, and the block is out of reset
from the cycle that follows. APB is ready in that first cycle. A stream
transfer offered in that cycle is held by its source until the block accepts
it, and is then processed normally.

The following rules hold from the assertion of ``rst_n`` until internal reset
ends.

* No port accepts a transfer: ``rast_pkt_ready``, ``shd_return_ready``,
  ``m_axi_bready``, ``m_axi_rready`` and ``apb_pready`` are 0.
* No port offers a transfer: ``shd_issue_valid``, ``cbe_valid``,
  ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_arvalid`` are 0.
* ``irq`` is 0.

When reset ends, the caches (depth, HiZ, tile table) and queues are empty,
the registers hold their reset values and the draw-state and surface
tables, active and staging, are zero. No state survives a reset. Dirty data in
the caches at the time of the reset is lost, and memory is not touched by the
reset.

2.2 Reset in mid-traffic
------------------------

A reset abandons all transactions in flight at all ports.

* AXI transactions that were issued and not completed are forgotten. The block
  does not complete their write data and will not accept their responses. The
  system must reset the memory (the interconnect and the slave) together with
  the block, and must not release the block from reset while a response to a
  transaction issued before the reset can still arrive.
* Quads issued to the shader before the reset are forgotten. A return of one
  of their tags after reset is a bad return (section 12.5), and it does not
  complete a quad issued after the reset with the same ring tag. The shader
  tag holds a 2-bit epoch (section 8.4) that steps once at the end of every
  reset, so this holds for quads issued 1, 2 or 3 resets apart. Returns of
  quads issued a multiple of 4 resets apart cannot be told apart, so the
  system must not return a quad that was issued 4 or more resets earlier.
* An APB transfer in progress is abandoned with no effect.
* Packets accepted from the rasterizer and quads not yet reported to the color
  back end are lost.

2.3 Streams
-----------

The stream ports use a valid/ready handshake. A transfer takes place in a
cycle in which valid and ready are both 1. While valid is 1 and ready is 0,
the source holds valid and the whole payload stable. The block never makes
valid depend on ready. The block requires the same behavior from the
testbench models that drive its inputs.

The shader and color back end ports carry up to two quads per transfer in two
lanes, with a lane-valid mask. Lane 0 holds the quad that is older in the
order given for each port, and both valid lanes move in one transfer. A mask
with lane 1 valid and lane 0 invalid is never driven by the block. On the
shader return port any mask is allowed, including lane 1 alone. A transfer
whose mask is zero carries no quad. In a packed lane array lane 0 occupies the
low bits. Lane ``i`` of ``shd_issue_quad`` is bits ``[76*i+75 : 76*i]``.

==============================================================================
3 Ports
==============================================================================

3.1 Clock, reset and interrupt
------------------------------

The global signals are listed in the following table.

========  =====  =====  ================================================
Port      Dir    Width  Description
========  =====  =====  ================================================
clk       In     1      Clock
rst_n     In     1      Asynchronous reset, active low
irq       Out    1      Level interrupt (section 11.2)
========  =====  =====  ================================================

3.2 Rasterizer input
--------------------

The rasterizer stream carries one packet per transfer. It is listed in the
following table. The packet format is given in section 4.

==============  =====  =====  ==========================================
Port            Dir    Width  Description
==============  =====  =====  ==========================================
rast_pkt_valid  In     1      Packet valid
rast_pkt_ready  Out    1      Packet accepted
rast_pkt        In     744    ``wz_raster_pkt_t``
==============  =====  =====  ==========================================

``rast_pkt_ready`` is 0 while a flush runs (section 13.1), while an accepted
draw-state or surface commit holds the port (section 4.4), while the packet
store is full, and whenever the pipeline behind the port is stalled.

3.3 Shader issue
----------------

The shader issue stream carries up to two quads per transfer. It is listed in
the following table. The quad format is given in section 8.1.

====================  =====  =====  ====================================
Port                  Dir    Width  Description
====================  =====  =====  ====================================
shd_issue_valid       Out    1      Transfer valid
shd_issue_ready       In     1      Transfer accepted
shd_issue_lane_valid  Out    2      Lane valid mask
shd_issue_quad        Out    152    Two ``wz_shader_issue_t``
====================  =====  =====  ====================================

3.4 Shader return
-----------------

The shader return stream carries up to two results per transfer. It is listed
in the following table. The result format is given in section 8.2.

=====================  =====  =====  ===================================
Port                   Dir    Width  Description
=====================  =====  =====  ===================================
shd_return_valid       In     1      Transfer valid
shd_return_ready       Out    1      1 in every cycle outside reset
shd_return_lane_valid  In     2      Lane valid mask, any value
shd_return_quad        In     288    Two ``wz_shader_return_t``
=====================  =====  =====  ===================================

3.5 Color back end
------------------

The color back end stream carries up to two quad reports per transfer. It is
listed in the following table. The report format is given in section 8.3.

==============  =====  =====  ==========================================
Port            Dir    Width  Description
==============  =====  =====  ==========================================
cbe_valid       Out    1      Transfer valid
cbe_ready       In     1      Transfer accepted
cbe_lane_valid  Out    2      Lane valid mask
cbe_quad        Out    88     Two ``wz_cbe_quad_t``
==============  =====  =====  ==========================================

3.6 AXI4 master
---------------

The memory port is one AXI4 master with 40-bit addresses, 256-bit data and
6-bit IDs. Its signals are listed in the following table. The behavior is
given in section 10.

=================  =====  =====  ================================================
Port               Dir    Width  Value or use
=================  =====  =====  ================================================
m_axi_awid         Out    6      Requester ID (section 10.2)
m_axi_awaddr       Out    40     Byte address of the first beat
m_axi_awlen        Out    8      Beats minus one, at most 15
m_axi_awsize       Out    3      Always 3'b101 (32 bytes)
m_axi_awburst      Out    2      Always 2'b01 (INCR)
m_axi_awlock       Out    1      Always 0
m_axi_awcache      Out    4      Always 4'b0011
m_axi_awprot       Out    3      Always 3'b000
m_axi_awqos        Out    4      Always 4'b0000
m_axi_awvalid      Out    1
m_axi_awready      In     1
m_axi_wdata        Out    256
m_axi_wstrb        Out    32     Byte strobes (section 10.4)
m_axi_wlast        Out    1
m_axi_wvalid       Out    1
m_axi_wready       In     1
m_axi_bid          In     6
m_axi_bresp        In     2      OKAY, SLVERR or DECERR (EXOKAY is treated as OKAY)
m_axi_bvalid       In     1
m_axi_bready       Out    1
m_axi_arid         Out    6      Requester ID (section 10.2)
m_axi_araddr       Out    40     Byte address of the first beat
m_axi_arlen        Out    8      Beats minus one, at most 15
m_axi_arsize       Out    3      Always 3'b101
m_axi_arburst      Out    2      Always 2'b01
m_axi_arlock       Out    1      Always 0
m_axi_arcache      Out    4      Always 4'b0011
m_axi_arprot       Out    3      Always 3'b000
m_axi_arqos        Out    4      Always 4'b0000
m_axi_arvalid      Out    1
m_axi_arready      In     1
m_axi_rid          In     6
m_axi_rdata        In     256
m_axi_rresp        In     2      Per beat
m_axi_rlast        In     1
m_axi_rvalid       In     1
m_axi_rready       Out    1
=================  =====  =====  ================================================

3.7 APB4 slave
--------------

The register port is an APB4 slave with 12-bit byte addresses and 32-bit data.
Its signals are listed in the following table. The register map is given in
section 11.

============  =====  =====  ================================================
Port          Dir    Width  Description
============  =====  =====  ================================================
apb_psel      In     1
apb_penable   In     1
apb_pwrite    In     1
apb_paddr     In     12     Byte address, bits [1:0] must be 0
apb_pwdata    In     32
apb_pstrb     In     4      Byte strobes, honoured on RW registers
apb_pprot     In     3      Ignored
apb_prdata    Out    32
apb_pready    Out    1      1 outside reset (no wait states)
apb_pslverr   Out    1      Error response (section 11.1)
============  =====  =====  ================================================

==============================================================================
4 Rasterizer Packets
==============================================================================

4.1 Packet layout
-----------------

A rasterizer packet is either a tile packet or an event packet, selected by
``is_event``. Both halves are always present in the 744-bit word. The half
that ``is_event`` does not select is ignored. The bit positions of all
fields are given in the following table, with bit 743 the most significant.

=========================  ==========  =====  ============================================
Field                      Bits        Width  Content
=========================  ==========  =====  ============================================
is_event                   743         1      1 for an event packet, 0 for a tile packet
tile.tile_x                742:731     12     Tile column, unsigned
tile.tile_y                730:719     12     Tile row, unsigned
tile.draw_idx              718:715     4      Active draw-state index
tile.back_facing           714         1      Selects the back stencil state
tile.coverage              713:202     512    Sample coverage, bit ``8*p + s`` (section 5.1)
tile.plane_a               201:166     36     Plane constant A, signed (section 6.1)
tile.plane_b               165:134     32     Plane slope B in x, signed
tile.plane_c               133:102     32     Plane slope C in y, signed
tile.z_vertex_min          101:69      33     Vertex depth minimum, unsigned zfix
tile.z_vertex_max          68:36       33     Vertex depth maximum, unsigned zfix
event_pkt.code             35:33       3      Event code (section 4.3)
event_pkt.flag             32          1      Event flag
event_pkt.arg              31:0        32     Event argument
=========================  ==========  =====  ============================================

Coverage bit ``8*p + s`` of the tile packet is packet bit ``202 + 8*p + s``,
where ``p`` is the Morton pixel index and ``s`` the sample number.

4.2 Tile packets
----------------

A tile packet describes one primitive's coverage of one tile. The rasterizer
must keep the following rules. The block does not check them, and a packet
that breaks one has an undefined result for its own tile.

* Coverage bits of samples at or above the surface's sample count are 0.
* The tile lies inside the surface (``tile_x < 2^tiles_x_log2`` and
  ``tile_y < 2^tiles_y_log2``).
* For every covered sample, the exact plane value (section 6.2) before
  clamping lies in ``[z_vertex_min, z_vertex_max]``, and
  ``z_vertex_min <= z_vertex_max <= 2^32``.
* ``draw_idx`` names a draw state whose surface has a legal format and a
  sample count no higher than MSAA_MAX.

A tile packet with no covered sample is dropped at the input. It takes no
sequence tag and has no effect.

The surface of a packet is the ``surface`` field of its draw state, as the
draw state stood when the packet was accepted. Packets are processed in the
order they are accepted, which is primitive order.

4.3 Event packets
-----------------

Event packets carry the commands that must be ordered with the draws, because
an APB write is not ordered with the rasterizer stream. Each event takes effect
at its position in the stream. The event codes are listed in the following
table.

====  ================  =========  ===========================================
Code  Name              Argument   Effect
====  ================  =========  ===========================================
0     EVT_NOP           unused     None
1     EVT_DRAW_COMMIT   [3:0]      Copies draw-state staging entry ``i`` into
                                   the active table (section 4.4)
2     EVT_SURF_COMMIT   [1:0]      Copies surface staging entry ``i`` into the
                                   active table (section 4.4)
3     EVT_QUERY_BEGIN   [2:0]      Starts occlusion query slot ``s`` when it
                                   retires (section 11.6)
4     EVT_QUERY_END     [2:0]      Ends occlusion query slot ``s`` when it
                                   retires
5     EVT_FAST_CLEAR    [1:0]      Fast clear of surface ``i`` (section 9.8)
6     EVT_FENCE         [31:0]     Writes the argument to the FENCE register
                                   when it retires. With ``flag = 1`` it also
                                   sets IRQ_STATUS.FENCE.
7     reserved          unused     None
====  ================  =========  ===========================================

Argument bits above the listed field are ignored, and ``flag`` is ignored by
every event except the fence. A query begin, query end, fast clear or fence
takes one sequence tag and retires in tag order with the quads around it
(section 8.4). It is therefore complete only when all quads of earlier
packets has been reported to the color back end.

4.4 Commits
-----------

Software writes a staging copy of a draw state or surface over APB (section
11.7) and then sends a commit event. The commit event is accepted at once
and then holds the port, with ``rast_pkt_ready`` at 0, until nothing in flight
uses the old entry. The staging entry is then copied and the port released.

* A draw-state commit of index ``i`` waits until no quad of a packet with
  ``draw_idx = i`` is in flight. A quad is in flight until the early test kills
  it or its report is offered to the color back end.
* A surface commit of index ``i`` waits until no quad in flight uses a draw
  state whose surface is ``i``. It then writes back the dirty depth tiles of
  surface ``i``, the dirty tile-table lines and the dirty HiZ lines of that
  surface, and invalidates all of them. The write-back
  uses the old entry's addresses and format. Only when the write-back and the
  invalidation are done is the staging entry copied and the port released. A line whose write-back fails is written again to its own address
  before the copy (section 12.3), and no line of the old entry serves the new
  one.

The commit copies what the staging entry holds in the cycle the copy takes
effect. The copy takes effect after the wait, and an APB write to the staging
entry during the wait is therefore included. Packets after the commit use the
new entry.

A surface commit replaces the surface. Tiles of the new entry whose state is
cleared read as the new entry's clear value. Software that keeps a surface's
contents across a commit must therefore leave its clear value unchanged.

==============================================================================
5 Geometry and Sample Positions
==============================================================================

5.1 Tiles, quads and pixels
---------------------------

A tile is 8x8 pixels and holds 16 quads of 2x2 pixels. Pixels inside a tile
are numbered in Morton order, ``p = {y[2], x[2], y[1], x[1], y[0], x[0]}``,
where ``x`` and ``y`` are the pixel column and row in the tile. The quad index
is ``p[5:2]`` and the pixel within the quad is ``p[1:0]`` (0 top left, 1 top
right, 2 bottom left, 3 bottom right). The Morton index of each pixel is
shown in the following table, with ``x`` across and ``y`` down.

=====  ===  ===  ===  ===  ===  ===  ===  ===
y/x    0    1    2    3    4    5    6    7
=====  ===  ===  ===  ===  ===  ===  ===  ===
0      0    1    4    5    16   17   20   21
1      2    3    6    7    18   19   22   23
2      8    9    12   13   24   25   28   29
3      10   11   14   15   26   27   30   31
4      32   33   36   37   48   49   52   53
5      34   35   38   39   50   51   54   55
6      40   41   44   45   56   57   60   61
7      42   43   46   47   58   59   62   63
=====  ===  ===  ===  ===  ===  ===  ===  ===

Tile coverage is 512 bits, bit ``8*p + s`` for sample ``s`` of pixel ``p``.
Quad coverage is 32 bits, bit ``8*k + s`` for sample ``s`` of pixel ``k`` of
the quad. Bits of samples at or above the sample count are 0 in all
coverage fields that the block drives.

5.2 Sample positions
--------------------

Sample positions are the standard patterns on a 1/16-pixel grid, measured from
the top-left corner of the pixel. They are listed in the following table in
sample order.

=======  ============================================================
Samples  Positions (sx, sy) of samples 0, 1, ...
=======  ============================================================
1        (8, 8)
2        (12, 12) (4, 4)
4        (6, 2) (14, 6) (2, 10) (10, 14)
8        (9, 5) (7, 11) (13, 9) (5, 3) (3, 13) (1, 7) (11, 15) (15, 1)
=======  ============================================================

The position of sample ``s`` of the pixel at column ``px`` and row ``py`` of
a tile is ``x = 16*px + sx``, ``y = 16*py + sy`` in 1/16-pixel units from the
tile's top-left corner, and ``0 <= x, y <= 127``.

==============================================================================
6 Depth Arithmetic
==============================================================================

6.1 Plane and range fields
--------------------------

The depth plane fields are two's-complement fixed-point values with 32
fractional bits. Their widths are listed in the following table.

================  =====  ===========  ======================================
Field             Bits   Fraction     Meaning
================  =====  ===========  ======================================
plane_a           36     32           Depth at the tile's top-left corner
plane_b           32     32           Depth change per 1/16 pixel in x
plane_c           32     32           Depth change per 1/16 pixel in y
z_vertex_min/max  33     32           Unsigned, in ``[0, 2^32]``
================  =====  ===========  ======================================

The value ``2^32`` of a 33-bit unsigned field (a zfix value) is depth 1.0.

6.2 Interpolation and rounding
------------------------------

The depth of a sample at position ``(x, y)`` is evaluated exactly, with no
intermediate rounding:

::

   zi = A + B*x + C*y                      (signed integer)
   v  = min(max(zi, 0), 2^32)              (33-bit zfix)

The only rounding is the conversion of ``v`` into the surface format. It is
defined in the following table.

======  ====================================  ==================================
Format  Stored depth ``d``                    Rounding
======  ====================================  ==================================
D16     ``(v * 65535 + 2^31) >> 32``          Half up, result 0 to 65535
D24S8   ``(v * (2^24 - 1) + 2^31) >> 32``     Half up, result 0 to 2^24 - 1
D32F    float32 of ``v / 2^32``               Nearest even, 1.0 is 0x3F800000
======  ====================================  ==================================

For D32F, ``v = 0`` gives 0x00000000. The early and late tests use the same
evaluation. An interpolated depth is therefore identical bit for bit in both.
Some conversions are listed in the following table.

==============  ========  ==========  ============
``v``           D16       D24S8       D32F
==============  ========  ==========  ============
0               0x0000    0x000000    0x00000000
1               0x0000    0x000000    0x2F800000
2^31            0x8000    0x800000    0x3F000000
2^32 - 1        0xFFFF    0xFFFFFF    0x3F800000
2^32            0xFFFF    0xFFFFFF    0x3F800000
==============  ========  ==========  ============

6.3 Stored formats
------------------

The stored sample words are listed in the following table.

=========  ==========  ===========================================================
Format     Bits        Layout
=========  ==========  ===========================================================
D16        16          Depth ``d``, no stencil
D24S8      32          Depth ``d`` in [31:8], stencil in [7:0]
D32F S8    32 + 8      Float depth in the depth plane, 8-bit stencil in a separate
                       stencil plane (section 9.3)
=========  ==========  ===========================================================

Depth compares are unsigned integer compares of the stored format value (the
24-bit depth for D24S8, the float bits for D32F). D32F values are never
negative, because all written values are clamped to ``[0, 1]`` and -0.0 is
written as +0.0. A surface of format D16 has no stencil. Its stencil test is
always off and its stencil state is ignored.

6.4 Shader depth
----------------

Shader depth is used only for a draw whose shader writes depth. It is one
float32 per pixel and applies to every covered sample of the pixel. Before the
late test it is processed in the following order.

1. A NaN is replaced by ``viewport_min`` and counted in COUNTER 7.
2. -0.0 becomes +0.0.
3. A value below ``viewport_min`` or above ``viewport_max`` (infinities
   included) is clamped to the nearer limit and counted in COUNTER 6.
4. For D16 and D24S8 the value ``f`` is converted to
   ``floor(f * (2^n - 1) + 1/2)`` with ``n`` = 16 or 24, computed exactly. For
   D32F the float bits are kept.

The viewport limits are float32 values of the draw state with
``0 <= viewport_min <= viewport_max <= 1``. Each clamp or NaN is counted once
per pixel that has a covered sample when the quad enters the late test,
whether or not the pixel is discarded.

With conservative depth GREATER_EQUAL the shader must return, for each pixel,
a depth at or above the interpolated depth of every covered sample of the
pixel, and with LESS_EQUAL at or below it. The promise is kept when the
returned value keeps it, or when the value after the processing above keeps
it against the interpolated format value. A draw whose shader breaks the
promise leaves the HiZ records, and so the result for the tiles it covers,
undefined.

==============================================================================
7 Depth and Stencil Test
==============================================================================

7.1 Draw state
--------------

A tile packet is tested under its active draw state. The draw state holds
the surface index, depth test and write enables, the compare function,
reverse-Z, front and back stencil state, depth-bounds enable and limits, the
viewport range, the conservative-depth mode, the shader flags (writes depth,
discards, writes storage) and the early-test override. Its register layout is
given in section 11.7. The compare functions and stencil operations are
encoded as listed in the following table.

====  ==========  ==========
Code  Compare     Stencil op
====  ==========  ==========
0     NEVER       KEEP
1     LESS        ZERO
2     EQUAL       REPLACE
3     LEQUAL      INCR_SAT
4     GREATER     DECR_SAT
5     NOTEQUAL    INVERT
6     GEQUAL      INCR_WRAP
7     ALWAYS      DECR_WRAP
====  ==========  ==========

The depth test passes when ``incoming FUNC stored``. With reverse-Z set,
LESS and GREATER are exchanged and LEQUAL and GEQUAL are exchanged, in the
depth test, in the test-mode resolution and in the HiZ rules. A disabled
depth test behaves as ALWAYS with no depth write. Depth is written only when
both the depth test and depth write are enabled.

The stencil test passes when ``(ref & read_mask) FUNC (stored & read_mask)``.
A stencil operation writes
``(stored & ~write_mask) | (result & write_mask)``, where REPLACE gives the
reference value and the saturating and wrapping operations work on 8 bits.
A packet with ``back_facing = 1`` uses the back stencil state.

The depth-bounds test compares the stored depth, not the incoming one. It
passes when ``bounds_min <= stored <= bounds_max``. The limits are
right-aligned format values (D16 in [15:0], D24 in [23:0], D32F float bits).

7.2 Per-sample order
--------------------

Each covered sample is tested in the order given in the following table. A
sample survives when it reaches the last row.

=====  ===============================  =========================================
Step   Condition                        Outcome
=====  ===============================  =========================================
1      Bounds enabled and bounds fail   Sample killed, no depth or stencil write
2      Stencil test fails               Fail op applied, sample killed
3      Depth test fails                 Depth-fail op applied, sample killed
4      Both pass                        Pass op applied, depth written if enabled
=====  ===============================  =========================================

With the stencil test off, steps 2 to 4 apply no stencil operation.

7.3 Test modes
--------------

Each draw state resolves to one of three test modes, as shown in the following
table. The first matching row applies. "Culling direction" means conservative
depth GREATER_EQUAL with LESS or LEQUAL, or LESS_EQUAL with GREATER or GEQUAL,
after the reverse-Z exchange. For NEVER, EQUAL, NOTEQUAL and ALWAYS no
conservative-depth mode is in the culling direction.

===  =========================================  ============  ===================================  ================================
Row  Shader behavior                            Mode          Early test                           Late test
===  =========================================  ============  ===================================  ================================
1    Writes storage, no early override          LATE          None, all covered samples survive    Full test with update
2    Writes depth, culling direction            EARLY_REJECT  Safe reject only, no update          Full test with update
3    Writes depth, other direction or off       LATE          None, all covered samples survive    Full test with update
4    Discards, no depth write                   EARLY_REJECT  Safe reject only, no update          Full test with update
5    Otherwise                                  EARLY         Full test with update                None
===  =========================================  ============  ===================================  ================================

The early test of an EARLY_REJECT draw (a safe reject) writes nothing. It
kills a sample that fails the bounds test and, when no stencil write can be
lost, a sample that fails the stencil or the depth test. No stencil write can
be lost when the stencil test is off, the stencil write mask is 0, or both the
fail and depth-fail operations are KEEP. HiZ culling also depends on the mode
(section 9.5).

The late test uses shader depth only when the draw state's shader writes
depth. Otherwise it uses the interpolated depth of section 6.2. The shader's
discard mask is applied only in the late test. A discarded pixel's samples
are removed from the coverage before any test and write nothing. For a quad
of an EARLY draw, the returned depth and discard mask are ignored.

A quad whose coverage is empty after the early test is killed. It is not
issued and produces nothing at the color back end.

==============================================================================
8 Shader and Color Back End
==============================================================================

8.1 Shader issue
----------------

Each issued quad carries the fields listed in the following table, with bit
75 the most significant.

==========  =====  =====  ==================================================
Field       Bits   Width  Content
==========  =====  =====  ==================================================
tag         75:64  12     Shader tag (section 8.4)
tile_x      63:52  12     Tile column
tile_y      51:40  12     Tile row
quad_idx    39:36  4      Quad index in the tile (section 5.1)
draw_idx    35:32  4      Draw-state index
coverage    31:0   32     Surviving coverage after the early test
==========  =====  =====  ==================================================

Quads are issued in the order they leave the early test, and lane 0 left it
first. Quads of one tile are issued in primitive order. Quads of different
tiles can be issued out of primitive order. An issued quad always has a
non-empty coverage. At most QUADS_IN_FLIGHT quads are outstanding at the
shader.

8.2 Shader return
-----------------

Each returned result carries the fields listed in the following table, with
bit 143 the most significant.

==========  =======  =====  ================================================
Field       Bits     Width  Content
==========  =======  =====  ================================================
tag         143:132  12     Shader tag of the issued quad
depth       131:4    128    float32 depth of pixel ``k`` in bits
                            ``[32*k+35 : 32*k+4]`` of the result
discard     3:0      4      Bit ``k`` discards pixel ``k`` of the quad
==========  =======  =====  ================================================

Results can return in any order and with any latency. The block accepts a
return in any cycle outside reset. Lane 0 of a transfer is processed before
lane 1. A return whose tag is not outstanding, including a second return of
the same tag, is a bad return (section 12.5).

8.3 Color back end
------------------

Each report carries the fields listed in the following table, with bit 43 the
most significant.

==========  =====  =====  ==================================================
Field       Bits   Width  Content
==========  =====  =====  ==================================================
tag         43:34  10     Tag of the issued quad
coverage    33:2   32     Final coverage
poisoned    1      1      The quad's tile is poisoned (section 12.2)
aborted     0      1      Reported by an abort in discard mode (section 13.2)
==========  =====  =====  ==================================================

Each issued quad is reported exactly once, in primitive order. A quad whose
final coverage is empty is still reported. Quads killed before issue produce
nothing. The final coverage of a quad without a late test is its issued
coverage. The final coverage of a quad with a late test is the set of its
issued samples that are not discarded and survive the late test.

8.4 Sequence tags
-----------------

Tags are allocated in primitive order from a ring of ``2 * QUADS_IN_FLIGHT``
entries. Each tile packet that is not culled takes one tag for each quad with
a covered sample, in ascending quad index, and so does a provisionally culled
packet (section 9.5). Each query, fast-clear and fence
event takes one tag. Tags are consecutive modulo the ring size, and bits of the
10-bit tag field above the ring size are 0. The tags seen at the color back end
are therefore increasing modulo the ring size, with gaps for killed quads and
events.

A tag is unique among the quads in flight. It is reused only after its quad has
been reported to the color back end (or killed). A tag is therefore never
issued to the shader twice before the first issue has been reported.

The shader ports carry a 12-bit shader tag. Bits 9:0 hold the sequence tag
and bits 11:10 the epoch. The epoch is the same for every quad issued between
two resets, and it steps by one, modulo 4, at the end of every reset. Its
value after power-up is undefined. A return is outstanding only if its epoch
is the current one. The color back end report carries the 10-bit sequence
tag alone.

==============================================================================
9 Memory Layout and HiZ
==============================================================================

9.1 Tile index and addresses
----------------------------

Surfaces are a power of two tiles wide and high, given as ``tiles_x_log2``
and ``tiles_y_log2``. With ``n = min(tiles_x_log2, tiles_y_log2)``, the tile
index interleaves the tile column ``u`` and row ``v`` and puts the extra high
bits of the longer dimension above them:

::

   index = { extra high bits of u or v, v[n-1], u[n-1], ..., v[0], u[0] }

For example, in a surface 16 tiles wide and 8 high (``n = 3``) the tile at
``u = 9``, ``v = 5`` has index ``{u[3], v[2], u[2], v[1], u[1], v[0], u[0]}``
= 1100011b = 99.

The objects of a tile are placed at the addresses listed in the following
table. ``S`` is the sample count and ``B`` the bytes per depth sample (2 for
D16, 4 otherwise).

==================  ===========================================  ================
Object              Address                                      Size
==================  ===========================================  ================
Depth tile          ``depth_base + index * 64*S*B``              ``64*S*B`` bytes
Stencil tile        ``stencil_base + index * 64*S`` (D32F S8)    ``64*S`` bytes
HiZ record          ``hiz_base + index * 4``                     4 bytes
Tile state          ``tstate_base + index/4``, bits              2 bits
                    ``[2*(index%4)+1 : 2*(index%4)]``
==================  ===========================================  ================

All base addresses are 4 KB aligned. The raw tile size is a power of two no
larger than 2 KB, and a tile never crosses a 4 KB boundary.

9.2 Order inside a tile
-----------------------

Inside a depth tile, pixels are stored in Morton order and the samples of
each pixel are contiguous, in sample order. Sample ``s`` of pixel ``p`` is at
byte offset ``(p*S + s) * B``, stored little endian. Quad ``q`` therefore
occupies bytes ``[q*4*S*B, (q+1)*4*S*B)``, which is exactly one 64-byte line
at 4x with 32-bit samples.

9.3 Stencil plane
-----------------

A D32F S8 surface keeps its stencil in a separate plane with the same tile
index and the same order, one byte per sample at offset ``p*S + s``. A quad
that does not use stencil reads and writes only the depth plane.

9.4 HiZ records and codes
-------------------------

A HiZ record holds a 16-bit minimum code in bits [15:0] and a 16-bit maximum
code in [31:16] for one tile, rounded outward from the stored values of all
samples of the tile. A HiZ line is 8 records of
tiles that are consecutive in the index, which is one 32-byte beat at
``hiz_base + (index/8)*32``. A record whose minimum code is above its maximum
code is the poison code.

A format value ``d`` maps to a code and low bits as listed in the following
table.

======  =============  ===========
Format  Code           Low bits
======  =============  ===========
D16     ``d[15:0]``    none
D24S8   ``d[23:8]``    ``d[7:0]``
D32F    ``d[29:14]``   ``d[13:0]``
======  =============  ===========

The floor code is ``min(code, 0xFFFE)``. The ceiling code is ``code + 1`` when
the low bits are not zero, otherwise ``code``, saturated at 0xFFFF. Lower
bounds use floor codes and upper bounds use ceiling codes. For example, the
D24S8 depth 0x123456 has floor code 0x1234 and ceiling code 0x1235, and the
D32F depth 0.5 (0x3F000000) has both codes 0xFC00.

The conservative range of a tile packet is formed in zfix and then coded:

::

   corner(x, y) = min(max(A + B*x + C*y, 0), 2^32)   for x, y in {0, 128}
   low  = max(z_vertex_min, min of the four corners)
   high = min(z_vertex_max, max of the four corners)
   range_lo = floor code of the format value of low   (section 6.2)
   range_hi = ceil code of the format value of high

A record ``[tmin, tmax]`` states that every stored value ``d`` of the tile
lies between ``tmin * 2^k`` and ``tmax * 2^k``, where ``k`` is the number of
low bits of the format (0, 8 or 14). A maximum code of 0xFFFF places no upper
limit.

The HiZ records in memory must be conservative for the tile data before a
surface is first drawn. Memory at zero is conservative for a surface whose
tile states are CLEARED, because the fill takes the union with the clear
value (section 9.6). A tile written into memory as RAW by other means needs a
record at least as wide as the floor code of its smallest value and the
ceiling code of its largest, for example ``[0x0000, 0xFFFF]``.

9.5 HiZ test
------------

The HiZ test compares the packet range ``[lo, hi]`` with the tile record
``[tmin, tmax]`` and classifies the tile as culled, accepted or ambiguous. The
conditions for each compare function, after the reverse-Z exchange, are listed
in the following table.

=========  ==========================  ==========================
Function   Culled when                 Accepted when
=========  ==========================  ==========================
NEVER      always                      never
LESS       ``lo >= tmax``              ``hi < tmin``
LEQUAL     ``lo > tmax``               ``hi <= tmin``
GREATER    ``hi <= tmin``              ``lo > tmax``
GEQUAL     ``hi < tmin``               ``lo >= tmax``
EQUAL      ``hi < tmin or lo > tmax``  never
NOTEQUAL   never                       ``hi < tmin or lo > tmax``
ALWAYS     never                       always
=========  ==========================  ==========================

The compare function is that of the packet's draw state, and a disabled depth
test counts as ALWAYS. A tile is culled only when, in addition, its failing
samples need no stencil write (the safe-reject condition of section 7.3). Culling (zmax culling) is
used in EARLY and EARLY_REJECT modes. Acceptance (zmin culling) is used only in
EARLY mode. In LATE mode a tile is always ambiguous. An accepted packet still
passes through the early test, which then needs no depth read when the packet
writes neither depth nor stencil and the stencil test is off. With the bounds
test enabled, a tile whose record lies wholly outside the bounds is culled
under the same stencil condition, and acceptance also needs the record to lie
wholly inside them. A poisoned tile, and any tile of a surface marked
HiZ-unreliable by an abort, is neither culled nor accepted.

The bounds are coded in the packet's format as ``bmin`` (ceiling code of
``bounds_min``), ``bmax`` (code of ``bounds_max``, not saturated) and
``bmaxf`` (floor code of ``bounds_max``). The record lies wholly outside the
bounds when ``tmax < bmin`` or ``tmin > bmax``, and wholly inside when
``tmin >= bmin`` and ``tmax <= bmaxf``.

A culled packet takes no sequence tag and produces nothing at any port. Its
tiles are counted in COUNTER 0 and its covered samples in COUNTER 1.

A tile that is not culled against its record is culled provisionally when it
would be culled against the tile's provisional range (section 9.6) under the
same conditions: the compare or bounds condition with ``[tmin, tmax]`` taken
from the provisional range, the safe-reject condition and the EARLY or
EARLY_REJECT mode. A provisionally culled packet is not accepted, is not a
writer and updates neither the record nor the provisional range. HiZ sends it
on to the depth cache, where it makes no tile access and waits in tile order
as a packet that needs no tile access does, and it takes its sequence tags.
The data stage confirms or refuses the cull when it takes the packet. The cull
is refused when the descriptor carries ``poisoned = 1``, when the tile is
poisoned, or when the packet's store entry fails its check, and the packet's
quads are then processed as quads of a poisoned tile (section 12.2).
Otherwise the cull is confirmed and the packet's quads are killed before
issue, so they produce nothing at any port and leave a gap in the tags.

A confirmed provisional cull is counted in COUNTER 0 and COUNTER 1 when it is
confirmed. While a discarding abort is in progress (section 13.2) whether a
provisional cull that reaches the depth cache is confirmed or refused is free,
and either way its quads produce nothing at the ports. A fault that poisons the
tile after its provisional culls were confirmed and before the writer that set
the provisional range has written it (an uncorrectable error in one of the
tile's bank lines that the writer reads) leaves those culls standing. The
writer's own quads and every later quad of the tile are still reported with
``poisoned = 1``.

9.6 HiZ update
--------------

The record is kept conservative, so that HiZ never culls a tile that holds a
sample the exact test would pass. The rules are applied in the following
order.

1. A writer is a packet with ``writes_depth = 1`` that is not culled, whose
   record is not poisoned, and that arrives while ``ctrl_all_abort_discard``
   is 0. A writer widens the record to the union with the range
   ``[wlo, whi]`` that it can write. Without shader depth that is
   ``[range_lo, range_hi]``. With shader depth it is the viewport range
   ``[vlo, vhi]``, narrowed for conservative depth GREATER_EQUAL to
   ``[min(range_lo, vhif), vhi]`` and for LESS_EQUAL to
   ``[vlo, max(range_hi, vloc)]``.
2. A writer in EARLY mode with ``full_cover = 1``, ``range_lo <= range_hi``,
   no shader depth, no discard, the stencil test and the bounds test off, on
   a surface that is not HiZ-unreliable, also has a direct range. If it is
   accepted, that range is ``[range_lo, range_hi]``. Otherwise under LESS or
   LEQUAL it is ``[min(tmin, range_lo), min(tmax, range_hi)]``, and under
   GREATER or GEQUAL ``[max(tmin, range_lo), max(tmax, range_hi)]``, taken
   from the record before the writer widens it. The depth cache returns the
   direct range as a report labelled with the writer's number once the tile
   is resident and not poisoned, and gives it up if the tile is poisoned or
   dropped first, or if a descriptor with another number reaches the tile
   first.

   When such a writer passes, HiZ also sets the tile's provisional range to
   its direct range, which the HiZ test uses for provisional culls (section
   9.5) until the direct report arrives. Every later writer that passes the
   tile widens the provisional range as rule 1 widens the record. HiZ gives up
   a tile's provisional range when the record takes the poison code, when a
   fast clear rewrites the record, when the surface is marked HiZ-unreliable,
   and when the record applies the direct report of the writer that set it;
   it may give it up at any other time, and holds provisional ranges for a
   bounded number of tiles. A provisional range bounds every sample of the
   tile once the writer that set it has taken its test, so a provisionally
   culled packet fails the exact test on every covered sample unless that
   writer never writes, which happens only when its tile is poisoned first.
3. The depth cache reports a tile's exact range when the tile is written back,
   and its running range when every quad has been rewritten since the last
   report. A report is applied only if no depth-writing packet has passed the
   HiZ test for that tile since the newest packet that the report includes.
   An applied report narrows the record to the overlap of the record and the
   reported range, so a report never widens a record. A record filled from
   memory, or rewritten by a fast clear, accepts no report until a writer
   passes it.

Each viewport limit ``f`` has a low value and a high value, between which
the late test's conversion of ``f`` (section 6.4) always lies. For D32F both
are the float bits of ``f``. For D16 and D24S8, with ``u = floor(f * 2^n)``
for ``n`` = 16 or 24, the low value is ``max(u - 1, 0)`` and the high value
is ``min(u + 1, 2^n - 1)``. The viewport codes are listed in the following
table.

=========  ====================================================
Code       Value
=========  ====================================================
``vlo``    Floor code of the low value of ``viewport_min``
``vloc``   Ceiling code of the high value of ``viewport_min``
``vhif``   Floor code of the low value of ``viewport_max``
``vhi``    Ceiling code of the high value of ``viewport_max``
=========  ====================================================

Each writer takes the next number of a writer count, which starts at 0 after
reset and wraps at ``2^12``, and the record keeps that number. The descriptor
passed to the depth cache carries the record's number in ``hiz_seq``, which
for a writer is its own number and for any other packet the number of the
last writer that passed the record. A packet whose record holds no number
carries the writer count minus ``2^11``. The depth cache keeps the
``hiz_seq`` of the newest descriptor that reached a tile as the tile's
reference number and labels every report of the tile with it. Its age is the
writer count minus the number, modulo ``2^12``. A number whose age is 0 or at
least ``2^11`` when it arrives is not kept, and a kept number is dropped once
its age reaches ``2^11``. A report is applied when the record is not
poisoned, holds a writer number, and that number equals the report's
``seq``. A report for a tile whose line is not resident is dropped. Every
tile written back or dropped by eviction or flush, while it holds a reference
number and is not poisoned, sends exactly one exact report, and the depth
cache never gives one up.

A tile whose state is cleared has the range of its surface's clear value. A
HiZ fill of a cleared tile installs the union of the memory record and the
clear value, ignoring a poison code in the record. When the installed range
differs from the memory record, the HiZ line is marked dirty, so that a later
fill never reloads the stale record.

9.7 Tile states
---------------

The tile state is 2 bits per tile, encoded as listed in the following table.
A tile-state line is 16 bytes holding the 64 tiles of one 64-index block
(an 8x8-tile block when ``n >= 3``), at ``tstate_base + (index/64)*16``.

=====  ========  ===============================================
Code   State     Meaning
=====  ========  ===============================================
0      CLEARED   All samples hold the surface's clear value
1      C41       Compressed 4:1
2      C21       Compressed 2:1
3      RAW       Uncompressed raw tile
=====  ========  ===============================================

A tile written back takes the state of the format that the encoder chose
for it (section 9.9). A tile whose write-back fails is poisoned and takes
RAW. A tile in which no line has been written since its fill is not written
back and keeps its state. A tile that memory holds as RAW and that the encoder
chooses as RAW again is written back in its written lines only, each run of
consecutive written lines as one write request (section 10.1). The stencil
plane of a D32F S8 tile has lines of its own (section 9.3), so such a
write-back leaves out a plane in which no line was written. Every other
tile with a written line is written whole. A line counts as written when the
early or late test has written a sample of it (section 7.2), even with the
value it held. A line that a test read for update and left unwritten does not
count. Whether a sample whose stencil operation leaves it unchanged (KEEP, or
a write mask of 0) counts as written is free. A cleared tile is filled from the clear value of the active surface
entry without a memory read. Each D24S8 sample word of a cleared tile is
``{clear_depth[23:0], clear_stencil}``, and each stencil-plane byte of a
cleared D32F S8 tile is ``clear_stencil``.

9.8 Fast clear
--------------

A fast-clear event of surface ``i`` takes effect once all earlier packets
have retired. It takes the clear depth,
clear stencil and tile rectangle (inclusive) from surface staging entry ``i``
in the cycle it takes effect and proceeds in the following steps.

1. It waits until no depth tile, HiZ line or tile-table line of the surface is
   being written back and no range report is pending.
2. If the clear value differs from the active one, each tile of the surface
   outside the rectangle whose state is cleared is first written to memory with
   the old clear value and its state set to RAW.
3. Resident depth tiles inside the rectangle are dropped without write-back.
4. Resident HiZ records inside the rectangle are set to the clear value's
   range, which removes any poison.
5. The tile states inside the rectangle are written as CLEARED, and the new
   clear value and rectangle are copied into the active entry.

No packet after the event is accepted until step 5 is complete. The tile
states are written one 64-tile line per cycle when the surface is at least
8 tiles wide and 8 tiles high, and one tile per cycle otherwise.

The clear value differs from the active one when ``clear_depth`` or
``clear_stencil`` of the staging entry differs from the active entry in any
bit. Step 2 is carried out by the tile table after steps 3 and 4, which gives
the same result because those steps touch only tiles inside the rectangle.
The tile table reads every tile-state line of the surface, at one line per
cycle (one tile per cycle on a surface narrower or shorter than 8 tiles), and
for each tile outside the rectangle whose state is CLEARED it writes the
objects listed in the following table at the tile's addresses (section 9.1).

=============  ==============================================================
Object         Content
=============  ==============================================================
Depth tile     Every sample word holds the old clear value as a cleared tile
               reads (section 9.7), all strobes set
Stencil tile   D32F S8 only. Every byte holds the old ``clear_stencil``
HiZ record     ``[0x0000, 0xFFFF]``, one beat at the tile's HiZ line with the
               strobes of the tile's 4 bytes only
=============  ==============================================================

The tile state becomes RAW in the same read-modify-write. The HiZ record is
the full range because the record in memory may be older than the last
clear, and a RAW tile no longer takes the union with the clear value
(section 9.6). A resident HiZ line keeps its own record, which is at least as
wide as the tile's data and is written back later. Step 5 starts only after
the last response to these writes. An error response to one of them poisons
the tile (section 12.2), and the memory interface logs the record
(section 12.3).

A tile-state line that step 2 or step 5 must change, but that cannot be read
because its fill and the refill both fail (section 12.3), is left unchanged.
The tile table then logs a record of cause 3 with the address of the tile
state of the tile that the line request names: the first tile of the
rectangle in that line, or the tile itself when tiles are cleared one at a
time. A line of step 2 that holds no tile of the rectangle names its own
first tile. Software that sees such a record after a fast clear must repeat
the clear.

9.9 Compressed tile formats
---------------------------

A tile in state C41 or C21 is stored as one block at its depth tile address
(section 9.1). The block is a quarter (C41) or a half (C21) of the raw depth
tile. The stencil plane of a D32F S8 tile is neither read nor written while
the tile is compressed, because a compressed tile has one stencil value for
all samples and the block carries it. The compression method follows the
plane-equation and anchor encoding described in the reference document
*Hardware Depth Culling & Texture Units*, section "early-z and limitations"
(depth compression paragraph).

Every block beat holds sample fields in bits [191:0] and a 64-bit header
chunk in bits [255:192]. The header is the concatenation of the chunks in
beat order, so header bit ``i`` is bit ``192 + i%64`` of beat ``i/64``. The
block sizes and field layouts are listed in the following table, where ``S``
is the sample count.

=========  ============  ===========  ===========  ================  ===========
Format     Raw beats     C41 beats    C21 beats    Samples per beat  Field bits
                                                   (C41, C21)        (C41, C21)
=========  ============  ===========  ===========  ================  ===========
D16        ``4*S``       ``S``        ``2*S``      64, 32            3, 6
D24S8      ``8*S``       ``2*S``      ``4*S``      32, 16            6, 12
D32F S8    ``8*S``       ``2*S``      ``4*S``      32, 16            6, 12
=========  ============  ===========  ===========  ================  ===========

Sample ``n = p*S + s`` (the order of section 9.2) is held in block beat
``n / K`` at bits ``[f*(n%K) + f-1 : f*(n%K)]``, with ``K`` samples per beat
and ``f`` field bits. A C41 field is a residual ``r`` of ``R = f`` bits. A
C21 field holds the plane selector in bit 0 and a residual of ``R = f - 1``
bits above it. Residuals are two's complement, and the value ``-2^(R-1)`` is
reserved.

The header fields are listed in the following table. Base and slopes are
two's complement. Every header bit outside the fields of the block's format,
including every bit of chunks beyond the last field, is 0.

=========  ===========  ===========  ===============================================
Field      D16 bits     32-bit bits  Content
=========  ===========  ===========  ===============================================
code       [1:0]        [1:0]        1 one plane, 2 two planes (C21 only), 0 and 3
                                     reserved
stencil    none         [9:2]        Stencil of every sample
base0      [27:2]       [50:10]      Plane 0 base, 6 fraction bits
gx0        [45:28]      [83:51]      Plane 0 slope in x, 6 fraction bits
gy0        [63:46]      [116:84]     Plane 0 slope in y, 6 fraction bits
base1      [89:64]      [157:117]    Plane 1 base (C21 only)
gx1        [107:90]     [190:158]    Plane 1 slope in x (C21 only)
gy1        [125:108]    [223:191]    Plane 1 slope in y (C21 only)
=========  ===========  ===========  ===============================================

A sample at position ``(x, y)`` of section 5.2 decodes with plane ``k``, the
selector of its field (always 0 in C41), as

::

   value = floor((base_k + gx_k*x + gy_k*y) / 64) + r

in exact integer arithmetic with the floor toward minus infinity. The value
is the 16-bit D16 depth, the 24-bit D24S8 depth or the D32F float bits. A
D24S8 sample word is ``{value[23:0], stencil}``, and every byte of the
stencil plane of a D32F S8 tile is ``stencil``.

The decoder rejects a block, and the tile is poisoned with cause 6, when any
of the following holds.

1. The number of beats differs from the table above for the tile's state.
2. The code is 0 or 3, or a C41 block has code 2.
3. A header bit outside the fields of the format is 1. A C21 block of code 1
   has ``base1``, ``gx1`` and ``gy1`` equal to 0.
4. A residual holds the reserved value ``-2^(R-1)``.
5. A selector is 1 in a block of code 1.
6. A decoded value is below 0 or above the format's largest value (0xFFFF,
   0xFFFFFF, or 0x3F800000 for D32F).

Rules 2, 4 and 5, and the header bits of rule 3 that lie outside the fields,
are checked on each beat as it arrives from memory, and a block that breaks
one of them is rejected at its last beat without being decoded. The other
rules are checked by the decoder. In either case the record is logged within
64 cycles of the block's last read beat.

The encoder writes a tile in the smallest format that holds it exactly, from
planes fitted to sample 0 of fixed pixels. The fitted planes are listed in
the following table, with pixels given as ``(column, row)``.

======  ===========  ==========  ==========  =====  ==========
Plane   Reference    x partner   y partner   Scale  Use
======  ===========  ==========  ==========  =====  ==========
W       (2, 2)       (6, 2)      (2, 6)      1      C41
TL      (0, 0)       (2, 0)      (0, 2)      2      C21 pair A
BR      (7, 7)       (5, 7)      (7, 5)      2      C21 pair A
TR      (7, 0)       (5, 0)      (7, 2)      2      C21 pair B
BL      (0, 7)       (2, 7)      (0, 5)      2      C21 pair B
======  ===========  ==========  ==========  =====  ==========

With ``d`` the stored value of sample 0 of a pixel, ``gx`` is the scale
times ``d`` of the right pixel of the reference and x partner minus ``d`` of
the left one, and ``gy`` is the scale times ``d`` of the lower pixel of the
reference and y partner minus ``d`` of the upper one. The base is
``64*d_ref + 32 - gx*x_ref - gy*y_ref``, where ``(x_ref, y_ref)`` is the
position of sample 0 of the reference pixel. A plane is usable when its base
and slopes fit their header fields, and a sample is held by a plane when its
residual ``r`` lies within ``±(2^(R-1) - 1)``. The encoder chooses as
follows.

1. RAW when the surface has ``compress_en`` at 0, or when the stencil is not
   the same in every sample (D24S8) or in every stencil-plane byte (D32F S8).
2. C41 with plane W and code 1 when W is usable and holds every sample.
3. C21 with code 2 and planes TL and BR when both are usable and every sample
   is held by at least one of them. The selector is 0 when TL holds the sample.
4. C21 with code 2 and planes TR and BL under the same rule.
5. RAW otherwise.

A tile whose samples lie on one plane evaluated at the sample positions and
rounded to D16 or D24S8 is held by plane W. Two planes split by an edge are
held by pair A or pair B when the edge leaves the three points of each plane
of the pair on that plane's side. D32F float bits are linear in depth only
within one exponent, so a planar D32F tile that spans an exponent change is
held only by a plane pair or stays raw.

==============================================================================
10 AXI Behavior
==============================================================================

10.1 Transactions
-----------------

All bursts are INCR with 32-byte beats, at most 16 beats, and never crosses a
4 KB boundary. Depth, stencil and HiZ transfers start on a 32-byte boundary
and move whole beats. A raw tile larger than 512 bytes is moved as several
bursts. A write-back of only the written lines of a raw tile (section 9.7)
moves each run of written 64-byte lines as its own bursts, starting at the
run's first line. A tile-state line read is a single-beat read of the 32-byte-aligned
beat that holds it. The memory may return read data of different IDs in any
order and must keep AXI order within an ID.

10.2 IDs
--------

The AXI ID names the requester, as listed in the following table. The same
ID is used for reads and writes. A HiZ or tile-table write-back ID carries at
most one write at a time.

=======  ====================  =============================================
IDs      Requester             Use
=======  ====================  =============================================
0-31     Depth cache           Tile fills (one ID per miss entry) and tile
                               write-backs (one ID per write request
                               awaiting its response)
32-47    Tile table            Tile-state line fills (32 to 35, one per
                               line miss), line write-backs (32 to 43) and
                               the raw tiles of a fast clear (44 to 47,
                               section 9.8)
48-51    HiZ                   Line fills (one ID per fill slot)
52-63    HiZ                   Line write-backs
=======  ====================  =============================================

10.3 Ordering
-------------

The block never has a read and a write outstanding to the same bytes, and
never two writes to the same bytes. A depth tile, HiZ line or tile-table line
that is being written back stays in its cache as evicting until its last write
response, and a miss on it waits for that response. A re-fill therefore always
reads what the write-back wrote. A tile-state beat holds two lines, and a read
of one line can be outstanding together with a write of the other. The write
then strobes only the other half, and the reading cache uses only its own half.

10.4 Write strobes
------------------

Depth and stencil writes have all strobes set, except that a depth or stencil
beat whose write-back data failed its check is written with no strobe set
(section 12.4). A HiZ line write sets the strobes of the resident records,
which is every record except after a fill error (section 12.3). A HiZ record
written by a fast clear sets the strobes of its own 4 bytes (section 9.8). A
tile-state line write
sets strobes [15:0] or [31:16], for the line at the lower or upper half of its
beat. The memory interface can merge the writes of both halves of one beat into
one beat with all strobes set.

10.5 Responses
--------------

Each issued transaction is completed. The block accepts all read beats and
write responses and never drops a transaction. SLVERR and DECERR are handled
as described in section 12.3. EXOKAY is treated as OKAY.

==============================================================================
11 Registers
==============================================================================

11.1 Access rules
-----------------

Registers are 32-bit words at byte addresses. An access completes in its
access phase with no wait state. PSTRB is honoured per byte on RW registers.
PSTRB[0] also gates the write-one-to-clear bits of IRQ_STATUS. Writes that
clear a counter or FAULT_OVERFLOW, and writes to FAULT_POP, ignore PSTRB.
PSLVERR is 1 for an access to an address not listed in section 11.3 or whose
bits [1:0] are not 0 (read data 0, write ignored), and for a write to a read-only register other than
those marked RO/clr. A read of a write-only register returns 0 with no error.
Reserved bits read as 0 and ignore writes. RW fields reset to 0.

11.2 Interrupt
--------------

``irq`` is a level, 1 while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is 1.

11.3 Register map
-----------------

The register map is listed in the following table.

================  ==================  ========  =====================================
Address           Name                Access    Content
================  ==================  ========  =====================================
0x000             ID                  RO        0x575A0100
0x004             BUILD               RO        Build parameters
0x008             CTRL                RW/cmd    Commands and abort mode
0x00C             STATUS              RO        Idle, busy and fault status
0x010             IRQ_STATUS          W1C       Interrupt causes
0x014             IRQ_ENABLE          RW        Interrupt enables
0x018             FENCE               RO        Last retired fence value
0x01C             WATCHDOG            RW        Watchdog bound in cycles, 0 is off
0x020             FAULT_COUNT         RO        Records in the fault FIFO
0x024             FAULT_INFO          RO        Head record, cause and indices
0x028             FAULT_TILE          RO        Head record, tile
0x02C             FAULT_ADDR_LO       RO        Head record, address [31:0]
0x030             FAULT_ADDR_HI       RO        Head record, address [39:32]
0x034             FAULT_POP           WO        Pops the head record
0x038             FAULT_OVERFLOW      RO/clr    Dropped fault records
0x03C             QUERY_STATUS        RO        Query slot status
0x040 + 4n        COUNTER n           RO/clr    Event counter, n = 0 to 15
0x080 + 4s        QUERY_RESULT s      RO        Query result, s = 0 to 7
0x400 + 64i + 4w  DRAW i word w       RW        Draw staging, i = 0 to 15, w = 0 to 8
0x800 + 64i + 4w  SURF i word w       RW        Surface staging, i = 0 to 3, w = 0 to 12
================  ==================  ========  =====================================

Addresses 0x0A0 to 0x3FC, draw words 9 to 15, surface words 13 to 15 and
addresses from 0x900 upward are not listed.

11.4 Identification, control and status
---------------------------------------

The BUILD register fields are listed in the following table.

=======  =================  ====================  ======
Bits     Field              Content               Reset
=======  =================  ====================  ======
3:0      MSAA_LOG2          log2 of MSAA_MAX      build
7:4      QUADS_LOG2         log2 QUADS_IN_FLIGHT  build
15:8     DCACHE_KB          Depth cache in KB     build
19:16    HIZ_ENTRIES_LOG2   log2 HIZ_ENTRIES      build
=======  =================  ====================  ======

The CTRL register fields are listed in the following table.

====  ================  ======  ======  ================================================
Bit   Field             Access  Reset   Content
====  ================  ======  ======  ================================================
0     FLUSH             cmd     0       Write 1 starts a flush. Reads 1 while it runs.
1     ABORT             cmd     0       Write 1 starts an abort. Reads 1 while it runs
                                        or waits for a flush.
2     ABORT_DISCARD     RW      0       Abort mode, 1 discards in-flight quads
3     ABORT_INVALIDATE  RW      0       Abort mode, 1 invalidates the depth cache
====  ================  ======  ======  ================================================

A command bit is set by writing 1 and cleared by the block when the command
completes. Writing 0 to FLUSH or ABORT has no effect. One command runs at a
time, and section 14.6 gives the outcome when commands are written while
another runs. The abort mode written together with ABORT applies to that
abort. The STATUS register fields are listed in the following table.

======  ==============  ================================================
Bits    Field           Content
======  ==============  ================================================
0       IDLE            All units are idle and no command runs (can read
                        0 in the first two cycles after reset ends)
1       FLUSH_BUSY      A flush runs
2       ABORT_BUSY      An abort runs or waits for a flush
3       FAULT_PENDING   The fault FIFO is not empty
15:8    FAULT_FIFO      Records in the fault FIFO, 0 to 16
======  ==============  ================================================

The IRQ_STATUS and IRQ_ENABLE fields are listed in the following table.
IRQ_STATUS bits are set by the event and cleared by writing 1. An event in
the same cycle as a clearing write leaves the bit set.

====  ===============  ============================================================
Bit   Field            Set when
====  ===============  ============================================================
0     FAULT            A fault record is logged or dropped
1     FENCE            A fence with ``flag = 1`` retires
2     FLUSH_DONE       A flush completes
3     ABORT_DONE       An abort completes
4     WATCHDOG         The watchdog reports an overdue quad
5     FAULT_OVERFLOW   A fault record is dropped because the FIFO is full
====  ===============  ============================================================

FENCE holds the argument of the last retired fence event and resets to 0.
WATCHDOG holds the bound of section 12.6 in cycles, and 0 turns the watchdog
off.

11.5 Fault records
------------------

The fault FIFO holds 16 records. The head record is read through the
registers listed in the following table. With the FIFO empty they read 0.

=================  =======  =============  ====================================
Register           Bits     Field          Content
=================  =======  =============  ====================================
FAULT_COUNT        4:0      COUNT          Records in the FIFO, 0 to 16
FAULT_INFO         3:0      CAUSE          Cause code (section 12.1)
FAULT_INFO         5:4      SURFACE        Surface index
FAULT_INFO         9:6      DRAW           Draw-state index
FAULT_INFO         31       VALID          The FIFO is not empty
FAULT_TILE         11:0     TILE_X         Tile column
FAULT_TILE         27:16    TILE_Y         Tile row
FAULT_ADDR_LO      31:0     ADDR_LO        Address [31:0]
FAULT_ADDR_HI      7:0      ADDR_HI        Address [39:32]
FAULT_POP          any      POP            A write pops the head (none if empty)
FAULT_OVERFLOW     31:0     DROPPED        Records dropped, a write clears it
=================  =======  =============  ====================================

A field that does not apply to a cause reads 0.

11.6 Counters and queries
-------------------------

The counters are 32 bits, wrap, and are cleared by a write of any value. A
write clears the counter in the cycle of the write, and an increment in the
same cycle is lost. A counter counts a port event up to three cycles after
it, so which events of the three cycles before a clearing write are lost is
free. The counters are listed in the following table.

===  ===================  ===========================================================
n    Name                 Counts
===  ===================  ===========================================================
0    CULLED_TILES         Tile packets culled by HiZ, a provisional cull when
                          it is confirmed (section 9.5)
1    CULLED_SAMPLES       Covered samples of culled packets, counted with
                          their tile
2    ACCEPTED_TILES       Tile packets that leave HiZ with ``hiz_accept = 1``
3    QUADS_ISSUED         Quads issued to the shader
4    SAMPLES_PASSED       Samples in the final coverage of reported quads
5    EARLY_KILLED         Covered samples killed by the early test
6    DEPTH_CLAMPED        Shader depths clamped to the viewport range (section 6.4)
7    DEPTH_NAN            Shader depths that were NaN
8    ECC_CORRECTED        Corrected single-bit errors
9    BUSY_CYCLES          Cycles in which STATUS.IDLE is 0, the first cycles
                          after reset included
10   TILES_FILLED         Depth tiles filled (from memory or from the clear value),
                          not counting a fill that ends with an error response or
                          a rejected block
11   TILES_WRITTEN        Depth tiles written back
12   BYTES_READ           Bytes of AXI read data
13   BYTES_WRITTEN        Bytes of AXI write data with a strobe set
14   DIRTY_PARITY         Depth tiles written whole because their line dirty
                          bits failed parity (section 12.4)
15   reserved             Reads 0
===  ===================  ===========================================================

Eight occlusion queries can be active at once. When a query-begin event of
slot ``s`` retires, QUERY_RESULT ``s`` is cleared, the slot becomes active and
its ready bit clears. The samples in the final coverage of every quad that
retires between the slot's begin and end events are added to its result.
These are the quads of the packets between the two events in the stream. When
a query-end event retires, the slot becomes inactive and its ready bit is
set. QUERY_STATUS holds the active
bits in [7:0] and the ready bits in [15:8].

11.7 Staging entries
--------------------

Draw-state staging entry ``i`` has 9 words at ``0x400 + 64*i``. Its fields are
listed in the following table.

====  ======  ======================  ===========================================
Word  Bits    Field                   Content
====  ======  ======================  ===========================================
0     1:0     surface                 Surface index
0     2       depth_test_en           Depth test enable
0     3       depth_write_en          Depth write enable
0     6:4     depth_func              Compare function (section 7.1)
0     7       reverse_z               Reverse-Z
0     8       stencil_en              Stencil test enable
0     9       bounds_en               Depth-bounds test enable
0     11:10   cons_depth              0 off, 1 GREATER_EQUAL, 2 LESS_EQUAL,
                                      3 reserved (behaves as off)
0     12      shader_writes_depth     Shader writes depth
0     13      shader_discards         Shader can discard
0     14      shader_writes_storage   Shader writes storage
0     15      early_override          Early test allowed despite storage writes
1     7:0     front.ref_value         Front stencil reference
1     15:8    front.read_mask         Front stencil read mask
1     23:16   front.write_mask        Front stencil write mask
2     2:0     front.func              Front stencil compare function
2     5:3     front.fail_op           Front stencil-fail operation
2     8:6     front.depth_fail_op     Front depth-fail operation
2     11:9    front.pass_op           Front pass operation
3     23:0    back                    Back stencil, layout of word 1
4     11:0    back                    Back stencil, layout of word 2
5     31:0    bounds_min              Lower depth bound (section 7.1)
6     31:0    bounds_max              Upper depth bound
7     31:0    viewport_min            Viewport minimum, float32
8     31:0    viewport_max            Viewport maximum, float32
====  ======  ======================  ===========================================

Surface staging entry ``i`` has 13 words at ``0x800 + 64*i``. Its fields are
listed in the following table.

====  ======  ==============  ======================================================
Word  Bits    Field           Content
====  ======  ==============  ======================================================
0     31:12   depth_base      Depth base [31:12], bits [11:0] read as 0
1     7:0     depth_base      Depth base [39:32]
2     31:12   stencil_base    Stencil plane base [31:12]
3     7:0     stencil_base    Stencil plane base [39:32]
4     31:12   hiz_base        HiZ record base [31:12]
5     7:0     hiz_base        HiZ record base [39:32]
6     31:12   tstate_base     Tile-state base [31:12]
7     7:0     tstate_base     Tile-state base [39:32]
8     1:0     format          0 D16, 1 D24S8, 2 D32F S8, 3 reserved
8     3:2     samples_log2    log2 of the sample count
8     7:4     tiles_x_log2    log2 of the width in tiles
8     11:8    tiles_y_log2    log2 of the height in tiles
8     12      compress_en     Compression enable (section 9.9)
9     31:0    clear_depth     Clear depth, right-aligned format value
10    7:0     clear_stencil   Clear stencil
11    11:0    clear_x0        Fast-clear rectangle, first column
11    27:16   clear_y0        Fast-clear rectangle, first row
12    11:0    clear_x1        Fast-clear rectangle, last column
12    27:16   clear_y1        Fast-clear rectangle, last row
====  ======  ==============  ======================================================

==============================================================================
12 Errors
==============================================================================

12.1 Fault causes
-----------------

A detected fault writes one record into the fault FIFO. The cause codes
are listed in the following table.

====  ===================  ===========================================================
Code  Name                 Cause
====  ===================  ===========================================================
1     FAULT_ECC_DCACHE     Uncorrectable error in a depth-cache bank or the fill buffer
2     FAULT_ECC_HIZ        Uncorrectable error in a HiZ record
3     FAULT_ECC_TTAB       Uncorrectable error in a tile state, or a tile-state
                           line that a fast clear could not read (section 9.8)
4     FAULT_AXI_SLVERR     SLVERR response on a read beat or a write
5     FAULT_AXI_DECERR     DECERR response on a read beat or a write
6     FAULT_CODEC_REJECT   Rejected compressed block
7     FAULT_PARITY_ORDER   Parity error in the order ring or the late slots
8     FAULT_PARITY_HAZARD  Parity error in the hazard table
9     FAULT_WATCHDOG       Shader return overdue
10    FAULT_BAD_RETURN     Shader return of a tag that is not outstanding
11    FAULT_ECC_TAG        Uncorrectable error in a cache tag, a HiZ or tile-table line
                           tag, the miss tracker or the unit map
12    FAULT_ECC_STORE      Uncorrectable error in the packet store or a descriptor queue
13    FAULT_WB_ERROR       Uncorrectable error in write-back data (encoder or write
                           buffer), so the memory image is lost
====  ===================  ===========================================================

Codes 0, 14 and 15 are never logged. The record's address is the byte address
of the affected memory object (the burst address for an AXI error), and its
tile, surface and draw index name the affected tile and the packet or quad
that found the fault. A write-back error (cause 13) is found by no packet, so
its draw index reads 0. Causes 7 to 10 have no memory object, and their
address field holds the quad index (cause 8), the sequence tag (cause 7) or
the 12-bit shader tag (causes 9 and 10) instead. A record of the packet store or a descriptor queue (cause 12)
has address 0 and names the packet's tile. A record of a HiZ or tile-table line
whose tag is lost (cause 11) names nothing, and every field but the cause
reads 0. A record is in the
FIFO, and ``IRQ_STATUS.FAULT`` set,
within 64 cycles of the detection. With the FIFO full the record is dropped,
FAULT_OVERFLOW is incremented and ``IRQ_STATUS.FAULT`` and
``IRQ_STATUS.FAULT_OVERFLOW`` are set.

12.2 Poisoned tiles
-------------------

A poisoned tile is confined. The following effects are visible at the ports.

* Every quad of the tile that reaches the data stage or the late test after
  the poisoning, including quads queued behind the failed fill and quads
  already issued to the shader, passes the depth, stencil and bounds tests,
  writes nothing, and is reported with ``poisoned = 1``.
* The poisoned depth tile is dropped from the cache without write-back, so
  memory keeps the last image written before the fault, which after a failed
  write-back includes the bursts of it that succeeded (section 12.3). Its tile
  state is set to RAW.
* The tile's HiZ record holds the poison code, and the tile is neither culled
  nor accepted. Every descriptor of the tile that HiZ tests afterwards carries
  ``poisoned = 1``. From the cycle after HiZ accepts the depth cache's poison
  request for the tile, every descriptor of the tile that HiZ sends to the
  depth cache carries ``poisoned = 1``, ``hiz_accept = 0`` and
  ``direct_update = 0``, including descriptors that HiZ tested before the
  request. A descriptor that HiZ has not yet tested is then tested as a
  poisoned tile and updates no record. The code is written back like any record and survives
  eviction, and the loss of its line after failed writes (section 12.3), until a fast clear
  covers the tile. When the tile's tile-state line
  cannot be read, memory keeps the tile's old state, and the poison code in
  its HiZ record marks the tile.
* Other tiles are processed normally.

The tile table sends a poison request to HiZ for every tile whose state it
finds uncorrectable and for every tile whose raw write of a fast clear fails
(section 9.8). The depth cache sends one for every tile that it poisons, and
only after the tile table has taken the tile's RAW state, so HiZ never holds
the poison code of a tile whose state is not yet RAW. A tile-state answer to
a HiZ line fill is flagged poisoned when the tile table holds the tile
poisoned or could not read its line, and HiZ installs the poison code for
every tile so answered. A tile that the tile table installs poisoned after a
failed line fill therefore gets the poison code whether the depth cache or
HiZ looked it up.

A provisionally culled packet whose cull is refused (section 9.5) is processed
as such a descriptor. A descriptor that carries ``poisoned = 1``, or that finds its tile poisoned in
the depth cache, makes no tile access. It allocates no cache entry and takes
no pin, so it starts no fill and no write-back, reads no line and logs no
fault record. Its quads leave in tile order behind the older quads of the
tile and are reported as above. The depth cache recognizes the poisoned tile
until HiZ has taken the tile's poison request and every descriptor that HiZ
sent before has passed the tag stage.

12.3 Memory errors
------------------

AXI error responses are handled as listed in the following table. The
memory interface logs one record per AXI burst that fails, however many of its
beats carry SLVERR or DECERR, with the address of that burst. A raw tile that
is moved as several bursts (section 10.1) can therefore leave one record per
failing burst. A write burst fails when its write response is SLVERR or DECERR.
The requester logs no record of its own for the failure.

==========================  ==================================================
Transaction                 Response to SLVERR or DECERR
==========================  ==================================================
Depth or stencil fill       The tile is installed poisoned. Packets queued
                            behind the fill are released with the poisoned flag.
Depth tile write-back       The tile is poisoned, because its memory image is
                            lost.
Tile-table line fill        Only the requesting tile is installed, as poisoned
                            with state RAW. The rest of the line stays invalid
                            and is read again later.
Tile-table line write-back  The line stays resident and is excluded from
                            replacement, because its memory copy is lost.
                            A later write-back writes it again. See below
                            for repeated failures.
HiZ line fill               Only the requesting tile is installed, as
                            poisoned with state RAW. The rest of the line
                            stays invalid and is read again later.
HiZ line write-back         The line stays resident and is excluded from
                            replacement. A later write-back writes it again.
                            See below for repeated failures.
Raw tile of a fast clear    The tile is poisoned (section 9.8).
==========================  ==================================================

A depth tile write-back can be several bursts, one per run of written lines
and, for a raw D32F S8 tile, one per plane (sections 9.3 and 10.1). The bursts
of a tile do not wait for each other's responses, so a burst that fails leaves
its bytes as they were while the other bursts write theirs. Memory can
therefore hold the new stencil plane of a tile next to its old depth plane, or
new lines next to old ones. Every byte so written comes from packets that were
processed before the write-back started, because the tile's later packets wait
for its write responses or for the flush (sections 13.1 and 14.3). The tile is
poisoned before it is read again and stays so until a fast clear covers it, so
the mixed image is never read as good.

A HiZ line fill names the requesting tile in its request, so its record names
that tile and carries the address of the line. It asks the tile table for the
state of the requesting tile first, and for the other tiles of the line only
after that answer, so a tile-state line fill that it starts names the
requesting tile too. When the requesting tile is answered poisoned, only that
tile is installed in HiZ, with the poison code, and the other tiles are not
looked up.

A line miss that finds every way of its set excluded writes one of the
excluded lines again, so it never waits for ever. A HiZ or tile-table line
whose write fails four times in a row outside a surface commit is dropped,
and memory keeps an older copy of its tiles. A dropped HiZ line marks its
surface HiZ-unreliable. A dropped tile-table line marks its surface as having
lost tile states and HiZ-unreliable. Either mark has the effect described for
a lost line tag in section 12.4 and ends with a fast clear of the whole
surface. Every failed write is logged as in the table above.

HiZ keeps the poison codes that a dropped HiZ line holds, for up to 4 lines.
Every later fill of such a line installs the poison code for those tiles, so
each stays poisoned until a fast clear covers it. A drop that finds codes of
4 other lines kept marks its surface as having lost poison codes. Every
descriptor of a surface so marked that HiZ tests carries ``poisoned = 1``,
until a fast clear of the whole surface. A surface commit ends the kept codes
and the mark of its surface, because they belong to the old entry.

A surface commit writes back and invalidates the lines of the old entry before
it copies the new one (section 4.4), so the old entry's addresses are still in
force while its write-backs complete. A HiZ or tile-table line whose
write-back fails during the commit is therefore written again to the same
address, up to four writes of the line in all, and is invalidated as soon as
one succeeds. When the fourth write fails too, the line is dropped, and memory
keeps an older copy of its tiles at the old entry's address. A kept line never
serves or reaches the new entry. Every failed write is logged with the line's
address as in the table above, so software can tell which tiles of the old
surface hold an older copy. Those tiles must be fast-cleared before the
surface is committed again, because HiZ would otherwise test against older
records. A line kept after a failed flush or eviction write-back belongs to
the same surface, so a later commit of that surface writes it again in the
same way.

A fill of a C41 or C21 tile reads only its block, so an error response on
a compressed fill poisons the tile in the same way as on a raw one.

12.4 Storage protection
-----------------------

Each storage array carries an error code. The code of each array, how the
affected tile is named, and the response to an uncorrectable error are listed
in the following table. A corrected error changes no output. It is scrubbed
where the table says so and counted in COUNTER 8.

COUNTER 8 adds one for each corrected access of an array, however many code
words of the accessed entry were corrected. Corrections in different arrays in
the same cycle are all added in that cycle's increment. Within one array, the
draw-state and surface tables count every entry that their vote rewrites in
the cycle. The order ring, the depth-cache tags, the hit and miss queues
together, and the memory request registers of each direction count at most one
correction per cycle, so two corrections in one of them in the same cycle count
as one. The depth-cache banks and the tile table pass their corrections on at
one per cycle, so their count can arrive a few cycles after the read. The banks
drop corrections while more than 240 are waiting.

The column "Built" states whether the protection is in this release, and the
column "Top-level test" names the injection scenes that pass against the
reference model. An array with no passing scene has been checked only by its
unit test or not at all. The codec's buffers are built in the codec unit, which
sits in the depth cache's fill and write-back path.

.. list-table::
   :header-rows: 1
   :widths: 14 17 16 27 5 8 13

   * - Array
     - Code
     - Tile named by
     - Uncorrectable error
     - Cause
     - Built
     - Top-level test
   * - Depth-cache banks
     - SECDED (72,64) per 64-bit word, scrub on read
     - Tag entry that owns the line
     - Line returned with the poisoned flag, tile poisoned
     - 1
     - built
     - ``inj_dcache_single``, ``inj_dcache_double``
   * - Depth-cache write buffer
     - SECDED (72,64) per 64-bit word, SECDED (21,15) per entry control
       word, a SECDED pair-flag copy per entry and SECDED (25,19) per tile
       feed record, corrected as the entry leaves
     - Tag entry being written back
     - Every beat of the tile written with no strobe set. The tile is
       poisoned and its record logged as the failing line leaves the buffer.
     - 13
     - built
     - ``inj_dc_wbuf_single``, ``inj_dc_wbuf_double``,
       ``inj_dc_wbuf_two_lines``, ``inj_dc_wbuf_enc_together``,
       ``inj_dc_wbuf_enc_close``
   * - Tile table
     - SECDED (6,2) per tile state, scrub on read
     - Position of the state in the line
     - Tile installed poisoned with state RAW, poison code written to its HiZ
       record
     - 3
     - built
     - ``inj_ttab_single``, ``inj_ttab_double``
   * - HiZ records
     - SECDED (39,32) per record, scrub on read
     - Position of the record in the line
     - Poison code written, tile state set to RAW, record address
       ``hiz_base + 4 * index``
     - 2
     - built
     - ``inj_hiz_single``, ``inj_hiz_double``
   * - Order ring
     - Each slot word (state flags, lap bit, hazard flag and return lane) held
       three times and voted bit by bit. A slot whose copies disagree is
       rewritten from the vote in the next cycle and counted as corrected.
     - Not applicable
     - None within the fault model, because any error confined to one copy is
       outvoted
     - None
     - built
     - ``inj_order_ring_single``, ``inj_order_ring_double``
   * - Late slots, early result
     - Parity per entry
     - The slot's identity copy
     - Quad reported with empty coverage and the poisoned flag, no late
       update. A quad with a late test still passes through the late test,
       poisoned and with no coverage, so that its tile is unpinned.
     - 7
     - built
     - ``inj_slot_result``, ``inj_slot_result_pin``
   * - Late slots, shader return
     - Parity per entry
     - The slot's early result
     - As for the early result
     - 7
     - built
     - ``inj_slot_return``, ``inj_slot_return_pin``
   * - Late slots, identity copy (tile, quad index, cache entry, draw index,
       late flag, pinned flag)
     - Parity per entry
     - Read only when the early result fails
     - Both words failing is outside the fault model. A failing copy beside a
       good early result is not used, counted or logged.
     - 7
     - built
     - ``inj_slot_ident``
   * - Hazard table
     - Parity per entry
     - No tile is affected. The record names the quad that read the entry:
       its surface and tile, and its quad index (section 5.1) in ADDR. The
       draw index reads 0.
     - The record is logged when the error is found. Both queues stop issuing
       until no late update is pending, then the table is zeroed and issue
       resumes.
     - 8
     - built
     - ``inj_hazard``
   * - Packet store
     - SECDED (72,64) per 64-bit word, in the RAM and in the four-entry
       forward window
     - Descriptor that reads the entry
     - The packet's quads get empty coverage and retire without issue, so none
       reaches the color back end, and the tile is poisoned. A window word that
       cannot be corrected is answered from the RAM copy and counted as
       corrected.
     - 12
     - built
     - ``inj_store_single``, ``inj_store_double``, ``inj_store_window``,
       ``inj_store_window_double``, ``inj_store_forwarded``
   * - Hit and miss queues of the depth cache
     - SECDED over the whole word, SECDED over its tile fields and cache
       entry, and a copy of those fields under a code of its own, checked at
       the queue head
     - Tile fields of the descriptor, decoded by their own code, or by the
       copy when that code fails too
     - The packet's quads complete with the poisoned flag, the tile is
       poisoned, and the pins that the packet took are released
     - 12
     - built
     - ``inj_dc_queue_single``, ``inj_dc_queue_entry``,
       ``inj_dc_queue_entry_double``
   * - HiZ queue
     - SECDED (72,64) per 64-bit word, and the tile, packet and marker fields
       held a second time under a code of their own
     - The second copy of the tile fields
     - The tile's HiZ record takes the poison code and its state is set to
       RAW. A descriptor goes on poisoned, so its quads are reported with the
       poisoned flag. A marker is rebuilt from the copy and counted as
       corrected. The record address is ``hiz_base + 4 * index``.
     - 12
     - built
     - ``inj_hiz_queue_single``, ``inj_hiz_queue_double``,
       ``inj_hiz_queue_marker``, ``inj_hiz_queue_report``
   * - Depth-cache tags
     - Tile identity held twice, each copy with its own parity bit
     - The copy of the identity that passes its check
     - A copy that fails is rewritten from the other and counted as
       corrected. Both copies failing, or both passing and disagreeing, poison
       the tile, and the entry is dropped without write-back.
     - 11
     - built
     - ``inj_dc_tag_single``
   * - Depth-cache line dirty bits
     - One parity bit over the dirty bits of a tag entry
     - Tag entry being written back
     - Every line counted as written, so the tile is written whole. Counted in
       COUNTER 14, no fault record and no poison.
     - None
     - built
     - ``inj_dc_dirty_single``
   * - Depth-cache unit map, line access
     - Parity per word, in every requester's copy
     - Tag entry that owns the map word
     - Tile poisoned
     - 11
     - parity only
     - ``inj_map_line``
   * - Depth-cache unit map, free path
     - Word held twice, each copy with its own parity bit
     - Tag entry being freed
     - A word that fails in one copy is taken from the other and counted as
       corrected. With both copies failing, the fault is logged and the units
       that the per-unit owner table gives to the entry are returned, so no
       unit is lost until reset.
     - 11
     - built
     - ``inj_map_free_single``
   * - HiZ line tags
     - Line identity held twice, the second copy complemented, each copy
       under its own SECDED code. A single or double error in one copy is
       corrected from the copy that decodes, both copies are rewritten and the
       correction is counted.
     - None, because the line's tiles cannot be named
     - Both copies uncorrectable, or both decoding and disagreeing: the line
       never hits and is never written back, one record is logged with every
       field but the cause at 0, and every surface is marked HiZ-unreliable
       until a fast clear of the whole surface
     - 11
     - built
     - ``inj_hiz_tag_single``, ``inj_hiz_tag_double``, ``inj_hiz_tag_both``
   * - Tile-table tags
     - Line identity (surface and block) held twice, the second copy
       complemented, each copy under its own SECDED code, corrected as for the
       HiZ line tags
     - None, because the line's tiles cannot be named
     - Both copies uncorrectable, or both decoding and disagreeing: the line
       is dropped without write-back and one record is logged with every
       field but the cause at 0. A dirty line also marks every surface as
       having lost tile states and HiZ-unreliable. Every tile of a marked
       surface that the depth cache looks up is then installed poisoned with
       state RAW, until a fast clear of the whole surface.
     - 11
     - built
     - ``inj_ttab_tag_single``, ``inj_ttab_tag_double``, ``inj_ttab_tag_both``
   * - Miss tracker
     - Parity per entry over the tile record, and the cache entry held a
       second time. Every line write and the fill's completion check the
       record.
     - The copy of the cache entry when the record fails
     - Tile installed poisoned
     - 11
     - parity only
     - ``inj_miss_tracker``, ``inj_miss_entry``
   * - Fill buffer
     - SECDED (72,64) per 64-bit word
     - Miss entry that owns the line
     - Tile installed poisoned
     - 1
     - built
     - ``inj_fill_buf_single``, ``inj_fill_buf_two_words``,
       ``inj_fill_buf_double``
   * - Encoder buffer
     - SECDED (72,64) per 64-bit word
     - Tag entry being written back
     - Every beat of the tile from the failing one on written with no strobe
       set. The tile is poisoned and its record logged at the first such beat.
     - 13
     - built
     - ``inj_codec_enc_single``, ``inj_codec_enc_double``
   * - Encoder field buffer
     - SECDED (72,64) per 64-bit word
     - Tag entry being written back
     - As for the encoder buffer
     - 13
     - built
     - ``inj_codec_field_single``, ``inj_codec_field_double``
   * - Decoder block buffer
     - SECDED (72,64) per 64-bit word
     - Miss entry that owns the fill
     - Tile installed poisoned
     - 1
     - built
     - ``inj_codec_dec_single``, ``inj_codec_dec_double``
   * - Memory write buffer
     - SECDED per 64-bit word together with its 8 strobes, and the request ID
       and last flag under a code of their own
     - The write request (requester, object, tile)
     - Beat written with no strobe set, the requester told of a write error
       (section 12.3), one record with the request's tile and address
     - 13
     - built
     - ``inj_wbuf_single``, ``inj_wbuf_double``
   * - Memory request registers, one per requester and direction
     - The request held twice, the second copy complemented, each copy under
       its own SECDED code
     - Not applicable
     - None within the fault model, because a copy that cannot be corrected
       is rewritten from the other and counted as corrected
     - None
     - built
     - ``inj_mem_req_single``, ``inj_mem_req_double``
   * - Memory address stage, burst splitter, AR and AW registers, write-order
       FIFO
     - Request fields and address held three times, computed from the two
       copies of the granted request, and voted bit by bit at the AR and AW
       ports. Each splitter step starts from the vote. The splitter's control
       flags and every write-order record are held three times and voted.
     - Not applicable
     - None within the fault model, because any error confined to one copy is
       outvoted
     - None
     - built
     - ``inj_mem_addr_single``, ``inj_mem_addr_double``,
       ``inj_mem_waddr_double``, ``inj_mem_rsplit_single``,
       ``inj_mem_wsplit_double``, ``inj_mem_worder_double``
   * - Memory request address tables (read, write, and the write table's copy
       for write-buffer records)
     - SECDED per entry
     - The request (requester, object, tile)
     - Read table: every beat of the request returned with its error flag, so
       the requester fails it as on an error response, and one record per
       request with address, surface and tile zero. Write tables: the record
       keeps its cause and carries address, surface and tile zero.
     - 13 on the read side, the response's own cause or 13 on the write side
     - built
     - ``inj_mem_rinfo_single``. The write tables are read only for a record,
       after an error response or a failing write-buffer beat, and have no
       scene.
   * - Draw-state table
     - Each entry held three times and voted bit by bit. A copy that
       disagrees with the vote is rewritten from it in the next cycle and
       counted as corrected.
     - Not applicable
     - None within the fault model, because any error confined to one copy is
       outvoted
     - None
     - built
     - ``inj_draw_state_single``
   * - Surface table
     - Each entry held three times and voted bit by bit, as for the draw-state
       table
     - Not applicable
     - None within the fault model, because any error confined to one copy is
       outvoted
     - None
     - built
     - ``inj_surface_single``

Two arrays are parity only in this release, so a single-bit error in them
poisons a tile instead of being corrected, and the tile's quads are reported
with the poisoned flag. The line-access copies of the unit map are read by the
bank arbiter in the cycle after the grant, and a copy select on that path
would add a stage to the hit path, which the hit-latency budget does not hold.
The miss tracker's entries are flops that the tile-state lookup, the read
request, the fill writer, the decoder feed and the completion all read in the
cycle they select an entry, and a correcting decoder on each of those paths
would add a stage to the fill, so the record is not corrected. Each line
write, from the buffer and from the decoder, checks the entry's record and
takes the cache entry from the copy when the record fails, so a flip in the
record never places a line in the units of another entry. The record is checked again when the fill completes,
and a failing record poisons the tile that the copy names.

The encoder buffer sends the beats of a raw D32F S8 tile as one sequence, the
depth plane first and the stencil plane after it. A failing depth beat
therefore withholds the strobes of the whole stencil plane too, while the
depth beats ahead of a failing stencil beat are written. The tile is poisoned
in both cases, so the mixed image is never read as good (section 12.2).

A failing word of the depth-cache write buffer withholds the strobes of the
whole tile, because the tile's line flags are gathered before its first
encoded beat is written. The record (cause 13) is logged as the first failing
line of the tile leaves the buffer, not after the tile's write responses.
The control word of a buffer entry (pair, last line and bad line flags, cache
entry, tile format) has its own code. The pair flag has a second copy under a
code of its own, and the cache entry, format and line count of each tile are
held in a feed record outside the buffer, also under its own code. The feed
takes the entry, format and tile end from the record and a line counter, and
the pair flag from the control word. Where one of these codes fails, the
value is taken from the other copy and the tile is treated as one with a
failing data word, so the encoder still receives the tile's exact length and
the right entry is poisoned. An uncorrectable error in two of these codes of
the same tile at once is outside the protection.

A hit or miss queue word is checked when it becomes the head of its queue.
Only the test for a zero syndrome lies in the path to the data stage. A head
whose syndrome is not zero is withheld for one cycle while its decoded copy is
registered, and that copy is the head until the pop. A single-bit error is
therefore corrected and counted in COUNTER 8. It delays the packet by one
cycle and changes no result. An uncorrectable word is logged (cause 12) when
it is popped. The residency check of the miss queue, the pop and the unpins of
the packet's quads use the decoded cache entry, so an error in a queue word
never changes the pin count of another entry. Two flipped bits in the tile
fields or the cache entry defeat both the grant code and the tile code, so the
word also holds a copy of those fields under a code of its own. The copy then
names the tile and the entry, the quads release the pins that the packet took,
and the tile is poisoned.

The tile is poisoned whatever the packet needs. A packet that is counted at a
cache entry poisons that entry, which holds the tile until the packet is done.
The tile of any other packet (one that needs no tile access, or one of a
poisoned tile, that found no entry in the fill or resident state) waits in a
poison queue of four requests. When the head of that queue finds the tile in a
cache entry, that entry is poisoned. Otherwise the depth cache sends the
tile's RAW state to the tile table and then its poison request to HiZ, and it
poisons every entry opened for the tile until HiZ has taken the request and
the tag stage has decided every descriptor that HiZ sent before. The pop of
the queue word never waits for the poison queue.

A HiZ queue word is checked in the same way when it becomes the head of the
queue. A word whose body cannot be corrected takes its tile, packet and
marker fields from the second copy. The operation then poisons its tile in
the record pipeline as an uncorrectable record would, and its record carries
cause 12. A descriptor goes on to the depth cache poisoned rather than
dropped, because HiZ drops a packet only as a cull, which is counted and
reported to the tile front. A HiZ queue word whose body and copy both fail
lies outside the fault model.

A memory request is held in its requester's register twice, each copy under
its own SECDED code. The second copy is held complemented, because synthesis
merges two flops that take the same data under the same enable. A request that fails the zero-syndrome test is not
granted for one cycle while both copies are rewritten from the copy that
decodes, and the correction is counted in COUNTER 8. The response of the write
buffer would need a path that answers a request that was never issued with
error beats, and the request fits twice in fewer flops than that path would
take. The address stage, the burst splitter and the AR and AW registers behind
the request registers hold the request fields and the address three times,
computed from the two copies of the granted request and voted bit by bit at
the AR and AW ports, so a copy that was hit never sends a burst to a wrong
address. The splitter's valid, line, half, first and wait flags and the
write-order records that steer write data by requester, ID and half are held
three times and voted in the same way. A burst, a flag set or an order record
whose copies disagree is counted in COUNTER 8.

The request address tables, which hold each outstanding request's address,
surface and tile for the fault records and the half of a tile-state line on
the read side, hold every entry under SECDED. A corrected read-table entry is
counted once per request, however many beats read it. A write-table entry is
counted when a record is built from it, because it is read for nothing else.

The packet store's forward window holds the same SECDED words as the store's
RAM. A window word with a single-bit error is corrected. A window word that
cannot be corrected is not used, and the read is answered from the RAM copy
one cycle later, so the error counts as corrected when that copy decodes. An
error in the RAM copy of an entry that the window answered is counted as
corrected, because the window's copy was used.

Every reader of a HiZ or tile-table line tag sees the corrected copy of the
line identity that decodes, so a single or double flip in one copy changes no
compare, victim choice or write-back address. A line whose copies both fail,
or decode and disagree, has no identity that it could be written back under,
so it is never written back. A tile-table line that is being filled or
written back is dropped once it settles, because its miss or write-back job
holds its own copy of the identity. A HiZ line holds records that may be
newer than the copies in memory, and a tile-table line holds tile states that
may differ from memory, and either may belong to any surface. Every surface is therefore
marked HiZ-unreliable, and after the loss of a dirty tile-table line every
surface answers its depth-cache lookups RAW and poisoned as well, because a
tile state older than the tile's data would decode the tile wrongly. A clean
tile-table line matches memory, so its loss needs no mark. A fast clear of the
whole surface rewrites every record and tile state of the surface and ends
both marks. A tile that is resident in the depth cache when the mark is set
keeps its data and writes its state at eviction, so it is exact. A poison
code held only in a lost HiZ line is lost with it, which needs a further
fault.

An error in both copies of a depth-cache tag identity or of a memory request, in both the
early result and the identity copy of one late slot, in the ID and last-flag
code of a write-buffer beat, or in all three codes of a queue word, is outside
the fault model. The block then logs the fault with the tile fields at 0, and a queue
word that fails all three leaves its entry pinned until reset. A fifth
uncorrectable queue word that needs the poison queue while four requests wait
in it is outside the fault model too. Its record is logged, but its tile is not
poisoned. The same bit
flipped in two copies of a draw-state or surface entry, or of a memory
address behind the request registers, is outside the fault model as well,
and it is neither corrected nor detected. The same holds for
the same bit flipped in two copies of an order-ring slot word.

12.5 Bad shader returns
-----------------------

A shader return whose tag is not outstanding at the shader is logged with
cause 10 and otherwise ignored. This covers a tag that was never issued, a tag
already returned, a second lane carrying the tag of the first lane, and a
return after a reset of a quad issued before it, whose epoch differs from the
current one (section 8.4). ADDR holds the returned 12-bit shader tag, and the
tile fields read 0.

Returns are never refused, and a shader can return two bad tags in every
cycle, which is faster than records can be logged. The block therefore holds
bad returns in a queue of 8 transfers. A transfer that finds this queue full
is dropped, and each of its bad returns counts as a dropped record: it
increments FAULT_OVERFLOW and sets ``IRQ_STATUS.FAULT`` and
``IRQ_STATUS.FAULT_OVERFLOW``, as a record dropped at a full FIFO does.

12.6 Watchdog
-------------

With WATCHDOG set to ``W > 0``, a quad issued at cycle ``t`` that has not
returned by cycle ``t + W`` is reported once, with cause 9, the quad's tile
and draw index, its 12-bit shader tag in ADDR, SURFACE at 0, and ``IRQ_STATUS.WATCHDOG``. The record appears within 64
cycles after ``t + W`` and never before. The block keeps waiting for the
quad, and a later return is processed normally. Changing WATCHDOG applies to
all outstanding quads from the next cycle.

==============================================================================
13 Commands
==============================================================================

13.1 Flush
----------

A write of 1 to CTRL.FLUSH starts a flush. The flush holds the rasterizer
port, waits until all packets accepted before the write have been reported
to the color back end, writes back the dirty depth tiles, then writes back the
dirty HiZ lines and tile-table lines together, and completes when the last
write response has arrived. It then sets ``IRQ_STATUS.FLUSH_DONE``, clears
CTRL.FLUSH and releases the port. Tiles and lines stay resident and become
clean. After a flush, the surface in memory decoded through the tile states is
the complete depth and stencil image.

13.2 Abort
----------

A write of 1 to CTRL.ABORT starts an abort in the mode held by CTRL bits 2 and
3. The abort holds the rasterizer port. The modes are listed in the following
table.

=======  ==========  ==========================================================
Bit 2    Bit 3       Behavior
=======  ==========  ==========================================================
0        0           Drain. In-flight packets complete normally. The caches
                     are written back.
1        0           Discard. Tile packets that have not left the HiZ test
                     are dropped without a tag. Tagged quads
                     not yet issued retire silently. Issued quads are waited
                     for, take no late test and are reported with empty
                     coverage and ``aborted = 1``. The caches are written back.
0 or 1   1           Drain or discard as bit 2 selects, but the depth cache is
                     invalidated without write-back. HiZ and the tile table are
                     still written back.
=======  ==========  ==========================================================

Once every in-flight quad has been reported, the depth cache is flushed, and
then HiZ and the tile table are written back together. An abort that writes
the depth cache back also writes HiZ back beside the depth tiles, so the later
HiZ write-back finds only the lines that the depth tiles' range reports
changed. With bit 3 set, HiZ and the tile table are written back while the
depth cache is invalidated, because a dropped tile changes no HiZ record and
no tile state. An abort that dropped
depth writes (bit 2 or bit 3 set) then marks every surface
HiZ-unreliable until a fast clear covers the whole surface. Each issued AXI
transaction completes before the abort ends. The abort then sets
``IRQ_STATUS.ABORT_DONE``, clears ABORT_BUSY and releases the port.

In discard mode, an issued quad that is reported after the CTRL write is
reported either normally or with ``aborted = 1``, empty coverage and its own
poisoned flag, because quads already past the retirement read are completed
normally. The choice is made once for each quad, when the retirement reads
it. A quad reported normally has had its late test and its late update, and
a quad reported with ``aborted = 1`` makes no late update. Each issued quad
is still reported exactly once in primitive order. A dropped packet produces
nothing at any port and is not counted as culled.

With the memory accepting one beat per cycle and the color back end accepting
every transfer, the abort reaches idle within the following number of cycles
of the CTRL write:

::

   T_idle <= max(T_R, T_F) + N_p + N_q + 4*N_depth + N_t + 2*L_t + W_t + N_hiz + N_ttab + L_w
             + R*(L_w + 32) + 64

   R = ceil(N_hiz/12) + ceil(N_ttab/12) + 1

``T_R`` is the cycle of the last shader return of a quad issued before the
abort ends, and ``T_F`` the cycle of the last read response of a fill issued
before the abort ends. ``N_p`` is the number of tile packets that have not
left the HiZ test at ``max(T_R, T_F)``, which HiZ drops at one per cycle.
``N_q`` is the number of order-ring entries at ``max(T_R, T_F)``, at most
``2 * QUADS_IN_FLIGHT``. An entry leaves in one cycle or less. The
retirement takes two entries per cycle, but a quad that is tagged and not
issued must first pass the split, which takes one packet per cycle and two of
its quads per cycle (one at 8x). A packet of one quad, and every quad at 8x,
therefore costs one cycle per entry. ``N_t`` is the number of depth tiles that the write-back engine takes
after the CTRL write. These are the dirty tiles (none with bit 3 set) and the
tiles evicted for misses of in-flight packets. ``N_depth`` is the sum of their
raw footprints in 64-byte lines, depth and stencil planes together, whatever
number of their lines is dirty. ``L_t`` is the raw footprint of the largest
tile of the build (``5 * MSAA_MAX`` lines, D32F with S8). ``N_hiz`` and
``N_ttab`` are the number of HiZ and tile-table line writes made by the
abort, ``W_t`` the number of tile-table lines (128), which the tile-table
flush visits at one per cycle, and ``L_w`` the memory's longest latency from
the last write beat to its response.

Every dirty tile that the write-back engine takes passes through the encoder
whole, because its format is chosen from all its samples, even when a single
line is dirty. A clean tile is only read for its range, at one line per
cycle, which the terms below cover with room to spare. The encoder writes one 32-byte beat
per cycle, so a tile occupies its output side for 2 cycles per raw line. A tile written
whole sends its raw size or less, at most 2 beats per raw line, and a tile
written in its dirty lines only sends fewer. The write side takes the
encoder's beats as they come, so both passes share those 2 cycles per line.
The write side spends at most 2 more cycles on each run of lines (choosing the
run and issuing its request), and a tile has at most one run per line, which
gives at most 4 cycles per raw line, plus one cycle per tile to start it
(``4*N_depth + N_t``). The encoder holds one whole tile before its first
output beat, so the last tile adds its own input time, at most ``2*L_t``
cycles.

The first ``L_w`` is the last depth write response, after which the HiZ
records and tile states are final. ``R`` counts the write rounds of the HiZ
and tile-table lines. Each has 12 write-back IDs (section 10.2), and an ID
carries one write at a time, so at most 12 lines of each are in flight and a
line write that finds every ID in use waits for a response. A round is one
write latency plus at most 32 cycles from the response to the next write on
the freed ID (the pending-write record, the line read and the memory
interface). Depth write beats that hold up a round are already counted in
``4*N_depth``. The HiZ write-back beside the depth tiles and the one after them
can each end part-way through a round, which the final 1 covers. The rounds
of HiZ and of the tile table are added, although the two run side by side.

==============================================================================
14 Requests that Meet
==============================================================================

This section gives the outcome wherever two requests can meet on one address
or resource. Where the order is free, it says so.

14.1 Same sample
----------------

The final buffer equals in-order processing, whatever the shader return order.
The cases are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two EARLY quads of different packets on one quad position
     - Tested in primitive order. The younger sees the older's write, including
       back to back on one line.
   * - Older quad with a late update (EARLY_REJECT or LATE), then a younger quad
       of any mode on the same position that needs the tile
     - The older quad's count is raised at the data stage in the same cycle as
       its check, in quad order. The younger waits at the data stage until the
       older's late write holds the line. Equal to in-order processing.
   * - Older EARLY quad, then a younger quad with a late update
     - The early test handles both in primitive order, so the younger's early
       test and its late test both see the older's write.
   * - Two positions that share a hazard-table entry
     - A waiting quad proceeds once it is the oldest quad of the ring that has
       not completed. The wait only delays it.
   * - Older late-test quads and younger early-test quads on other positions
       of the same lines
     - The late test goes first (section 14.2). An early quad that holds a
       line the late test waits for gives it up and reads it again after the
       late write. Equal to in-order processing.
   * - Two quads on one position in one cycle
     - Lane 1 sees lane 0's count and write. Equal to in-order processing.
   * - Returns in any order
     - Late tests run in tag order at retirement. The return order has no
       effect on the buffer or on the color back end order.

14.2 Same line
--------------

At most one read-modify-write of a depth-cache line is in flight among the
early test, the late test, fills, write-backs and scrubs. The holder locks the
line with its read and unlocks it with its write. Other requests for the line
wait. The late test wins conflicts with the early test. A late-test read that
finds its line, or the partner line of a paired read, locked by the early test
for quads that still wait for other lines makes the early test write that
line back and read it again once the late test has written it. A line that the
early test holds for quads that have all their lines is kept until their
write. No requester therefore holds a line while it waits for a line held by a
requester that waits for it. The early test forwards its own pending writes to
a younger quad on the same line, so back-to-back quads on one line do not
stall. A requester is granted within 16 cycles of the line becoming unlocked.

14.3 Same tile
--------------

The cases on one depth tile are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Second packet for a tile that is filling
     - Queued behind the fill in the miss queue. No second fill is issued.
   * - Packets of other tiles while a tile fills
     - A hit on a resident tile with no queued miss packets passes the waiting
       packets. Quads of one tile stay in primitive order.
   * - Cache space
     - A tile's data units and its entry are reserved at the tag stage in
       packet order. A packet that cannot reserve them waits there, and
       younger packets wait behind it. A waiting packet starts the eviction of
       an idle resident tile, whether it lacks units or an entry, and depends
       only on older packets.
   * - Late slots
     - A quad takes a late slot at the data stage, before the early test. One
       slot is kept for the oldest unfinished quad of the ring. A quad without
       a slot stalls only its own queue.
   * - Eviction
     - Only a tile with no pinned quad is evicted. A tile is pinned from its
       packet's tag stage until the last quad has finished its update, which
       is when every line that the quad locked has been written.
   * - Miss on a tile being written back
     - Waits for the response of every write request of the tile, in
       whatever order they arrive, then fills from memory.
   * - Write-back error with a packet waiting for the tile
     - The tile becomes resident and poisoned without a fill, and the waiting
       packets proceed with the poisoned flag. A packet that arrives after the
       error takes no entry and proceeds at once with the poisoned flag.
   * - Surface commit with tiles resident
     - Dirty tiles of the surface index are written back with the old entry and
       every tile of the index is invalidated in the depth cache, HiZ and tile
       table before the new entry is copied.
   * - Fill error with packets queued
     - The tile becomes resident and poisoned, and the queued packets proceed
       with the poisoned flag. Later packets of the tile take no entry and
       leave behind them with the poisoned flag. The entry is dropped once no
       quad pins it and the tile table has recorded the poisoning, and it is
       recognized as poisoned until HiZ has taken the tile's poison request
       (section 12.2).
   * - Flush with traffic
     - Applies to packets accepted before the CTRL write. Later packets wait at
       the port.
   * - Fast clear with tiles resident or writing back
     - Waits for write-backs and range reports, drops resident tiles of the
       rectangle, rewrites their HiZ records, then writes the tile states.
   * - Partial fast clear with a new clear value
     - Cleared tiles outside the rectangle are first written with the old value
       and set to RAW.

14.4 Same HiZ line
------------------

Requests that reach HiZ (descriptors, range reports and poison requests)
enter its lookup one per cycle. HiZ holds up to one poison request per port,
and it accepts a poison request in every cycle in which it holds none from the
same port, whatever its lookup and its descriptor output are doing. Reports
and descriptors are handled in the order in which their ports accept them,
and neither is accepted while a poison request is offered or held, so a held
request enters the lookup ahead of every later report and descriptor. Among
the requests that wait to enter, a poison request from the tile table goes
first, then one from the depth cache, then a report, then a descriptor. A
descriptor that waits at the depth cache's port keeps its fields, except
that the marking of section 12.2 can set its ``poisoned`` flag and clear
``hiz_accept`` and ``direct_update``. A test and an update
of the same tile in consecutive cycles are forwarded, and the test sees the
update. A miss on a
line being written back waits for its write response. A fill that installs
a range differing from the memory record marks the line dirty. A range
report is applied only under the sequence rule of section 9.6.

14.5 Same tile-state line
-------------------------

A lookup and an update of tiles in one line are handled in arrival order. A
miss on a line being written back waits for its write response. The two lines
that share a 32-byte beat are independent, and the order between their
transactions is free (section 10.3).

14.6 Registers and commands
---------------------------

The cases on registers and commands are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - APB write to a staging entry while a commit of it waits or takes effect
     - The commit copies what the staging entry holds in the cycle the copy
       takes effect.
   * - Two APB accesses
     - Sequential by protocol.
   * - Counter increment in the cycle of a clearing write
     - The counter is cleared and the increment is lost.
   * - IRQ_STATUS event in the cycle of a clearing write
     - The bit stays set.
   * - Fault record arriving with the FIFO full
     - Dropped and counted (section 12.1).
   * - Fault records from two sources in one cycle
     - Both are logged. Their order in the FIFO is free.
   * - FAULT_POP in the cycle a record arrives
     - The head is popped and the new record is appended. If the FIFO was full
       at the start of that cycle, the new record is dropped and counted,
       because fullness is judged before the pop.
   * - Query begin of an active slot
     - The slot restarts with a zero result.
   * - FLUSH written while a flush runs
     - No further effect.
   * - ABORT written while a flush runs
     - The abort waits and starts when the flush completes. ABORT and
       ABORT_BUSY read 1 while it waits.
   * - FLUSH written while an abort runs or waits, or ABORT while an abort runs
     - No further effect. The abort writes the caches back as a flush would.
   * - FLUSH and ABORT written together
     - The abort runs and no separate flush is made.
   * - Bad shader returns faster than records can be logged
     - Dropped and counted once the tracker's queue of 8 transfers is full
       (section 12.5).
   * - Fence, query and commit events with traffic
     - Applied in stream order.

14.7 Shader port
----------------

A return of a tag twice is a bad return. The first return is used and the
second is ignored (section 12.5). Results of different tags can arrive in any
order and in the same transfer. A quad reported overdue by the watchdog is
processed normally when it returns.
