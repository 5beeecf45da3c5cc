# =============================================================================
# test_fixed_guard.py : guard rules of the bit-accurate model
# =============================================================================

import numpy as np
import pytest

from dv.model import double_model as dm
from dv.model import fixed_guard as fg
from dv.model.fixed_stimulus import Timeline, to_codes
from dv.model.fixed_top import Stimulus, Top
from dv.model.replay import parse, segments

REF_RESET = 0x09800000
REF_FREQ = 0x34000000
CTRL_AUTO = (1 << 3) | (6 << 4)
CM_REMOVE = 1 << 8
MODE_FREEZE = 1
REG_CTRL = 0x004
REG_MU = 0x014
REG_REF_FREQ = 0x01C
REG_COMMIT_INTERVAL = 0x02C
REG_STATUS = 0x034
REG_IRQ_STATUS = 0x040
REG_ACQ_EXIT = 0x05C
REG_WDOG_WINDOW = 0x068
REG_RESIDUAL = 0x074
REG_OOB_POWER = 0x07C
COUNTERS = {"rej_outlier": 0x088, "freeze": 0x094, "oob": 0x09C, "update": 0x0A0}
LSB = 2.0 ** -22

# Recommended settings of the robustness case
GUARD_SETTINGS = [(0x04C, 0x2), (0x050, 0x60), (0x054, 0xC00), (0x058, 0x100000),
                  (0x05C, 0x800), (0x060, 0x4E20), (0x064, 0x40), (0x068, 0x400),
                  (0x06C, 0x8)]
REG_OUTLIER_MULT = 0x050
REG_OUTLIER_FLOOR = 0x054

# Thermal noise of the testbench's noisy plant, code LSB rms
THERMAL_NOISE_LSB = 0.14


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


