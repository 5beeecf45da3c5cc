#!/usr/bin/env python3
# =============================================================================
# coverage.py : line, branch and cover-point coverage of the RTL
# =============================================================================
"""Line, branch and cover-point coverage of the RTL over every testbench run."""

import argparse
import json
import re
import shlex
import shutil
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests as runner  # noqa: E402

# the requirement's least share of line points and of branch points
LIMIT_PERCENT = 90.0
EXCLUSIONS = ROOT / "dv/coverage_exclusions.txt"
TEST_PLAN = ROOT / "doc/verification.rst"
PLAN_SECTION = "Cover Points"
COVER_LINE = re.compile(r"^cover\s+(\d+)\s+(.+?)\s*$")
# values of the plan's setting letters: iteration count, GSI or aGSI form,
# timing or bandwidth model
SETTING_VALUES = {"i": range(7), "f": range(2), "m": range(2)}

# Verilator pages of code coverage, every other page holds cover points
CODE_PAGES = ("v_line", "v_branch", "v_toggle", "v_expr")

# simulation runs as (group, test), in order
RAN = []


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Instrumented runs through run_tests.py
# -----------------------------------------------------------------------------
def data_file(build, group, test):
    return runner.coverage_file(build, group, test)


def instrument():
    """Record every simulation run that run_tests.py makes."""
    plain_run_sim = runner.run_sim

    def run_sim(group, test, *rest, **options):
        RAN.append((group, test))
        plain_run_sim(group, test, *rest, **options)

    runner.run_sim = run_sim


def run_suite(args, build):
    instrument()
    argv = ["run_tests.py", "--build", str(build), "--seed", str(args.seed),
            "--python", args.python, "--select", args.select, "--coverage",
            "--timeout", str(args.timeout), "--build-timeout", str(args.build_timeout)]
    if args.jobs:
        argv += ["--jobs", str(args.jobs)]
    saved, sys.argv = sys.argv, argv
    try:
        return runner.main()
    finally:
        sys.argv = saved


def earlier_runs(folder, select):
    """Runs of an earlier coverage build of make test, or None with the reason."""
    results_path = folder / "results.json"
    if not results_path.is_file():
        return None, f"{runner.rel(results_path)} is missing"
    stamp = results_path.stat().st_mtime
    for source in ("rtl", "dv", "scripts/run_tests.py"):
        for path in [ROOT / source] + list((ROOT / source).rglob("*")):
            if path.is_file() and path.stat().st_mtime > stamp and "__pycache__" not in path.parts:
                return None, f"{runner.rel(path)} is newer than the test results"
    results = json.loads(results_path.read_text())
    patterns = [p for p in re.split(r"[,\s]+", select) if p]
    groups = runner.collect(sys.executable)
    wanted = [t for g in groups if g.kind == "sim" for t in g.tests
              if runner.selected(t.name, patterns)]
    runs = []
    for test in wanted:
        entry = results.get(test.name)
        if entry is None:
            return None, f"{test.name} did not run"
        if entry.get("coverage") is None:
            return None, f"{test.name} ran without coverage"
        if entry["status"] != "PASS" and not entry.get("xfail"):
            return None, f"{test.name} failed"
        test.log = ROOT / entry["log"] if entry["log"] else None
        runs.append((test.group, test))
    return runs, ""


