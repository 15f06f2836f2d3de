#!/usr/bin/env python3
# =============================================================================
# wz_top_test.py : Top-level test runner and surface checker
# =============================================================================

import argparse
import bisect
import concurrent.futures
import os
import re
import subprocess
import sys
import time

import numpy as np

import wz_formats as fm
import wz_inject
from wz_refmodel import RefModel
from wz_scene import SceneError, load_scene
from wz_surface import STATE_NAMES, Dump, block_self_check, compare_region, decode_region, encoder_self_check

PLUSARG_OPTIONS = ("mem_rd_lat", "mem_rd_jitter", "mem_wr_lat", "mem_wr_jitter", "mem_ready", "mem_interleave",
                   "shd_ready", "shd_lat_min", "shd_lat_max", "cbe_ready", "rast_gap", "timeout", "stall_limit",
                   "fault_irq", "mem_wr_spread", "abort_on_fill")
TARGET_SAMPLES_PER_CLOCK = 24.0
TARGET_LATENCY = 14
TARGET_CULL_RATIO = 0.9
TARGET_TRAFFIC = 0.55
OCCLUDER_SCENES = ("perf_occluded_4x", "occluders_d32fs8_4x", "hiz_occluders_order_4x")
# a scene within this share of what its busier AXI channel allows is limited by the memory
MEMORY_LIMITED_SHARE = 0.8


# =============================================================================
# Preparation
# =============================================================================

def write_inputs(model, directory):
    os.makedirs(directory, exist_ok=True)
    for name in os.listdir(directory):
        if name.startswith("dump_"):
            os.remove(os.path.join(directory, name))
    with open(os.path.join(directory, "cmd.txt"), "w") as handle:
        handle.write("\n".join(model.commands) + "\n")
    with open(os.path.join(directory, "expect.txt"), "w") as handle:
        handle.write("\n".join(model.expect) + "\n")
    with open(os.path.join(directory, "mem_init.txt"), "w") as handle:
        handle.write("\n".join(model.memory.lines()) + "\n")
    with open(os.path.join(directory, "programs.txt"), "w") as handle:
        for index, program in sorted(model.scene.programs.items()):
            handle.write(program.line(index) + "\n")
    with open(os.path.join(directory, "errors.txt"), "w") as handle:
        for kind, direction, low, high, once in model.error_ranges:
            handle.write("%s %s %010x %010x %d\n" % (kind, direction, low, high, once))
    wz_inject.write_file(model, directory)


def check_issue_order(model, directory, name):
    """Quads of one tile reach the shader in primitive order."""
    path = os.path.join(directory, "order.txt")
    if not os.path.exists(path):
        return ["%s: issue order log missing" % name]
    expected = {}
    for segment, surface, tile_x, tile_y, quad, draw in model.expect_surface:
        expected.setdefault(segment, []).append(((surface, tile_x, tile_y), quad, draw))
    with open(path) as handle:
        events = [line.split()[:3] for line in handle if line.strip()]
    events.append(["S", "0", "-1"])

    # each report closes the issue of its tag and names the expected quad it was matched with
    lines = []
    segment = 0
    open_issues = {}
    pairs = []
    for kind, tag, entry in events:
        if kind == "I":
            open_issues[tag] = len(open_issues) + len(pairs)
        elif kind == "C" and tag in open_issues and int(entry) >= 0:
            pairs.append((open_issues.pop(tag), int(entry)))
        elif kind == "S":
            quads = expected.get(segment, [])
            last = {}
            for _, order in sorted(pairs):
                if order >= len(quads):
                    continue
                key = quads[order][0]
                if last.get(key, -1) > order:
                    younger = quads[last[key]]
                    lines.append("%s: quad #%d of tile %d,%d (quad %d, draw %d) reached the shader before the older"
                                 " quad #%d (quad %d, draw %d)" % (name, last[key], key[1], key[2], younger[1],
                                                                  younger[2], order, quads[order][1],
                                                                  quads[order][2]))
                last[key] = max(order, last.get(key, -1))
            segment += 1
            open_issues = {}
            pairs = []
    return lines[:10]


def read_reports(directory):
    """Reported tags and their expected quads, one list per reset segment."""
    segments = [[]]
    with open(os.path.join(directory, "order.txt")) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "S":
                segments.append([])
            elif words[0] == "C" and len(words) >= 3 and int(words[2]) >= 0:
                segments[-1].append((int(words[1]), int(words[2])))
    return segments


