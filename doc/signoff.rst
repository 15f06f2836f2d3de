==============================================================================
Willemite-HiZ Synthesis and Layout Sign-off
==============================================================================

==============================================================================
1 Flow
==============================================================================

The design is synthesized and laid out on the ASAP7 PDK with the stock
OpenROAD flow scripts, found through ``FLOW_HOME``. One configuration
(``syn/config.mk``) and one constraint file (``syn/constraints.sdc``) serve
every run. Yosys reads the RTL through the slang frontend with
``WZ_ASAP7_MACROS`` defined, so that ``wz_ram_sp`` and ``wz_ram_1r1w`` tile
their arrays into the platform's fakeram and fakeregfile macros. The ten
units are kept as separate modules in the netlist, so that area and paths
can be attributed to a unit. Every run writes into the build folder only.

The runs are started by the make targets in the following table. The top
Makefile runs ``synth`` and ``pnr`` with the build folders ``build/synth`` and
``build/pnr``, and the unit targets write into ``build/syn``.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Target
     - Run
     - Summary
   * - ``make synth``
     - Full-size build (MSAA 8, 512 quads, 64 KB, 4,096 HiZ entries),
       synthesis and timing of the netlist at both corners
     - ``synth_summary.txt``
   * - ``make pnr``
     - Layout build (MSAA 8, 64 quads, 16 KB, 1,024 HiZ entries) of the whole
       top through routing and extraction
     - ``pnr_summary.txt``
   * - ``make -C syn unit-<module>``
     - One unit alone as top, full-size parameters, synthesis and timing
     - ``unit_<module>.txt``
   * - ``make -C syn pnr-unit-<module>``
     - One unit alone as top, layout-build parameters, through routing and
       extraction
     - ``pnr_<module>.txt``
   * - ``make -C syn pnr-units``
     - ``pnr-unit-<module>`` for all ten units
     - one file per unit

Each summary gives, for setup and for hold at each corner, the worst slack
over every path group (the clock group and, after layout, the recovery and
removal group) and the number of endpoints with negative slack in any group.
It also gives the cell count, macro count and area per unit.
The ten worst setup paths at WC and hold paths at BC are written beside it.
A target fails when its check fails: ``make synth`` and ``unit-<module>`` on
a setup violator at WC, ``make pnr`` on a setup or hold violator at either
corner, an unrouted net or a router DRC violation. A corner and check with no
timed path fails too.

==============================================================================
2 Constraints
==============================================================================

A single clock ``clk`` runs at 450 MHz. The constraint values are given in the
following table, in picoseconds.

==============================  ===========  ====================================================
Constraint                      Value        Reason
==============================  ===========  ====================================================
Clock period                    2,222        450 MHz
Setup uncertainty               50           Jitter and skew
Hold uncertainty                20           Skew only, launch and capture share one edge
Input delay, maximum            666.6        30% of the period is taken by the driving logic
Input delay, minimum            111.1        5% of the period
Output delay, maximum           666.6        30% of the period is left to the receiving logic
Output delay, minimum           111.1        5% of the period
``rst_n``                       false path   Asynchronous input, enters through ``wz_sync_reset``
==============================  ===========  ====================================================

The synchronized reset is one unbuffered net until placement, so the
synthesis reports time data pins only (recovery and removal checks are off).
After layout the reset tree is buffered, and the final report times the
recovery and removal checks with the data paths. Before clock tree synthesis
the clock is ideal, so hold slack at that stage is informative only. Hold
paths are repaired during clock tree synthesis.

A unit run applies the same port delays to the unit's own ports. A path that
enters and leaves a unit without a flop therefore has 839 ps, and a unit
whose handshake is answered in the same cycle (the ordering tracker's grant
to the split, for example) is judged against that budget. The top-level run
replaces this estimate with the real paths between units.

==============================================================================
3 Macros
==============================================================================

The RAM wrappers pick, for each array, the macro shape with the smallest
total footprint within 64 macros. The shapes available to them are listed in
the following table. Every one of them is read by the flow, and the
placement halo around a macro is 2 um. Synthesis stops on any array of more
than 4,096 bits left outside the wrappers.

=========================  ====================================================  ===============
Macro family               Shapes (depth x width)                                Wrapper
=========================  ====================================================  ===============
``fakeram7``, one port     256x256, 64x256, 256x32, 2048x39, 128x64, 256x34,     ``wz_ram_sp``
                           64x21, 64x25, 64x28
``fakeregfile``, 1R1W      128x64, 64x64, 32x46                                  ``wz_ram_1r1w``
=========================  ====================================================  ===============

The slang frontend unrolls at most 4,000 loop iterations by default. The
per-entry update loops of the ordering tracker's hazard table (512 entries
with eight ports each) exceed it, so the limit is raised to 100,000 in the
configuration.

==============================================================================
4 Results
==============================================================================

4.1 Units alone
------------------------------------------------------------------------------

