# =============================================================================
# test_double_model.py : double-precision model checks
# =============================================================================
import os
import sys

import numpy as np
import pytest
from scipy.sparse.linalg import spsolve

MODEL = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, MODEL)

import double_model as dm  # noqa: E402

SAMPLES = 2048
MARGIN = 512


@pytest.fixture(scope="module")
def filters():
    return dm.designed_filters(False)


@pytest.fixture(scope="module")
def paper_case():
    y, x = dm.plant(dm.ten_tone(), SAMPLES, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI)
    reserved = dm.reserved_mask(SAMPLES, 7)
    return y, x, reserved


def test_plant_skew_and_quantization():
    signal = dm.Multitone([0.3], 0.5)
    phi = np.linspace(-0.1, 0.1, 16)
    y, x = dm.plant(signal, 64, np.zeros(16), np.zeros(16), phi)
    n = np.arange(64)
    assert np.allclose(y, 0.5 * np.cos(0.3 * (n - phi[n % 16])))
    assert np.allclose(x, 0.5 * np.cos(0.3 * n))
    assert np.array_equal(dm.adc_quantize(np.array([1.2, -1.2, 0.25, 1e-4])),
                          np.array([2047, -2048, 512, 0]) / 2048.0)


def test_ten_tone_does_not_clip():
    y, _ = dm.plant(dm.ten_tone(), 4096, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI)
    assert np.max(y) < 2047 / 2048 and np.min(y) > -1.0


def test_sequential_gsi_converges_to_true_x(paper_case, filters):
    y, x, reserved = paper_case
    for method in ("gsi", "agsi"):
        out = dm.compensate(y, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI, reserved,
                            filters, method, 8)
        sndr = [dm.sndr_db(x, o, MARGIN) for o in out]
        assert sndr[0] < 15.0
        assert sndr[-1] > 78.0, (method, sndr)
        mid = slice(MARGIN, SAMPLES - MARGIN)
        assert np.max(np.abs(out[-1][mid] - x[mid])) < 1e-3


def test_iterations_reach_the_direct_solution(paper_case, filters):
    y, _, reserved = paper_case
    y0 = dm.og_correct(y, dm.PAPER_ALPHA, dm.PAPER_BETA, reserved)
    matrix = dm.system_matrix(dm.PAPER_PHI, reserved, filters)
    direct = spsolve(matrix.tocsc(), y0)
    mid = slice(MARGIN, SAMPLES - MARGIN)
    for method, count in (("gsi", 14), ("agsi", 14), ("two_pass_gsi", 30),
                          ("two_pass_agsi", 30), ("two_pass_agsi_q", 30), ("jacobi", 30)):
        out = dm.compensate(y, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI, reserved,
                            filters, method, count)
        assert np.max(np.abs(out[-1][mid] - direct[mid])) < 1e-6, method


def test_two_pass_keeps_reserved_from_pass_one(paper_case, filters):
    y, _, reserved = paper_case
    y0 = dm.og_correct(y, dm.PAPER_ALPHA, dm.PAPER_BETA, reserved)
    out = dm.two_pass(y0, dm.PAPER_PHI, reserved, filters, 1)
    expected = np.convolve(y0, filters.lpf_q, mode="same")
    assert np.allclose(out[1][reserved], expected[reserved])
    n = 700 if not reserved[700] else 701
    lane = n % 16
    phi = dm.PAPER_PHI[lane]
    xr = np.where(reserved, expected, y0)
    tail = sum(phi ** (o + 1) * sum(filters.vdf["timing"][o][d + 16] * xr[n - d]
                                    for d in range(-16, 17) if d)
               for o in range(3))
    assert np.isclose(out[1][n], (y0[n] - tail) / filters.h0("timing", phi))


def test_nlms_converges_on_exact_plant(filters):
    rng = np.random.default_rng(7)
    alpha, beta, phi = rng.uniform(-0.1, 0.1, (3, 16))
    n, mse, gamma = dm.estimate(20000, 7, alpha, beta, phi, 0.8, 0.6 * np.pi, filters,
                                mu=1.0, zeta=1e-6)
    assert n[-1] < 20000
    assert np.all(mse[-1] < 1e-6), mse[-1]
    assert np.all(mse[0] > 1e-6)


def test_lms_sign():
    gains = np.array([1.0, 0.0, 0.0, 0.0])
    gamma = np.zeros(3)
    sigma = 0.05 + 0.5
    new, e = dm.update(gamma, sigma, gains, 0.5, 0.0, mu=0.2, lms=True)
    assert e > 0
    assert abs(new[0] - 0.05) < 0.05
    assert new[1] > 0


