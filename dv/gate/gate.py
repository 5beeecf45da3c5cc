#!/usr/bin/env python3
# =============================================================================
# gate.py : gate-level top-level runs and X-start reset check
# =============================================================================
"""Run mk_top with synthesized netlists in place of RTL units.

sim    Verilator, tb_top with unit netlists in place of their RTL, each
       top-level test compared beat for beat with the bit-accurate model by
       dv/tb/check.py.
reset  Icarus, each unit netlist alone from X, every flop and macro word
       unknown. The outputs named in dv/gate/reset_ports.txt must be known
       in every cycle after reset.
break  the reset check on a scratch copy of a netlist with the reset of one
       flop taken out, which must fail.
"""

import argparse
import hashlib
import json
import os
import re
import shlex
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "syn"))
import boundary  # noqa: E402
import run_tests as runner  # noqa: E402

TOP_FILES = ROOT / "dv/tb/files.f"
RESET_BENCH = ROOT / "dv/gate/tb_gate_reset.v"
PORT_ROLES = ROOT / "dv/gate/reset_ports.txt"
MACRO_MODEL = ROOT / "dv/sim_models/fakeregfile_64x64.v"
CELL_FILES = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
]
UNITS = ["mk_ingest", "mk_ogcorr", "mk_calsched", "mk_bweq", "mk_axis_out", "mk_regs",
         "mk_pbank", "mk_farrow_est", "mk_nlms", "mk_guard", "mk_gsi_stage", "glue"]
TIME = ["/usr/bin/time", "-f", "%e s %M KB"]

MODULE = re.compile(r"^\s*module\s+([A-Za-z_][\w$]*)", re.M)
BIND = re.compile(r"^\s*bind\s+([A-Za-z_][\w$]*)", re.M)


class GateError(Exception):
    pass


# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------
def module_of(unit):
    return "mk_top" if unit == "glue" else unit


def default_netlist(syn, unit):
    if unit == "glue":
        folder = syn / "glue"
    elif unit == "mk_gsi_stage":
        folder = syn / "stage"
    else:
        folder = syn / "unit" / unit
    return folder / "results/asap7" / module_of(unit) / "base/1_2_yosys.v", folder


def rtl_digest(file_list):
    """Digest of a unit's sources, as the rtl_state step of make synth-unit takes it."""
    files = [line.strip() for line in file_list.read_text().splitlines()
             if re.fullmatch(r"rtl/\S+\.v", line.strip())]
    headers = sorted((ROOT / "rtl").glob("*.vh"))
    data = b"".join((ROOT / f).read_bytes() for f in files)
    data += b"".join(h.read_bytes() for h in headers)
    return hashlib.sha1(data).hexdigest()[:10]


def unit_sources(unit):
    """RTL files and headers that a unit netlist was built from."""
    if unit == "glue":
        files = [ROOT / "rtl/mk_top.v"]
    else:
        files = [ROOT / line.strip() for line in (ROOT / f"rtl/{unit}.f").read_text().splitlines()
                 if re.fullmatch(r"rtl/\S+\.v", line.strip())]
    pending = list(files)
    while pending:
        text = pending.pop().read_text(errors="replace")
        for name in re.findall(r'^\s*`include\s+"([^"]+)"', text, re.M):
            header = ROOT / "rtl" / name
            if header.is_file() and header not in files:
                files.append(header)
                pending.append(header)
    return files


def netlist_state(unit, folder, netlist):
    """'current', or 'stale' when a source it was built from is newer.

    A digest equal to that of make synth-unit also counts as current, for a
    checkout that touched files without changing them.
    """
    state = folder / "rtl_state.txt"
    if unit != "glue" and state.is_file():
        match = re.search(r"^digest\s+(\S+)", state.read_text(), re.M)
        if match and match.group(1) == rtl_digest(ROOT / f"rtl/{unit}.f"):
            return "current"
    built = netlist.stat().st_mtime
    newer = [f for f in unit_sources(unit) if f.stat().st_mtime > built]
    return "stale" if newer else "current"


def cell_count(folder, unit, netlist):
    report = folder / "reports/asap7" / module_of(unit) / "base/synth_stat.txt"
    if report.is_file():
        match = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", report.read_text(errors="replace"), re.M)
        if match:
            return int(match.group(1))
    pattern = re.compile(r"^\s*([A-Za-z_]\w*)\s+\\?\S+\s*\($")
    return sum(1 for line in netlist.read_text(errors="replace").splitlines()
               if (m := pattern.match(line)) and m.group(1) not in ("module",))


