#!/usr/bin/env python3
# =============================================================================
# gate.py : gate-level top-level runs and X-start reset check
# =============================================================================
"""Run mk_top with synthesized netlists in place of RTL units.

sim    Verilator, tb_top with unit netlists in place of their RTL, each
       top-level test compared beat for beat with the bit-accurate model by
       dv/tb/check.py. A stage part takes one kept module of the stage
       netlist, or the stage's own module, into stage 1.
reset  Icarus, each unit netlist alone from X, every flop and macro word
       unknown. After reset the valid inputs rise over unknown data, and the
       outputs that dv/gate/reset_ports.txt marks as control must be known in
       every cycle. The stage runs with its kept modules as X sources, and the
       glue is checked for its wiring.
break  the reset check on scratch copies of netlists, each with the reset of
       one flop of dv/gate/reset_breaks.txt taken out, which it must fail.
"""

import argparse
import json
import os
import re
import shlex
import sys
import time
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "syn"))
import boundary  # noqa: E402
import run_tests as runner  # noqa: E402

TOP_FILES = ROOT / "dv/tb/files.f"
RESET_BENCH = ROOT / "dv/gate/tb_gate_reset.v"
PORT_ROLES = ROOT / "dv/gate/reset_ports.txt"
BREAK_TABLE = ROOT / "dv/gate/reset_breaks.txt"
DEFS_FILE = ROOT / "rtl/mk_defs.vh"
MACRO_MODEL = ROOT / "dv/sim_models/fakeregfile_64x64.v"
VERILATOR_FLOP_MODEL = ROOT / "dv/gate/asap7_dff_verilator.v"
SEQ_FILE = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
CELL_FILES = [
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
]
UNITS = ["mk_ingest", "mk_ogcorr", "mk_calsched", "mk_bweq", "mk_axis_out", "mk_regs",
         "mk_pbank", "mk_farrow_est", "mk_nlms", "mk_guard", "mk_gsi_stage", "glue"]

# Modules that the stage netlist keeps, each taken alone into one instance of
# stage 1: RTL module, instance, netlist module suffix and the generate
# condition that picks the instance. The Pass 2 lane module serves all
# sixteen lanes and is taken into lane 0.
STAGE_PARTS = {
    "stage.agsi":    ("mk_gsi_agsi",  "agsi_i",  "agsi_i",             "1"),
    "stage.pass1_0": ("mk_gsi_pass1", "pass1_i", "g_pass1[0].pass1_i", "slot_index == 0"),
    "stage.pass1_1": ("mk_gsi_pass1", "pass1_i", "g_pass1[1].pass1_i", "slot_index == 1"),
    "stage.pass1_2": ("mk_gsi_pass1", "pass1_i", "g_pass1[2].pass1_i", "slot_index == 2"),
    "stage.pass2":   ("mk_gsi_pass2", "pass2_i", "g_pass2[0].pass2_i", "lane_index == 0"),
}
PART_STAGE = 1
# The stage's own module from the netlist, with every kept module in RTL
STAGE_TOP = "stage.top"
TIME = ["/usr/bin/time", "-f", "%e s %M KB"]

# Netlists compile without C++ optimization. At the default -Os the compiler
# takes most of a build of over half an hour, while a gate-level test runs
# for seconds.
GATE_CXX_FLAGS = ["-CFLAGS", "-O0"]

# Instances of one cell module beyond which the Verilator copy of a netlist
# takes a renamed copy of the cell. See spread_cells.
CELL_GROUP = 500

MODULE = re.compile(r"^\s*module\s+([A-Za-z_][\w$]*)", re.M)
BIND = re.compile(r"^\s*bind\s+([A-Za-z_][\w$]*)", re.M)


class GateError(Exception):
    pass


# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------
def module_of(unit):
    if unit in STAGE_PARTS or unit == STAGE_TOP:
        return "mk_gsi_stage"
    return "mk_top" if unit == "glue" else unit


def default_netlist(syn, unit):
    if unit == "glue":
        folder = syn / "glue"
    elif module_of(unit) == "mk_gsi_stage":
        folder = syn / "stage"
    else:
        folder = syn / "unit" / unit
    return folder / "results/asap7" / module_of(unit) / "base/1_2_yosys.v", folder


