#!/usr/bin/env python3
# =============================================================================
# study.py : convergence study of the compensation iterations
# =============================================================================
"""Convergence study behind doc/convergence.rst (run by `make study`)."""

import argparse
import copy
import os
import sys
import time

import numpy as np
from scipy.optimize import linprog

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import double_model as dm  # noqa: E402

ROOT = dm.ROOT
DOC_PATH = os.path.join(ROOT, "doc", "convergence.rst")

SAMPLES = 8192
SPUR_SAMPLES = 65536
MARGIN = 1024
ITERATIONS = 6
MSIGMAS = (7, 9, 11, 63)
SEED = 20140201
STOP_WEIGHTS = (1.0, 0.3, 0.1)

TARGET2_SEEDS = 32
TARGET2_SAMPLES = 20000
REF_AMP = 0.8
REF_FREQ = 0.6 * np.pi

# label, method, filters ("float" designed taps, "table" committed tables)
ROWS = [
    ("sequential GSI", "gsi", "float"),
    ("sequential aGSI", "agsi", "float"),
    ("two-pass GSI", "two_pass_gsi", "float"),
    ("two-pass aGSI", "two_pass_agsi", "float"),
    ("two-pass aGSI-Q", "two_pass_agsi_q", "float"),
    ("pure Jacobi", "jacobi", "float"),
    ("two-pass aGSI, tables", "two_pass_agsi", "table"),
    ("two-pass aGSI-Q, tables", "two_pass_agsi_q", "table"),
]
SPUR_ROWS = ("sequential aGSI", "two-pass aGSI, tables", "two-pass aGSI-Q, tables")

# Bandwidth model: label, method, VDF and low-pass taps, equalizer, plant
BW_ROWS = [
    ("sequential aGSI", "agsi", "float", "float", "model"),
    ("two-pass aGSI", "two_pass_agsi", "float", "float", "model"),
    ("two-pass aGSI-Q", "two_pass_agsi_q", "float", "float", "model"),
    ("sequential aGSI, tables", "agsi", "table", "table", "model"),
    ("two-pass aGSI, tables", "two_pass_agsi", "table", "table", "model"),
    ("two-pass aGSI-Q, tables", "two_pass_agsi_q", "table", "table", "model"),
    ("two-pass aGSI, tables, designed E", "two_pass_agsi", "table", "float", "model"),
    ("two-pass aGSI, designed taps, table E", "two_pass_agsi", "float", "table", "model"),
    ("sequential aGSI, LS E", "agsi", "float", "ls", "model"),
    ("two-pass aGSI, tables, LS table E", "two_pass_agsi", "table", "ls_table", "model"),
    ("sequential aGSI, long E", "agsi", "float", "long", "model"),
    ("two-pass aGSI, tables, long E", "two_pass_agsi", "table", "long", "model"),
    ("sequential aGSI, long E, VDF plant", "agsi", "float", "long", "vdf"),
    ("two-pass aGSI, tables, shifted E", "two_pass_agsi", "table", "shifted", "model"),
]
BW_COLUMNS = [("a", None, 7), ("a", 12, 7), ("a", 12, 9), ("b", 12, 7), ("b", 12, 9)]
LONG_EQ_HALF = 128
SHIFTED_EQ = (-8, 24)
SHIFTED_EQ_CAP = 1.6


def random_phi():
    return np.random.default_rng(SEED).uniform(-0.1, 0.1, dm.LANES)


def cases():
    return [("a", "paper vectors", dm.PAPER_PHI), ("b", "random phi", random_phi())]


def run(phi, msigma, bits, method, filters, samples=SAMPLES):
    signal = dm.ten_tone()
    y, x = dm.plant(signal, samples, dm.PAPER_ALPHA, dm.PAPER_BETA, phi, bits=bits)
    reserved = dm.reserved_mask(samples, msigma)
    out = dm.compensate(y, dm.PAPER_ALPHA, dm.PAPER_BETA, phi, reserved, filters,
                        method, ITERATIONS)
    return x, out


def sndr_curve(phi, msigma, bits, method, filters):
    x, out = run(phi, msigma, bits, method, filters)
    return [dm.sndr_db(x, o, MARGIN) for o in out]


