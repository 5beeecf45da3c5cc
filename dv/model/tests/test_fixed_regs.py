# =============================================================================
# test_fixed_regs.py : read sampling, irq and reference configuration error
# =============================================================================

from fractions import Fraction

import numpy as np
import pytest

from dv.model import fixed_regs as fr
from dv.model.fixed_front import reference_error
from dv.model.fixed_stimulus import Timeline
from dv.model.replay import replay

REG_CTRL = 0x004
REG_MSIGMA = 0x008
REG_LEAD = 0x00C
REG_MU = 0x014
REG_REF_FREQ = 0x01C
REG_REF_AMP = 0x020
REG_TRIM_AMP = 0x028
REG_CMD = 0x030
REG_STATUS = 0x034
REG_IRQ_STATUS = 0x040
REG_IRQ_ENABLE = 0x044
REG_CNT_REJ_OVR = 0x080
REG_CNT_REJ_INVALID = 0x084
REG_CNT_OVERFLOW = 0x098
REG_CNT_UPDATE = 0x0A0
REG_LIVE_BASE = 0x200

CMD_DISCARD = 1 << 1
CMD_CNT_CLEAR = 1 << 2
IRQ_OVERFLOW = 1 << 0
IRQ_REJECT = 1 << 1
IRQ_REF_ERROR = 1 << 8
STATUS_REF_ERROR = 1 << 11
TUSER_REJECT = 1 << 34

LEGAL = 0x34000000
NEAR_NYQUIST = 0x7D000000

# Largest legal merged words, Interface Specification, section 6.1
MU_LIMIT = 0x1FFFF
TRIM_AMP_LIMIT = 0x145A2


class Records:
    """Expected records of a timeline, by kind and testbench cycle."""

    def __init__(self, timeline):
        self.reads = {}
        self.read_errors = {}
        self.write_errors = {}
        self.irq = {}
        self.strobes = {}
        self.beats = []
        for line in replay(timeline.text()):
            fields = line.split()
            cycle = int(fields[1], 16)
            if fields[0] == "Q":
                self.reads[cycle] = int(fields[3], 16)
                self.read_errors[cycle] = int(fields[4], 16)
            elif fields[0] == "E":
                self.write_errors[cycle] = int(fields[3], 16)
            elif fields[0] == "I":
                self.strobes[cycle] = int(fields[2], 16)
                self.irq[cycle] = int(fields[4], 16)
            elif fields[0] == "B":
                self.beats.append((cycle, int(fields[3], 16)))


def run(script, cycles, port=None, reset=2):
    """Timeline with accesses at testbench cycles and port values from port(cycle)."""
    timeline = Timeline(reset_cycles=reset)
    while timeline.cycle < cycles:
        access = script.get(timeline.cycle)
        if access is not None and access[0] == "Q":
            timeline.read(access[1])
        elif access is not None:
            timeline.write(*access[1:])
        timeline.port(**(port(timeline.cycle) if port else {}))
    return timeline


def instants(first_cycle, last_cycle, msigma=7):
    """Reserved instants n = r*Msigma in the blocks of [first_cycle, last_cycle]."""
    return sum(1 for n in range(16 * first_cycle, 16 * (last_cycle + 1)) if n % msigma == 0)


# -----------------------------------------------------------------------------
# Read data of the setup-phase cycle
# -----------------------------------------------------------------------------
def backlog_port(cycle):
    # TREADY low for one clock leaves two beats held from then on
    return {"codes": np.full(16, cycle % 2048), "tready": int(cycle != 200)}


