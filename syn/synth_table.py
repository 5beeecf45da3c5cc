#!/usr/bin/env python3
# =============================================================================
# synth_table.py : per-unit synthesis and timing table
# =============================================================================
"""Collect the figures of every unit run of make synth into one table.

Each argument is NAME=FOLDER, where FOLDER is the flow work folder of a run
with the setup report of the slow corner (setup_WC.txt), the hold report of
the fast corner (hold_BC.txt), their /usr/bin/time files, the RTL state
(rtl_state.txt), the flow logs and the synth_stat report. The table is
written as text, as a reStructuredText list-table and as a Markdown table.
A unit with any figure missing fails the table.
"""

import argparse
import re
import sys
from pathlib import Path

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
TIME_FILE = re.compile(r"^([\d.]+) s (\d+) KB$", re.MULTILINE)
FLOW_LOGS = ("1_1_yosys_canonicalize.log", "1_2_yosys.log")
REPORTS = ("setup_WC.txt", "hold_BC.txt")
REPORT_FIELDS = ("cells", "worst slack", "failing endpoints", "worst path start", "worst path end")
STATE_FIELDS = ("digest", "taken")


class Missing(Exception):
    pass


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def read_report(path):
    """Header fields of a sta.tcl report."""
    if not path.is_file():
        raise Missing(f"{path} is missing")
    fields = {}
    for line in path.read_text(errors="replace").splitlines():
        if not line.strip():
            break
        key, _, value = line.partition("  ")
        fields[key.strip()] = value.strip()
    absent = [field for field in REPORT_FIELDS if field not in fields]
    if absent:
        raise Missing(f"{path} has no {', '.join(absent)}")
    for field, pattern in (("worst slack", r"-?\d+\.\d+ ps"), ("cells", r"\d+"),
                           ("failing endpoints", r"\d+")):
        if not re.fullmatch(pattern, fields[field]):
            raise Missing(f"{path} has no number for {field} ({fields[field]!r})")
    return fields


def read_time(path):
    """Seconds and peak memory (KB) of a /usr/bin/time file."""
    if not path.is_file():
        raise Missing(f"{path} is missing")
    text = path.read_text(errors="replace")
    if "exited with non-zero status" in text or "terminated by signal" in text:
        raise Missing(f"{path} records a failed command")
    match = TIME_FILE.search(text)
    if not match:
        raise Missing(f"{path} has no time and memory line")
    return float(match.group(1)), int(match.group(2))


def one_file(folder, pattern):
    found = sorted(folder.glob(pattern))
    if len(found) != 1:
        raise Missing(f"{len(found)} files match {folder}/{pattern}, one is needed")
    return found[0]


def flow_synthesis(folder):
    """Seconds and peak memory (KB) of the synthesis steps in the flow logs."""
    seconds, memory = 0.0, 0
    for name in FLOW_LOGS:
        log = one_file(folder, f"logs/*/*/*/{name}")
        matches = [ELAPSED.search(line) for line in log.read_text(errors="replace").splitlines()]
        matches = [match for match in matches if match]
        if not matches:
            raise Missing(f"{log} has no elapsed time line")
        for match in matches:
            hours, minutes, secs, peak = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            memory = max(memory, int(peak))
    return seconds, memory


def synth_area(folder):
    """Cell area of the top module in the flow's synth_stat report."""
    stat = one_file(folder, "reports/*/*/*/synth_stat.txt")
    top = stat.parent.parent.name
    text = stat.read_text(errors="replace")
    for label in ("top module", "module"):
        match = re.search(rf"Chip area for {label} '\\{re.escape(top)}': ([\d.]+)", text)
        if match:
            return float(match.group(1))
    # Yosys prints no area for a top whose cells are all black-box units, as
    # the glue of mk_top is when it holds instances and wires only.
    section = text.split(f"=== {top} ===", 1)
    if len(section) == 2:
        body = section[1].split("===", 1)[0]
        listed = re.search(r"^\s+\d+ cells\n((?:\s+\d+\s+\S+\n)+)", body, re.MULTILINE)
        cells = re.findall(r"\d+\s+(\S+)", listed.group(1)) if listed else []
        if cells and all(name.startswith("mk_") for name in cells):
            return 0.0
    raise Missing(f"{stat} has no chip area of {top}")


def read_state(folder):
    path = folder / "rtl_state.txt"
    if not path.is_file():
        raise Missing(f"{path} is missing")
    state = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        state[key] = value.strip()
    absent = [field for field in STATE_FIELDS if field not in state]
    if absent:
        raise Missing(f"{path} has no {', '.join(absent)}")
    return state


def read_unit(name, folder):
    setup = read_report(folder / REPORTS[0])
    hold = read_report(folder / REPORTS[1])
    synth_seconds, synth_memory = flow_synthesis(folder)
    sta_seconds, sta_memory = 0.0, 0
    for report in sorted(set(REPORTS) | {path.name[:-5] for path in folder.glob("*.txt.time")}):
        seconds, memory = read_time(folder / f"{report}.time")
        sta_seconds += seconds
        sta_memory = max(sta_memory, memory)
    return {
        "name": name,
        "cells": int(setup["cells"]),
        "area": synth_area(folder),
        "setup": float(setup["worst slack"].split()[0]),
        "setup failing": int(setup["failing endpoints"]),
        "hold": float(hold["worst slack"].split()[0]),
        "hold failing": int(hold["failing endpoints"]),
        "synth seconds": synth_seconds,
        "synth memory": synth_memory,
        "sta seconds": sta_seconds,
        "sta memory": sta_memory,
        "state": read_state(folder),
        "path": f"{setup['worst path start']} -> {setup['worst path end']}",
    }