def spur(phi, msigma, bits, method, filters):
    x, out = run(phi, msigma, bits, method, filters, SPUR_SAMPLES)
    return dm.interleave_spur_dbfs(out[-1], dm.ten_tone().freqs)


def lowpass_variant(weight):
    """Filters with the low-pass of the given stopband weight, 4-digit SOPOT."""
    levels = dm.design_coeffs.sopot_levels()
    quantized = copy.copy(dm.designed_filters(True))
    quantized.lpf_w, quantized.lpf_q = dm.design_coeffs.design_lpf(levels, True, weight)
    band = np.linspace(0.0, 0.8 * np.pi, 801)
    error = np.max(np.abs(dm.design_coeffs.response(quantized.lpf_q, band) - 1.0))
    return quantized, error


def equalizers():
    """Equalizer taps by name, with the least-squares design of the same grid.

    "ls" is the least-squares fit of 1/F(w,0), "ls_table" its four-digit
    quantization, and "long" a 257-tap least-squares fit that stands in for
    an exact equalizer.
    """
    dc = dm.design_coeffs
    levels = dc.sopot_levels()
    target = lambda w: 1.0 / dc.bandwidth_response(w, 0.0)
    matrix, values = dc.fir_system(target, dc.EQ_HALF)
    long_matrix, long_values = dc.fir_system(target, LONG_EQ_HALF)
    return {"float": dm.designed_filters(False).bweq,
            "table": dm.designed_filters(True).bweq,
            "ls": dc.fit(levels, matrix, values, "ls", False),
            "ls_table": dc.fit(levels, matrix, values, "ls", True),
            "long": dc.fit(levels, long_matrix, long_values, "ls", False),
            "shifted": shifted_equalizer()}


def shifted_equalizer():
    """33 taps over d = -8..24, minimax with abs(E) capped above 0.82pi.

    The taps are rounded to COEF_FRAC bits only and returned zero-padded to
    d = -24..24, so that they convolve as a centred filter.
    """
    dc = dm.design_coeffs
    first, last = SHIFTED_EQ
    d = np.arange(first, last + 1)
    band = np.linspace(0.0, dc.EPS * np.pi, 401)
    guard = np.linspace(0.82 * np.pi, np.pi, 50)
    rows, values = dc.projections(np.exp(-1j * np.outer(band, d)),
                                  1.0 / dc.bandwidth_response(band, 0.0))
    cap_rows, cap_values = dc.projections(np.exp(-1j * np.outer(guard, d)), np.zeros(len(guard)))
    a_ub = np.vstack([np.hstack([rows, -np.ones((len(values), 1))]),
                      np.hstack([cap_rows, np.zeros((len(cap_values), 1))])])
    b_ub = np.concatenate([values, cap_values + SHIFTED_EQ_CAP])
    cost = np.zeros(len(d) + 1)
    cost[-1] = 1.0
    result = linprog(cost, A_ub=a_ub, b_ub=b_ub,
                     bounds=[(None, None)] * len(d) + [(0, None)], method="highs")
    if not result.success:
        raise RuntimeError("shifted equalizer fit failed: " + result.message)
    scale = float(1 << dc.COEF_FRAC)
    taps = np.zeros(2 * last + 1)
    taps[first + last:] = np.round(result.x[:-1] * scale) / scale
    return taps


def equalizer_error(taps):
    """Largest abs(E F - 1) over [0, 0.8pi], the SNDR it allows on the ten tones
    and the power gain of E for white noise."""
    dc = dm.design_coeffs
    band = np.linspace(0.0, dc.EPS * np.pi, 801)
    tones = dm.ten_tone()
    worst = np.max(np.abs(dc.response(taps, band) * dc.bandwidth_response(band, 0.0) - 1.0))
    error = dc.response(taps, tones.freqs) * dc.bandwidth_response(tones.freqs, 0.0) - 1.0
    limit = 10.0 * np.log10(np.sum(tones.amps ** 2) / np.sum((tones.amps * np.abs(error)) ** 2))
    return worst, limit, np.sum(np.asarray(taps) ** 2)


