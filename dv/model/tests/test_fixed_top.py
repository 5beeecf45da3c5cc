# =============================================================================
# test_fixed_top.py : timeline-level properties of the model
# =============================================================================

from pathlib import Path

import numpy as np
import pytest

from dv.model import double_model as dm
from dv.model.fixed_front import CalSched
from dv.model.fixed_stimulus import Timeline, param_word, to_codes
from dv.model.fixed_top import Top
from dv.model.replay import TimelineError, parse, replay, segments

LATENCY = 107
REG_CTRL = 0x004
REG_MSIGMA = 0x008
REG_LEAD = 0x00C
REG_REF_FREQ = 0x01C
REG_REF_AMP = 0x020
REG_TRIM_PHASE = 0x024
REG_CMD = 0x030
REG_STATUS = 0x034
REG_FIFO_LEVEL = 0x038
REG_IRQ_STATUS = 0x040
REG_OVR_STATUS = 0x048
REG_CNT_REJ_INVALID = 0x084
REG_CNT_OVERFLOW = 0x098
REG_CNT_COMMIT = 0x0A4

CTRL_MANUAL_AGSI6 = 2 | (1 << 3) | (6 << 4)


class Observed:
    """Expected observation lines split by kind, with cycles from model cycle 0."""

    def __init__(self, timeline):
        self.lines = replay(timeline.text())
        self.start = timeline.start
        self.beats = []
        self.inject = {}
        self.reads = {}
        self.setup_reads = {}
        self.errors = {}
        for line in self.lines:
            fields = line.split()
            cycle = int(fields[1], 16) - self.start
            if fields[0] == "B":
                self.beats.append((cycle, int(fields[2], 16), int(fields[3], 16)))
            elif fields[0] == "I":
                self.inject[cycle] = (int(fields[2], 16), int(fields[3], 16))
            elif fields[0] == "Q":
                self.reads[cycle] = (int(fields[3], 16), int(fields[4], 16))
                self.setup_reads[cycle - 1] = self.reads[cycle]
            else:
                self.errors[cycle] = int(fields[3], 16)

    def samples(self):
        words = np.array([[(data >> (16 * lane)) & 0xFFFF for lane in range(16)]
                          for _, data, _ in self.beats], np.int64)
        return np.where(words >= 32768, words - 65536, words)

    def reserved(self):
        return np.array([[(user >> lane) & 1 for lane in range(16)]
                         for _, _, user in self.beats], bool)


def idle(timeline, cycles, **port):
    for _ in range(cycles):
        timeline.port(**port)


def stage_parameters(timeline, alpha, beta, phi):
    for k in range(16):
        for word, value in enumerate((alpha[k], beta[k], phi[k])):
            timeline.write(0x100 + 16 * k + 4 * word, param_word(value))
            timeline.port(valid=0)


def instants_from(observed, cycles):
    return [16 * cycle + lane for cycle in range(cycles)
            for lane in range(16) if (observed.inject[cycle][0] >> lane) & 1]


class Sequence:
    """Reserved-instant rule of the Datapath and Unit Contract, section 4.2."""

    def __init__(self):
        self.msigma = 7
        self.pending = 0
        self.last = None

    def step(self, cycle, msigma):
        if msigma != self.msigma:
            self.pending = max(16 * cycle, self.last + msigma)
            self.msigma = msigma
        instants = []
        while self.pending < 16 * (cycle + 1):
            instants.append(self.pending)
            self.last = self.pending
            self.pending += msigma
        return instants


def reference_instants(schedule, cycles):
    """Instants under an inject-cycle -> Msigma-in-force schedule."""
    sequence = Sequence()
    msigma = 7
    instants = []
    for cycle in range(cycles):
        msigma = schedule.get(cycle, msigma)
        instants += sequence.step(cycle, msigma)
    return instants


def spec_dac(phase, amplitude):
    """rnd(REF_AMP * cos_t(idx(P)), 17) as a 12-bit word."""
    index = ((phase + (1 << 19)) >> 20) % 4096
    quarter, rest = index >> 10, index & 1023

    def table(r):
        return int(np.floor(131071 * np.cos(np.pi / 2 * r / 1024) + 0.5))

    value = [table(rest), -table(1024 - rest), -table(rest), table(1024 - rest)][quarter]
    return ((amplitude * value + (1 << 16)) >> 17) & 0xFFF


# -----------------------------------------------------------------------------
# Latency and one beat per valid block
# -----------------------------------------------------------------------------
def test_one_beat_per_valid_block_at_fixed_latency():
    rng = np.random.default_rng(11)
    timeline = Timeline()
    valid = rng.random(600) < 0.8
    for block in range(600):
        timeline.port(codes=np.full(16, block % 2048), valid=int(valid[block]))
    idle(timeline, LATENCY + 2, valid=0)
    observed = Observed(timeline)

    expected = [block for block in range(600) if valid[block]]
    assert [cycle - LATENCY for cycle, _, _ in observed.beats] == expected
    assert len(observed.inject) == 600 + LATENCY + 2


