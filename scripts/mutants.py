#!/usr/bin/env python3
# =============================================================================
# mutants.py : Draw, apply and run planted RTL faults
# =============================================================================
"""Planted faults are deliberate test bugs.  Each is applied to a copy of the
repository, never to the product, and run against the test named in its row of
dv/mutants/mutants.tsv.  'draw' picks lines with shuf and appends rows (old and
new text are never rewritten); 'pick' runs a mutant against its unit's single
tests, cheapest first, and records the first that kills it; 'run' builds every
mutant whose unit has joined and fails if one survives without a waiver."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "joined", "waiver"]

# Fixed operator list, tried in order on the drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("land_to_lor", r"&&", "||"),
    ("lor_to_land", r"\|\|", "&&"),
    ("and_to_or", r"(?<![&|])&(?![&|])", "|"),
    ("or_to_and", r"(?<![&|])\|(?![&|=])", "&"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("gt_to_ge", r"(?<![<>=-])>(?![>=])", ">="),
    ("ge_to_gt", r"(?<![<>])>=", ">"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~(?![&|^])", ""),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
]

# Unit tops that a mutant of each unit is linted under, at default parameters
UNIT_TOPS = {
    "order": ["wz_order_tracker"],
    "mem": ["wz_mem_if"],
    "ttab": ["wz_tile_table"],
    "pix": ["wz_quad_split", "wz_sample_interp", "wz_early_test", "wz_late_test"],
    "front": ["wz_tile_front"],
    "ctrl": ["wz_control"],
    "cache": ["wz_depth_cache"],
    "hiz": ["wz_hiz"],
    "codec": ["wz_codec"],
}

UNIT_TOPS_ALL = {top for tops in UNIT_TOPS.values() for top in tops}

# Single tests of each unit, cheapest first (testbench build and run on an unloaded core)
PIX_BENCHES = ["wz_depth_convert_tb", "wz_quad_split_tb", "wz_sample_interp_tb", "wz_early_test_tb",
               "wz_late_test_tb"]
CACHE_TESTS = ["smoke:1", "raw:1", "evict:1", "ecc:1", "poison:1", "reset:1", "inval:1", "wbdepth:1", "wberror:1",
               "clear:1", "abortinv:1", "seqwrap:1", "protect:1", "random:1", "evict:2", "poison:2", "reset:2",
               "wberror:2", "clear:2", "abortinv:2", "protect:2", "lockpool:1", "queueflip:1", "waitpoison:1",
               "random:2", "random:3", "lockpool:2", "queueflip:2", "waitpoison:2", "encfirst:1"]
SINGLE_TESTS = {
    "order": [f"unit-order ORDER_SIZES={q} ORDER_SEEDS={s}" for q in (64, 512) for s in (1, 2, 3)],
    "mem": [f"unit-mem UNIT_MEM_SEEDS={s}" for s in (1, 2, 3)],
    "ttab": [f"unit-ttab UNIT_TTAB_ANY=0 UNIT_TTAB_SEEDS={s}" for s in (1, 2, 3)]
            + ["unit-ttab UNIT_TTAB_ANY=1 UNIT_TTAB_SEEDS="],
    "pix": [f"unit-pix UNIT_PIX_BENCHES={b} UNIT_PIX_SEEDS={s}" for b in PIX_BENCHES for s in (1, 7)],
    "front": ["unit-front FRONT_BENCHES=convert", "unit-front FRONT_BENCHES=front"],
    "ctrl": ["unit-ctrl"],
    "cache": [f"unit-cache CACHE_BUILDS=64 CACHE_SMALL= CACHE_RUNS={t}" for t in CACHE_TESTS],
    "hiz": [f"unit-hiz UNIT_HIZ_SEEDS={s}" for s in (1, 2, 3)],
    "codec": [f"unit-codec UNIT_CODEC_RUNS={r}" for r in ("2:3", "8:1", "8:2")],
}

# Design under test of the single tests that exercise only part of a unit
BENCH_DUT = {f"UNIT_PIX_BENCHES={bench}": bench[:-3] for bench in PIX_BENCHES}
BENCH_DUT.update({"FRONT_BENCHES=convert": "wz_depth_convert", "FRONT_BENCHES=front": "wz_tile_front"})

CONTROL = re.compile(r"\b(if|case|valid|ready|state|grant|pop|push|lock|pin|stall|full|empty|busy|idle|done|"
                     r"enable|en\b|hold|req|ack|free|alloc|retire|wait)", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|typedef|function|endfunction|"
                  r"input|output|inout|logic\s*\[?[^=]*;\s*$|end\b|begin\b|else\s*begin\s*$|\)|\(|assert|"
                  r"cover|property|endproperty|always|generate|endgenerate|genvar|for\s*\()")


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def table_notes():
    if not TABLE.exists():
        return []
    return [line for line in TABLE.read_text().splitlines() if line.startswith(("# Removed", "# Row"))]


def write_table(rows, notes=()):
    notes = table_notes() + list(notes)
    header = ("# Planted faults: deliberate test bugs, each applied to a copy of the repository and never to the\n"
              "# product. Rows are appended by 'scripts/mutants.py draw' and their old and new text are never\n"
              "# rewritten; a row leaves only if it does not build or its line is gone. The test is the cheapest\n"
              "# single test of the unit that kills the row ('scripts/mutants.py pick'). joined = 1 once the unit's\n"
              "# own tests pass (the row runs in CI).\n")
    with TABLE.open("w", newline="") as handle:
        handle.write(header)
        for note in notes:
            handle.write(note + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in FIELDS})


def candidate_lines(files):
    control, data = [], []
    for path in files:
        simulation_only = False
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            code = text.split("//")[0]
            # Injection hooks and checks outside synthesis are not product logic
            if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
                simulation_only = True
            elif simulation_only and re.match(r"\s*`(endif|else)", code):
                simulation_only = False
            if simulation_only or not code.strip() or SKIP.match(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            (control if CONTROL.search(code) else data).append(f"{path}:{number}")
    return control, data


def shuf(items, count, seed):
    if not items:
        return []
    source = subprocess.run(["bash", "-c", f"yes '{seed}' | head -c 65536"], capture_output=True).stdout
    with tempfile.NamedTemporaryFile() as random_source:
        random_source.write(source)
        random_source.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_source.name}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new_code = code[:match.start()] + replacement + code[match.end():]
            return name, new_code + sep + comment
    return None, None


def draw(args):
    rows = read_table()
    files = [line.strip() for line in (ROOT / args.filelist).read_text().splitlines()
             if line.strip().endswith(".sv") and not line.strip().endswith("_chk.sv")]
    control, data = candidate_lines(files)
    taken = {(row["file"], row["line"]) for row in rows}
    control = [item for item in control if tuple(item.rsplit(":", 1)) not in taken]
    data = [item for item in data if tuple(item.rsplit(":", 1)) not in taken]
    half = args.count // 2
    picks = [("control", item) for item in shuf(control, args.count - half, args.seed + "c")]
    picks += [("data", item) for item in shuf(data, half, args.seed + "d")]
    # Ids of removed rows are never given again
    removed = [int(number) for note in table_notes() for number in re.findall(r"\b\d+\b", note.split(":")[0])]
    next_id = max([int(row["id"]) for row in rows] + removed + [0]) + 1
    for kind, item in picks:
        path, number = item.rsplit(":", 1)
        text = (ROOT / path).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(text)
        if operator is None:
            continue
        rows.append({"id": str(next_id), "unit": args.unit, "file": path, "line": number, "class": kind,
                     "operator": operator, "old": text.strip(), "new": new.strip(), "test": args.test,
                     "joined": "0", "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picks)} lines for {args.unit}; table has {len(rows)} rows")


def apply_mutant(row, workdir):
    path = workdir / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved with edits above it; take the nearest line with the same text, and call
        # it gone only when no line has that text
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return False
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def file_list(path, seen=None):
    seen = [] if seen is None else seen
    for line in (ROOT / path).read_text().splitlines():
        entry = line.split("//")[0].strip()
        if entry.startswith("-f "):
            file_list(entry[3:].strip(), seen)
        elif entry.endswith(".sv"):
            seen.append(entry)
    return seen


def lint_sources():
    sources = file_list("rtl/wz_top.f")
    # The codec is linted from its own list while the top does not place it
    for extra in file_list("rtl/codec/wz_codec.f"):
        if extra not in sources:
            sources.append(extra)
    return sources


def instances():
    """Module name to the wz_ modules it instantiates, read from the RTL text."""
    graph = {}
    pattern = re.compile(r"^\s*(wz_\w+)\s*(?:#\s*\(|\w+\s*\()", re.MULTILINE)
    for path in (ROOT / "rtl").rglob("*.sv"):
        graph[path.stem] = set(pattern.findall(path.read_text())) - {path.stem}
    return graph


def reaches(top, path, graph):
    """Whether the hierarchy of top holds the file; a package or include is held by every top."""
    module = pathlib.Path(path).stem
    if not any(module in children for children in graph.values()) and module not in UNIT_TOPS_ALL:
        return True
    seen, stack = set(), [top]
    while stack:
        name = stack.pop()
        if name == module:
            return True
        seen.add(name)
        stack.extend(child for child in graph.get(name, ()) if child not in seen)
    return False


def lint_tops(row):
    graph = instances()
    tops = UNIT_TOPS.get(row["unit"], ["wz_top"])
    return [top for top in tops if reaches(top, row["file"], graph)] or tops


def single_tests(row):
    """The unit's single tests whose testbench holds the mutated file."""
    graph = instances()
    tests = []
    for test in SINGLE_TESTS.get(row["unit"], []):
        dut = next((dut for key, dut in BENCH_DUT.items() if key in test), None)
        if dut is None or reaches(dut, row["file"], graph):
            tests.append(test)
    return tests