Each unit was synthesized alone at its default parameters, which are those of
the full-size build, with ``make -C syn unit-<module>`` on 2026-12-21. The
units ran one at a time under the host's single synthesis slot, which other
synthesis runs also used, each limited to 45 minutes and given 2 cores
(``NUM_CORES=2``), from a copy of the repository as it stood at the start of
this release's work. A unit that failed setup was fixed in the RTL and
synthesized again from a copy of the fixed tree, in the row marked fixed. The
results are given in the following table. The wall time runs from the first
step of the flow to the written summary and leaves out the time spent waiting
for the slot, and the CPU time is that of the Yosys step. WNS is the worst
setup slack at WC at 450 MHz, cells and area are those of the summary, and
flops are the cells of the synthesis statistics (``synth_stat.txt``) whose
names begin with ``DFF``.

.. list-table::
   :header-rows: 1
   :widths: 18 9 9 10 8 9 8 29

   * - Unit
     - Wall time
     - CPU time
     - Cells
     - Flops
     - Area (um2)
     - WNS (ps)
     - Result
   * - ``wz_tile_front``
     - 7.4 min
     - 284 s
     - 66,579
     - 10,503
     - 26,328
     - -20.0
     - setup failed at 1 endpoint (case T4 of section 5), 64 macros
   * - ``wz_tile_front``, fixed
     - 6.6 min
     - 284 s
     - 65,488
     - 10,429
     - 26,190
     - +225.8
     - setup met, 64 macros
   * - ``wz_tile_table``
     - 33.1 min
     - 1,614 s
     - 89,803
     - 10,322
     - 12,977
     - +468.5
     - setup met, 6 macros
   * - ``wz_control``
     - 2.8 min
     - 124 s
     - 35,457
     - 5,576
     - 4,865
     - +179.1
     - setup met, 2 macros
   * - ``wz_mem_if``
     - 5.0 min
     - 201 s
     - 49,077
     - 8,415
     - 8,469
     - +373.4
     - setup met, 6 macros
   * - ``wz_quad_split``
     - 1.8 min
     - 72 s
     - 24,624
     - 4,054
     - 3,333
     - +21.5
     - setup met
   * - ``wz_codec_dec``
     - 12.5 min
     - 657 s
     - 140,254
     - 18,104
     - 20,112
     - +688.1
     - setup met, 5 macros
   * - ``wz_sample_interp``
     - 9.8 min
     - 492 s
     - 83,184
     - 8,100
     - 10,792
     - +434.1
     - setup met
   * - ``wz_codec_enc``
     -
     -
     -
     -
     -
     -
     - stopped at the 45-minute limit in coarse optimization
   * - ``wz_order_tracker``
     -
     -
     -
     -
     -
     -
     - not started before this release was made

Two units were not run in this round, because ``wz_depth_cache`` and
``wz_hiz`` were being changed. The early and late tests were run after their
line packing was rebuilt, as described below. In the previous round the depth
cache, HiZ and the ordering tracker were stopped at a 50-minute limit in ABC
and the early and late tests in coarse optimization. In this round the codec
encoder was stopped at its 45-minute limit in coarse optimization (Yosys
``opt`` passes), and the ordering tracker was not started.

In the first run the tile front failed setup by 20.0 ps at WC at one
endpoint. The path and its fix are case T4 of section 5, and after the fix
the unit meets setup by 225.8 ps. The two failures of the previous round, in
the tile front (-829.1 ps) and the tile table (-8.2 ps), are gone. The tile
front's worst path no longer runs through the packet-store index, and the
tile table meets setup by 468.5 ps.

A coarse (pre-ABC) statistic of the depth cache from an earlier round, taken
with Yosys without flattening, gives 77,026 coarse cells, of which
``wz_dc_tags`` holds 37,836 (12,710 multiplexers and 5,600 equality compares),
``wz_dc_report`` 12,788, ``wz_dc_tag_victim`` 6,571 and ``wz_dc_bank_arb``
5,468.

After the sample steering of ``wz_ds_pipe`` was rewritten as fixed wiring per
format and sample count (``wz_sample_unpack`` and ``wz_sample_pack``), the early
and late tests were synthesized again with ``make -C syn unit-wz_early_test``
and ``make -C syn unit-wz_late_test``, one after the other with a 45-minute
limit and 2 cores on the shared host, on 2026-12-21. Both passed coarse
optimization, where the first round had stopped, and entered ABC 14 minutes
(early) and 15 minutes (late) after the synthesis step started, with about
563,000 and 564,000 generic gates. The early test was stopped by the limit after 28
minutes in ABC and the late test after 29 minutes there, so neither unit
has a cell count, flop count or slack. Synthesized alone with a plain Yosys
``synth`` outside the flow, the extraction of one lane maps to 18,705 generic
gates in 12 s against 31,186 gates in 99 s for the loops it replaced, and the
packing of one lane to 6,671 gates in 29 s against 7,174 gates in 108 s.

