# =============================================================================
# test_fixed_estimator.py : estimator against the double-precision NLMS
# =============================================================================

import random

import numpy as np
import pytest

from dv.model import double_model as dm
from dv.model import fixed_estimator as fe
from dv.model.fixed_stimulus import Timeline, param_word, to_codes
from dv.model.replay import replay

REF_RESET = 0x09800000
REF_FREQ = 0x34000000
PASS_HOLD = 272
REG_CTRL = 0x004
REG_MSIGMA = 0x008
REG_REF_FREQ = 0x01C
REG_CMD = 0x030
REG_STATUS = 0x034
COUNTERS = {"rej_ovr": 0x080, "rej_invalid": 0x084, "busy_skip": 0x08C, "clamp": 0x090,
            "update": 0x0A0}
CTRL_AUTO = (1 << 3) | (6 << 4)


def signed32(value):
    return value - (1 << 32) if value >> 31 else value


class CalibrationRun:
    """Auto-mode timeline with the reference tone at every reserved instant.

    The plant follows the double model: sub-ADC k sees the tone delayed by
    phi_k (timing) or through its first-order response (bandwidth), then
    offset and gain, quantized to 12 bits.
    """

    def __init__(self, alpha, beta, phi, blocks, model="timing", msigma_changes=None,
                 ovr_blocks=(), manual_at=None, staged=None):
        self.alpha, self.beta, self.phi = alpha, beta, phi
        self.model = model
        self.blocks = blocks
        omega = 2 * np.pi * REF_FREQ / 2 ** 32
        self.omega = omega
        signal = dm.ten_tone()
        samples, _ = dm.plant(signal, blocks * 16, alpha, beta, phi, model=model)
        samples = samples.reshape(blocks, 16)

        # Reserved instants follow Msigma from sample 0 of cycle 0 at lead 0.
        # REF_FREQ and MSIGMA reach the inject timeline two cycles after
        # their access phase.
        changes = dict(msigma_changes or {})
        msigma = 7
        instant = 0
        last = None
        self.instants = []
        phase = 0
        for block in range(blocks):
            freq = REF_RESET if block < 2 else REF_FREQ
            if block in changes and changes[block] != msigma:
                msigma = changes[block]
                instant = max(16 * block, last + msigma)
            while instant < 16 * (block + 1):
                lane = instant - 16 * block
                theta = 2 * np.pi * ((phase + lane * freq) % 2 ** 32) / 2 ** 32
                if model == "timing":
                    clean = 0.5 * np.cos(theta - omega * phi[lane])
                else:
                    response = dm.design_coeffs.bandwidth_response(omega, phi[lane])
                    clean = 0.5 * np.abs(response) * np.cos(theta + np.angle(response))
                samples[block, lane] = alpha[lane] + (1 + beta[lane]) * clean
                self.instants.append((block, lane, theta))
                last = instant
                instant += msigma
            phase = (phase + 16 * freq) % 2 ** 32
        self.codes = to_codes(samples)

        timeline = Timeline()
        ctrl = CTRL_AUTO | ((model == "bandwidth") << 2)
        ovr_set = set(ovr_blocks)
        for block in range(blocks):
            if block == 0:
                timeline.write(REG_REF_FREQ, REF_FREQ)
            elif block == 1:
                timeline.write(REG_CTRL, ctrl)
            elif block + 2 in changes:
                timeline.write(REG_MSIGMA, changes[block + 2])
            if manual_at is not None and manual_at - 60 <= block < manual_at - 12:
                index = block - (manual_at - 60)
                k, word = divmod(index, 3)
                timeline.write(0x100 + 16 * k + 4 * word, param_word(staged[word][k]))
            if manual_at is not None and block == manual_at - 2:
                timeline.write(REG_CTRL, ctrl | 2)
            if manual_at is not None and block == manual_at - 1:
                timeline.write(REG_CMD, 1)
            ovr = 0x0010 if block in ovr_set else 0
            timeline.port(codes=self.codes[block], ovr=ovr)
        self.read_cycle = timeline.cycle - timeline.start
        timeline.read_live_state()
        timeline.read_idle(COUNTERS.values())
        self.lines = replay(timeline.text())
        reads = [signed32(int(line.split()[3], 16)) for line in self.lines if line[0] == "Q"]
        self.state = np.array(reads[:48]).reshape(16, 3) / 2 ** 22
        self.counters = dict(zip(COUNTERS, reads[48:]))
        self.beats = [line.split() for line in self.lines if line[0] == "B"]

    def double_estimate(self, first_block):
        """Double NLMS over the same quantized samples, from first_block on."""
        filters = dm.designed_filters(quantized=True)
        gains = dm.subfilter_gains(filters, self.omega, self.model)
        gamma = np.zeros((16, 3))
        for block, lane, theta in self.instants:
            if block >= first_block:
                sigma = self.codes[block, lane] / 2048
                gamma[lane], _ = dm.update(gamma[lane], sigma, gains, 0.5, theta, 1.0,
                                           0x432 / 2 ** 30)
        return gamma


