#!/usr/bin/env python3
# =============================================================================
# wz_top_test.py : Top-level test runner and surface checker
# =============================================================================

import argparse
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
from wz_surface import Dump, compare_region, decode_region

PLUSARG_OPTIONS = ("mem_rd_lat", "mem_rd_jitter", "mem_wr_lat", "mem_wr_jitter", "mem_ready", "mem_interleave",
                   "shd_ready", "shd_lat_min", "shd_lat_max", "cbe_ready", "rast_gap", "timeout", "stall_limit")
TARGET_SAMPLES_PER_CLOCK = 24.0
TARGET_LATENCY = 14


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
        for kind, direction, low, high in model.error_ranges:
            handle.write("%s %s %010x %010x\n" % (kind, direction, low, high))
    wz_inject.write_file(model, directory)


def check_issue_order(model, directory, name):
    """Quads of one tile reach the shader in primitive order."""
    path = os.path.join(directory, "order.txt")
    if not os.path.exists(path):
        return ["%s: issue order log missing" % name]
    expected = {}
    for segment, surface, tile_x, tile_y in model.expect_surface:
        expected.setdefault(segment, []).append((surface, tile_x, tile_y))
    with open(path) as handle:
        events = [line.split() for line in handle if line.strip()]
    events.append(["S", "0"])

    # each report closes the issue of its tag, and the k-th report is the k-th expected quad
    lines = []
    segment = 0
    open_issues = {}
    pairs = []
    for kind, tag in events:
        if kind == "I":
            open_issues[tag] = len(open_issues) + len(pairs)
        elif kind == "C" and tag in open_issues:
            pairs.append((open_issues.pop(tag), len(pairs)))
        elif kind == "S":
            quads = expected.get(segment, [])
            last = {}
            for _, order in sorted(pairs):
                if order >= len(quads):
                    continue
                key = quads[order]
                if last.get(key, -1) > order:
                    lines.append("%s: quad #%d of tile %d,%d reached the shader before the older quad #%d" % (
                        name, last[key], key[1], key[2], order))
                last[key] = max(order, last.get(key, -1))
            segment += 1
            open_issues = {}
            pairs = []
    return lines[:10]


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
            label = "%s flush %d surface at %010x" % (name, index, surface.depth_base)
            lines += compare_region(label, region["depth"], region["stencil"], depth, stencil, states, problems,
                                    surface)
    return lines


# =============================================================================
# One test
# =============================================================================

def run_case(path, sim, build, extra_args):
    name = os.path.splitext(os.path.basename(path))[0]
    directory = os.path.join(build, "run", name)
    started = time.time()
    result = {"name": name, "passed": False, "lines": [], "measures": []}
    try:
        scene = load_scene(path, name)
        model = RefModel(scene).run()
    except SceneError as error:
        result["lines"].append("scene error: %s" % error)
        return result
    write_inputs(model, directory)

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
    result["lines"] += surface_lines

    # measured figures and their targets
    measure_ok = True
    for match in re.finditer(r"^MEASURE (.*)$", text, re.M):
        result["measures"].append(match.group(1))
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

    result["passed"] = sim_ok and not surface_lines and measure_ok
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
    parser.add_argument("cases", nargs="*", help="scene files")
    args = parser.parse_args()

    problems = fm.self_check()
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
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda c: run_case(c, args.sim, args.build, args.plusarg), cases))

    passed = 0
    for result in results:
        status = "PASS" if result["passed"] else "FAIL"
        passed += result["passed"]
        print("RESULT %s %s (%d quads, %.0f s)" % (status, result["name"], result.get("quads", 0),
                                                  result.get("seconds", 0.0)))
        for measure in result["measures"]:
            print("    measured %s" % measure)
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
    totals = {}
    for result in results:
        for key, value in result.get("covers", {}).items():
            totals[key] = totals.get(key, 0) + value
    if totals:
        print("cover points over all scenes: " + ", ".join("%s %d" % item for item in sorted(totals.items())))
    failed = len(results) - passed
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
