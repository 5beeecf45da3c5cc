#!/usr/bin/env python3
# =============================================================================
# pnr_table.py : per-run layout table from the flow reports
# =============================================================================
"""Collect the figures of every layout run of make pnr into one table.

Each argument is NAME=FOLDER, where FOLDER is the WORK_HOME of one flow run.
A run passes when every net is routed, the router leaves no DRC violation,
setup slack at the slow corner and hold slack at the fast corner are not
negative, and the final SDC holds a minimum and a maximum delay on every port
other than the clock, each taken from a register clock pin of the run rather
than the ideal edge. A missing report or field fails the run. The table is
written as text, and beside it as a reStructuredText list-table (.rst) and a
Markdown table (.md).
"""

import argparse
import json
import re
import sys
from pathlib import Path

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB")
PORT = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?([^\s;]+)\s*;")
DELAY = re.compile(r"^set_(input|output)_delay\s.*\[get_ports \{([^}]+)\}\]")
SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+[\d.Ee+]+\s+cells$")
TOP_PARAMS = re.compile(r"^\s*(?:export\s+)?VERILOG_TOP_PARAMS\s*:?=\s*(.*)$")
SHARE_FIELD = re.compile(r"^\s*(PNR_UNIT|PNR_UNIT_CELLS|PNR_COPIES)\s*:?=\s*(\S+)\s*$")
STEP_LOG = re.compile(r"^[1-6]_.*\.log$")


class Missing(Exception):
    pass


def flow_file(folder, kind, name):
    """One file of the run, found under logs/, reports/ or results/."""
    matches = sorted(folder.glob(f"{kind}/*/*/base/{name}"))
    if len(matches) != 1:
        raise Missing(f"{kind}/{name} missing")
    return matches[0]


def metric(metrics, key):
    if key not in metrics:
        raise Missing(f"metric {key} missing")
    return metrics[key]


def corner_report(path):
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition("  ")
        fields[key.strip()] = value.strip()
    needed = ["design", "routed", "setup WC worst slack", "setup WC failing",
              "hold BC worst slack", "hold BC failing"]
    for key in needed:
        if key not in fields:
            raise Missing(f"{path.name}: {key} missing")
    return fields


def corner_figure(corners, key):
    """Slack of a corner that fails no run, None where not reported."""
    return float(corners[key].split()[0]) if key in corners else None


def port_bits(netlist, design):
    """Port bit names of the top module of the final netlist."""
    bits, inside = {}, False
    for line in netlist.read_text().splitlines():
        if line.startswith("module "):
            inside = line.split()[1].split("(")[0] == design
            continue
        if inside and line.startswith("endmodule"):
            break
        match = PORT.match(line) if inside else None
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                bits[name] = direction
            else:
                for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    bits[f"{name}[{index}]"] = direction
    if not bits:
        raise Missing(f"{netlist.name}: ports of {design} missing")
    return bits


def unconstrained_ports(sdc, bits):
    """Ports without both a minimum and a maximum delay in the final SDC."""
    clocks = set(re.findall(r"create_clock .*\[get_ports \{([^}]+)\}\]", sdc.read_text()))
    seen = {}
    for line in sdc.read_text().splitlines():
        match = DELAY.match(line)
        if match:
            direction, names = match.groups()
            words = line.split()
            bounds = [bound for bound in ("-min", "-max") if bound in words] or ["-min", "-max"]
            for name in names.split():
                seen.setdefault((direction, name), set()).update(bounds)
    return [name for name, direction in bits.items()
            if name not in clocks and seen.get((direction, name), set()) != {"-min", "-max"}]


def ideal_edge_ports(sdc):
    """Ports whose delay counts from the ideal clock edge, not a register clock pin."""
    ports = set()
    for line in sdc.read_text().splitlines():
        match = DELAY.match(line)
        if match and "-reference_pin" not in line.split():
            ports.update(match.group(2).split())
    return sorted(ports)


