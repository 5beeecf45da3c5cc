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
       unknown. The outputs named in dv/gate/reset_ports.txt must be known
       in every cycle after reset. The stage runs with its kept modules as X
       sources, and the glue is checked for its wiring.
break  the reset check on a scratch copy of a netlist with the reset of one
       flop taken out, which must fail.
"""

import argparse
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
    entries += cell_models(args, verilator=True)
    entries += [str(n) for n in list(replacements) + list(netlists)]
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
            if STAGE_TOP in units:
                netlists.append(found[STAGE_TOP][0])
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


# Top-level outputs that must be known after reset, all driven by unit outputs
TOP_CONTROL = ["m_axis_tvalid", "m_axis_tuser", "cal_inject", "irq", "s_apb_pready",
               "s_apb_pslverr"]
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
    idle or known input of a unit must be driven by an output that the reset
    check of its own unit finds known (or by a top-level input where the row
    says top), and every top-level control output by a checked unit output.
    Returns (status, detail).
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
    roles = read_roles()
    checked = {(unit, port, bit) for unit, rows in roles.items()
               for role, port, bit, _ in rows if role == "check"}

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
        if source is None or source[0] == "top":
            return False
        module, pin, index = source
        return (module, pin, None) in checked or (module, pin, index) in checked

    errors = []
    for module, instance, pins in instances:
        for role, port, bit, source in roles.get(module, []):
            if role == "check":
                continue
            if port not in pins:
                errors.append(f"{instance}.{port} is not connected")
                continue
            bits = list(reversed(pins[port]))
            named = re.fullmatch(r"(\w+)\.(\w+)(?:\[(\d+)\])?", source or "")
            for index in ([bit] if bit is not None else range(len(bits))):
                net = bits[index]
                if source == "top":
                    good = driver.get(net, ("none",))[0] == "top"
                elif module == "mk_gsi_stage":
                    # The stages form a chain, so the row names the source of stage 1 only.
                    good = known(net)
                else:
                    wanted = (named.group(1), named.group(2),
                              int(named.group(3)) if named.group(3) else index)
                    good = known(net) and driver.get(net) == wanted
                if not good:
                    errors.append(f"{instance}.{port}[{index}] ({role}, source {source}) is "
                                  f"driven by {driver.get(net, 'nothing')}")
    for port in TOP_CONTROL:
        for net in glue_bits(port, widths):
            if not known(net):
                errors.append(f"top-level {net} is driven by {driver.get(net, 'nothing')}")
    if errors:
        for error in errors[:40]:
            print(f"ERROR: {error}")
        return "FAIL", f"{len(errors)} inputs or outputs not driven by checked outputs: {errors[0]}"
    inputs = sum(1 for module, _, _ in instances for role, _, _, _ in roles.get(module, [])
                 if role != "check")
    return "PASS", (f"glue wiring: {inputs} idle or known unit inputs and {len(TOP_CONTROL)} "
                    f"top-level control outputs driven by checked outputs, {len(instances)} instances")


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
                result, detail, seconds = reset_run(args, unit, unit, netlist, reset_plusargs(args))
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
    if unit == "mk_gsi_stage":
        shell = scratch.parent / "mk_gsi_stage_shell.v"
        stage_shell(netlist, shell)
        netlist = shell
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
    parser.add_argument("--reset-cycles", type=int, default=4, help="clocks with rst_n low")
    parser.add_argument("--check-cycles", type=int, default=128, help="clocks checked after reset")
    parser.add_argument("--x-inputs", action="store_true",
                        help="reset: drive the top-level data inputs X as well")
    parser.add_argument("--port", default="m_axis_tvalid", help="break: output port whose fan-in is cut")
    args = parser.parse_args()

    args.build = (ROOT / args.build).resolve()
    args.syn = (ROOT / args.syn).resolve()
    args.state = (ROOT / args.state).resolve() if args.state else None
    args.cells = Path(args.cells)
    args.batches = [item.split("+") for item in re.split(r"[,\s]+", args.units) if item]
    args.units = [unit for batch in args.batches for unit in batch]
    args.tests = [t for t in re.split(r"[,\s]+", args.tests) if t]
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