A second round ran later on 2026-12-21 from the tree of this release, for the
units without a result, again with ``make -C syn unit-<module>``, a 45-minute
limit and 2 cores. Two units ran at a time, one in each of the host's two
synthesis slots (9 GB of memory each), while simulation jobs kept every core
of the host busy. The results are given in the following table. The generic
gates are those of the netlist that the flow hands to ABC, and the times are
measured from the start of the flow.

.. list-table::
   :header-rows: 1
   :widths: 18 10 14 12 46

   * - Unit
     - Wall time
     - ABC entered
     - Generic gates
     - Result
   * - ``wz_order_tracker``
     - 45.3 min
     - 2.2 min
     - 230,838
     - stopped at the limit after 43 minutes in ABC
   * - ``wz_late_test``
     - 45.3 min
     - 39.9 min
     - 594,418
     - stopped at the limit in ABC, after about 24 rounds of ``opt -full``
       following ``memory_map`` that took 37 minutes
   * - ``wz_early_test``
     - 45.2 min
     - 11.1 min
     - 562,798
     - stopped at the limit after 34 minutes in ABC
   * - ``wz_hiz``
     - 45.2 min
     - 1.7 min
     - 192,098
     - stopped at the limit after 43 minutes in ABC
   * - ``wz_codec_dec``
     - 7.2 min
     - 1.7 min
     - 
     - finished with 140,254 cells, 18,104 flops, 20,112 um2 and a WNS of
       +688.1 ps, the figures of the first round
   * - ``wz_codec_enc``
     - 16.9 min
     - 6.0 min
     - 452,406
     - finished with 389,601 cells, 65,752 flops, 63,933 um2 and a WNS of
       +931.3 ps, setup met, 25 macros
   * - ``wz_depth_cache``
     - 27.7 min
     - 24.3 min
     - 1,406,737
     - stopped in ABC at the end of the round, 3 minutes after it entered

The depth cache ran ahead of the codec encoder, which has a result from the
first round. The encoder finished, and the depth cache was stopped at the end
of the round. Apart from the two codec units, no unit of this round has a cell
count, flop count or slack, so none of them is timed. The size of each module
before technology mapping was counted with ``make -C syn stat-<module>``,
which reads the unit with its hierarchy kept and its RAM macros as black boxes
and maps it to generic gates with no optimization beyond ``opt -fast``. The
counts of 2026-12-21 are given in the following table for the modules that
hold most of each unit. The count of the depth cache stopped in ``techmap`` at
a 6 GB memory limit, so it has no row. Before this round the file list of
``unit-wz_depth_cache`` lacked the codec that the depth cache instantiates, so
that target could not elaborate.

.. list-table::
   :header-rows: 1
   :widths: 20 26 14 10 30

   * - Unit
     - Module
     - Generic gates
     - Flops
     - Largest gate kinds
   * - ``wz_order_tracker``
     - whole unit
     - 222,914
     - 18,421
     - 109,994 multiplexers
   * -
     - ``wz_hazard_table``
     - 109,146
     - 5,755
     - 33,301 multiplexers, 26,847 XOR
   * -
     - ``wz_order_ring``
     - 96,268
     - 8,726
     - 68,547 multiplexers
   * - ``wz_early_test``
     - whole unit
     - 699,777
     - 28,152
     - 569,704 multiplexers
   * -
     - ``wz_line_hold``
     - 520,168
     - 18,946
     - 475,815 multiplexers
   * -
     - ``wz_ds_pipe`` (own logic)
     - 56,554
     - 7,975
     - 48,011 multiplexers
   * -
     - ``wz_ds_test`` (each of 2)
     - 41,639
     - 0
     - 5,646 multiplexers
   * - ``wz_late_test``
     - whole unit
     - 610,992
     - 34,351
     - 379,432 multiplexers
   * -
     - ``wz_line_hold``
     - 254,804
     - 9,485
     - 233,744 multiplexers
   * -
     - ``wz_plane_eval`` (each of 2)
     - 36,679
     - 3,735
     - 7,308 XOR
   * - ``wz_hiz``
     - whole unit
     - 209,493
     - 25,379
     - 145,875 multiplexers
   * -
     - ``wz_hiz`` (own logic)
     - 114,775
     - 17,929
     - 77,703 multiplexers
   * -
     - ``wz_hiz_lookup``
     - 30,039
     - 737
     - 28,515 multiplexers
   * -
     - ``wz_hiz_pipe``
     - 24,675
     - 3,079
     - 13,704 multiplexers
   * -
     - ``wz_hiz_walk``
     - 20,727
     - 106
     - 17,520 multiplexers
   * - ``wz_codec_enc``
     - whole unit
     - 386,416
     - 61,395
     - 78,566 XOR
   * -
     - ``wz_codec_enc`` (own logic)
     - 182,902
     - 18,777
     - 67,641 AND, 34,211 XOR
   * -
     - ``wz_codec_plane_tab`` (each of 10)
     - 16,671
     - 3,596
     - 3,524 XOR