def paper_case():
    return dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI


# -----------------------------------------------------------------------------
# Arithmetic blocks
# -----------------------------------------------------------------------------
def test_seed_table_and_reciprocal():
    assert fe.SEED[0] == 1020 and fe.SEED[127] == 513

    # Every mantissa: z fits its 12 bits and x0*(2^18 + z) is 2^48/D
    mantissa = np.arange(1 << 20, 1 << 21, dtype=np.int64)
    seed = np.array(fe.SEED, dtype=np.int64)[(mantissa >> 13) % 128]
    correction = ((1 << 30) - mantissa * seed + (1 << 11)) >> 12
    assert correction.min() == -1106 and correction.max() == 1104
    relative = seed * ((1 << 18) + correction) * mantissa / 2.0 ** 48 - 1
    assert np.abs(relative).max() < 2e-5

    rng = random.Random(7)
    for _ in range(2000):
        den = rng.randrange(1 << 30, 1 << 36)
        exponent, x0, z = fe.reciprocal_seed(den)
        assert abs(x0 * ((1 << 18) + z) * den / 2.0 ** (exponent + 58) - 1) < 2.2e-5


def test_step_factors_match_exact_normalization():
    """n_a, n_b and n_p against mu/den, mu*P'/den and mu*g3/den."""
    rng = random.Random(8)
    for _ in range(5000):
        amplitude = rng.choice([0.05, 0.5, 1.0, 3.9])
        u = [int(rng.uniform(-amplitude, amplitude) * 2 ** 20) for _ in range(4)]
        beta = rng.randrange(-(1 << 20), (1 << 20) + 1)
        phi = rng.randrange(-419430, 419431)
        phi2 = fe.rnd(phi * phi, 22)
        phi3 = fe.rnd(phi2 * phi, 22)
        mu = rng.choice([rng.randrange(1 << 18), 1 << 16, 1 << 9])
        zeta = rng.randrange(1 << 24)
        steps = fe.normalization(u, beta, phi, phi2, phi3, mu, zeta, 0)
        model = u[0] + (u[1] * phi + u[2] * phi2 + u[3] * phi3) / 2 ** 22
        slope = (1 + beta / 2 ** 22) * (u[1] + (2 * u[2] * phi + 3 * u[3] * phi2) / 2 ** 22)
        den = zeta / 2 ** 30 + 1 + (model / 2 ** 20) ** 2 + (slope / 2 ** 20) ** 2
        exact = [mu / 2 ** 16 / den, mu / 2 ** 16 * model / 2 ** 20 / den,
                 mu / 2 ** 16 * slope / 2 ** 20 / den]
        for value, target in zip(steps, exact):
            assert abs(value / 2 ** 18 - target) <= 4 * 2 ** -18 + 3e-5 * abs(target)

        lms = fe.normalization(u, beta, phi, phi2, phi3, mu, zeta, 1)
        assert lms[0] == 4 * mu
        lms_target = min(max(mu / 2 ** 16 * model / 2 ** 20, -8.0), 8.0 - 2 ** -18)
        assert abs(lms[1] / 2 ** 18 - lms_target) <= 3 * 2 ** -18


