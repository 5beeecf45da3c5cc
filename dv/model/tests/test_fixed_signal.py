# =============================================================================
# test_fixed_signal.py : signal path against the double-precision model
# =============================================================================

import re
from pathlib import Path

import numpy as np
import pytest

from dv.model import double_model as dm
from dv.model import fixed_signal as fs
from dv.model.fixed_bank import derive_bank
from dv.model.fixed_stimulus import param_word, to_codes

ROOT = Path(__file__).resolve().parents[3]
BLOCKS = 2048
MARGIN = 2000
MODELS = {"timing": 0, "bandwidth": 1}


def staged(values):
    return [param_word(value) for value in values]


def run_case(model, msigma, accelerated, blocks=BLOCKS):
    """Fixed stages and the double two-pass form on the paper's vectors."""
    count = blocks * fs.LANES
    y, x = dm.plant(dm.ten_tone(), count, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI,
                    model=model, bits=12)
    reserved = dm.reserved_mask(count, msigma)
    alpha, beta, phi = staged(dm.PAPER_ALPHA), staged(dm.PAPER_BETA), staged(dm.PAPER_PHI)
    derived = derive_bank(alpha, beta, phi, MODELS[model], 0)
    bank = {name: np.tile(np.array(value, np.int64), (blocks, 1))
            for name, value in derived.items()}
    valid = np.ones(blocks, bool)
    res_blocks = reserved.reshape(blocks, fs.LANES)
    codes = to_codes(y).reshape(blocks, fs.LANES)

    stages = []
    x_fixed, _ = fs.ogcorr(codes, valid, res_blocks, bank["g"], bank["o"])
    stages.append(x_fixed)
    y_fixed = x_fixed
    for stage in range(1, 7):
        x_fixed, y_fixed, _, _ = fs.gsi_stage(
            stage, x_fixed, y_fixed, valid, res_blocks, np.full(blocks, int(accelerated)),
            np.full(blocks, 6), np.full(blocks, MODELS[model]), bank)
        stages.append(x_fixed)
    out, _, _ = fs.bweq(x_fixed, valid, np.full(blocks, MODELS[model]))

    # Double model with the staged (quantized) parameters and the committed taps
    filters = dm.designed_filters(quantized=True)
    method = "two_pass_agsi_q" if accelerated else "two_pass_gsi"
    iterates = dm.compensate(y, np.array(alpha) / 2 ** 22, np.array(beta) / 2 ** 22,
                             np.array(phi) / 2 ** 22, reserved, filters, method, 6, model)
    return x, stages, out.reshape(-1) / 2 ** 15, iterates


# -----------------------------------------------------------------------------
# Shared constants
# -----------------------------------------------------------------------------
def test_constants_match_defs():
    text = (ROOT / "rtl/mk_defs.vh").read_text()
    found = dict(re.findall(r"localparam integer (\w+)\s*=\s*(\d+)\s*;", text))
    checked = 0
    for name, value in found.items():
        if hasattr(fs, name):
            assert getattr(fs, name) == int(value), name
            checked += 1
    assert checked >= 40
    assert fs.LAT_TOTAL == 107


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def test_operators():
    assert fs.rnd(3, 1) == 2 and fs.rnd(-3, 1) == -1 and fs.rnd(-5, 2) == -1
    assert fs.sat(1 << 17, 18) == ((1 << 17) - 1, True)
    assert fs.sat(-(1 << 17), 18) == (-(1 << 17), False)
    for index in range(0, 4096, 37):
        angle = 2 * np.pi * index / 4096
        assert abs(fs.cos_t(index) - 131071 * np.cos(angle)) <= 1
        assert abs(fs.sin_t(index) - 131071 * np.sin(angle)) <= 1
    assert fs.idx(0xFFF80000) == 0 and fs.idx(0x0007FFFF) == 0 and fs.idx(0x00080000) == 1


# -----------------------------------------------------------------------------
# Offset and gain correction
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("cm_remove", [0, 1])
def test_ogcorr_within_one_lsb(cm_remove):
    alpha, beta, phi = staged(dm.PAPER_ALPHA), staged(dm.PAPER_BETA), staged(dm.PAPER_PHI)
    derived = derive_bank(alpha, beta, phi, 0, cm_remove)
    codes = np.arange(-2048, 2048, dtype=np.int64)
    blocks = codes.shape[0]
    grid = np.repeat(codes[:, None], fs.LANES, axis=1)
    bank = {name: np.tile(np.array(value, np.int64), (blocks, 1)) for name, value in derived.items()}
    x, clip = fs.ogcorr(grid, np.ones(blocks, bool), np.zeros(grid.shape, bool),
                        bank["g"], bank["o"])
    a = np.array(alpha) / 2 ** 22
    b = np.array(beta) / 2 ** 22
    bm = (sum(beta) >> 4) / 2 ** 22 if cm_remove else 0.0
    exact = (grid / 2048 - a) * (1 + bm) / (1 + b)
    error = np.abs(x / 2 ** 16 - np.clip(exact, -2, 2 - 2 ** -16)) * 2 ** 16
    assert error.max() <= 1.0
    assert not clip.any()