def find_netlists(args, units):
    """{unit: (path, folder, state)}; a missing or stale netlist raises GateError."""
    overrides = dict(item.split("=", 1) for item in args.netlist)
    found = {}
    for unit in units:
        path, folder = default_netlist(args.syn, unit)
        if unit in overrides:
            path = Path(overrides[unit]).resolve()
            folder = path.parents[4] if len(path.parents) > 4 else path.parent
        if not path.is_file():
            raise GateError(f"{unit}: netlist {runner.rel(path)} is missing")
        state = netlist_state(unit, folder, path)
        if state == "stale":
            raise GateError(f"{unit}: netlist {runner.rel(path)} is older than its RTL")
        found[unit] = (path, folder, state)
    return found


# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------
def expand(file_list):
    """Entries of a Verilator file list with nested -f lists read in place."""
    entries = []
    for line in file_list.read_text().splitlines():
        line = re.sub(r"//.*", "", line).strip()
        if not line:
            continue
        fields = shlex.split(line)
        if fields[0] == "-f":
            entries += expand(ROOT / fields[1])
        else:
            entries += fields
    return entries


def modules_in(path):
    return set(MODULE.findall(path.read_text(errors="replace")))


def swap_files(entries, netlists, keep_binds):
    """Entries with every RTL file whose modules a netlist defines taken out."""
    gate_modules = set()
    for path in netlists:
        gate_modules |= modules_in(path)
    kept = []
    for entry in entries:
        if entry.startswith("+") or not entry.endswith((".v", ".sv")):
            kept.append(entry)
            continue
        path = ROOT / entry
        text = path.read_text(errors="replace")
        if set(MODULE.findall(text)) & gate_modules:
            continue
        if set(BIND.findall(text)) & gate_modules or (not keep_binds and BIND.search(text)):
            continue
        kept.append(entry)
    return kept, gate_modules


def cell_models(args):
    paths = [args.cells / name for name in CELL_FILES]
    missing = [str(p) for p in paths if not p.is_file()]
    if missing:
        raise GateError(f"cell models missing: {', '.join(missing)}")
    return [str(p) for p in paths]


def write_list(path, entries, header):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(f"// {header}\n" + "".join(f"{e}\n" for e in entries))


# -----------------------------------------------------------------------------
# Verilator runs
# -----------------------------------------------------------------------------
def run_timed(command, log, timeout):
    """Run a command under /usr/bin/time; return (exit code or None, seconds, peak KB)."""
    code, seconds = runner.run_command(TIME + ["-o", str(log) + ".time"] + command, log, timeout)
    peak = 0
    if Path(str(log) + ".time").is_file():
        match = re.search(r"([\d.]+) s (\d+) KB", Path(str(log) + ".time").read_text())
        if match:
            peak = int(match.group(2))
    return code, seconds, peak


def sim_build(args, name, netlists, tests):
    """Build tb_top with the given netlists in place of their RTL and run the tests."""
    build = args.build / "sim" / name
    directory = build / "top"
    directory.mkdir(parents=True, exist_ok=True)
    entries, gate_modules = swap_files(expand(TOP_FILES), netlists, keep_binds=True)
    entries = [e for e in entries if not e.startswith("dv/tb/tb_")]
    entries += cell_models(args) + [str(n) for n in netlists] + ["dv/tb/tb_pkg.sv", "dv/tb/tb_top.sv"]
    file_list = directory / "files.f"
    write_list(file_list, entries, f"tb_top with netlists of {name}")

    row = {"modules": sorted(gate_modules), "tests": {}}
    command = ["verilator"] + runner.VERILATOR_FLAGS + [
        "--timescale", "1ns/1ps",
        "--top-module", "tb_top",
        "--Mdir", str(directory / "obj"),
        "-o", "tb_top",
        "-f", str(file_list),
    ]
    code, seconds, peak = run_timed(command, directory / "build.log", args.build_timeout)
    row["build_s"] = round(seconds, 1)
    row["build_mb"] = round(peak / 1024)
    if code != 0:
        row["build"] = "timeout" if code is None else f"failed, see {runner.rel(directory / 'build.log')}"
        for test_name in tests:
            row["tests"][test_name] = "not run"
        return row
    row["build"] = "done"

    group = runner.Group("top", "sim", directory=ROOT / "dv/tb", top="tb_top",
                         file_list=file_list, tb_file=ROOT / "dv/tb/tb_top.sv")
    lines = dict(runner.read_test_lines(ROOT / "dv/tb/tests"))
    for test_name in tests:
        if test_name not in lines:
            raise GateError(f"no top-level test {test_name} in dv/tb/tests")
        test = runner.Test(f"top.{test_name}", group, lines[test_name])
        runner.run_sim(group, test, build, args.seed, args.timeout, args.python)
        row["tests"][test_name] = "PASS" if test.status == "PASS" else f"FAIL {test.kind}: {test.detail}"
        row.setdefault("seconds", {})[test_name] = round(test.seconds, 1)
        print(runner.report_line(test, {}), flush=True)
    return row