def vdf_plant(w, phi):
    """F(w,0) H_B(w,phi) with the designed bank, the plant the bank models exactly."""
    dc = dm.design_coeffs
    bank = dm.designed_filters(False).vdf["bandwidth"]
    w = np.atleast_1d(w)
    return dc.bandwidth_response(w, 0.0) * dc.vdf_response(list(bank), w, np.array([phi]))[:, 0]


def farrow_error(bank, phi):
    """Largest abs(H_B - F(w,phi)/F(w,0)) over [0, 0.8pi] for the given phi values."""
    dc = dm.design_coeffs
    band = np.linspace(0.0, dc.EPS * np.pi, 801)
    model = dc.vdf_response(list(bank), band, phi)
    return np.max(np.abs(model - dc.bandwidth_ratio(band[:, None], phi[None, :])))


def bandwidth_study(filters):
    """SNDR after six iterations in the bandwidth model, one value per BW_COLUMNS."""
    taps = equalizers()
    phis = dict((key, phi) for key, _, phi in cases())
    results = {}
    for label, method, which, equalizer, source in BW_ROWS:
        chosen = copy.copy(filters[which])
        chosen.bweq = taps[equalizer]
        values = []
        for key, bits, msigma in BW_COLUMNS:
            response = vdf_plant if source == "vdf" else None
            y, x = dm.plant(dm.ten_tone(), SAMPLES, dm.PAPER_ALPHA, dm.PAPER_BETA, phis[key],
                            model="bandwidth", bits=bits, response=response)
            reserved = dm.reserved_mask(SAMPLES, msigma)
            out = dm.compensate(y, dm.PAPER_ALPHA, dm.PAPER_BETA, phis[key], reserved, chosen,
                                method, ITERATIONS, model="bandwidth")
            values.append(dm.sndr_db(x, out[-1], MARGIN))
        results[label] = values
        print("bandwidth %-40s %s" % (label, " ".join("%.2f" % v for v in values)))
    errors = {name: equalizer_error(t) for name, t in taps.items()}
    farrow = {which: [farrow_error(filters[which].vdf["bandwidth"], phi)
                      for phi in (dm.PAPER_PHI, np.linspace(-0.1, 0.1, 81))]
              for which in ("float", "table")}
    return results, errors, farrow


