# =============================================================================
# replay.py : replay an input timeline through the bit-accurate model
# =============================================================================
"""Usage: python -m dv.model.replay <timeline> <expected_out>"""

import argparse
import json
import sys

import numpy as np

from .fixed_signal import LANES
from .fixed_top import Stimulus, Top

HEX_DIGITS = np.full(256, -1, np.int64)
for _value, _char in enumerate(b"0123456789abcdef"):
    HEX_DIGITS[_char] = _value
    HEX_DIGITS[ord(chr(_char).upper())] = _value


class TimelineError(ValueError):
    pass


# -----------------------------------------------------------------------------
# Timeline parsing
# -----------------------------------------------------------------------------
def hex_field(text, digits, where):
    if len(text) != digits:
        raise TimelineError(f"{where}: field {text!r} is not {digits} hex digits")
    try:
        return int(text, 16)
    except ValueError:
        raise TimelineError(f"{where}: field {text!r} is not hexadecimal") from None


def parse(lines):
    """Records of a timeline as (kind, cycle, fields), in file order."""
    records = []
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        kind = fields[0]
        where = f"line {number}"
        shape = {"R": 0, "C": 4, "W": 3, "Q": 1}.get(kind)
        if shape is None or len(fields) != shape + 2:
            raise TimelineError(f"{where}: cannot parse {line!r}")
        try:
            cycle = int(fields[1], 16)
        except ValueError:
            raise TimelineError(f"{where}: bad cycle {fields[1]!r}") from None
        if kind == "C":
            hex_field(fields[2], 1, where)
            hex_field(fields[3], 4, where)
            hex_field(fields[5], 1, where)
            if len(fields[4]) != 48:
                raise TimelineError(f"{where}: data is not 48 hex digits")
            records.append(("C", cycle, (int(fields[2], 16), int(fields[3], 16),
                                         fields[4], int(fields[5], 16))))
        elif kind == "W":
            records.append(("W", cycle, (hex_field(fields[2], 3, where),
                                         hex_field(fields[3], 8, where),
                                         hex_field(fields[4], 1, where))))
        elif kind == "Q":
            records.append(("Q", cycle, (hex_field(fields[2], 3, where),)))
        else:
            records.append(("R", cycle, ()))
    return records


def decode_codes(data):
    """Sixteen signed codes per line from the MSB-first hex data vectors."""
    raw = np.frombuffer("".join(data).encode("ascii"), np.uint8).reshape(-1, 48)
    digits = HEX_DIGITS[raw]
    if (digits < 0).any():
        raise TimelineError("data field is not hexadecimal")
    lanes = digits.reshape(-1, LANES, 3) @ np.array([256, 16, 1])
    codes = lanes[:, ::-1]
    return np.where(codes >= 2048, codes - 4096, codes)


def segments(records):
    """Runs from the end of each reset to the next reset, with their start cycle."""
    resets = sorted({cycle for kind, cycle, _ in records if kind == "R"})
    if not resets:
        raise TimelineError("timeline holds no reset")
    starts = [cycle + 1 for cycle in resets if cycle + 1 not in resets]
    by_cycle = {}
    for kind, cycle, fields in records:
        by_cycle.setdefault(cycle, []).append((kind, fields))
    last_cycle = max(by_cycle)

    runs = []
    reset_set = set(resets)
    for start in starts:
        end = start
        while end <= last_cycle and end not in reset_set:
            end += 1
        ports = []
        apb = {}
        for cycle in range(start, end):
            entries = by_cycle.get(cycle, [])
            port = [fields for kind, fields in entries if kind == "C"]
            if len(port) != 1:
                raise TimelineError(f"cycle {cycle:x}: {len(port)} C lines, expected one")
            ports.append(port[0])
            access = [(kind,) + fields for kind, fields in entries if kind in "WQ"]
            if len(access) > 1:
                raise TimelineError(f"cycle {cycle:x}: more than one APB access")
            if access:
                apb[cycle - start] = access[0]
        if not ports:
            continue
        one_cycle = start - 1 in reset_set and start - 2 not in reset_set
        if one_cycle and 0 in apb and apb[0][0] == "Q" and not runs:
            raise TimelineError(f"cycle {start:x}: read after a one-cycle reset with no run "
                                "before it")
        stim = Stimulus(
            valid=[port[0] for port in ports],
            ovr=[port[1] for port in ports],
            codes=decode_codes([port[2] for port in ports]),
            tready=[port[3] for port in ports],
            apb=apb,
        )
        runs.append((start, stim, one_cycle))

    # Accesses while rst_n is low complete nowhere, so none may be recorded
    for kind, cycle, _ in records:
        if kind in "WQ" and (cycle in reset_set or cycle < resets[0]):
            raise TimelineError(f"cycle {cycle:x}: APB access while in reset")
    return runs


# -----------------------------------------------------------------------------
# Replay
# -----------------------------------------------------------------------------
def shift_cycle(line, offset):
    kind, cycle, rest = line.split(" ", 2)
    return f"{kind} {int(cycle) + offset:x} {rest}"


def replay(lines, traces=None):
    """Expected observation lines of a timeline.

    A list passed as traces receives the estimator and guard record of every
    run between resets, with its first testbench cycle.
    """
    out = []
    previous = None
    for start, stim, one_cycle in segments(parse(lines)):
        top = Top()
        lines_out, _ = top.run(stim, trace=traces is not None,
                               before_reset=previous if one_cycle else None)
        out.extend(shift_cycle(line, start) for line in lines_out)
        if traces is not None:
            traces.append(dict(top.trace, start=start, cycles=stim.cycles))
        previous = top
    return out


def main(argv=None):
    parser = argparse.ArgumentParser(description="Replay a timeline through the model.")
    parser.add_argument("timeline")
    parser.add_argument("expected")
    parser.add_argument("--trace", help="write the estimator and guard record as JSON")
    args = parser.parse_args(argv)
    with open(args.timeline) as handle:
        lines = handle.read().splitlines()
    traces = [] if args.trace else None
    try:
        out = replay(lines, traces)
    except (TimelineError, NotImplementedError) as exc:
        print(f"replay: {exc}", file=sys.stderr)
        return 1
    with open(args.expected, "w") as handle:
        handle.write("\n".join(out) + ("\n" if out else ""))
    if args.trace:
        with open(args.trace, "w") as handle:
            json.dump(traces, handle)
    return 0


if __name__ == "__main__":
    sys.exit(main())