def command_sim(args):
    tests = args.tests
    batches = [(units[0] if len(units) == 1 else "+".join(u.replace("mk_", "") for u in units), units)
               for units in args.batches]
    rows = []
    status = 0
    for name, units in batches:
        start = time.monotonic()
        try:
            found = find_netlists(args, units)
            row = sim_build(args, name, [path for path, _, _ in found.values()], tests)
            row["cells"] = sum(cell_count(folder, unit, path)
                               for unit, (path, folder, _) in found.items())
            row["netlists"] = [str(runner.rel(path)) for path, _, _ in found.values()]
        except GateError as error:
            row = {"build": f"not run: {error}", "tests": {t: "not run" for t in tests}}
        row["name"] = name
        row["units"] = units
        row["wall_s"] = round(time.monotonic() - start)
        if row["build"] != "done" or any(v != "PASS" for v in row["tests"].values()):
            status = 1
        rows.append(row)
        print(sim_line(row), flush=True)
    args.build.mkdir(parents=True, exist_ok=True)
    write_results(args.build / "sim_results.json", rows)
    table = "\n".join(sim_line(row) for row in rows) + "\n"
    (args.build / "sim_table.txt").write_text(table)
    print(table, end="")
    return status


def sim_line(row):
    tests = ", ".join(f"{k} {v}" for k, v in row["tests"].items())
    if row["build"] != "done":
        return f"{row['name']:14} build {row['build']}; {tests}"
    return (f"{row['name']:14} {row.get('cells', 0):8} cells  build {row['build_s']:6.0f} s "
            f"{row['build_mb']:6} MB  {tests}")


def write_results(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps(rows, indent=2) + "\n")


# -----------------------------------------------------------------------------
# Icarus X-start reset check
# -----------------------------------------------------------------------------
def read_roles():
    """{unit: [(role, port, bit or None, source)]} from reset_ports.txt, checked for sources."""
    roles = {}
    for number, line in enumerate(PORT_ROLES.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) not in (3, 4) or fields[1] not in ("check", "idle", "known"):
            raise GateError(f"{runner.rel(PORT_ROLES)}:{number}: cannot read {line!r}")
        unit, role, port = fields[:3]
        source = fields[3] if len(fields) == 4 else None
        if (role == "check") == (source is not None):
            raise GateError(f"{runner.rel(PORT_ROLES)}:{number}: an input names its source, "
                            f"a checked output none")
        match = re.fullmatch(r"(\w+)(?:\[(\d+)\])?", port)
        roles.setdefault(unit, []).append((role, match.group(1),
                                           int(match.group(2)) if match.group(2) else None, source))
    checked = {f"{unit}.{port}" + (f"[{bit}]" if bit is not None else "")
               for unit, rows in roles.items() for role, port, bit, _ in rows if role == "check"}
    for unit, rows in roles.items():
        for role, port, _, source in rows:
            if source not in (None, "top") and source not in checked:
                raise GateError(f"{unit}.{port}: source {source} is not a checked output")
    return roles


def hierarchical(name):
    return f"dut.{name} " if name.startswith("\\") else f"dut.{name}"


