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
from dv.model.fixed_bank import MIN_INTERVAL, ParameterBank
from dv.model.fixed_signal import FIFO_DEPTH, LANES
from dv.model.fixed_stimulus import Timeline
from dv.model.replay import replay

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
STATUS_NAMES = {
    "active_bank": "ACTIVE_BANK",
    "commit_pending": "COMMIT_PENDING",
    "est_busy": "EST_BUSY",
    "acquisition": "ACQUISITION",
    "lead_draining": "LEAD_DRAINING",
    "bank_model": "BANK_MODEL",
    "last_good": "LAST_GOOD",
    "oob": "OOB",
    "ref_error": "REF_ERROR",
}
# Header field mask and the register whose stored bits it must equal
STORED_MASKS = {
    "MSIGMA_MASK": fr.REG_MSIGMA,
    "LEAD_MASK": fr.REG_LEAD,
    "MU_MASK": fr.REG_MU,
    "ZETA_MASK": fr.REG_ZETA,
    "REF_AMP_MASK": fr.REG_REF_AMP,
    "TRIM_AMP_MASK": fr.REG_TRIM_AMP,
    "COMMIT_INTERVAL_MASK": fr.REG_COMMIT_INTERVAL,
    "GUARD_CTRL_OVR_HOLD_MASK": fr.REG_GUARD_CTRL,
    "IRQ_ALL": fr.REG_IRQ_ENABLE,
}

# Reset column of the register map, Interface Specification, section 6.2.
# The bank and derived regions read the reset state of section 7 and of the
# Parameter Bank specification, section 5 (g and hinv 1.0, o 2^12), which the
# all-zero reset column of those rows does not show.
SPEC_RESET = {
    0x000: 0x4D4B5401, 0x004: 0x00000168, 0x008: 0x00000007, 0x00C: 0x00000000,
    0x010: 0x00000000, 0x014: 0x00010000, 0x018: 0x00000432, 0x01C: 0x09800000,
    0x020: 0x00000400, 0x024: 0x00000000, 0x028: 0x00008000, 0x02C: 0x00000400,
    0x030: 0x00000000, 0x034: 0x0000000C, 0x038: 0x00000000, 0x03C: 0x0000006B,
    0x040: 0x00000000, 0x044: 0x00000000, 0x048: 0x00000000, 0x04C: 0x00000002,
    0x050: 0x00000000, 0x054: 0x00000000, 0x058: 0x00000000, 0x05C: 0x00000000,
    0x060: 0x00000000, 0x064: 0x00000000, 0x068: 0x00000000, 0x06C: 0x00000000,
    0x074: 0x00800000, 0x078: 0x00000000, 0x07C: 0x00000000,
}
SPEC_RESET.update({offset: 0 for offset in range(0x080, 0x0A8, 4)})
for sub_adc in (0, 15):
    for word in range(3):
        for base in (0x100, 0x200, 0x300, 0x400):
            SPEC_RESET[base + 16 * sub_adc + 4 * word] = 0
    SPEC_RESET[0x300 + 16 * sub_adc + 0xC] = 1 << 18
    SPEC_RESET[0x400 + 16 * sub_adc + 0xC] = 1 << 18
    SPEC_RESET[0x500 + 16 * sub_adc + 0x0] = 1 << 12
    SPEC_RESET[0x500 + 16 * sub_adc + 0x4] = 1 << 18
    SPEC_RESET[0x500 + 16 * sub_adc + 0x8] = 0
    SPEC_RESET[0x500 + 16 * sub_adc + 0xC] = 0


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
    for name, (offset, width) in fr.CTRL_FIELDS.items():
        values[f"MK_TIADC_CTRL_{name.upper()}_SHIFT"] = offset
        values[f"MK_TIADC_CTRL_{name.upper()}_MASK"] = ((1 << width) - 1) << offset
    for name, macro in STATUS_NAMES.items():
        values[f"MK_TIADC_STATUS_{macro}"] = 1 << fr.STATUS_FIELDS[name][0]
    offset, width = fr.STATUS_FIELDS["backoff"]
    values["MK_TIADC_STATUS_BACKOFF_SHIFT"] = offset
    values["MK_TIADC_STATUS_BACKOFF_MASK"] = ((1 << width) - 1) << offset
    for name, register in STORED_MASKS.items():
        values[f"MK_TIADC_{name}"] = fr.RW_REGISTERS[register][1]
    values["MK_TIADC_COMMIT_INTERVAL_MIN"] = MIN_INTERVAL
    values["MK_TIADC_FIFO_LEVEL_MASK"] = (1 << FIFO_DEPTH.bit_length()) - 1
    values["MK_TIADC_OVR_STATUS_MASK"] = (1 << LANES) - 1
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


