# Willemite-HiZ

Willemite-HiZ is the depth and stencil back end of a GPU core, written in
SystemVerilog for a single 450 MHz clock on ASAP7. It takes coarse 8x8-pixel
tile packets from the rasterizer, culls whole tiles against a hierarchical-Z
(HiZ) cache, runs the early per-sample depth, stencil and depth-bounds test at
32 samples per clock, sends surviving quads to the shader array, applies the
late test to shader results that return out of order, and reports final
coverage to the color back end in primitive order. Depth and stencil live in
memory as bit-interleaved 8x8 tiles behind a write-back depth cache, and every
storage array carries error detection so that a corrupted tile is poisoned,
reported and confined.

## Block diagram

```
             APB4 ──► wz_control ──► irq      (registers, flush, abort, faults, queries, counters)
                          │ staging tables, commands, abort
                          ▼
 rasterizer ──► wz_tile_front ──► wz_hiz ──► wz_depth_cache ──► wz_quad_split ──► wz_early_test ──┐
  (tiles,       range, mode,      cull,      tag stage, queues,  two quads/clk,   bounds/stencil/  │
   events)      packet store,     accept,    8 SECDED banks,     hazard + slot    depth + update   │
                fast-clear steps  update     reports, poison ◄────────────────────┘  ▲              │
                     │  ▲            │  ▲        │   ▲                  wz_sample_interp              │
                     │  └── culls ───┘  └ range ─┘   │                                              ▼
                     ▼                  reports      │            wz_order_tracker ◄──────── early results
               wz_tile_table ◄── states ──┘          │            order ring, late slots,  ──► shader issue
                     │                               │            hazard table, watchdog   ◄── shader return
                     ▼                               │                     │
                 wz_mem_if ◄─────────────────────────┘            wz_late_test (retirement) ──► color back end
                     │
                AXI4 256-bit master              wz_codec (encoder, decoder, checker) inside wz_depth_cache
```

## Features

The status of each feature in this release is listed below.

| Feature | Status |
|---|---|
| Rasterizer tile and event packets, draw-state and surface commits in stream order | built |
| Conservative tile depth range, test-mode resolution (early, early reject, late) | built |
| HiZ: 8-way cache of 16-bit zmin and zmax per tile, SECDED per record, 4 line fills in flight, cull and accept under all compare functions, widening, full-coverage replacement, range reports by sequence number, cleared-tile union, poison code | built |
| Per-sample interpolation at the standard 1x, 2x, 4x and 8x positions, 32 samples per clock | built |
| Early and late depth, stencil and bounds test with update, D16, D24S8, D32F with S8 | built |
| Ordering tracker: order ring, late slots, hazard table, out-of-order shader return, in-order retirement | built |
| Depth cache: tags, hit and miss queues, 8 SECDED banks with 4-line write queues, miss tracker, 32 pending-write records, evicting tiles refetched without stalling the tag stage, range reports, poisoning, flush and invalidating flush | built |
| Tile table with per-tile SECDED and 4 line misses in flight, memory interface with ID reordering, write merging, error capture | built |
| Fast clear: ordered event, depth-cache drop, HiZ rewrite, tile states at 64 tiles per clock, raw tiles of the old value outside the rectangle when the value changes | built |
| Abort in drain and discard mode, with write-back or invalidation of the depth cache, HiZ-unreliable marking | built; HiZ and tile-table line write-backs are limited to 12 in flight each (known issue 6) |
| APB registers, interrupt, flush, fault FIFO, queries, fences, counters, watchdog | built |
| Lossless 4:1 and 2:1 codec with decode checker, in the depth cache's fill and write-back path, compression enabled per surface | built |

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, with `.f` file lists (`rtl/wz_top.f` for synthesis, `rtl/wz_chk.f` for the bound checkers) |
| `dv/unit/` | Unit testbenches of the common wrappers and of every unit |
| `dv/tb/`, `dv/model/` | Top-level testbench, probes and error injector, and the Python reference model, z-buffer and surface decoder |
| `dv/tests/cases/` | Scenes written for this project |
| `dv/mutants/` | Planted-fault table (deliberate test bugs, applied to copies only) |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi protocol models |
| `doc/` | Interface specification, microarchitecture, review table, verification plan, sign-off |
| `include/wz_regs.h` | C register header |
| `syn/` | OpenROAD flow configuration and constraints |