The counts name the structures of the table below. The held-line table is
three quarters of the early test and two fifths of the late test, and in the
early test its multiplexers are the line data of 32 entries of 512 bits, read
by 6 slots and 2 write ports and written per byte by 6 finishing slots and 2
read responses in every cycle. The hazard table's 512 counts each carry a
12-bit adder, a clamp and two 10-bit parity trees, and each entry is selected
by 8 decoded ports. The order ring's multiplexers are its per-slot flags and
hazard index, read at computed slots by 8 ports and written at computed slots
by up to 10. The HiZ unit's own logic is its line state and tags of 512 lines
in flops (17,929 flops), read at the lookup set, the walk group, the queue
head and the write-back line. The codec encoder keeps 35,960 of its 61,395
generic flops in its ten plane tables.

The units whose synthesis takes long, or whose size is well above what their
function needs, hold the structures listed in the following table. Each is a
table of entries in flops that is read or written at a computed index, or
updated for every entry in one cycle, or compared per entry against several
ports.

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Unit
     - Module
     - Structure
   * - ``wz_order_tracker``
     - ``wz_hazard_table``
     - 512 counts with parity, each compared in every cycle against the
       indices of 2 increment and 6 decrement ports and summed, which is
       4,096 index compares and 512 adders (now one decoder per port and a
       four-bit change per entry), and read by the grant at the hashed
       position of each lane (now one hold bit per entry, case T5 of
       section 5)
   * - ``wz_order_tracker``
     - ``wz_order_ring``
     - 512 slots of flags, hazard index and lap bit in flops, written by
       grant, result, issue, return and retirement and read by six ports
   * - ``wz_early_test``, ``wz_late_test``
     - ``wz_line_hold``
     - 32 (early) and 16 (late) held lines of 512 data bits in flops, read at
       a computed entry by six slots and two write ports, written per entry on
       every merge, and each entry's address compared against six slots (the
       merge is now one 2:1 mux per byte and slot). Not rebuilt, because any
       entry can take 8 reads and 8 writes in a cycle (Willemite-HiZ
       Microarchitecture, section 4)
   * - ``wz_early_test``, ``wz_late_test``
     - ``wz_ds_pipe``
     - the bytes of a shared line were written into the slot named by a
       computed alias, which built a write decoder over all six slots for
       every byte (now a loop over constant target slots), and the sample to
       line position steering was a 32-input mux per word (now fixed wiring
       per format and sample count in ``wz_sample_unpack`` and
       ``wz_sample_pack``)
   * - ``wz_hiz``
     - ``wz_hiz_lookup``
     - the 8 ways of a set were read with a 32-bit computed line number, so
       that each way read all 512 lines instead of the 64 of its way (now the
       line number is the way and set concatenated)
   * - ``wz_hiz``
     - ``wz_hiz``
     - 512 lines of tag, valid, dirty, tile-valid, pin and state bits in flops,
       read per way, per walk group and per result, and written by up to five
       sources per cycle. The line state is not rebuilt.
   * - ``wz_depth_cache``
     - ``wz_dc_tags``, ``wz_dc_report``
     - per-entry state (pins, queue counts, dirty, poison, report ranges and
       written lines) updated in one loop over every unit entry per cycle, each
       entry compared against 4 unpin, 4 dirty, 8 bank-poison and the report
       lane ports. Not rebuilt.
   * - ``wz_codec_dec``
     - ``wz_codec_dec``
     - 18,104 flops and 140,254 cells in this round for a tile decoder,
       against 7,307 flops and 93,513 cells in an earlier release

None of these structures was rebuilt in the second round, so the units that
hold them remain untimed. The order ring's hazard index and late-update flag
are written only at the grant and read at the result and at the scan. A
possible fix carries them with the quad in the early result and keeps them in
the late-slot result banks, which are already RAMs, while the flags stay in
flops. It was neither built nor checked. The hazard table and the held-line
table take up to 8 updates per entry in each cycle, which no macro serves.
Each needs a banked organization with a bound on the updates per bank and
cycle before its storage can move behind a RAM wrapper.

A third round ran on 2026-12-21 on the units changed by this release, each from
its own branch's tree, with ``make -C syn unit-<module>``, a 60-minute limit
and the host's two synthesis slots. The results are given in the following
table. The ordering tracker ran after its ring slots were held three times
with a vote, its hazard index was taken from the quad position instead of the
ring, and its hazard counts were narrowed to 3 bits.