def test_lms_converges(filters):
    rng = np.random.default_rng(3)
    alpha, beta, phi = rng.uniform(-0.1, 0.1, (3, 16))
    _, mse, _ = dm.estimate(60000, 7, alpha, beta, phi, 0.8, 0.6 * np.pi, filters,
                            mu=0.2, lms=True)
    assert np.all(mse[-1] < 1e-6), mse[-1]
    assert np.all(np.diff(mse[::500, 0]) <= 1e-12)


def test_spur_measure_sees_a_lane_offset():
    count = 8192
    n = np.arange(count)
    tone = 0.5 * np.cos(2 * np.pi * 0.1 * n)
    assert dm.interleave_spur_dbfs(tone, [2 * np.pi * 0.1]) < -100
    spurred = tone + np.where(n % 16 == 3, 1e-3, 0.0)
    level = dm.interleave_spur_dbfs(spurred, [2 * np.pi * 0.1])
    assert -85 < level < -75


def test_bandwidth_plant_and_response_override():
    signal = dm.Multitone([0.3, 2.0], 0.4)
    phi = np.linspace(-0.1, 0.1, 16)
    zero = np.zeros(16)
    n = np.arange(64)
    y, x = dm.plant(signal, 64, zero, zero, phi, model="bandwidth")
    expected = np.zeros(64)
    for w in (0.3, 2.0):
        h = dm.design_coeffs.bandwidth_response(w, phi[n % 16])
        expected += 0.4 * np.abs(h) * np.cos(w * n + np.angle(h))
    assert np.allclose(y, expected)
    assert np.allclose(x, signal.at(n))
    skewed, _ = dm.plant(signal, 64, zero, zero, phi, model="bandwidth",
                         response=lambda w, p: np.exp(-1j * w * p))
    timing, _ = dm.plant(signal, 64, zero, zero, phi)
    assert np.allclose(skewed, timing)


def test_bandwidth_two_pass_reaches_sequential(filters):
    y, x = dm.plant(dm.ten_tone(), SAMPLES, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI,
                    model="bandwidth")
    reserved = dm.reserved_mask(SAMPLES, 7)
    mid = slice(MARGIN, SAMPLES - MARGIN)
    final = {}
    for method, count in (("agsi", 14), ("two_pass_agsi", 30)):
        out = dm.compensate(y, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI, reserved,
                            filters, method, count, model="bandwidth")
        final[method] = out[-1]
    assert np.max(np.abs(final["agsi"][mid] - final["two_pass_agsi"][mid])) < 1e-6
    assert dm.sndr_db(x, final["two_pass_agsi"], MARGIN) > 60.0


def test_equalizer_is_minimax(filters):
    """The design holds the smallest worst-case error on its weighted grid, and
    the committed table beats the four-digit least-squares table in the band."""
    dc = dm.design_coeffs
    band = np.linspace(0.0, dc.EPS * np.pi, 801)
    nominal = dc.bandwidth_response(band, 0.0)
    matrix, target = dc.fir_system(dc.equalizer_target, dc.EQ_FIRST, dc.EQ_LAST)
    rows, values = dc.projections(matrix, target)
    span = slice(24 + dc.EQ_FIRST, 24 + dc.EQ_LAST + 1)
    least_squares = dc.fit(None, matrix, target, "ls", False)
    designed = np.max(np.abs(rows @ filters.bweq[span] - values))
    fitted = np.max(np.abs(rows @ least_squares - values))
    assert designed < 0.6 * fitted, (designed, fitted)

    ls_table = dc.fit(dc.sopot_levels(), matrix, target, "ls", True)
    table = dm.designed_filters(True).bweq
    committed = np.max(np.abs(dc.response(table, band) * nominal - 1.0))
    rounded = np.max(np.abs(dc.response(ls_table, band, dc.EQ_FIRST) * nominal - 1.0))
    assert committed < 0.6 * rounded, (committed, rounded)


def test_equalizer_window_reaches_the_echo(filters):
    """1/F(w,0) echoes 16 samples late, so 33 taps over d = -8..24 beat d = -16..16."""
    dc = dm.design_coeffs
    band = np.linspace(0.0, dc.EPS * np.pi, 801)
    nominal = dc.bandwidth_response(band, 0.0)
    assert (dc.EQ_FIRST, dc.EQ_LAST) == (-8, 24)
    assert len(filters.bweq) == 2 * 24 + 1 and not filters.bweq[:16].any()
    matrix, target = dc.fir_system(dc.equalizer_target, -16, 16)
    rows, values = dc.projections(matrix, target)
    centred = dc.fit(None, rows, values, "minimax", False)
    shifted = np.max(np.abs(dc.response(filters.bweq, band) * nominal - 1.0))
    window = np.max(np.abs(dc.response(centred, band) * nominal - 1.0))
    assert shifted < 0.3 * window, (shifted, window)