## Running

The test command is `make ci`, which `.ci/run` calls after installing what it
needs. It runs every lint, elaboration, planted-fault and test target below
from one pool of `JOBS` cores (`nproc` in `.ci/run`), and closes with one
`N passed, N failed` line. The longest targets start first, and a target
claims the cores it keeps busy. The top-level testbench is built by its own
target (`tb-build`, three quarters of the pool), and its scenes (`test-top`)
start on the same cores when the build has ended, longest scene first. A
planted fault starts after its unit's own tests have ended. Verilator's C++
objects go through ccache (in `build/ccache`), so the copy of a planted fault
recompiles only the files that its line changes. The testbenches compile
Verilator's slow files (code that runs once) at `-O0` and the per-cycle code at
`-O1`. A target that crashes, times
out or prints no verdict counts as failed. Before the closing line the runner
prints the wall and CPU time of every target and of each stage (`lint`,
`elab`, `mutants`, `test`). `CI_SELECT` runs a subset of the targets, for
example `make ci CI_SELECT='unit-% mutant-%'`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, layout, minimum, 2x and 4x builds, and the checkers (`make lint-codec` lints the codec alone at every sample ceiling) |
| `make elab` | Yosys `read_slang`, `proc`, latch select, `scc` and `check -assert`, RAM macros as black boxes: the minimum build whole, and the default and layout builds once per unit with the other units as black boxes (`make elab-<build>-<module>`, and `elab-<build>-top` with every unit a black box) |
| `make test` | Unit tests, top-level scenes in the default build and a subset in each reduced build, self-checking, fixed seeds |
| `make mutant-<id>`, `make mutants-ci` | Planted faults of the units whose own tests pass, each against the one test named in its row of `dv/mutants/mutants.tsv` |
| `make model` | Murphi models (needs the Debian package `rumur`), outside CI |
| `make formal` | SymbiYosys proofs |
| `make synth`, `make pnr` | ASAP7 synthesis and layout through the OpenROAD flow, outside CI |

Each simulator is built once per run and shared by every scene or seed that
uses it. A planted fault is applied to its own copy of the repository, and only
the testbench of its test is built there, from the objects that its unit's own
tests left in the compiler cache.

`.ci/run` was run on a clean clone of this release with an empty HOME and an
empty compiler cache on the 8-core machine on 2026-12-21, with no other build
on the host, and passed (285 passed, 0 failed, with the 8 known issues failing
as listed). It took 20.4 minutes and 8,645 CPU-seconds. Its stage times are
given in the following table. A stage's wall time runs from its first target's
start to its last target's end, and stages overlap.

| Stage | Targets | Wall (s) | CPU (s) |
|---|---|---|---|
| lint | 7 | 102 | 471 |
| elab | 25 | 1,104 | 742 |
| mutants | 38 | 855 | 2,234 |
| test | 16 | 1,056 | 5,197 |
| total | 86 | 1,224 | 8,645 |

## Measured results