def unit_include(unit, ports, rows, flops):
    """Text of gate_unit.vh: port nets, the instance and the drive and probe tasks."""
    declared = {name: (direction, msb, lsb) for direction, name, msb, lsb in ports}
    for _, port, _, _ in rows:
        if port not in declared:
            raise GateError(f"{unit} netlist has no port {port}")
    lines = []
    for direction, name, msb, lsb in ports:
        bits = f"[{msb}:{lsb}] " if msb is not None else ""
        if name not in ("clk", "rst_n"):
            lines.append(f"  {'reg ' if direction == 'input' else 'wire'} {bits}{name};")
    connections = [f"      .{name}({name})" for _, name, _, _ in ports]
    lines.append(f"\n  {unit} dut (\n" + ",\n".join(connections) + "\n  );\n")

    lines.append("  task drive_inputs;\n    begin")
    for direction, name, msb, lsb in ports:
        if direction != "input" or name in ("clk", "rst_n"):
            continue
        width = abs(msb - lsb) + 1 if msb is not None else 1
        lines.append(f"      {name} = {{{width}{{1'bx}}}};")
        for role, port, bit, source in rows:
            if port != name or role == "check":
                continue
            target = f"{name}[{bit}]" if bit is not None else name
            size = 1 if bit is not None else width
            if role == "idle":
                lines.append(f"      {target} = {{{size}{{1'b0}}}};")
            else:
                words = (size + 31) // 32
                value = "{" + ", ".join(["$random(seed)"] * words) + "}"
                if source == "top":
                    lines.append(f"      if (!x_inputs) {target} = {value};")
                else:
                    lines.append(f"      {target} = {value};")
    lines.append("    end\n  endtask\n")

    probes = [(port, bit) for role, port, bit, _ in rows if role == "check"]
    lines.append(f"  localparam integer PROBES = {len(probes)};\n")
    lines.append("  task probe_all;\n    begin")
    for port, bit in probes:
        target = f"{port}[{bit}]" if bit is not None else port
        lines.append(f'      probe("{target}", ^{target});')
    lines.append("    end\n  endtask\n")

    lines.append(f"  localparam integer STATE_PROBES = {len(flops)};\n")
    lines.append("  task probe_state;\n    begin")
    for name, pin in flops:
        label = name.lstrip("\\").replace('"', "")
        lines.append(f'      probe("{label}", ^{hierarchical(name)}.{pin});')
    lines.append("    end\n  endtask")
    return "\n".join(lines) + "\n"


def reset_run(args, name, unit, netlist, plusargs=()):
    """Build and run the reset bench on one netlist; return (status, detail, seconds)."""
    directory = args.build / "reset" / name
    directory.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    rows = read_roles().get(unit)
    if not rows:
        return "FAIL", f"no rows for {unit} in {runner.rel(PORT_ROLES)}", 0.0
    try:
        ports = boundary.read_ports(netlist, unit)
    except SystemExit as error:
        return "FAIL", str(error), 0.0
    flops = reset_flops(netlist.read_text(errors="replace"))
    (directory / "gate_unit.vh").write_text(unit_include(unit, ports, rows, flops))
    sources = cell_models(args) + [str(MACRO_MODEL), str(netlist), str(RESET_BENCH)]
    command_file = directory / "files.f"
    write_list(command_file, [f"+incdir+{directory}"] + sources, f"X-start reset bench, {name}")

    image = directory / "tb_gate_reset.vvp"
    code, _ = runner.run_command(["iverilog", "-g2005", "-o", image, "-s", "tb_gate_reset",
                                  "-c", command_file], directory / "build.log", args.build_timeout)
    if code != 0:
        return "FAIL", f"iverilog failed, see {runner.rel(directory / 'build.log')}", \
            time.monotonic() - start
    code, _ = runner.run_command(["vvp", "-n", image] + list(plusargs), directory / "run.log",
                                 args.timeout)
    seconds = time.monotonic() - start
    lines = (directory / "run.log").read_text(errors="replace").splitlines()
    failed = [line for line in lines if "TEST FAILED" in line or "ERROR" in line]
    if code is None:
        return "FAIL", "timed out", seconds
    if failed:
        return "FAIL", failed[0].strip()[:200], seconds
    if code != 0 or not any("TEST PASSED" in line for line in lines):
        return "FAIL", f"exit {code}, no TEST PASSED line", seconds
    return "PASS", next(line for line in lines if "TEST PASSED" in line).strip(), seconds


def reset_plusargs(args):
    plusargs = [f"+reset_cycles={args.reset_cycles}", f"+check_cycles={args.check_cycles}"]
    return plusargs + (["+x_inputs"] if args.x_inputs else [])