def test_manual_mode_matches_double_model():
    timeline = Timeline()
    timeline.write(REG_CTRL, CTRL_MANUAL_AGSI6)
    timeline.port(valid=0)
    stage_parameters(timeline, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI)
    timeline.write(REG_CMD, 1)
    idle(timeline, 70, valid=0)
    blocks = 1500
    y, x = dm.plant(dm.ten_tone(), blocks * 16, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI,
                    bits=12)
    for codes in to_codes(y).reshape(blocks, 16):
        timeline.port(codes=codes)
    idle(timeline, LATENCY + 1, valid=0)
    observed = Observed(timeline)

    out = observed.samples().reshape(-1) / 2 ** 15
    reserved = observed.reserved().reshape(-1)
    assert out.shape[0] == blocks * 16
    assert 1.0 / 7.5 < reserved.mean() < 1.0 / 6.5

    quantized = [np.array([param_word(v) for v in values]) / 2 ** 22
                 for values in (dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI)]
    double = dm.compensate(y, *quantized, reserved, dm.designed_filters(quantized=True),
                           "two_pass_agsi_q", 6)[-1]
    error = (out - double)[1500:-1500] * 2 ** 15
    assert np.abs(error).max() <= 3.0
    assert abs(dm.sndr_db(x, out, 1500) - dm.sndr_db(x, double, 1500)) <= 0.1


# -----------------------------------------------------------------------------
# Reserved instants (design review R1)
# -----------------------------------------------------------------------------
def sched_instants(changes, cycles, mode=0, lead=0):
    """Instant list of CalSched under a cycle -> Msigma schedule."""
    calsched = CalSched()
    cfg = {"msigma": 7, "lead": lead, "mode": mode, "ref_freq": 0, "ref_amp": 0,
           "trim_phase": 0}
    instants = []
    for cycle in range(cycles):
        cfg["msigma"] = changes.get(cycle, cfg["msigma"])
        result = calsched.step(cycle, cfg)
        instants += [16 * cycle + lane for lane in result["instants"]]
    return instants


@pytest.mark.parametrize("old,new", [(7, 9), (9, 7), (63, 7), (7, 7), (7, 63), (11, 13)])
def test_msigma_change_spacing_every_residue(old, new):
    for residue in range(old):
        change = 8 * old + residue
        instants = sched_instants({0: old, change: new}, change + 3 * new)
        spacing = np.diff(instants)
        assert spacing.min() >= 7
        before = [n for n in instants if n < 16 * change]
        after = [n for n in instants if n >= 16 * change]
        assert all(np.diff(before) == old)
        first = max(16 * change, before[-1] + new) if old != new else before[-1] + old
        assert after[0] == first
        assert all(np.diff(after) == new)


def test_msigma_change_at_top_level():
    timeline = Timeline()
    for cycle in range(60):
        if cycle in (10, 23, 24, 40):
            timeline.write(REG_MSIGMA, {10: 9, 23: 63, 24: 7, 40: 7}[cycle])
        timeline.port()
    observed = Observed(timeline)
    instants = instants_from(observed, 60)
    assert np.diff(instants).min() >= 7
    assert observed.errors == {10: 0, 23: 0, 24: 0, 40: 0}
    assert instants == reference_instants({12: 9, 25: 63, 26: 7}, 60)

    # The 63 held for one cycle, so the next instant is 7 after the last one
    last = max(n for n in instants if n < 16 * 26)
    assert min(n for n in instants if n >= 16 * 26) == max(16 * 26, last + 7)


def test_reserved_lanes_follow_injection_with_lead():
    timeline = Timeline()
    for cycle in range(300):
        if cycle in (5, 120, 124):
            timeline.write(REG_LEAD, {5: 9, 120: 3, 124: 20}[cycle])
        timeline.port()
    idle(timeline, LATENCY + 1)
    observed = Observed(timeline)
    reserved = {cycle - LATENCY: user & 0xFFFF for cycle, _, user in observed.beats}

    # LEAD reaches the inject timeline two cycles after the write. Lead 0 to 9
    # drains at once in cycle 7. 9 to 3 drains cycles 122 to 130, and the
    # write of 20 during that drain starts a second drain of 3 clocks at 131.
    quiet = set(range(122, 134))
    expected = {}
    for cycle, (mask, _) in observed.inject.items():
        if cycle in quiet:
            assert mask == 0
            continue
        assert mask != 0
        lead = 0 if cycle < 7 else 9 if cycle <= 121 else 20
        if mask and cycle + lead in reserved:
            expected[cycle + lead] = mask
    assert {block: mask for block, mask in reserved.items() if mask} == expected