def reuse_runs(build):
    """Fill RAN from the data files and logs of an earlier run."""
    for data in sorted(build.glob("*/*.dat")):
        group = runner.Group(data.parent.name, "sim")
        name = group.name if data.stem == "run" else f"{group.name}.{data.stem}"
        test = runner.Test(name, group)
        test.log = data.with_suffix(".log")
        RAN.append((group, test))


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def read_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise CoverageError(f"{path}:{number}: unreadable coverage line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def source_name(name):
    path = Path(name)
    path = (ROOT / path).resolve() if not path.is_absolute() else path.resolve()
    return str(path.relative_to(ROOT)) if path.is_relative_to(ROOT) else str(path)


def merge_instances(points):
    """Sum each point over the instances of its module."""
    merged = {}
    for fields, count in points:
        key = (source_name(fields.get("f", "")), int(fields.get("l", 0)), int(fields.get("n", 0)),
               fields.get("t", ""), fields.get("o", ""))
        if key not in merged:
            merged[key] = {"count": 0, "span": fields.get("S", ""),
                           "page": fields.get("page", "").split("/")[0]}
        merged[key]["count"] += count
    return merged


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
class Exclusion:
    def __init__(self, file, match, reason, where):
        self.file = file
        self.text = match
        match, _, self.arm = match.partition("@")
        self.match = match
        self.reason = reason
        self.where = where
        self.points = []
        self.span = None
        if match.startswith("function:"):
            self.span = function_span(ROOT / file, match.partition(":")[2])
            if self.span is None:
                raise CoverageError(f"{where}: {file} has no function {match.partition(':')[2]}")

    def covers(self, key, lines):
        file, line = key[0], key[1]
        if file != self.file or (self.arm and key[4] != self.arm):
            return False
        if self.span is not None:
            return self.span[0] <= line <= self.span[1]
        if self.match.startswith("/") and self.match.endswith("/") and len(self.match) > 2:
            text = lines[line - 1] if 0 < line <= len(lines) else ""
            return re.search(self.match[1:-1], text) is not None
        low, _, high = self.match.partition("-")
        return int(low) <= line <= int(high or low)


def function_span(path, name):
    """First and last line of a function body, or None."""
    lines = path.read_text(errors="replace").splitlines()
    for index, line in enumerate(lines):
        if re.match(rf"\s*function\b[^;]*\b{name}\s*;", line):
            for end in range(index + 1, len(lines)):
                if re.match(r"\s*endfunction\b", lines[end]):
                    return index + 1, end + 1
    return None


def read_exclusions():
    if not EXCLUSIONS.is_file():
        raise CoverageError(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    exclusions = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        fields = shlex.split(line)
        if len(fields) < 3:
            raise CoverageError(f"{where}: needs a file, a line or /pattern/ and a reason")
        file, match, reason = fields[0], fields[1], " ".join(fields[2:])
        if not re.fullmatch(r"(\d+(-\d+)?|/.+/|function:\w+)(@\w+)?", match):
            raise CoverageError(f"{where}: {match!r} is not a line, a range, a /pattern/ "
                                "or function:name, with an optional @arm")
        if not (ROOT / file).is_file():
            raise CoverageError(f"{where}: {file} does not exist")
        exclusions.append(Exclusion(file, match, reason, where))
    return exclusions


# -----------------------------------------------------------------------------
# Test plan cover points
# -----------------------------------------------------------------------------
def read_plan():
    """Cover points of the plan's table as (name, regex, settings required)."""
    if not TEST_PLAN.is_file():
        raise CoverageError(f"{TEST_PLAN.relative_to(ROOT)} is missing")
    lines = TEST_PLAN.read_text().splitlines()
    start = next((i for i, line in enumerate(lines)
                  if re.fullmatch(rf"\d+\.\s+{PLAN_SECTION}", line.strip())), None)
    if start is None:
        raise CoverageError(f"{TEST_PLAN.relative_to(ROOT)} has no '{PLAN_SECTION}' section")
    rows = []
    row = None
    for line in lines[start + 2:]:
        if re.fullmatch(r"\d+\.\s+\S.*", line.strip()):
            break
        first = re.match(r"^\s*\* - (.*)$", line)
        cell = re.match(r"^\s+- (.*)$", line)
        if first:
            row = [first.group(1).strip()]
            rows.append(row)
        elif cell and row is not None:
            row.append(cell.group(1).strip())
        elif row is not None and line.strip() and len(row) > 0:
            row[-1] += " " + line.strip()
    if len(rows) < 2:
        raise CoverageError(f"no cover point table under '{PLAN_SECTION}'")

    plan = []
    for row in rows[1:]:
        name = row[0]
        # Single letters other than the article stand for a number.
        parts = re.split(r"(\b(?!a\b)[A-Za-z]\b)", name)
        letters = [p for p in parts if re.fullmatch(r"[A-Za-z]", p) and p != "a"]
        pattern = "".join(r"\d+" if p in letters else re.escape(p) for p in parts)
        expected = None
        settings = re.search(r"all (\d+) settings", " ".join(row[1:]))
        if settings:
            expected = expand(name, parts, letters)
            if len(expected) != int(settings.group(1)):
                raise CoverageError(f"cover point '{name}': the plan asks for {settings.group(1)} "
                                    f"settings, {len(expected)} are known")
        plan.append((name, re.compile(pattern + "$"), expected))
    return plan


def expand(name, parts, letters):
    """Every printed name of a cover point that must hit all its settings."""
    unknown = [letter for letter in letters if letter not in SETTING_VALUES]
    if unknown:
        raise CoverageError(f"cover point '{name}': no values known for {', '.join(unknown)}")
    names = [""]
    for part in parts:
        values = SETTING_VALUES[part] if part in letters else [part]
        names = [prefix + str(value) for prefix in names for value in values]
    return set(names)


def read_cover_counts(tests):
    """Cover counts printed by the top-level runs, as {name: {test: count}}."""
    counts = defaultdict(dict)
    for test in tests:
        if not test.name.startswith("top.") or test.log is None or not test.log.is_file():
            continue
        for line in test.log.read_text(errors="replace").splitlines():
            match = COVER_LINE.match(line.strip())
            if match:
                name = match.group(2)
                counts[name][test.name] = counts[name].get(test.name, 0) + int(match.group(1))
    return counts


def check_plan(plan, counts):
    rows, missed = [], []
    for name, pattern, expected in plan:
        hits = {printed: runs for printed, runs in counts.items()
                if pattern.match(printed) and sum(runs.values()) > 0}
        tests = sorted({test for runs in hits.values() for test in runs})
        total = sum(sum(runs.values()) for runs in hits.values())
        if expected is None:
            ok = bool(hits)
            detail = f"{len(hits)} variants" if len(hits) > 1 else ""
        else:
            absent = sorted(expected - set(hits))
            extra = sorted(set(hits) - expected)
            ok = not absent
            detail = f"{len(expected) - len(absent)}/{len(expected)} settings"
            if absent:
                detail += "; not hit: " + "; ".join(absent)
            if extra:
                detail += "; also: " + "; ".join(extra)
        rows.append((name, total, detail, tests, ok))
        if not ok:
            missed.append(name)
    return rows, missed


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def line_ranges(numbers):
    numbers = sorted(set(numbers))
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)


def analyse(merged, exclusions):
    sources = {}
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0, "missed": []})
    user = []
    errors = []
    for key, point in sorted(merged.items()):
        file, line, _, kind, comment = key
        if point["page"] not in CODE_PAGES:
            user.append((key, point))
            continue
        if not file.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if file not in sources:
            sources[file] = (ROOT / file).read_text(errors="replace").splitlines()
        excluded = [e for e in exclusions if e.covers(key, sources[file])]
        entry = files[file]
        if excluded:
            entry["excluded"] += 1
            for exclusion in excluded:
                exclusion.points.append((key, point["count"]))
            if point["count"] > 0:
                errors.append(f"{file}:{line} ({kind} {comment}) is excluded by "
                              f"{excluded[0].where} but was hit {point['count']} times")
            continue
        entry[kind][1] += 1
        if point["count"] > 0:
            entry[kind][0] += 1
        else:
            entry["missed"].append((line, kind, comment, point["span"]))
    for exclusion in exclusions:
        if not exclusion.points:
            errors.append(f"{exclusion.where}: matches no coverage point")
    return files, user, errors


