# =============================================================================
# test_lead_change.py : sequence hold on a lead decrease
# =============================================================================

import numpy as np
import pytest

from dv.model.fixed_front import CalSched
from dv.model.fixed_stimulus import Timeline
from dv.model.replay import replay

LATENCY = 107
REG_CTRL = 0x004
REG_MSIGMA = 0x008
REG_LEAD = 0x00C
REG_TRIM_AMP = 0x028
REG_CNT_BUSY_SKIP = 0x08C
REG_CNT_UPDATE = 0x0A0
CTRL_FREEZE = 0x169
SAME_LANE_BLOCKS = 7


# -----------------------------------------------------------------------------
# Reference of the lead rule
# -----------------------------------------------------------------------------
def schedule_value(schedule, cycle):
    """Value in force in a cycle under a sorted cycle -> value schedule."""
    value = None
    for start, item in sorted(schedule.items()):
        if start <= cycle:
            value = item
    return value


def lead_timeline(leads, cycles):
    """Lead read in every cycle, draining cycles and held cycles."""
    lead = 0
    taken = 0
    drain_end = None
    read_lead = []
    draining = set()
    held = set()
    for cycle in range(cycles):
        if drain_end == cycle:
            lead = taken
            drain_end = None
        register = schedule_value(leads, cycle)
        if drain_end is None and register != lead:
            if lead == 0:
                lead = register
            else:
                taken = register
                drain_end = cycle + lead
                draining.update(range(cycle, cycle + lead))
                held.update(range(cycle, cycle + max(lead - register, 0)))
        read_lead.append(lead)
    return read_lead, draining, held


def reference(leads, msigmas, cycles):
    """Strobed instants and their port samples.

    The present sequence rule runs on a virtual timeline that leaves the held
    cycles out, and each instant is moved 16 samples later for every held
    cycle before it.
    """
    read_lead, draining, held = lead_timeline(leads, cycles)
    virtual = 0
    pending = 0
    last = None
    msigma = None
    strobed = []
    for cycle in range(cycles):
        if cycle in held:
            continue
        shift = 16 * (cycle - virtual)
        value = schedule_value(msigmas, cycle)
        if msigma is not None and value != msigma:
            pending = max(16 * virtual, last + value)
        msigma = value
        while pending < 16 * (virtual + 1):
            if cycle not in draining:
                strobed.append((cycle, pending + shift))
            last = pending
            pending += value
        virtual += 1
    port = [(cycle, n + 16 * read_lead[cycle]) for cycle, n in strobed]
    return strobed, port, held, draining


def run_model(leads, msigmas, cycles):
    """Strobed instants, reserved port samples, drain and sequence of CalSched."""
    calsched = CalSched()
    cfg = {"msigma": 0, "lead": 0, "mode": 0, "ref_freq": 0, "ref_amp": 0, "trim_phase": 0}
    strobed = []
    port = []
    draining = set()
    sequence = []
    for cycle in range(cycles):
        cfg["lead"] = schedule_value(leads, cycle)
        cfg["msigma"] = schedule_value(msigmas, cycle)
        result = calsched.step(cycle, cfg)
        strobed += [16 * cycle + lane for lane in range(16) if (result["inject"] >> lane) & 1]
        port += [16 * cycle + lane for lane in range(16) if (result["res_mask"] >> lane) & 1]
        sequence += [16 * cycle + lane for lane in result["instants"]]
        if result["draining"]:
            draining.add(cycle)
    return strobed, port, draining, sequence


def check_port(port, msigma_of, same_lane=True):
    """Port spacing against the Msigma in force and same-lane distance.

    After an Msigma change a sub-ADC may come back sooner, so same_lane is
    off where the Msigma changes.
    """
    port = np.array(port)
    spacing = np.diff(port)
    limits = np.array([msigma_of(i) for i in range(1, len(port))])
    assert (spacing >= limits).all(), f"port samples {spacing.min()} apart"
    for lane in range(16 if same_lane else 0):
        blocks = port[port % 16 == lane] // 16
        assert np.diff(blocks).min() >= SAME_LANE_BLOCKS, f"lane {lane} back too soon"
    return spacing


