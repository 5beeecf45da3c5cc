#!/usr/bin/env python3
# =============================================================================
# design_coeffs.py : fixed filter design and coefficient table generator
# =============================================================================
"""Design the fixed filters, quantize them and write the generated tables.

Run without arguments to redesign and rewrite the tables. With --check the
committed rtl/mk_coeffs.vh and rtl/mk_cos_table.vh are parsed and their
responses are checked against BOUNDS; the exit status is non-zero on any
violation.
"""

import argparse
import os
import re
import sys

import numpy as np
from scipy.optimize import linprog

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VH_PATH = os.path.join(ROOT, "rtl", "mk_coeffs.vh")
COS_PATH = os.path.join(ROOT, "rtl", "mk_cos_table.vh")
PY_PATH = os.path.join(ROOT, "dv", "model", "coeff_table.py")

# -----------------------------------------------------------------------------
# Formats and geometry
# -----------------------------------------------------------------------------
COEF_W = 24
COEF_FRAC = 20
MAX_DIGITS = 4
VDF_HALF = 16
LPF_HALF = 51
EQ_FIRST = -8
EQ_LAST = 24
EST_HALF = 32
M_CHANNELS = 16
EPS = 0.8
STOP = 0.9
PHI_MAX = 0.1
COS_AMP = 131071

# Low-pass stopband weight and equalizer guard-band weight, chosen with the
# convergence study
LPF_STOP_WEIGHT = 0.1
EQ_GUARD_WEIGHT = 1e-4

# -----------------------------------------------------------------------------
# Error bounds checked on the committed tables
# -----------------------------------------------------------------------------
# Bounds are absolute response errors over |w| <= 0.8pi, and |phi| <= 0.1 for
# the VDFs. The timing bank holds 1e-4 (-80 dB, under half an LSB of a 12-bit
# full-scale sine). Four signed digits limit LPF_Q to about 1e-3, which costs
# under 0.5 dB of SNDR with 12-bit samples (doc/convergence.rst). The bandwidth
# VDF cannot reach 1e-4 with 33 taps because the model has an echo at 32
# samples, and the equalizer is held near 2e-4 by four-digit taps, so their
# bounds are what the design meets. The estimator errors are relative to
# |F(w,0)|, and est_ref covers the reference band only.
BOUNDS = {
    "vdf_t": 1.0e-4,     # |H_T(w,phi) - exp(-jw phi)|
    "vdf_b": 1.2e-3,     # |H_B(w,phi) - F(w,phi)/F(w,0)|
    "lpf_q": 1.0e-3,     # |Q(w) - 1|, rebuild error of a reserved sample
    "lpf_w": 3.0e-4,     # |W(w) - 1|
    "lpf_stop": 2.5e-3,  # |W(w)| for 0.9pi <= |w| <= pi
    "bweq": 3.0e-4,      # |E(w) F(w,0) - 1|
    "est_ref": 1.0e-4,   # |G_l(w) - F(w,0) C_l(w)| / |F(w,0)|, l = 0..3
    "est_c0": 2.5e-4,    # the same over |w| <= 0.8pi, l = 0
    "est_cl": 2.5e-3,    # the same over |w| <= 0.8pi, l = 1..3
}


# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------
def bandwidth_response(w, phi, channels=M_CHANNELS):
    """F(e^jw, phi) of the first-order bandwidth model (paper eq. 45)."""
    a = (1.0 + phi) * np.pi
    return (1.0 / (1.0 + 1j * w / a)
            * (1.0 - np.exp(-(a + 1j * w)))
            / (1.0 - np.exp(-(a + 1j * channels * w))))


def timing_response(w, phi):
    return np.exp(-1j * w * phi)