def run_time(folder):
    seconds, memory, count = 0.0, 0, 0
    for log in sorted(folder.glob("logs/*/*/base/*.log")):
        if not STEP_LOG.match(log.name):
            continue
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line)
            if match:
                hours, minutes, secs, peak = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                memory = max(memory, int(peak) // 1024)
                count += 1
    if count == 0:
        raise Missing("elapsed time missing from the step logs")
    return seconds, memory


def configuration(name, design, configs):
    """Parameters, unit and copies per unit of a run.

    A run without a config of syn/pnr is a whole unit. A config names its
    unit, the unit's cells after make synth and the copies of the module in
    the unit (PNR_UNIT, PNR_UNIT_CELLS, PNR_COPIES).
    """
    config = configs / f"{name}.mk"
    if not config.is_file():
        return {"params": "", "unit": design, "unit cells": None, "copies": 1}
    text = config.read_text().replace("\\\n", " ")
    fields, params = {}, ""
    for line in text.splitlines():
        match = TOP_PARAMS.match(line)
        if match:
            words = re.sub(r"\$\((\w+)\)", r"\1", match.group(1)).split()
            params = " ".join(f"{key}={value}" for key, value in zip(words[::2], words[1::2]))
        match = SHARE_FIELD.match(line)
        if match:
            fields[match.group(1)] = match.group(2)
    for key in ("PNR_UNIT", "PNR_UNIT_CELLS", "PNR_COPIES"):
        if key not in fields:
            raise Missing(f"{config.name}: {key} missing")
    return {"params": params, "unit": fields["PNR_UNIT"],
            "unit cells": int(fields["PNR_UNIT_CELLS"]), "copies": int(fields["PNR_COPIES"])}


def describe(design, figures, markup=""):
    """What the run is, in words."""
    run = figures["run"]
    if run["unit cells"] is None or (design == run["unit"] and not run["params"]):
        return "whole unit"
    share = 100.0 * figures["synth"] / run["unit cells"]
    kind = "reduced unit" if design == run["unit"] else f"{markup}{design}{markup}"
    copies = f", 1 of {run['copies']}" if run["copies"] > 1 else ""
    text = f"{kind}{copies}, {share:.1f} % of {run['unit cells']:,} cells"
    return text + (f", {run['params']}" if run["params"] else "")


def check_order(paths):
    """A report older than the step before it is left from an earlier run."""
    for earlier, later in zip(paths, paths[1:]):
        if later.stat().st_mtime < earlier.stat().st_mtime:
            raise Missing(f"{later.name} older than {earlier.name}, left from an earlier run")


def row(name, folder, configs):
    check_order([flow_file(folder, "reports", "synth_stat.txt"),
                 flow_file(folder, "logs", "5_2_route.json"),
                 flow_file(folder, "logs", "6_report.json"),
                 flow_file(folder, "reports", "7_corner_slack.rpt")])
    corners = corner_report(flow_file(folder, "reports", "7_corner_slack.rpt"))
    design = corners["design"]
    metrics = json.loads(flow_file(folder, "logs", "6_report.json").read_text())
    route = json.loads(flow_file(folder, "logs", "5_2_route.json").read_text())
    synth = None
    for line in flow_file(folder, "reports", "synth_stat.txt").read_text().splitlines():
        match = SYNTH_CELLS.match(line)
        if match:
            synth = int(match.group(1))
    if synth is None:
        raise Missing("synth_stat.txt: cell count missing")
    bits = port_bits(flow_file(folder, "results", "6_final.v"), design)
    final_sdc = flow_file(folder, "results", "6_final.sdc")
    loose = unconstrained_ports(final_sdc, bits)
    ideal = ideal_edge_ports(final_sdc)
    seconds, memory = run_time(folder)

    figures = {
        "run": configuration(name, design, configs),
        "synth": synth,
        "cells": int(metric(metrics, "finish__design__instance__count__stdcell")),
        "macros": int(metric(metrics, "finish__design__instance__count__macros")),
        "area": float(metric(metrics, "finish__design__instance__area")),
        "util": 100.0 * float(metric(metrics, "finish__design__instance__utilization")),
        "setup": float(corners["setup WC worst slack"].split()[0]),
        "hold": float(corners["hold BC worst slack"].split()[0]),
        "setup BC": corner_figure(corners, "setup BC worst slack"),
        "hold WC": corner_figure(corners, "hold WC worst slack"),
        "drc": int(metric(route, "detailedroute__route__drc_errors")),
        "time": seconds,
        "memory": memory,
    }
    misses = []
    if corners["routed"] != "yes":
        misses.append("unrouted nets")
    if figures["drc"] != 0:
        misses.append("DRC")
    if int(corners["setup WC failing"]) or figures["setup"] < 0:
        misses.append(f"setup ({corners['setup WC failing']} endpoints)")
    if int(corners["hold BC failing"]) or figures["hold"] < 0:
        misses.append(f"hold ({corners['hold BC failing']} endpoints)")
    if loose:
        misses.append(f"{len(loose)} ports without min and max delay ({loose[0]})")
    if ideal:
        misses.append(f"{len(ideal)} ports timed from the ideal clock edge ({ideal[0]})")
    figures["result"] = "met" if not misses else "missed: " + ", ".join(misses)
    figures["design"] = design
    figures["unit"] = figures["run"]["unit"]
    return figures


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------
HEADINGS = ["Run", "Unit", "Laid out", "Cells after synthesis", "Cells", "Setup slack, WC",
            "Hold slack, BC", "Setup slack, BC", "Hold slack, WC", "DRC", "Time and peak memory",
            "Result"]


def slack_text(slack):
    return "not reported" if slack is None else f"{slack:+.1f} ps"


def spoken_time(seconds):
    hours, rest = divmod(int(seconds), 3600)
    return f"{hours} h {rest // 60} min" if hours else f"{rest // 60} min"


def table_columns(figures, markup):
    return [
        f"{markup}{figures['name']}{markup}",
        f"{markup}{figures['unit']}{markup}",
        describe(figures["design"], figures, markup),
        f"{figures['synth']:,}",
        f"{figures['cells']:,}",
        f"{figures['setup']:+.1f} ps",
        f"{figures['hold']:+.1f} ps",
        slack_text(figures["setup BC"]),
        slack_text(figures["hold WC"]),
        f"{figures['drc']}",
        f"{spoken_time(figures['time'])}, {figures['memory'] / 1024:.1f} GB",
        figures["result"],
    ]


def rst_table(rows):
    lines = [".. list-table:: Layout per run, clock 1875 ps", "   :header-rows: 1", ""]
    for columns in [HEADINGS] + [table_columns(figures, "``") for figures in rows]:
        lines.append(f"   * - {columns[0]}")
        lines += [f"     - {column}" for column in columns[1:]]
    return "\n".join(lines) + "\n"


def markdown_table(rows):
    lines = ["| " + " | ".join(HEADINGS) + " |", "|" + "---|" * len(HEADINGS)]
    lines += ["| " + " | ".join(table_columns(figures, "`")) + " |" for figures in rows]
    return "\n".join(lines) + "\n"


def optional(slack):
    return "-" if slack is None else f"{slack:.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="table file, .rst and .md are written beside it")
    parser.add_argument("--configs", default="syn/pnr", help="folder of the run configs")
    parser.add_argument("runs", nargs="+", help="NAME=FOLDER")
    args = parser.parse_args()

    header = (f"{'run':20} {'unit':14} {'synth':>7} {'cells':>7} {'macros':>6} {'area um2':>8} "
              f"{'util %':>6} {'WC setup':>9} {'BC hold':>8} {'BC setup':>9} {'WC hold':>8} {'DRC':>4} {'time':>6} {'peak GB':>7}  "
              f"{'result':20}  laid out")
    lines = ["Layout per run, clock 1875 ps, slack in ps after routing with extracted "
             "parasitics, time in h:min", "", header, "-" * len(header)]
    status, complete = 0, []
    for item in args.runs:
        name, _, folder = item.partition("=")
        try:
            figures = row(name, Path(folder), Path(args.configs))
        except (Missing, OSError, ValueError) as error:
            lines.append(f"{name:20} not complete: {error} in {folder}")
            print(f"ERROR: {name}: {error} in {folder}")
            status = 1
            continue
        if figures["result"] != "met":
            print(f"ERROR: {name}: {figures['result']}")
            status = 1
        figures["name"] = name
        complete.append(figures)
        hours, rest = divmod(int(figures["time"]), 3600)
        lines.append(f"{name:20} {figures['unit']:14} {figures['synth']:>7} {figures['cells']:>7} "
                     f"{figures['macros']:>6} {figures['area']:>8.0f} {figures['util']:>6.1f} "
                     f"{figures['setup']:>9.1f} {figures['hold']:>8.1f} "
                     f"{optional(figures['setup BC']):>9} {optional(figures['hold WC']):>8} "
                     f"{figures['drc']:>4} "
                     f"{hours:>3}:{rest // 60:02d} {figures['memory'] / 1024:>7.1f}  "
                     f"{figures['result']:20}  {describe(figures['design'], figures)}")
    lines += ["", "synth: cells after synthesis; cells: standard cells of the final layout, "
              "buffers and tap cells included, filler cells not; peak: largest step; laid out: "
              "the module of a unit and the share of the unit's cells after synthesis"]
    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text("\n".join(lines) + "\n")
    out.with_suffix(".rst").write_text(rst_table(complete))
    out.with_suffix(".md").write_text(markdown_table(complete))
    return status


if __name__ == "__main__":
    sys.exit(main())
