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
| Ordering tracker: order ring with voted slot words, late slots, hazard table, out-of-order shader return, in-order retirement | built |
| Depth cache: tags, hit and miss queues, 8 SECDED banks with 4-line write queues, miss tracker, write-back reads and raw fills at two lines per clock, dirty bit per line under parity, raw tiles written in their dirty lines only, clean evicted tiles read for their range without a write, 32 pending-write records that count a tile's unanswered requests, evicting tiles refetched without stalling the tag stage, range reports, poisoning, flush and invalidating flush | built |
| Tile table with per-tile SECDED and 4 line misses in flight, memory interface with ID reordering, write merging, error capture | built |
| Fast clear: ordered event, depth-cache drop, HiZ rewrite, tile states at 64 tiles per clock, raw tiles of the old value outside the rectangle when the value changes | built |
| Abort in drain and discard mode, with write-back or invalidation of the depth cache, HiZ-unreliable marking | built; HiZ and tile-table line write-backs are limited to 12 in flight each (known issue 6) |
| APB registers, interrupt, flush, fault FIFO, queries, fences, counters, watchdog | built |
| Lossless 4:1 and 2:1 codec with decode checker, in the depth cache's fill and write-back path, compression enabled per surface, encoder and decoder at two lines per clock | built; a 1x D16 tile passes the encoder at one transfer every other cycle (known issue 5) |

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

`.ci/run` was run on a clean clone of this release's last tested commit with
an empty HOME and an empty compiler cache on the 8-core machine on 2026-12-21,
and passed (320 passed, 0 failed, with the 10 known issues failing as listed).
It took 27.6 minutes and 9,542 CPU-seconds; another CI run shared the host for
its first 7 minutes. Its stage times are given in the following table. A
stage's wall time runs from its first target's start to its last target's end,
and stages overlap. In that run the ordering tracker's unit test (11 minutes)
started late and its planted faults ran after it, so the depth-cache and
ordering unit tests now start first. That change was made after the run and
has not been timed.

| Stage | Targets | Wall (s) | CPU (s) |
|---|---|---|---|
| lint | 7 | 136 | 364 |
| elab | 25 | 1,139 | 654 |
| mutants | 43 | 1,314 | 2,597 |
| test | 16 | 1,609 | 5,926 |
| total | 91 | 1,654 | 9,542 |

## Measured results

The figures below were measured on this release by the make target named in
each row, on 2026-12-21. Targets are the requirement statement's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Samples per clock, 4x MSAA, 200-cycle memory, averaged over the six frame scenes | at least 24 | 7.21 | `make test` |
| Samples per clock, `perf_frame_layers_d24s8`, `perf_frame_mesh_d24s8`, `perf_frame_occluders_d32fs8`, `perf_frame_planar_d32fs8` | at least 24 | 1.73, 12.16, 10.42, 5.36 | `make test` |
| Samples per clock, `perf_throughput_4x` and `perf_occluded_4x` | at least 24 | 6.00 and 7.61 | `make test` |
| Samples per clock, resident tiles (`perf_resident_4x`) | 32 | 19.52 | `make test` |
| HiZ culled tiles over exactly culled tiles, occluder-heavy scenes | at least 90% on each | 89.9% over three scenes (1,154 of 1,283): 99.6% on `perf_occluded_4x`, 85.5% on `hiz_occluders_order_4x`, 80.8% on `occluders_d32fs8_4x` | `make test` |
| Compressed over uncompressed depth and stencil traffic, planar scenes | at most 55% | 26.2% on `planar_traffic_d24s8_4x`, 28.1% on `perf_frame_planar_d32fs8` | `make test` |
| Compressed over uncompressed bytes, codec unit test's planar tiles | at most 55% | 59.7% (2x, seed 3), 56.5% (8x, seed 1) | `make unit-codec` |
| Early-test hit latency (`perf_latency`) | at most 14 cycles | 18 cycles | `make test` |
| Top-level scenes and verdicts in the default build | all pass | 138 of 145 pass; the 7 others are in `dv/known_issues.tsv` | `make test` |
| Planted faults killed, of the rows that have joined CI | all | 43 of 43 | `make ci` |
| Murphi models, 7 configurations | no violation, no deadlock | all pass (not rerun in this release) | `make model` |
| Hazard-table order and release-bound proof, k-induction depth 6 | proved | proved | `make formal` |