.. list-table::
   :header-rows: 1
   :widths: 18 9 10 8 9 8 38

   * - Unit
     - Wall time
     - Cells
     - Flops
     - Area (um2)
     - WNS (ps)
     - Result
   * - ``wz_order_tracker``
     - 42.2 min
     - 172,026
     - 20,076
     - 38,026
     - -160.1
     - setup failed at two endpoints (case T5 of section 5), 56 macros
   * - ``wz_codec_enc``
     - 24.8 min
     - 393,155
     - 66,787
     -
     - +939.9
     - setup met, after the two-line input port
   * - ``wz_codec_dec``
     - 20.1 min
     - 295,421
     - 29,470
     -
     - +687.8
     - setup met, after the two-line output (64 lanes)
   * - ``wz_mem_if``
     - 3.3 min
     - 55,094
     - 8,783
     - 9,272
     - +402.0
     - setup met, after the request registers were held twice under SECDED
   * - ``wz_hiz``
     - 60.0 min
     -
     -
     -
     -
     - stopped at the limit in ABC, run on the tree before the HiZ queue's
       SECDED

The HiZ run read the tree at the start of the round, so it does not include
the protected HiZ queue. The final RTL of the depth cache, the early and late
tests and the tile front was not synthesized in this round.

A fourth round ran on 2026-12-21 for the ordering tracker alone, with
``make -C syn unit-wz_order_tracker``, a limit of 60 minutes (50 minutes for
the second run) and 2 cores (``NUM_CORES=2``) in one of the host's two
synthesis slots, each run from a copy of this release's tree (a 60-minute
limit and the tree with the shared decoder for the third run). The first run
followed the rebuilt hazard grant (case T5 of section 5), and the second also
the retire stage's late-request room (case T6). The results are given in the
following table, with flops counted as in the first round.

.. list-table::
   :header-rows: 1
   :widths: 18 9 10 8 9 8 38

   * - Unit
     - Wall time
     - Cells
     - Flops
     - Area (um2)
     - WNS (ps)
     - Result
   * - ``wz_order_tracker``
     - 30.3 min
     - 170,655
     - 20,076
     - 37,918
     - -132.0
     - setup failed at 11 endpoints (case T6 of section 5), 56 macros
   * - ``wz_order_tracker``, fixed
     - 27.6 min
     - 171,070
     - 20,076
     - 37,925
     - +8.9
     - setup met, 56 macros
   * - ``wz_order_tracker``, shared decoder
     - 27.3 min
     - 172,001
     - 20,076
     - 37,907
     - -93.6
     - setup failed at one endpoint, the lane 1 hazard grant, 56 macros

In the first run the hazard grant was no longer among the failing paths, and
the failing endpoints were the read enables of the late-slot macros of bank
0, which the third round did not report. After the fix of case T6 the worst
path is the hazard grant of lane 1 (+8.9 ps), then that of lane 0 (+125.4
ps) and the late-slot read enables (+128.6 ps). The lane 1 grant spends
235 ps in the buffer tree that synthesis puts on a hashed index bit, which
selects among the 512 entries, so its margin after placement depends on how
that tree is built. Computing the position hash in the split, from its own
flops, would take the hash off this path. A third run replaced the ring's and
the hazard table's own index decoders by one shared decoder module, which is
the same logic, and failed setup by 93.6 ps on the same lane 1 grant. The
shared decoder was therefore taken out again, so the release's RTL is that of
the second run. ``make -C syn unit-wz_hiz`` ran beside it with a limit of
150 minutes, on the tree before this release's SECDED line tags, and was
stopped in ABC at the limit. The two-line codec encoder was run with
``make -C syn unit-wz_codec_enc`` and stopped in ABC with 752,732 generic
gates going in, so it has no result either. The early and late tests, the HiZ
unit and the depth cache were not run in this round, because their tables in
flops were not rebuilt.

In an earlier release the control unit met setup by +569.1 ps, the tile front
by +198.3 ps and the tile table by +16.9 ps, and the memory interface
(-76.1 ps), the sample interpolator (-177.1 ps) and the split (-211.8 ps)
failed. Section 5 lists those paths. These units have changed since.

4.2 Full-size synthesis
------------------------------------------------------------------------------

``make synth`` was started on the complete default build on 2026-12-20 on the
same shared host. The canonicalization step finished in 19.7 minutes (252 s of
CPU time, 1.3 GB). The synthesis step ended after about 17 minutes in coarse
optimization after ``flatten``, when make reported that it had no child
process left and the run was terminated. No full-size figures are given.

4.3 Layout
------------------------------------------------------------------------------

The layout build has not been run. The sample interpolator keeps MSAA 8 in
the layout build and alone exceeds 80,000 cells, so the layout build is well
past 40,000 cells. ``make -C syn pnr-units`` lays out each unit alone at the
layout size, from the same configuration and constraints, and ``make pnr``
lays out the whole top.

==============================================================================
5 Timing failures
==============================================================================

The paths that failed at WC in the earlier release (T1 to T3) and in the
rounds of this release (T4 to T6) are listed in the following table, with the RTL change that
removes them. Slack is at WC against the 2,222 ps period, and depth counts
the cells on the path.