def command_reset(args):
    read_roles()
    status = 0
    lines = []
    for unit in args.units:
        if unit == "glue":
            result, detail, seconds = "FAIL", "not run: the glue has no reset bench", 0.0
        else:
            try:
                (netlist, _, _), = find_netlists(args, [unit]).values()
                result, detail, seconds = reset_run(args, unit, unit, netlist, reset_plusargs(args))
            except GateError as error:
                result, detail, seconds = "FAIL", f"not run: {error}", 0.0
        if result != "PASS":
            status = 1
        line = f"{result:6} {unit:14} {seconds:7.1f} s  {detail}"
        lines.append(line)
        print(line, flush=True)
    args.build.mkdir(parents=True, exist_ok=True)
    (args.build / "reset_table.txt").write_text("\n".join(lines) + "\n")
    return status


# -----------------------------------------------------------------------------
# Scratch copy with one flop's reset taken out
# -----------------------------------------------------------------------------
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "GCLK"}


def parse_cells(text):
    cells = []
    for match in INSTANCE.finditer(text):
        kind, name, body = match.groups()
        if kind in ("module", "input", "output", "wire", "assign"):
            continue
        pins = dict(PIN.findall(body))
        cells.append({"kind": kind, "name": name, "pins": pins,
                      "span": match.span(3)})
    return cells


def reset_nets(cells):
    """Nets that carry rst_n, straight or through buffers, and its inversions."""
    active_high = {"rst_n"}
    inverted = set()
    changed = True
    while changed:
        changed = False
        for cell in cells:
            source = cell["pins"].get("A")
            output = cell["pins"].get("Y")
            if output is None or source is None or len(cell["pins"]) != 2:
                continue
            buffer = cell["kind"].startswith("BUF")
            inverter = cell["kind"].startswith("INV")
            if (buffer and source in active_high) or (inverter and source in inverted):
                if output not in active_high:
                    active_high.add(output)
                    changed = True
            if (buffer and source in inverted) or (inverter and source in active_high):
                if output not in inverted:
                    inverted.add(output)
                    changed = True
    return active_high, inverted


def reset_flops(text):
    """Flops whose D pin is driven by a gate with a reset input, as (instance, output pin).

    Yosys also names flops after synchronous-reset cells where a data register
    loads a constant under some condition, so names are not used. A reset
    that the mapping moved upstream of the gate in front of D is not found.
    """
    cells = parse_cells(text)
    driver = {}
    for cell in cells:
        for pin, net in cell["pins"].items():
            if pin in OUTPUT_PINS:
                driver[net] = cell
    active_high, inverted = reset_nets(cells)
    flops = []
    for cell in cells:
        if not cell["kind"].startswith("DFF"):
            continue
        gate = driver.get(cell["pins"].get("D"))
        inputs = [n for p, n in gate["pins"].items() if p not in OUTPUT_PINS] if gate else []
        if any(n in active_high or n in inverted for n in inputs):
            output = "QN" if "QN" in cell["pins"] else "Q"
            flops.append((cell["name"], output))
    return flops