@pytest.mark.parametrize("model,index", [("timing", 0), ("bandwidth", 1)])
@pytest.mark.parametrize("freq", [0x34000000, 0x09800000, 0x60000000])
def test_subfilter_responses_match_double(model, index, freq):
    fixed = np.array([complex(real, imag) for real, imag in fe.responses(freq, index)]) / 2 ** 18
    double = dm.subfilter_gains(dm.designed_filters(quantized=True), 2 * np.pi * freq / 2 ** 32,
                                model)
    assert np.abs(fixed - double).max() <= 8 * 2 ** -18


# -----------------------------------------------------------------------------
# Convergence against the double NLMS
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("model", ["timing", "bandwidth"])
def test_converges_to_double_nlms(model):
    rng = np.random.default_rng(3)
    alpha, beta, phi = (rng.uniform(-0.1, 0.1, 16) for _ in range(3))
    run = CalibrationRun(alpha, beta, phi, 1800, model)

    # Slots are held for 272 cycles by the Farrow pass that the REF_FREQ write
    # (and in the bandwidth model the CTRL.MODEL write) starts
    first_block = (2 if model == "bandwidth" else 1) + PASS_HOLD - 2
    double = run.double_estimate(first_block)
    assert np.abs(run.state - double).max() <= 5e-4
    if model == "timing":
        truth = np.stack([alpha, beta, phi], axis=1)
        assert ((run.state - truth) ** 2).mean() < 1e-6

    # Every slot after the hold updates once, and nothing is skipped or rejected
    expected = sum(1 for block, _, _ in run.instants if block >= first_block)
    assert run.counters["update"] == expected
    assert run.counters["busy_skip"] == 0 and run.counters["rej_ovr"] == 0


def test_busy_skip_after_msigma_change():
    changes = {400: 63, 401: 9, 500: 11, 509: 7, 600: 13, 601: 7}
    run = CalibrationRun(*paper_case(), 700, "timing", msigma_changes=changes)

    # A used slot is skipped when its sub-ADC started an update 1 to 6 cycles before
    started = {}
    skipped = 0
    for block, lane, _ in run.instants:
        t0 = block + 2
        if t0 < 1 + PASS_HOLD:
            continue
        if lane in started and 1 <= t0 - started[lane] <= 6:
            skipped += 1
        else:
            started[lane] = t0
    assert skipped > 0
    assert run.counters["busy_skip"] == skipped
    spacing = np.diff([16 * block + lane for block, lane, _ in run.instants])
    assert spacing.min() >= 7


def test_overrange_rejection_and_flag():
    ovr_blocks = [500, 501, 650]
    run = CalibrationRun(*paper_case(), 800, "timing", ovr_blocks=ovr_blocks)

    # Lane 4 over-range rejects its own slot and, with the reset hold of two
    # blocks, slots of lane 4 up to two blocks later and of lane 5 in the block
    hold = 2
    rejected_blocks = set()
    count = 0
    for block, lane, _ in run.instants:
        own = block in ovr_blocks and lane in (4, 5)
        history = lane == 4 and any(block - back in ovr_blocks for back in range(1, hold + 1))
        if own or history:
            count += 1
            rejected_blocks.add(block)
    assert count > 0
    assert run.counters["rej_ovr"] == count
    flagged = {int(beat[1], 16) - 2 - 107 for beat in run.beats if (int(beat[3], 16) >> 34) & 1}
    assert flagged == rejected_blocks


def test_manual_load_cancels_updates_in_flight():
    staged = [np.linspace(-0.2, 0.2, 16), np.linspace(0.1, -0.1, 16), np.full(16, 0.3)]
    run = CalibrationRun(*paper_case(), 500, "timing", manual_at=420, staged=staged)
    expected = np.array([[param_word(staged[0][k]), param_word(staged[1][k]),
                          min(param_word(staged[2][k]), 419430)] for k in range(16)])
    assert (np.round(run.state * 2 ** 22).astype(int) == expected).all()