@pytest.mark.parametrize("old,new", [(7, 9), (9, 7), (63, 7), (7, 7), (7, 63), (11, 13)])
def test_msigma_write_every_distance_at_top_level(old, new):
    # Each write of the new value lands where the last instant lies d samples
    # before the block, for every d from 1 to the old Msigma, and the old
    # value is written back a few cycles later. A write reaches the inject
    # timeline two cycles after its access phase.
    sequence = Sequence()
    schedule = {}
    writes = {}
    state = {"cycle": 0, "msigma": 7}

    def hold(cycles, value):
        if state["cycle"] >= 2:
            writes[state["cycle"] - 2] = value
        for _ in range(cycles):
            cycle = state["cycle"]
            if value != state["msigma"]:
                schedule[cycle] = value
                state["msigma"] = value
            sequence.step(cycle, value)
            state["cycle"] += 1

    hold(4, 7)
    hold(4, old)
    covered = set()
    for distance in range(1, old + 1):
        hold(3, old)
        while 16 * state["cycle"] - sequence.last != distance:
            hold(1, old)
        covered.add(16 * state["cycle"] - sequence.last)
        hold(3 + distance % 5, new)
    hold(8, old)
    cycles = state["cycle"]
    assert covered == set(range(1, old + 1))

    timeline = Timeline()
    for cycle in range(cycles):
        if cycle in writes:
            timeline.write(REG_MSIGMA, writes[cycle])
        timeline.port(valid=0)
    observed = Observed(timeline)
    instants = instants_from(observed, cycles)
    assert sorted(observed.errors) == sorted(writes) and not any(observed.errors.values())
    assert instants == reference_instants(schedule, cycles)
    assert np.diff(instants).min() >= 7
    if old == new:
        assert np.diff(instants).max() == old and not schedule
    changes = sorted(schedule) + [cycles]
    for change, following in zip(changes, changes[1:]):
        before = max(n for n in instants if n < 16 * change)
        after = min(n for n in instants if n >= 16 * change)
        if after < 16 * following:
            assert after == max(16 * change, before + schedule[change])


def run_recording(timeline):
    """Model run of a one-reset timeline with the delay-line entry of every cycle."""
    (_, stim, _), = segments(parse(timeline.text()))
    top = Top()
    pushed = {}
    step = top.calsched.step

    def recording(cycle, cfg):
        result = step(cycle, cfg)
        pushed[cycle] = top.calsched.line[cycle][:2]
        return result

    top.calsched.step = recording
    lines, _ = top.run(stim)
    inject = {}
    for line in lines:
        fields = line.split()
        if fields[0] == "I":
            inject[int(fields[1])] = (int(fields[2], 16), int(fields[3], 16))
    return inject, pushed


def test_inject_settings_apply_two_cycles_after_write():
    writes = {20: (REG_REF_FREQ, 0x34000000), 40: (REG_REF_AMP, 0x7FF),
              60: (REG_TRIM_PHASE, 0x40000000), 80: (REG_CTRL, 0x16B), 90: (REG_CTRL, 0x168),
              100: (REG_MSIGMA, 11), 130: (REG_LEAD, 4), 150: (REG_LEAD, 6)}
    resets = {REG_REF_FREQ: 0x09800000, REG_REF_AMP: 0x400, REG_TRIM_PHASE: 0,
              REG_CTRL: 0x168, REG_MSIGMA: 7, REG_LEAD: 0}
    cycles = 200
    timeline = Timeline()
    for cycle in range(cycles):
        if cycle in writes:
            timeline.write(*writes[cycle])
        timeline.port(valid=0)
    inject, pushed = run_recording(timeline)

    def in_force(addr, cycle):
        value = resets[addr]
        for write_cycle, (write_addr, data) in sorted(writes.items()):
            if write_addr == addr and write_cycle + 2 <= cycle:
                value = data
        return value

    # Lead 0 to 4 switches at once in 132, 4 to 6 drains cycles 152 to 155
    sequence = Sequence()
    phase = 0
    for cycle in range(cycles):
        freq = in_force(REG_REF_FREQ, cycle)
        instants = sequence.step(cycle, in_force(REG_MSIGMA, cycle))
        off = in_force(REG_CTRL, cycle) & 3 == 3
        lanes = [] if off or 152 <= cycle < 156 else [n - 16 * cycle for n in instants]
        mask = sum(1 << lane for lane in lanes)
        dac = spec_dac(phase, in_force(REG_REF_AMP, cycle))
        slots = [(lane, (phase + lane * freq + in_force(REG_TRIM_PHASE, cycle)) % (1 << 32))
                 for lane in lanes[:3]]
        assert inject[cycle] == (mask, dac), f"cycle {cycle}"
        assert pushed[cycle] == (mask, slots), f"cycle {cycle}"
        phase = (phase + 16 * freq) % (1 << 32)


def test_lead_written_during_drain():
    # LEAD 9 from cycle 7. 9 to 3 drains 102 to 110. The 9 written during the
    # drain differs from the 3 just taken, so a drain of 3 clocks follows in
    # 111 to 113. 9 to 5 drains 202 to 210, and the 5 written again during it
    # starts nothing.
    writes = {5: 9, 100: 3, 104: 9, 200: 5, 204: 5}
    timeline = Timeline()
    for cycle in range(320):
        if cycle in writes:
            timeline.write(REG_LEAD, writes[cycle])
        timeline.port()
    idle(timeline, LATENCY + 1)
    observed = Observed(timeline)
    reserved = {cycle - LATENCY: user & 0xFFFF for cycle, _, user in observed.beats}

    quiet = set(range(102, 114)) | set(range(202, 211))
    expected = {}
    for cycle, (mask, _) in observed.inject.items():
        assert (mask == 0) == (cycle in quiet), f"cycle {cycle}"
        lead = 0 if cycle < 7 else 5 if cycle >= 211 else 9
        if mask and cycle + lead in reserved:
            expected[cycle + lead] = mask
    assert {block: mask for block, mask in reserved.items() if mask} == expected


