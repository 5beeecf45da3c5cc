# =============================================================================
# test_reference_terms.py : reference terms over the legal reference band
# =============================================================================

import functools

import numpy as np
import pytest

from dv.model import fixed_estimator as fe
from dv.model import fixed_regs as fr
from dv.model.fixed_signal import cos_t, sin_t

LIMIT = (1 << 22) - 1
BAND_EDGE = 0x6666_6666
TRIM_AMP_TOP = 0x3FFFF
TRIM_AMP_ONE = 0x10000
WIDEST_RESIDUAL = 12868
GRID_STEP = 1 << 15
TAPS = {0: fe.TIMING_TAPS, 1: fe.BANDWIDTH_TAPS}

# Configuration of top.branch_ref_term_sat: the largest legal TRIM_AMP at the
# band edge, then refused words and the timing terms each would saturate
BRANCH_FREQ = BAND_EDGE
BRANCH_TRIM_AMP = fr.TRIM_AMP_MAX
BRANCH_MSIGMA = 7
BRANCH_REFUSED = {
    0x145A3: [0, 0, 0, 0],
    0x145A6: [0, 0, 1, 0],
    0x1874A: [0, 0, 1, 1],
    0x1977F: [0, 1, 1, 1],
    TRIM_AMP_TOP: [0, 1, 1, 1],
}

COS = np.array([cos_t(i) for i in range(4096)], dtype=np.int64)
SIN = np.array([sin_t(i) for i in range(4096)], dtype=np.int64)


def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def terms_before_saturation(gain, amplitude):
    """rnd(GR*ac - GI*as, 18) at every table index."""
    ac = rnd(amplitude * COS, 13)
    as_ = rnd(amplitude * SIN, 13)
    return rnd(gain[0] * ac - gain[1] * as_, 18)


# -----------------------------------------------------------------------------
# Bounds
# -----------------------------------------------------------------------------
@functools.lru_cache(maxsize=None)
def phasor_error():
    """Largest distance of (cf, sf) from 131071*exp(j*2*pi*p/2^32), in codes.

    Every index and every residual angle w is taken. The rounding of w adds
    at most half an LSB of angle and the error of the constant 25736 over
    the widest residual.
    """
    angle = np.arange(-WIDEST_RESIDUAL, WIDEST_RESIDUAL + 1, dtype=np.int64)
    worst = 0.0
    for index in range(4096):
        cosine = COS[index] - rnd(SIN[index] * angle, 24)
        sine = SIN[index] + rnd(COS[index] * angle, 24)
        ideal = 2 * np.pi * index / 4096 + angle * 2.0 ** -24
        error = np.hypot(cosine - 131071 * np.cos(ideal), sine - 131071 * np.sin(ideal))
        worst = max(worst, float(error.max()))
    rounding = 0.5 * 2.0 ** -24 + 2 ** 19 * abs(fe.RESIDUAL_RADIANS * 2.0 ** -44
                                               - 2 * np.pi * 2.0 ** -32)
    return worst + 131071 * rounding


@functools.lru_cache(maxsize=None)
def exact_response_bound(model, position):
    """Upper bound of |sum_d C[d]*exp(-j*2*pi*d*F/2^32)| over |F| <= BAND_EDGE.

    |H|^2 is taken on a grid, and between grid points it can exceed the
    larger neighbour by at most step^2/8 times the bound of its second
    derivative. |H| is even in F, so the positive half is enough.
    """
    taps = np.array(TAPS[model][position], dtype=np.float64)
    half = len(taps) // 2
    delay = np.arange(-half, half + 1)
    freqs = np.append(np.arange(0, BAND_EDGE, GRID_STEP, dtype=np.float64), float(BAND_EDGE))
    largest = 0.0
    for chunk in np.array_split(freqs, 64):
        response = np.exp(-2j * np.pi * np.outer(chunk, delay) / 2 ** 32) @ taps
        largest = max(largest, float((np.abs(response) ** 2).max()))
    scale = 2 * np.pi / 2 ** 32
    sums = [float(np.sum(np.abs(delay ** n * taps))) for n in range(3)]
    curvature = 2 * (sums[1] ** 2 + sums[0] * sums[2]) * scale ** 2
    return np.sqrt(largest + GRID_STEP ** 2 / 8 * curvature) + 1.0, sums[0]


def response_bound(model, position):
    """Upper bound of |GR_l + j*GI_l| in codes over the legal band."""
    exact, tap_sum = exact_response_bound(model, position)
    return (131071 * exact + phasor_error() * tap_sum) / 2 ** 19 + np.sqrt(0.5)