@pytest.mark.parametrize("access,count,flag", [(254, 0, 0), (255, 1, 1), (256, 1, 1)])
def test_discard_seen_from_the_setup_cycle_after_it(access, count, flag):
    # Testbench cycle 252 is model cycle 250. CMD.DISCARD with its access
    # phase in 252 acts in 253, where one beat goes, so CNT_OVERFLOW and the
    # overflow bit change from 254. A read with its setup phase in 253 sees
    # neither, one with its setup phase in 254 or later sees both.
    script = {102: ("W", REG_IRQ_ENABLE, IRQ_OVERFLOW), 252: ("W", REG_CMD, CMD_DISCARD),
              access: ("Q", REG_CNT_OVERFLOW), access + 10: ("Q", REG_IRQ_STATUS)}
    records = Records(run(script, 300, backlog_port))
    assert records.reads[access] == count
    records = Records(run({**script, access: ("Q", REG_IRQ_STATUS),
                           access + 10: ("Q", REG_CNT_OVERFLOW)}, 300, backlog_port))
    assert records.reads[access] & IRQ_OVERFLOW == flag

    # irq follows the bit in the cycle it is set
    assert records.irq[253] == 0 and records.irq[254] == 1


@pytest.mark.parametrize("access,count", [(264, 1), (265, 0)])
def test_counter_clear_in_the_setup_cycle_is_not_seen(access, count):
    # CNT_CLEAR with its access phase in 262 clears at the end of 263
    script = {252: ("W", REG_CMD, CMD_DISCARD), 262: ("W", REG_CMD, CMD_CNT_CLEAR),
              access: ("Q", REG_CNT_OVERFLOW)}
    records = Records(run(script, 300, backlog_port))
    assert records.reads[access] == count


def test_read_right_after_a_write_returns_the_written_value():
    script = {20: ("W", REG_REF_AMP, 0x123), 22: ("Q", REG_REF_AMP),
              30: ("W", REG_IRQ_ENABLE, 0x1FF), 32: ("Q", REG_IRQ_ENABLE),
              40: ("W", REG_IRQ_ENABLE, 0xFFFFFFFF), 42: ("Q", REG_IRQ_ENABLE)}
    records = Records(run(script, 60))
    assert records.reads[22] == 0x123
    assert records.reads[32] == 0x1FF
    assert records.reads[42] == 0x1FF


@pytest.mark.parametrize("length,expected", [(1, 0x1), (2, 0x168), (3, 0x168)])
def test_first_read_after_reset(length, expected):
    # A read with its access phase in cycle 0 returns the values of the last
    # reset cycle, which a one-cycle reset leaves as they were
    timeline = Timeline()
    timeline.write(REG_CTRL, 0x1)
    for _ in range(20):
        timeline.port()
    timeline.reset(length)
    timeline.read(REG_CTRL)
    timeline.port()
    timeline.port()
    timeline.read(REG_STATUS)
    timeline.port()
    records = Records(timeline)
    assert records.reads[timeline.start] == expected


def test_irq_recorded_every_cycle():
    records = Records(run({10: ("W", REG_IRQ_ENABLE, IRQ_REF_ERROR)}, 40))
    assert sorted(records.irq) == list(range(2, 40))
    assert not any(records.irq.values())


