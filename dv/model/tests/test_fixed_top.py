# =============================================================================
# test_fixed_top.py : timeline-level properties of the model
# =============================================================================

from pathlib import Path

import numpy as np
import pytest

from dv.model import double_model as dm
from dv.model.fixed_front import CalSched
from dv.model.fixed_stimulus import Timeline, param_word, to_codes
from dv.model.replay import TimelineError, replay

LATENCY = 107
REG_CTRL = 0x004
REG_MSIGMA = 0x008
REG_LEAD = 0x00C
REG_CMD = 0x030
REG_STATUS = 0x034
REG_FIFO_LEVEL = 0x038
REG_IRQ_STATUS = 0x040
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
                           "two_pass_agsi", 6)[-1]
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

    # The 63 held for one cycle, so the next instant is 7 after the last one
    last = max(n for n in instants if n < 16 * 25)
    assert min(n for n in instants if n >= 16 * 25) == max(16 * 25, last + 7)


def test_reserved_lanes_follow_injection_with_lead():
    timeline = Timeline()
    for cycle in range(300):
        if cycle in (5, 120, 124):
            timeline.write(REG_LEAD, {5: 9, 120: 3, 124: 20}[cycle])
        timeline.port()
    idle(timeline, LATENCY + 1)
    observed = Observed(timeline)
    reserved = {cycle - LATENCY: user & 0xFFFF for cycle, _, user in observed.beats}

    # Lead 0 to 9 drains at once. 9 to 3 drains cycles 121 to 129, and the
    # write of 20 during that drain starts a second drain of 3 clocks at 130.
    quiet = set(range(121, 133))
    expected = {}
    for cycle, (mask, _) in observed.inject.items():
        if cycle in quiet:
            assert mask == 0
            continue
        lead = 0 if cycle < 6 else 9 if cycle <= 120 else 20
        if mask and cycle + lead in reserved:
            expected[cycle + lead] = mask
    assert {block: mask for block, mask in reserved.items() if mask} == expected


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
        if block in (300, 330):
            timeline.read(REG_CNT_OVERFLOW)
        if block in (299, 310):
            timeline.read(REG_FIFO_LEVEL)
        if block == 320:
            timeline.write(REG_CMD, 1 << 1)
        if block == 331:
            timeline.read(REG_IRQ_STATUS)
        timeline.port(codes=np.full(16, block), tready=tready)
    idle(timeline, LATENCY + 80, valid=0)
    observed = Observed(timeline)

    # TREADY low from cycle 200: the FIFO reaches 64 in cycle 263, where the
    # arriving beat of block 157 and 63 held beats are dropped.
    assert observed.reads[299] == (36, 0)
    assert observed.reads[300] == (64, 0)
    assert observed.reads[310] == (37, 0)

    # CMD.DISCARD acts in cycle 321 and discards 36 of the 37 held beats
    assert observed.reads[330] == (100, 0)
    assert observed.reads[331][0] & 1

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
    probes = {2: (REG_STATUS, 0b100), 3: (REG_STATUS, 0b110), 63: (REG_STATUS, 0b110),
              64: (REG_STATUS, 0b101), 65: (REG_CNT_COMMIT, 1), 67: (REG_STATUS, 0b101),
              68: (REG_STATUS, 0b111), 192: (REG_STATUS, 0b111), 252: (REG_STATUS, 0b111),
              253: (REG_STATUS, 0b100), 254: (REG_CNT_COMMIT, 2), 272: (REG_STATUS, 0b000)}
    timeline = Timeline()
    for cycle in range(280):
        if cycle in (0, 1, 66):
            timeline.write(*{0: (REG_CTRL, 2), 1: (REG_CMD, 1), 66: (REG_CMD, 1)}[cycle])
        if cycle in probes:
            timeline.read(probes[cycle][0])
        timeline.port(valid=0)
    observed = Observed(timeline)
    assert {cycle: observed.reads[cycle] for cycle in probes} == \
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
        for addr in (0x200 + 16 * k + 4, 0x400 + 16 * k + 8, 0x400 + 16 * k + 12,
                     0x500 + 16 * k + 4):
            timeline.read(addr)
            timeline.port(valid=0)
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
    assert expected.read_text().splitlines() == [
        "I 2 4081 400", "Q 2 034 00000004 0", "I 3 1020 cad", "I 4 0408 188"]

    source.write_text("R 0\nC 1 1 0000 00 1\n")
    result = subprocess.run([sys.executable, "-m", "dv.model.replay", str(source), str(expected)],
                            cwd=Path(__file__).resolve().parents[3], capture_output=True, text=True)
    assert result.returncode == 1 and "48 hex digits" in result.stderr


def test_timer_and_model_change_commits():
    # Auto mode with a 200-clock interval requests in 199, 399 and 599, and the
    # commits flip into 261, 461 and 661. The model write in 698 requests in
    # 699, and the commit waits for the holdoff of the flip in 661 until 789.
    timeline = Timeline()
    probes = {260: REG_CNT_COMMIT, 262: REG_CNT_COMMIT, 662: REG_CNT_COMMIT,
              697: REG_STATUS, 700: REG_STATUS, 849: REG_STATUS, 850: REG_STATUS,
              851: REG_CNT_COMMIT}
    for cycle in range(860):
        if cycle == 0:
            timeline.write(0x02C, 200)
        if cycle == 698:
            timeline.write(REG_CTRL, 1 | (1 << 2))
        if cycle in probes:
            timeline.read(probes[cycle])
        timeline.port(valid=0)
    observed = Observed(timeline)
    reads = {cycle: observed.reads[cycle][0] for cycle in probes}
    assert reads[260] == 0 and reads[262] == 1 and reads[662] == 3
    assert reads[697] == 0b000001

    # The model change also restarts the Farrow pass, so the estimator is busy
    assert reads[700] == 0b000111 and reads[849] == 0b000111
    assert reads[850] == 0b100100 and reads[851] == 4