def test_ogcorr_zeroes_reserved_and_invalid():
    derived = derive_bank([param_word(0.1)] * 16, [0] * 16, [0] * 16, 0, 0)
    bank = {name: np.tile(np.array(value, np.int64), (2, 1)) for name, value in derived.items()}
    codes = np.full((2, 16), 1000, np.int64)
    reserved = np.zeros((2, 16), bool)
    reserved[0, 3] = True
    x, _ = fs.ogcorr(codes, np.array([True, False]), reserved, bank["g"], bank["o"])
    assert x[0, 3] == 0 and (x[1] == 0).all() and (np.delete(x[0], 3) != 0).all()


def test_ogcorr_saturation_marks_clip():
    # Mean gain removal lifts g of the one low-gain sub-ADC past the word range
    beta = [-param_word(0.25)] + [param_word(0.25)] * 15
    derived = derive_bank([-param_word(0.25)] * 16, beta, [0] * 16, 0, 1)
    bank = {name: np.array([value], np.int64) for name, value in derived.items()}
    x, clip = fs.ogcorr(np.full((1, 16), 2047, np.int64), np.ones(1, bool),
                        np.zeros((1, 16), bool), bank["g"], bank["o"])
    assert x[0, 0] == (1 << 17) - 1 and clip[0, 0]
    assert not clip[0, 1:].any()


# -----------------------------------------------------------------------------
# Stages and output against the double two-pass form
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("msigma", [7, 9])
@pytest.mark.parametrize("accelerated", [False, True])
def test_stage_iterates_track_double(msigma, accelerated):
    x, stages, out, iterates = run_case("timing", msigma, accelerated)
    for stage, (fixed, double) in enumerate(zip(stages, iterates)):
        error = np.abs(fixed.reshape(-1) / 2 ** 16 - double)[MARGIN:-MARGIN] * 2 ** 16
        bound = 1.0 if stage == 0 else 6.0
        assert error.max() <= bound, f"stage {stage}: {error.max():.2f} LSB"


@pytest.mark.parametrize("model", ["timing", "bandwidth"])
@pytest.mark.parametrize("accelerated", [False, True])
def test_output_sndr_matches_double(model, accelerated):
    x, _, out, iterates = run_case(model, 7, accelerated)
    error = (out - iterates[-1])[MARGIN:-MARGIN] * 2 ** 15
    assert np.abs(error).max() <= 3.0
    assert np.sqrt(np.mean(error ** 2)) <= 0.6
    fixed_db = dm.sndr_db(x, out, MARGIN)
    double_db = dm.sndr_db(x, iterates[-1], MARGIN)
    assert abs(fixed_db - double_db) <= 0.1

    # Error against the double model stays within 5 dB of the 16-bit output floor
    floor_db = dm.sndr_db(x, np.round(x * 2 ** 15) / 2 ** 15, MARGIN)
    assert dm.sndr_db(iterates[-1], out, MARGIN) >= floor_db - 5.0


def test_inactive_and_invalid_blocks():
    blocks = 64
    rng = np.random.default_rng(5)
    x = rng.integers(-30000, 30000, (blocks, 16))
    reserved = np.zeros((blocks, 16), bool)
    reserved[::3, 5] = True
    valid = np.ones(blocks, bool)
    valid[40] = False
    bank = derive_bank([0] * 16, [0] * 16, [param_word(0.05)] * 16, 0, 0)
    bank = {name: np.tile(np.array(value, np.int64), (blocks, 1)) for name, value in bank.items()}
    iterations = np.full(blocks, 6)
    iterations[10:20] = 2
    out, y, clip, winv = fs.gsi_stage(3, x, x, valid, reserved, np.zeros(blocks, np.int64),
                                      iterations, np.zeros(blocks, np.int64), bank)
    assert (out[10:20] == x[10:20]).all()
    assert (out[40] == 0).all() and (y[40] == 0).all()
    assert not (out[25:30] == x[25:30]).all()
    expected = np.array([b not in range(10, 20) and b != 40 and
                         any(not (0 <= j < blocks) or j == 40 for j in range(b - 8, b + 6))
                         for b in range(blocks)])
    assert (winv == expected).all()