def test_header_reset_values_follow_the_specification(tmp_path):
    names = {f"MK_TIADC_{name}_RESET": getattr(fr, f"REG_{name}") for name in RESET_NAMES}
    names |= {"MK_TIADC_ID_VALUE": fr.REG_ID, "MK_TIADC_LATENCY_VALUE": fr.REG_LATENCY,
              "MK_TIADC_STATUS_RESET": fr.REG_STATUS, "MK_TIADC_RESIDUAL_RESET": fr.REG_RESIDUAL}
    printed = compiled_values(tmp_path, sorted(names))
    mismatches = {name: (hex(printed[name]), hex(SPEC_RESET[offset]))
                  for name, offset in names.items() if printed[name] != SPEC_RESET[offset]}
    assert not mismatches, mismatches


@pytest.mark.parametrize("offset", sorted(SPEC_RESET))
def test_model_reads_reset_values(offset):
    # The read has its setup phase in the last cycle of a two-cycle reset, so
    # it returns the reset values before the first cycle has changed any
    timeline = Timeline()
    timeline.read(offset)
    timeline.port()
    timeline.port()
    reads = [line.split() for line in replay(timeline.text()) if line.startswith("Q")]
    assert len(reads) == 1
    _, _, address, data, error = reads[0]
    assert int(address, 16) == offset
    assert (int(data, 16), int(error, 16)) == (SPEC_RESET[offset], 0)


def test_msigma_limits_and_lane_delay_fields(tmp_path):
    names = ["MK_TIADC_MSIGMA_MIN", "MK_TIADC_MSIGMA_MAX"]
    names += [f"MK_TIADC_LANE_DELAY_{kind}({lane})" for lane in range(LANES)
              for kind in ("SHIFT", "MASK")]
    printed = compiled_values(tmp_path, names)
    low, high = printed["MK_TIADC_MSIGMA_MIN"], printed["MK_TIADC_MSIGMA_MAX"]
    for value, error in ((low - 2, 1), (low, 0), (high, 0), (high + 2, 1)):
        assert fr.RegisterFile().write(fr.REG_MSIGMA, value, 0xF) == (error, 0), value
    for lane in range(LANES):
        regs = fr.RegisterFile()
        regs.write(fr.REG_LANE_DELAY, printed[f"MK_TIADC_LANE_DELAY_MASK({lane})"], 0xF)
        delays = regs.config()["lane_delay"]
        assert delays == [3 if k == lane else 0 for k in range(LANES)]
        assert printed[f"MK_TIADC_LANE_DELAY_SHIFT({lane})"] == 2 * lane


# Largest legal values, Interface Specification, section 6.1
SPEC_LIMITS = {"MU": 0x0001FFFF, "TRIM_AMP": 0x000145A2}


@pytest.mark.parametrize("name", sorted(SPEC_LIMITS))
def test_write_limits_follow_the_model(tmp_path, name):
    macro = f"MK_TIADC_{name}_MAX"
    printed = compiled_values(tmp_path, [macro, f"MK_TIADC_{name}_MASK"])
    limit = printed[macro]
    assert limit == getattr(fr, f"{name}_MAX") == SPEC_LIMITS[name]
    assert limit & printed[f"MK_TIADC_{name}_MASK"] == limit
    addr = getattr(fr, f"REG_{name}")
    for value, error in ((limit, 0), (limit + 1, 1), (limit | 0xFFFC0000, 1),
                         ((limit + 1) | 0xFFFC0000, 1)):
        regs = fr.RegisterFile()
        assert regs.write(addr, value, 0xF) == (error, 0), hex(value)
        held = limit if error == 0 else fr.RW_REGISTERS[addr][0]
        assert regs.read(addr, None) == (held, 0), hex(value)


def test_msigma_limits_follow_the_model(tmp_path):
    printed = compiled_values(tmp_path, ["MK_TIADC_MSIGMA_MIN", "MK_TIADC_MSIGMA_MAX"])
    assert printed["MK_TIADC_MSIGMA_MIN"] == fr.MSIGMA_MIN
    assert printed["MK_TIADC_MSIGMA_MAX"] == fr.MSIGMA_MAX


@pytest.mark.parametrize("hp2,hp3", [(-1, 0), (0, -1), (0x0FFFF, 0x1FFF), (-0x10000, -0x2000)])
def test_derived_packing(tmp_path, hp2, hp3):
    printed = compiled_values(tmp_path, ["MK_TIADC_HP2_SHIFT", "MK_TIADC_HP2_MASK",
                                         "MK_TIADC_HP3_SHIFT", "MK_TIADC_HP3_MASK"])
    bank = ParameterBank()
    bank.banks[bank.active].derived["hp2"][0] = hp2
    bank.banks[bank.active].derived["hp3"][0] = hp3
    word, width = bank.read_derived(0, 3)
    assert width == 32
    field2 = (word & printed["MK_TIADC_HP2_MASK"]) >> printed["MK_TIADC_HP2_SHIFT"]
    field3 = (word & printed["MK_TIADC_HP3_MASK"]) >> printed["MK_TIADC_HP3_SHIFT"]
    assert fr.to_signed(field2, 17) == hp2
    assert fr.to_signed(field3, 14) == hp3
    assert word >> 31 == int(hp3 < 0)


if __name__ == "__main__":
    pytest.main([__file__])