def target2():
    """Mean parameter MSE over seeds, NLMS at Msigma 7 with 12-bit samples."""
    curves = []
    for seed in range(TARGET2_SEEDS):
        rng = np.random.default_rng(SEED + seed)
        alpha, beta, phi = rng.uniform(-0.1, 0.1, (3, dm.LANES))
        n, mse, _ = dm.estimate(TARGET2_SAMPLES, 7, alpha, beta, phi, REF_AMP, REF_FREQ,
                                dm.designed_filters(False), mu=1.0, zeta=1e-6,
                                bits=dm.ADC_BITS)
        curves.append(mse)
    mean = np.mean(curves, axis=0)
    above = np.nonzero(np.max(mean, axis=1) >= 1e-6)[0]
    settle = n[above[-1] + 1] if len(above) and above[-1] + 1 < len(n) else (
        n[0] if not len(above) else None)
    return mean[-1], settle


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def rst_table(header, rows):
    widths = [max(len(str(r[i])) for r in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    out = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    out += ["  ".join(str(c).ljust(w) for c, w in zip(r, widths)).rstrip() for r in rows]
    out.append(rule)
    return out


def title(text, mark):
    return [text, mark * len(text), ""]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--no-write", action="store_true", help="print only")
    args = parser.parse_args()
    start = time.time()

    filters = {"float": dm.designed_filters(False), "table": dm.designed_filters(True)}
    results = {}
    for key, _, phi in cases():
        for bits in (None, dm.ADC_BITS):
            for msigma in MSIGMAS:
                for label, method, which in ROWS:
                    curve = sndr_curve(phi, msigma, bits, method, filters[which])
                    results[(key, bits, msigma, label)] = curve
                    print("%s %-4s M%-2d %-24s %s" % (key, bits, msigma, label,
                                                      " ".join("%5.1f" % v for v in curve)))

    lowpass = {}
    for weight in STOP_WEIGHTS:
        variant, error = lowpass_variant(weight)
        lowpass[(weight, "error")] = error
        for key, _, phi in cases():
            for msigma in (7, 9):
                value = sndr_curve(phi, msigma, dm.ADC_BITS, "two_pass_agsi_q", variant)[-1]
                lowpass[(weight, key, msigma)] = value
        print("lowpass weight %.1f error %.2e" % (weight, error),
              " ".join("%.1f" % v for k, v in lowpass.items() if k[0] == weight and len(k) == 3))

    spurs = {}
    for label, method, which in ROWS:
        if label not in SPUR_ROWS:
            continue
        for bits in (None, dm.ADC_BITS):
            for msigma in MSIGMAS:
                value = spur(dm.PAPER_PHI, msigma, bits, method, filters[which])
                spurs[(label, bits, msigma)] = value
                print("spur %-24s %-4s M%-2d %.1f dBFS" % (label, bits, msigma, value))

    bandwidth = bandwidth_study(filters)

    estimator = target2()
    print("target 2 mean MSE alpha %.2e beta %.2e phi %.2e, below 1e-6 from sample %s"
          % (tuple(estimator[0]) + (estimator[1],)))

    print("study time %.0f s" % (time.time() - start))
    if not args.no_write:
        write_doc(results, lowpass, spurs, bandwidth, estimator)
    return 0


def gap(results, key, bits, msigma, label):
    return results[(key, bits, msigma, "sequential aGSI")][-1] - results[(key, bits, msigma, label)][-1]


def write_doc(results, lowpass, spurs, bandwidth, estimator):
    bits = dm.ADC_BITS
    seq = results[("a", bits, 7, "sequential aGSI")][-1]
    lines = ["..", "   Generated by dv/model/study.py (make study). Do not edit.", ""]
    lines += ["=" * 29, "Merak-TIADC Convergence Study", "=" * 29, ""]
    lines += title("1. Method", "=")
    lines += [
        "The double-precision model of Tsui and Chan, \"A Novel Iterative Structure",
        "for Online Calibration of M-Channel Time-Interleaved ADCs\", compensates a",
        "sixteen-way converter with known offset, gain and timing skew. Offset and",
        "gain are removed first and the reserved samples are zeroed (paper, eq. 10).",
        "Sequential GSI and aGSI solve the square system of eq. 33 and 34 as in",
        "eq. 36 to 40. The two-pass rows are the stage of the datapath specification",
        "(section 4.4) in floating point. In two-pass aGSI the earlier reserved",
        "samples of the window are corrected through ``LPF_W`` as specified, and in",
        "two-pass aGSI-Q through ``LPF_Q``, the change discussed under Findings.",
        "Pure Jacobi computes every row from the previous iterate. Rows marked",
        "\"tables\" use the committed coefficient tables, and all other rows use the",
        "designed taps before quantization.",
        "",
        "The input is the paper's ten-tone signal (w_i = 2 i pi / 25, i = 1..10) with",
        "a peak of 0.98, so that the 12-bit codes of the paper's offsets and gains",
        "never clip. Offset and gain are the paper's four-channel vectors (section",
        "VI-A) repeated around sixteen sub-ADCs. Case (a) uses the paper's phi vector",
        "and case (b) draws phi uniformly in [-0.1, 0.1] with seed %d. Each case" % SEED,
        "runs with unquantized and with 12-bit samples. The SNDR of eq. 43 is taken",
        "over samples %d to %d of %d, and iteration 0 is the zero-inserted input." % (
            MARGIN, SAMPLES - MARGIN - 1, SAMPLES),
        "",
    ]

    section = 2
    for key, name, _ in cases():
        for quant in (None, bits):
            what = "12-bit samples" if quant else "unquantized samples"
            lines += title("%d. Case (%s), %s, %s" % (section, key, name, what), "=")
            lines += ["The table gives the SNDR in dB after iterations 0 to 6 of each form",
                      "(make study).", ""]
            header = ["Msigma", "Form"] + ["%d" % i for i in range(ITERATIONS + 1)]
            rows = []
            for msigma in MSIGMAS:
                for label, _, _ in ROWS:
                    curve = results[(key, quant, msigma, label)]
                    rows.append([str(msigma), label] + ["%.1f" % v for v in curve])
            lines += rst_table(header, rows) + [""]
            section += 1

    lines += title("%d. Interleave Spurs" % section, "=")
    lines += [
        "The table lists the largest spur at k fs/16 and k fs/16 +- f_in in dBFS after",
        "six iterations for case (a), from a %d-point Blackman-Harris FFT" % SPUR_SAMPLES,
        "(make study). Target 1 requires every interleave spur below -80 dBFS. With",
        "12-bit samples the ten-tone input and the sixteen lanes repeat every 400",
        "samples, so the quantization error itself is periodic and falls on the image",
        "frequencies. That floor is the same for every iteration form.",
        "",
    ]
    header = ["Msigma", "Samples"] + list(SPUR_ROWS)
    rows = []
    for quant in (None, bits):
        for msigma in MSIGMAS:
            rows.append([str(msigma), "12-bit" if quant else "unquantized"]
                        + ["%.1f" % spurs[(label, quant, msigma)] for label in SPUR_ROWS])
    lines += rst_table(header, rows) + [""]
    section += 1

    lines += title("%d. Low-pass Design" % section, "=")
    lines += [
        "The low-pass filter is a minimax type I design whose stopband weight sets how",
        "the error is shared between the bands, and four signed digits per tap add a",
        "quantization error that depends on the design. The table gives, for each",
        "weight, the passband error of the quantized Q = W/(1 - w[0]) and the SNDR in",
        "dB of the two-pass aGSI-Q after six iterations with 12-bit samples and",
        "quantized taps (make study).",
        "",
    ]
    header = ["Stop weight", "max abs(Q - 1)"] + ["(%s) M%d" % (k, m) for k, _, _ in cases()
                                                 for m in (7, 9)]
    rows = [["%.1f" % w, "%.2e" % lowpass[(w, "error")]]
            + ["%.1f" % lowpass[(w, k, m)] for k, _, _ in cases() for m in (7, 9)]
            for w in STOP_WEIGHTS]
    lines += rst_table(header, rows) + [""]
    lines += [
        "The committed tables use weight %.1f." % dm.design_coeffs.LPF_STOP_WEIGHT,
        "",
    ]
    section += 1

    lines += title("%d. Estimator" % section, "=")
    mean, settle = estimator
    lines += [
        "Target 2 is run on the double-precision estimator: NLMS with mu = 1 and",
        "zeta = 1e-6 at Msigma 7, offset, gain and phi drawn in [-0.1, 0.1] for %d" % TARGET2_SEEDS,
        "seeds, 12-bit reference samples of amplitude %.1f at %.2f pi. The table gives" % (
            REF_AMP, REF_FREQ / np.pi),
        "the parameter MSE of the paper's eq. 46 averaged over the seeds (make study).",
        "",
    ]
    lines += rst_table(["Quantity", "Value"], [
        ["MSE of alpha at sample %d" % TARGET2_SAMPLES, "%.2e" % mean[0]],
        ["MSE of beta at sample %d" % TARGET2_SAMPLES, "%.2e" % mean[1]],
        ["MSE of phi at sample %d" % TARGET2_SAMPLES, "%.2e" % mean[2]],
        ["All three below 1e-6 from sample", str(settle)],
    ]) + [""]
    section += 1

    lines += title("%d. Findings" % section, "=")
    two = results[("a", bits, 7, "two-pass aGSI")][-1]
    two_q = results[("a", bits, 7, "two-pass aGSI-Q")][-1]
    two_table = results[("a", bits, 7, "two-pass aGSI, tables")][-1]
    two_q_table = results[("a", bits, 7, "two-pass aGSI-Q, tables")][-1]
    worst = max(gap(results, k, bits, m, "two-pass aGSI, tables")
                for k, _, _ in cases() for m in MSIGMAS)
    worst_q = max(gap(results, k, bits, m, "two-pass aGSI-Q, tables")
                  for k, _, _ in cases() for m in MSIGMAS)
    worst_at = max(((k, m) for k, _, _ in cases() for m in MSIGMAS),
                   key=lambda km: gap(results, km[0], bits, km[1], "two-pass aGSI, tables"))

    def within(value):
        return "is" if seq - value <= 1.0 else "is not"

    lines += [
        "For the target 1 case (case (a), 12-bit samples, Msigma 7) the sequential",
        "aGSI reaches %.1f dB after six iterations. The two-pass aGSI of the datapath" % seq,
        "specification reaches %.1f dB with designed taps and %.1f dB with the" % (two, two_table),
        "committed tables, so with the tables it %s within 1 dB of the sequential" % within(two_table),
        "aGSI.",
        "",
        "Over both cases and all four Msigma values with 12-bit samples, the largest",
        "shortfall of the specified two-pass aGSI with tables is %.1f dB, at Msigma %d" % (
            worst, worst_at[1]),
        "in case (%s)." % worst_at[0],
    ]
    if worst > 1.0:
        lines[-1] += " The correction"
        lines += [
            "through W moves each earlier reserved sample by only",
            "(1 - w[0]) of its Pass 1 step, which is too little where Jacobi among the",
            "reserved rows converges slowly (pure Jacobi is slow at the same Msigma).",
            "The stage must therefore change before its RTL is frozen.",
        ]
    lines += [
        "",
        "The proposed change keeps the hardware and replaces the correction table.",
        "The aGSI term becomes the sum over reserved j in [n-51, n-1] of",
        "``LPF_Q[n-j] * (Rg[j] - X[j])``, which takes the Pass 1 value of every",
        "earlier reserved sample into the window, as Gauss-Seidel would one pass",
        "later. With it the two-pass aGSI-Q reaches %.1f dB with designed taps and" % two_q,
        "%.1f dB with the committed tables in the target 1 case, and its largest" % two_q_table,
        "shortfall over the study is %.1f dB." % worst_q,
        "",
    ]

    bw, eq_errors, farrow = bandwidth
    section += 1
    lines += title("%d. Bandwidth Model" % section, "=")
    lines += [
        "In the bandwidth model every sub-ADC samples through F(e^jw, phi_k) of the",
        "paper's eq. 45 (section VI-B), with the phi vector of each case as its",
        "bandwidth parameter, and the output of every form passes through the fixed",
        "equalizer E for F(e^jw, 0). Forms marked \"tables\" use the committed VDF",
        "and low-pass tables. The equalizer is the committed ``BWEQ_E`` with",
        "\"tables\" and its minimax design before quantization otherwise, unless the",
        "row names another. \"Designed E\" is that minimax design, \"table E\" is",
        "``BWEQ_E``, \"LS E\" is a least-squares fit on the same grid and \"LS table E\"",
        "its quantization to four signed digits. \"Long E\" is a %d-tap" % (2 * LONG_EQ_HALF + 1),
        "least-squares fit that stands in for an exact equalizer, and \"VDF plant\"",
        "samples through F(e^jw, 0) H_B(e^jw, phi) of the designed bank, so that the",
        "bank models the plant exactly. \"Shifted E\" is described below.",
        "",
        "The table gives the SNDR in dB after six iterations (make study).",
        "",
    ]
    header = ["Form"] + ["(%s) %s M%d" % (k, "12-bit" if b else "unquantized", m)
                         for k, b, m in BW_COLUMNS]
    rows = [[label] + ["%.1f" % v for v in bw[label]] for label, _, _, _, _ in BW_ROWS]
    lines += rst_table(header, rows) + [""]
    lines += [
        "The next table gives the error of each equalizer, the largest abs(E F - 1)",
        "over [0, 0.8 pi], the SNDR that this error alone allows on the ten-tone",
        "input, and the power gain of E for white noise, the sum of its squared taps",
        "(make study).",
        "",
    ]
    names = [("float", "minimax, designed"), ("table", "minimax, table (BWEQ_E)"),
             ("ls", "least squares, designed"), ("ls_table", "least squares, table"),
             ("long", "least squares, %d taps" % (2 * LONG_EQ_HALF + 1)),
             ("shifted", "minimax, d = %d to %d" % SHIFTED_EQ)]
    lines += rst_table(["Equalizer", "max abs(E F - 1)", "SNDR limit (dB)", "Noise gain"],
                       [[text, "%.2e" % eq_errors[name][0], "%.1f" % eq_errors[name][1],
                         "%.2f" % eq_errors[name][2]] for name, text in names]) + [""]
    lines += [
        "The model error of the bandwidth bank, the largest abs(H_B - F(w, phi) /",
        "F(w, 0)) over [0, 0.8 pi], is given in the last table (make study).",
        "",
    ]
    rows = [[text] + ["%.2e" % v for v in farrow[which]]
            for which, text in (("float", "designed"), ("table", "tables"))]
    lines += rst_table(["Bank", "paper phi vector", "abs(phi) <= 0.1"], rows) + [""]

    column = BW_COLUMNS.index(("a", bits, 7))
    bw_value = {label: values[column] for label, values in bw.items()}
    bw_clean = {label: values[BW_COLUMNS.index(("a", None, 7))] for label, values in bw.items()}
    lines += [
        "In the bandwidth model and the target 1 case the two-pass aGSI with tables",
        "reaches %.1f dB against %.1f dB for the sequential aGSI with designed taps." % (
            bw_value["two-pass aGSI, tables"], bw_value["sequential aGSI"]),
        "With designed taps the two-pass aGSI reaches %.1f dB, so the stage form" % (
            bw_value["two-pass aGSI"]),
        "costs %.1f dB in this case. With the least-squares equalizer quantized to" % (
            bw_value["sequential aGSI"] - bw_value["two-pass aGSI"]),
        "four digits the two-pass aGSI with tables reaches only %.1f dB, and the" % (
            bw_value["two-pass aGSI, tables, LS table E"]),
        "sequential aGSI with the designed least-squares equalizer %.1f dB. The" % (
            bw_value["sequential aGSI, LS E"]),
        "least-squares fit leaves its largest error at 0.8 pi, where the highest",
        "input tone lies, and its quantization to four digits lowers the SNDR that",
        "the equalizer alone allows from %.1f dB to %.1f dB. Its gain above" % (
            eq_errors["ls"][1], eq_errors["ls_table"][1]),
        "0.8 pi also raises the 12-bit quantization noise, with a white-noise gain",
        "of %.2f against %.2f for the minimax design. The equalizer is therefore" % (
            eq_errors["ls"][2], eq_errors["float"][2]),
        "designed and quantized minimax.",
        "",
        "With 12-bit samples the 33-tap equalizer still sets the limit of the",
        "bandwidth model. With the long equalizer the sequential aGSI reaches %.1f dB" % (
            bw_value["sequential aGSI, long E"]),
        "and the two-pass aGSI with tables %.1f dB. The model error of the bank" % (
            bw_value["two-pass aGSI, tables, long E"]),
        "shows only with unquantized samples, where the long equalizer gives %.1f dB" % (
            bw_clean["sequential aGSI, long E"]),
        "with the true plant and %.1f dB with the bank's own model as the plant." % (
            bw_clean["sequential aGSI, long E, VDF plant"]),
        "",
        "The span of its window limits the equalizer. The response",
        "1/F(e^jw, 0) holds the factor 1 - exp(-pi) exp(-j16w), an echo at 16",
        "samples whose tail lies past tap 16 of the centred window. \"Shifted E\"",
        "places the same 33 taps at d = %d to %d and is fitted minimax with" % SHIFTED_EQ,
        "abs(E) at most %.1f above 0.82 pi. Its taps are rounded to 20 fraction" % (
            SHIFTED_EQ_CAP),
        "bits but not to four signed digits. With it the two-pass aGSI with tables",
        "reaches %.1f dB in the target 1 case. ``mk_bweq`` holds d = -16 to 16, so" % (
            bw_value["two-pass aGSI, tables, shifted E"]),
        "that window needs one more block of history there and 8 samples less",
        "lookahead.",
        "",
    ]
    with open(DOC_PATH, "w") as f:
        f.write("\n".join(lines).rstrip() + "\n")


if __name__ == "__main__":
    sys.exit(main())