# -----------------------------------------------------------------------------
# Formats
# -----------------------------------------------------------------------------
def clock(seconds):
    return f"{int(seconds // 60)}:{int(seconds % 60):02d}"


def spoken_time(seconds):
    return f"{int(seconds // 60)} min {int(seconds % 60)} s"


def gigabytes(kilobytes):
    return f"{kilobytes / 1048576:.1f} GB"


def slack_text(slack, failing):
    text = f"{slack:+.1f} ps"
    return f"{text} ({failing} failing)" if failing else text


def taken(state):
    text = state["taken"][11:16] if len(state["taken"]) >= 16 else state["taken"]
    return text + (", reused as found" if "reused" in state else "")


def unit_label(name, markup):
    if name == "glue":
        return f"glue of {markup}mk_top{markup}"
    return f"{markup}{name}{markup}"


def table_columns(row, markup):
    return [
        unit_label(row["name"], markup),
        f"{row['cells']:,}",
        f"{row['area']:,.0f}",
        slack_text(row["setup"], row["setup failing"]),
        slack_text(row["hold"], row["hold failing"]),
        f"{spoken_time(row['synth seconds'])}, {gigabytes(row['synth memory'])}",
        f"{spoken_time(row['sta seconds'])}, {gigabytes(row['sta memory'])}",
        taken(row["state"]),
    ]


HEADINGS = ["Unit", "Cells", "Area (um2)", "Setup slack, WC", "Hold slack, BC",
            "Synthesis time and peak memory", "Timing time and peak memory", "RTL taken (UTC)"]


def text_table(rows, problems, steps):
    header = (f"{'unit':16} {'cells':>9} {'area/um2':>10} {'WC setup':>9} {'fail':>5} "
              f"{'BC hold':>8} {'fail':>5} {'synth':>7} {'peak':>6} {'sta':>6} {'peak':>6}  "
              f"{'RTL state':34}  worst setup path")
    lines = ["Synthesis and timing per unit, clock 1875 ps, slack in ps, times in min:s, "
             "peak memory in MB", "", header, "-" * len(header)]
    for row in rows:
        if isinstance(row, str):
            lines.append(f"{row:16} missing: {problems[row]}")
            continue
        state = row["state"]
        rtl = (f"{state.get('commit', '?')} +{state.get('changed', '?').split()[0]} "
               f"{state['digest']} {taken(state)}")
        lines.append(f"{row['name']:16} {row['cells']:>9} {row['area']:>10.1f} {row['setup']:>9.1f} "
                     f"{row['setup failing']:>5} {row['hold']:>8.1f} {row['hold failing']:>5} "
                     f"{clock(row['synth seconds']):>7} {row['synth memory'] // 1024:>6} "
                     f"{clock(row['sta seconds']):>6} {row['sta memory'] // 1024:>6}  "
                     f"{rtl:34}  {row['path']}")
    lines += ["", "RTL state: commit, changed files against it, digest of the sources and flow "
              "settings, time taken (UTC)",
              "synth: flow synthesis steps from the flow logs; sta: every timing run of the "
              "unit from /usr/bin/time"]
    if steps:
        lines += ["", "Steps of make synth, wall clock and peak memory of the largest process "
                  "from /usr/bin/time", ""]
        for step, value in steps:
            if value is None:
                lines.append(f"  {step:16} missing")
            else:
                lines.append(f"  {step:16} {clock(value[0]):>8} {value[1] // 1024:>7} MB")
    return "\n".join(lines) + "\n"


def rst_table(rows):
    lines = [".. list-table:: Synthesis and timing per unit, clock 1875 ps", "   :header-rows: 1", ""]
    for cells in [HEADINGS] + [table_columns(row, "``") for row in rows]:
        lines.append(f"   * - {cells[0]}")
        lines += [f"     - {cell}" for cell in cells[1:]]
    return "\n".join(lines) + "\n"


def markdown_table(rows):
    lines = ["| " + " | ".join(HEADINGS) + " |", "|---|" + "---:|" * 6 + "---|"]
    for row in rows:
        lines.append("| " + " | ".join(table_columns(row, "`")) + " |")
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def step_names(name):
    return ["stage", "stage-sta", "stage-hold"] if name == "mk_gsi_stage" else [name]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True,
                        help="table file name without suffix, .txt, .rst and .md are written")
    parser.add_argument("--steps", help="log folder of make synth with one <step>.time per step")
    parser.add_argument("units", nargs="+", help="NAME=FOLDER")
    args = parser.parse_args()

    rows, problems = [], {}
    for item in args.units:
        name, separator, folder = item.partition("=")
        if not separator or not folder:
            parser.error(f"{item} is not NAME=FOLDER")
        try:
            rows.append(read_unit(name, Path(folder)))
        except Missing as problem:
            rows.append(name)
            problems[name] = str(problem)

    steps = []
    if args.steps:
        for item in args.units:
            for step in step_names(item.partition("=")[0]):
                try:
                    steps.append((step, read_time(Path(args.steps) / f"{step}.time")))
                except Missing as problem:
                    steps.append((step, None))
                    problems[f"step {step}"] = str(problem)

    complete = [row for row in rows if not isinstance(row, str)]
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.with_name(out.name + ".txt").write_text(text_table(rows, problems, steps))
    out.with_name(out.name + ".rst").write_text(rst_table(complete))
    out.with_name(out.name + ".md").write_text(markdown_table(complete))
    for name, problem in problems.items():
        print(f"ERROR: {name}: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