# -----------------------------------------------------------------------------
# Write limits
# -----------------------------------------------------------------------------
# Register, value held, written word, strobes, PSLVERR and the value held after
LIMIT_CASES = [
    # MU at the limit and one LSB beyond
    (REG_MU, 0x10000, MU_LIMIT, 0xF, 0, MU_LIMIT),
    (REG_MU, 0x10000, MU_LIMIT + 1, 0xF, 1, 0x10000),
    (REG_MU, 0x10000, 0x3FFFF, 0xF, 1, 0x10000),
    (REG_MU, 0x10000, 0x22000, 0xF, 1, 0x10000),
    (REG_MU, 0x10000, 0x00000, 0xF, 0, 0x00000),
    # MU bits above the field make the word illegal
    (REG_MU, 0x10000, 0xFFFC0000 | MU_LIMIT, 0xF, 1, 0x10000),
    (REG_MU, 0x10000, 0xFFFC0000 | (MU_LIMIT + 1), 0xF, 1, 0x10000),
    (REG_MU, 0x10000, 0x00040000, 0xF, 1, 0x10000),
    (REG_MU, 0x10000, 0x00FD0000, 0x4, 1, 0x10000),
    (REG_MU, 0x10000, 0x01000000, 0x8, 1, 0x10000),
    (REG_MU, 0x10000, 0xFF000000, 0x7, 0, 0x00000),
    # MU strobes merged with the value held
    (REG_MU, 0x0FFFF, 0x00010000, 0x4, 0, MU_LIMIT),
    (REG_MU, MU_LIMIT, 0x00020000, 0x4, 1, MU_LIMIT),
    (REG_MU, 0x10000, 0x00020000, 0x3, 0, 0x10000),
    (REG_MU, MU_LIMIT, 0x00000000, 0x4, 0, 0x0FFFF),
    (REG_MU, MU_LIMIT, 0xFFFFFFFF, 0x0, 0, MU_LIMIT),
    # TRIM_AMP at the limit and one LSB beyond
    (REG_TRIM_AMP, 0x08000, TRIM_AMP_LIMIT, 0xF, 0, TRIM_AMP_LIMIT),
    (REG_TRIM_AMP, 0x08000, TRIM_AMP_LIMIT + 1, 0xF, 1, 0x08000),
    (REG_TRIM_AMP, 0x08000, 0x145A6, 0xF, 1, 0x08000),
    (REG_TRIM_AMP, 0x08000, 0x3FFFF, 0xF, 1, 0x08000),
    # TRIM_AMP bits above the field make the word illegal
    (REG_TRIM_AMP, 0x08000, 0xFFFC0000 | TRIM_AMP_LIMIT, 0xF, 1, 0x08000),
    (REG_TRIM_AMP, 0x08000, 0xFFFC0000 | (TRIM_AMP_LIMIT + 1), 0xF, 1, 0x08000),
    # TRIM_AMP strobes merged with the value held
    (REG_TRIM_AMP, TRIM_AMP_LIMIT, 0x000000A3, 0x1, 1, TRIM_AMP_LIMIT),
    (REG_TRIM_AMP, TRIM_AMP_LIMIT, 0x000000A1, 0x1, 0, 0x145A1),
    (REG_TRIM_AMP, TRIM_AMP_LIMIT, 0x00004600, 0x2, 1, TRIM_AMP_LIMIT),
    (REG_TRIM_AMP, 0x045A2, 0x00010000, 0x4, 0, TRIM_AMP_LIMIT),
    (REG_TRIM_AMP, 0x045A3, 0x00010000, 0x4, 1, 0x045A3),
    (REG_TRIM_AMP, 0x045A2, 0x00FD0000, 0x4, 1, 0x045A2),
    (REG_TRIM_AMP, 0x045A2, 0x00020000, 0x4, 1, 0x045A2),
    (REG_TRIM_AMP, TRIM_AMP_LIMIT, 0xFF000000, 0x8, 1, TRIM_AMP_LIMIT),
    # MSIGMA bits above the field make the word illegal
    (REG_MSIGMA, 0x07, 0xFFFFFFC9, 0xF, 1, 0x07),
    (REG_MSIGMA, 0x07, 0x00000B00, 0x2, 1, 0x07),
    (REG_MSIGMA, 0x07, 0x00000047, 0xF, 1, 0x07),
    (REG_MSIGMA, 0x07, 0x00000009, 0x1, 0, 0x09),
    (REG_MSIGMA, 0x07, 0xFFFFFFC8, 0xF, 1, 0x07),
    (REG_MSIGMA, 0x07, 0x00000041, 0xF, 1, 0x07),
]


@pytest.mark.parametrize("addr,held,word,strobe,error,after", LIMIT_CASES)
def test_write_limit(addr, held, word, strobe, error, after):
    regs = fr.RegisterFile()
    assert regs.write(addr, held, 0xF) == (0, 0)
    assert regs.write(addr, word, strobe) == (error, 0)
    assert regs.read(addr, None) == (after, 0)
    assert regs.config()[{REG_MU: "mu", REG_TRIM_AMP: "trim_amp",
                          REG_MSIGMA: "msigma"}[addr]] == after