.. list-table::
   :header-rows: 1
   :widths: 5 14 26 10 45

   * - Case
     - Unit
     - Path
     - Slack (ps)
     - Fix
   * - T1
     - ``wz_mem_if``
     - Client request ``id`` (``hiz_mem_rd_req``, ``ttab_mem_rd_req``) to
       ``mem_cache_rd_ready``, depth 18
     - -76.1
     - The ready of each client is decided in the same cycle as the request
       arrives: the request ``id`` selects ``slot_valid_q`` (``wz_mem_rd``,
       ``eligible``), the round-robin grant follows, and ``push_valid`` drives
       the ready and every slot register enable. Register each client's
       request in a one-entry buffer in front of the arbiter, so that the
       ready comes from the buffer's empty flag and the lookup starts from
       flops. The write side (``busy_q`` in ``wz_mem_wr``) has the same
       structure and meets timing by 113.7 ps only.
   * - T2
     - ``wz_sample_interp``
     - ``early_interp_quad`` (``samples_log2``, ``plane_b``, ``plane_c``) to
       ``u_plane_eval.stage1_sample_x_q`` and ``stage1_sample_y_q``,
       depth 36, 239 endpoints
     - -177.1
     - Stage 1 of ``wz_plane_eval`` selects the sample position by the
       incoming sample count and adds up to four shifted 44-bit slopes in
       series, straight from the unit input. Register the quad at the input
       of ``wz_plane_eval``, or form the sums of slope pairs in stage 1 and
       add them in a following stage.
   * - T3
     - ``wz_quad_split``
     - ``order_all_ring_head`` to ``split_order_hz_req`` and
       ``split_cache_head_pop``, depth 24, 82 endpoints
     - -211.8
     - The head ages are subtracted and compared (``head_age``,
       ``head_older``), the chosen head is muxed in (``select_head``,
       ``select_mask``) and the quad tag is added (``first_tag`` plus
       ``select_issued`` plus lane) in the cycle in which the tracker answers
       the request. Register the queue choice, which cannot change while
       both heads stay and the ring head only moves forward, and keep the
       next quad tag of each head in a register updated on grant, so that
       the request is a mux of flops.
   * - T4
     - ``wz_tile_front``
     - Plane fields of ``rast_pkt`` to ``u_tile_range.partial_min_e1``,
       depth 37, 1 endpoint
     - -20.0
     - The first corner add (A plus the B step when its sign selects it)
       was taken from the port, behind the 666.6 ps input delay, and
       mapped to a 44-bit chain of majority cells. The plane and its two
       steps are now registered at the port with no add, and the next
       stage, which had 331.7 ps of slack into ``plane_min_e2`` and
       ``plane_max_e2``, sums A with both steps. The range latency is
       unchanged.
   * - T5
     - ``wz_order_tracker``
     - ``split_order_hz_req`` to ``order_split_hz_grant[1]`` (and ``[0]``
       at -42.2 ps), 2 endpoints
     - -160.1
     - The hazard grant is answered in the request's cycle. The quad
       position was hashed, the 512-entry count and parity were read and
       checked, and lane 0's grant fed lane 1's, all between the unit's input
       and output delays. Every entry now forms a hold bit (count not zero or
       parity failing) from its own flops, so each lane reads one bit at its
       hashed position. Lane 1's forward check no longer takes lane 0's grant,
       and lane 0 is no longer held by lane 1's parity error. The grant and
       its throughput are otherwise unchanged, and in the fourth round of
       section 4.1 the grant meets setup by 8.9 ps (lane 1) and 125.4 ps
       (lane 0).
   * - T6
     - ``wz_order_tracker``
     - Late-slot result word (``u_slots.g_bank[1].u_result_ram`` read data)
       through the read stage of ``wz_order_retire`` to the read enables of
       the bank-0 row-0 macros of ``u_slots``, depth 26, 11 endpoints
     - -132.0
     - The scan's read enable (``bank_read``) waits for ``read_move``, whose
       space checks (late credits, a free fault register) depend on the words
       just read and their parity. The logic ends at 1,279 ps, and the last
       two gates (an OAI22x1 and a NOR2x1 driving 13 and 11 macro pins, with
       no buffer before placement) take 975 ps. The room for one and for two
       late requests (late register free, credits) is now worked out from
       flops, and the count of late requests in the words just read only
       selects between them, which is the same function. The path meets
       setup by 128.6 ps in the second run of the fourth round.

The tile table met timing by 16.9 ps only in an earlier release, and on the
release before this change ``make -C syn unit-wz_tile_table`` (2026-12-21,
34 minutes) gave 94,871 cells, 10,270 flops, 6 macros and a WC setup slack
of -8.2 ps on 6 endpoints. The path runs from the surface table
(``front_all_surface``) through the raw-tile address arithmetic of
``wz_ttab_raw`` straight to the ``ttab_mem_wr_req`` tile fields, 22 cells
without a flop. The raw-tile engine now takes the surface entry into a
register with each job, so that the request starts from flops, and in this
round the unit meets setup by 468.5 ps.