def test_dac_word_at_full_amplitude():
    # One cosine table index per cycle, so every index is visited once
    calsched = CalSched()
    cfg = {"msigma": 7, "lead": 0, "mode": 0, "ref_freq": 1 << 16, "ref_amp": 2047,
           "trim_phase": 0}
    for cycle in range(4096):
        dac = calsched.step(cycle, cfg)["dac"]
        value = dac - 4096 if dac >= 2048 else dac
        assert dac == spec_dac(cycle << 20, 2047)
        assert -2047 <= value <= 2047
        assert abs(value - 2047 * np.cos(2 * np.pi * cycle / 4096)) <= 1.0

    # Above 2047 the word wraps, which is why REF_AMP is limited
    cfg["ref_amp"] = 4095
    assert CalSched().step(0, cfg)["dac"] == spec_dac(0, 4095) == 0xFFF


# -----------------------------------------------------------------------------
# Output FIFO (design review R5)
# -----------------------------------------------------------------------------
def beat_blocks(observed):
    """Block index carried by each beat, from its sample values."""
    return [int(np.median(row)) // 16 for row in observed.samples()]


def test_backpressure_overflow_and_discard():
    timeline = Timeline()
    blocks = 500
    for block in range(blocks):
        tready = 0 if 200 <= block < 300 else 1
        if block - 1 in (300, 330):
            timeline.read(REG_CNT_OVERFLOW)
        if block - 1 in (299, 310):
            timeline.read(REG_FIFO_LEVEL)
        if block == 320:
            timeline.write(REG_CMD, 1 << 1)
        if block - 1 == 331:
            timeline.read(REG_IRQ_STATUS)
        timeline.port(codes=np.full(16, block), tready=tready)
    idle(timeline, LATENCY + 80, valid=0)
    observed = Observed(timeline)

    # TREADY low from cycle 200: the FIFO reaches 64 in cycle 263, where the
    # arriving beat of block 157 and 63 held beats are dropped.
    assert observed.setup_reads[299] == (36, 0)
    assert observed.setup_reads[300] == (64, 0)
    assert observed.setup_reads[310] == (37, 0)

    # CMD.DISCARD acts in cycle 321 and discards 36 of the 37 held beats
    assert observed.setup_reads[330] == (100, 0)
    assert observed.setup_reads[331][0] & 1

    carried = beat_blocks(observed)
    dropped = set(range(157 - 63, 158)) | set(range(215 - 36, 215))
    assert carried == [block for block in range(blocks) if block not in dropped]
    flagged = [block for block, (_, _, user) in zip(carried, observed.beats) if (user >> 32) & 1]
    assert flagged == [158, 215]

    latency = {block: cycle - block for block, (cycle, _, _) in zip(carried, observed.beats)}
    assert latency[93] == LATENCY + 100
    assert all(latency[block] == LATENCY for block in carried if block < 93 or block >= 215)


def test_single_dip_and_small_discard():
    # One clock of TREADY low leaves two beats held for ever. CMD.DISCARD in
    # cycle 251 discards the one behind the offered beat, and the beat that
    # arrives in that cycle carries the flag at the fixed latency.
    timeline = Timeline()
    for block in range(300):
        if block == 250:
            timeline.write(REG_CMD, 1 << 1)
        if block == 260:
            timeline.read(REG_CNT_OVERFLOW)
        timeline.port(codes=np.full(16, block), tready=int(block != 200))
    idle(timeline, LATENCY + 4, valid=0)
    observed = Observed(timeline)

    carried = beat_blocks(observed)
    assert carried == [block for block in range(300) if block != 144]
    latency = {block: cycle - block for block, (cycle, _, _) in zip(carried, observed.beats)}
    assert all(latency[block] == LATENCY for block in carried if block < 93 or block >= 145)
    assert all(latency[block] == LATENCY + 1 for block in carried if 93 <= block < 144)
    flagged = [block for block, (_, _, user) in zip(carried, observed.beats) if (user >> 32) & 1]
    assert flagged == [145]
    assert observed.reads[260] == (1, 0)


def test_discard_with_at_most_one_beat_held():
    # CMD.DISCARD with one beat held (cycle 201) and with none (cycle 501)
    timeline = Timeline()
    for cycle in range(560):
        if cycle in (200, 500):
            timeline.write(REG_CMD, 1 << 1)
        if cycle in (199, 520):
            timeline.read({199: REG_FIFO_LEVEL, 520: REG_CNT_OVERFLOW}[cycle])
        if cycle == 521:
            timeline.read(REG_IRQ_STATUS)
        timeline.port(codes=np.full(16, cycle % 2048), valid=int(cycle < 300))
    observed = Observed(timeline)
    assert observed.reads[199] == (1, 0)
    assert observed.reads[520] == (0, 0)
    assert observed.reads[521][0] & 1 == 0
    assert [cycle - LATENCY for cycle, _, _ in observed.beats] == list(range(300))
    assert not any((user >> 32) & 1 for _, _, user in observed.beats)


@pytest.mark.parametrize("hold,dropped", [(63, 0), (64, 64)])
def test_tready_hold_of_63_and_64_cycles(hold, dropped):
    # With a continuous stream the FIFO holds 64 beats after 63 cycles of
    # TREADY low, and the 64th cycle overflows: the arriving beat and 63 held
    # beats go, the offered one stays.
    timeline = Timeline()
    for cycle in range(400):
        if cycle == 380:
            timeline.read(REG_CNT_OVERFLOW)
        timeline.port(codes=np.full(16, cycle % 2048), tready=int(not 200 <= cycle < 200 + hold))
    observed = Observed(timeline)
    assert observed.reads[380] == (dropped, 0)
    flagged = [cycle for cycle, _, user in observed.beats if (user >> 32) & 1]
    assert len(flagged) == (1 if dropped else 0)


def test_fifo_write_and_offer_cycles():
    # The block of cycle 100 is written in 206, offered and accepted in 207
    timeline = Timeline()
    for cycle in range(220):
        if cycle - 1 in (206, 207, 208):
            timeline.read(REG_FIFO_LEVEL)
        timeline.port(codes=np.full(16, 3), valid=int(cycle == 100))
    observed = Observed(timeline)
    assert [observed.setup_reads[cycle][0] for cycle in (206, 207, 208)] == [0, 1, 0]
    assert [cycle for cycle, _, _ in observed.beats] == [207]


# -----------------------------------------------------------------------------
# Registers and commits
# -----------------------------------------------------------------------------
def test_register_access_rules():
    timeline = Timeline()
    script = [
        ("Q", 0x000), ("Q", 0x004), ("Q", 0x03C), ("Q", 0x070), ("W", 0x070, 1, 0xF),
        ("W", 0x000, 5, 0xF), ("W", REG_MSIGMA, 8, 0xF), ("W", REG_MSIGMA, 65, 0xF),
        ("Q", REG_MSIGMA), ("W", REG_MSIGMA, 0x0B, 0xF), ("Q", REG_MSIGMA),
        ("W", REG_CTRL, 0xFFFFFF12, 0x1), ("Q", REG_CTRL), ("W", 0x104, 0x00F00000, 0xF),
        ("Q", 0x104), ("Q", 0x10C), ("Q", 0x30C), ("Q", 0x50C), ("Q", 0x504),
        ("W", 0x200, 1, 0xF), ("Q", 0x0A8),
    ]
    for access in script:
        if access[0] == "Q":
            timeline.read(access[1])
        else:
            timeline.write(*access[1:])
        timeline.port(valid=0)
        timeline.port(valid=0)
    observed = Observed(timeline)
    reads = [observed.reads[c] for c in sorted(observed.reads)]
    errors = [observed.errors[c] for c in sorted(observed.errors)]
    assert reads == [
        (0x4D4B5401, 0), (0x168, 0), (0x6B, 0), (0, 1), (7, 0), (0x0B, 0), (0x112, 0),
        (0xFFF00000, 0), (0, 1), (0x40000, 0), (0, 0), (0x40000, 0), (0, 1),
    ]
    assert errors == [1, 1, 1, 1, 0, 0, 0, 1]


def test_commit_timing_and_status():
    # CMD.COMMIT written in cycle 1 starts in cycle 3 and flips into cycle 64.
    # The second request waits for the holdoff, starts in 192 and flips in 253.
    # The estimator is busy with its first Farrow pass until cycle 271.
    # STATUS bit 3: the guard stays in acquisition while ACQ_EXIT is 0
    probes = {2: (REG_STATUS, 0b1100), 3: (REG_STATUS, 0b1110), 63: (REG_STATUS, 0b1110),
              64: (REG_STATUS, 0b1101), 66: (REG_CNT_COMMIT, 1), 67: (REG_STATUS, 0b1101),
              68: (REG_STATUS, 0b1111), 192: (REG_STATUS, 0b1111), 252: (REG_STATUS, 0b1111),
              253: (REG_STATUS, 0b1100), 254: (REG_CNT_COMMIT, 2), 272: (REG_STATUS, 0b1000)}
    timeline = Timeline()
    for cycle in range(280):
        if cycle in (0, 1, 66):
            timeline.write(*{0: (REG_CTRL, 2), 1: (REG_CMD, 1), 66: (REG_CMD, 1)}[cycle])
        if cycle - 1 in probes:
            timeline.read(probes[cycle - 1][0])
        timeline.port(valid=0)
    observed = Observed(timeline)
    assert {cycle: observed.setup_reads[cycle] for cycle in probes} == \
        {cycle: (value, 0) for cycle, (_, value) in probes.items()}


def test_manual_commit_loads_live_state_and_derived_terms():
    timeline = Timeline()
    timeline.write(REG_CTRL, 2 | (1 << 8))
    timeline.port(valid=0)
    stage_parameters(timeline, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI)
    timeline.write(REG_CMD, 1)
    timeline.port(valid=0)
    idle(timeline, 64, valid=0)
    for k in (0, 5):
        timeline.read_idle((0x200 + 16 * k + 4, 0x400 + 16 * k + 8, 0x400 + 16 * k + 12,
                            0x500 + 16 * k + 4))
    observed = Observed(timeline)
    values = [observed.reads[c][0] for c in sorted(observed.reads)]

    def signed(value):
        return value - (1 << 32) if value >> 31 else value

    beta_mean = sum(param_word(v) for v in dm.PAPER_BETA) / 16 / 2 ** 22
    phi_mean = sum(param_word(v) for v in dm.PAPER_PHI) / 16 / 2 ** 22
    filters = dm.designed_filters(quantized=True)
    for index, k in enumerate((0, 5)):
        live, phi, gain, hinv = (signed(v) for v in values[4 * index: 4 * index + 4])
        assert live == param_word(dm.PAPER_BETA[k])
        assert phi == param_word(dm.PAPER_PHI[k])
        beta = param_word(dm.PAPER_BETA[k]) / 2 ** 22
        assert abs(gain / 2 ** 18 - (1 + beta_mean) / (1 + beta)) <= 2 ** -18
        phi_removed = param_word(dm.PAPER_PHI[k]) / 2 ** 22 - phi_mean
        exact = 1 / filters.h0("timing", phi_removed)
        assert abs(hinv / 2 ** 18 - exact) <= 2 ** -17


def test_timeline_errors_are_reported():
    with pytest.raises(TimelineError):
        replay(["C 0 1 0000 " + "0" * 48 + " 1"])
    with pytest.raises(TimelineError):
        replay(["R 0", "C 0 1 0000 " + "0" * 48 + " 1", "X 1"])


def test_lane_delay_alignment_and_valid():
    timeline = Timeline()
    delays = [(k * 7) % 4 for k in range(16)]
    timeline.write(0x010, sum(delay << (2 * k) for k, delay in enumerate(delays)))
    timeline.port(valid=0)
    blocks = 200
    valid = np.ones(blocks, int)
    valid[100] = 0
    for block in range(blocks):
        timeline.port(codes=np.arange(16) * 100 + block, valid=int(valid[block]))
    idle(timeline, LATENCY + 4, valid=0)
    observed = Observed(timeline)

    # With zero parameters an observed lane leaves as its code times 16
    received = {cycle - LATENCY: (row, user) for (cycle, _, user), row
                in zip(observed.beats, observed.samples())}
    for aligned, (row, user) in received.items():
        for lane in range(16):
            if (user >> lane) & 1:
                continue
            source = aligned - delays[lane] - 1
            assert row[lane] == 16 * (lane * 100 + source)
    expected = [t for t in range(1, blocks + 1 + 3)
                if all(0 <= t - delays[k] - 1 < blocks and valid[t - delays[k] - 1]
                       for k in range(16))]
    assert sorted(received) == expected


def test_reset_under_traffic():
    timeline = Timeline()
    timeline.write(REG_CTRL, 2 | (6 << 4))
    for block in range(150):
        timeline.port(codes=np.full(16, 5))
    timeline.reset(3)
    timeline.write(REG_CTRL, 2 | (6 << 4))
    for block in range(150):
        timeline.port(codes=np.full(16, 5))
    idle(timeline, LATENCY + 2, valid=0)
    observed = Observed(timeline)

    # The second run restarts at cycle 0 after the reset and counts cycles anew
    second = timeline.start
    beats = [(int(line.split()[1], 16), int(line.split()[3], 16))
             for line in observed.lines if line[0] == "B"]
    first_run = [cycle for cycle, _ in beats if cycle < second]
    second_run = [(cycle - second, user) for cycle, user in beats if cycle >= second]
    assert first_run == [2 + block + LATENCY for block in range(150 - LATENCY)]
    assert [cycle for cycle, _ in second_run] == [block + LATENCY for block in range(150)]

    # Stage windows reach 8 blocks back, so blocks 0 to 7 carry window invalid
    flags = [(user >> 33) & 1 for _, user in second_run]
    assert flags[:8] == [1] * 8 and not any(flags[8:145])
    assert all((user >> 33) & 1 for _, user in second_run[145:])


def test_replay_command_line(tmp_path):
    import subprocess
    import sys
    timeline = Timeline()
    timeline.read(REG_STATUS)
    idle(timeline, 3)
    source = tmp_path / "timeline.txt"
    source.write_text("\n".join(timeline.text()) + "\n")
    expected = tmp_path / "expected.txt"
    result = subprocess.run([sys.executable, "-m", "dv.model.replay", str(source), str(expected)],
                            cwd=Path(__file__).resolve().parents[3], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr
    # Instants 0, 7, 14 | 21, 28 | 35, 42 and the DAC at phases 0, 0.59375
    # and 0.1875 of a turn: 1024, round(1024 * -0.8315) and round(1024 * 0.3827)
    # The read has its setup phase in the last reset cycle, so STATUS reads
    # its reset value with the pass of cycle 0 pending
    assert expected.read_text().splitlines() == [
        "I 2 4081 400 0", "Q 2 034 0000000c 0", "I 3 1020 cad 0", "I 4 0408 188 0"]

    source.write_text("R 0\nC 1 1 0000 00 1\n")
    result = subprocess.run([sys.executable, "-m", "dv.model.replay", str(source), str(expected)],
                            cwd=Path(__file__).resolve().parents[3], capture_output=True, text=True)
    assert result.returncode == 1 and "48 hex digits" in result.stderr


def test_status_read_in_last_reset_cycle():
    # The pass of cycle 0 is pending from the first reset edge, so a read with
    # its setup phase in the last cycle of a reset of 2 or 4 cycles returns
    # 0x0000000C. A one-cycle reset reaches the registers only at the end of
    # its cycle, so the read returns the value from before the reset. There a
    # manual commit has made bank B active and no pass holds slots (0x9).
    timeline = Timeline(reset_cycles=2)
    timeline.read(REG_STATUS)
    reads = [timeline.cycle]
    for cycle in range(300):
        if cycle in (1, 2):
            timeline.write(*{1: (REG_CTRL, 2), 2: (REG_CMD, 1)}[cycle])
        if cycle == 299:
            timeline.read(REG_STATUS)
            reads.append(timeline.cycle)
        timeline.port(valid=0)

    timeline.reset(1)
    timeline.read(REG_STATUS)
    reads.append(timeline.cycle)
    idle(timeline, 20, valid=0)

    timeline.reset(4)
    timeline.read(REG_STATUS)
    reads.append(timeline.cycle)
    idle(timeline, 4, valid=0)

    lines = replay(timeline.text())
    values = {int(fields[1], 16): (int(fields[3], 16), int(fields[4], 16))
              for fields in (line.split() for line in lines) if fields[0] == "Q"}
    assert [values[cycle] for cycle in reads] == [(0xC, 0), (0x9, 0), (0x9, 0), (0xC, 0)]


def test_timer_and_model_change_commits():
    # Auto mode with a 200-clock interval requests in 199, 399 and 599, and the
    # commits flip into 261, 461 and 661. The model write in 698 requests in
    # 699, and the commit waits for the holdoff of the flip in 661 until 789.
    timeline = Timeline()
    probes = {260: REG_CNT_COMMIT, 262: REG_CNT_COMMIT, 662: REG_CNT_COMMIT,
              696: REG_STATUS, 700: REG_STATUS, 849: REG_STATUS, 850: REG_STATUS,
              851: REG_CNT_COMMIT}
    for cycle in range(860):
        if cycle == 0:
            timeline.write(0x02C, 200)
        if cycle == 698:
            timeline.write(REG_CTRL, 1 | (1 << 2))
        if cycle - 1 in probes:
            timeline.read(probes[cycle - 1])
        timeline.port(valid=0)
    observed = Observed(timeline)
    reads = {cycle: observed.setup_reads[cycle][0] for cycle in probes}
    assert reads[260] == 0 and reads[262] == 1 and reads[662] == 3
    assert reads[696] == 0b001001

    # The model change also restarts the Farrow pass, so the estimator is busy
    assert reads[700] == 0b001111 and reads[849] == 0b001111
    assert reads[850] == 0b101100 and reads[851] == 4


def test_byte_strobes_on_cmd_irq_and_msigma():
    # TREADY low in cycle 200 leaves two beats held. CMD.DISCARD without its
    # byte strobe does nothing, with it discards one beat. The MSIGMA limit
    # takes the whole merged word.
    script = {250: ("W", REG_CMD, 1 << 1, 0x2), 254: ("Q", REG_CNT_OVERFLOW),
              256: ("W", REG_CMD, 1 << 1, 0x1), 260: ("Q", REG_CNT_OVERFLOW),
              262: ("Q", REG_IRQ_STATUS), 264: ("W", REG_IRQ_STATUS, 1, 0x0),
              266: ("Q", REG_IRQ_STATUS), 268: ("W", REG_IRQ_STATUS, 0xFF, 0x1),
              270: ("Q", REG_IRQ_STATUS), 272: ("W", REG_MSIGMA, 0x00000B00, 0x2),
              274: ("Q", REG_MSIGMA), 276: ("W", REG_MSIGMA, 0xFFFFFF0B, 0x1),
              278: ("Q", REG_MSIGMA), 280: ("Q", REG_CMD), 282: ("Q", 0x20C),
              284: ("W", 0x10C, 1, 0xF), 286: ("Q", 0x10C),
              288: ("W", REG_MSIGMA, 0xFFFFFF0C, 0x1), 290: ("Q", REG_MSIGMA)}
    timeline = Timeline()
    for cycle in range(300):
        access = script.get(cycle)
        if access is not None and access[0] == "Q":
            timeline.read(access[1])
        elif access is not None:
            timeline.write(*access[1:])
        timeline.port(codes=np.full(16, cycle % 2048), tready=int(cycle != 200))
    observed = Observed(timeline)
    reads = {cycle: observed.reads[cycle] for cycle in script if script[cycle][0] == "Q"}
    assert reads == {254: (0, 0), 260: (1, 0), 262: (1, 0), 266: (1, 0), 270: (0, 0),
                     274: (7, 0), 278: (0x0B, 0), 280: (0, 0), 282: (0, 1), 286: (0, 1),
                     290: (0x0B, 0)}
    errors = {cycle: observed.errors[cycle] for cycle in script if script[cycle][0] == "W"}
    assert errors == {250: 0, 256: 0, 264: 0, 268: 0, 272: 1, 276: 0, 284: 1, 288: 1}


def test_off_mode_commit_loads_estimator_and_clamps():
    # Staged values beyond the limits are snapshot and loaded at the limit
    staged = {0x100: param_word(-0.01), 0x120: param_word(0.3), 0x124: param_word(0.1),
              0x128: param_word(-0.2)}
    probes = [0x200, 0x220, 0x224, 0x228, 0x420, 0x428, 0x120, REG_STATUS]
    timeline = Timeline()
    timeline.write(REG_CTRL, 0x168 | 3)
    timeline.port(valid=0)
    for addr, value in staged.items():
        timeline.write(addr, value)
        timeline.port(valid=0)
    timeline.write(REG_CMD, 1)
    idle(timeline, 80, valid=0)
    timeline.read_idle(probes)
    observed = Observed(timeline)
    values = [observed.reads[cycle][0] for cycle in sorted(observed.reads)]
    mask = 0xFFFFFFFF
    assert values[:6] == [param_word(-0.01) & mask, 1048576, param_word(0.1), -419430 & mask,
                          1048576, -419430 & mask]
    assert values[6] == param_word(0.3)
    assert values[7] & 0b100011 == 1

    # Injection stops from the second cycle after the CTRL write
    assert observed.inject[1][0] != 0
    assert all(observed.inject[cycle][0] == 0 for cycle in range(2, 80))


def test_model_change_during_commit_requests_another():
    # CMD.COMMIT in cycle 1 starts in 3 and flips into 64. The model write in
    # 10 differs from the running commit's model, so a second commit starts
    # after the holdoff in 192 with the bandwidth model and flips into 253.
    # Model 0 in force in 201 to 203 requests a third commit, which starts in
    # 381 with the bandwidth model in force again and flips into 442. A write
    # of the same model in 500 requests nothing.
    manual = 0x168 & ~3 | 2
    writes = {0: manual, 10: manual | 4, 200: manual, 203: manual | 4, 500: manual | 4}
    probes = {100: REG_STATUS, 190: REG_STATUS, 254: REG_STATUS, 255: REG_CNT_COMMIT,
              441: REG_STATUS, 442: REG_STATUS, 443: REG_CNT_COMMIT, 700: REG_CNT_COMMIT,
              701: REG_STATUS}
    timeline = Timeline()
    for cycle in range(710):
        if cycle in writes:
            timeline.write(REG_CTRL, writes[cycle])
        elif cycle == 1:
            timeline.write(REG_CMD, 1)
        elif cycle - 1 in probes:
            timeline.read(probes[cycle - 1])
        timeline.port(valid=0)
    observed = Observed(timeline)
    reads = {cycle: observed.setup_reads[cycle][0] for cycle in probes}
    status = {cycle: value & 0b100011 for cycle, value in reads.items()
              if probes[cycle] == REG_STATUS}
    assert status == {100: 0b000011, 190: 0b000011, 254: 0b100010, 441: 0b100010,
                      442: 0b100001, 701: 0b100001}
    assert (reads[255], reads[443], reads[700]) == (2, 3, 3)


def test_sticky_overrange_timing():
    # Over-range of lane 3 at the port in 50 reads from 53. OVR_CLEAR in 61
    # clears it. Lane 5 at the port in 70 sets in 72, the cycle of a second
    # OVR_CLEAR, and the set wins. A CMD write without its byte strobe clears
    # nothing.
    # Each read has its setup phase in the cycle before its key
    script = {53: ("Q", REG_OVR_STATUS), 54: ("Q", REG_OVR_STATUS),
              60: ("W", REG_CMD, 1 << 3, 0xF), 62: ("Q", REG_OVR_STATUS),
              63: ("Q", REG_OVR_STATUS), 71: ("W", REG_CMD, 1 << 3, 0xF),
              74: ("Q", REG_OVR_STATUS), 80: ("W", REG_CMD, 1 << 3, 0x0),
              83: ("Q", REG_OVR_STATUS)}
    timeline = Timeline()
    for cycle in range(90):
        access = script.get(cycle)
        if access is not None and access[0] == "Q":
            timeline.read(access[1])
        elif access is not None:
            timeline.write(*access[1:])
        timeline.port(ovr={50: 1 << 3, 70: 1 << 5}.get(cycle, 0))
    observed = Observed(timeline)
    reads = {cycle - 1: observed.reads[cycle][0] for cycle in script if script[cycle][0] == "Q"}
    assert reads == {52: 0, 53: 0x8, 61: 0x8, 62: 0, 73: 0x20, 82: 0x20}


def test_reject_interrupt_on_invalid_blocks():
    # Every strobed lane of the invalid blocks 100 to 104 is a rejection
    timeline = Timeline()
    for cycle in range(130):
        if cycle in (99, 121):
            timeline.read(REG_IRQ_STATUS)
        if cycle == 120:
            timeline.read(REG_CNT_REJ_INVALID)
        timeline.port(valid=int(not 100 <= cycle <= 104))
    observed = Observed(timeline)
    strobed = sum(bin(observed.inject[cycle][0]).count("1") for cycle in range(100, 105))
    assert strobed >= 10
    assert observed.reads[120] == (strobed, 0)
    assert observed.reads[99][0] & 2 == 0
    assert observed.reads[121][0] & 2 == 2