def cull_gap_problem(items, first, last, gap, ring):
    """Whether the tags allocated between two reports can be explained by legal culls only.

    items is the tag-taking stream, first and last are (item, offset) of the two reports and gap
    the tag distance between them. Every packet strictly between them may have been culled,
    which takes away its tags. Returns None, or a description of what went wrong.
    """
    first_item, first_offset = first
    last_item, last_offset = last
    if first_item == last_item:
        return None if gap == last_offset - first_offset else "tags inside one packet are not consecutive"
    fixed = items[first_item][1] - first_offset + last_offset
    legal = 1 << (fixed % ring)
    anything = legal
    mask = (1 << ring) - 1

    def rotate(value, amount):
        amount %= ring
        return ((value << amount) | (value >> (ring - amount))) & mask

    forbidden = []
    for kind, tags, cullable, label in items[first_item + 1:last_item]:
        if tags == 0:
            continue
        if kind == "P":
            anything |= rotate(anything, tags)
            legal = (legal | rotate(legal, tags)) if cullable else rotate(legal, tags)
            if not cullable:
                forbidden.append(label)
        else:
            anything = rotate(anything, tags)
            legal = rotate(legal, tags)
    if (legal >> (gap % ring)) & 1:
        return None
    if (anything >> (gap % ring)) & 1:
        return "HiZ culled a packet with a sample that passes the exact test (one of: %s)" % ", ".join(
            forbidden[:4])
    return "tag gap %d matches no set of culled packets" % gap


def killed_quads_problem(items, provisional, entries, first, last):
    """Whether the expected quads skipped between two reports may all be killed by confirmed provisional culls.

    A provisionally culled packet keeps its tags, so the tag gap cannot tell it from a packet that
    was let through. Its issued quads are missing from the reports instead, which only a packet whose
    cull is legal allows. first and last are the expected-quad indices of the two reports.
    """
    for entry in range(first + 1, last):
        item = entries[entry][0]
        if not items[item][2] and item not in provisional:
            return "a quad of %s was killed, but the exact test passes a sample of that packet" % items[item][3]
    return None


def check_cull_invariant(model, directory, name, ring):
    """HiZ never culls a tile holding a sample that the exact test passes, judged from the tag gaps."""
    path = os.path.join(directory, "order.txt")
    if not os.path.exists(path):
        return ["%s: report log missing" % name]
    lines = []
    for segment, reports in enumerate(read_reports(directory)):
        if segment >= len(model.segment_tag_items):
            break
        items = model.segment_tag_items[segment]
        entries = model.segment_entry_items[segment]
        provisional = model.segment_provisional_items[segment]
        # a discarding abort retires quads without a report
        thinned = segment in model.segment_abort_discard
        previous = None
        for tag, entry in reports:
            if entry >= len(entries):
                continue
            here = entries[entry]
            if previous is not None and here > previous[1]:
                gap = (tag - previous[0]) % ring
                problem = cull_gap_problem(items, previous[1], here, gap, ring)
                if problem is None and not thinned:
                    problem = killed_quads_problem(items, provisional, entries, previous[2], entry)
                if problem:
                    lines.append("%s: between the reports of tags %d and %d: %s" % (name, previous[0], tag, problem))
            previous = (tag, here, entry)
    return lines[:10]


def cull_checker_self_check():
    """The tag-gap check must fail on a forbidden cull and pass on a legal one."""
    items = [("P", 3, False, "a"), ("P", 2, True, "b"), ("P", 4, False, "c"), ("E", 1, False, "fence"),
             ("P", 1, False, "d")]
    problems = []
    # b culled (legal): a's last quad at offset 2, d at offset 0, tags between are c's 4 and the fence
    if cull_gap_problem(items, (0, 2), (4, 0), 1 + 4 + 1, 16) is not None:
        problems.append("a legal cull is reported")
    # c culled (forbidden)
    if cull_gap_problem(items, (0, 2), (4, 0), 1 + 2 + 1, 16) is None:
        problems.append("a forbidden cull is not reported")
    # nothing culled
    if cull_gap_problem(items, (0, 2), (4, 0), 1 + 2 + 4 + 1, 16) is not None:
        problems.append("a stream without culls is reported")

    # provisional culls keep their tags and kill the packet's quads: a's three quads are entries 0 to 2,
    # b's two 3 and 4, c's four 5 to 8, d's one 9, and e stands for a packet that only a bank-line
    # error after a confirmed provisional cull may lose
    entries = [(0, 0), (0, 1), (0, 2), (1, 0), (1, 1), (2, 0), (2, 1), (2, 2), (2, 3), (4, 0)]
    if cull_gap_problem(items, (0, 2), (4, 0), 1 + 2 + 4 + 1, 16) is not None or \
            killed_quads_problem(items, set(), entries, 2, 5) is not None:
        problems.append("a legal provisional cull is reported")
    if killed_quads_problem(items, set(), entries, 4, 9) is None:
        problems.append("a provisional cull of a packet with a passing sample is not reported")
    if killed_quads_problem(items, {2}, entries, 4, 9) is not None:
        problems.append("a provisional cull left standing by a later bank-line error is reported")
    if cull_gap_problem(items, (1, 1), (4, 0), 1 + 1, 16) is None:
        problems.append("a record cull of a packet that only a provisional cull may lose is not reported")
    return problems