In an earlier release the tile front met timing by 198.3 ps, and its worst
path ended in a net of fanout 45 that synthesis left unbuffered: the free-list
head of the packet store (``u_packet_store.u_free_list.buffer_head_q``)
decided the stage enable of ``u_tile_range``, and one AOI21 gate spent 1.4 ns
driving it. The margin after placement depends on how such nets are buffered.

==============================================================================
6 Elaboration Check
==============================================================================

``make elab`` reads the design into Yosys through the slang frontend and fails
on any latch, combinational loop, undriven net or multiply driven net
(``select -assert-none`` on the latch cells, ``scc -expect 0`` and
``check -assert``). The frontend flattens everything below the top into one
module, so a loop that runs through several units is found as well. A run that
is stopped, or whose log lacks either verdict line, fails.

The minimum build is read whole. The default and layout builds do not fit in
memory that way. A whole default build was stopped by the host's
out-of-memory killer in ``opt_clean`` after ``proc`` at 3.6 GB, and a whole
layout build at 4.3 GB. These two builds are therefore read once per unit
(``elab-<build>-<module>``), with the top and that unit elaborated and the
other ten units black boxes, and once more with every unit a black box
(``elab-<build>-top``). The last run also asserts that each of the eleven
units is instantiated exactly once, so that no unit run passes on an empty
unit. Every module of the default build is checked in this way with exactly
the parameters that the top gives it. A loop that runs through two units is
found only in the minimum build.

The RAM wrappers are read with ``WZ_ASAP7_MACROS`` defined and the macro
stubs of the common unit test, so every array behind a wrapper is a black-box
macro with declared pins. Each macro registers its read data, so no
combinational path runs through one, and the wrappers' own tiling and hold
logic is checked like any other logic. With the behavioral RAM models in
their place, ``check`` did not finish on the whole design within CI time,
because each model becomes a wide flop array with a wide read multiplexer.

The last whole ``make ci`` run, made before the CI changes of this release,
took the wall times given in the following table, each run on one core.

==============================  ==========  ==============================
Run                             Wall (s)    Result
==============================  ==========  ==============================
``elab-min``                    434         no latch, loop or problem
``elab-default-<module>``       7 to 163    no latch, loop or problem
``elab-default-top``            8           no latch, loop or problem
``elab-layout-<module>``        7 to 176    no latch, loop or problem
``elab-layout-top``             8           no latch, loop or problem
==============================  ==========  ==============================

``make elab-min`` was run again in this release on the shared host. Yosys
reported 362 s of CPU time and a peak of 6.1 GB, and its own pass timing
gives ``check`` 192 s and ``opt_clean`` 58 s. Reading, ``proc`` and ``scc``
take the rest. The time therefore goes into checking the flattened netlist,
not into reading it, and one read per build shared by the unit runs would save
only the few seconds that ``elab-<build>-top`` takes. The elaboration runs are
kept as they are, and every check is still made.

==============================================================================
7 Continuous Integration
==============================================================================

``.ci/run`` installs the tools that CI uses and fails when one is still
missing, then runs ``make ci`` with ``JOBS`` set to the host's core count. The
runner (``scripts/run_tests.py``) starts the lint, elaboration, test and
planted-fault targets from one pool of ``JOBS`` cores, longest first, and a
target claims the cores that it keeps busy. The top-level testbench build
(``tb-build``) and its scenes (``test-top``) each claim three quarters of the
pool, or the whole pool on a host of one or two cores, and the scenes start
when the build has ended. A planted fault starts after its unit's own tests,
so that its copy of the repository compiles only the files that its line
changes and takes the rest from ccache. The run closes with one line
``N passed, N failed`` and exits non-zero on any failure that is not listed in
``dv/known_issues.tsv``. A crash, a time-out or a target with no verdict
counts as a failure.

7.1 Simulator builds
------------------------------------------------------------------------------

Each simulator is built once per run and shared by every scene or seed that
uses it. The five top-level testbench builds (the default build for
``test-top`` and one per reduced build for ``test-range-<build>``) pass the
C++ optimization to Verilator's own makefile, as listed in the following
table. Verilator puts the code that runs once (constructors, static and
initial settling) into its slow files, which are about 30% of the generated
C++ of the testbench, and every process that runs each cycle, including the
testbench's timed tasks, into the fast files.

==================  ==========  =========  ==================================
Code                Variable    Option     Reason
==================  ==========  =========  ==================================
Fast files          OPT_FAST    ``-O1``    Run time of the scenes
Verilator runtime   OPT_GLOBAL  ``-O1``    Run time of the scenes
Slow files          OPT_SLOW    ``-O0``    Runs once, so compile time only
==================  ==========  =========  ==================================

``TB_COPT`` and ``RANGE_COPT`` set the fast-file level. The unit testbenches
keep the options in their own ``unit.mk``. ``-march=native`` is never used,
because GCC 12 miscompiles under it on some hosts.

7.2 Planted faults
------------------------------------------------------------------------------

