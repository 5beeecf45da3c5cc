#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : applies each drawn fault to a copy and runs its test
# =============================================================================
"""Run every row of dv/mutants/mutants.tsv against the test that must catch it.

Each row is applied to its own copy of the tree under the build folder. Only a
failing test run counts as a kill. A build error, a vanished line or a
wall-clock timeout is reported and fails the target, as does a test that
fails on the clean tree. A survivor whose waiver reads "equivalent: <file>"
is resolved only when that eqy proof passes on the copy, with the clean file
under gold/ as gold and the mutated file as gate.
"""

import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
from draw_mutants import read_table  # noqa: E402

IGNORED = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache")


def make_copy(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=IGNORED, symlinks=True)
    (target / "build").mkdir()
    (target / "build/venv").symlink_to((ROOT / "build/venv").resolve())


def run_tests(tree, tests, seed, timeout, jobs):
    """Run tests in a tree; return {test: (status, kind, seconds, log)}."""
    command = [str(ROOT / "build/venv/bin/python"), "scripts/run_tests.py",
               "--build", "build/ci/test", "--seed", str(seed),
               "--python", str(ROOT / "build/venv/bin/python"),
               "--select", ",".join(tests), "--timeout", str(timeout), "--jobs", str(jobs)]
    start = time.monotonic()
    with open(tree / "run.log", "w") as log:
        subprocess.run(command, cwd=tree, stdin=subprocess.DEVNULL, stdout=log,
                       stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    results_path = tree / "build/ci/test/results.json"
    results = json.loads(results_path.read_text()) if results_path.is_file() else {}
    outcomes = {}
    for test in tests:
        # A unit name stands for every run of that unit
        entries = [entry for name, entry in sorted(results.items())
                   if name == test or name.startswith(test + ".")]
        if not entries:
            outcomes[test] = ("missing", "", seconds, tree / "run.log")
            continue
        failing = [entry for entry in entries if entry["status"] != "PASS"]
        entry = failing[0] if failing else entries[0]
        spent = sum(item["seconds"] for item in entries) if len(tests) > 1 else seconds
        outcomes[test] = (entry["status"], entry["kind"], spent, entry["log"] or "run.log")
    return outcomes


def build_seconds(tree):
    """Build times of the testbenches in a runner log, by group."""
    seconds = {}
    log = tree / "run.log"
    if log.is_file():
        for line in log.read_text(errors="replace").splitlines():
            fields = line.split()
            if len(fields) >= 4 and fields[0] == "BUILD" and fields[3] == "s":
                seconds[fields[1]] = float(fields[2])
    return seconds


def run_test(tree, test, seed, timeout):
    """Run one test in a tree; return (status, kind, seconds, log)."""
    return run_tests(tree, [test], seed, timeout, 1)[test]


def apply_row(tree, row):
    path = tree / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split("//", 1)[0].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_proof(tree, row, timeout):
    """Run the row's eqy proof in its tree; return (passed, detail)."""
    proof = ROOT / row["waiver"].split(":", 1)[1].strip()
    if not proof.is_file():
        return False, f"{proof.relative_to(ROOT)} is missing"
    command = ["eqy", "-f", "-j", "1", "-d", "eqy", str(proof)]
    start = time.monotonic()
    try:
        with open(tree / "eqy.log", "w") as log:
            subprocess.run(command, cwd=tree, stdin=subprocess.DEVNULL, stdout=log,
                           stderr=subprocess.STDOUT, timeout=timeout,
                           env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False, f"eqy timed out, see {tree / 'eqy.log'}"
    seconds = time.monotonic() - start
    lines = (tree / "eqy.log").read_text(errors="replace").splitlines()
    if lines and "DONE (PASS, rc=0)" in lines[-1]:
        return True, f"{proof.relative_to(ROOT)} {seconds:.0f} s"
    return False, f"eqy did not pass, see {tree / 'eqy.log'}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/mutants", help="build folder")
    parser.add_argument("--seed", type=int, default=1, help="Verilator seed")
    parser.add_argument("--ids", default="", help="row ids to run, comma separated")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per run, s")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores in use at once, one row on each")
    args = parser.parse_args()

    build = ROOT / args.build
    build.mkdir(parents=True, exist_ok=True)
    rows = read_table(ROOT / "dv/mutants/mutants.tsv")
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("ERROR: no mutant rows to run")
        return 1

    # Clean-tree run of every named test, all in one runner call
    baseline = {}
    cost = {}
    tests = sorted({row["test"] for row in rows if row["test"]})
    if tests:
        tree = build / "baseline"
        make_copy(tree)
        outcomes = run_tests(tree, tests, args.seed, args.timeout, args.jobs)
        builds = build_seconds(tree)
        for test in tests:
            status, kind, seconds, _ = outcomes[test]
            baseline[test] = status
            cost[test] = seconds + builds.get(test.split(".")[0], 0.0)
            print(f"baseline {test}: {status} {kind} ({seconds:.0f} s)", flush=True)

    # One copy per row, several rows side by side
    def run_row(row):
        test = row["test"]
        if not test:
            result, detail = "no-test", "test column is empty"
        elif baseline.get(test) != "PASS":
            result, detail = "baseline-fail", f"{test} does not pass on the clean tree"
        else:
            tree = build / row["id"]
            make_copy(tree)
            gold = tree / "gold" / row["file"]
            gold.parent.mkdir(parents=True, exist_ok=True)
            shutil.copyfile(tree / row["file"], gold)
            if not apply_row(tree, row):
                result, detail = "line-gone", f"{row['file']}:{row['line']} no longer holds the old text"
            else:
                status, kind, seconds, log = run_test(tree, test, args.seed, args.timeout)
                if status == "PASS":
                    result, detail = "survived", f"{seconds:.0f} s"
                elif status == "FAIL" and kind in ("run", "check", "target"):
                    result, detail = "killed", f"{seconds:.0f} s"
                elif kind == "timeout":
                    result, detail = "timeout", f"no kill, see {log}"
                else:
                    result, detail = "not-built", f"see {log}"
        if result == "survived" and row["waiver"].startswith("equivalent:"):
            passed, detail = run_proof(build / row["id"], row, args.timeout)
            result = "equivalent" if passed else "unproved"
        elif result == "survived" and row["waiver"]:
            result = "waived"
        print(f"{row['id']:5} {row['unit']:16} {result:13} {test} {detail}", flush=True)
        return row, result, detail

    # Proof rows first, because the proof is the longest step, then the rows
    # of the longest tests. A row runs on one thread for most of its time, so
    # one row runs on each core.
    order = sorted(rows, key=lambda row: (not row["waiver"].startswith("equivalent:"),
                                          -cost.get(row["test"], 0.0)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        finished = dict(zip([row["id"] for row in order], pool.map(run_row, order)))
    results = [finished[row["id"]] for row in rows]

    # Report table
    counts = {}
    for _, result, _ in results:
        counts[result] = counts.get(result, 0) + 1
    lines = [f"{'id':5} {'unit':16} {'class':9} {'operator':20} {'test':32} result",
             "-" * 100]
    for row, result, detail in results:
        lines.append(f"{row['id']:5} {row['unit']:16} {row['class']:9} {row['operator']:20} "
                     f"{row['test'] or '-':32} {result}  {detail}")
        if row["waiver"]:
            lines.append(f"{'':5} waiver: {row['waiver']}")
    summary = ", ".join(f"{counts[key]} {key}" for key in sorted(counts))
    lines += ["", f"{len(results)} mutants: {summary}"]
    (build / "report.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(results)} mutants: {summary}")
    print(f"report: {(build / 'report.txt').relative_to(ROOT)}")

    survivors = counts.get("survived", 0)
    waived = counts.get("waived", 0)
    unrun = sum(counts.get(key, 0) for key in
                ("no-test", "baseline-fail", "line-gone", "not-built", "timeout", "unproved"))
    if survivors:
        print(f"ERROR: {survivors} survivors without a waiver")
    if waived > 2:
        print(f"ERROR: {waived} waived survivors, at most 2 allowed")
    if unrun:
        print(f"ERROR: {unrun} rows could not be decided")
    return 1 if survivors or waived > 2 or unrun else 0


if __name__ == "__main__":
    sys.exit(main())