The figures below were measured on this release by the make target named in
each row, on 2026-12-21. Targets are the requirement statement's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Samples per clock, 4x MSAA, 200-cycle memory, averaged over the six frame scenes | at least 24 | 7.39 | `make test` |
| Samples per clock, `perf_frame_layers_d24s8`, `perf_frame_mesh_d24s8`, `perf_frame_occluders_d32fs8`, `perf_frame_planar_d32fs8` | at least 24 | 1.93, 12.08, 10.68, 5.41 | `make test` |
| Samples per clock, `perf_throughput_4x` and `perf_occluded_4x` | at least 24 | 6.37 and 7.85 | `make test` |
| Samples per clock, resident tiles (`perf_resident_4x`) | 32 | 19.41 | `make test` |
| HiZ culled tiles over exactly culled tiles, occluder-heavy scenes | at least 90% on each | 90.3% over three scenes (1,158 of 1,283): 99.6% on `perf_occluded_4x`, 85.5% on `hiz_occluders_order_4x`, 82.1% on `occluders_d32fs8_4x` | `make test` |
| Compressed over uncompressed depth and stencil traffic, planar scenes | at most 55% | 26.1% on `planar_traffic_d24s8_4x` and on `perf_frame_planar_d32fs8` | `make test` |
| Compressed over uncompressed bytes, codec unit test's planar tiles | at most 55% | 59.7% (2x, seed 3), 56.5% (8x, seed 1) | `make unit-codec` |
| Early-test hit latency (`perf_latency`) | at most 14 cycles | 22 cycles | `make test` |
| Top-level scenes and verdicts in the default build | all pass | 112 of 120 pass; the 8 others are in `dv/known_issues.tsv` | `make test` |
| Planted faults killed, of the rows that have joined CI | all | 38 of 38 | `make ci` |
| Murphi models, 7 configurations | no violation, no deadlock | all pass (not rerun in this release) | `make model` |
| Hazard-table order and release-bound proof, k-induction depth 6 | proved | proved (not rerun in this release) | `make formal` |

Units synthesized alone at full size with `make -C syn unit-<module>` on
2026-12-21 (ASAP7 slow corner, 450 MHz) are listed in the sign-off document,
section 4.1. Setup is met by the tile table (+468.5 ps, 89,803 cells), the
control unit (+179.1 ps, 35,457 cells), the memory interface (+373.4 ps,
49,077 cells), the split (+21.5 ps, 24,624 cells), the codec decoder (+688.1
ps, 140,254 cells), the codec encoder (+931.3 ps, 389,601 cells) and the
sample interpolator (+434.1 ps, 83,184 cells). The tile front failed setup by
20.0 ps in its first run (66,579 cells) and met it by 225.8 ps after a fix in
the RTL (65,488 cells). `wz_order_tracker`, `wz_late_test`, `wz_early_test`
and `wz_hiz` were stopped at the 45-minute limit in ABC, with 230,838,
594,418, 562,798 and 192,098 generic gates, and `wz_depth_cache` was stopped
after 27.7 minutes, 3 minutes into ABC with 1,406,737 generic gates, so none
of these has a slack. `make -C syn stat-<module>` shows that the held-line
table is 520,168 of the early test's 699,777 generic gates and 254,804 of the
late test's 610,992, and that the hazard table (109,146) and order ring
(96,268) are nearly all of the ordering tracker's 222,914. The whole default
build (`make synth`) was not run in this release, and `make pnr` has not been
run.

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by review, a test or reasoning. Failing tests are also listed in
`dv/known_issues.tsv`, which lets CI pass while they fail.