def independent_limit(addr, word):
    """The limits of the specification's table, on the whole merged word."""
    if addr == REG_MU:
        return word < 0x20000
    if addr == REG_TRIM_AMP:
        return word <= 0x145A2
    return word % 2 == 1 and 7 <= word <= 63


@pytest.mark.parametrize("addr,width", [(REG_MU, 18), (REG_TRIM_AMP, 18), (REG_MSIGMA, 6)])
def test_write_limits_at_random_words(addr, width):
    rng = np.random.default_rng(11)
    regs = fr.RegisterFile()
    held = regs.read(addr, None)[0]
    for word, strobe in zip(rng.integers(0, 1 << 32, 4000, dtype=np.uint64).tolist(),
                            rng.integers(0, 16, 4000).tolist()):
        mask = fr.strobe_mask(strobe)
        merged = (held & ~mask) | (word & mask)
        legal = independent_limit(addr, merged)
        assert regs.write(addr, word, strobe) == (int(not legal), 0)
        held = merged & ((1 << width) - 1) if legal else held
        assert regs.read(addr, None) == (held, 0)


def test_refused_writes_through_the_timeline():
    # PSLVERR of each write and the value read right after it, as check.py
    # compares them
    writes = [(REG_MU, MU_LIMIT, 0xF), (REG_MU, MU_LIMIT + 1, 0xF),
              (REG_MU, 0x00020000, 0x4), (REG_MU, 0xFFFDFFFF, 0xF),
              (REG_TRIM_AMP, TRIM_AMP_LIMIT, 0xF), (REG_TRIM_AMP, TRIM_AMP_LIMIT + 1, 0xF),
              (REG_TRIM_AMP, 0x000000A3, 0x1), (REG_TRIM_AMP, 0x3FFFF, 0xF)]
    expected = [(0, MU_LIMIT), (1, MU_LIMIT), (1, MU_LIMIT), (1, MU_LIMIT),
                (0, TRIM_AMP_LIMIT), (1, TRIM_AMP_LIMIT), (1, TRIM_AMP_LIMIT),
                (1, TRIM_AMP_LIMIT)]
    script = {}
    for index, (addr, word, strobe) in enumerate(writes):
        script[10 + 4 * index] = ("W", addr, word, strobe)
        script[12 + 4 * index] = ("Q", addr)
    records = Records(run(script, 60))
    for index, (error, value) in enumerate(expected):
        assert records.write_errors[10 + 4 * index] == error, writes[index]
        assert (records.reads[12 + 4 * index], records.read_errors[12 + 4 * index]) == (value, 0)


# -----------------------------------------------------------------------------
# Reference configuration error
# -----------------------------------------------------------------------------
def band_rule(value):
    """Independent form of the rule: |F| above 0.4 turn, F signed."""
    signed = value - (1 << 32) if value >= 1 << 31 else value
    return int(abs(Fraction(signed, 1 << 32)) > Fraction(2, 5))


@pytest.mark.parametrize("value,error", [
    (0x00000000, 0), (0x34000000, 0), (0x66666666, 0), (0x66666667, 1), (0x7D000000, 1),
    (0x80000000, 1), (0x99999999, 1), (0x9999999A, 0), (0xFFFFFFFF, 0)])
def test_band_edges(value, error):
    assert reference_error({"ref_freq": value}) == error
    assert band_rule(value) == error


def test_band_rule_at_random_values():
    rng = np.random.default_rng(7)
    for value in rng.integers(0, 1 << 32, 20000, dtype=np.uint64).tolist():
        assert reference_error({"ref_freq": value}) == band_rule(value)