Units synthesized alone at full size with `make -C syn unit-<module>` on
2026-12-21 (ASAP7 slow corner, 450 MHz) are listed in the sign-off document,
section 4.1. Setup is met by the tile table (+468.5 ps, 89,803 cells), the
control unit (+179.1 ps, 35,457 cells), the split (+21.5 ps, 24,624 cells), the
sample interpolator (+434.1 ps, 83,184 cells) and the tile front (+225.8 ps,
65,488 cells, after a fix), and, on the RTL of this release's changes, by the
memory interface (+402.0 ps, 55,094 cells), the codec decoder (+687.8 ps,
295,421 cells) and the codec encoder (+939.9 ps, 393,155 cells). The ordering
tracker now finishes in 42 minutes (172,026 cells, 20,076 flops) and fails
setup by 160.1 ps on its hazard grant. `wz_late_test`, `wz_early_test`,
`wz_hiz` and `wz_depth_cache` do not finish: the early and late tests and HiZ
were stopped at their 45- and 60-minute limits in ABC, and the depth cache 3
minutes into ABC with 1,406,737 generic gates, so none of these has a slack.
`make -C syn stat-<module>` shows that the held-line table is 520,168 of the
early test's 699,777 generic gates and 254,804 of the late test's 610,992.
The final RTL of the depth cache, the early and late tests and the tile front
was not synthesized in this release. The whole default build (`make synth`)
was not run in this release, and `make pnr` has not been run.

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by review, a test or reasoning. Failing tests are also listed in
`dv/known_issues.tsv`, which lets CI pass while they fail.

