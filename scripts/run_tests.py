#!/usr/bin/env python3
# =============================================================================
# run_tests.py : Run check targets in parallel and summarize the verdicts
# =============================================================================
"""Runs each make target, reads the per-test verdict lines it prints
('RESULT PASS name' or 'RESULT FAIL name', or else one 'N passed, M failed'
line per test, where a test with no passing check fails) and closes with one
'N passed, N failed' line.  A test listed in dv/known_issues.tsv may
fail without failing the run; every other failure, a crash, a time-out or a
target that reports no verdict at all fails the run.

Targets start in the order given, as long as the cores they claim (--weight,
one by default) fit within --jobs and the targets named for them by --after
have ended.  A target whose prerequisite failed still runs, and its own make
rule reports what is missing.  Each target belongs to the stage named by
the first --stage pattern that matches it, and the wall time of every stage is
printed with its CPU time before the closing line."""

import argparse
import fnmatch
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

VERDICT = re.compile(r"^RESULT (PASS|FAIL) ([A-Za-z0-9_.\-/]+)")
# Performance figures and probe counts that the top-level runner prints
FIGURE = re.compile(r"^(RESULT \S+ perf_\S+|    measured |    probe |samples per clock |early-test hit latency )")
SUMMARY = re.compile(r"^(?:(\S+?):)?\s*(\d+) passed, (\d+) failed\s*$")