Each planted fault runs the one test named in its row of
``dv/mutants/mutants.tsv``, which builds only the testbench that kills it.
The ordering-tracker rows build only the 64-quad bench
(``ORDER_SIZES=64``), the tile-table rows only the in-order bench
(``UNIT_TTAB_ANY=0``) and the tile-front rows only the front bench
(``FRONT_BENCHES=front``). Every one of these eleven rows was run with its
narrowed test and killed.

7.3 Measured times
------------------------------------------------------------------------------

``.ci/run`` was run on a clean clone of this release's last tested commit with
an empty HOME and an empty compiler cache on the 8-core host on 2026-12-21.
Another CI run shared the host for its first 7 minutes. It passed (320
passed, 0 failed, with the 10 known issues failing as listed) in 1,655 s
(27.6 minutes) and used 9,542 s of CPU time. Its stage times are given in the
following table. A stage's wall time runs from its first target's start to
its last target's end, and the stages overlap.

========  =======  ========  ========
Stage     Targets  Wall (s)  CPU (s)
========  =======  ========  ========
lint      7        136       364
elab      25       1,139     654
mutants   43       1,314     2,597
test      16       1,609     5,926
total     91       1,654     9,542
========  =======  ========  ========

The largest targets of that run are listed in the following table.

=======================  ========  ========
Target                   Wall (s)  CPU (s)
=======================  ========  ========
``unit-cache``           648       929
``unit-order``           560       575
``test-top``, 145 runs   331       1,543
``test-range-<build>``   267-337   405-468
``tb-build``             177       496
``mutant-29``, ``-66``   200-203   229-236
=======================  ========  ========

The 9,542 s at full use of 8 cores take 20 minutes. The run took 27.6
minutes because the ordering tracker's unit test, which grew from 203 s to
575 s of CPU time with its random slot flips, started late and its planted
faults ran after it. The depth-cache and ordering unit tests now start first,
a change made after this run and not timed. On a 2-core host the same sum
takes at least 80 minutes, inside the two-hour limit of a CI run; no run was
made on 2 cores. The previous release's run took 20.4 minutes with 8,645 s of
CPU time on an idle host.

The ordering unit test was measured again on 2026-12-21 with
``make unit-order`` (both builds and all six runs, in one heavy slot of the
shared host). It took 637.6 s of CPU time (722 s wall) as it stood. With the
slot flips cut from 30 to 3 per thousand cycles it took 613.1 s, so the flips
are not what costs the time. A profile of the 512-quad build puts almost all
of it in the tracker's own evaluation per cycle, which is about fourteen times
that of the 64-quad build. The 512-quad runs now carry half the traffic
(``ORDER_LARGE_PCT``), each test keeps its own checks and named cover
points, and every bit of every copy of the ring word must still be flipped
in each run. The test then took 487.4 s of CPU time (513 s wall), of which
the two builds are about 250 s.

7.4 Slow-file option
------------------------------------------------------------------------------

The targets in the following table were measured one at a time on the shared
8-core host, each in a fresh build folder with an empty or disabled compiler
cache, while the host's load average was between 11 and 19.

=====================================  =========  ========  =====================
Run                                    Wall (s)   CPU (s)   Command
=====================================  =========  ========  =====================
``tb-build``, 2 jobs, no ccache        539        536       ``make tb-build``
of which Verilator itself              n/a        88        ``make tb-build``
``lint-min``                           55         53        ``make ci CI_SELECT``
``elab-default-top``                   7          7         ``make ci CI_SELECT``
``elab-default-wz_hiz``                13         12        ``make ci CI_SELECT``
``unit-hiz``, empty ccache             49         50        ``make ci CI_SELECT``
``mutant-34``, ``-35``, ``-40``        13 to 18   13 to 15  ``make ci CI_SELECT``
=====================================  =========  ========  =====================

The old and new testbench builds were not both timed whole under the same
load. Instead one fast and one slow compile group of the default testbench
(Verilator's ``vm_classes`` files, 20.0 MB and 8.2 MB of C++) were compiled
alone at both levels, with the results in the following table. The ``-O0``
runs parsed the header instead of the precompiled one, so they are, if
anything, too slow.

==========================  ==========  ==========
Group                       -O1 (s)     -O0 (s)
==========================  ==========  ==========
Fast group 0, 20.0 MB       59.5        21.6
Slow group 0, 8.2 MB        21.0        8.9
==========================  ==========  ==========

At 1.5 s of CPU time saved per MB of slow files, the 46.4 MB of slow files
save about 70 s in each testbench build, or about 11% of the 605 s that the
build would take with every file at ``-O1``.

The scenes ``cache_eviction``, ``fast_clear_evict`` and
``abort_outstanding_drain`` took 64.4, 41.6 and 25.8 s of CPU time on the
testbench built with the slow files at ``-O0``, and 58.6, 39.2 and 28.6 s on
the testbench built at ``-O1`` throughout, each pair run back to back. The
difference goes both ways and is within the host's noise. This is expected,
because the slow files hold only the code that runs at the start and the end
of a simulation.