def unit_sources(unit):
    """RTL files and headers that a unit netlist was built from."""
    file_list = ROOT / f"rtl/{module_of(unit)}.f"
    files = [ROOT / line.strip() for line in file_list.read_text().splitlines()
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


def read_digest(path):
    if path is None or not path.is_file():
        return None
    match = re.search(r"^digest\s+([0-9a-f]+)\s*$", path.read_text(), re.M)
    return match.group(1) if match else None


def netlist_state(unit, folder, netlist, state_dir):
    """'current', or 'stale' when the netlist was not built from the current sources.

    make synth stores the digest of the sources and flow settings of a netlist
    in rtl_state.txt beside it, and gate.mk writes the digest of the current
    tree by the same recipe into state_dir. Where either is missing, the
    netlist is stale when a source it was built from is newer.
    """
    built = read_digest(folder / "rtl_state.txt")
    now = read_digest(state_dir / f"{module_of(unit)}.txt") if state_dir else None
    if built and now:
        return "current" if built == now else "stale"
    newer = [f for f in unit_sources(unit) if f.stat().st_mtime > netlist.stat().st_mtime]
    return "stale" if newer else "current"


def cell_count(folder, unit, netlist):
    """Cells of a unit, of the whole hierarchy, or of one kept module of the stage."""
    report = folder / "reports/asap7" / module_of(unit) / "base/synth_stat.txt"
    if report.is_file():
        text = report.read_text(errors="replace")
        if unit in STAGE_PARTS:
            module, _, suffix, _ = STAGE_PARTS[unit]
            section = f"=== {module}${module_of(unit)}.{suffix} ==="
        elif unit == STAGE_TOP:
            section = "=== mk_gsi_stage ==="
        else:
            section = "=== design hierarchy ==="
        if section in text:
            text = text[text.index(section):]
        elif unit in STAGE_PARTS or unit == STAGE_TOP:
            raise GateError(f"{unit}: no section {section} in {runner.rel(report)}")
        match = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", text, re.M)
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
        state = netlist_state(unit, folder, path, args.state)
        if state == "stale":
            raise GateError(f"{unit}: netlist {runner.rel(path)} was not built from the current RTL")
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


def swap_files(entries, netlists, keep_binds, replacements=()):
    """Entries with every RTL file whose modules a netlist or a replacement defines taken out.

    A replacement is an RTL file written for a stage part run, so the
    checkers bound to its modules stay.
    """
    gate_modules = set()
    for path in netlists:
        gate_modules |= modules_in(path)
    replaced = set()
    for path in replacements:
        replaced |= modules_in(path)
    kept = []
    for entry in entries:
        if entry.startswith("+") or not entry.endswith((".v", ".sv")):
            kept.append(entry)
            continue
        path = ROOT / entry
        text = path.read_text(errors="replace")
        if set(MODULE.findall(text)) & (gate_modules | replaced):
            continue
        if set(BIND.findall(text)) & gate_modules or (not keep_binds and BIND.search(text)):
            continue
        kept.append(entry)
    return kept, gate_modules


def cell_models(args, verilator=False):
    """Cell model files; Verilator takes the flop model of dv/gate in place of the PDK's."""
    paths = [args.cells / name for name in CELL_FILES]
    missing = [str(p) for p in paths if not p.is_file()]
    if missing:
        raise GateError(f"cell models missing: {', '.join(missing)}")
    if verilator and not args.pdk_flops:
        paths = [VERILATOR_FLOP_MODEL if path.name == SEQ_FILE else path for path in paths]
    return [str(p) for p in paths]


def spread_cells(netlists, models, folder):
    """Copies of the netlists in which no cell module has more than CELL_GROUP instances.

    The inlining step of Verilator 5.052 counts the instances of a module
    once for each of them, so its time grows with the square of the
    instances of one cell (XNOR2x2 has 53,775 in mk_nlms, which stalled that
    build in this step for more than 26 minutes). Instances past each
    CELL_GROUP take a copy of the same cell model under a numbered name, so
    the logic is the same. Returns the netlist copies and the file of model
    copies, or the netlists as they are and None when no cell needs one.
    """
    sources = {}
    for model in models:
        text = Path(model).read_text(errors="replace")
        for match in re.finditer(r"^module\s+(\w+)\b.*?^endmodule\b", text, re.S | re.M):
            sources[match.group(1)] = match.group(0)
    instance = re.compile(r"^(\s*)(\w+)(?=\s+(?:\\\S+|[A-Za-z_]\w*)\s*\()", re.M)
    counts = {}
    copies = set()

    def rename(match):
        cell = match.group(2)
        if cell not in sources:
            return match.group(0)
        index = counts.get(cell, 0)
        counts[cell] = index + 1
        group = index // CELL_GROUP
        if group == 0:
            return match.group(0)
        copies.add((cell, group))
        return f"{match.group(1)}{cell}__copy{group}"

    texts = [instance.sub(rename, Path(n).read_text(errors="replace")) for n in netlists]
    if not copies:
        return list(netlists), None
    folder.mkdir(parents=True, exist_ok=True)
    spread = []
    for number, (netlist, text) in enumerate(zip(netlists, texts)):
        target = folder / f"{number}_{Path(netlist).name}"
        target.write_text(f"// {runner.rel(Path(netlist))} with numbered cell copies\n" + text)
        spread.append(target)
    lines = [f"// Numbered copies of {len(copies)} cell models for the netlists in {runner.rel(folder)}"]
    for cell, group in sorted(copies):
        body = re.sub(rf"^module\s+{cell}\b", f"module {cell}__copy{group}", sources[cell])
        lines.append(f"`timescale 1ns / 10ps\n{body}\n")
    model_file = folder / "cell_copies.v"
    model_file.write_text("\n".join(lines))
    return spread, model_file


def write_list(path, entries, header):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(f"// {header}\n" + "".join(f"{e}\n" for e in entries))


# -----------------------------------------------------------------------------
# Stage parts
# -----------------------------------------------------------------------------
def part_module(part):
    return "gate_" + part.replace(".", "_")


def extract_part(part, netlist, target):
    """Write the kept module of a part from the stage netlist under a plain name."""
    module, _, suffix, _ = STAGE_PARTS[part]
    header = f"module \\{module}$mk_gsi_stage.{suffix} ("
    lines = []
    with open(netlist, errors="replace") as text:
        for line in text:
            if not lines:
                if line.startswith(header):
                    lines.append(f"module {part_module(part)} (" + line[len(header):])
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                break
    if not lines or not lines[-1].startswith("endmodule"):
        raise GateError(f"{part}: no module {header[7:-2]} in {runner.rel(netlist)}")
    target.write_text(f"// Kept module of {runner.rel(netlist)} as {part_module(part)}\n"
                      + "".join(lines))


def stage_copy(parts, target):
    """Write mk_gsi_stage with the instance of each part taken from its netlist in stage 1.

    The instance becomes an if-generate that picks the netlist module in
    stage 1 at the part's slot or lane and the RTL module everywhere else.
    """
    text = (ROOT / "rtl/mk_gsi_stage.v").read_text()
    by_instance = {}
    for part in parts:
        module, instance, _, condition = STAGE_PARTS[part]
        by_instance.setdefault((module, instance), []).append((part, condition))
    for (module, instance), picks in by_instance.items():
        pattern = re.compile(rf"^([ \t]*){module}\s*#\(.*?\)\s*{instance}\s*\((.*?)\);\n",
                             re.S | re.M)
        found = pattern.findall(text)
        if len(found) != 1:
            raise GateError(f"{len(found)} instances {instance} of {module} in rtl/mk_gsi_stage.v")
        match = pattern.search(text)
        indent, connections = match.group(1), match.group(2)
        body = []
        for number, (part, condition) in enumerate(picks):
            keyword = "if" if number == 0 else "end else if"
            body.append(f"{indent}{keyword} (STAGE == {PART_STAGE} && ({condition})) "
                        f"begin : g_{part_module(part)}\n"
                        f"{indent}  {part_module(part)} {instance} ({connections});\n")
        original = "".join(f"  {line}\n" if line else "\n"
                           for line in match.group(0).rstrip("\n").split("\n"))
        body.append(f"{indent}end else begin : g_rtl_{instance}\n{original}{indent}end\n")
        text = text[:match.start()] + "".join(body) + text[match.end():]
    target.write_text(f"// rtl/mk_gsi_stage.v with {', '.join(parts)} from the netlist\n" + text)


def stage_prelude():
    """Parameters, includes, functions and localparams of rtl/mk_gsi_stage.v before its logic."""
    text = (ROOT / "rtl/mk_gsi_stage.v").read_text()
    header = text[text.index("module mk_gsi_stage"):text.index(") (")]
    parameters = re.findall(r"parameter\s+integer\s+(\w+)\s*=\s*([^,\n]+)", header)
    body = text[text.index(") (") :]
    body = body[:body.index("\n  generate")]
    lines = [f"  localparam integer {name} = {value.strip()};" for name, value in parameters]
    lines += [f"  {line.strip()}" for line in re.findall(r"^\s*`include\s+\"[^\"]+\"", body, re.M)]
    lines += ["  " + item for item in re.findall(r"function\b.*?endfunction|localparam\b[^;]*;",
                                                   body, re.S)]
    return text, "\n".join(lines)


def child_shim(name, ports, text, prelude):
    """Module of a kept netlist name that holds its RTL module with the stage's parameters."""
    match = re.fullmatch(r"\\(mk_gsi_\w+)\$mk_gsi_stage\.(?:(\w+)\[(\d+)\]\.)?(\w+)", name)
    if not match:
        raise GateError(f"cannot read the kept module name {name}")
    module, block, index, instance = match.groups()
    lines = [f"module {name} ({', '.join(port for _, port, _, _ in ports)});", prelude]
    if block:
        start = text.index(f"begin : {block}")
        loop = re.search(r"for\s*\(\s*(\w+)\s*=", text[text.rindex("for", 0, start):start]).group(1)
        lines.append(f"  localparam integer {loop} = {index};")
        inner = text[start:text.index(f"{module} #(", start)]
        lines += ["  " + item for item in re.findall(r"localparam\b[^;]*;", inner, re.S)]
    for direction, port, msb, lsb in ports:
        bits = f" [{msb}:{lsb}]" if msb is not None else ""
        lines.append(f"  {direction} wire{bits} {port};")
    found = re.search(rf"{module}\s*#\((.*?)\)\s*{instance}\s*\(", text, re.S)
    if not found:
        raise GateError(f"no instance {instance} of {module} in rtl/mk_gsi_stage.v")
    connections = ",\n".join(f"      .{port}({port})" for _, port, _, _ in ports)
    lines.append(f"  {module} #({found.group(1)}) {instance} (\n{connections}\n  );")
    lines.append("endmodule\n")
    return "\n".join(lines)


def stage_top_sources(netlist, folder):
    """Files of the stage.top run: the netlist's own stage module and the RTL around it.

    Returns (netlist file, replacement file). The replacement holds the RTL
    stage renamed mk_gsi_stage_rtl, a module mk_gsi_stage that picks the
    netlist in stage 1 and the RTL elsewhere, and one module per kept module
    name of the netlist that holds the RTL module with the stage's parameters.
    """
    source = netlist.read_text(errors="replace")
    start = source.index("module mk_gsi_stage(")
    own = source[start:source.index("endmodule", start) + len("endmodule")]
    ports = boundary.read_ports(netlist, "mk_gsi_stage")
    kept = sorted(set(re.findall(r"^\s*(\\mk_gsi_\S+)\s+\S+\s*\(", own, re.M)))
    gate_file = folder / "gate_stage_top.v"
    gate_file.write_text(f"// Stage module of {runner.rel(netlist)} as gate_stage_top\n"
                         + own.replace("module mk_gsi_stage(", "module gate_stage_top(", 1) + "\n")

    text, prelude = stage_prelude()
    header = text[text.index("module mk_gsi_stage"):text.index(") (")]
    parameters = re.findall(r"parameter\s+integer\s+(\w+)\s*=\s*([^,\n]+)", header)
    rtl = text.replace("module mk_gsi_stage #(", "module mk_gsi_stage_rtl #(", 1)
    names = ", ".join(port for _, port, _, _ in ports)
    wrapper = [f"module mk_gsi_stage #("]
    wrapper.append(",\n".join(f"    parameter integer {name} = {value.strip()}"
                              for name, value in parameters))
    wrapper.append(f") ({names});")
    wrapper.append('  `include "mk_defs.vh"')
    for direction, port, msb, lsb in ports:
        bits = f" [{msb}:{lsb}]" if msb is not None else ""
        wrapper.append(f"  {direction} wire{bits} {port};")
    connections = ",\n".join(f"        .{port}({port})" for _, port, _, _ in ports)
    overrides = ",\n".join(f"        .{name}({name})" for name, _ in parameters)
    wrapper.append(f"  if (STAGE == {PART_STAGE}) begin : g_netlist\n"
                   f"    gate_stage_top u_stage (\n{connections}\n    );\n"
                   f"  end else begin : g_rtl\n"
                   f"    mk_gsi_stage_rtl #(\n{overrides}\n    ) u_stage (\n{connections}\n    );\n"
                   f"  end\nendmodule\n")
    shims = [child_shim(name, boundary.read_ports(netlist, name), text, prelude) for name in kept]
    replacement = folder / "mk_gsi_stage.v"
    replacement.write_text(f"// rtl/mk_gsi_stage.v with the stage module of stage {PART_STAGE} "
                           f"from the netlist\n" + rtl + "\n" + "\n".join(wrapper) + "\n"
                           + "\n".join(shims))
    return gate_file, replacement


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


def sim_build(args, name, netlists, tests, replacements=()):
    """Build tb_top with the given netlists in place of their RTL and run the tests."""
    build = args.build / "sim" / name
    directory = build / "top"
    directory.mkdir(parents=True, exist_ok=True)
    entries, gate_modules = swap_files(expand(TOP_FILES), netlists, keep_binds=True,
                                       replacements=replacements)
    entries = [e for e in entries if not e.startswith("dv/tb/tb_")]
    models = cell_models(args, verilator=True)
    spread, copies = spread_cells(netlists, models, directory / "netlists")
    entries += models + ([str(copies)] if copies else [])
    entries += [str(n) for n in list(replacements) + spread]
    entries += ["dv/tb/tb_pkg.sv", "dv/tb/tb_top.sv"]
    file_list = directory / "files.f"
    write_list(file_list, entries, f"tb_top with netlists of {name}")

    row = {"modules": sorted(gate_modules), "tests": {},
           "flops": "PDK primitives" if args.pdk_flops else str(runner.rel(VERILATOR_FLOP_MODEL))}
    # Verilator holds the whole design in memory while its --build step runs
    # the compiler, so verilation and the C++ build run as two steps.
    flags = [flag for flag in runner.VERILATOR_FLAGS if flag != "--binary"] + ["--main", "--exe"]
    command = ["verilator"] + flags + GATE_CXX_FLAGS + [
        "--timescale", "1ns/1ps",
        "--top-module", "tb_top",
        "--Mdir", str(directory / "obj"),
        "-o", "tb_top",
        "-f", str(file_list),
    ]
    code, seconds, peak = run_timed(command, directory / "build.log", args.build_timeout)
    row["verilate_s"] = round(seconds, 1)
    row["verilate_mb"] = round(peak / 1024)
    if code == 0:
        compile_command = ["make", "-C", str(directory / "obj"), "-f", "Vtb_top.mk", "-j", "2"]
        code, compile_seconds, compile_peak = run_timed(compile_command, directory / "compile.log",
                                                        args.build_timeout)
        seconds += compile_seconds
        peak = max(peak, compile_peak)
        row["compile_s"] = round(compile_seconds, 1)
        row["compile_mb"] = round(compile_peak / 1024)
    row["build_s"] = round(seconds, 1)
    row["build_mb"] = round(peak / 1024)
    if code != 0:
        log = directory / ("compile.log" if "compile_s" in row else "build.log")
        row["build"] = "timeout" if code is None else f"failed, see {runner.rel(log)}"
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
            netlists = [path for unit, (path, _, _) in found.items() if unit not in STAGE_PARTS]
            parts = [unit for unit in units if unit in STAGE_PARTS]
            replacements = []
            if STAGE_TOP in units:
                if parts:
                    raise GateError(f"{STAGE_TOP} runs with every kept module in RTL, "
                                    f"so it takes no other part of the stage")
                folder = args.build / "sim" / name / "parts"
                folder.mkdir(parents=True, exist_ok=True)
                netlists.remove(found[STAGE_TOP][0])
                gate_file, replacement = stage_top_sources(found[STAGE_TOP][0], folder)
                netlists.append(gate_file)
                replacements.append(replacement)
            elif parts:
                folder = args.build / "sim" / name / "parts"
                folder.mkdir(parents=True, exist_ok=True)
                for part in parts:
                    netlists.append(folder / f"{part_module(part)}.v")
                    extract_part(part, found[part][0], netlists[-1])
                replacements.append(folder / "mk_gsi_stage.v")
                stage_copy(parts, replacements[-1])
            row = sim_build(args, name, netlists, tests, replacements)
            row["cells"] = sum(cell_count(folder, unit, path)
                               for unit, (path, folder, _) in found.items())
            row["netlists"] = [str(runner.rel(path)) for path, _, _ in found.values()]
            if parts:
                row["instances"] = [f"u_stage_{PART_STAGE}.{STAGE_PARTS[part][2]}"
                                    for part in parts]
            if STAGE_TOP in units:
                row["instances"] = [f"u_stage_{PART_STAGE} without its kept modules"]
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
    rows = merge_rows(args.build / "sim_results.json", rows)
    write_results(args.build / "sim_results.json", rows)
    table = "\n".join(sim_line(row) for row in rows) + "\n"
    (args.build / "sim_table.txt").write_text(table)
    print(table, end="")
    return status


def merge_rows(path, rows):
    """Rows of earlier runs in the same build folder with those of this run in their place."""
    earlier = json.loads(path.read_text()) if path.is_file() else []
    names = {row["name"] for row in rows}
    return [row for row in earlier if row.get("name") not in names] + rows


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
OUTPUT_ROLES = ("check", "apb")
DRIVEN_ROLES = ("valid", "strobe", "config", "known", "sample", "apb")
PORT_SPEC = re.compile(r"([A-Za-z_]\w*)(?:\[(\d+)(?::(\d+))?\])?$")
BIT_RANGE = re.compile(r"\[([^\]]*)\]")
BIT_INDEX = re.compile(r"[+-]?\s*(?:[A-Za-z_]\w*|\d+)(?:\s*[+-]\s*(?:[A-Za-z_]\w*|\d+))*")
BIT_TERM = re.compile(r"([+-]?)\s*([A-Za-z_]\w*|\d+)")
DEFINE = re.compile(r"^\s*localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;", re.M)
VALUES = re.compile(r"(\d+)\.\.(\d+)(?::(\d+))?$")
REGISTER = re.compile(r"^localparam\s+\[11:0\]\s+REG_(\w+)\s*=\s*12'h([0-9A-Fa-f]+)\s*;", re.M)
APB_INPUTS = ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
              "s_apb_pstrb", "s_apb_pprot")


