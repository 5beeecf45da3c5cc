#!/usr/bin/env python3
# =============================================================================
# synth_table.py : per-unit synthesis and timing table
# =============================================================================
"""Collect the figures of every unit run of make synth into one table.

Each argument is NAME=FOLDER, where FOLDER holds the setup report of the slow
corner (setup_WC.txt), the hold report of the fast corner (hold_BC.txt), the
RTL state of the run (rtl_state.txt) and the flow logs under logs/. A unit
whose figures are missing is listed as not run and fails the table.
"""

import argparse
import re
import sys
from pathlib import Path

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")


def read_report(path):
    """Header lines of a sta.tcl report as a dict, or None."""
    if not path.is_file():
        return None
    fields = {}
    for line in path.read_text(errors="replace").splitlines():
        if not line.strip():
            break
        key, _, value = line.partition("  ")
        fields[key.strip()] = value.strip()
    return fields


def slack(fields):
    if fields is None or "worst slack" not in fields:
        return None
    return fields["worst slack"].replace(" ps", "")


def flow_time(folder):
    """Seconds and peak memory (MB) of the synthesis steps in the flow logs."""
    seconds, memory, found = 0.0, 0, False
    for log in sorted(folder.glob("logs/*/*/*/1_*.log")):
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line)
            if match:
                hours, minutes, secs, peak = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                memory = max(memory, int(peak) // 1024)
                found = True
    return (seconds, memory) if found else (None, None)


def sta_time(folder):
    seconds, memory = 0.0, 0
    for path in folder.glob("*.txt.time"):
        match = re.search(r"([\d.]+) s (\d+) KB", path.read_text())
        if match:
            seconds += float(match.group(1))
            memory = max(memory, int(match.group(2)) // 1024)
    return seconds, memory


def minutes(seconds):
    if seconds is None:
        return "-"
    return f"{int(seconds // 60)}:{int(seconds % 60):02d}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="table file")
    parser.add_argument("units", nargs="+", help="NAME=FOLDER")
    args = parser.parse_args()

    header = (f"{'unit':16} {'cells':>9} {'WC setup':>10} {'fail':>6} {'BC hold':>9} {'fail':>6} "
              f"{'synth':>7} {'peak':>7} {'sta':>6}  {'RTL state':34}  worst setup path")
    lines = ["Synthesis and timing per unit, clock 1875 ps, slack in ps, times in min:s, "
             "peak memory in MB", "", header, "-" * len(header)]
    missing = []
    for item in args.units:
        name, _, folder = item.partition("=")
        folder = Path(folder)
        setup = read_report(folder / "setup_WC.txt")
        hold = read_report(folder / "hold_BC.txt")
        if setup is None or hold is None:
            missing.append(name)
            lines.append(f"{name:16} not run (no report in {folder})")
            continue
        seconds, memory = flow_time(folder)
        sta_seconds, sta_memory = sta_time(folder)
        state = {}
        state_path = folder / "rtl_state.txt"
        if state_path.is_file():
            for line in state_path.read_text().splitlines():
                key, _, value = line.partition(" ")
                state[key] = value.strip()
        rtl = (f"{state.get('commit', '?')} +{state.get('changed', '?').split()[0]} "
               f"{state.get('digest', '?')} {state.get('taken', '?')[11:16]}")
        path = f"{setup.get('worst path start', '?')} -> {setup.get('worst path end', '?')}"
        peak = max(memory or 0, sta_memory)
        lines.append(f"{name:16} {setup.get('cells', '?'):>9} {slack(setup):>10} "
                     f"{setup.get('failing endpoints', '?'):>6} {slack(hold):>9} "
                     f"{hold.get('failing endpoints', '?'):>6} {minutes(seconds):>7} {peak:>7} "
                     f"{minutes(sta_seconds):>6}  {rtl:34}  {path}")
    lines += ["", "RTL state: commit, changed files against it, digest of the sources, "
              "time taken (UTC)", "synth: flow synthesis steps; peak: largest of synthesis "
              "and timing; sta: both corners"]
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")
    for name in missing:
        print(f"ERROR: {name} has no timing reports")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