def test_bweq_direct():
    """Equalizer, rounding and flags by the scalar formulas of mk_bweq."""
    blocks = 40
    rng = np.random.default_rng(23)
    x = rng.integers(-(1 << 17), 1 << 17, (blocks, fs.LANES))
    x[rng.random((blocks, fs.LANES)) < 0.7] //= 8
    valid = np.ones(blocks, bool)
    valid[[9, 20, 21]] = False
    model = (np.arange(blocks) // 5) % 2
    out, clip, winv = fs.bweq(x, valid, model)

    taps = fs.tables.BWEQ_E
    first = fs.tables.BWEQ_E_FIRST
    assert first == -8 and len(taps) == 33

    def at(n):
        b = n // fs.LANES
        return int(x[b, n % fs.LANES]) if 0 <= b < blocks and valid[b] else 0

    for b in range(blocks):
        if not valid[b]:
            assert (out[b] == 0).all() and not clip[b].any() and not winv[b]
            continue
        reach = [b - 2, b - 1, b + 1]
        assert winv[b] == bool(model[b] and any(not (0 <= j < blocks) or not valid[j]
                                                for j in reach)), b
        for k in range(fs.LANES):
            n = b * fs.LANES + k
            if model[b]:
                total = sum(taps[i] * at(n - first - i) for i in range(len(taps)))
                value = (total + (1 << 20)) >> 21
            else:
                value = (at(n) + 1) >> 1
            expected = min(max(value, -(1 << 15)), (1 << 15) - 1)
            assert out[b, k] == expected and clip[b, k] == (expected != value), (b, k)
    assert clip.any() and winv.any()


# -----------------------------------------------------------------------------
# aGSI term of Pass 1, written out from the Datapath and Unit Contract
# -----------------------------------------------------------------------------
def direct_pass1(stream, reserved_positions, forms, taps_name):
    """R at every reserved sample by the scalar formulas, forms per sample."""
    taps = getattr(fs.tables, taps_name)
    lpf_q = fs.tables.LPF_Q
    half = fs.LPF_HALF

    def rnd(value, shift):
        return (value + (1 << (shift - 1))) >> shift

    def sat18(value):
        return min(max(value, -(1 << 17)), (1 << 17) - 1)

    def at(n):
        return int(stream[n]) if 0 <= n < len(stream) else 0

    rg = {}
    for n in reserved_positions:
        total = sum(lpf_q[d + half] * at(n - d) for d in range(-half, half + 1) if d != 0)
        rg[n] = sat18(rnd(total, 20))
    result = {}
    for n in reserved_positions:
        if not forms[n]:
            result[n] = rg[n]
            continue
        term = sum(taps[n - j + half] * (rg[j] - at(j))
                   for j in reserved_positions if n - half <= j <= n - 1)
        result[n] = sat18(rnd(rg[n] * (1 << 20) + term, 20))
    return result


def test_agsi_term_uses_lpf_q():
    blocks = 48
    rng = np.random.default_rng(17)
    x = rng.integers(-40000, 40000, (blocks, fs.LANES))
    reserved = np.zeros((blocks, fs.LANES), bool)
    for n in range(40, blocks * fs.LANES - 40, 9):
        reserved[n // fs.LANES, n % fs.LANES] = True
    form = (np.arange(blocks) // 3) % 2
    bank = derive_bank([0] * 16, [0] * 16, [0] * 16, 0, 0)
    bank = {name: np.tile(np.array(value, np.int64), (blocks, 1)) for name, value in bank.items()}
    out, _, _, _ = fs.gsi_stage(1, x, x, np.ones(blocks, bool), reserved, form,
                                np.full(blocks, 6), np.zeros(blocks, np.int64), bank)

    stream = x.reshape(-1)
    positions = list(np.flatnonzero(reserved.reshape(-1)))
    forms = np.repeat(form, fs.LANES)
    expected = direct_pass1(stream, positions, forms, "LPF_Q")
    got = {n: int(out.reshape(-1)[n]) for n in positions}
    assert got == expected

    # The prefilter of the architecture (LPF_W) gives other values
    other = direct_pass1(stream, positions, forms, "LPF_W")
    assert sum(other[n] != expected[n] for n in positions if forms[n]) > 20