def since(port, cycle):
    """Port samples of the instants strobed from an inject cycle on."""
    return [n for source, n in port if source >= cycle]


def compare(leads, msigmas, cycles):
    """Model against the reference over the instants that reach the port."""
    strobed, port, held, draining = reference(leads, msigmas, cycles)
    model_strobed, model_port, model_draining, _ = run_model(leads, msigmas, cycles)
    assert model_strobed == [n for _, n in strobed]
    assert model_draining == draining
    arrived = [(cycle, n) for cycle, n in port if n < 16 * cycles]
    assert model_port == [n for _, n in arrived]
    return arrived, held


# -----------------------------------------------------------------------------
# Case A: decrease after a lane-15 instant
# -----------------------------------------------------------------------------
def test_decrease_after_lane_15_keeps_port_lattice():
    # 16c - 1 is a multiple of 9 for c = 103
    change = 103
    leads = {0: 0, 20: 5, change: 0}
    port, held = compare(leads, {0: 9}, 300)
    assert held == set(range(change, change + 5))

    check_port([n for _, n in port], lambda i: 9)
    samples = since(port, 20)
    assert (np.diff(samples) % 9 == 0).all()
    before = max(n for n in samples if n < 16 * change + 80)
    after = min(n for n in samples if n >= 16 * change + 80)
    assert before == 16 * change + 79
    assert after == 16 * change + 88


def test_decrease_at_msigma_7_keeps_port_lattice():
    # 16c - 1 is a multiple of 7 for c = 106
    change = 106
    port, held = compare({0: 0, 20: 3, change: 0}, {0: 7}, 300)
    assert held == set(range(change, change + 3))
    check_port([n for _, n in port], lambda i: 7)
    assert (np.diff(since(port, 20)) % 7 == 0).all()


