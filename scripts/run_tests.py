#!/usr/bin/env python3
# =============================================================================
# run_tests.py : coefficient check, model tests and testbench runs
# =============================================================================
"""Run the test suite of make test and print one result line per test."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

VERILATOR_FLAGS = [
    "--binary", "--assert", "--timing", "-Wno-fatal",
    "--x-assign", "unique", "--x-initial", "unique",
    "-O2", "-j", "2",
]

# Coverage build: line and branch points and SVA and covergroup cover points.
# The tap sums and the cosine table hold about 20,000 of the 25,000 point
# instances of the top-level build and more than triple its compile time, so
# the top-level build leaves them out. Their figures come from the unit
# testbenches.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
TOP_UNINSTRUMENTED = ["rtl/mk_gsi_tap_sum.v", "rtl/mk_cos_table.vh"]

# Builds run --binary in two steps, Verilator with --main --exe and then its
# make, so that a build holds two cores only while it compiles several files.
MAKE_JOBS = VERILATOR_FLAGS[VERILATOR_FLAGS.index("-j") + 1]

# A unit run takes seconds, so the unit models are compiled without
# optimization, which saves more build time than the runs lose.
UNIT_MAKE_FLAGS = ["OPT_FAST=-O0"]

PASS_MARK = "TEST PASSED"
FAIL_MARKS = ("TEST FAILED", "%Error")

# The testbench prints TARGET_MARK for each missed figure of the requirements.
# check.py prints it, and exits with CHECK_TARGET_EXIT, when the run equals the
# model and fails on such figures alone.
TARGET_MARK = "TARGET MISSED"
CHECK_TARGET_EXIT = 3


# -----------------------------------------------------------------------------
# Test collection
# -----------------------------------------------------------------------------
class Test:
    def __init__(self, name, group, plusargs=(), error=None):
        self.name = name
        self.group = group
        self.plusargs = list(plusargs)
        self.error = error
        self.status = None
        self.kind = ""
        self.detail = ""
        self.seconds = 0.0
        self.log = None


class Group:
    def __init__(self, name, kind, directory=None, top=None, file_list=None,
                 tb_file=None, command=None):
        self.name = name
        self.kind = kind
        self.directory = directory
        self.top = top
        self.file_list = file_list
        self.tb_file = tb_file
        self.command = command
        self.tests = []


def read_test_lines(path):
    runs = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = shlex.split(line)
        if not re.fullmatch(r"[A-Za-z0-9_.-]+", fields[0]):
            raise ValueError(f"{path}:{number}: bad test name {fields[0]!r}")
        runs.append((fields[0], fields[1:]))
    if not runs:
        raise ValueError(f"{path}: no test lines")
    return runs


def collect(python):
    groups = []

    # Coefficient tables
    group = Group("coeffs", "step",
                  command=[python, "scripts/design_coeffs.py", "--check"])
    error = None
    if not (ROOT / "scripts/design_coeffs.py").is_file():
        error = "scripts/design_coeffs.py is missing"
    group.tests.append(Test("coeffs", group, error=error))
    groups.append(group)

    # Python models
    group = Group("model", "step",
                  command=[python, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                           "dv/model/tests"])
    error = None
    if not (ROOT / "dv/model/tests").is_dir():
        error = "dv/model/tests is missing"
    group.tests.append(Test("model", group, error=error))
    groups.append(group)

    # Unit testbenches
    unit_root = ROOT / "dv/unit"
    units = sorted(p for p in unit_root.iterdir() if p.is_dir()) if unit_root.is_dir() else []
    for directory in units:
        unit = directory.name
        group = Group(unit, "sim", directory=directory, top=f"tb_{unit}",
                      file_list=directory / "files.f",
                      tb_file=directory / f"tb_{unit}.sv")
        missing = [p for p in (group.file_list, group.tb_file) if not p.is_file()]
        if missing:
            names = ", ".join(str(p.relative_to(ROOT)) for p in missing)
            group.tests.append(Test(unit, group, error=f"{names} missing"))
        elif (directory / "tests").is_file():
            try:
                for name, plusargs in read_test_lines(directory / "tests"):
                    group.tests.append(Test(f"{unit}.{name}", group, plusargs))
            except ValueError as exc:
                group.tests.append(Test(unit, group, error=str(exc)))
        else:
            group.tests.append(Test(unit, group))
        groups.append(group)

    # Top-level testbench
    directory = ROOT / "dv/tb"
    group = Group("top", "sim", directory=directory, top="tb_top",
                  file_list=directory / "files.f", tb_file=directory / "tb_top.sv")
    missing = [p for p in (group.file_list, directory / "tests") if not p.is_file()]
    if missing:
        names = ", ".join(str(p.relative_to(ROOT)) for p in missing)
        group.tests.append(Test("top", group, error=f"{names} missing"))
    else:
        try:
            for name, plusargs in read_test_lines(directory / "tests"):
                group.tests.append(Test(f"top.{name}", group, plusargs))
        except ValueError as exc:
            group.tests.append(Test("top", group, error=str(exc)))
    groups.append(group)
    return groups


def selected(name, patterns):
    if not patterns:
        return True
    for pattern in patterns:
        if fnmatch.fnmatchcase(name, pattern) or name.split(".")[0] == pattern:
            return True
    return False


def read_known_failures():
    path = ROOT / "dv/known_failures.txt"
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            known[fields[0]] = fields[1] if len(fields) > 1 else "no reason given"
    return known


# -----------------------------------------------------------------------------
# Running
# -----------------------------------------------------------------------------
def run_command(command, log_path, timeout, append=False):
    """Run a command from the repository root; return (exit code or None on timeout, seconds)."""
    start = time.monotonic()
    with open(log_path, "a" if append else "w") as log:
        log.write("# " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        log.flush()
        process = subprocess.Popen([str(c) for c in command], cwd=ROOT, stdin=subprocess.DEVNULL,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def last_line(path):
    lines = [l.strip() for l in path.read_text(errors="replace").splitlines() if l.strip()]
    return lines[-1] if lines else ""


def rel(path):
    path = Path(path)
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def fail(test, kind, detail):
    test.status = "FAIL"
    test.kind = kind
    test.detail = detail


def run_step(group, test, build, timeout):
    test.log = build / f"{test.name}.log"
    code, test.seconds = run_command(group.command, test.log, timeout)
    if code is None:
        fail(test, "timeout", f"timed out after {timeout} s")
    elif code != 0:
        fail(test, "run", f"exit {code}: {last_line(test.log)}")
    else:
        test.status = "PASS"
        test.detail = last_line(test.log)


def build_sim(group, build, python, timeout, coverage=False, cores=None):
    """Run the optional generator and build the testbench.

    Return an error text or None, and the seconds spent, which leave out the
    waits for a core and count against the time limit.
    """
    directory = build / group.name
    directory.mkdir(parents=True, exist_ok=True)
    file_list = group.file_list
    flags = [flag for flag in VERILATOR_FLAGS if flag != "--binary"] + ["--main", "--exe"]
    flags += COVERAGE_FLAGS if coverage else []
    if coverage and group.name == "top" and TOP_UNINSTRUMENTED:
        config = directory / "coverage.vlt"
        config.write_text("`verilator_config\n" + "".join(
            f'coverage_off -file "{name}"\n' for name in TOP_UNINSTRUMENTED))
        file_list = directory / "coverage.f"
        file_list.write_text(f"// {group.tb_file.name} and its sources, coverage off in "
                             f"{len(TOP_UNINSTRUMENTED)} files\n"
                             f"-f {group.file_list.relative_to(ROOT)}\n{config.resolve()}\n")
    log = directory / "build.log"
    held = cores.take(1) if cores else 0
    start = time.monotonic()
    spent = 0.0
    try:
        generator = group.directory / "gen.py"
        if generator.is_file():
            code, _ = run_command([python, generator, directory.resolve()],
                                  directory / "gen.log", timeout)
            if code != 0:
                spent = time.monotonic() - start
                return f"gen.py failed, see {rel(directory / 'gen.log')}", spent

        # Verilator
        command = ["verilator"] + flags + [
            "--top-module", group.top,
            "--Mdir", directory / "obj",
            "-o", group.top,
            "-f", rel(file_list),
        ]
        if group.tb_file.name not in group.file_list.read_text():
            command.append(group.tb_file.relative_to(ROOT))
        code, _ = run_command(command, log, timeout)
        spent = time.monotonic() - start

        # C++ compile
        if code == 0:
            prefix = f"V{group.top}"
            classes = directory / "obj" / f"{prefix}_classes.mk"
            if cores and classes.is_file() and "VM_PARALLEL_BUILDS = 1" in classes.read_text():
                cores.give(held)
                held = cores.take(2)
            command = ["make", "-C", directory / "obj", "-f", f"{prefix}.mk", "-j", MAKE_JOBS]
            command += UNIT_MAKE_FLAGS if group.name != "top" else []
            code, seconds = run_command(command, log, max(1.0, timeout - spent), append=True)
            spent += seconds
    finally:
        if cores:
            cores.give(held)
    if code is None:
        return f"build timed out, see {rel(log)}", spent
    if code != 0:
        return f"build failed, see {rel(log)}", spent
    return None, spent


def coverage_file(build, group, test):
    run_name = test.name.split(".", 1)[1] if "." in test.name else "run"
    return build / group.name / f"{run_name}.dat"


def run_sim(group, test, build, seed, timeout, python=sys.executable, coverage=False):
    directory = build / group.name
    run_name = test.name.split(".", 1)[1] if "." in test.name else "run"
    test.log = directory / f"{run_name}.log"
    plusargs = list(test.plusargs)
    if not any(p.startswith("+verilator+seed+") for p in plusargs):
        plusargs.insert(0, f"+verilator+seed+{seed}")
    if coverage:
        data = coverage_file(build, group, test)
        data.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data.resolve()}")
    # Runs of one testbench go side by side, so each writes to its own folder.
    if group.name == "top" and not any(p.startswith("+outdir=") for p in plusargs):
        plusargs.append(f"+outdir={(directory / run_name).resolve()}")
    command = [directory / "obj" / group.top, "+verilator+rand+reset+2",
               f"+build_dir={directory.resolve()}"] + plusargs
    code, test.seconds = run_command(command, test.log, timeout)

    text = test.log.read_text(errors="replace").splitlines()
    passed = any(PASS_MARK in line for line in text)
    failed = [line.strip() for line in text if any(mark in line for mark in FAIL_MARKS)]
    missed = any(line.startswith(TARGET_MARK) for line in text)
    if code is None:
        fail(test, "timeout", f"timed out after {timeout} s")
    elif failed:
        fail(test, "run", failed[0][:160])

        # A run that ended normally and failed a target figure is still
        # compared, because only a run equal to the model may count as XFAIL.
        ended = not any("%Error" in line for line in text)
        if missed and ended and code == 0:
            check_run(group, test, directory / run_name, python, missed=True)
    elif code != 0:
        fail(test, "run", f"exit {code}: {last_line(test.log)[:160]}")
    elif not passed:
        fail(test, "run", f"no '{PASS_MARK}' line")
    else:
        test.status = "PASS"
        check_run(group, test, directory / run_name, python)


def check_run(group, test, run_dir, python, missed=False):
    """Compare a top-level run with the bit-accurate model through dv/tb/check.py.

    missed is set for a run whose testbench failed on a target figure. The
    test fails with kind "target" only when check.py finds the run equal to
    the model and reports target figures as its only failures, and with kind
    "check" otherwise.
    """
    checker = group.directory / "check.py"
    if group.name != "top":
        return
    if not checker.is_file():
        fail(test, "check", f"{rel(checker)} is missing")
        return
    log = run_dir.parent / f"{run_dir.name}.check.log"
    code, seconds = run_command([python, checker.relative_to(ROOT), run_dir], log, 1800)
    test.seconds += seconds
    kind, detail = check_result(code, log.read_text(errors="replace"))
    if kind == "pass" and missed:
        fail(test, "check", f"testbench missed a target figure, check.py passed: {rel(log)}")
    elif kind != "pass":
        fail(test, kind, detail)


def check_result(code, text):
    """Classify check.py's exit code and output as ("pass" | "target" | "check", detail)."""
    lines = [line.strip() for line in text.splitlines()]
    failed = [line for line in lines if "TEST FAILED" in line]
    missed = [line for line in lines if line.startswith(TARGET_MARK)]
    passed = any(PASS_MARK in line for line in lines)
    last = next((line for line in reversed(lines) if line), "")
    if code is None:
        return "check", "check.py timed out"
    if code == 0 and passed and not failed and not missed:
        return "pass", ""
    if code == CHECK_TARGET_EXIT and len(failed) == 1 and missed and not passed:
        return "target", missed[0][:160]
    if failed:
        return "check", failed[0][:160]
    if code != 0:
        return "check", f"check.py exit {code}: {last[:160]}"
    return "check", f"check.py printed no '{PASS_MARK}' line"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