1. Throughput misses its targets: 7.39 samples per clock averaged over the six frame scenes against 24, and 19.41 on resident tiles against 32 (`make test`); the resident figure was 18.21 in the previous release, and the change has not been profiled. The frame average was 8.43 on the same RTL without the codec in the fill and write-back path, so placing it cost about 12%, which has not been profiled. `perf_frame_layers_d24s8` runs at 1.93. On `perf_resident_4x` in the previous release the early test took every group it was offered, and the split was refused by the tracker's hazard and slot grant in 19.8% of the measured cycles and offered no quad in another 19.6%. The miss queue leaves about 3 idle cycles per packet. A refused line read parks its group in one of two park slots while younger groups of other tiles pass it, but groups of the same tile still wait behind it, because quads of one tile reach the shader in primitive order.
2. The early-test hit latency is 22 cycles against 14. The HiZ lookup starts beside the range computation, but the depth-cache tag lookup does not start from the tile coordinates, the packet-store entry is read back rather than forwarded (2 cycles), interpolation takes 6 cycles against 3 in the budget, and the tracker takes 2 cycles to issue against 1. The microarchitecture specification, section 2.2, lists every cycle.
3. The cull target is missed on `hiz_occluders_order_4x` (85.5%) and `occluders_d32fs8_4x` (82.1%, 256 of 312, with the exact report queue). The 92.0% of an earlier release was not a figure of `occluders_d32fs8_4x` alone, which measured 79.2% (247 of 312) at the commit that recorded it. On `occluders_d32fs8_4x` a record that held each tile's exact minimum and maximum before every packet would cull 273 of the 312 tiles (87.5%, counted with the reference model's z-buffer outside the test suite), so per-tile ranges cannot reach the target on that scene. On `hiz_occluders_order_4x` the diagonal tiles of each screen rectangle are drawn by two triangles, and the first running range report of such a tile still holds the clear value that the first triangle's whole-line writes carried and the second overwrote (tile 0,0 reports [333c, ffff] in 16-bit codes), so the next two layers pass HiZ there. The fix belongs in the depth cache's range report and is not made. A HiZ descriptor that writes no depth carries the writer count, not its record's writer number, because the record's number let the depth cache's reference number run backward (review Z5).
4. Not built: the depth-cache tag lookup from the tile coordinates with forwarding of allocations to younger packets (review H1, cold depth tile), the forwarding of the packet-store entry to the split, and a refused line read that stalls only the quads of its own line rather than of its tile. A quad's line locks are still taken one read at a time, so the lock deadlock of review H5 (2x D32F S8) is not excluded; `lock_pairs_d32fs8_2x` passes but does not show that.
5. Codec: a block that the decoder rejects for the range rule is logged 85 to 88 cycles after the last beat of its read, against 64 (`codec_reject`), because it reaches the decoder only after its fill is complete. Blocks that break a rule seen on one beat (plane code, header bits, reserved residuals and selectors) are rejected as they arrive and logged within 17 cycles. Every codec buffer has a top-level injection scene. Tiles of 1x and 2x (under 16 beats) pass the encoder at less than one beat per clock, because a plane set is held for the 13-cycle fit and the residual pass. A cause-13 record from the write-back path carries the tag entry's draw index, while the model expects write-back records to name draw 0; the scenes draw with draw 0, so they cannot show it (found by reading, not tested).
6. Abort: HiZ and tile-table line write-backs have 12 write IDs each and the memory interface keeps one write per ID, so a walk over many dirty lines takes one write round trip per 12 lines. The idle bound of the interface specification, section 13.2, counts these rounds (its earlier form charged one cycle per line, which was derived wrongly), and an abort that writes the depth cache back flushes HiZ beside it. Every abort scene meets the bound (`make test`). Tile-table line writes wait up to 8 cycles for a partner line to merge with in the memory interface (found by reading). A reset in the middle of a drain and of a discarding abort (`abort_reset_drain`, `abort_reset_discard`) and a packet taken in the first cycle that reports the abort done (`abort_access_drain`, `abort_access_discard`) pass. No shader return is offered in that cycle, because no tag is outstanding after the abort.
7. Containment: the line-access copies of the unit map, the depth cache's own write buffer and the miss tracker are parity only, so a single-bit error there poisons a tile instead of being corrected (the interface specification gives the reason), and two flipped bits in one 64-bit word of the write buffer are not detected. The fill buffer carries SECDED per 64-bit word. The miss tracker's record is checked only when its fill completes, so a flip in its cache-entry field while lines are still being written places those lines in another entry's units before it is found (found by reasoning, not tested). The order ring's per-slot flags, the memory request queues, the HiZ queue and the HiZ and tile-table tags have no code. The hit and miss queue words carry SECDED over the whole grant, SECDED over its tile fields and cache entry, and a copy of those fields under a third code. A single-bit error is corrected at the queue head (the `queueflip` run of `make unit-cache`). A double-bit error that defeats the grant and tile codes poisons the tile and releases the packet's pins (`inj_dc_queue_entry_double`, which hung at the flush before the copy was added). A word that fails all three codes is outside the fault model and still leaves its entry pinned until reset. A flip in a queue head after it has been offered and before its pop withholds the head for a cycle, which the depth-cache checker's head-stability assertion reports (not tested). A double-bit error in the write buffer's ID and last-flag code is logged with the tile fields at 0. A poisoned entry's HiZ poison request is sent beside its tile-state update, not after the tile table has taken the RAW state as the protocol-models document, decision 9, describes (found by reading, not tested). The draw-state and surface tables are held three times and voted, and the same bit flipped in two copies is not detected. Review finding R6 stays open.
8. Injection: every injection scene of the default build passes, including the fill buffer (SECDED, `inj_fill_buf_double` record in 30 cycles), the encoder buffer (`inj_codec_enc_double`, record in 15 cycles, the beat leaves with no strobe), the encoder field buffer, the codec decoder, the miss tracker, the write buffer, the free-path unit map, the tag keys, the miss queue and the draw-state table. The line-access unit map, the depth cache's write buffer, the surface table and the late slots' tile identity copy have no top-level scene. The codec unit test's double-error check had never run, because its runner took the throughput lines for a pass, and once it ran it failed because its injector reached only three of the encoder's four buffer slots. Both are fixed, and the check now requires the flag on every beat from the corrupted one on.
9. A depth tile whose write-back fails is predicted exactly only until it can be evicted. After that the model takes only depth ALWAYS draws on it and leaves their poisoned flag free, so `wb_error_queued_packet` shows that the poisoned path is taken (cover point `cbe_poisoned`) but not which packets took it.
10. HiZ: a miss in a set whose lines are all dirty waits for a write response. Tiles written as raw tiles by a fast clear with a new value get a full-range HiZ record, so HiZ does not cull them until the record narrows again. The tile table's write-back retry during a surface commit is checked by its unit test and `ttab_move_write_error`, not by an assertion in its checker as HiZ's is.
11. CI time misses the aim of 20 minutes on 8 cores by 0.4 minutes: `.ci/run` on a clean clone with an empty compiler cache took 20.4 minutes and 8,645 CPU-seconds on 8 cores (the sign-off document, section 7.3, gives the stages and the largest targets). At full use of 2 cores the same CPU sum takes at least 72 minutes, inside the two-hour limit of a CI run, but no run was made on 2 cores. Synthesis: `make synth` on the whole default build has not finished (two attempts in earlier releases, not run in this one). The early test, late test, ordering tracker, HiZ and depth cache do not finish synthesis alone, because their flop tables are read and written at computed indices by many ports (the sign-off document, section 4.1). `make pnr` has not been run.
12. Coverage (line, branch and cover points) has not been measured, and the depth-cache proof that misses are neither lost nor duplicated has not been written.
13. Planted faults: 39 rows, 38 joined and row 49 waived as equivalent by reasoning, not by eqy (the decoder's input-stage registers it changes are read only in the cycle after a take). Row 29 (depth-cache lock pool always free) is killed by the `lockpool` run of `make unit-cache` (checker `a_pool_room`) and has joined. Codec rows 52 and 53 were drawn in this release and are killed by `make unit-codec` run 8:1. The depth cache (3 rows for 4,993 logic lines) and the tile table (3 for 3,228) hold fewer rows than their size gives. `scripts/mutants.py pick` does not try the `lockpool` and `queueflip` runs of the depth-cache unit test.
14. The reset-quiet checkers start one clock edge after reset is first seen, because with random initial state an asynchronous reset that starts low produces no edge in simulation.
15. Seed sweep (`make sweep`, outside CI, seeds 9101 to 9120): all 900 runs (nine scenes, 20 seeds, five builds) passed. 216 of them ran on the design before the exact report queue, the tile-table commit retry, the fill-buffer SECDED and the queue-word copy were joined, and the other 684 on this release (the Top-Level Verification, section 11). The hang found by an earlier sweep in the 16 KB builds at 1x and 2x (every free tag entry holding an unsent exact range report) is fixed by a queue of exact reports with one place per tag entry plus 30, so no report is given up (`report_queue_1x`). The layout build's `cache_eviction` now reaches its cover point `axi_read_reorder` on every seed tried, through a compressed second surface whose refills overlap.
