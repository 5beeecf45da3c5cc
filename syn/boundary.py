#!/usr/bin/env python3
# =============================================================================
# boundary.py : unit boundary flops for the glue timing
# =============================================================================
"""Write one module per unit of mk_top with a flop on every port bit.

The ports of each unit are read from its synthesized netlist. Every input bit
ends at the D pin of one DFFHQNx1 (the capture flop) and every output bit is
driven by one (the launch flop), all clocked by the unit's clk port. The glue
of mk_top is synthesized with these modules as black boxes, and OpenSTA then
times the glue from register to register.
"""

import argparse
import re
import sys
from pathlib import Path

FLOP = "DFFHQNx1_ASAP7_75t_R"
CLOCK = "clk"
DECLARATION = re.compile(r"^\s*(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*([A-Za-z_][\w$]*)\s*;")


def read_ports(netlist, unit):
    """Ports of module unit in a Verilog netlist as [(direction, name, msb, lsb)]."""
    start = re.compile(rf"^\s*module\s+{re.escape(unit)}\s*\(")
    ports = None
    with open(netlist, errors="replace") as text:
        for line in text:
            if ports is None:
                if start.match(line):
                    ports = []
                continue
            if re.match(r"^\s*endmodule\b", line):
                break
            match = DECLARATION.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                ports.append((direction, name, int(msb) if msb else None,
                              int(lsb) if lsb else None))
            elif ports and not re.match(r"^\s*(wire|reg|input|output|inout|\(\*|//)", line) \
                    and line.strip():
                # Declarations come first, so the first instance ends them.
                break
    if not ports:
        raise SystemExit(f"ERROR: no ports of {unit} in {netlist}")
    return ports


def write_module(unit, ports):
    lines = [f"module {unit} ({', '.join(p[1] for p in ports)});"]
    for direction, name, msb, lsb in ports:
        if direction == "inout":
            raise SystemExit(f"ERROR: {unit} port {name} is an inout and has no boundary flop")
        bits = f" [{msb}:{lsb}]" if msb is not None else ""
        lines.append(f"  {direction}{bits} {name};")
    if not any(name == CLOCK and direction == "input" for direction, name, _, _ in ports):
        raise SystemExit(f"ERROR: {unit} has no {CLOCK} input")

    count = 0
    for direction, name, msb, lsb in ports:
        if name == CLOCK:
            continue
        if msb is None:
            pins = [name]
        else:
            step = 1 if msb >= lsb else -1
            pins = [f"{name}[{bit}]" for bit in range(lsb, msb + step, step)]
        for pin in pins:
            count += 1
            if direction == "input":
                lines.append(f"  {FLOP} boundary_{count} (.CLK({CLOCK}), .D({pin}), .QN());")
            else:
                lines.append(f"  {FLOP} boundary_{count} (.CLK({CLOCK}), .D(1'b0), .QN({pin}));")
    lines.append("endmodule")
    return "\n".join(lines) + "\n", count


# Yosys writes the parameters of a black-box instance as "name #(...) instance (".
INSTANCE_PARAMETERS = re.compile(r"[ \t]*#\(\n(?:[ \t]*\.\w+\([^()\n]*\),?\n)*[ \t]*\)(?=[ \t]+\S+[ \t]*\()")


def strip_parameters(source, target):
    """Copy a glue netlist without parameter values on its instances."""
    text, count = INSTANCE_PARAMETERS.subn("", Path(source).read_text(errors="replace"))
    if "#(" in text:
        raise SystemExit(f"ERROR: {source} has a parameter block that cannot be read")
    Path(target).write_text(text)
    return count


def main():
    parser = argparse.ArgumentParser(description="Boundary flops of the units of mk_top")
    parser.add_argument("output", help="boundary netlist to write")
    parser.add_argument("units", nargs="+", metavar="unit=netlist")
    parser.add_argument("--glue", nargs=2, metavar=("NETLIST", "COPY"),
                        help="also copy the glue netlist for OpenSTA without instance parameters")
    args = parser.parse_args()

    modules = ["// Boundary flops of the units of mk_top, written by syn/boundary.py\n"]
    for item in args.units:
        unit, _, netlist = item.partition("=")
        if not Path(netlist).is_file():
            print(f"ERROR: {netlist} is missing")
            return 1
        module, count = write_module(unit, read_ports(netlist, unit))
        modules.append(module)
        print(f"{unit:16} {count:6} boundary flops")
    Path(args.output).write_text("\n".join(modules))

    if args.glue:
        source, target = args.glue
        if not Path(source).is_file():
            print(f"ERROR: {source} is missing")
            return 1
        count = strip_parameters(source, target)
        print(f"{'glue':16} {count:6} instances without parameters in {target}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