def break_reset(netlist, port, scratch):
    """Copy netlist with the reset of one flop in the fan-in of port taken out.

    The reset gate in front of the flop gets its reset input tied to the
    inactive level. Returns a description of the edit.
    """
    text = netlist.read_text()
    cells = parse_cells(text)
    driver = {}
    readers = {}
    for cell in cells:
        for pin, net in cell["pins"].items():
            if pin in OUTPUT_PINS:
                driver[net] = cell
            else:
                readers.setdefault(net, []).append(cell)

    active_high, inverted = reset_nets(cells)

    # Flops in the fan-in of the port, nearest first
    seen = set()
    queue = [port]
    order = []
    while queue:
        net = queue.pop(0)
        cell = driver.get(net)
        if cell is None or cell["name"] in seen:
            continue
        seen.add(cell["name"])
        if cell["kind"].startswith("DFF"):
            order.append(cell)
            queue.append(cell["pins"].get("D"))
        else:
            queue += [n for p, n in cell["pins"].items() if p not in OUTPUT_PINS]

    # A flop that feeds back to itself keeps an unknown value without its
    # reset, while a pipeline flop fed by idle inputs is flushed during reset,
    # so flops in a loop are taken first.
    def in_loop(flop):
        seen_cells = set()
        queue = [flop["pins"].get("D")]
        while queue:
            cell = driver.get(queue.pop())
            if cell is None or cell["name"] in seen_cells:
                continue
            seen_cells.add(cell["name"])
            if cell is flop:
                return True
            if not cell["kind"].startswith("DFF"):
                queue += [n for p, n in cell["pins"].items() if p not in OUTPUT_PINS]
        return False

    order.sort(key=lambda flop: not in_loop(flop))
    for flop in order:
        gate = driver.get(flop["pins"].get("D"))
        if gate is None or gate["kind"].startswith("DFF"):
            continue
        output = next(n for p, n in gate["pins"].items() if p in OUTPUT_PINS)
        if len(readers.get(output, [])) != 1:
            continue
        for pin, net in gate["pins"].items():
            if pin in OUTPUT_PINS:
                continue
            if net in active_high or net in inverted:
                level = "1'b1" if net in active_high else "1'b0"
                start, end = gate["span"]
                body = re.sub(rf"\.{pin}\s*\(\s*{re.escape(net)}\s*\)", f".{pin}({level})",
                              text[start:end], count=1)
                scratch.write_text(text[:start] + body + text[end:])
                return (f"{gate['kind']} {gate['name']} pin {pin} tied to {level}, "
                        f"flop {flop['name']} ({flop['kind']})")
    raise GateError(f"no flop with a reset gate of its own in the fan-in of {port}")


def command_break(args):
    unit = args.units[0]
    (netlist, _, _), = find_netlists(args, [unit]).values()
    scratch = args.build / "reset" / f"break_{unit}" / f"{unit}_no_reset.v"
    scratch.parent.mkdir(parents=True, exist_ok=True)
    edit = break_reset(netlist, args.port, scratch)
    print(f"scratch netlist {runner.rel(scratch)}: {edit}")
    result, detail, seconds = reset_run(args, f"break_{unit}", unit, scratch, reset_plusargs(args))
    print(f"{result:6} break_{unit:8} {seconds:7.1f} s  {detail}")
    if result == "PASS":
        print(f"ERROR: the reset check passed with the reset of one flop of {unit} taken out")
        return 1
    print("the reset check failed on the scratch netlist, as it must")
    return 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("command", choices=["sim", "reset", "break"])
    parser.add_argument("--build", default="build/gate", help="build folder")
    parser.add_argument("--syn", default="build/syn", help="synthesis folder of make synth")
    parser.add_argument("--units", default=" ".join(UNITS),
                        help="units to take from netlists, space or comma separated, and joined "
                             "by + to share one build (glue is mk_top)")
    parser.add_argument("--netlist", action="append", default=[],
                        help="unit=path, a netlist other than the one of make synth")
    parser.add_argument("--tests", default="smoke,mode_change", help="top-level tests")
    parser.add_argument("--cells", default=os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"),
                                                         "platforms/asap7/verilog/stdcell"),
                        help="ASAP7 cell models")
    parser.add_argument("--python", default=sys.executable, help="Python of the project venv")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="limit per run, s")
    parser.add_argument("--build-timeout", type=int, default=7200, help="limit per build, s")
    parser.add_argument("--reset-cycles", type=int, default=4, help="clocks with rst_n low")
    parser.add_argument("--check-cycles", type=int, default=128, help="clocks checked after reset")
    parser.add_argument("--x-inputs", action="store_true",
                        help="reset: drive the top-level data inputs X as well")
    parser.add_argument("--port", default="m_axis_tvalid", help="break: output port whose fan-in is cut")
    args = parser.parse_args()

    args.build = (ROOT / args.build).resolve()
    args.syn = (ROOT / args.syn).resolve()
    args.cells = Path(args.cells)
    args.batches = [item.split("+") for item in re.split(r"[,\s]+", args.units) if item]
    args.units = [unit for batch in args.batches for unit in batch]
    args.tests = [t for t in re.split(r"[,\s]+", args.tests) if t]
    unknown = [u for u in args.units if u not in UNITS]
    if unknown:
        print(f"ERROR: unknown units {', '.join(unknown)}")
        return 1
    os.chdir(ROOT)
    try:
        if args.command == "sim":
            return command_sim(args)
        if args.command == "reset":
            return command_reset(args)
        return command_break(args)
    except GateError as error:
        print(f"ERROR: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