@pytest.mark.parametrize("load_at", [None, fe.WRITE_BACK - 1, fe.WRITE_BACK, fe.WRITE_BACK + 1])
def test_load_in_write_back_cycle_cancels(load_at):
    # A slot of T0 = 100 writes back at the end of T0+15, and a load in T0-13
    # to T0+15 cancels it (Merak-TIADC Estimator, section 5.3).
    t0 = 100
    freq = 0x3400_0000
    cfg = {"ref_freq": freq, "model": 0}
    est = fe.Estimator()
    est.pass_start, est.pass_key = -10_000, (freq, 0)
    est.gains = fe.responses(freq, 0)
    slot = {"t0": t0, "lane": 3, "code": 900, "mu": 1 << 16, "zeta": 0x432, "lms": False,
            "u": fe.reference_terms(est.gains, 0x8000, 0x1234_5678)}
    slot["steps"] = fe.normalization(slot["u"], 0, 0, 0, 0, slot["mu"], slot["zeta"], False)
    est.loop_read(t0 + fe.LOOP_READ, slot)

    load = [[0] * 16, [0] * 16, [0] * 16]
    counts = {}
    for cycle in range(t0 + fe.LOOP_READ + 1, t0 + 40):
        here = load if load_at is not None and cycle == t0 + load_at else None
        for name, value in est.step(cycle, cfg, None, here)["increments"].items():
            counts[name] = counts.get(name, 0) + value
    cancelled = load_at is not None and load_at <= fe.CANCEL_LAST
    assert counts.get("update", 0) == (0 if cancelled else 1)

# -----------------------------------------------------------------------------
# Subfilter responses at any reference frequency
# -----------------------------------------------------------------------------
TABLE_AMPLITUDE = 131071
PHASOR_ERROR = 1.42


def committed_subfilters(index):
    """C_l for l = 0..3 with d from -half to half, None for the unit impulse."""
    if index == 0:
        return [None, fe.tables.VDF_T_C1, fe.tables.VDF_T_C2, fe.tables.VDF_T_C3]
    return [fe.tables.EST_B_C0, fe.tables.EST_B_C1, fe.tables.EST_B_C2, fe.tables.EST_B_C3]


def exact_response(taps, freq):
    half = len(taps) // 2
    d = np.arange(-half, half + 1)
    return np.dot(np.array(taps) / 2 ** 20, np.exp(-2j * np.pi * d * freq / 2 ** 32))


def test_corrected_phasor_bound():
    rng = np.random.default_rng(11)
    phases = [int(p) for p in rng.integers(0, 2 ** 32, 100000)]
    phases += [i * 2 ** 20 + r for i in (0, 1, 1023, 1024, 2047, 4095)
               for r in (-2 ** 19, -2 ** 19 + 1, -1, 0, 1, 2 ** 19 - 1)]
    worst = 0.0
    for phase in phases:
        phase %= 2 ** 32
        cosine, sine = fe.corrected_phasor(phase)
        assert abs(cosine) <= TABLE_AMPLITUDE and abs(sine) <= TABLE_AMPLITUDE
        exact = TABLE_AMPLITUDE * np.exp(2j * np.pi * phase / 2 ** 32)
        worst = max(worst, abs(complex(cosine, sine) - exact))
    assert worst <= PHASOR_ERROR


def test_grid_phases_use_table_values():
    for index in range(0, 4096, 7):
        assert fe.corrected_phasor(index << 20) == (fe.cos_t(index), fe.sin_t(index))


def response_frequencies():
    rng = np.random.default_rng(5)
    spread = [int(f) for f in rng.integers(0, 2 ** 32, 300)]
    near = [0x34000000 + int(f) for f in rng.integers(-2 ** 25, 2 ** 25, 100)]
    recommended = [0x34000000, 0x33C92492, 0x3419D89E, 0x34012492, 0x3405_4321, 0x0000_0001,
                   0x8000_0000, 0xFFFF_FFFF, 0x0008_0000, 0x0007_FFFF]
    return recommended + near + spread


@pytest.mark.parametrize("index", [0, 1])
def test_subfilter_responses_meet_bound(index):
    worst = 0.0
    for l, taps in enumerate(committed_subfilters(index)):
        if taps is None:
            continue
        bound = PHASOR_ERROR * 2 ** -37 * sum(abs(t) for t in taps) + 2 ** -18.5
        for freq in response_frequencies():
            fixed = complex(*fe.responses(freq, index)[l]) / 2 ** 18
            error = abs(fixed - TABLE_AMPLITUDE / 2 ** 17 * exact_response(taps, freq))
            assert error <= bound, f"C_{l} at F = {freq:#010x}: {error:.3e} > {bound:.3e}"
            worst = max(worst, error / bound)
    assert worst > 0.05