@pytest.mark.parametrize("access,error", [(24, 0), (25, 1), (26, 1)])
def test_status_follows_the_inject_timeline(access, error):
    # REF_FREQ with its access phase in 22 applies to inject cycle 24, so a
    # read with its setup phase in 24 (access 25) sees the error
    records = Records(run({22: ("W", REG_REF_FREQ, NEAR_NYQUIST),
                           access: ("Q", REG_STATUS)}, 40))
    assert bool(records.reads[access] & STATUS_REF_ERROR) == bool(error)


def test_interrupt_on_every_rise_only():
    # Error from inject cycle 24, bit 8 set from 25. Cleared in 41 while the
    # error stays (a second illegal value in 50), legal from 72, illegal again
    # from 102 with the bit set from 103.
    script = {10: ("W", REG_IRQ_ENABLE, IRQ_REF_ERROR), 22: ("W", REG_REF_FREQ, 0x66666667),
              26: ("Q", REG_IRQ_STATUS), 40: ("W", REG_IRQ_STATUS, IRQ_REF_ERROR),
              48: ("W", REG_REF_FREQ, NEAR_NYQUIST), 60: ("Q", REG_IRQ_STATUS),
              70: ("W", REG_REF_FREQ, 0x9999999A), 76: ("Q", REG_STATUS),
              100: ("W", REG_REF_FREQ, 0x99999999), 110: ("Q", REG_IRQ_STATUS),
              112: ("Q", REG_STATUS)}
    records = Records(run(script, 130))
    assert records.reads[26] & IRQ_REF_ERROR
    assert not records.reads[60] & IRQ_REF_ERROR
    assert not records.reads[76] & STATUS_REF_ERROR
    assert records.reads[110] & IRQ_REF_ERROR and records.reads[112] & STATUS_REF_ERROR
    high = [cycle for cycle, value in records.irq.items() if value]
    assert high == list(range(25, 41)) + list(range(103, 130))


def gap_port(first, last):
    def port(cycle):
        return {"codes": np.full(16, 100), "valid": int(not first <= cycle <= last)}
    return port


@pytest.mark.parametrize("freq", [LEGAL, 0x66666667, NEAR_NYQUIST])
def test_error_slots_update_and_count_nothing(freq):
    # Auto mode from reset. REF_FREQ written in 2 applies from inject cycle 4.
    # The slots of invalid blocks 400 to 404 are counted only without the
    # error, and no estimator update follows the pass hold with it.
    script = {2: ("W", REG_REF_FREQ, freq), 600: ("Q", REG_CNT_REJ_INVALID),
              602: ("Q", REG_CNT_UPDATE), 604: ("Q", REG_IRQ_STATUS),
              606: ("Q", REG_LIVE_BASE + 0x10)}
    records = Records(run(script, 620, gap_port(400, 404)))
    error = band_rule(freq)
    assert records.reads[600] == (0 if error else instants(398, 402))
    assert (records.reads[602] == 0) == bool(error)
    assert bool(records.reads[604] & IRQ_REJECT) != bool(error)
    if error:
        assert records.reads[606] == 0
        assert not any(user & TUSER_REJECT for _, user in records.beats)


def test_error_travels_with_the_lead():
    # LEAD 10 from inject cycle 4. The illegal REF_FREQ written in 200 applies
    # to inject cycle 202, whose entry reaches the block at the port in 212.
    # Blocks 205 to 225 are invalid, so the slots injected in 195 to 201 are
    # counted and those injected from 202 on are not.
    script = {2: ("W", REG_LEAD, 10), 200: ("W", REG_REF_FREQ, NEAR_NYQUIST),
              300: ("Q", REG_CNT_REJ_INVALID)}
    records = Records(run(script, 320, gap_port(205, 225)))
    strobed = sum(bin(records.strobes[cycle]).count("1") for cycle in range(195, 202))
    assert strobed == instants(193, 199)
    assert records.reads[300] == strobed