@dataclass
class Role:
    unit: str
    role: str
    port: str
    msb: int = None
    lsb: int = None
    source: str = None
    when: str = None
    values: tuple = None
    start: int = None
    hold: int = None
    reason: str = ""
    line: int = 0

    def bits(self, width):
        return list(range(width)) if self.msb is None else list(range(self.lsb, self.msb + 1))

    def target(self):
        if self.msb is None:
            return self.port
        return f"{self.port}[{self.msb}]" if self.msb == self.lsb else \
            f"{self.port}[{self.msb}:{self.lsb}]"


def defines():
    """Plain integer localparams of rtl/mk_defs.vh, such as the tag fields."""
    return {name: int(value) for name, value in DEFINE.findall(DEFS_FILE.read_text())}


def resolve_bits(text, where):
    """Port text with its bit indices resolved to numbers.

    An index sums numbers and integers of rtl/mk_defs.vh, and [lsb+:width]
    becomes [msb:lsb]. The port tables name the tag fields, so that their rows
    follow a change of the tag layout.
    """
    def select(inside):
        if "+:" in inside:
            low, width = (int(index(part)) for part in inside.split("+:", 1))
            return f"{low + width - 1}:{low}"
        return ":".join(map(index, inside.split(":")))

    def index(expression):
        expression = expression.strip()
        if expression.isdigit():
            return expression
        if not BIT_INDEX.fullmatch(expression):
            raise GateError(f"{where}: cannot read the bit index {expression!r}")
        names = defines()
        total = 0
        for sign, term in BIT_TERM.findall(expression):
            if not term.isdigit() and term not in names:
                raise GateError(f"{where}: {term} is not an integer of rtl/mk_defs.vh")
            value = int(term) if term.isdigit() else names[term]
            total += -value if sign == "-" else value
        return str(total)

    return BIT_RANGE.sub(lambda match: f"[{select(match.group(1))}]", text)


def parse_port(text, where):
    match = PORT_SPEC.match(text)
    if not match:
        raise GateError(f"{where}: cannot read the port {text!r}")
    name, high, low = match.groups()
    if high is None:
        return name, None, None
    high = int(high)
    low = int(low) if low is not None else high
    if low > high:
        raise GateError(f"{where}: bit range {text!r} is not [msb:lsb]")
    return name, high, low