def known_issues(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition("\t")
                known[name.strip()] = reason.strip()
    return known


def run_target(target, build_dir, timeout):
    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    log = log_dir / f"{target}.log"
    start = time.time()
    # Own process group, so that a time-out also stops the simulators below make
    proc = subprocess.Popen(["make", "--no-print-directory", target, f"BUILD_DIR={build_dir}"],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, start_new_session=True)
    expired = threading.Event()

    def expire():
        expired.set()
        os.killpg(proc.pid, signal.SIGKILL)

    timer = threading.Timer(timeout, expire)
    timer.start()
    out = proc.stdout.read()
    # wait4 gives the CPU time of make and everything it waited for
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    code = os.waitstatus_to_exitcode(status)
    if expired.is_set():
        out += f"\nTIMEOUT after {timeout} s\n"
        code = -1
    log.write_text(out)
    figures = [line for line in out.splitlines() if FIGURE.match(line)]
    verdicts = []
    summaries = []
    for line in out.splitlines():
        match = VERDICT.match(line)
        if match:
            verdicts.append((match.group(2), match.group(1)))
            continue
        match = SUMMARY.match(line)
        if match:
            name = pathlib.Path(match.group(1)).stem if match.group(1) else f"check{len(summaries) + 1}"
            summaries.append((name, "PASS" if int(match.group(3)) == 0 and int(match.group(2)) > 0 else "FAIL"))
    # Explicit verdict lines win; otherwise every summary line stands for one test
    if not verdicts:
        verdicts = summaries
    return {"target": target, "code": code, "verdicts": verdicts, "start": start, "end": time.time(),
            "cpu": usage.ru_utime + usage.ru_stime, "log": log, "figures": figures}


def parse_pairs(items, convert):
    pairs = []
    for item in items:
        name, _, value = item.partition("=")
        if not value:
            raise SystemExit(f"run_tests: expected NAME=VALUE, got '{item}'")
        pairs.append((name, convert(value)))
    return pairs


def run_all(targets, args, build_dir, weights, after):
    results = []
    lock = threading.Condition()
    free = [args.jobs]
    pending = list(targets)
    ended = set()

    def worker(target, weight):
        result = run_target(target, build_dir, args.timeout)
        with lock:
            results.append(result)
            ended.add(target)
            free[0] += weight
            lock.notify_all()

    threads = []
    with lock:
        while pending:
            # First waiting target that fits; a target wider than the machine runs alone
            chosen = None
            for target in pending:
                weight = min(weights.get(target, 1), args.jobs)
                waiting = [name for name in after.get(target, ()) if name in targets and name not in ended]
                if weight <= free[0] and not waiting:
                    chosen = target
                    break
            if chosen is None:
                lock.wait()
                continue
            pending.remove(chosen)
            weight = min(weights.get(chosen, 1), args.jobs)
            free[0] -= weight
            thread = threading.Thread(target=worker, args=(chosen, weight))
            thread.start()
            threads.append(thread)
    for thread in threads:
        thread.join()
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--build-dir", default="build")
    parser.add_argument("--jobs", type=int, default=4, help="cores shared by the running targets")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--known", default="dv/known_issues.tsv")
    parser.add_argument("--weight", action="append", default=[], help="TARGET=CORES")
    parser.add_argument("--stage", action="append", default=[], help="NAME=GLOB, first match wins")
    parser.add_argument("--after", action="append", default=[], help="TARGET=PREREQUISITE,PREREQUISITE")
    parser.add_argument("--partial", action="store_true", help="a subset of the targets: a stage may be empty")
    args = parser.parse_args()

    build_dir = pathlib.Path(args.build_dir).resolve()
    known = known_issues(pathlib.Path(args.known))
    weights = dict(parse_pairs(args.weight, int))
    stages = parse_pairs(args.stage, str)
    after = {target: names.split(",") for target, names in parse_pairs(args.after, str)}
    passed = failed = known_failed = 0
    problems = []
    started = time.time()

    results = run_all(args.targets, args, build_dir, weights, after)
    results.sort(key=lambda result: args.targets.index(result["target"]))

    for result in results:
        target, code, verdicts, log = result["target"], result["code"], result["verdicts"], result["log"]
        for line in result["figures"]:
            print(f"{target}: {line}")
        target_failed = 0
        for name, verdict in verdicts:
            key = f"{target}/{name}"
            if verdict == "PASS":
                passed += 1
                if key in known:
                    print(f"NOTE  {key} passes but is listed as a known issue")
            elif key in known:
                known_failed += 1
                print(f"KNOWN {key}: {known[key]}")
            else:
                failed += 1
                target_failed += 1
                problems.append(f"{key} (log {log})")
        if not verdicts:
            failed += 1
            target_failed += 1
            problems.append(f"{target}: no test verdict found, exit {code} (log {log})")
        elif code != 0 and target_failed == 0 and not any(
                v == "FAIL" and f"{target}/{n}" in known for n, v in verdicts):
            failed += 1
            target_failed += 1
            problems.append(f"{target}: exit {code} with no failing test named (log {log})")
        seconds = result["end"] - result["start"]
        print(f"{'ok  ' if target_failed == 0 else 'FAIL'}  {target:<28} {len(verdicts):4d} tests  {seconds:7.1f} s"
              f"  cpu {result['cpu']:7.1f} s")

    # Stage wall times
    if stages:
        print(f"{'stage':<10} {'targets':>8} {'start (s)':>10} {'end (s)':>10} {'wall (s)':>10} {'cpu (s)':>10}")
        for name in dict.fromkeys(stage for stage, _ in stages):
            members = [r for r in results
                       if next((s for s, glob in stages if fnmatch.fnmatch(r["target"], glob)), None) == name]
            if not members and args.partial:
                continue
            if not members:
                failed += 1
                problems.append(f"stage {name}: no target ran")
                continue
            first = min(r["start"] for r in members) - started
            last = max(r["end"] for r in members) - started
            cpu = sum(r["cpu"] for r in members)
            print(f"{name:<10} {len(members):>8} {first:>10.0f} {last:>10.0f} {last - first:>10.0f} {cpu:>10.0f}")
        total = time.time() - started
        print(f"{'total':<10} {len(results):>8} {0:>10.0f} {total:>10.0f} {total:>10.0f} "
              f"{sum(r['cpu'] for r in results):>10.0f}")

    for problem in problems:
        print(f"FAILED {problem}")
    if known_failed:
        print(f"{known_failed} known issues failed as listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
