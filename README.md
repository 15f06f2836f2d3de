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
                AXI4 256-bit master              wz_codec (encoder, decoder, checker): built, not yet placed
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
| Fast clear: ordered event, depth-cache drop, HiZ rewrite, tile states at 64 tiles per clock | built, except a partial clear with a new clear value |
| Abort in drain and discard mode, with write-back or invalidation of the depth cache | built, its scenes fail (known issue 4) |
| APB registers, interrupt, flush, fault FIFO, queries, fences, counters, watchdog | built |
| Lossless 4:1 and 2:1 codec with decode checker | built and unit-tested, not placed in the fill and eviction path |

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
needs. It runs `make lint`, `make elab`, `make mutants-ci` and `make test`, and
closes with one `N passed, N failed` line.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default, layout, minimum, 2x and 4x builds, and the checkers |
| `make elab` | Yosys `read_slang`, `proc`, latch select, `scc` and `check -assert` on the layout and minimum builds, RAM macros as black boxes |
| `make test` | Unit tests, top-level scenes in the default build and a subset in each reduced build, self-checking, fixed seeds |
| `make mutants-ci` | Planted faults of the units whose own tests pass |
| `make model` | Murphi models (needs the Debian package `rumur`), outside CI |
| `make formal` | SymbiYosys proofs |
| `make synth`, `make pnr` | ASAP7 synthesis and layout through the OpenROAD flow, outside CI |

## Measured results

The figures below were measured in this release by the make target named in
each row. Targets are the requirement statement's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Samples per clock, 4x MSAA, 200-cycle memory, averaged over the six frame scenes | at least 24 | 7.86 | `make test` |
| Samples per clock, `perf_throughput_4x` | at least 24 | 7.31 | `make test` |
| Samples per clock, `perf_occluded_4x` | at least 24 | 9.95 | `make test` |
| Samples per clock, resident tiles (`perf_resident_4x`) | 32 | 13.97 | `make test` |
| HiZ culled tiles over exactly culled tiles, occluder-heavy scenes | at least 90% | 89.9% over three scenes (1,287 of 1,432): 92.0% on `perf_occluded_4x` and `occluders_d32fs8_4x`, 85.5% on `hiz_occluders_order_4x` | `make test` |
| Compressed over uncompressed traffic, planar scenes | at most 55% | not measured at the top level (codec not placed); 57.0% to 57.7% on the codec unit test's planar tiles | `make unit-codec` |
| Early-test hit latency (`perf_latency`) | at most 14 cycles | 29 cycles | `make test` |
| Planted faults killed, of the rows that have joined CI | all | 26 of 26 | `make mutants-ci` |
| Murphi models, 7 configurations | no violation, no deadlock | all pass (not rerun in this release) | `make model` |
| Hazard-table order and release-bound proof, k-induction depth 6 | proved | proved | `make formal` |

The scene and unit-test counts are printed by `make test`; the failing scenes
are listed in `dv/known_issues.tsv` and below.

Setup slack at the slow corner at 450 MHz was measured in an earlier release
for six units synthesized alone (`make -C syn unit-<module>`): control +569 ps,
tile front +198, tile table +17, memory interface +337, interpolator +434,
split +142. Those units have changed since. The whole default build was started
with `make synth` and was still in Yosys coarse optimization after 2 hours 30
minutes on the shared 8-core machine when it was stopped, so no full-size timing
exists, and `make pnr` has not been run.

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by review, a test or reasoning. Failing tests are also listed in
`dv/known_issues.tsv`, which lets CI pass while they fail.