1. Throughput misses its targets: 7.21 samples per clock averaged over the six frame scenes against 24, and 19.52 on resident tiles against 32 (`make test`). Every frame scene is limited by the block, not by the memory (the runner prints the bound of the busier AXI channel beside each figure). On the raw-tile frames the write-back through the encoder is the limit: the encoder takes one beat per clock and is 92.9% to 98.4% busy on `perf_throughput_4x` (6.00), `perf_occluded_4x` (7.61) and `perf_frame_layers_d24s8` (1.73). Writing raw tiles in their dirty lines only cut the AXI write bytes of `perf_frame_layers_d24s8` from 2,131,968 to 864,256 (write channel 77.7% to 28.7% busy), but the frame fell from 1.93 to 1.73 samples per clock, because clean and partly written tiles still pass the encoder at half a line per clock, and a raw tile written in its dirty lines sends one request per run, whose data waits for its request to reach the memory interface's write queue (read from the RTL, not profiled). On `perf_resident_4x` the hit-queue head waits in 72.3% of the measured cycles, the split's requests to the tracker's hazard and slot grant stall in 18.5%, and the split offers no quad in 16.6%. Miss-queue packets whose tiles are resident follow each other with no idle cycle (`PROBE miss_queue ... gap_cycles 0`). Groups of the same tile still wait behind a refused line read, because the interface specification, section 8.1, requires quads of one tile to reach the shader in primitive order (microarchitecture specification, section 3.6); letting a younger group of the tile issue its reads while it waits is not built.
2. The early-test hit latency is 18 cycles against 14 (`perf_latency`, which prints the first cycle of each stage). The depth-cache tag compare runs on the descriptor in the cycle HiZ offers it, so the decision adds one cycle after HiZ; a compare from the tile coordinates in the tile front's first cycle is not built. The packet-store entry comes from a four-entry forward window one cycle after the read, which is still issued from the hit-queue head. Interpolation takes 5 cycles against 3, and cannot take fewer until the line response reaches the sample extraction sooner. The microarchitecture specification, section 2.2, lists every cycle.
3. The cull target is missed on `hiz_occluders_order_4x` (85.5%) and `occluders_d32fs8_4x` (80.8%, 252 of 312); over the three occluder-heavy scenes HiZ culls 89.9% (1,154 of 1,283). On `occluders_d32fs8_4x` a record that held each tile's exact minimum and maximum before every packet would cull 273 of the 312 tiles (87.5%, counted with the reference model's z-buffer outside the test suite), so per-tile ranges cannot reach the target on that scene. On `hiz_occluders_order_4x` the diagonal tiles of each screen rectangle are drawn by two triangles, and the first running range report of such a tile still holds the clear value that the first triangle's whole-line writes carried and the second overwrote, so the next two layers pass HiZ there. The fix belongs in the depth cache's range report and is not made. A HiZ descriptor that writes no depth carries the writer count, not its record's writer number, because the record's number let the depth cache's reference number run backward (review Z5).
4. Hit path: the packet store's four-entry forward window has no code, and an error in the RAM copy of an entry answered from the window is not reported (found by reasoning). A bank with a full write queue refuses every access in that cycle, not only new locked reads. A quad whose depth line holds other quad positions (1x and 2x D32F S8) takes its depth and stencil locks in one paired read (review H5), which `lock_pairs_d32fs8_2x` requires through the cover points `early_lock_pair` and `late_lock_pair`; at 4x and 8x the hazard table keeps two quads of one position apart, which is argued, not tested. The shorter pixel path and the tag compare beside HiZ were not synthesized, so their timing is not known.
5. Codec: the encoder's port takes two lines per transfer, but the encoder passes them on one beat per cycle, so it takes 0.51 lines per clock against 2 (`make unit-codec`, verdicts `codec_rate.*`, listed as failing). The encoder (393,155 cells, 66,787 flops) was not restructured. The decoder writes two lines per transfer through two fill ports and expands a block as it arrives. It reaches 1.82 lines per clock at 8x and 0.84 at 2x against 2, because its two slots and 9-cycle setup leave gaps between short blocks, and its area doubled (295,421 cells, 64 lanes). Raw fills go to the banks at one line per clock. A block rejected for the range rule is logged at most 60 cycles after detection (`codec_reject`, bound 64), only 4 cycles inside the bound, because the block reaches the decoder after its fill is complete. Tiles of 1x and 2x pass the encoder at less than one beat per clock.
6. Abort: HiZ and tile-table line write-backs have 12 write IDs each and the memory interface keeps one write per ID, so a walk over many dirty lines takes one write round trip per 12 lines. The idle bound of the interface specification, section 13.2, counts these rounds and every depth tile that the write-back engine takes at its raw footprint (4 cycles per raw line, review C4). `abort_dirty_line_per_tile` (one dirty line in each of 64 tiles) meets it. Tile-table line writes wait up to 8 cycles for a partner line to merge with in the memory interface (found by reading). No cover point shows a fast clear outstanding at an abort.
7. Containment: the HiZ and tile-table line tags hold each line's identity twice, the second copy complemented, with parity per copy, where the architecture asks for SECDED per copy. A single flip is corrected and counted (`inj_hiz_tag_single`, `inj_ttab_tag_single`). An error in both copies of a HiZ tag, or a double flip in one copy, marks every surface HiZ-unreliable but logs no record, and the line can still be written back to the address its first copy names. A tile-table line whose copies disagree is dropped without write-back, so its tile states since the last write-back are lost; one record with cause 11 is logged and no tile is poisoned. Neither double case has a test. HiZ still does not synthesize (most of its flops are per-line state read and written at computed indices). The address stage, burst splitter and AR and AW registers behind the memory request registers have no code, so an upset there sends a request to a wrong address undetected (found by reasoning). The line-access copies of the unit map and the miss tracker are parity only, so a single-bit error there poisons a tile instead of being corrected (the interface specification gives the reason; `inj_map_line`, `inj_miss_tracker`). Every line write of a fill takes its cache entry from the miss tracker's copy when the record fails its parity, so a flipped cache-entry field no longer writes into another entry's units (`inj_miss_entry`, record in 8 cycles). The depth cache's write buffer carries SECDED per 64-bit word, and an uncorrectable word withholds the strobes of its whole tile and is logged as its line leaves (`inj_dc_wbuf_double`, 10 cycles). A second uncorrectable write-buffer line of another tile within about two cycles could lose the first poison request, which needs two faults (found by reasoning). The write buffer and the banks share `wz_secded_words_enc` and `wz_secded_words_dec`, while the fill buffer, packet store, memory write buffer and codec buffers keep their own loops. A depth-cache HiZ poison request is sent only after the tile table has taken the RAW state (checker `a_hiz_poison_after_ttab`). The order ring's slot words are held three times and voted (`inj_order_ring_single`, `inj_order_ring_double`), the HiZ queue carries SECDED per 64-bit word with a second copy of its tile, packet and marker fields (`inj_hiz_queue_*`), and each memory request register holds the request twice under SECDED, the second copy complemented (`inj_mem_req_*`). Synthesis merged the three copies of the voted register and the miss tracker's entry copy into one set of flops (seen on `wz_vote_reg` with Yosys); the copies now carry the `keep` attribute, checked on `wz_vote_reg` alone (12 flops for a 4-bit register) and not on the full units. The depth-cache tag identity copy is held complemented. A hit or miss queue word that fails all three of its codes still leaves its entry pinned until reset, which is outside the fault model. Voted tables do not detect the same bit flipped in two copies. Review finding R6 stays open.
8. Injection: every injection scene of the default build passes, including the HiZ and tile-table tags, the line-access unit map, the surface table, the late slots' identity copy, the order ring, the depth cache's write buffer and dirty bits, the miss tracker's cache entry, the HiZ queue and the memory request registers. A cause-13 record from the write-back path now names draw 0, as the specification requires (`inj_codec_enc_double_draw`). There is no top-level scene for a flip in a marker or report word of the HiZ queue, and `faults_together` does not include the sources added in this release.
9. A depth tile whose write-back fails is predicted exactly only until it can be evicted. After that the model takes only depth ALWAYS draws on it and leaves their poisoned flag free, so `wb_error_queued_packet` shows that the poisoned path is taken (cover point `cbe_poisoned`) but not which packets took it. The testbench's written-line check counts write-backs from below, so it can miss a repeated write-back, and its line rule covers only tiles preloaded raw.
10. HiZ: a miss in a set whose lines are all dirty waits for a write response. Tiles written as raw tiles by a fast clear with a new value get a full-range HiZ record, so HiZ does not cull them until the record narrows again. The tile table's write-back retry during a surface commit is checked by its unit test and `ttab_move_write_error`, not by an assertion in its checker as HiZ's is.
11. CI time misses the aim of 20 minutes on 8 cores: `.ci/run` on a clean clone took 27.6 minutes and 9,542 CPU-seconds on 8 cores (20.4 minutes and 8,645 CPU-seconds in the previous release). The new scenes, the depth-cache unit test's dirty-bit runs and the ordering unit test's random slot flips (684 CPU-seconds against 203) account for most of the growth. At full use of 2 cores the same CPU sum takes at least 80 minutes, inside the two-hour limit of a CI run, but no run was made on 2 cores. Synthesis: `make synth` on the whole default build has not finished (two attempts in earlier releases, not run in this one). The ordering tracker now finishes alone (42 minutes, 172,026 cells, 20,076 flops) but fails setup by 160.1 ps on the hazard grant, which is answered in the request's cycle (case T5 of the sign-off document). The early test, late test, HiZ and depth cache do not finish synthesis alone, because their flop tables are read and written at computed indices by many ports (the sign-off document, section 4.1). `make pnr` has not been run.
12. Coverage (line, branch and cover points) has not been measured, and the depth-cache proof that misses are neither lost nor duplicated has not been written.
13. Planted faults: 45 rows, 43 joined and killed in CI. Row 69 (the reset value of the write-back engine's early-poison flag) survives every run of the depth-cache unit test and has no test yet, so it has not joined; row 49 is waived as equivalent by reasoning, not by eqy. Rows 5, 50, 67 and 70 left the table (their lines are gone or the row does not build). Rows 65 to 73 were drawn in this release for the depth cache and the tile table, and lines inside `ifndef SYNTHESIS` are no longer drawn. A run that fails only on verdicts listed in `dv/known_issues.tsv` counts as a survivor.
14. The reset-quiet checkers start one clock edge after reset is first seen, because with random initial state an asynchronous reset that starts low produces no edge in simulation.
15. Seed sweep (`make sweep`, outside CI, seeds 9101 to 9120): all 900 runs (nine scenes, 20 seeds, five builds) passed on the previous release. It was not run on this release.
16. Queries: a quad that retired in the same cycle as a query marker ahead of it was counted before the marker (`queries_fences` read 656 samples against 662 once the shorter pixel path changed the retire timing). A marker at the ring head now retires alone. The rule is old, and no earlier release was checked for it.
