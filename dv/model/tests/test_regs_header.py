# =============================================================================
# test_regs_header.py : C register header against the register map
# =============================================================================

import os
import re
import shutil
import subprocess
from pathlib import Path

import pytest

from dv.model import fixed_regs as fr

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "include" / "mk_tiadc_regs.h"

# Header macro and the map value it must equal
OFFSETS = {name[len("REG_"):]: value for name, value in vars(fr).items()
           if name.startswith("REG_") and not name.endswith("_BASE")
           and name != "REG_BANK_DERIVED"}
REGIONS = {
    "STAGE": fr.REG_STAGE_BASE,
    "LIVE": fr.REG_LIVE_BASE,
    "BANK_A": fr.REG_BANK_A_BASE,
    "BANK_B": fr.REG_BANK_B_BASE,
    "DERIVED": fr.REG_BANK_DERIVED,
}
COUNTER_NAMES = {
    "rej_ovr": "CNT_REJ_OVR",
    "rej_invalid": "CNT_REJ_INVALID",
    "rej_outlier": "CNT_REJ_OUTLIER",
    "busy_skip": "CNT_BUSY_SKIP",
    "clamp": "CNT_CLAMP",
    "freeze": "CNT_FREEZE",
    "overflow": "CNT_OVERFLOW",
    "oob": "CNT_OOB",
    "update": "CNT_UPDATE",
    "commit": "CNT_COMMIT",
}
RESET_NAMES = ("CTRL", "MSIGMA", "LEAD", "LANE_DELAY", "MU", "ZETA", "REF_FREQ", "REF_AMP",
               "TRIM_PHASE", "TRIM_AMP", "COMMIT_INTERVAL", "IRQ_ENABLE", "GUARD_CTRL")
COMMANDS = ("COMMIT", "DISCARD", "CNT_CLEAR", "OVR_CLEAR")
INTERRUPTS = ("OVERFLOW", "REJECT", "CLAMP", "COMMIT", "OOB", "ROLLBACK", "BUSY_SKIP",
              "ACQUIRE", "REF_ERROR")


def expected_values():
    values = {f"MK_TIADC_{name}": value for name, value in OFFSETS.items()}
    for name, base in REGIONS.items():
        for sub_adc in (0, 1, 15):
            values[f"MK_TIADC_{name}({sub_adc})"] = base + 16 * sub_adc
    for offset, counter in fr.COUNTERS.items():
        values[f"MK_TIADC_{COUNTER_NAMES[counter]}"] = offset
    for name in RESET_NAMES:
        values[f"MK_TIADC_{name}_RESET"] = fr.RW_REGISTERS[getattr(fr, f"REG_{name}")][0]
    for name in COMMANDS:
        values[f"MK_TIADC_CMD_{name}"] = 1 << getattr(fr, f"CMD_{name}")
    for name in INTERRUPTS:
        values[f"MK_TIADC_IRQ_{name}"] = 1 << getattr(fr, f"IRQ_{name}")
    values["MK_TIADC_IRQ_ALL"] = fr.IRQ_MASK
    values["MK_TIADC_STATUS_REF_ERROR"] = 1 << fr.STATUS_REF_ERROR
    values["MK_TIADC_ID_VALUE"] = fr.ID_VALUE
    values["MK_TIADC_LATENCY_VALUE"] = fr.LATENCY_VALUE
    values["MK_TIADC_PAR_MASK"] = fr.PAR_MASK
    values["MK_TIADC_SUBADCS"] = 16
    return values


def compiled_values(tmp_path, names):
    compiler = os.environ.get("CC") or shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler on the path"
    lines = [f'  printf("%s %u\\n", "{name}", (unsigned)({name}));' for name in names]
    source = tmp_path / "print_regs.c"
    source.write_text("#include <stdio.h>\n#include \"mk_tiadc_regs.h\"\n\nint main(void)\n{\n"
                      + "\n".join(lines) + "\n  return 0;\n}\n")
    program = tmp_path / "print_regs"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent),
                    "-o", str(program), str(source)], check=True)
    output = subprocess.run([str(program)], check=True, capture_output=True, text=True).stdout
    printed = {}
    for line in output.splitlines():
        name, value = line.rsplit(" ", 1)
        printed[name] = int(value)
    return printed


def test_header_matches_register_map(tmp_path):
    expected = expected_values()
    printed = compiled_values(tmp_path, sorted(expected))
    assert len(printed) == len(expected)
    mismatches = {name: (hex(printed[name]), hex(value)) for name, value in expected.items()
                  if printed[name] != value}
    assert not mismatches, mismatches


def test_every_offset_in_header_is_in_map():
    text = HEADER.read_text()
    defined = set(re.findall(r"#define MK_TIADC_(\w+)\s+0x0[0-9A-F]{2}u", text))
    known = set(OFFSETS) | {COUNTER_NAMES[c] for c in fr.COUNTERS.values()}
    assert defined, "no register offset found in the header"
    assert defined <= known, sorted(defined - known)
    assert known <= defined, sorted(known - defined)


if __name__ == "__main__":
    pytest.main([__file__])