class Cores:
    """Counts the cores that builds and runs hold."""

    def __init__(self, total):
        self.total = max(1, total)
        self.free = self.total
        self.condition = threading.Condition()

    def take(self, count):
        count = min(count, self.total)
        with self.condition:
            while self.free < count:
                self.condition.wait()
            self.free -= count
        return count

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/ci/test", help="build folder")
    parser.add_argument("--seed", type=int, default=1, help="Verilator seed (non-zero)")
    parser.add_argument("--python", default=sys.executable, help="Python of the project venv")
    parser.add_argument("--select", default="", help="test names or patterns, comma or space separated")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per run, s")
    parser.add_argument("--build-timeout", type=int, default=1800, help="wall-clock limit per build, s")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="cores in use at once: a split C++ compile takes two, "
                        "anything else one")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage points and write a data file per run")
    args = parser.parse_args()

    build = (ROOT / args.build) if not Path(args.build).is_absolute() else Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    patterns = [p for p in re.split(r"[,\s]+", args.select) if p]
    known = read_known_failures()

    groups = collect(args.python)
    tests = [t for g in groups for t in g.tests if selected(t.name, patterns)]
    if not tests:
        print(f"ERROR: no test matches '{args.select}'")
        return 1

    # Run times of the last run, so the longest runs start first
    last_seconds = {}
    try:
        last = json.loads((build / "results.json").read_text())
        last_seconds = {name: entry.get("seconds", 0.0) for name, entry in last.items()}
    except (OSError, ValueError):
        pass
    (build / "results.json").unlink(missing_ok=True)

    cores = Cores(args.jobs)
    lock = threading.Lock()
    start_time = time.monotonic()

    def show(text):
        with lock:
            print(text, flush=True)

    for test in tests:
        if test.error is not None:
            fail(test, "build", test.error)
            show(report_line(test, known))

    def run_one(group, test):
        held = cores.take(1)
        try:
            if group.kind == "step":
                run_step(group, test, build, args.timeout)
            else:
                run_sim(group, test, build, args.seed, args.timeout, args.python,
                        coverage=args.coverage)
        finally:
            cores.give(held)
        show(report_line(test, known))

    def build_and_run(group, pending, pool):
        error, seconds = build_sim(group, build, args.python, args.build_timeout,
                                   coverage=args.coverage, cores=cores)
        show(f"{'BUILD':6} {group.name:40} {seconds:7.1f} s  {'failed' if error else 'done'}")
        if error:
            for test in pending:
                fail(test, "build", error)
                show(report_line(test, known))
            return []
        pending = sorted(pending, key=lambda t: -last_seconds.get(t.name, 0.0))
        return [pool.submit(run_one, group, test) for test in pending]

    # Builds start largest first, and each build's runs start as soon as it is done.
    work = []
    for group in groups:
        pending = [t for t in group.tests if t in tests and t.error is None]
        if pending:
            work.append((group, pending))
    work.sort(key=lambda item: (item[0].kind != "sim", item[0].name != "top"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tests) + len(work)) as pool:
        futures = []
        for group, pending in work:
            if group.kind == "sim":
                futures.append(pool.submit(build_and_run, group, pending, pool))
            else:
                futures += [pool.submit(run_one, group, test) for test in pending]
        while futures:
            future = futures.pop(0)
            result = future.result()
            if isinstance(result, list):
                futures += result
    show(f"all runs done in {time.monotonic() - start_time:.0f} s with {cores.total} cores")

    # Summary in collection order
    passed = sum(1 for t in tests if t.status == "PASS")
    failed = len(tests) - passed
    unexpected = [t for t in tests if t.status == "FAIL" and not expected_failure(t, known)]
    xfail = sum(1 for t in tests if expected_failure(t, known))
    xpass = sum(1 for t in tests if t.status == "PASS" and t.name in known)
    names = {t.name for g in groups for t in g.tests}
    for name in sorted(set(known) - names):
        print(f"NOTE   {name} is listed in dv/known_failures.txt but no such test exists")
    for test in unexpected:
        print(report_line(test, known))

    results = {}
    for test in tests:
        entry = {"status": test.status, "kind": test.kind, "known": test.name in known,
                 "xfail": expected_failure(test, known),
                 "seconds": round(test.seconds, 1), "detail": test.detail,
                 "log": str(rel(test.log)) if test.log else ""}
        if args.coverage and test.group.kind == "sim":
            data = coverage_file(build, test.group, test)
            entry["coverage"] = str(rel(data)) if data.is_file() else ""
        results[test.name] = entry
    (build / "results.json").write_text(json.dumps(results, indent=2) + "\n")

    print(f"known failures: {xfail} XFAIL, {xpass} XPASS; unexpected failures: {len(unexpected)}")
    summary = f"{passed} passed, {failed} failed"
    (build / "summary.txt").write_text(summary + "\n")
    print(summary)
    return 1 if unexpected else 0


def expected_failure(test, known):
    """A listed test counts as XFAIL only when it equals the model and missed a target figure."""
    return test.status == "FAIL" and test.name in known and test.kind == "target"


def report_line(test, known):
    if test.status == "PASS":
        label = "XPASS" if test.name in known else "PASS"
    else:
        label = "XFAIL" if expected_failure(test, known) else "FAIL"
    line = f"{label:6} {test.name:40} {test.seconds:7.1f} s  {test.detail}"
    if test.status == "FAIL" and test.log:
        line += f"  [{rel(test.log)}]"
    if test.name in known:
        line += f"  (known: {known[test.name]})"
    return line.rstrip()


if __name__ == "__main__":
    sys.exit(main())