def term_bound(model, position, amplitude):
    """Upper bound of |rnd(GR*ac - GI*as, 18)| over the band and every phase."""
    pair = float(np.sqrt(COS.astype(float) ** 2 + SIN.astype(float) ** 2).max())
    scaled = amplitude * pair / 2 ** 13 + np.sqrt(0.5)
    return response_bound(model, position) * scaled / 2 ** 18 + 0.5


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
def test_vector_pass_matches_model():
    rng = np.random.default_rng(5)
    for phase in rng.integers(0, 1 << 32, 2000).tolist():
        index = ((phase + (1 << 19)) >> 20) % 4096
        residual = phase & 0xFFFFF
        residual -= (residual >= 1 << 19) << 20
        angle = (residual * fe.RESIDUAL_RADIANS + (1 << 19)) >> 20
        expected = (int(COS[index]) - rnd(int(SIN[index]) * angle, 24),
                    int(SIN[index]) + rnd(int(COS[index]) * angle, 24))
        assert fe.corrected_phasor(phase) == expected
    gain = fe.responses(BRANCH_FREQ, 0)[2]
    for index in rng.integers(0, 4096, 50).tolist():
        phase = index << 20
        assert fe.reference_terms([gain], BRANCH_TRIM_AMP, phase)[0] == fe.sat_value(
            int(terms_before_saturation(gain, BRANCH_TRIM_AMP)[index]), 23)


def test_phasor_error_within_specification():
    assert phasor_error() <= 1.42


@pytest.mark.parametrize("model, position", [(1, 0), (1, 1), (1, 2), (1, 3)])
def test_bandwidth_terms_never_saturate(model, position):
    bound = term_bound(model, position, TRIM_AMP_TOP)
    assert bound <= LIMIT, f"u_{position} of the bandwidth model may reach {bound:.0f}"


def test_timing_u0_never_saturates():
    assert fe.responses(BAND_EDGE, 0)[0] == (1 << 18, 0)
    largest = max(abs(rnd(TRIM_AMP_TOP * c, 13)) for c in COS.tolist())
    assert largest == 4194256
    assert largest <= LIMIT


def refused(trim_amp):
    return fr.RegisterFile().write(fr.REG_TRIM_AMP, trim_amp, 0xF) == (1, 0)


@pytest.mark.parametrize("model, position", [(0, 1), (0, 2), (0, 3), (1, 0), (1, 1), (1, 2),
                                             (1, 3)])
def test_every_term_within_range_at_the_limit(model, position):
    assert not refused(fr.TRIM_AMP_MAX) and refused(fr.TRIM_AMP_MAX + 1)
    index = position - 1 if model == 0 else position
    bound = term_bound(model, index, fr.TRIM_AMP_MAX)
    assert bound <= LIMIT, f"u_{position} of model {model} may reach {bound:.0f}"


def test_timing_u0_within_range_at_the_limit():
    largest = max(abs(rnd(fr.TRIM_AMP_MAX * c, 13)) for c in COS.tolist())
    assert largest <= LIMIT


@pytest.mark.parametrize("position", [1, 2, 3])
def test_timing_terms_never_saturate_at_full_scale(position):
    bound = term_bound(0, position - 1, TRIM_AMP_ONE)
    assert bound <= LIMIT, f"u_{position} may reach {bound:.0f} at TRIM_AMP 1.0"


@pytest.mark.parametrize("position, lowest", [(1, 0x1977F), (2, 0x145A6), (3, 0x1874A)])
def test_timing_terms_saturate_above_threshold(position, lowest):
    gain = fe.responses(BAND_EDGE, 0)[position]
    assert np.abs(terms_before_saturation(gain, lowest)).max() > LIMIT
    assert np.abs(terms_before_saturation(gain, lowest - 1)).max() <= LIMIT
    assert term_bound(0, position - 1, lowest - 4) <= LIMIT
    terms = {fe.reference_terms([gain], TRIM_AMP_TOP, index << 20)[0] for index in range(4096)}
    assert {LIMIT, -LIMIT - 1} <= terms

    # Every saturating value is refused at the register
    assert lowest > fr.TRIM_AMP_MAX
    assert refused(lowest) and refused(TRIM_AMP_TOP)


def test_limit_is_the_least_saturating_value_less_the_margin():
    # Interface Specification, section 6.1: 0x145A6 less the 4 LSB margin of
    # the bound
    least = min(0x1977F, 0x145A6, 0x1874A)
    assert fr.TRIM_AMP_MAX == least - 4 == 0x145A2


def test_branch_configuration():
    gains = fe.responses(BRANCH_FREQ, 0)
    phases = [(BRANCH_MSIGMA * m * BRANCH_FREQ) % (1 << 32) for m in range(128)]
    assert BRANCH_FREQ <= BAND_EDGE
    assert not refused(BRANCH_TRIM_AMP)

    # The largest legal word saturates no term at the slot phases of the test
    # or at any table index
    for phase in phases + [index << 20 for index in range(4096)]:
        terms = fe.reference_terms(gains, BRANCH_TRIM_AMP, phase)
        assert all(-LIMIT - 1 < term < LIMIT for term in terms), (hex(phase), terms)

    # The words the test writes beyond the limit are refused, and each would
    # saturate the timing terms listed at some table index
    for amplitude, expected in BRANCH_REFUSED.items():
        assert refused(amplitude), hex(amplitude)
        hits = [0] * 4
        for index in range(4096):
            for position, term in enumerate(fe.reference_terms(gains, amplitude, index << 20)):
                hits[position] += term in (LIMIT, -LIMIT - 1)
        assert [int(count > 0) for count in hits] == expected, (hex(amplitude), hits)