# -----------------------------------------------------------------------------
# Plant and run
# -----------------------------------------------------------------------------
class GuardRun:
    """Auto-mode run at Msigma 7 with the reference tone at every reserved
    instant, register writes at chosen blocks and plant changes.

    steps maps a block to (alpha, beta, phi) in force from it, spoil maps a
    block to {lane: code} for reserved samples replaced, gaps holds blocks
    with valid low and probes maps a block to a register read. drift holds
    the change of alpha, beta and phi per sample period, sixteen values each,
    and noise the rms thermal noise of every sample in code LSB.
    """

    def __init__(self, blocks, alpha, beta, phi, writes=None, steps=None, spoil=None,
                 gaps=(), probes=None, settings=GUARD_SETTINGS, path_gain=1.0,
                 path_delay=0.0, drift=None, noise=0.0, seed=1, ctrl=CTRL_AUTO | CM_REMOVE):
        self.blocks = blocks
        writes = dict(writes or {})
        steps = dict(steps or {})
        steps.setdefault(0, (alpha, beta, phi))
        spoil = dict(spoil or {})
        probes = dict(probes or {})

        # Configuration writes, one per cycle, ahead of the plant changes
        script = {}
        cycle = 0
        for addr, value in settings:
            script[cycle] = (addr, value)
            cycle += 1
        script[cycle] = (REG_REF_FREQ, REF_FREQ)
        self.ref_block = cycle + 2
        script[cycle + 1] = (REG_CTRL, ctrl)
        script.update(writes)
        self.first = cycle + 2

        # Non-reserved samples of each parameter set
        signal = dm.ten_tone()
        n = np.arange(blocks * 16)
        rates = np.zeros((3, 16)) if drift is None else np.asarray(drift, dtype=float)
        ramp = rates[:, n % 16] * n
        sets = {}
        for block, params in steps.items():
            if drift is None:
                samples, _ = dm.plant(signal, blocks * 16, *params)
            else:
                a, b_, p = (np.asarray(params[i])[n % 16] + ramp[i] for i in range(3))
                samples = a + (1 + b_) * signal.at(n - p)
            sets[block] = samples.reshape(blocks, 16)
        order = sorted(sets)

        omega = 2 * np.pi * REF_FREQ / 2 ** 32
        samples = np.zeros((blocks, 16))
        phase = 0
        instant = 0
        self.instants = []
        for block in range(blocks):
            current = max(b for b in order if b <= block)
            a, b_, p = steps[current]
            samples[block] = sets[current][block]
            freq = REF_RESET if block < self.ref_block else REF_FREQ
            while instant < 16 * (block + 1):
                lane = instant - 16 * block
                theta = 2 * np.pi * ((phase + lane * freq) % 2 ** 32) / 2 ** 32
                now = ramp[:, instant]
                clean = 0.5 * path_gain * np.cos(theta - omega * (p[lane] + now[2] + path_delay))
                samples[block, lane] = a[lane] + now[0] + (1 + b_[lane] + now[1]) * clean
                self.instants.append((block, lane))
                instant += 7
            phase = (phase + 16 * freq) % 2 ** 32
        codes = to_codes(samples, noise, np.random.default_rng(seed))
        for block, lanes in spoil.items():
            for lane, code in lanes.items():
                codes[block, lane] = code
        self.codes = codes

        timeline = Timeline()
        gap_set = set(gaps)
        for block in range(blocks):
            if block in script:
                timeline.write(*script[block])
            elif block - 1 in probes:
                timeline.read(probes[block - 1])
            timeline.port(codes=codes[block], valid=0 if block in gap_set else 1)
        timeline.read_live_state()
        timeline.read_idle(COUNTERS.values())
        timeline.read_idle((REG_STATUS, REG_IRQ_STATUS))

        ((start, stim, _),) = segments(parse(timeline.text()))
        self.start = start
        self.top = Top()
        lines, _ = self.top.run(stim, trace=True)
        self.trace = self.top.trace
        reads = [(int(line.split()[1]), signed32(int(line.split()[3], 16)))
                 for line in lines if line[0] == "Q"]
        tail = [value for _, value in reads[-(48 + len(COUNTERS) + 2):]]
        self.state = np.array(tail[:48]).reshape(16, 3) * LSB
        self.counters = dict(zip(COUNTERS, tail[48:48 + len(COUNTERS)]))
        self.status, self.irq_status = tail[-2:]
        self.probes = {cycle - 1: value for cycle, value in reads if cycle - 1 in probes}
        self.beats = {int(line.split()[1]) - 107: int(line.split()[3], 16)
                      for line in lines if line[0] == "B"}

    def state_at(self, cycle):
        """Estimator state seen in a model cycle, from the record of writes."""
        state = np.zeros((3, 16), np.int64)
        for when, field, k, value in self.trace["writes"]:
            if when < cycle:
                state[field][k] = value
        return state.T * LSB

    def states(self, first, last):
        """Estimator state seen in every cycle of [first, last)."""
        writes = sorted(self.trace["writes"])
        state = np.zeros((3, 16), np.int64)
        out = np.zeros((last - first, 16, 3))
        index = 0
        for cycle in range(first, last):
            while index < len(writes) and writes[index][0] < cycle:
                _, field, k, value = writes[index]
                state[field][k] = value
                index += 1
            out[cycle - first] = state.T * LSB
        return out

    def clean_tests(self, settle=200):
        """Residual tests from settle cycles after acquisition ended, as
        (cycle, T0, lane, ae, limit, acq, outlier)."""
        exit_cycle = self.trace["acq"].index(0)
        return [entry for entry in self.trace["tests"] if entry[0] > exit_cycle + settle]


def short_window(window=256):
    """Recommended settings with a shorter watchdog window, written before
    the watchdog arms."""
    return [(addr, window if addr == REG_WDOG_WINDOW else value) for addr, value in GUARD_SETTINGS]


def paper():
    return dm.PAPER_ALPHA.copy(), dm.PAPER_BETA.copy(), dm.PAPER_PHI.copy()