def write_report(build, files, user, plan_rows, exclusions, limit):
    def figures(pair):
        return f"{percent(*pair):6.1f}% {pair[0]:>4}/{pair[1]:<4}"

    lines = ["Line and branch coverage of rtl/, every test merged", "",
             f"{'file':28} {'lines':>15} {'branches':>15} {'excluded':>9}", "-" * 70]
    totals = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    counted = {f: e for f, e in files.items() if f.endswith(".v")}
    for file, entry in sorted(counted.items()):
        for kind in ("line", "branch"):
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        totals["excluded"] += entry["excluded"]
        lines.append(f"{Path(file).name:28} {figures(entry['line'])}{figures(entry['branch'])}"
                     f"{entry['excluded']:>9}")
    lines += ["-" * 70,
              f"{'total':28} {figures(totals['line'])}{figures(totals['branch'])}"
              f"{totals['excluded']:>9}",
              f"limit {limit:.0f}% of lines and of branches", ""]

    # Files outside the totals
    pointless = sorted(str(path.relative_to(ROOT)) for path in ROOT.glob("rtl/*.v")
                       if str(path.relative_to(ROOT)) not in files)
    if pointless:
        lines.append("no point in the data (no procedural block, or never built): "
                     + ", ".join(Path(name).name for name in pointless))
    for file, entry in sorted(files.items()):
        if file not in counted:
            lines.append(f"not counted: {file}, lines {figures(entry['line']).strip()}, "
                         f"branches {figures(entry['branch']).strip()}")
    lines.append("")

    lines.append("Test plan cover points")
    for name, total, detail, tests, ok in plan_rows:
        shown = ", ".join(t.split(".", 1)[1] for t in tests) if len(tests) < 6 else \
            f"{len(tests)} tests"
        shown = "; ".join(item for item in (detail, shown or "no test") if item)
        lines.append(f"  {'hit ' if ok else 'MISS'} {total:>8}  {name} ({shown})")
    lines.append("")
    lines.append("SVA and covergroup cover points")
    if not user:
        lines.append("  none in the build")
    for key, point in user:
        lines.append(f"  {'hit ' if point['count'] else 'MISS'} {point['count']:>8}  "
                     f"{key[0]}:{key[1]} {key[4]}")
    lines.append("")
    lines.append("Exclusions")
    for exclusion in exclusions:
        count = len(exclusion.points)
        lines.append(f"  {exclusion.file} {exclusion.text}: {count} point{'s' * (count != 1)}, "
                     f"{exclusion.reason}")
    (build / "report.txt").write_text("\n".join(lines) + "\n")

    missed = ["Points never hit, by file (line, kind, Verilator comment, source lines)"]
    for file, entry in sorted(files.items()):
        if not entry["missed"]:
            continue
        missed.append("")
        missed.append(f"{file}: lines {line_ranges(l for l, _, _, _ in entry['missed'])}")
        for line, kind, comment, span in entry["missed"]:
            missed.append(f"  {line:5} {kind:6} {comment:10} {span}")
    (build / "uncovered.txt").write_text("\n".join(missed) + "\n")
    return totals, lines


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default="build/coverage", help="build folder")
    parser.add_argument("--seed", type=int, default=1, help="Verilator seed (non-zero)")
    parser.add_argument("--python", default=sys.executable, help="Python of the project venv")
    parser.add_argument("--select", default="mk_* top", help="tests to run, as in run_tests.py")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per run, s")
    parser.add_argument("--build-timeout", type=int, default=3600,
                        help="wall-clock limit per build, s")
    parser.add_argument("--jobs", type=int, default=0,
                        help="builds side by side, passed to run_tests.py when given")
    parser.add_argument("--no-run", action="store_true",
                        help="report from the data of the last run without running anything")
    parser.add_argument("--from", dest="reuse", default="",
                        help="build folder of a make test coverage run to take the runs from")
    args = parser.parse_args()

    start = time.monotonic()
    build = Path(args.build)
    build = build if build.is_absolute() else ROOT / build
    build.mkdir(parents=True, exist_ok=True)
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"ERROR: {tool} not found on PATH")
            return 1

    problems = []
    try:
        exclusions = read_exclusions()
        plan = read_plan()
    except CoverageError as exc:
        print(f"ERROR: {exc}")
        return 1

    # Runs
    runs, reason = None, ""
    data_root = build
    if args.reuse:
        folder = Path(args.reuse)
        folder = folder if folder.is_absolute() else ROOT / folder
        runs, reason = earlier_runs(folder, args.select)
    if runs is not None:
        RAN.extend(runs)
        data_root = folder
        print(f"the {len(runs)} runs of {runner.rel(folder)} are taken, none is run again")
    elif args.no_run:
        reuse_runs(build)
        print("NOTE: --no-run, so the figures come from an earlier run and no test was run now")
    else:
        if args.reuse:
            print(f"the runs of {args.reuse} cannot be taken ({reason}), so they run now")
        for old in build.glob("*/*.dat"):
            old.unlink()
        if run_suite(args, build) != 0:
            problems.append("tests failed, see the lines above")
    if not RAN:
        print("ERROR: no simulation ran")
        return 1

    # Merge
    data = []
    for group, test in RAN:
        path = data_file(data_root, group, test)
        if path.is_file():
            data.append(path)
        else:
            problems.append(f"{test.name} wrote no coverage data ({path.relative_to(ROOT)})")
    if not data:
        print("ERROR: no coverage data was written")
        return 1
    merged_file = build / "merged.dat"
    code, _ = runner.run_command(["verilator_coverage", "--write", merged_file] + data,
                                 build / "merge.log", args.timeout)
    if code != 0:
        print(f"ERROR: verilator_coverage --write failed, see {runner.rel(build / 'merge.log')}")
        return 1
    annotated = build / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    code, _ = runner.run_command(["verilator_coverage", "--annotate", annotated,
                                  "--annotate-min", "1", merged_file],
                                 build / "annotate.log", args.timeout)
    if code != 0:
        problems.append("verilator_coverage --annotate failed, see "
                        f"{runner.rel(build / 'annotate.log')}")

    # Figures
    try:
        merged = merge_instances(read_points(merged_file))
    except CoverageError as exc:
        print(f"ERROR: {exc}")
        return 1
    files, user, errors = analyse(merged, exclusions)
    problems += errors
    if not files:
        problems.append("the coverage data holds no rtl/ points")
    plan_rows, missed = check_plan(plan, read_cover_counts([test for _, test in RAN]))
    totals, lines = write_report(build, files, user, plan_rows, exclusions, LIMIT_PERCENT)
    print("\n".join(lines))

    for kind in ("line", "branch"):
        figure = percent(*totals[kind])
        if figure < LIMIT_PERCENT:
            problems.append(f"{kind} coverage {figure:.1f}% is below {LIMIT_PERCENT:.0f}%")
    for name in missed:
        problems.append(f"test plan cover point not hit: {name}")
    for key, point in user:
        if point["count"] == 0:
            problems.append(f"cover point not hit: {key[0]}:{key[1]} {key[4]}")

    print(f"report: {runner.rel(build / 'report.txt')}, "
          f"points never hit: {runner.rel(build / 'uncovered.txt')}, "
          f"annotated sources: {runner.rel(annotated)}")
    print(f"coverage run took {time.monotonic() - start:.0f} s")
    for problem in problems:
        print(f"ERROR: {problem}")
    print("COVERAGE FAILED" if problems else "COVERAGE PASSED")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