def check_surfaces(model, directory, name):
    lines = []
    for index, checkpoint in enumerate(model.checkpoints):
        path = os.path.join(directory, "dump_%d.txt" % index)
        if not os.path.exists(path):
            lines.append("%s: memory dump %d missing" % (name, index))
            continue
        dump = Dump(path)
        for region in checkpoint["regions"]:
            surface = region["surface"]
            depth, stencil, states, problems = decode_region(dump, surface, region["clear_depth"],
                                                             region["clear_stencil"])
            # an ill-formed preloaded block that no packet has reached yet is still in memory as written
            kept = region.get("bad_blocks", set())
            for tx, ty, text in [problem for problem in problems if (problem[0], problem[1]) in kept]:
                if "block rejected" in text:
                    problems.remove((tx, ty, text))
                    depth[ty, tx] = region["depth"][ty, tx]
                    stencil[ty, tx] = region["stencil"][ty, tx]
            label = "%s flush %d surface at %010x" % (name, index, surface.depth_base)
            # a tile poisoned by an injected error is dropped, and its state in memory reads RAW
            for tx, ty in sorted(region.get("raw_tiles", ())):
                if int(states[ty, tx]) != fm.TSTATE_RAW:
                    lines.append("%s tile (%d, %d): poisoned by the injected error, but its state reads %s, not raw" % (
                        label, tx, ty, STATE_NAMES.get(int(states[ty, tx]), "?")))
            lines += compare_region(label, region["depth"], region["stencil"], depth, stencil, states, problems,
                                    surface)
    return lines