# -----------------------------------------------------------------------------
# Residual test
# -----------------------------------------------------------------------------
def test_outliers_rejected_and_parameters_held():
    rng = np.random.default_rng(5)
    blocks = 2200
    probe = GuardRun(blocks, *paper())
    instants = [(b, k) for b, k in probe.instants if 1500 <= b < 2100]
    chosen = [instants[i] for i in rng.choice(len(instants), 40, replace=False)]
    spoil = {}
    for block, lane in chosen:
        spoil.setdefault(block, {})[lane] = int(rng.integers(-2048, 2048))
    run = GuardRun(blocks, *paper(), spoil=spoil)

    tests = {(t0 - 2, lane): (ae, limit, outlier)
             for _, t0, lane, ae, limit, _, outlier in run.trace["tests"]}
    above = [key for key in chosen if key in tests and tests[key][0] > tests[key][1] >= 0]
    assert len(above) >= 35
    assert all(tests[key][2] for key in above)
    assert all(not tests[key][2] for key in tests if key not in chosen and key[0] > 1500)
    assert run.counters["rej_outlier"] == sum(tests[key][2] for key in chosen if key in tests)

    # Reject flag on the beat of every rejected block
    for block, _ in above:
        assert (run.beats[block] >> 34) & 1

    # No parameter moves by more than 1e-3 from its value before the outliers
    reference = run.state_at(1500)
    moves = [np.abs(run.state_at(cycle) - reference).max() for cycle in range(1500, 2150, 10)]
    assert max(moves) < 1e-3


def test_outlier_skips_write_and_phi_powers():
    # Instants of block 1300 are lanes 4 and 11
    run = GuardRun(1400, *paper(), spoil={1300: {4: 2047}})
    tests = [entry for entry in run.trace["tests"] if entry[1] - 2 == 1300 and entry[2] == 4]
    assert tests and tests[0][6] == 1
    t0 = tests[0][1]
    assert not [entry for entry in run.trace["writes"] if entry[0] == t0 + 15 and entry[2] == 4]
    assert run.counters["rej_outlier"] == 1


# -----------------------------------------------------------------------------
# Running residual and acquisition
# -----------------------------------------------------------------------------
def test_running_residual_rule():
    run = GuardRun(900, *paper(), probes={b: REG_RESIDUAL for b in range(400, 900, 50)})
    accepted = {}
    for cycle, _, _, ae, _, _, outlier in run.trace["tests"]:
        if not outlier:
            accepted.setdefault(cycle, []).append(ae)
    m = fg.M_INIT
    expected = {}
    first_entry = run.first - 1
    for cycle in range(900):
        expected[cycle] = m >> 6
        if cycle in (first_entry - 1, first_entry):
            m = fg.M_INIT
        else:
            batch = accepted.get(cycle - 1, [])
            m = m - len(batch) * (m >> 6) + sum(batch)
    for cycle, value in run.probes.items():
        assert value == expected[cycle]


def test_acquisition_exit_and_hold():
    run = GuardRun(1200, *paper())
    acq = run.trace["acq"]
    exit_cycle = acq.index(0)
    assert run.first < exit_cycle < 900
    assert all(value == 0 for value in acq[exit_cycle:])

    settings = [(addr, 0 if addr == REG_ACQ_EXIT else value) for addr, value in GUARD_SETTINGS]
    held = GuardRun(1200, *paper(), settings=settings)
    assert all(held.trace["acq"])
    assert held.status >> 3 & 1
    assert held.trace["windows"] == []


def test_restart_after_offset_step():
    alpha, beta, phi = paper()
    step = (alpha + 5e-3, beta, phi)
    run = GuardRun(3600, alpha, beta, phi, steps={1500: step}, gaps=range(1480, 1520))
    acq = run.trace["acq"]
    assert acq[1490] == 0
    assert any(acq[1520:1700])
    assert acq[-1] == 0
    assert run.counters["rej_outlier"] >= 8
    assert run.irq_status >> 7 & 1
    assert np.abs(run.state[:, 0] - step[0]).max() < 1e-3


# -----------------------------------------------------------------------------
# Watchdog, backoff and rollback
# -----------------------------------------------------------------------------
def rollback_settings():
    """Relative outlier test and restart off."""
    changes = {0x050: 0, 0x06C: 0, REG_WDOG_WINDOW: 256}
    return [(addr, changes.get(addr, value)) for addr, value in GUARD_SETTINGS]