1. The cull target is missed on `hiz_occluders_order_4x` (85.5% against 90%), and `hiz_conservative_depth` and `range_1x` cull fewer tiles than the reference model's lower bound. These figures were measured while an exact range report that found the report register busy was dropped. Exact reports now wait in their tag entry and are all sent, and the cull figures have not been measured again.
2. Each reduced build (minimum, layout, 2x, 4x) runs `range_1x` and one more scene in `make test`, and reaches its required cover points. `range_1x` fails in every build, default included, because HiZ culls fewer tiles than the reference model's lower bound (about 21 against at least 24).
3. The codec is built and unit-tested but not placed in the depth cache's fill and eviction path. Tiles are written raw, a fill of a 4:1 or 2:1 tile is a rejected block, and the compressed-traffic target is not measured at the top level. The encoder sustains about half a beat per clock on raw tiles, its plane adds are 44 bits wide (beyond the one-add stage budget), it has no planted faults drawn and its field buffer has no injection test.
4. The abort scenes fail. STATUS.IDLE reads 0 when the abort reports done, an AXI request follows the end of a discarding abort, and with invalidation the abort ends later than the bound of the interface specification (2,482 cycles against 1,953 and 2,110 against 1,564). The HiZ-unreliable marking after an abort is not predicted by the reference model.
5. Throughput misses its target: 7.86 samples per clock averaged over the frame scenes (7.31 and 9.95 on the two original performance scenes) and 13.97 on resident tiles, against 24 and 32. With the bank write queues and 16-lock pools, `perf_resident_4x` measured 14.23 samples per clock with no refused early read, the early pipeline then being held by its table of held lines; the table was grown to 32 lines with a 2-cycle hold afterwards and has not been measured. A refused line read still parks the whole early group, and the miss queue still has a gap of about 3 cycles per packet, because the split keeps the miss head until its last quad.
6. The early-test hit latency is 29 cycles against 14. The tile front takes 6 cycles to the descriptor and HiZ adds 8 in series, because the probe port that would overlap the HiZ lookup with the range computation is not built.
7. `hiz_axi_read_error` fails: the fault records of a HiZ line-fill error name other tiles than the reference model expects.
8. Fast clear with a new clear value and a rectangle smaller than the surface (review R5) is not built. A fast clear on a tile-table line whose refill failed leaves that line uncleared.
9. A double-bit error in the packet store is logged (cause 12) but the packet's quads and tile are not poisoned, because the split does not use the store's poisoned flag. A corrected packet-store error is not counted in COUNTER 8 (`inj_store_single`).
10. The fault record of an uncorrectable depth-cache bank error carries address 0 instead of the tile's byte address (`inj_dcache_double`). A hazard-table parity record is logged only after the late updates drain, past the 64-cycle bound (`inj_hazard`).
11. The tile table has no poison request to HiZ, so a tile poisoned by an uncorrectable tile-state error is not marked in its HiZ record.
12. HiZ: a miss in a set whose lines are all dirty waits for a write response, tile-state queries run one fill at a time, a write error during a surface invalidate drops the line so that the next fill reads an older record, and when one write-back finds two uncorrectable records only the first is logged and set RAW.
13. Depth cache: units named by a bad unit-map word on the free path stay out of the pool until reset, and a second such error that arrives while the first record waits is not logged. Tag and queue protection is parity, not SECDED.
14. An order-ring or late-slot parity error on a quad with a late test skips the late test, which is what unpins the quad's depth tile (found by reasoning, not tested). A queued bad-return record can miss the 64-cycle bound when other fault sources keep the port busy (found by reasoning, not tested).
15. Top-level injection tests do not yet cover the depth-cache tags, descriptor queues, unit map, miss tracker and fill buffer, memory write buffer, tile-front table, HiZ array or encoder buffer. The tags, descriptor queues and encoder buffer have no injection hook.
16. The held-line tables of the early (32 lines) and late (16 lines) test, the split's contexts, the HiZ tags, the depth cache's bank write queues and its per-entry report state are flops, not RAM wrappers.
17. `make synth` did not finish (see Measured results) and `make pnr` has not been run. No unit changed in this release has been timed. `make elab-default` ran out of memory on the shared machine, so CI elaborates the layout and minimum builds only.
18. Coverage (line, branch and cover points) has not been measured, and the depth-cache proof that misses are neither lost nor duplicated has not been written.
19. Planted faults 27 to 30 (depth cache) have not joined CI: 27 and 30 were killed by `unit-cache` before the depth cache was joined with HiZ but were not run again after, and 28 and 29 have not been run. Rows 20, 21, 23, 25, 26, 33 and 37 left the table because they did not build or their line is gone. The control unit has one row left (24), and no new rows were drawn for it.
20. Code written more than once: the floor and ceiling HiZ codes are computed by their own functions in `wz_hiz_pkg`, `wz_dc_pkg` and `wz_codec_pkg`, the tile-index interleave of `wz_hiz_pkg` repeats the memory interface's address generation, and the HiZ line write-back in `wz_hiz_mem` has the shape of the tile table's `wz_ttab_wb`. Each belongs in one shared function or module.
21. The CI command took 35 minutes on 8 cores (lint 1, elaboration 9, planted faults 16, tests 9), above the aim of ten minutes.
22. The reset-quiet checkers start one clock edge after reset is first seen, because with random initial state an asynchronous reset that starts low produces no edge in simulation.
23. A quad's line locks are still taken one read at a time, and a parked group keeps the locks it holds, so at D32F with S8 an early group and a late group can each hold a line the other waits for (review H5, not fixed). The depth-cache tag lookup from the tile coordinates and its forwarding (review H1) are not built.
24. The scenes `evict_refetch_shader_depth`, `wb_error_queued_packet`, `write_queue_full_evict` and `lock_pairs_d32fs8_2x` were written for review H2 to H5 and have not been run.