def prepare(row, build_root):
    """Copy, apply and lint one mutant: returns the copy and a verdict when it cannot run."""
    workdir = pathlib.Path(tempfile.mkdtemp(prefix=f"wz_mutant_{row['id']}_", dir=build_root))
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / folder, workdir / folder)
    shutil.copy(ROOT / "Makefile", workdir / "Makefile")
    if not apply_mutant(row, workdir):
        return workdir, "LINE-GONE", ""
    # A mutant that the project's lint rejects does not build. Each top is a unit alone, so package
    # parameters that only other units use are not reported.
    sources = lint_sources()
    for top in lint_tops(row):
        lint = subprocess.run(["verilator", "--lint-only", "-Wall", "-Wno-UNUSEDPARAM", "--top-module", top,
                               "rtl/wz_lint.vlt", *sources], cwd=workdir, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        if lint.returncode != 0:
            (workdir / "mutant.log").write_text(lint.stdout)
            return workdir, "BUILD-ERROR", f"lint under {top}, {workdir / 'mutant.log'}"
    return workdir, None, ""


def run_test(test, workdir, timeout):
    """Run one make test in the mutant's copy: KILLED, SURVIVED, BUILD-ERROR or TIMEOUT, and seconds."""
    start = time.time()
    # Own process group, so that a time-out also stops the compilers and simulators below make
    proc = subprocess.Popen(["make", "--no-print-directory", *shlex.split(test), f"BUILD_DIR={workdir}/build"],
                            cwd=workdir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "TIMEOUT", time.time() - start
    seconds = time.time() - start
    with (workdir / "mutant.log").open("a") as log:
        log.write(f"==== make {test} (exit {code}, {seconds:.0f} s)\n{output}")
    # A failed testbench build is never a kill: Verilator stops with 'Exiting due to', g++ reports 'error:' or
    # loses its compiler to the host, and make names the simulator target that failed
    if re.search(r"Exiting due to|^\S+:\d+:\d+: error:|Killed signal terminated|\*\*\* \[[^]]*/V\w+\] Error",
                 output, re.MULTILINE):
        return "BUILD-ERROR", seconds
    if re.search(r"^\s*FAIL[:\s]", output, re.MULTILINE):
        return "KILLED", seconds
    # A target that fails only by verdicts listed as known issues fails as it does without the fault
    if code != 0:
        named = re.findall(r"^RESULT FAIL (\S+)", output, re.MULTILINE)
        known = known_issues(workdir / "dv" / "known_issues.tsv")
        target = shlex.split(test)[0]
        if not named or any(f"{target}/{name}" not in known for name in named):
            return "KILLED", seconds
    return "SURVIVED", seconds


def known_issues(path):
    """Test names of the known-issues list, as the test runner keys them (target/verdict)."""
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                names.add(line.split("\t", 1)[0].strip())
    return names


def first_failure(workdir):
    """The first failure line of the mutant's log, so that a kill shows what caught it."""
    log = workdir / "mutant.log"
    text = log.read_text(errors="replace").split("==== make")[-1] if log.exists() else ""
    # Lines that make echoes from a recipe are skipped
    pattern = re.compile(r"FAIL|%Error|Assertion failed|ERROR|mismatch|\b[1-9][0-9]* failed|Error [0-9]")
    lines = [line for line in text.splitlines() if pattern.search(line) and "grep" not in line]
    named = [line for line in lines if line.startswith("RESULT FAIL")]
    return "; ".join(line.strip()[:160] for line in (named + lines)[:2]) if lines else "no failure line in the log"


def run_one(row, build_root, timeout):
    workdir, verdict, note = prepare(row, build_root)
    if verdict is None:
        verdict, seconds = run_test(row["test"], workdir, timeout)
        note = f"{seconds:.0f} s" if verdict != "TIMEOUT" else "wall-clock time-out (not a kill)"
    if verdict == "KILLED":
        note += f": {first_failure(workdir)}"
        shutil.rmtree(workdir, ignore_errors=True)
    elif verdict != "TIMEOUT":
        note += f" (log {workdir / 'mutant.log'})"
    return row, verdict, note


def selected(args):
    rows = [row for row in read_table() if args.all or row["joined"] == "1"]
    if args.ids:
        by_id = {row["id"]: row for row in read_table()}
        rows = [by_id[item] for item in args.ids.split(",") if item in by_id]
    return rows


def run(args):
    rows = selected(args)
    if not rows:
        print("mutants: no joined rows")
        print("mutants: 0 passed, 1 failed")
        return 1
    build_root = pathlib.Path(args.build_dir).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    killed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, note in pool.map(lambda r: run_one(r, build_root, args.timeout), rows):
            ok = verdict == "KILLED" or (verdict == "SURVIVED" and bool(row["waiver"]))
            killed += ok
            failed += not ok
            print(f"RESULT {'PASS' if ok else 'FAIL'} mutant.{row['id']}")
            print(f"    {verdict} {row['file']}:{row['line']} {row['operator']} via {row['test']} {note}")
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


def pick_one(row, build_root, timeout):
    workdir, verdict, note = prepare(row, build_root)
    tried = []
    if verdict is None:
        for test in single_tests(row):
            verdict, seconds = run_test(test, workdir, timeout)
            tried.append(f"{verdict.lower()} {seconds:.0f} s: {test}")
            if verdict == "KILLED":
                tried.append(f"    {first_failure(workdir)}")
            if verdict in ("KILLED", "BUILD-ERROR"):
                break
        if verdict == "KILLED":
            shutil.rmtree(workdir, ignore_errors=True)
            return row, test, tried
    return row, None, tried + [f"{verdict} {note}"]


def pick(args):
    rows = selected(args)
    build_root = pathlib.Path(args.build_dir).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    found = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(pick_one, row, build_root, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, test, tried = future.result()
            print(f"mutant_{row['id']} {row['file']}:{row['line']}: {test or 'no single test kills it'}")
            for line in tried:
                print(f"    {line}", flush=True)
            if not test:
                continue
            found += 1
            # Only the test column changes, and only for a row that a single test kills
            table = read_table()
            for entry in table:
                if entry["id"] == row["id"]:
                    entry["test"] = test
            write_table(table)
    return 0 if found == len(rows) else 1


def list_rows(args):
    rows = [row for row in read_table() if row["joined"] == "1"]
    if args.after:
        # Each row starts after its unit's own tests, whose compiled objects it then reuses
        print(" ".join(f"mutant-{row['id']}={row['test'].split()[0]}" for row in rows))
    else:
        print(" ".join(row["id"] for row in rows))
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--filelist", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", default="willemite")
    for name in ("run", "pick"):
        sub_parser = sub.add_parser(name)
        sub_parser.add_argument("--build-dir", default="build/mutants")
        sub_parser.add_argument("--jobs", type=int, default=4)
        sub_parser.add_argument("--timeout", type=int, default=1200)
        sub_parser.add_argument("--all", action="store_true")
        sub_parser.add_argument("--ids", default="", help="comma-separated row ids, joined or not")
    list_parser = sub.add_parser("list")
    list_parser.add_argument("--after", action="store_true", help="print mutant-ID=UNIT-TARGET pairs")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "pick": pick, "list": list_rows}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