def response(taps, w, first=None):
    """Frequency response of taps indexed d = -H..H, or d = first.. when given."""
    if first is None:
        first = -((len(taps) - 1) // 2)
    d = np.arange(first, first + len(taps))
    return np.exp(-1j * np.outer(w, d)) @ np.asarray(taps, dtype=float)


def centred(taps, first):
    """Taps over d = first.. padded with zeros to a centred table."""
    taps = np.asarray(taps)
    last = first + len(taps) - 1
    half = max(-first, last)
    out = np.zeros(2 * half + 1, dtype=taps.dtype)
    out[first + half:last + half + 1] = taps
    return out


def vdf_response(subfilters, w, phi):
    """H(w, phi) = 1 + sum_l C_l(w) phi^l on the grid w x phi."""
    h = np.ones((len(w), len(phi)), dtype=complex)
    for order, taps in enumerate(subfilters, start=1):
        h += np.outer(response(taps, w), phi ** order)
    return h


# -----------------------------------------------------------------------------
# Sum of powers of two
# -----------------------------------------------------------------------------
def sopot_levels():
    """Every COEF_W-bit integer with at most MAX_DIGITS signed digits."""
    single = np.array([s * (1 << p) for p in range(COEF_W) for s in (1, -1)],
                      dtype=np.int64)
    pair = np.unique(np.concatenate([[0], single,
                                     (single[:, None] + single[None, :]).ravel()]))
    quad = np.unique((pair[:, None] + pair[None, :]).ravel())
    lo, hi = -(1 << (COEF_W - 1)), (1 << (COEF_W - 1)) - 1
    return quad[(quad >= lo) & (quad <= hi)]


def csd_digits(value):
    """Nonzero digit count of the canonical signed digit form."""
    count = 0
    v = int(value)
    while v:
        if v & 1:
            v -= 2 - (v & 3)
            count += 1
        v >>= 1
    return count


# -----------------------------------------------------------------------------
# Weighted linear fits
# -----------------------------------------------------------------------------
# A filter is the system matrix @ v ~= target over a weighted grid, with v the
# free variables (taps or tap pairs). Rows are complex for the VDFs and
# equalizer and real for the linear-phase low-pass.
def solve(matrix, target, method, fixed=None):
    """Least squares or minimax solution with some variables held fixed."""
    fixed = fixed or {}
    count = matrix.shape[1]
    x = np.zeros(count)
    for i, value in fixed.items():
        x[i] = value
    free = [i for i in range(count) if i not in fixed]
    if not free:
        return x
    rhs = target - matrix @ x
    a = matrix[:, free]
    if method == "ls":
        a_real = np.vstack([a.real, a.imag])
        b_real = np.concatenate([rhs.real, rhs.imag])
        x[free] = np.linalg.lstsq(a_real, b_real, rcond=None)[0]
        return x
    a, rhs = a.real, rhs.real
    ones = np.ones((len(rhs), 1))
    a_ub = np.vstack([np.hstack([a, -ones]), np.hstack([-a, -ones])])
    b_ub = np.concatenate([rhs, -rhs])
    cost = np.zeros(len(free) + 1)
    cost[-1] = 1.0
    bounds = [(None, None)] * len(free) + [(0, None)]
    result = linprog(cost, A_ub=a_ub, b_ub=b_ub, bounds=bounds, method="highs")
    if not result.success:
        raise RuntimeError("minimax fit failed: " + result.message)
    x[free] = result.x[:-1]
    return x


def quantize(levels, matrix, target, method):
    """SOPOT levels (COEF_FRAC units) for every variable.

    Variables are fixed one at a time, largest first, each to its nearest
    level, and the rest are refitted. A coordinate search over neighbouring
    levels then lowers the worst-case weighted error.
    """
    scale = float(1 << COEF_FRAC)
    count = matrix.shape[1]
    fixed = {}
    while len(fixed) < count:
        x = solve(matrix, target, method, fixed)
        pick = max((i for i in range(count) if i not in fixed), key=lambda i: abs(x[i]))
        i = np.clip(np.searchsorted(levels, x[pick] * scale), 1, len(levels) - 1)
        near = min(levels[i - 1:i + 1], key=lambda v: abs(v - x[pick] * scale))
        fixed[pick] = near / scale

    x = np.array([fixed[i] for i in range(count)])
    pos = np.searchsorted(levels, np.round(x * scale).astype(np.int64))
    residual = matrix @ x - target
    worst = np.max(np.abs(residual))
    improved = True
    while improved:
        improved = False
        for i in range(count):
            for step in (-2, -1, 1, 2):
                j = pos[i] + step
                if j < 0 or j >= len(levels):
                    continue
                delta = levels[j] / scale - x[i]
                trial = residual + matrix[:, i] * delta
                error = np.max(np.abs(trial))
                if error < worst * (1.0 - 1e-9):
                    residual, worst = trial, error
                    x[i] += delta
                    pos[i] = j
                    improved = True
    return np.round(x * scale).astype(np.int64)


def fit(levels, matrix, target, method, quantized):
    if quantized:
        return quantize(levels, matrix, target, method).astype(float) / (1 << COEF_FRAC)
    return solve(matrix, target, method)


# -----------------------------------------------------------------------------
# Variable digital filters
# -----------------------------------------------------------------------------
def vdf_tie(symmetric):
    """Map from free variables to the 3 x 33 taps.

    With symmetric set, odd orders are antisymmetric and even orders
    symmetric, which the timing model holds exactly.
    """
    taps = 2 * VDF_HALF + 1
    columns = []
    for order in (1, 2, 3):
        base = (order - 1) * taps
        if not symmetric:
            for i in range(taps):
                col = np.zeros(3 * taps)
                col[base + i] = 1.0
                columns.append(col)
            continue
        sign = -1.0 if order % 2 else 1.0
        first = 1 if order % 2 else 0
        for d in range(first, VDF_HALF + 1):
            col = np.zeros(3 * taps)
            col[base + VDF_HALF + d] = 1.0
            if d:
                col[base + VDF_HALF - d] = sign
            columns.append(col)
    return np.array(columns).T


def band_grid(points, guard_points, guard_weight):
    """Frequency grid over the band, plus a lightly weighted guard band."""
    w = np.linspace(0.0, EPS * np.pi, points)
    weight = np.ones(points)
    if guard_weight:
        guard = np.linspace(0.82 * np.pi, np.pi, guard_points)
        w = np.concatenate([w, guard])
        weight = np.concatenate([weight, np.full(guard_points, guard_weight)])
    return w, weight


def design_vdf(levels, target, symmetric, guard_weight, quantized):
    """Subfilters 1..3 fitting target(w, phi) - 1 by weighted least squares.

    The guard band above 0.8pi carries a small weight only to keep the taps
    bounded; the error there is not part of the design goal.
    """
    w, weight = band_grid(161, 20, guard_weight)
    phi = np.linspace(-PHI_MAX, PHI_MAX, 41)
    ww, pp = np.meshgrid(w, phi, indexing="ij")
    rows = np.repeat(weight, len(phi))
    ww, pp = ww.ravel(), pp.ravel()
    d = np.arange(-VDF_HALF, VDF_HALF + 1)
    basis = np.hstack([(pp ** order)[:, None] * np.exp(-1j * np.outer(ww, d))
                       for order in (1, 2, 3)])
    tie = vdf_tie(symmetric)
    v = fit(levels, rows[:, None] * (basis @ tie), rows * (target(ww, pp) - 1.0),
            "ls", quantized)
    return (tie @ v).reshape(3, 2 * VDF_HALF + 1)


def bandwidth_ratio(w, phi):
    return bandwidth_response(w, phi) / bandwidth_response(w, 0.0)


# -----------------------------------------------------------------------------
# Low-pass filter (type I, minimax)
# -----------------------------------------------------------------------------
def lpf_system(stop_weight):
    """Rows W(w) - 1 over the passband and stop_weight * W(w) over the stopband."""
    wp = np.linspace(0.0, EPS * np.pi, 400)
    ws = np.linspace(STOP * np.pi, np.pi, 100)
    w = np.concatenate([wp, ws])
    weight = np.concatenate([np.ones(len(wp)), np.full(len(ws), stop_weight)])
    desired = np.concatenate([np.ones(len(wp)), np.zeros(len(ws))])
    cosines = 2.0 * np.cos(np.outer(w, np.arange(1, LPF_HALF + 1)))
    return weight, desired, cosines


def design_lpf(levels, quantized, stop_weight=LPF_STOP_WEIGHT):
    """Return (w, q) over d = -51..51, q = w/(1 - w[0]) with q[0] = 0.

    W is designed with its centre tap free. Q is refitted on its own with the
    centre of W fixed, so the rebuilt sample R = sum q[d] x[n-d] keeps the
    minimax passband error after quantization.
    """
    weight, desired, cosines = lpf_system(stop_weight)
    matrix_w = weight[:, None] * np.hstack([np.ones((len(weight), 1)), cosines])
    v = solve(matrix_w, weight * desired, "minimax")
    w0 = v[0]
    if quantized:
        v = fit(levels, matrix_w, weight * desired, "minimax", True)
        matrix_q = weight[:, None] * (1.0 - w0) * cosines
        half_q = fit(levels, matrix_q, weight * (desired - w0), "minimax", True)
    else:
        half_q = v[1:] / (1.0 - w0)
    w_taps = np.concatenate([v[:0:-1], v])
    q_taps = np.concatenate([half_q[::-1], [0.0], half_q])
    return w_taps, q_taps


# -----------------------------------------------------------------------------
# Equalizer
# -----------------------------------------------------------------------------
VDF_B_GUARD_WEIGHT = 1e-2


def fir_system(target, first, last, guard_weight=EQ_GUARD_WEIGHT):
    """Weighted rows of an FIR over d = first..last against target(w)."""
    w, weight = band_grid(401, 50, guard_weight)
    d = np.arange(first, last + 1)
    return weight[:, None] * np.exp(-1j * np.outer(w, d)), weight * target(w)


def equalizer_target(w):
    return 1.0 / bandwidth_response(w, 0.0)


def design_bweq(levels, quantized):
    """Complex minimax fit of 1/F(w,0) over d = EQ_FIRST..EQ_LAST.

    1/F(w,0) holds an echo 16 samples late, so the window reaches further
    back than ahead. A least-squares fit peaks at 0.8pi and loses a further
    2 dB of SNDR to four-digit quantization, so the equalizer is fitted and
    quantized minimax, on the projections of the complex error.
    """
    matrix, target = fir_system(equalizer_target, EQ_FIRST, EQ_LAST)
    rows, values = projections(matrix, target)
    return fit(levels, rows, values, "minimax", quantized)


# -----------------------------------------------------------------------------
# Estimator tables (complex minimax)
# -----------------------------------------------------------------------------
# REF_BAND is REF_FREQ 0x3200_0000 to 0x3600_0000 in units of pi. It holds the
# reference frequency near 0x3400_0000 with a phase step of 0.75 turn between
# updates for every Msigma from 7 to 63.
REF_BAND = (0.390625, 0.421875)
EST_REF_ERROR = 2.0e-5
EST_GUARD_ERROR = 2.0
EST_DIRECTIONS = 16


def projections(matrix, target):
    """Rows Re{exp(-jt) (matrix v - target)} for EST_DIRECTIONS angles t.

    Bounding every projection by e bounds the complex error by
    e / cos(pi / EST_DIRECTIONS), about 1.02 e.
    """
    turns = np.exp(-2j * np.pi * np.arange(EST_DIRECTIONS) / EST_DIRECTIONS)
    rows = np.vstack([(t * matrix).real for t in turns])
    values = np.concatenate([(t * target).real for t in turns])
    return rows, values


def estimator_target(subfilter, w):
    """F(w,0) C_l(w), with C_0 = 1 given as None."""
    nominal = bandwidth_response(w, 0.0)
    return nominal if subfilter is None else nominal * response(subfilter, w)


def design_estimator(vdf_b):
    """EST_B_C0..3 as float taps d = -32..32.

    Table l fits F(w,0) C_l(w) with the error relative to |F(w,0)|. The error
    is held to EST_REF_ERROR over the reference band and minimized over
    [0, 0.8pi]. A loose cap above 0.82pi keeps the taps bounded. The 65-tap
    window cannot reach 1e-4 over the whole band, because F has an echo at 48
    samples (exp(-3pi), 8e-5) and C_l spreads the echo at 32 samples past
    tap 32.
    """
    d = np.arange(-EST_HALF, EST_HALF + 1)
    full = np.linspace(0.0, EPS * np.pi, 401)
    ref = np.linspace(REF_BAND[0] * np.pi, REF_BAND[1] * np.pi, 201)
    guard = np.linspace(0.82 * np.pi, np.pi, 60)
    cost = np.zeros(len(d) + 1)
    cost[-1] = 1.0
    bounds = [(None, None)] * len(d) + [(0, None)]
    tables = []
    for subfilter in [None] + list(vdf_b):
        groups = []
        for w, relative in ((full, True), (ref, True), (guard, False)):
            scale = 1.0 / np.abs(bandwidth_response(w, 0.0)) if relative else np.ones(len(w))
            groups.append(projections(scale[:, None] * np.exp(-1j * np.outer(w, d)),
                                      scale * estimator_target(subfilter, w)))
        (a_full, b_full), (a_ref, b_ref), (a_guard, b_guard) = groups
        a_ub = np.vstack([np.hstack([a_full, -np.ones((len(b_full), 1))]),
                          np.hstack([a_ref, np.zeros((len(b_ref), 1))]),
                          np.hstack([a_guard, np.zeros((len(b_guard), 1))])])
        b_ub = np.concatenate([b_full, b_ref + EST_REF_ERROR, b_guard + EST_GUARD_ERROR])
        result = linprog(cost, A_ub=a_ub, b_ub=b_ub, bounds=bounds, method="highs")
        if not result.success:
            raise RuntimeError("estimator fit failed: " + result.message)
        tables.append(result.x[:-1])
    return tables


# -----------------------------------------------------------------------------
# Full design
# -----------------------------------------------------------------------------
def design(quantized=True, stop_weight=LPF_STOP_WEIGHT):
    """All tables, as integer levels when quantized, else as float taps."""
    levels = sopot_levels()
    vdf_t = design_vdf(levels, timing_response, True, 0.0, quantized)
    vdf_b = design_vdf(levels, bandwidth_ratio, False, VDF_B_GUARD_WEIGHT, quantized)
    lpf_w, lpf_q = design_lpf(levels, quantized, stop_weight)
    tables = {"LPF_Q": lpf_q, "LPF_W": lpf_w, "BWEQ_E": design_bweq(levels, quantized)}
    for order in range(3):
        tables["VDF_T_C%d" % (order + 1)] = vdf_t[order]
        tables["VDF_B_C%d" % (order + 1)] = vdf_b[order]

    # The estimator fits C_l as the bandwidth bank holds them, quantized or not
    for order, taps in enumerate(design_estimator(vdf_b)):
        tables["EST_B_C%d" % order] = taps
    if not quantized:
        return tables

    scale = 1 << COEF_FRAC
    return {k: [int(round(v * scale)) for v in t] for k, t in tables.items()}


TABLE_ORDER = ["VDF_T_C1", "VDF_T_C2", "VDF_T_C3",
               "VDF_B_C1", "VDF_B_C2", "VDF_B_C3",
               "LPF_Q", "LPF_W", "BWEQ_E",
               "EST_B_C0", "EST_B_C1", "EST_B_C2", "EST_B_C3"]
SOPOT_TABLES = TABLE_ORDER[:9]


def cos_quarter():
    return [int(round(COS_AMP * np.cos(np.pi / 2 * i / 1024))) for i in range(1025)]


# -----------------------------------------------------------------------------
# Serial pass of mk_farrow_est
# -----------------------------------------------------------------------------
# Each tap phase is the table entry at the nearest 1/4096 turn plus the
# first-order term of the residual angle. PASS_TAP_BOUND is in table codes.
PASS_PI = 25736
PASS_W_MAX = 12868
PASS_TAP_BOUND = 1.42
PASS_TABLES = ["VDF_T_C1", "VDF_T_C2", "VDF_T_C3",
               "EST_B_C0", "EST_B_C1", "EST_B_C2", "EST_B_C3"]
PASS_RANDOM = 20000


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def table_cos(cos_values, index):
    quarter = np.array(cos_values, dtype=np.int64)
    turn, rest = index >> 10, index & 1023
    return np.select([turn == 0, turn == 1, turn == 2],
                     [quarter[rest], -quarter[1024 - rest], -quarter[rest]],
                     quarter[1024 - rest])


def pass_cos_sin(cos_values, index, angle):
    cos = table_cos(cos_values, index)
    sin = table_cos(cos_values, (index - 1024) % 4096)
    return (cos - round_shift(sin * angle, 24), sin + round_shift(cos * angle, 24))


def pass_tap_error(cos_values):
    """Largest |cf + j sf - 131071 exp(j theta)| in codes over every index and w."""
    index = np.arange(4096)[:, None]
    # rounding of w and the constant, at most 0.5 + 2^19 * |PASS_PI - pi 2^13| / 2^20
    angle_error = COS_AMP * (0.5 + 2 ** 19 * abs(PASS_PI - np.pi * 2 ** 13) / 2 ** 20) / 2 ** 24
    worst, largest = 0.0, 0
    for angle in np.array_split(np.arange(-PASS_W_MAX, PASS_W_MAX + 1), 64):
        cos, sin = pass_cos_sin(cos_values, index, angle[None, :])
        theta = np.pi * index / 2048 + angle[None, :] / 2.0 ** 24
        worst = max(worst, np.max(np.abs(cos + 1j * sin - COS_AMP * np.exp(1j * theta))))
        largest = max(largest, np.max(np.abs(cos)), np.max(np.abs(sin)))
    return worst + angle_error, largest


def pass_response_errors(tables, cos_values):
    """Largest |G_pass - (131071/131072) G_l| of each pass subfilter, and its bound."""
    band = np.arange(0x32000000, 0x36000001, 1 << 12, dtype=np.int64)
    spread = np.random.default_rng(1).integers(0, 1 << 32, PASS_RANDOM, dtype=np.int64)
    freq = np.concatenate([band, spread])
    result = {}
    for name in PASS_TABLES:
        taps = np.array(tables[name], dtype=np.int64)
        d = np.arange(len(taps)) - len(taps) // 2
        worst = 0.0
        for part in np.array_split(freq, 32):
            phase = (-d[None, :] * part[:, None]) % (1 << 32)
            residual = ((phase & 0xFFFFF) ^ 0x80000) - 0x80000
            cos, sin = pass_cos_sin(cos_values, ((phase + (1 << 19)) >> 20) % 4096,
                                    round_shift(residual * PASS_PI, 20))
            real = round_shift((taps * cos).sum(axis=1), 19)
            imag = round_shift((taps * sin).sum(axis=1), 19)
            exact = (taps / 2.0 ** COEF_FRAC
                     * np.exp(-2j * np.pi * d * (part[:, None] / 2.0 ** 32))).sum(axis=1)
            error = np.abs((real + 1j * imag) / 2.0 ** 18 - exact * COS_AMP / (COS_AMP + 1))
            worst = max(worst, np.max(error))
        bound = PASS_TAP_BOUND * np.abs(taps).sum() / 2.0 ** 37 + 2 ** -18.5
        result[name] = (worst, bound)
    return result


# -----------------------------------------------------------------------------
# Writers
# -----------------------------------------------------------------------------
HEADER = "generated by scripts/design_coeffs.py, do not edit"


def write_vh(tables, path):
    lines = ["// %s" % HEADER,
             "// " + "=" * 77,
             "// mk_coeffs.vh : fixed filter tap tables",
             "// " + "=" * 77,
             "// Tap d of a table of half-length H sits at bits [(d+H)*COEF_W +: COEF_W].",
             "// Every includer uses only some of the tables.",
             "// verilator lint_off UNUSEDPARAM",
             "",
             "localparam integer COEF_W = %d;" % COEF_W,
             ""]
    mask = (1 << COEF_W) - 1
    for name in TABLE_ORDER:
        taps = tables[name]
        words = ["%d'h%06X" % (COEF_W, v & mask) for v in reversed(taps)]
        lines.append("localparam [%d*COEF_W-1:0] %s = {" % (len(taps), name))
        for i in range(0, len(words), 6):
            tail = "," if i + 6 < len(words) else ""
            lines.append("  " + ", ".join(words[i:i + 6]) + tail)
        lines.append("};")
        lines.append("")
        if name == "BWEQ_E":
            lines.append("// BWEQ_E is not centred: its tap d sits at bits "
                         "[(d-BWEQ_E_FIRST)*COEF_W +: COEF_W].")
            lines.append("localparam integer BWEQ_E_FIRST = %d;" % EQ_FIRST)
            lines.append("localparam integer BWEQ_E_LAST = %d;" % EQ_LAST)
            lines.append("")
    for name in SOPOT_TABLES:
        count = sum(csd_digits(v) for v in tables[name])
        lines.append("localparam integer %-18s = %d;" % (name + "_DIGITS", count))
    lines.append("// verilator lint_on UNUSEDPARAM")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def write_cos(path):
    lines = ["// %s" % HEADER,
             "// " + "=" * 77,
             "// mk_cos_table.vh : quarter-wave cosine table",
             "// " + "=" * 77,
             "",
             "function [17:0] cos_quarter;",
             "  input [10:0] index;",
             "  begin",
             "    case (index)"]
    for i, value in enumerate(cos_quarter()):
        lines.append("      11'd%-4d: cos_quarter = 18'd%d;" % (i, value))
    lines += ["      default: cos_quarter = 18'd0;",
              "    endcase",
              "  end",
              "endfunction"]
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def write_py(tables, path):
    lines = ["# %s" % HEADER,
             "# " + "=" * 77,
             "# coeff_table.py : fixed filter tables as integer lists",
             "# " + "=" * 77,
             "",
             "COEF_W = %d" % COEF_W,
             "COEF_FRAC = %d" % COEF_FRAC,
             "BWEQ_E_FIRST = %d" % EQ_FIRST,
             "BWEQ_E_LAST = %d" % EQ_LAST,
             ""]
    for name in TABLE_ORDER + ["COS_QUARTER"]:
        values = tables[name] if name != "COS_QUARTER" else cos_quarter()
        lines.append("%s = [" % name)
        for i in range(0, len(values), 8):
            lines.append("    " + ", ".join("%d" % v for v in values[i:i + 8]) + ",")
        lines.append("]")
        lines.append("")
    with open(path, "w") as f:
        f.write("\n".join(lines))


# -----------------------------------------------------------------------------
# Parsing and checks
# -----------------------------------------------------------------------------
def parse_vh(path):
    """Integer tap lists from a generated mk_coeffs.vh, index d + H.

    BWEQ_E is indexed d - BWEQ_E_FIRST instead, and its first and last tap
    positions are returned under the keys BWEQ_E_FIRST and BWEQ_E_LAST.
    """
    text = open(path).read()
    tables = {}
    first = re.search(r"localparam\s+integer\s+BWEQ_E_FIRST\s*=\s*(-?\d+)\s*;", text)
    if not first:
        raise ValueError("BWEQ_E_FIRST is missing")
    tables["BWEQ_E_FIRST"] = int(first.group(1))
    last = re.search(r"localparam\s+integer\s+BWEQ_E_LAST\s*=\s*(-?\d+)\s*;", text)
    if not last:
        raise ValueError("BWEQ_E_LAST is missing")
    tables["BWEQ_E_LAST"] = int(last.group(1))
    pattern = re.compile(r"localparam\s+\[(\d+)\*COEF_W-1:0\]\s+(\w+)\s*=\s*\{([^}]*)\};")
    for count, name, body in pattern.findall(text):
        words = [w.strip() for w in body.split(",") if w.strip()]
        values = []
        for word in words:
            match = re.fullmatch(r"%d'h([0-9A-Fa-f]+)" % COEF_W, word)
            if not match:
                raise ValueError("%s: unparsed tap %r" % (name, word))
            v = int(match.group(1), 16)
            values.append(v - (1 << COEF_W) if v >> (COEF_W - 1) else v)
        if len(values) != int(count):
            raise ValueError("%s: %d taps, expected %s" % (name, len(values), count))
        tables[name] = values[::-1]
    missing = [n for n in TABLE_ORDER if n not in tables]
    if missing:
        raise ValueError("missing tables: " + ", ".join(missing))
    return tables


def parse_cos(path):
    values = {}
    for index, value in re.findall(r"11'd(\d+)\s*:\s*cos_quarter\s*=\s*18'd(\d+);",
                                   open(path).read()):
        values[int(index)] = int(value)
    return [values.get(i) for i in range(1025)]


def estimator_errors(f, w):
    """Largest |G_l(w) - F(w,0) C_l(w)| / |F(w,0)| of each EST_B_Cl, float taps."""
    vdf_b = [None] + [f["VDF_B_C%d" % o] for o in (1, 2, 3)]
    scale = np.abs(bandwidth_response(w, 0.0))
    return [np.max(np.abs(response(f["EST_B_C%d" % order], w)
                          - estimator_target(vdf_b[order], w)) / scale)
            for order in range(4)]


def measure(tables):
    """Worst-case response errors of integer tables, keyed as BOUNDS."""
    s = float(1 << COEF_FRAC)
    f = {k: np.array(v, dtype=float) / s for k, v in tables.items() if k in TABLE_ORDER}
    w = np.linspace(0.0, EPS * np.pi, 801)
    phi = np.linspace(-PHI_MAX, PHI_MAX, 81)
    ws = np.linspace(STOP * np.pi, np.pi, 201)
    w_ref = np.linspace(REF_BAND[0] * np.pi, REF_BAND[1] * np.pi, 401)
    vdf_t = vdf_response([f["VDF_T_C%d" % o] for o in (1, 2, 3)], w, phi)
    vdf_b = vdf_response([f["VDF_B_C%d" % o] for o in (1, 2, 3)], w, phi)
    ww, pp = np.meshgrid(w, phi, indexing="ij")
    f_nom = bandwidth_response(w, 0.0)
    return {
        "vdf_t": np.max(np.abs(vdf_t - timing_response(ww, pp))),
        "vdf_b": np.max(np.abs(vdf_b - bandwidth_ratio(ww, pp))),
        "lpf_q": np.max(np.abs(response(f["LPF_Q"], w) - 1.0)),
        "lpf_w": np.max(np.abs(response(f["LPF_W"], w) - 1.0)),
        "lpf_stop": np.max(np.abs(response(f["LPF_W"], ws))),
        "bweq": np.max(np.abs(response(f["BWEQ_E"], w, tables["BWEQ_E_FIRST"]) * f_nom - 1.0)),
        "est_ref": max(estimator_errors(f, w_ref)),
        "est_c0": estimator_errors(f, w)[0],
        "est_cl": max(estimator_errors(f, w)[1:]),
    }


def check_tables(tables, cos_values):
    """List of failure strings; empty when every check holds."""
    failures = []
    for name in SOPOT_TABLES:
        worst = max(csd_digits(v) for v in tables[name])
        if worst > MAX_DIGITS:
            failures.append("%s: a tap has %d signed digits" % (name, worst))
    if tables["LPF_Q"][LPF_HALF] != 0:
        failures.append("LPF_Q centre tap is not zero")
    span = (tables["BWEQ_E_FIRST"], tables["BWEQ_E_LAST"])
    if span != (EQ_FIRST, EQ_LAST) or len(tables["BWEQ_E"]) != EQ_LAST - EQ_FIRST + 1:
        failures.append("BWEQ_E holds %d taps from d = %d to %d, not d = %d to %d"
                        % ((len(tables["BWEQ_E"]),) + span + (EQ_FIRST, EQ_LAST)))
    errors = measure(tables)
    for key, bound in BOUNDS.items():
        if not errors[key] <= bound:
            failures.append("%s: error %.3e above bound %.1e" % (key, errors[key], bound))
    if cos_values != cos_quarter():
        failures.append("cos_quarter table differs from round(131071*cos)")
    tap_error, largest = pass_tap_error(cos_values)
    errors["pass_tap"] = tap_error
    if not tap_error <= PASS_TAP_BOUND or largest > COS_AMP:
        failures.append("pass cosine: error %.3f codes, largest %d" % (tap_error, largest))
    for name, (worst, bound) in pass_response_errors(tables, cos_values).items():
        errors["pass_" + name] = worst
        if not worst <= bound:
            failures.append("pass %s: error %.3e above bound %.2e" % (name, worst, bound))
    return failures, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="check the committed tables instead of writing them")
    args = parser.parse_args()

    if not args.check:
        tables = design()
        write_vh(tables, VH_PATH)
        write_cos(COS_PATH)
        write_py(tables, PY_PATH)

    failures, errors = check_tables(parse_vh(VH_PATH), parse_cos(COS_PATH))
    for key, bound in BOUNDS.items():
        print("%-9s error %.3e  bound %.1e" % (key, errors[key], bound))
    print("pass tap error %.3f codes  bound %.2f" % (errors["pass_tap"], PASS_TAP_BOUND))
    for name in PASS_TABLES:
        print("pass %-8s error %.3e" % (name, errors["pass_" + name]))
    for line in failures:
        print("FAIL " + line)
    print("coefficient check %s" % ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
