#!/usr/bin/env python3
# =============================================================================
# mutants.py : Draw, apply and run planted RTL faults
# =============================================================================
"""Planted faults are deliberate test bugs.  Each is applied to a copy of the
repository, never to the product, and run against the test named in its row of
dv/mutants/mutants.tsv.  'draw' picks lines with shuf and appends rows (rows are
never rewritten); 'run' builds every mutant whose unit has joined and fails if
one survives without a waiver."""

import argparse
import concurrent.futures
import csv
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import tempfile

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
    return [line for line in TABLE.read_text().splitlines() if line.startswith(("# Removed", "# Rows"))]


def write_table(rows, notes=()):
    notes = table_notes() + list(notes)
    header = ("# Planted faults: deliberate test bugs, each applied to a copy of the repository and never to the\n"
              "# product. Rows are appended by 'scripts/mutants.py draw' and never rewritten; a row leaves only if it\n"
              "# does not build or its line is gone. joined = 1 once the unit's own tests pass (the row runs in CI).\n")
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
        for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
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
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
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


def run_one(row, build_root, timeout):
    workdir = pathlib.Path(tempfile.mkdtemp(prefix=f"wz_mutant_{row['id']}_", dir=build_root))
    for folder in ("rtl", "dv", "scripts", "formal"):
        if (ROOT / folder).exists():
            shutil.copytree(ROOT / folder, workdir / folder)
    shutil.copy(ROOT / "Makefile", workdir / "Makefile")
    if not apply_mutant(row, workdir):
        return row, "LINE-GONE", ""
    # A mutant that the project's lint rejects does not build
    lint = subprocess.run(["verilator", "--lint-only", "-Wall", "--top-module", "wz_top", "rtl/wz_lint.vlt",
                           "-f", "rtl/wz_top.f"], cwd=workdir, stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    if lint.returncode != 0:
        (workdir / "mutant.log").write_text(lint.stdout)
        return row, "BUILD-ERROR", str(workdir / "mutant.log")
    try:
        proc = subprocess.run(["make", "--no-print-directory", *shlex.split(row["test"]), f"BUILD_DIR={workdir}/build"],
                              cwd=workdir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                              timeout=timeout)
        output, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired:
        return row, "TIMEOUT", "wall-clock time-out (not a kill)"
    (workdir / "mutant.log").write_text(output)
    # Verilator stops elaboration with 'Exiting due to', and g++ reports 'error:'; a run-time assertion does neither
    build_error = re.search(r"Exiting due to|^\S+:\d+:\d+: error:", output, re.MULTILINE)
    if build_error:
        return row, "BUILD-ERROR", str(workdir / "mutant.log")
    if code != 0 or re.search(r"^\s*FAIL[:\s]", output, re.MULTILINE):
        shutil.rmtree(workdir, ignore_errors=True)
        return row, "KILLED", ""
    return row, "SURVIVED", str(workdir / "mutant.log")


def run(args):
    rows = [row for row in read_table() if args.all or row["joined"] == "1"]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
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
            print(f"{'PASS' if ok else 'FAIL'}: mutant_{row['id']} {verdict} {row['file']}:{row['line']} "
                  f"{row['operator']} via {row['test']} {note}")
    print(f"mutants: {killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--filelist", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--seed", default="willemite")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build-dir", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--all", action="store_true")
    run_parser.add_argument("--ids", default="", help="comma-separated row ids to run")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
