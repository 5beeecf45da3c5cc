# =============================================================================
# test_coeffs.py : committed coefficient tables
# =============================================================================
import functools
import math
import os
import sys

import numpy as np
import pytest

MODEL = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ROOT = os.path.dirname(os.path.dirname(MODEL))
sys.path.insert(0, MODEL)
sys.path.insert(0, os.path.join(ROOT, "scripts"))
sys.path.insert(0, ROOT)

import coeff_table  # noqa: E402
import design_coeffs as dc  # noqa: E402
from dv.model import fixed_estimator  # noqa: E402

LENGTHS = {"VDF_T_C1": 33, "VDF_T_C2": 33, "VDF_T_C3": 33,
           "VDF_B_C1": 33, "VDF_B_C2": 33, "VDF_B_C3": 33,
           "LPF_Q": 103, "LPF_W": 103, "BWEQ_E": 33,
           "EST_B_C0": 65, "EST_B_C1": 65, "EST_B_C2": 65, "EST_B_C3": 65}


@pytest.fixture(scope="module")
def tables():
    return dc.parse_vh(dc.VH_PATH)


@functools.lru_cache(maxsize=None)
def min_signed_digits(n):
    """Fewest signed power-of-two digits summing to n, by recursion on the LSB."""
    n = abs(n)
    if n <= 1:
        return n
    if n % 2 == 0:
        return min_signed_digits(n // 2)
    return 1 + min(min_signed_digits((n - 1) // 2), min_signed_digits((n + 1) // 2))


def test_tables_parse(tables):
    assert set(LENGTHS) <= set(tables)
    for name, length in LENGTHS.items():
        assert len(tables[name]) == length, name
        assert all(-(1 << 23) <= v < (1 << 23) for v in tables[name]), name


def test_header_lines():
    for path in (dc.VH_PATH, dc.COS_PATH, dc.PY_PATH):
        first = open(path).readline()
        assert "generated" in first and "scripts/design_coeffs.py" in first, path


def test_sopot_digits(tables):
    for name in dc.SOPOT_TABLES:
        worst = max(min_signed_digits(v) for v in tables[name])
        assert worst <= 4, name
        assert all(dc.csd_digits(v) == min_signed_digits(v) for v in tables[name]), name


def test_response_bounds(tables):
    failures, errors = dc.check_tables(tables, dc.parse_cos(dc.COS_PATH))
    assert failures == [], failures
    assert set(dc.BOUNDS) <= set(errors)
    assert "pass_tap" in errors
    assert sum(key.startswith("pass_") for key in errors) > 1


def copy_tables(tables):
    return {k: list(v) if isinstance(v, list) else v for k, v in tables.items()}


def test_check_catches_a_bad_tap(tables):
    broken = copy_tables(tables)
    broken["LPF_Q"][dc.LPF_HALF + 1] += 1 << 12
    failures, _ = dc.check_tables(broken, dc.parse_cos(dc.COS_PATH))
    assert any(f.startswith("lpf_q") for f in failures)
    broken = copy_tables(tables)
    broken["EST_B_C2"][dc.EST_HALF] += 1 << 8
    failures, _ = dc.check_tables(broken, dc.parse_cos(dc.COS_PATH))
    assert any(f.startswith("est_ref") for f in failures)
    broken = copy_tables(tables)
    broken["BWEQ_E"][16 + 8] += 1 << 10
    failures, _ = dc.check_tables(broken, dc.parse_cos(dc.COS_PATH))
    assert any(f.startswith("bweq") for f in failures)


def test_check_catches_a_moved_equalizer(tables):
    moved = copy_tables(tables)
    moved["BWEQ_E_FIRST"] -= 8
    moved["BWEQ_E_LAST"] -= 8
    failures, _ = dc.check_tables(moved, dc.parse_cos(dc.COS_PATH))
    assert any(f.startswith("BWEQ_E holds") for f in failures)
    assert any(f.startswith("bweq") for f in failures)


def test_equalizer_span(tables):
    assert (tables["BWEQ_E_FIRST"], tables["BWEQ_E_LAST"]) == (-8, 24)
    assert (coeff_table.BWEQ_E_FIRST, coeff_table.BWEQ_E_LAST) == (-8, 24)
    # the echo of 1/F(w,0) at 16 samples, exp(-pi) of the main tap, is held
    taps = np.array(tables["BWEQ_E"], dtype=float) / (1 << 20)
    assert abs(taps[16 + 8] / taps[0 + 8] + math.exp(-math.pi)) < 0.01


def test_structure(tables):
    assert tables["LPF_Q"][dc.LPF_HALF] == 0
    for name in ("LPF_Q", "LPF_W"):
        assert tables[name] == tables[name][::-1], name
    for order, sign in ((1, -1), (2, 1), (3, -1)):
        taps = tables["VDF_T_C%d" % order]
        assert taps == [sign * v for v in taps[::-1]], order


def bandwidth_nominal(w):
    """F(e^jw, 0) of the first-order bandwidth model, M = 16, a = pi."""
    a = math.pi
    return ((1.0 - np.exp(-a - 1j * w)) / (1.0 + 1j * w / a)
            / (1.0 - np.exp(-a - 16j * w)))


def dtft(taps, w, first=None):
    first = -(len(taps) // 2) if first is None else first
    d = np.arange(first, first + len(taps))
    return np.exp(-1j * np.outer(w, d)) @ (np.array(taps, dtype=float) / (1 << 20))


def test_equalizer_response(tables):
    w = np.linspace(0.0, 0.8 * np.pi, 1601)
    error = dtft(tables["BWEQ_E"], w, tables["BWEQ_E_FIRST"]) * bandwidth_nominal(w) - 1.0
    assert np.abs(error).max() <= 3.0e-4


def estimator_errors(tables, w):
    """|G_l - F C_l| / |F| per table, C_l the committed bandwidth subfilters."""
    nominal = bandwidth_nominal(w)
    subfilters = [np.ones(len(w))] + [dtft(tables["VDF_B_C%d" % o], w) for o in (1, 2, 3)]
    return [np.abs(dtft(tables["EST_B_C%d" % o], w) - nominal * subfilters[o]) / np.abs(nominal)
            for o in range(4)]


# REF_FREQ 0x3200_0000 to 0x3600_0000 holds the reference of every Msigma
REF_WORDS = np.arange(0x32000000, 0x36000001, 1 << 18)


def test_estimator_reference_band(tables):
    w = 2 * np.pi * REF_WORDS / 2 ** 32
    for order, error in enumerate(estimator_errors(tables, w)):
        assert error.max() <= 1e-4, order


def test_estimator_whole_band(tables):
    w = np.linspace(0.0, 0.8 * np.pi, 1601)
    errors = estimator_errors(tables, w)
    assert errors[0].max() <= 2.5e-4
    assert max(e.max() for e in errors[1:]) <= 2.5e-3


def test_estimator_pass_at_reference(tables):
    """The bit-accurate serial pass at REF_FREQ 0x3400_0000 against eq. 45."""
    word = 0x34000000
    w = np.array([2 * np.pi * word / 2 ** 32])
    nominal = bandwidth_nominal(w)[0]
    exact = [nominal] + [nominal * dtft(tables["VDF_B_C%d" % o], w)[0] for o in (1, 2, 3)]
    for order, (real, imag) in enumerate(fixed_estimator.responses(word, 1)):
        assert abs(complex(real, imag) / 2 ** 18 - exact[order]) <= 1e-4 * abs(nominal), order


def test_python_matches_verilog(tables):
    for name in LENGTHS:
        assert getattr(coeff_table, name) == tables[name], name
    assert coeff_table.COEF_FRAC == 20 and coeff_table.COEF_W == 24


def test_cos_table():
    expected = [int(math.floor(131071 * math.cos(math.pi / 2 * i / 1024) + 0.5))
                for i in range(1025)]
    assert coeff_table.COS_QUARTER == expected
    assert dc.parse_cos(dc.COS_PATH) == expected
    assert expected[0] == 131071 and expected[1024] == 0 and expected[512] == 92681