def check_write_backs(directory, name):
    """Depth write-backs against the samples the scene wrote.

    A tile is written back at most once per packet that wrote a sample of it, because a tile with
    no written sample since its fill or its last flush is never written. Bursts of one tile belong
    to one write-back until the tile is read again, a flush or abort ends, or a burst repeats a beat,
    which can only merge two write-backs and never split one. A tile preloaded raw writes only the
    lines that some packet wrote.
    """
    problems = []
    tiles = []
    spans = []
    try:
        with open(os.path.join(directory, "dirty.txt")) as handle:
            for line in handle:
                words = line.split()
                tx, ty = int(words[0]), int(words[1])
                depth, stencil = int(words[2], 16), int(words[3], 16)
                lines = set() if words[8] == "-" else {tuple(int(v) for v in w.split(":"))
                                                        for w in words[8].split(",")}
                tiles.append({"tile": (tx, ty), "packets": int(words[6]), "raw": words[7] == "1", "lines": lines,
                              "written": 0, "bad_lines": set()})
                spans.append((depth, depth + int(words[4]), len(tiles) - 1, 0))
                if stencil:
                    spans.append((stencil, stencil + int(words[5]), len(tiles) - 1, 1))
        with open(os.path.join(directory, "axi.txt")) as handle:
            events = [line.split() for line in handle if line.strip()]
    except OSError as error:
        return ["%s: write-back check cannot run: %s" % (name, error)]
    spans.sort()
    starts = [span[0] for span in spans]

    def find(addr):
        position = bisect.bisect_right(starts, addr) - 1
        if position >= 0 and addr < spans[position][1]:
            return spans[position]
        return None

    open_beats = {}
    for words in events:
        kind = words[0]
        if kind in ("F", "A"):
            open_beats = {}
            continue
        if kind == "S":
            return ["%s: the write-back check takes no reset" % name]
        if kind == "B":
            continue
        addr, beats = int(words[2], 16), int(words[3])
        span = find(addr)
        if span is None:
            continue
        index, plane = span[2], span[3]
        if kind == "R":
            open_beats.pop(index, None)
            continue
        offsets = {(plane, (addr - span[0]) // 32 + beat) for beat in range(beats)}
        current = open_beats.get(index)
        if current is None or current & offsets:
            tiles[index]["written"] += 1
            current = set()
            open_beats[index] = current
        current |= offsets
        if tiles[index]["raw"]:
            tiles[index]["bad_lines"] |= {(p, beat // 2) for p, beat in offsets} - tiles[index]["lines"]
    for tile in tiles:
        if tile["written"] > tile["packets"]:
            problems.append("%s: tile %d,%d written back %d times, but only %d packets wrote a sample of it" % (
                name, tile["tile"][0], tile["tile"][1], tile["written"], tile["packets"]))
        if tile["bad_lines"]:
            lines = ",".join("%d:%d" % line for line in sorted(tile["bad_lines"])[:8])
            problems.append("%s: raw tile %d,%d wrote unwritten lines %s (plane:line)" % (
                name, tile["tile"][0], tile["tile"][1], lines))
    if len(problems) > 10:
        problems = problems[:10] + ["%s: %d more write-back problems" % (name, len(problems) - 10)]
    return problems


def bound_figures(text):
    """The memory bound of a measured scene beside its figure, from the MEASURE and PROBE lines."""
    measure = re.search(r"^MEASURE samples (\d+) cycles (\d+) samples_per_clock ([0-9.]+)", text, re.M)
    beats = re.search(r"^PROBE axi beats r (\d+) w (\d+)$", text, re.M)
    busy = re.search(r"^PROBE axi busy (.*)$", text, re.M)
    banks = re.search(r"^PROBE bank occupancy reads ([0-9.]+)% writes ([0-9.]+)%", text, re.M)
    codec = dict(re.findall(r"^PROBE codec (\w+) busy ([0-9.]+)%", text, re.M))
    if not (measure and beats and busy and banks) or "decoder" not in codec or "encoder" not in codec:
        return None
    samples = int(measure.group(1))
    figure = float(measure.group(3))
    read_beats, write_beats = int(beats.group(1)), int(beats.group(2))
    if samples == 0:
        return None
    read_bytes = 32.0 * read_beats / samples
    write_bytes = 32.0 * write_beats / samples
    busier = max(read_beats, write_beats)
    allowed = samples / busier if busier else float("inf")
    limit = "memory" if figure >= MEMORY_LIMITED_SHARE * allowed else "block"
    return ("bound: %.2f samples per clock, AXI read %.2f and write %.2f bytes per sample, busy %s, bank reads "
            "%s%% writes %s%%, decoder busy %s%% encoder busy %s%%, the busier AXI channel allows %s samples per "
            "clock at 32 bytes per clock, limited by the %s" % (
                figure, read_bytes, write_bytes, busy.group(1).strip(), banks.group(1), banks.group(2),
                codec["decoder"], codec["encoder"], "%.2f" % allowed if busier else "any number of", limit))


# =============================================================================
# One test
# =============================================================================

def ring_size(text):
    """Tag ring of the build that ran, from the BUILD register line of the log."""
    match = re.search(r"^RING (\d+)$", text, re.M)
    return int(match.group(1)) if match else 1024


def traffic_bytes(text):
    """AXI bytes of depth and stencil tiles (IDs 0 to 31), read and written, from the log."""
    match = re.search(r"^TRAFFIC depth_read_bytes (\d+) depth_write_bytes (\d+)$", text, re.M)
    return int(match.group(1)) + int(match.group(2)) if match else None


def run_traffic(path, sim, build, extra_args, max_samples, result, seed=None, clamp=False):
    """The same scene with compression off on every surface; the ratio is judged over all such scenes."""
    other = run_case(path, sim, build, extra_args, max_samples, compress_off=True, seed=seed, clamp=clamp)
    result["lines"] += ["uncompressed run: " + line for line in other["lines"]]
    compressed = result.get("traffic")
    plain = other.get("traffic")
    if compressed is None or not plain:
        result["lines"].append("no depth and stencil traffic figure from %s run" % (
            "the compressed" if compressed is None else "the uncompressed"))
        result["traffic_ratio"] = None
        return False
    result["traffic_ratio"] = (compressed, plain)
    result["measures"].append("depth and stencil traffic %d bytes with compression, %d without, %.1f%% (target %.0f%%)"
                              % (compressed, plain, 100.0 * compressed / plain, 100.0 * TARGET_TRAFFIC))
    return other["passed"]


def run_case(path, sim, build, extra_args, max_samples=8, compress_off=False, seed=None, clamp=False):
    name = os.path.splitext(os.path.basename(path))[0]
    folder = name + ("" if seed is None else "_seed%d" % seed) + ("_uncompressed" if compress_off else "")
    directory = os.path.join(build, "run", folder)
    started = time.time()
    result = {"name": name, "passed": False, "lines": [], "measures": [], "probes": [], "seed": seed,
              "clamped": []}
    try:
        scene = load_scene(path, name, seed=seed, sample_ceiling=max_samples if clamp else None)
        result["seed"] = scene.seed
        result["clamped"] = scene.clamped
        if scene.options.get("measure_traffic") == "1":
            result["traffic_target"] = TARGET_TRAFFIC
            if not any(item.entry.compress for item in scene.items if item.kind == "surface"):
                raise SceneError("a traffic scene needs compress=1 on its surfaces")
        if compress_off:
            for item in scene.items:
                if item.kind == "surface":
                    item.entry.compress = 0
        model = RefModel(scene).run()
    except SceneError as error:
        result["lines"].append("scene error: %s" % error)
        return result
    samples = max(surface.samples for surface in model.surfaces.values()) if model.surfaces else 1
    if samples > max_samples:
        result["lines"].append("scene uses %dx surfaces, above the build's ceiling of %dx" % (samples, max_samples))
        return result
    write_inputs(model, directory)
    dirty_check = scene.options.get("dirty_check") == "1"
    if dirty_check:
        model.write_dirty_file(os.path.join(directory, "dirty.txt"))

    # assertion failures are counted below instead of stopping the run at the first one
    args = [sim, "+verilator+rand+reset+2", "+verilator+error+limit+1000",
            "+verilator+seed+%d" % (scene.seed & 0x7FFFFFFF),
            "+test_dir=%s" % directory, "+test_name=%s" % name, "+seed=%d" % (scene.seed & 0xFFFFFFFF)]
    for key, value in scene.options.items():
        if key in PLUSARG_OPTIONS:
            args.append("+%s=%s" % (key, value))
    if "timeout" not in scene.options:
        # generous for the work in the scene, so that a hang ends early
        packets = sum(1 for line in model.commands if line[0] in "TE")
        args.append("+timeout=%d" % (40000 + 60 * len(model.expect) + 40 * packets + 20000 * len(model.checkpoints)))
    if model.hiz_built:
        args.append("+hiz_built")
    if dirty_check:
        args.append("+axi_log")
    if scene.options.get("fault_watch") == "1" or any(item.kind == "inject" for item in scene.items):
        args.append("+fault_watch")
    args += extra_args
    log_path = os.path.join(directory, "sim.log")
    with open(log_path, "w") as log:
        try:
            code = subprocess.call(args, stdout=log, stderr=subprocess.STDOUT, timeout=600)
        except subprocess.TimeoutExpired:
            code = -1
            result["lines"].append("simulator ran past 600 s")
    with open(log_path) as log:
        text = log.read()

    verdict = re.search(r"^TEST \S+ (PASS|FAIL.*)$", text, re.M)
    errors = [line for line in text.splitlines() if " ERROR " in line or "Assertion failed" in line
              or (line.startswith("%Error") and "$stop" not in line)]
    # the first of each distinct assertion is enough
    seen = set()
    for line in errors:
        key = re.sub(r"^\[\d+\] ", "", line)
        if "Assertion failed" in line and key in seen:
            continue
        seen.add(key)
        result["lines"].append(line)
        if len(result["lines"]) >= 25:
            break
    if verdict is None:
        result["lines"].append("no verdict from the simulator (exit code %d, log %s)" % (code, log_path))
    elif verdict.group(1) != "PASS":
        result["lines"].append("simulator: %s" % verdict.group(1))
    assertion_failures = [line for line in text.splitlines() if "Assertion failed" in line]
    if assertion_failures:
        result["lines"].append("%d assertion failures" % len(assertion_failures))
    sim_ok = verdict is not None and verdict.group(1) == "PASS" and code == 0 and not assertion_failures

    surface_lines = check_surfaces(model, directory, name) if verdict is not None else []
    # the order check maps reports to expected quads by position, so it needs a clean report stream
    if verdict is not None and " ERROR cbe:" not in text:
        surface_lines += check_issue_order(model, directory, name)
        surface_lines += check_cull_invariant(model, directory, name, ring_size(text))
    if dirty_check:
        surface_lines += check_write_backs(directory, name) if verdict is not None else [
            "%s: write-back check not run, the simulation gave no verdict" % name]
    result["lines"] += surface_lines

    # measured figures and their targets
    measure_ok = True
    for match in re.finditer(r"^MEASURE (.*)$", text, re.M):
        if not match.group(1).startswith("hiz_culled_tiles"):
            result["measures"].append(match.group(1))
    result["probes"] = re.findall(r"^PROBE (.*)$", text, re.M)
    if "target_samples_per_clock" in scene.options or "average_samples_per_clock" in scene.options:
        bound = bound_figures(text)
        if bound is None:
            measure_ok = False
            result["lines"].append("no bound figures: a MEASURE samples line or a PROBE line is missing")
        else:
            result["measures"].append(bound)
    result["average_target"] = scene.options.get("average_samples_per_clock")
    if "target_samples_per_clock" in scene.options:
        result["spc_target"] = float(scene.options["target_samples_per_clock"])
    if "target_samples_per_clock" in scene.options:
        target = float(scene.options["target_samples_per_clock"])
        values = [float(m) for m in re.findall(r"samples_per_clock ([0-9.]+)", text)]
        if not values:
            measure_ok = False
            result["lines"].append("no samples-per-clock figure measured")
        elif min(values) < target:
            measure_ok = False
            result["lines"].append("samples per clock %.2f below the target %.1f" % (min(values), target))
    if "target_latency" in scene.options:
        target = int(scene.options["target_latency"])
        values = [int(m) for m in re.findall(r"latency (\d+) cycles", text)]
        if not values:
            measure_ok = False
            result["lines"].append("no latency figure measured")
        elif max(values) > target:
            measure_ok = False
            result["lines"].append("early-test hit latency %d cycles above the target %d" % (max(values), target))

    # culled tiles over the tiles the exact test culls
    culled = re.findall(r"^MEASURE hiz_culled_tiles (\d+) ", text, re.M)
    if culled:
        value = int(culled[-1])
        exact = getattr(model, "exact_culls_at_flush", 0)
        result["cull_ratio"] = (value, exact)
        result["measures"].append("hiz culled tiles %d of %d culled by the exact test (%s)" % (
            value, exact, "%.1f%%" % (100.0 * value / exact) if exact else "none to cull"))
        if "target_cull_ratio" in scene.options and not exact:
            measure_ok = False
            result["lines"].append("the exact test culls no tile, so the cull-ratio target cannot be judged")
        elif "target_cull_ratio" in scene.options:
            target = float(scene.options["target_cull_ratio"])
            if value < target * exact:
                measure_ok = False
                result["lines"].append("HiZ culled %.1f%% of the exactly culled tiles, below the target %.0f%%" % (
                    100.0 * value / exact, 100.0 * target))
    elif "target_cull_ratio" in scene.options:
        measure_ok = False
        result["lines"].append("no culled-tile figure measured")

    # cover points the scene is there to reach
    covers = {}
    for match in re.finditer(r"^COVER (.*)$", text, re.M):
        words = match.group(1).split()
        for key, value in zip(words[0::2], words[1::2]):
            covers[key] = covers.get(key, 0) + int(value)
    result["covers"] = covers
    for name in filter(None, scene.options.get("cover", "").split(",")):
        if covers.get(name, 0) == 0:
            measure_ok = False
            result["lines"].append("cover point %s not reached" % name)

    result["traffic"] = traffic_bytes(text)
    result["passed"] = sim_ok and not surface_lines and measure_ok
    if "traffic_target" in result and not compress_off:
        result["passed"] = run_traffic(path, sim, build, extra_args, max_samples, result, seed, clamp) and \
            result["passed"]
    result["seconds"] = time.time() - started
    result["quads"] = sum(1 for line in model.expect if line.startswith("Q"))
    return result


# =============================================================================
# Random scenes for long runs
# =============================================================================

FUNCS = ["NEVER", "LESS", "EQUAL", "LEQUAL", "GREATER", "NOTEQUAL", "GEQUAL", "ALWAYS"]
OPS = ["KEEP", "ZERO", "REPLACE", "INCR_SAT", "DECR_SAT", "INVERT", "INCR_WRAP", "DECR_WRAP"]


def random_scene(seed):
    """Scene text drawn from a seed: formats, sample counts, test modes and stencil state."""
    rng = np.random.default_rng(seed)
    fmt = rng.choice(["D16", "D24S8", "D32FS8"])
    samples = int(rng.choice([1, 2, 4, 8]))
    log2 = int(rng.integers(1, 4))
    lines = ["# random scene %d" % seed, "seed %d" % seed,
             "option shd_lat_max=%d shd_ready=%d cbe_ready=%d rast_gap=%d mem_ready=%d" % (
                 rng.integers(10, 500), rng.integers(20, 101), rng.integers(20, 101), rng.integers(0, 60),
                 rng.integers(30, 101)),
             "surface 0 format=%s samples=%d log2_w=%d log2_h=%d clear_depth=%s clear_stencil=%d" % (
                 fmt, samples, log2, int(rng.integers(1, 4)), rng.choice(["0", "0x8000" if fmt == "D16" else "0"])
                 if rng.random() < 0.3 else "%d" % {"D16": 0xFFFF, "D24S8": 0xFFFFFF, "D32FS8": 0x3F800000}[fmt],
                 rng.integers(0, 256))]
    size = 8 << log2
    for index in range(int(rng.integers(2, 7))):
        func = str(rng.choice(FUNCS[1:7]))
        fields = ["surface=0", "func=%s" % func, "depth_write=%d" % int(rng.random() < 0.8)]
        if rng.random() < 0.4:
            fields.append("stencil=1")
            for face in ("front", "back"):
                fields += ["%s.func=%s" % (face, rng.choice(FUNCS)), "%s.ref=%d" % (face, rng.integers(0, 256)),
                           "%s.read_mask=%d" % (face, rng.integers(0, 256)),
                           "%s.write_mask=%d" % (face, rng.choice([0, 255, int(rng.integers(0, 256))])),
                           "%s.fail=%s" % (face, rng.choice(OPS)), "%s.zfail=%s" % (face, rng.choice(OPS)),
                           "%s.pass=%s" % (face, rng.choice(OPS))]
        if rng.random() < 0.2:
            fields += ["bounds=1", "bounds_min=0", "bounds_max=%d" % {"D16": 0xC000, "D24S8": 0xC00000,
                                                                       "D32FS8": 0x3F400000}[fmt]]
        mode = rng.choice(["early", "discard", "depth", "storage"])
        z_high = 0.9
        if mode == "discard":
            fields.append("discards=1")
            lines.append("program %d discard=%d" % (index, rng.integers(1, 200)))
        elif mode == "depth":
            fields.append("writes_depth=1")
            if func in ("LESS", "LEQUAL") and rng.random() < 0.5:
                fields.append("cons_depth=ge")
                lines.append("program %d depth=0.55:1.0" % index)
                z_high = 0.5
            else:
                lines.append("program %d depth=0.0:1.0 special=%d" % (index, rng.integers(0, 60)))
                if rng.random() < 0.5:
                    fields += ["vp_min=0.1", "vp_max=0.9"]
        elif mode == "storage":
            fields += ["writes_storage=1", "early_override=%d" % int(rng.random() < 0.5)]
        lines.append("state %d %s" % (index, " ".join(fields)))
        for _ in range(int(rng.integers(1, 3))):
            lines.append("random %d %d 2 %d 0.05 %.2f back=0.3" % (index, rng.integers(3, 15), size // 2, z_high))
        if rng.random() < 0.2:
            lines.append("flush")
    lines.append("flush")
    return "\n".join(lines) + "\n"


# =============================================================================
# Runner
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run top-level scene tests")
    parser.add_argument("--sim", required=True, help="testbench simulator binary")
    parser.add_argument("--build", required=True, help="output folder")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--plusarg", action="append", default=[], help="extra simulator plusarg")
    parser.add_argument("--random", type=int, default=0, help="number of random scenes")
    parser.add_argument("--random-seed", type=int, default=1)
    parser.add_argument("--max-samples", type=int, default=8, help="MSAA ceiling of the build; scenes above it fail")
    parser.add_argument("--require-cover", default="", help="cover points the whole run must reach")
    parser.add_argument("--seed", type=int, action="append", default=[],
                        help="replace the seed line of every scene; repeat to run each scene once per seed")
    parser.add_argument("--clamp-samples", action="store_true",
                        help="run surfaces above --max-samples at the ceiling instead of failing the scene")
    parser.add_argument("--label", default="", help="build name printed in the per-run SWEEP lines")
    parser.add_argument("cases", nargs="*", help="scene files")
    args = parser.parse_args()

    problems = fm.self_check() + cull_checker_self_check() + block_self_check() + encoder_self_check()
    if problems:
        for problem in problems:
            print("model self-check: " + problem)
        print("0 passed, 1 failed")
        return 1

    cases = [c for c in args.cases if re.search(args.filter, os.path.basename(c))]
    if args.random:
        folder = os.path.join(args.build, "random")
        os.makedirs(folder, exist_ok=True)
        for seed in range(args.random_seed, args.random_seed + args.random):
            path = os.path.join(folder, "random_%d.scn" % seed)
            with open(path, "w") as handle:
                handle.write(random_scene(seed))
            cases.append(path)
    if not cases:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    # a seeded run prints its verdict line as soon as it ends, so that a long sweep can be followed
    def run_one(run):
        result = run_case(run[0], args.sim, args.build, args.plusarg, args.max_samples, seed=run[1],
                          clamp=args.clamp_samples)
        if args.seed:
            clamped = ",".join("surface%d:%dx" % item for item in result["clamped"])
            print("SWEEP %-7s %-28s %6s %s%s" % (args.label or "-", result["name"], result["seed"],
                                                 "PASS" if result["passed"] else "FAIL",
                                                 " samples clamped to %dx from %s" % (args.max_samples, clamped)
                                                 if clamped else ""), flush=True)
        return result

    runs = [(case, seed) for case in cases for seed in (args.seed or [None])]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_one, runs))

    passed = 0
    for result in results:
        status = "PASS" if result["passed"] else "FAIL"
        passed += result["passed"]
        print("RESULT %s %s (%d quads, %.0f s)" % (status, result["name"], result.get("quads", 0),
                                                  result.get("seconds", 0.0)))
        if args.seed:
            print("    seed %s" % result["seed"])
        if result["clamped"]:
            print("    samples clamped to %dx from %s" % (args.max_samples, ", ".join(
                "%dx on surface %d" % (samples, index) for index, samples in result["clamped"])))
        for measure in result["measures"]:
            print("    measured %s" % measure)
        if result["name"].startswith("perf_"):
            for probe in result.get("probes", []):
                print("    probe %s" % probe)
        if not result["passed"]:
            for line in result["lines"][:30]:
                print("    " + line)
    spc = []
    for result in results:
        for measure in result["measures"]:
            match = re.search(r"samples_per_clock ([0-9.]+)", measure)
            if match:
                spc.append(float(match.group(1)))
    if spc:
        print("samples per clock averaged over %d measured scenes: %.2f (target %.1f)" % (
            len(spc), sum(spc) / len(spc), TARGET_SAMPLES_PER_CLOCK))
    ratios = [r["cull_ratio"] for r in results if "cull_ratio" in r and r["name"] in OCCLUDER_SCENES]
    if ratios:
        culled = sum(value for value, _ in ratios)
        exact = sum(exact for _, exact in ratios)
        print("HiZ culled tiles over exactly culled tiles on %d occluder-heavy scenes: %d of %d (%s, target %.0f%%)" % (
            len(ratios), culled, exact, "%.1f%%" % (100.0 * culled / exact) if exact else "n/a",
            100.0 * TARGET_CULL_RATIO))
    for result in results:
        latencies = [int(m) for x in result["measures"] for m in re.findall(r"latency (\d+) cycles", x)]
        if latencies:
            print("early-test hit latency %-23s %d cycles (target %d)" % (result["name"], max(latencies),
                                                                         TARGET_LATENCY))
            for measure in result["measures"]:
                if measure.startswith("latency_stages "):
                    print("    first cycle of each stage after the accept:%s" % measure[len("latency_stages"):])
    for result in results:
        if result.get("spc_target", 0) > TARGET_SAMPLES_PER_CLOCK:
            figures = re.findall(r"samples_per_clock ([0-9.]+)", " ".join(result["measures"]))
            print("samples per clock %-28s %s (resident target %.1f)" % (
                result["name"], figures[0] if figures else "not measured", result["spc_target"]))
    # the application-frame figure: the 4x scenes whose own target or averaged target is 24
    frame = [r for r in results if r.get("average_target") or r.get("spc_target") == TARGET_SAMPLES_PER_CLOCK]
    if frame:
        values = []
        for result in frame:
            figures = [float(m.group(1)) for m in
                       (re.search(r"samples_per_clock ([0-9.]+)", x) for x in result["measures"]) if m]
            bound = [re.search(r"allows (.+?) samples per clock at .*limited by the (\w+)", measure)
                     for measure in result["measures"]]
            bound = [match for match in bound if match]
            print("samples per clock %-28s %s%s" % (
                result["name"], "%.2f" % figures[0] if figures else "not measured",
                " (the busier AXI channel allows %s, limited by the %s)" % bound[0].groups() if bound else
                " (no bound figures)"))
            values += figures[:1]
        average = sum(values) / len(values) if len(values) == len(frame) else None
        met = average is not None and average >= TARGET_SAMPLES_PER_CLOCK
        print("samples per clock averaged over %d frame scenes: %s (target %.1f)" % (
            len(frame), "%.2f" % average if average is not None else "not measured", TARGET_SAMPLES_PER_CLOCK))
        print("RESULT %s perf_average_4x" % ("PASS" if met else "FAIL"))
        passed += met
        results.append({"passed": met})
    # compressed traffic: every planar scene within the target, and the sum over them printed
    traffic = [r for r in results if "traffic_target" in r]
    if traffic:
        measured = [r["traffic_ratio"] for r in traffic if r.get("traffic_ratio")]
        met = len(measured) == len(traffic) and all(value <= TARGET_TRAFFIC * plain for value, plain in measured)
        compressed = sum(value for value, _ in measured)
        plain = sum(value for _, value in measured)
        print("RESULT %s perf_traffic_planar" % ("PASS" if met else "FAIL"))
        print("    measured depth and stencil traffic with compression over without, %d of %d planar scenes: %s"
              " (target at most %.0f%% on each)" % (len(measured), len(traffic),
                                                    "%.1f%%" % (100.0 * compressed / plain) if plain else "n/a",
                                                    100.0 * TARGET_TRAFFIC))
        passed += met
        results.append({"passed": met})
    totals = {}
    for result in results:
        for key, value in result.get("covers", {}).items():
            totals[key] = totals.get(key, 0) + value
    if totals:
        print("cover points over all scenes: " + ", ".join("%s %d" % item for item in sorted(totals.items())))
    required = [name for name in args.require_cover.split(",") if name]
    if required:
        missing = [name for name in required if totals.get(name, 0) == 0]
        print("RESULT %s required_covers" % ("FAIL" if missing else "PASS"))
        if missing:
            print("    not reached over the run: " + ", ".join(missing))
        passed += not missing
        results.append({"passed": not missing})
    failed = len(results) - passed
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