def read_roles():
    """({unit: [Role]}, {unit: cycles}) from reset_ports.txt, with every source checked."""
    roles = {}
    cycles = {}
    for number, text in enumerate(PORT_ROLES.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        where = f"{runner.rel(PORT_ROLES)}:{number}"
        fields = text.split()
        if len(fields) < 3:
            raise GateError(f"{where}: cannot read {text!r}")
        unit, role = fields[:2]
        if role == "cycles":
            if len(fields) != 3 or not fields[2].isdigit():
                raise GateError(f"{where}: cycles takes one number")
            cycles[unit] = int(fields[2])
            continue
        port, msb, lsb = parse_port(resolve_bits(fields[2], where), where)
        row = Role(unit, role, port, msb, lsb, line=number)
        rest = fields[3:]
        if role == "data":
            if not rest:
                raise GateError(f"{where}: a data row gives its reason")
            row.reason = " ".join(rest)
        elif role == "check" or role in DRIVEN_ROLES:
            # An apb row without a source is the read data output.
            if role != "check" and not (role == "apb" and not rest):
                if not rest:
                    raise GateError(f"{where}: an input names its source")
                row.source = resolve_bits(rest.pop(0), where)
            while rest:
                word = rest.pop(0)
                if word == "when" and rest and role in ("check", "known"):
                    row.when = rest.pop(0)
                elif word.startswith("=") and role == "config":
                    try:
                        row.start = int(word[1:], 0)
                    except ValueError:
                        raise GateError(f"{where}: cannot read the reset value {word!r}")
                elif VALUES.match(word) and role == "config":
                    low, high, step = VALUES.match(word).groups()
                    row.values = (int(low), int(high), int(step or 1))
                elif word == "low" and rest and role == "valid":
                    count = rest.pop(0)
                    if not count.isdigit():
                        raise GateError(f"{where}: low takes a number of cycles, not {count!r}")
                    row.hold = int(count)
                else:
                    raise GateError(f"{where}: cannot read {word!r}")
        else:
            raise GateError(f"{where}: unknown role {role!r}")
        roles.setdefault(unit, []).append(row)

    def covered(unit, port, bits, qualified):
        rows = [r for r in roles.get(unit, []) if r.port == port and r.role == "check"
                and (qualified or r.when is None)]
        if any(r.msb is None for r in rows):
            return True
        if bits is None:
            return False
        return all(any(r.lsb <= bit <= r.msb for r in rows) for bit in bits)

    for unit, rows in roles.items():
        for row in rows:
            if row.role == "sample" and row.source == "top":
                raise GateError(f"{unit}.{row.port}: a sample row names a unit output")
            if row.hold is not None:
                # The producer's run checks the hold, so it must be the unit that
                # drives the input in mk_top, not only the one the row names.
                if row.source == "top":
                    raise GateError(f"{unit}.{row.port}: a valid held low after reset names "
                                    f"the unit output whose run checks the hold")
                check_producer(unit, row)
            if row.source in (None, "top"):
                continue
            source = re.fullmatch(r"(\w+)\.(\w+(?:\[\d+(?::\d+)?\])?)", row.source)
            if not source:
                raise GateError(f"{unit}.{row.port}: cannot read the source {row.source}")
            name, high, low = parse_port(source.group(2), f"{unit}.{row.port}")
            bits = None if high is None else list(range(low, high + 1))
            if row.role == "sample":
                if not any(r.port == name for r in roles.get(source.group(1), [])):
                    raise GateError(f"{unit}.{row.port}: source {row.source} has no row")
            elif not covered(source.group(1), name, bits, row.when is not None):
                raise GateError(f"{unit}.{row.port}: source {row.source} is not a checked output")
    return roles, cycles


TOP_RTL = ROOT / "rtl/mk_top.v"
TOP_INSTANCE = re.compile(r"^\s*(mk_\w+)\s+(?:#\(.*?\)\s*)?(u_\w+)\s*\((.*?)\);", re.S | re.M)
TOP_PIN = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
RTL_OUTPUT = re.compile(r"^\s*output\s+(?:wire|reg)?\s*(?:signed\s*)?(?:\[[^\]]*\]\s*)?(\w+)\s*;", re.M)


def top_producers(unit, port):
    """[(module, port) or None] driving the input port of each instance of unit in mk_top.

    An entry is None where not exactly one unit output drives the net.
    """
    instances = [(module, dict(TOP_PIN.findall(body)))
                 for module, _, body in TOP_INSTANCE.findall(TOP_RTL.read_text())]
    consumers = [pins for module, pins in instances if module == unit and port in pins]
    if not consumers:
        raise GateError(f"{unit}.{port}: no connection in {runner.rel(TOP_RTL)}")
    producers = []
    for net in (pins[port] for pins in consumers):
        drivers = []
        for module, pins in instances:
            outputs = set(RTL_OUTPUT.findall((ROOT / f"rtl/{module}.v").read_text()))
            drivers += [(module, pin) for pin, expression in pins.items()
                        if expression == net and pin in outputs]
        producers.append(drivers[0] if len(drivers) == 1 else None)
    return producers


def check_producer(unit, row):
    """Refuse a held valid whose source is not the unit output that drives it in mk_top.

    The stage has six instances and its netlist is that of stage 1, so a unit
    with several instances takes the row when exactly one of them is driven
    from the source it names.
    """
    suffix = row.target()[len(row.port):]
    producers = top_producers(unit, row.port)
    named = [p for p in producers if p and row.source == f"{p[0]}.{p[1]}{suffix}"]
    if len(named) == 1:
        return
    where = f"{unit}.{row.port}: held low, but"
    if len(producers) > 1:
        raise GateError(f"{where} {len(named)} of {len(producers)} instances in "
                        f"{runner.rel(TOP_RTL)} take it from {row.source}")
    if producers[0] is None:
        raise GateError(f"{where} no single unit output drives it in {runner.rel(TOP_RTL)}")
    module, pin = producers[0]
    raise GateError(f"{where} {runner.rel(TOP_RTL)} drives it from {module}.{pin}, "
                    f"not {row.source}")


def held_outputs(roles, unit):
    """[(target, cycles, consumer)] of the outputs of a unit that feed a valid held low.

    A valid row with low <N> holds its input low for N cycles after reset, so
    the run of the unit that drives it must find the output low in those
    cycles. With low 0 the input is driven from the first reset edge on.
    """
    held = []
    for consumer, rows in roles.items():
        for row in rows:
            if not row.hold:
                continue
            name, port = row.source.split(".", 1)
            if name == unit:
                held.append((port, row.hold, f"{consumer}.{row.target()}"))
    return held


def register_map():
    """[(name, address)] of the register map in rtl/mk_defs.vh."""
    text = (ROOT / "rtl/mk_defs.vh").read_text()
    found = [(name, int(value, 16)) for name, value in REGISTER.findall(text)]
    if not found:
        raise GateError("no register offsets in rtl/mk_defs.vh")
    return found


def random_value(size, values=None):
    if values:
        low, high, step = values
        count = (high - low) // step + 1
        return f"({low} + {step} * (($random(seed) & 32'h7fff_ffff) % {count}))"
    words = (size + 31) // 32
    return "{" + ", ".join(["$random(seed)"] * words) + "}"


def check_coverage(unit, ports, rows):
    """Every port bit except clk and rst_n has exactly one row of a role fitting its direction."""
    declared = {name: (direction, msb, lsb) for direction, name, msb, lsb in ports}
    seen = {}
    for row in rows:
        if row.port not in declared:
            raise GateError(f"line {row.line}: {unit} netlist has no port {row.port}")
        direction, msb, lsb = declared[row.port]
        width = abs(msb - lsb) + 1 if msb is not None else 1
        if row.msb is not None and row.msb >= width:
            raise GateError(f"line {row.line}: {row.target()} is outside the {width}-bit port")
        if direction == "input" and row.role not in DRIVEN_ROLES + ("data",):
            raise GateError(f"line {row.line}: input {row.port} has the output role {row.role}")
        if direction == "output" and row.role not in OUTPUT_ROLES + ("data",):
            raise GateError(f"line {row.line}: output {row.port} has the input role {row.role}")
        if row.when and row.when.lstrip("|") not in declared:
            raise GateError(f"line {row.line}: {unit} has no port {row.when}")
        for bit in row.bits(width):
            if (row.port, bit) in seen:
                raise GateError(f"line {row.line}: {row.port}[{bit}] has a row already")
            seen[(row.port, bit)] = row
    missing = [f"{name}" for direction, name, msb, lsb in ports if name not in ("clk", "rst_n")
               and any((name, bit) not in seen
                       for bit in range(abs(msb - lsb) + 1 if msb is not None else 1))]
    if missing:
        raise GateError(f"{unit} ports without a row in {runner.rel(PORT_ROLES)}: "
                        f"{', '.join(missing)}")


def groups(row, width, when_width):
    """(target, condition) pairs of a qualified row.

    The bits split into one group per valid bit, or with when |<valid> the
    whole row is qualified by the OR of the valid bits.
    """
    bits = row.bits(width)
    if row.when.startswith("|") or when_width == 1:
        return [(row.target(), row.when)]
    if len(bits) % when_width:
        raise GateError(f"line {row.line}: {len(bits)} bits of {row.port} do not split into "
                        f"{when_width} groups of {row.when}")
    size = len(bits) // when_width
    low = bits[0]
    return [(f"{row.port}[{low + (index + 1) * size - 1}:{low + index * size}]",
             f"{row.when}[{index}]") for index in range(when_width)]


def hierarchical(path):
    """Reference of an instance path below dut; an escaped name ends at a space."""
    return "dut." + ".".join(f"{name} " if name.startswith("\\") else name for name in path)


def apb_include(declared):
    """APB master: a read of every register after reset, then random transfers."""
    missing = [name for name in APB_INPUTS + ("s_apb_pready", "s_apb_prdata")
               if name not in declared]
    if missing:
        raise GateError(f"apb rows, but no port {', '.join(missing)}")
    registers = register_map()
    lines = [f"  localparam integer APB_REGISTERS = {len(registers)};",
             "  localparam integer APB_IDLE = 0;",
             "  localparam integer APB_SETUP = 1;",
             "  localparam integer APB_ACCESS = 2;",
             "  integer apb_state;",
             "  integer apb_sweep;",
             "  reg     apb_done;",
             "",
             "  function [11:0] apb_address;",
             "    input integer index;",
             "    begin",
             "      case (index)"]
    for index, (name, address) in enumerate(registers):
        lines.append(f"        {index:<3}: apb_address = 12'h{address:03X};  // {name}")
    lines += ["        default: apb_address = 12'h000;",
              "      endcase",
              "    end",
              "  endfunction",
              "",
              "  function apb_array;",
              "    input integer index;",
              "    begin",
              "      case (index)"]
    arrays = [str(i) for i, (name, _) in enumerate(registers)
              if name.endswith("_BASE") or name == "BANK_DERIVED"]
    if arrays:
        lines.append(f"        {', '.join(arrays)}: apb_array = 1'b1;")
    lines += ["        default: apb_array = 1'b0;",
              "      endcase",
              "    end",
              "  endfunction",
              "",
              "  // Idle cycles and the address and data of an idle bus are unknown.",
              "  task apb_idle;",
              "    begin",
              "      s_apb_psel    = 1'b0;",
              "      s_apb_penable = 1'b0;",
              "      s_apb_pwrite  = 1'bx;",
              "      s_apb_paddr   = 12'hxxx;",
              "      s_apb_pwdata  = 32'hxxxx_xxxx;",
              "      s_apb_pstrb   = 4'hx;",
              "      s_apb_pprot   = 3'bxxx;",
              "    end",
              "  endtask",
              "",
              "  task apb_step;",
              "    integer pick;",
              "    begin",
              "      if (apb_state == APB_SETUP) begin",
              "        s_apb_penable = 1'b1;",
              "        apb_state     = APB_ACCESS;",
              "      end else if (apb_state != APB_ACCESS || apb_done) begin",
              "        if (apb_sweep < APB_REGISTERS) begin",
              "          s_apb_psel    = 1'b1;",
              "          s_apb_penable = 1'b0;",
              "          s_apb_pwrite  = 1'b0;",
              "          s_apb_paddr   = apb_address(apb_sweep);",
              "          s_apb_pwdata  = 32'hxxxx_xxxx;",
              "          s_apb_pstrb   = 4'h0;",
              "          s_apb_pprot   = $random(seed);",
              "          apb_sweep     = apb_sweep + 1;",
              "          apb_state     = APB_SETUP;",
              "        end else if ($random(seed) & 1) begin",
              "          pick          = ($random(seed) & 32'h7fff_ffff) % APB_REGISTERS;",
              "          s_apb_psel    = 1'b1;",
              "          s_apb_penable = 1'b0;",
              "          s_apb_pwrite  = $random(seed);",
              "          s_apb_paddr   = apb_address(pick);",
              "          if (apb_array(pick)) s_apb_paddr = s_apb_paddr + {$random(seed)} % 64 * 4;",
              "          if (($random(seed) & 15) == 0) s_apb_paddr = $random(seed);",
              "          s_apb_pwdata = $random(seed);",
              "          s_apb_pstrb  = s_apb_pwrite ? $random(seed) : 4'h0;",
              "          s_apb_pprot  = $random(seed);",
              "          apb_state    = APB_SETUP;",
              "        end else begin",
              "          apb_idle;",
              "          apb_state = APB_IDLE;",
              "        end",
              "      end",
              "      apb_done = 1'b0;",
              "    end",
              "  endtask",
              "",
              "  // A transfer ends at the edge after an access cycle with PREADY high. The",
              "  // read data is sampled there, as an APB master does.",
              "  task apb_sample;",
              "    begin",
              "      if (apb_state == APB_ACCESS && s_apb_pready === 1'b1) begin",
              "        apb_done = 1'b1;",
              "        if (s_apb_pwrite === 1'b0) begin",
              "          apb_reads = apb_reads + 1;",
              "          if (^s_apb_prdata === 1'bx && reports < MAX_REPORTS)",
              "            $display(\"ERROR: read of 12'h%h returned unknown bits\", s_apb_paddr);",
              "          probe(\"s_apb_prdata\", ^s_apb_prdata);",
              "        end",
              "      end",
              "    end",
              "  endtask",
              ""]
    return lines


def unit_include(unit, ports, rows, flops, holds=()):
    """Text of gate_unit.vh: port nets, the instance and the drive and probe tasks."""
    check_coverage(unit, ports, rows)
    declared = {name: (direction, msb, lsb) for direction, name, msb, lsb in ports}
    for target, _, consumer in holds:
        name, msb, _ = parse_port(target, consumer)
        if name not in declared or declared[name][0] != "output":
            raise GateError(f"{consumer} is held low after reset, but {unit} has no output {name}")
        _, high, low = declared[name]
        if msb is not None and msb > (abs(high - low) if high is not None else 0):
            raise GateError(f"{consumer}: {target} is outside the port of {unit}")

    def width_of(name):
        _, msb, lsb = declared[name]
        return abs(msb - lsb) + 1 if msb is not None else 1

    def when_width(row):
        name = row.when.lstrip("|")
        when_rows = [r for r in rows if r.port == name]
        if len(when_rows) == 1 and when_rows[0].msb is not None:
            return len(when_rows[0].bits(width_of(name)))
        return width_of(name)

    lines = []
    for direction, name, msb, lsb in ports:
        bits = f"[{msb}:{lsb}] " if msb is not None else ""
        if name not in ("clk", "rst_n"):
            lines.append(f"  {'reg ' if direction == 'input' else 'wire'} {bits}{name};")
    connections = [f"      .{name}({name})" for _, name, _, _ in ports]
    lines.append(f"\n  {unit} dut (\n" + ",\n".join(connections) + "\n  );\n")

    uses_apb = any(row.role == "apb" for row in rows)
    lines.append(f"  localparam USES_APB = {1 if uses_apb else 0};")
    lines.append("  integer apb_reads;\n")
    if uses_apb:
        lines += apb_include(declared)
    lines.append("  task init_unit;\n    begin\n      apb_reads = 0;")
    if uses_apb:
        lines.append("      apb_state = APB_IDLE;\n      apb_sweep = 0;\n      apb_done  = 1'b0;")
    lines.append("    end\n  endtask\n")

    # Inputs
    lines.append("  task drive_inputs;\n    input integer phase;\n    begin")
    lines.append("      if (phase == PHASE_START) begin")
    for direction, name, _, _ in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            lines.append(f"        {name} = {{{width_of(name)}{{1'bx}}}};")
    lines.append("      end else begin")
    inputs = [row for row in rows if declared[row.port][0] == "input"]
    for row in sorted(inputs, key=lambda r: r.when is not None):
        target = row.target()
        size = len(row.bits(width_of(row.port)))
        unknown = f"{{{size}{{1'bx}}}}"
        top = row.source == "top"
        if row.role == "data":
            lines.append(f"        {target} = {unknown};")
        elif row.role == "apb":
            lines.append(f"        if (phase == PHASE_RESET) {target} = {unknown};")
        elif row.role in ("valid", "strobe"):
            # A valid from another unit leaves a register that the last reset
            # edge loaded, so it is low in the first cycle after reset as well.
            idle = unknown if top else f"{{{size}{{1'b0}}}}"
            chance = "($random(seed) & 3) != 0" if row.role == "valid" else \
                "cycle >= QUIET_CYCLES && ($random(seed) & 31) == 0"
            # With low 0 the valid is driven from the first reset edge on, as a
            # producer whose reset value may be high drives it.
            hold = 1 if row.hold is None else row.hold
            held = "phase == PHASE_RESET" if top else \
                "1'b0" if hold == 0 else f"phase == PHASE_RESET || cycle < {hold}"
            lines.append(f"        if ({held}) {target} = {idle};")
            for index, bit in enumerate(row.bits(width_of(row.port))):
                single = f"{row.port}[{bit}]" if declared[row.port][1] is not None else row.port
                lines.append(f"        else {single} = {chance};" if index == 0 else
                             f"        if (!({held})) {single} = {chance};")
        elif row.role == "config":
            if row.start is None:
                raise GateError(f"line {row.line}: config row without its reset value")
            lines.append(f"        if (first_drive) {target} = {size}'h{row.start:x};")
            lines.append(f"        else if (phase == PHASE_RUN && ($random(seed) & 511) == 0)")
            lines.append(f"          {target} = {random_value(size, row.values)};")
        elif row.when is None:
            if top:
                lines.append(f"        if (phase == PHASE_RESET) {target} = {unknown};")
                lines.append(f"        else {target} = {random_value(size)};")
            else:
                lines.append(f"        {target} = {random_value(size)};")
        else:
            pairs = groups(row, width_of(row.port), when_width(row))
            for group, valid in pairs:
                group_size = size // len(pairs)
                lines.append(f"        {group} = {valid} === 1'b1 ? {random_value(group_size)} "
                             f": {{{group_size}{{1'bx}}}};")
    if uses_apb:
        lines.append("        if (phase == PHASE_RUN) apb_step;")
    lines.append("      end\n    end\n  endtask\n")

    # Outputs
    probes = []
    for row in rows:
        if declared[row.port][0] != "output" or row.role != "check":
            continue
        if row.when is None:
            probes.append(f'      probe("{row.target()}", ^{row.target()});')
            continue
        for group, valid in groups(row, width_of(row.port), when_width(row)):
            probes.append(f'      if ({valid} === 1\'b1) probe("{group}", ^{group});')
    lines.append(f"  localparam integer PROBES = {len(probes)};")
    lines.append(f"  localparam integer HOLD_CYCLES = {max([0] + [n for _, n, _ in holds])};\n")
    lines.append("  task probe_all;\n    begin")
    lines += probes
    if uses_apb:
        lines.append("      if (cycle >= 0) apb_sample;")
    lines.append("    end\n  endtask\n")

    lines.append("  task probe_holds;\n    begin")
    for target, cycles, consumer in holds:
        lines.append(f'      if (cycle < {cycles}) '
                     f'hold_probe("{target}", "{consumer}", {cycles}, |{target});')
    lines.append("    end\n  endtask\n")

    lines.append(f"  localparam integer STATE_PROBES = {len(flops)};\n")
    lines.append("  task probe_state;\n    begin")
    for path, pin in flops:
        label = ".".join(name.lstrip("\\").strip() for name in path).replace('"', "")
        lines.append(f'      probe("{label}", ^{hierarchical(path)}.{pin});')
    lines.append("    end\n  endtask")
    return "\n".join(lines) + "\n"


def reset_run(args, name, unit, netlist):
    """Build the reset bench on one netlist and run it for every reset length.

    Returns (status, detail, seconds).
    """
    directory = args.build / "reset" / name
    directory.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    roles, cycles = read_roles()
    rows = roles.get(unit)
    if not rows:
        return "FAIL", f"no rows for {unit} in {runner.rel(PORT_ROLES)}", 0.0
    check_cycles = args.check_cycles or cycles.get(unit)
    if not check_cycles:
        return "FAIL", f"no cycles row for {unit} in {runner.rel(PORT_ROLES)}", 0.0
    try:
        ports = boundary.read_ports(netlist, unit)
    except SystemExit as error:
        return "FAIL", str(error), 0.0
    flops = reset_flops(netlist.read_text(errors="replace"), unit)
    holds = held_outputs(roles, unit)
    (directory / "gate_unit.vh").write_text(unit_include(unit, ports, rows, flops, holds))
    sources = cell_models(args) + [str(MACRO_MODEL), str(netlist), str(RESET_BENCH)]
    command_file = directory / "files.f"
    write_list(command_file, [f"+incdir+{directory}"] + sources, f"X-start reset bench, {name}")

    image = directory / "tb_gate_reset.vvp"
    code, _ = runner.run_command(["iverilog", "-g2005", "-o", image, "-s", "tb_gate_reset",
                                  "-c", command_file], directory / "build.log", args.build_timeout)
    if code != 0:
        return "FAIL", f"iverilog failed, see {runner.rel(directory / 'build.log')}", \
            time.monotonic() - start
    passed = []
    for reset_cycles in args.reset_cycles:
        log = directory / f"run_reset{reset_cycles}.log"
        plusargs = [f"+reset_cycles={reset_cycles}", f"+check_cycles={check_cycles}",
                    f"+seed={args.seed}"]
        code, _ = runner.run_command(["vvp", "-n", image] + plusargs, log, args.timeout)
        lines = log.read_text(errors="replace").splitlines()
        failed = [line for line in lines if "TEST FAILED" in line or "ERROR" in line]
        label = f"reset {reset_cycles}"
        if code is None:
            return "FAIL", f"{label}: timed out", time.monotonic() - start
        if failed:
            return "FAIL", f"{label}: {failed[0].strip()[:200]}", time.monotonic() - start
        if code != 0 or not any("TEST PASSED" in line for line in lines):
            return "FAIL", f"{label}: exit {code}, no TEST PASSED line", time.monotonic() - start
        summary = next(line for line in lines if "TEST PASSED" in line).strip()
        passed.append(f"{label}: {summary.replace('TEST PASSED: ', '')}")
    return "PASS", "; ".join(passed), time.monotonic() - start


# Top-level outputs and the bits of them that are control, all driven by unit
# outputs. TUSER bits 31:16 carry the clip flags, which are set from samples.
TOP_CONTROL = {"m_axis_tvalid": None, "m_axis_tuser": list(range(16)) + list(range(32, 40)),
               "cal_inject": None, "cal_dac_word": None, "irq": None, "s_apb_pready": None,
               "s_apb_pslverr": None, "s_apb_prdata": None}
GLUE_INSTANCE = re.compile(r"^\s*(mk_\w+)\s+(?:#\(\n.*?\n\s*\)\s+)?(\\\S+|\w+)\s*\((.*?)\n\s*\);",
                           re.S | re.M)
GLUE_PIN = re.compile(r"\.(\w+)\((.*?)\)(?=,\n|\n)", re.S)
GLUE_DECLARATION = re.compile(r"^\s*(input|output|wire)\s*(?:\[(\d+):(\d+)\])?\s*(\\\S+|\w+)\s*;", re.M)


def glue_bits(expression, widths):
    """Net bits of a pin expression of the glue netlist, most significant first."""
    expression = expression.strip()
    if expression.startswith("{"):
        return [bit for item in expression[1:-1].split(",") for bit in glue_bits(item, widths)]
    constant = re.fullmatch(r"(\d+)'[hbd]\w+", expression)
    if constant:
        return ["constant"] * int(constant.group(1))
    name = expression.lstrip("\\").strip()
    if re.fullmatch(r"\w+\[\d+\]", name) or name not in widths:
        return [name]
    msb, lsb = widths[name]
    step = -1 if msb >= lsb else 1
    return [f"{name}[{index}]" for index in range(msb, lsb + step, step)]


def glue_check(args):
    """Check that the glue wires every input the reset check drives known to a checked output.

    The glue holds no cells, so its X-start property is its wiring. Every
    driven input of a unit must be wired to the output its row names, and that
    output bit must be one the check of its own unit finds known (a sample row
    names an output that may be unknown). A top-level input must be wired to
    the top-level port, and every control bit of a top-level output to a
    checked unit output. Returns (status, detail).
    """
    found = find_netlists(args, ["glue"] + [u for u in UNITS if u != "glue"])
    text = found["glue"][0].read_text(errors="replace")
    top = text[text.index("module mk_top("):]
    widths = {}
    directions = {}
    for direction, msb, lsb, name in GLUE_DECLARATION.findall(top.split(");", 1)[1]):
        name = name.lstrip("\\")
        if msb:
            widths[name] = (int(msb), int(lsb))
        if direction != "wire":
            directions[name] = direction
    roles, _ = read_roles()

    port_widths = {}
    checked = set()
    for unit, rows in roles.items():
        if unit not in found:
            continue
        ports = boundary.read_ports(found[unit][0], unit)
        port_widths[unit] = {name: abs(msb - lsb) + 1 if msb is not None else 1
                             for _, name, msb, lsb in ports}
        for row in rows:
            if row.role in ("check", "apb") and row.port in port_widths[unit]:
                for bit in row.bits(port_widths[unit][row.port]):
                    checked.add((unit, row.port, bit))

    driver = {}
    for name, direction in directions.items():
        if direction == "input":
            for bit in glue_bits(name, widths):
                driver[bit] = ("top", name)
    instances = []
    for module, instance, body in GLUE_INSTANCE.findall(top):
        ports = {name: (direction, msb, lsb) for direction, name, msb, lsb
                 in boundary.read_ports(found[module][0], module)}
        pins = {}
        for pin, expression in GLUE_PIN.findall(body + "\n"):
            pins[pin] = glue_bits(expression, widths)
            if ports[pin][0] == "output":
                for index, bit in enumerate(reversed(pins[pin])):
                    driver[bit] = (module, pin, index)
        instances.append((module, instance.lstrip("\\").strip(), pins))
    if len(instances) != len(UNITS) - 2 + 6:
        return "FAIL", f"{len(instances)} unit instances in the glue netlist"

    def known(bit):
        source = driver.get(bit)
        return source is not None and source[0] != "top" and tuple(source) in checked

    errors = []
    driven = 0
    for module, instance, pins in instances:
        for row in roles.get(module, []):
            if row.role not in DRIVEN_ROLES or row.source is None:
                continue
            if row.port not in pins:
                errors.append(f"{instance}.{row.port} is not connected")
                continue
            bits = list(reversed(pins[row.port]))
            named = re.fullmatch(r"(\w+)\.(\w+)(?:\[(\d+)(?::(\d+))?\])?", row.source)
            for position, index in enumerate(row.bits(len(bits))):
                net = bits[index]
                driven += 1
                if row.source == "top":
                    good = driver.get(net, ("none",))[0] == "top"
                elif module == "mk_gsi_stage":
                    # The stages form a chain, so the row names the source of stage 1 only.
                    good = known(net) or row.role == "sample"
                else:
                    low = int(named.group(4) or named.group(3)) if named.group(3) else None
                    wanted = (named.group(1), named.group(2),
                              low + position if low is not None else index)
                    good = driver.get(net) == wanted and (known(net) or row.role == "sample")
                if not good:
                    errors.append(f"{instance}.{row.port}[{index}] ({row.role}, source "
                                  f"{row.source}) is driven by {driver.get(net, 'nothing')}")
    controls = 0
    for port, bits in TOP_CONTROL.items():
        nets = list(reversed(glue_bits(port, widths)))
        for index in (bits if bits is not None else range(len(nets))):
            controls += 1
            if not known(nets[index]):
                errors.append(f"top-level {nets[index]} is driven by "
                              f"{driver.get(nets[index], 'nothing')}")
    if errors:
        for error in errors[:40]:
            print(f"ERROR: {error}")
        return "FAIL", f"{len(errors)} inputs or outputs not driven by checked outputs: {errors[0]}"
    return "PASS", (f"glue wiring: {driven} driven unit input bits and {controls} top-level "
                    f"control bits wired to checked outputs, {len(instances)} instances")


def stage_shell(netlist, target):
    """Write the stage netlist's own module with every kept module as an X source.

    The whole stage does not fit Icarus. Its tags and their valid bits are
    made in the stage's own module, so the kept modules, which hold only
    datapath without reset, are replaced by modules whose outputs are always
    unknown. A tag bit that the check finds known then does not depend on them.
    """
    text = netlist.read_text(errors="replace")
    start = text.index("module mk_gsi_stage(")
    end = text.index("endmodule", start) + len("endmodule")
    shell = text[start:end]
    kept = sorted(set(re.findall(r"^\s*(\\mk_gsi_\S+)\s+\S+\s*\(", shell, re.M)))
    if not kept:
        raise GateError(f"no kept modules in the stage module of {runner.rel(netlist)}")
    stubs = []
    for module in kept:
        ports = boundary.read_ports(netlist, module)
        lines = [f"module {module} ({', '.join(name for _, name, _, _ in ports)});"]
        for direction, name, msb, lsb in ports:
            bits = f" [{msb}:{lsb}]" if msb is not None else ""
            lines.append(f"  {direction}{bits} {name};")
            if direction == "output":
                width = abs(msb - lsb) + 1 if msb is not None else 1
                lines.append(f"  assign {name} = {{{width}{{1'bx}}}};")
        stubs.append("\n".join(lines) + "\nendmodule\n")
    target.write_text(f"// Stage module of {runner.rel(netlist)} with its kept modules as X sources\n"
                      + shell + "\n\n" + "\n".join(stubs))
    return len(kept)


def command_reset(args):
    read_roles()
    status = 0
    lines = []
    for unit in args.units:
        if unit == "glue":
            start = time.monotonic()
            try:
                result, detail = glue_check(args)
            except GateError as error:
                result, detail = "FAIL", f"not run: {error}"
            seconds = time.monotonic() - start
        else:
            try:
                (netlist, _, _), = find_netlists(args, [unit]).values()
                if unit == "mk_gsi_stage":
                    shell = args.build / "reset" / unit / "mk_gsi_stage_shell.v"
                    shell.parent.mkdir(parents=True, exist_ok=True)
                    stage_shell(netlist, shell)
                    netlist = shell
                result, detail, seconds = reset_run(args, unit, unit, netlist)
            except GateError as error:
                result, detail, seconds = "FAIL", f"not run: {error}", 0.0
        if result != "PASS":
            status = 1
        line = f"{result:6} {unit:14} {seconds:7.1f} s  {detail}"
        lines.append(line)
        print(line, flush=True)
    args.build.mkdir(parents=True, exist_ok=True)
    table = args.build / "reset_table.txt"
    units = set(args.units)
    earlier = [line for line in (table.read_text().splitlines() if table.is_file() else [])
               if len(line.split()) < 2 or line.split()[1] not in units]
    table.write_text("\n".join(earlier + lines) + "\n")
    return status


# -----------------------------------------------------------------------------
# Scratch copy with one flop's reset taken out
# -----------------------------------------------------------------------------
INSTANCE = re.compile(r"^\s*([A-Za-z_]\w*)\s+(\\\S+|[A-Za-z_]\w*)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)")
OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "GCLK"}