# -----------------------------------------------------------------------------
# Case B: long drain ending in a short lead
# -----------------------------------------------------------------------------
def test_decrease_40_to_3_brings_no_sub_adc_back():
    change = 35
    port, held = compare({0: 0, 30: 40, change: 3}, {0: 7}, 400)
    assert held == set(range(change, change + 37))
    samples = [n for _, n in port]
    check_port(samples, lambda i: 7)
    assert (np.diff(since(port, 30)) % 7 == 0).all()

    # Strobes before the drain reach blocks up to c+39, the first after it c+43
    blocks = sorted({n // 16 for n in samples})
    gap = [(a, b) for a, b in zip(blocks, blocks[1:]) if b - a > 1 and a >= 70]
    assert gap == [(change + 39, change + 43)]


# -----------------------------------------------------------------------------
# Changes that hold nothing
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("msigma", [7, 9, 63])
def test_increase_holds_nothing(msigma):
    change = 100
    leads = {0: 0, 10: 3, change: 20}
    port, held = compare(leads, {0: msigma}, 400)
    assert held == set()
    check_port([n for _, n in port], lambda i: msigma)

    # The sequence of a run without any lead change
    plain = run_model({0: 0}, {0: msigma}, 400)[0]
    strobed = run_model(leads, {0: msigma}, 400)[0]
    drain = range(16 * change, 16 * (change + 3))
    assert strobed == [n for n in plain if n not in drain]


def test_change_from_lead_0_holds_and_drains_nothing():
    leads = {0: 0, 50: 6}
    port, held = compare(leads, {0: 7}, 300)
    assert held == set()
    draining = run_model(leads, {0: 7}, 300)[2]
    assert draining == set()
    check_port([n for _, n in port], lambda i: 7)
    assert (np.diff(since(port, 50)) == 7).all()


# -----------------------------------------------------------------------------
# LEAD written during a drain
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("second,second_held", [(1, 2), (12, 0), (3, 0)])
def test_lead_written_during_drain(second, second_held):
    # 9 to 3 drains 100 to 108 and holds 100 to 105; the value written at
    # 104 is taken at 109 and starts a second drain from 3 if it differs
    leads = {0: 0, 10: 9, 100: 3, 104: second}
    port, held = compare(leads, {0: 9}, 400)
    assert held == set(range(100, 106)) | set(range(109, 109 + second_held))
    check_port([n for _, n in port], lambda i: 9)
    assert (np.diff(since(port, 10)) % 9 == 0).all()


# -----------------------------------------------------------------------------
# Msigma change in force in a held cycle
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("msigmas,new", [
    ({0: 9, 102: 7}, 7),
    ({0: 9, 102: 7, 104: 9}, 9),
    ({0: 9, 105: 11}, 11),
    ({0: 9, 106: 7}, 7),
])
def test_msigma_change_in_held_cycle(msigmas, new):
    # 8 to 2 drains 100 to 107 and holds 100 to 105, so a change in force in
    # 102 to 105 takes effect in 106 against the Msigma of cycle 99
    change = 100
    leads = {0: 0, 10: 8, change: 2}
    port, held = compare(leads, msigmas, 400)
    assert held == set(range(change, change + 6))

    sequence = run_model(leads, msigmas, 400)[3]
    last = max(n for n in sequence if n < 16 * change)
    resumed = min(n for n in sequence if n >= 16 * (change + 6))
    expected = last + 16 * 6 + 9 if new == 9 else max(16 * (change + 6), last + 16 * 6 + new)
    assert resumed == expected

    check_port([n for _, n in port], lambda i: schedule_value(msigmas, port[i][0]), new == 9)
    port = [(cycle, n) for cycle, n in port if cycle >= 10]
    spacing = np.diff([n for _, n in port])
    across = next(i for i, (cycle, _) in enumerate(port) if cycle >= change)
    assert (spacing[:across - 1] == 9).all()
    assert spacing[across - 1] >= new
    assert (spacing[across:] == new).all()


# -----------------------------------------------------------------------------
# Whole model: reconstructed flags and busy skips
# -----------------------------------------------------------------------------
def beats_of(timeline):
    beats = []
    for line in replay(timeline.text()):
        fields = line.split()
        if fields[0] == "B":
            beats.append((int(fields[1], 16) - timeline.start, int(fields[3], 16)))
    return beats


def reads_of(timeline):
    return [int(line.split()[3], 16) for line in replay(timeline.text()) if line[0] == "Q"]


def test_case_a_reconstructed_flags_at_top_level():
    # LEAD reaches the inject timeline two cycles after the write, so the
    # write of 0 in cycle 101 is in force in cycle 103, where 16*103 - 1 is
    # an instant at Msigma 9
    timeline = Timeline()
    writes = {0: (REG_CTRL, CTRL_FREEZE), 1: (REG_TRIM_AMP, 0), 2: (REG_MSIGMA, 9),
              18: (REG_LEAD, 5), 101: (REG_LEAD, 0)}
    for cycle in range(300):
        if cycle in writes:
            timeline.write(*writes[cycle])
        timeline.port()
    for _ in range(LATENCY + 1):
        timeline.port()
    # Lead 5 reserves from block 25 on
    change = 103
    flagged = [16 * block + lane for block, user in
               ((cycle - LATENCY, user) for cycle, user in beats_of(timeline))
               if block >= 25 for lane in range(16) if (user >> lane) & 1]
    spacing = np.diff(flagged)
    assert len(flagged) > 200
    assert spacing.min() >= 9 and (spacing % 9 == 0).all()
    assert 16 * change + 79 in flagged and 16 * change + 88 in flagged


def test_case_b_no_busy_skip_at_top_level():
    rng = np.random.default_rng(7)
    timeline = Timeline()
    # The first Farrow pass holds the estimator for 272 cycles after reset
    writes = {0: (REG_TRIM_AMP, 0), 400: (REG_LEAD, 40), 405: (REG_LEAD, 3)}
    for cycle in range(700):
        if cycle in writes:
            timeline.write(*writes[cycle])
        timeline.port(codes=rng.integers(-2048, 2048, 16))
    timeline.read(REG_CNT_BUSY_SKIP)
    timeline.port()
    timeline.read(REG_CNT_UPDATE)
    timeline.port()
    timeline.port()
    busy_skip, updates = reads_of(timeline)
    assert updates > 500
    assert busy_skip == 0