def test_divergence_rolls_back_to_last_good_bank():
    alpha, beta, phi = paper()
    writes = {1800: (REG_COMMIT_INTERVAL, 0xFFFFF), 2800: (REG_MU, 0x1FFFF)}
    probes = {2699: REG_STATUS}
    probes.update({2700 + i: 0x300 + 16 * (i // 3) + 4 * (i % 3) for i in range(48)})
    probes.update({2750 + i: 0x400 + 16 * (i // 3) + 4 * (i % 3) for i in range(48)})
    run = GuardRun(4000, alpha, beta, phi, writes=writes, probes=probes,
                   settings=rollback_settings(), path_gain=1.03, path_delay=0.02)
    assert run.trace["rollbacks"]
    load = run.trace["rollbacks"][0]
    bank = 2750 if run.probes[2699] & 1 else 2700
    good = np.array([run.probes[bank + i] for i in range(48)]).reshape(16, 3) * LSB
    converged = run.state_at(2800)
    restored = run.state_at(load + 1)

    # Every update in flight is cancelled, so the state is the last good bank,
    # raw, with the common trim error
    assert (restored == good).all()
    assert np.mean(converged[:, 1] - beta) > 0.02
    assert np.mean(converged[:, 2] - phi) > 0.015
    assert np.abs(restored - converged).max() < 1e-3
    assert not [w for w in run.trace["writes"] if load < w[0] <= load + 22]

    # Rollback flag on the blocks whose T0+18 lies in L to L+17, acquisition
    # flag on the blocks whose T0+18 saw acq
    flagged = {block for block, user in run.beats.items() if user >> 36 & 1}
    assert set(range(load - 20, load - 2)) <= flagged
    assert not flagged & set(range(load - 40, load - 20))
    acq = run.trace["acq"]
    assert all((run.beats[block] >> 37 & 1) == acq[block + 20]
               for block in range(300, 1500))

    # Backoff to MU/2, then back after a clean window
    backoff = run.trace["backoff"]
    assert backoff[load] == 1 and backoff[load + 300] == 0
    assert run.counters["freeze"] >= 1 and run.irq_status >> 5 & 1


def test_slow_drift_keeps_watchdog_quiet():
    alpha, beta, phi = paper()
    steps = {b: (alpha + 6e-7 * b * np.where(np.arange(16) % 2, 1, -1), beta + 5e-7 * b, phi)
             for b in range(0, 4000, 100)}
    run = GuardRun(4000, alpha, beta, phi, steps=steps, settings=short_window())
    assert len(run.trace["windows"]) >= 8
    assert not any(window[3] for window in run.trace["windows"])
    assert run.counters["freeze"] == 0


# -----------------------------------------------------------------------------
# Drifting and noisy plants
# -----------------------------------------------------------------------------
def drift_rates():
    """Drift per sample period of the testbench's drift case."""
    k = np.arange(16)
    return np.stack([np.where(k % 2, -4e-8, 4e-8), np.full(16, 3e-8),
                     np.where(k % 3, 2e-8, -2e-8)])


def test_code_steps_under_drift_pass_the_floor():
    # Without noise the running residual falls far below the quantization
    # step, so OUTLIER_FLOOR sets the threshold. A reserved code that steps by
    # one LSB under drift gives |e| of one to two LSB, which a floor of
    # one LSB rejects at four times the mean.
    changes = {REG_OUTLIER_MULT: 0x40, REG_OUTLIER_FLOOR: 0x800}
    one_lsb = [(addr, changes.get(addr, value)) for addr, value in short_window()]
    old = GuardRun(7500, *paper(), settings=one_lsb, drift=drift_rates(), ctrl=CTRL_AUTO)
    tests = old.clean_tests()
    rejected = [entry[3] * LSB * 2048 for entry in tests if entry[6]]
    assert len(rejected) > 0.02 * len(tests)
    assert 1.0 <= min(rejected) and max(rejected) < 2.5

    run = GuardRun(7500, *paper(), settings=short_window(), drift=drift_rates(), ctrl=CTRL_AUTO)
    tests = run.clean_tests()
    assert len(tests) > 15000
    assert sum(entry[6] for entry in tests) <= 0.001 * len(tests)
    assert not any(window[3] for window in run.trace["windows"])


@pytest.mark.parametrize("seed", [1, 2])
def test_noisy_plant_robustness(seed):
    # Target 3 outliers on the noisy plant: 1 % of reserved samples replaced
    # from block 2500, parameters held within 1e-3 of their mean over the
    # 1,024 blocks before
    rng = np.random.default_rng(100 + seed)
    blocks, start, span = 6500, 2500, 1024
    spoil = {}
    for block in range(start + 10, blocks - 200):
        for lane in range(16):
            if (16 * block + lane) % 7 == 0 and rng.random() < 0.01:
                spoil.setdefault(block, {})[lane] = int(rng.integers(-2048, 2048))
    run = GuardRun(blocks, *paper(), spoil=spoil, noise=THERMAL_NOISE_LSB, seed=seed,
                   ctrl=CTRL_AUTO)

    replaced = {(block, lane) for block, lanes in spoil.items() for lane in lanes}
    clean = [entry for entry in run.clean_tests() if (entry[1] - 2, entry[2]) not in replaced]
    assert sum(entry[6] for entry in clean) <= 0.005 * len(clean)
    tested = [entry for entry in run.trace["tests"] if (entry[1] - 2, entry[2]) in replaced]
    assert len(tested) >= 0.9 * len(replaced)
    assert all(entry[6] for entry in tested if entry[3] > entry[4] >= 0)

    states = run.states(start - span, blocks)
    converged = states[:span].mean(axis=0)
    assert np.abs(states[span:] - converged).max() < 1e-3


# -----------------------------------------------------------------------------
# Out-of-band monitor
# -----------------------------------------------------------------------------
def test_oob_monitor_against_double():
    rng = np.random.default_rng(2)
    blocks = 300
    x = rng.integers(-2 ** 15, 2 ** 15, (blocks, 16))
    n = np.arange(blocks * 16)
    x = x // 64 + np.round(2 ** 16 * 0.1 * np.cos(0.85 * np.pi * n)).reshape(blocks, 16)
    valid = np.ones(blocks, bool)
    valid[150] = False
    reserved = np.zeros((blocks, 16), bool)
    power, flag = fg.oob_monitor(x.astype(np.int64), valid, reserved,
                                 np.full(blocks + 110, 20000), blocks + 110)
    taps = fg.HPF / 2 ** 20
    stream = x.reshape(-1) / 2 ** 16
    p = 0.0
    for cycle in range(blocks + 110):
        b = cycle - 5 - fg.OOB_DATA
        if 6 <= b < blocks and valid[b - 6:b + 1].all():
            centre = 16 * (b - 3) + 8
            hp = np.dot(taps, stream[centre - 51:centre + 52][::-1])
            p = p * 15 / 16 + hp * hp / 16
        assert abs(power[cycle + 1] / 2 ** 28 - p) <= 2e-6 + 1e-4 * p
    assert flag[-1] == 1 and flag[fg.OOB_DATA + 6] == 0
    tone = 0.065 * 0.01 * 2 ** 28
    assert abs(power[-1] - tone) < 0.35 * tone


def test_window_lowered_below_count_ends_at_once():
    run = GuardRun(1800, *paper(), writes={1000: (REG_WDOG_WINDOW, 256)})
    ends = [window[0] for window in run.trace["windows"]]
    assert ends[0] == 1001
    assert ends[1:4] == [1001 + 256 * i for i in range(1, 4)]


def test_startup_offsets_flagged_out_of_band_and_converge():
    alpha, beta, phi = paper()
    alpha = alpha + 0.1 * np.cos(2 * np.pi * 7 * np.arange(16) / 16)
    run = GuardRun(1600, alpha, beta, phi, probes={200: REG_OOB_POWER, 1500: REG_OOB_POWER})
    assert run.probes[200] > 0x4E20 > run.probes[1500]
    assert run.irq_status >> 4 & 1 and run.counters["oob"] >= 1
    assert any(user >> 35 & 1 for block, user in run.beats.items() if block < 300)
    assert np.abs(run.state - np.stack([alpha, beta, phi], axis=1)).max() < 1e-3


# -----------------------------------------------------------------------------
# Fold measure of the out-of-band monitor
# -----------------------------------------------------------------------------
CTRL_FREEZE_AGSI = MODE_FREEZE | (1 << 3) | (6 << 4)
CTRL_FREEZE_GSI = MODE_FREEZE | (6 << 4)
REG_MSIGMA = 0x008
REG_TRIM_AMP = 0x028
REG_IRQ_ENABLE = 0x044
REG_OOB_THRESH = 0x060
QUIET_BLOCKS = 100
TONE_BLOCKS = 700
RUN_IN_BLOCKS = 200


class MonitorRun:
    """Zero bank from reset, CTRL freeze, OOB_THRESH 0x4E20, 100 blocks of
    zero input, then blocks of the codes of source(n), full scale 1."""

    def __init__(self, source, ctrl=CTRL_FREEZE_AGSI, msigma=7, blocks=TONE_BLOCKS):
        self.blocks = blocks
        timeline = Timeline()
        writes = [(REG_MSIGMA, msigma), (REG_TRIM_AMP, 0), (REG_CTRL, ctrl),
                  (REG_OOB_THRESH, 0x4E20), (REG_IRQ_ENABLE, 1 << 4)]
        for block in range(QUIET_BLOCKS + blocks):
            if block < len(writes):
                timeline.write(*writes[block])
            codes = None
            if block >= QUIET_BLOCKS:
                codes = to_codes(source(16 * block + np.arange(16)))
            timeline.port(codes=codes)
        timeline.read_idle((COUNTERS["oob"], REG_STATUS, REG_IRQ_STATUS, REG_OOB_POWER))
        for _ in range(120):
            timeline.port(valid=0)
        ((_, stim, _),) = segments(parse(timeline.text()))
        self.top = Top()
        lines, _ = self.top.run(stim)
        reads = [int(line.split()[3], 16) for line in lines if line[0] == "Q"][-4:]
        self.cnt_oob, self.status, self.irq_status, self.power = reads
        self.beats = {int(line.split()[1]) - 107: int(line.split()[3], 16)
                      for line in lines if line[0] == "B"}
        self.fold = self.top.fold_trace["fold"]
        self.acc = self.top.fold_trace["acc"]

    def tail_flags(self):
        """Out-of-band flags of the beats after the input has run in."""
        first = QUIET_BLOCKS + RUN_IN_BLOCKS
        return [self.beats[block] >> 35 & 1
                for block in range(first, QUIET_BLOCKS + self.blocks)]

    def fold_ratio(self):
        """Mean power of the rebuilt reserved samples over that of the
        observed ones, from the accumulators at the end of the input."""
        a_res, a_obs, c_res, c_obs = (int(value) for value in
                                      self.acc[QUIET_BLOCKS + self.blocks - 10])
        return a_res * c_obs / (a_obs * c_res)


class ToneRun(MonitorRun):
    """Every lane at round(amp*2048*cos(w*n + 0.3)) after the quiet blocks."""

    def __init__(self, w, amp=0.3, ctrl=CTRL_FREEZE_AGSI, msigma=7, blocks=TONE_BLOCKS):
        super().__init__(lambda n: amp * np.cos(w * n + 0.3), ctrl, msigma, blocks)


@pytest.mark.parametrize("ctrl", [CTRL_FREEZE_AGSI, CTRL_FREEZE_GSI], ids=["agsi", "gsi"])
@pytest.mark.parametrize("turns", [0.95, 0.99])
def test_fold_flags_tone_folded_in_band(turns, ctrl):
    run = ToneRun(turns * np.pi, ctrl=ctrl)
    # The high-pass power alone stays below the threshold
    assert run.power < 0x4E20
    assert all(run.tail_flags())
    assert run.fold[fg.OOB_DATA + QUIET_BLOCKS + RUN_IN_BLOCKS:-130].all()
    assert run.cnt_oob > 0
    assert run.status >> 10 & 1
    assert run.irq_status >> 4 & 1


def test_fold_flags_low_amplitude_tone():
    run = ToneRun(0.95 * np.pi, amp=0.1)
    assert run.power < 0x4E20
    assert all(run.tail_flags()) and run.status >> 10 & 1


# Band edge, tones of 0.3. The monitor flags from 0.83 pi at any iteration
# count and Msigma. Below that the transition band of LPF_W leaves too little
# high-pass power and too little fold.
EDGE_TURNS = (0.83, 0.84, 0.86, 0.88, 0.90, 0.91, 0.92, 0.94, 0.96, 0.98, 0.99, 1.0)
EDGE_BLOCKS = 400


def ctrl_freeze(iterations):
    return MODE_FREEZE | (1 << 3) | (iterations << 4)


@pytest.mark.parametrize("msigma", [7, 9, 11, 63])
@pytest.mark.parametrize("iterations", [0, 1, 3, 6])
def test_band_edge_tones_flagged(iterations, msigma):
    missed = {}
    for turns in EDGE_TURNS:
        run = ToneRun(turns * np.pi, ctrl=ctrl_freeze(iterations), msigma=msigma,
                      blocks=EDGE_BLOCKS)
        flags = run.tail_flags()
        if not all(flags) or not run.status >> 10 & 1:
            missed[turns] = len(flags) - sum(flags)
    assert not missed


@pytest.mark.parametrize("turns, amp", [(0.82, 0.3), (0.83, 0.1)])
def test_tone_just_above_band_unflagged(turns, amp):
    run = ToneRun(turns * np.pi, amp=amp)
    assert not any(run.tail_flags())
    assert not run.status >> 10 & 1
    assert 0 < run.power < 0x4E20
    assert run.fold_ratio() < 1


@pytest.mark.parametrize("turns, amp", [(0.825, 0.3), (0.835, 0.1)])
def test_tone_at_band_edge_flagged(turns, amp):
    run = ToneRun(turns * np.pi, amp=amp)
    assert all(run.tail_flags()) and run.status >> 10 & 1
    assert run.power > 0x4E20


def test_band_edge_tone_chatters_at_msigma_63():
    run = ToneRun(0.825 * np.pi, ctrl=ctrl_freeze(6), msigma=63)
    flags = run.tail_flags()
    assert 0 < sum(flags) < len(flags)


# Offsets and no other input, at Msigma 7 with six aGSI iterations
def offsets(pattern, size):
    if pattern == "pi":
        return size * (-1.0) ** np.arange(16)
    return size * dm.PAPER_ALPHA / np.abs(dm.PAPER_ALPHA).max()


def offset_source(pattern, size, peak=None):
    alpha = offsets(pattern, size)
    signal = dm.ten_tone(peak) if peak else None
    return lambda n: alpha[n % 16] + (signal.at(n) if signal else 0.0)


@pytest.mark.parametrize("pattern", ["pi", "paper"])
@pytest.mark.parametrize("size", [0.02, 0.05, 0.1])
def test_offsets_alone_flagged_by_fold(pattern, size):
    run = MonitorRun(offset_source(pattern, size), blocks=EDGE_BLOCKS)
    assert run.power <= 5
    assert all(run.tail_flags()) and run.status >> 10 & 1
    assert run.fold_ratio() > 4


@pytest.mark.parametrize("pattern", ["pi", "paper"])
@pytest.mark.parametrize("size", [0.02, 0.05])
def test_offsets_under_ten_tones_unflagged(pattern, size):
    run = MonitorRun(offset_source(pattern, size, peak=0.95), blocks=EDGE_BLOCKS)
    assert run.power < 0x4E20
    assert not any(run.tail_flags()) and not run.status >> 10 & 1
    assert run.fold_ratio() < 4


@pytest.mark.parametrize("turns", [0.3, 0.7])
def test_fold_quiet_for_stationary_in_band_tone(turns):
    run = ToneRun(turns * np.pi)
    assert not any(run.tail_flags())
    assert not run.fold[fg.OOB_DATA + QUIET_BLOCKS + RUN_IN_BLOCKS:].any()
    assert not run.status >> 10 & 1


def fold_reference(x, valid, reserved, thresholds, cycles):
    """Accumulators and FOLD register of every cycle, block by block."""
    acc = np.zeros((cycles + 1, 4), np.int64)
    fold = np.zeros(cycles + 1, np.int64)
    state = [0, 0, 0, 0]
    for cycle in range(1, cycles + 1):
        block = cycle - 3 - fg.OOB_DATA
        if 0 <= block < x.shape[0] and valid[block]:
            squares = [(int(value) >> 8) ** 2 for value in x[block]]
            res = [bool(bit) for bit in reserved[block]]
            adds = (sum(s for s, r in zip(squares, res) if r),
                    sum(s for s, r in zip(squares, res) if not r),
                    sum(res), 16 - sum(res))
            state = [value - value // 16 + add for value, add in zip(state, adds)]
        acc[cycle] = state
        if cycle >= 2:
            a_res, a_obs, c_res, c_obs = (int(v) for v in acc[cycle - 2])
            limit = int(thresholds[cycle - 2])
            fold[cycle] = a_res * c_obs > 4 * a_obs * c_res and a_res * 4096 > limit * c_res
    return acc, fold


def fold_stream(blocks, seed):
    """Blocks whose reserved lanes swing between quiet and loud, with gaps."""
    rng = np.random.default_rng(seed)
    x = rng.integers(-2 ** 13, 2 ** 13, (blocks, 16))
    reserved = np.zeros((blocks, 16), bool)
    for block in range(blocks):
        reserved[block, rng.choice(16, rng.integers(0, 4), replace=False)] = True
    loud = (np.arange(blocks) // 40) % 2 == 1
    x = np.where(reserved & loud[:, None], 8 * x, x)
    valid = rng.random(blocks) > 0.1
    valid[60:75] = False
    return x.astype(np.int64), valid, reserved


def test_fold_accumulators_hold_on_invalid_blocks():
    blocks = 300
    cycles = blocks + 120
    x, valid, reserved = fold_stream(blocks, 5)
    thresholds = np.full(cycles, 0x4E20)
    trace = {}
    fg.oob_monitor(x, valid, reserved, thresholds, cycles, trace)
    acc, fold = fold_reference(x, valid, reserved, thresholds, cycles)
    assert (trace["acc"] == acc).all()
    assert (trace["fold"] == fold).all()
    for block in np.nonzero(~valid)[0]:
        cycle = block + fg.OOB_DATA + 3
        assert (trace["acc"][cycle] == trace["acc"][cycle - 1]).all()
    assert fold.any() and not fold.all()


@pytest.mark.parametrize("value", [-2 ** 17, 2 ** 17 - 1])
def test_fold_widths_never_wrap_at_full_scale(value):
    blocks = 400
    cycles = blocks + 120
    x = np.full((blocks, 16), value, np.int64)
    reserved = np.zeros((blocks, 16), bool)
    reserved[:200] = True
    valid = np.ones(blocks, bool)
    trace = {}
    fg.oob_monitor(x, valid, reserved, np.full(cycles, 0xFFFFFFFF), cycles, trace)
    acc = trace["acc"]
    assert acc[:, :2].max() <= 2 ** 26 + 15 and acc[:, :2].max() >= 2 ** 26 - 2 ** 22
    assert acc[:, 2:].max() <= 271 and acc[:, 2:].max() >= 256
    assert acc[:, :2].max() < 2 ** 27 and acc[:, 2:].max() < 2 ** 9
    assert acc.min() >= 0


def test_oob_flag_is_power_or_fold_under_nonzero_threshold():
    blocks = 400
    cycles = blocks + 120
    x, valid, reserved = fold_stream(blocks, 9)
    thresholds = np.array([(0, 0x4E20, 0xFFFFFFFF, 1)[(cycle // 37) % 4]
                           for cycle in range(cycles)])
    trace = {}
    power, flag = fg.oob_monitor(x, valid, reserved, thresholds, cycles, trace)
    _, fold = fold_reference(x, valid, reserved, thresholds, cycles)
    expected = [int(thresholds[cycle] != 0 and (power[cycle + 1] > thresholds[cycle]
                                                or fold[cycle] == 1))
                for cycle in range(cycles)]
    assert list(flag[1:]) == expected
    by_power = [c for c in range(cycles) if expected[c] and fold[c] == 0]
    by_fold = [c for c in range(cycles) if expected[c] and power[c + 1] <= thresholds[c]]
    held = [c for c in range(cycles) if thresholds[c] == 0 and fold[c] == 1]
    assert by_power and by_fold and held