MODULE_HEADER = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(", re.M)


def module_spans(text):
    """{module: (start, end)} of every module of a netlist."""
    spans = {}
    for match in MODULE_HEADER.finditer(text):
        end = text.find("\nendmodule", match.end())
        if end < 0:
            raise GateError(f"module {match.group(1)} has no endmodule")
        spans[match.group(1)] = (match.start(), end)
    return spans


def instance_path(text, spans, module, top):
    """Instance names from top down to the one instance of a module kept by synthesis."""
    path = []
    while module != top:
        found = []
        for parent, (start, end) in spans.items():
            pattern = re.compile(rf"^\s*{re.escape(module)}\s+(\\\S+|[A-Za-z_]\w*)\s*\(", re.M)
            found += [(parent, m.group(1)) for m in pattern.finditer(text, start, end)]
        if len(found) != 1:
            raise GateError(f"{len(found)} instances of module {module}")
        module, instance = found[0]
        path.insert(0, instance)
    return path


def parse_cells(text, start=0, end=None):
    """Cells of the text, or of one module of it given its span.

    Synthesis names nets per module, so a netlist with kept modules is read
    one module at a time, or nets of different modules would be joined.
    """
    cells = []
    for match in INSTANCE.finditer(text, start, len(text) if end is None else end):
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


def front_gate(flop, driver, reset, readers=None):
    """Gate in front of the D pin of a flop, through any repeaters between them.

    The mapping puts buffers and inverters between the reset gate and D where
    the gate output has a high load, so repeaters without a reset input are
    passed. With readers given, every net on the way must feed the next cell
    alone, so that an edit of the gate reaches this flop only. Returns None
    where no gate is found.
    """
    net = flop["pins"].get("D")
    passed = set()
    while net is not None and net not in passed:
        passed.add(net)
        gate = driver.get(net)
        if gate is None or gate["kind"].startswith("DFF"):
            return None
        if readers is not None and len(readers.get(net, [])) != 1:
            return None
        inputs = [n for p, n in gate["pins"].items() if p not in OUTPUT_PINS]
        buffer = gate["kind"].startswith(("BUF", "INV")) and len(gate["pins"]) == 2
        if not buffer or any(n in reset for n in inputs):
            return gate
        net = gate["pins"].get("A")
    return None


def reset_flops(text, top):
    """Flops whose D pin is driven by a gate with a reset input, as (instance path, output pin).

    Buffers and inverters between that gate and D are passed. Yosys also names
    flops after synchronous-reset cells where a data register loads a constant
    under some condition, so names are not used. A reset that the mapping moved upstream
    of the gate in front of D is not found, and in a kept module only a net
    named rst_n is followed.
    """
    spans = module_spans(text)
    if top not in spans:
        raise GateError(f"no module {top} in the netlist")
    flops = []
    for module, (start, end) in spans.items():
        cells = parse_cells(text, start, end)
        driver = {}
        for cell in cells:
            for pin, net in cell["pins"].items():
                if pin in OUTPUT_PINS:
                    driver[net] = cell
        active_high, inverted = reset_nets(cells)
        found = []
        for cell in cells:
            if not cell["kind"].startswith("DFF"):
                continue
            gate = front_gate(cell, driver, active_high | inverted)
            inputs = [n for p, n in gate["pins"].items() if p not in OUTPUT_PINS] if gate else []
            if any(n in active_high or n in inverted for n in inputs):
                output = "QN" if "QN" in cell["pins"] else "Q"
                found.append((cell["name"], output))
        if found:
            path = instance_path(text, spans, module, top)
            flops += [(tuple(path + [name]), output) for name, output in found]
    return flops


def flop_label(name):
    """Register bit of a flop instance name, without the escape and the cell suffix."""
    return re.sub(r"\$_\w+$", "", name.lstrip("\\").strip())


def break_reset(netlist, port, scratch, flop_name, top):
    """Copy netlist with the reset of one flop taken out.

    The flop is the one named, or else one in the fan-in of port in the top
    module, nearest first. The reset gate in front of the flop gets its reset
    input tied to the inactive level. Returns a description of the edit.
    """
    text = netlist.read_text()
    spans = module_spans(text)
    module = top
    if flop_name:
        holders = [name for name, (start, end) in spans.items()
                   if any(cell["kind"].startswith("DFF") and flop_label(cell["name"]) == flop_name
                          for cell in parse_cells(text, start, end))]
        if len(holders) > 1:
            raise GateError(f"flop {flop_name} in {len(holders)} modules of {runner.rel(netlist)}")
        module = holders[0] if holders else top
    if module not in spans:
        raise GateError(f"no module {module} in {runner.rel(netlist)}")
    cells = parse_cells(text, *spans[module])
    driver = {}
    readers = {}
    for cell in cells:
        for pin, net in cell["pins"].items():
            if pin in OUTPUT_PINS:
                driver[net] = cell
            else:
                readers.setdefault(net, []).append(cell)

    active_high, inverted = reset_nets(cells)

    if flop_name:
        order = [cell for cell in cells if cell["kind"].startswith("DFF")
                 and flop_label(cell["name"]) == flop_name]
        if not order:
            raise GateError(f"no flop {flop_name} in {runner.rel(netlist)}")
    else:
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
        # reset, while a pipeline flop is flushed from known inputs, so flops
        # in a loop are taken first.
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
        gate = front_gate(flop, driver, active_high | inverted, readers)
        if gate is None:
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
                edit = f"{gate['kind']} {gate['name']} pin {pin} tied to {level}"
                return flop_label(flop["name"]), edit
    where = flop_name if flop_name else f"the fan-in of {port}"
    raise GateError(f"no flop with a reset gate of its own in {where}")


def read_breaks():
    """Rows of reset_breaks.txt as (name, unit, port, flop or None)."""
    rows = []
    for number, text in enumerate(BREAK_TABLE.read_text().splitlines(), 1):
        text = text.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) != 4:
            raise GateError(f"{runner.rel(BREAK_TABLE)}:{number}: cannot read {text!r}")
        name, unit, port, flop = fields
        port = resolve_bits(port, f"{runner.rel(BREAK_TABLE)}:{number}")
        rows.append((name, unit, port, None if flop == "-" else flop))
    return rows


def command_break(args):
    rows = read_breaks()
    if args.breaks != ["all"]:
        unknown = [name for name in args.breaks if name not in {row[0] for row in rows}]
        if unknown:
            raise GateError(f"no removal {', '.join(unknown)} in {runner.rel(BREAK_TABLE)}")
        rows = [row for row in rows if row[0] in args.breaks]
    lines = []
    missed = 0
    for name, unit, port, flop in rows:
        scratch = args.build / "reset" / f"break_{name}" / f"{unit}_no_reset.v"
        scratch.parent.mkdir(parents=True, exist_ok=True)
        try:
            (netlist, _, _), = find_netlists(args, [unit]).values()
            if unit == "mk_gsi_stage":
                shell = scratch.parent / "mk_gsi_stage_shell.v"
                stage_shell(netlist, shell)
                netlist = shell
            taken, edit = break_reset(netlist, port, scratch, flop, unit)
            print(f"{name}: scratch netlist {runner.rel(scratch)}, flop {taken}, {edit}",
                  flush=True)
            result, detail, seconds = reset_run(args, f"break_{name}", unit, scratch)
            if result == "PASS":
                outcome = "MISSED"
            # A held output without its reset fails the hold probe first, as
            # not low, which is unknown there.
            elif re.search(r"unknown in cycle|returned unknown| not low ", detail):
                outcome = "found"
            else:
                outcome = "NOT RUN"
        except GateError as error:
            taken, outcome, detail, seconds = flop or "-", "NOT RUN", str(error), 0.0
        if outcome != "found":
            missed += 1
        line = f"{outcome:8} {name:18} {unit:14} {taken:28} {seconds:7.1f} s  {detail}"
        lines.append(line)
        print(line, flush=True)
    args.build.mkdir(parents=True, exist_ok=True)
    (args.build / "reset_break_table.txt").write_text("\n".join(lines) + "\n")
    print(f"{len(rows) - missed} of {len(rows)} removals found")
    return 1 if missed else 0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    global PORT_ROLES
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("command", choices=["sim", "reset", "break"])
    parser.add_argument("--build", default="build/gate", help="build folder")
    parser.add_argument("--syn", default="build/syn", help="synthesis folder of make synth")
    parser.add_argument("--state", help="folder of the digests of the current sources, "
                                        "one <unit>.txt each")
    parser.add_argument("--units", default=" ".join(UNITS),
                        help="units to take from netlists, space or comma separated, and joined "
                             "by + to share one build (glue is mk_top)")
    parser.add_argument("--netlist", action="append", default=[],
                        help="unit=path, a netlist other than the one of make synth")
    parser.add_argument("--tests", default="smoke,mode_change", help="top-level tests")
    parser.add_argument("--cells", default=os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"),
                                                         "platforms/asap7/verilog/stdcell"),
                        help="ASAP7 cell models")
    parser.add_argument("--pdk-flops", action="store_true",
                        help="sim: the PDK's flop primitives under Verilator as well")
    parser.add_argument("--python", default=sys.executable, help="Python of the project venv")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--timeout", type=int, default=3600, help="limit per run, s")
    parser.add_argument("--build-timeout", type=int, default=7200, help="limit per build, s")
    parser.add_argument("--reset-cycles", default="1,4",
                        help="reset: clocks with rst_n low, one run for each")
    parser.add_argument("--check-cycles", type=int, default=0,
                        help="reset: clocks checked after reset, in place of the cycles rows")
    parser.add_argument("--ports", default=str(PORT_ROLES),
                        help="reset, break: port roles in place of dv/gate/reset_ports.txt")
    parser.add_argument("--breaks", default="all",
                        help="break: names of dv/gate/reset_breaks.txt rows, or all")
    args = parser.parse_args()

    args.build = (ROOT / args.build).resolve()
    args.syn = (ROOT / args.syn).resolve()
    args.state = (ROOT / args.state).resolve() if args.state else None
    args.cells = Path(args.cells)
    PORT_ROLES = (ROOT / args.ports).resolve()
    args.batches = [item.split("+") for item in re.split(r"[,\s]+", args.units) if item]
    args.units = [unit for batch in args.batches for unit in batch]
    args.tests = [t for t in re.split(r"[,\s]+", args.tests) if t]
    args.reset_cycles = [int(n) for n in re.split(r"[,\s]+", args.reset_cycles) if n]
    args.breaks = [n for n in re.split(r"[,\s]+", args.breaks) if n]
    unknown = [u for u in args.units if u not in UNITS and u not in STAGE_PARTS and u != STAGE_TOP]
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
