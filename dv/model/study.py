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
    ("two-pass aGSI, tables, centred table E", "two_pass_agsi", "table", "centred_table",
     "model"),
    ("two-pass aGSI-Q, tables, centred table E", "two_pass_agsi_q", "table", "centred_table",
     "model"),
]
BW_COLUMNS = [("a", None, 7), ("a", 12, 7), ("a", 12, 9), ("b", 12, 7), ("b", 12, 9)]
LONG_EQ_HALF = 128

# Top-level bandwidth test: ten tones of peak 0.95, NLMS at MU 1 from 12-bit
# reserved samples of REF_AMP 1024 at REF_FREQ 0x3400_0000, estimated over
# 3000 blocks; the longer run shows the floor of the estimate
TOP_PEAK = 0.95
TOP_SAMPLES = 16384
TOP_REF_AMP = 0.5
TOP_REF_FREQ = 2.0 * np.pi * 0x34000000 / 2 ** 32
TOP_ESTIMATE = (48000, 200000)
# The earlier equalizer: d = -16..16, guard-band weight 1e-3
CENTRED_EQ = (-16, 16)
CENTRED_EQ_GUARD = 1e-3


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
    """Equalizer taps by name, each as a centred filter.

    "float" is the minimax design of BWEQ_E before quantization and "table"
    the committed table. "ls" is the least-squares fit of 1/F(w,0) over the
    same taps, "ls_table" its four-digit quantization, and "long" a 257-tap
    least-squares fit that stands in for an exact equalizer.
    "centred_table" is the earlier four-digit minimax table over d = -16..16.
    """
    dc = dm.design_coeffs
    levels = dc.sopot_levels()
    matrix, values = dc.fir_system(dc.equalizer_target, dc.EQ_FIRST, dc.EQ_LAST)
    long_matrix, long_values = dc.fir_system(dc.equalizer_target, -LONG_EQ_HALF, LONG_EQ_HALF)
    centred_rows, centred_values = dc.projections(
        *dc.fir_system(dc.equalizer_target, *CENTRED_EQ, guard_weight=CENTRED_EQ_GUARD))
    return {"float": dm.designed_filters(False).bweq,
            "table": dm.designed_filters(True).bweq,
            "ls": dc.centred(dc.fit(levels, matrix, values, "ls", False), dc.EQ_FIRST),
            "ls_table": dc.centred(dc.fit(levels, matrix, values, "ls", True), dc.EQ_FIRST),
            "long": dc.fit(levels, long_matrix, long_values, "ls", False),
            "centred_table": dc.fit(levels, centred_rows, centred_values, "minimax", True),
            "centred_ls_table": dc.fit(levels, *dc.fir_system(
                dc.equalizer_target, *CENTRED_EQ, guard_weight=CENTRED_EQ_GUARD), "ls", True)}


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
    return results, errors, farrow, top_case(taps)


def top_case(taps):
    """SNDR of the top-level bandwidth case with plant and estimated parameters.

    Returns the estimator's mean-square parameter error after each length of
    TOP_ESTIMATE, and the SNDR of the two-pass aGSI-Q with tables per
    equalizer: with the parameters estimated over the first length, with the
    plant's parameters, with the plant's parameters and unquantized samples,
    and with the plant's parameters at the peak of case (a).
    """
    table = dm.designed_filters(True)
    errors, estimated = [], None
    for count in TOP_ESTIMATE:
        n, mse, gamma = dm.estimate(count, 7, dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI,
                                    TOP_REF_AMP, TOP_REF_FREQ, table, mu=1.0, zeta=1e-6,
                                    model="bandwidth", bits=dm.ADC_BITS)
        errors.append(mse[-1])
        estimated = gamma if estimated is None else estimated
    plant = (dm.PAPER_ALPHA, dm.PAPER_BETA, dm.PAPER_PHI)
    runs = {"estimated": (TOP_PEAK, dm.ADC_BITS, tuple(estimated.T)),
            "plant": (TOP_PEAK, dm.ADC_BITS, plant),
            "unquantized": (TOP_PEAK, None, plant),
            "case_a_peak": (dm.ten_tone().amps[0] * 10, dm.ADC_BITS, plant)}
    reserved = dm.reserved_mask(TOP_SAMPLES, 7)
    sndr = {}
    for which, (peak, bits, (alpha, beta, phi)) in runs.items():
        y, x = dm.plant(dm.ten_tone(peak), TOP_SAMPLES, dm.PAPER_ALPHA, dm.PAPER_BETA,
                        dm.PAPER_PHI, model="bandwidth", bits=bits)
        for equalizer in ("centred_ls_table", "centred_table", "table"):
            chosen = copy.copy(table)
            chosen.bweq = taps[equalizer]
            out = dm.compensate(y, alpha, beta, phi, reserved, chosen, "two_pass_agsi_q",
                                ITERATIONS, model="bandwidth")
            sndr[(equalizer, which)] = dm.sndr_db(x, out[-1], MARGIN)
            print("top case %-18s %-11s %.2f" % (equalizer, which, sndr[(equalizer, which)]))
    return errors, sndr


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

    bw, eq_errors, farrow, (top_mse, top_sndr) = bandwidth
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
        "bank models the plant exactly. \"Centred table E\" is described below.",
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
             ("centred_table", "minimax, d = %d to %d, table" % CENTRED_EQ)]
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
            max(bw_value["sequential aGSI"] - bw_value["two-pass aGSI"], 0.0)),
        "four digits the two-pass aGSI with tables reaches only %.1f dB, and the" % (
            bw_value["two-pass aGSI, tables, LS table E"]),
        "sequential aGSI with the designed least-squares equalizer %.1f dB." % (
            bw_value["sequential aGSI, LS E"]),
        "Quantization of the least-squares fit to four digits lowers the SNDR that",
        "the equalizer alone allows from %.1f dB to %.1f dB. Its gain above" % (
            eq_errors["ls"][1], eq_errors["ls_table"][1]),
        "0.8 pi also raises the 12-bit quantization noise, with a white-noise gain",
        "of %.2f against %.2f for the minimax design. The equalizer is therefore" % (
            eq_errors["ls"][2], eq_errors["float"][2]),
        "designed and quantized minimax.",
        "",
        "With 12-bit samples ``BWEQ_E`` costs %.1f dB against the long equalizer," % (
            bw_value["two-pass aGSI, tables, long E"] - bw_value["two-pass aGSI, tables"]),
        "with which the sequential aGSI reaches %.1f dB and the two-pass aGSI with" % (
            bw_value["sequential aGSI, long E"]),
        "tables %.1f dB. The model error of the bank" % (
            bw_value["two-pass aGSI, tables, long E"]),
        "shows only with unquantized samples, where the long equalizer gives %.1f dB" % (
            bw_clean["sequential aGSI, long E"]),
        "with the true plant and %.1f dB with the bank's own model as the plant." % (
            bw_clean["sequential aGSI, long E, VDF plant"]),
        "",
        "The span of its window limits the equalizer. The response 1/F(e^jw, 0)",
        "holds the factor 1 - exp(-pi) exp(-j16w), an echo 16 samples late, so",
        "``BWEQ_E`` places its 33 taps at d = %d to %d (X[n-d]). \"Centred table" % (
            dm.design_coeffs.EQ_FIRST, dm.design_coeffs.EQ_LAST),
        "E\" is the earlier four-digit minimax table at d = %d to %d, whose echo tail" % CENTRED_EQ,
        "lies past tap 16. With it the two-pass aGSI with tables reaches %.1f dB in" % (
            bw_value["two-pass aGSI, tables, centred table E"]),
        "the target 1 case and the two-pass aGSI-Q of the datapath %.1f dB, against" % (
            bw_value["two-pass aGSI-Q, tables, centred table E"]),
        "%.1f dB and %.1f dB with ``BWEQ_E``." % (
            bw_value["two-pass aGSI, tables"], bw_value["two-pass aGSI-Q, tables"]),
        "",
    ]

    section += 1
    lines += title("%d. Bandwidth Model, Top-level Case" % section, "=")
    gain_plant = top_sndr[("table", "plant")] - top_sndr[("centred_ls_table", "plant")]
    gain_estimated = (top_sndr[("table", "estimated")]
                      - top_sndr[("centred_ls_table", "estimated")])
    lines += [
        "The top-level test ``top.bandwidth`` runs case (a) with a peak of %.2f at" % TOP_PEAK,
        "Msigma 7, first with the parameters its NLMS estimator reaches in auto mode",
        "and then with the plant's own parameters staged. The double-precision",
        "estimator is run here with the test's settings: MU 1, ZETA 1e-6, 12-bit",
        "reserved samples of amplitude %.1f at REF_FREQ 0x3400_0000. Its mean-square" % (
            TOP_REF_AMP),
        "parameter error is given below after %d and %d samples (make study)." % TOP_ESTIMATE,
        "",
    ]
    lines += rst_table(["Samples", "alpha", "beta", "phi"],
                       [[str(count)] + ["%.1e" % v for v in errors]
                        for count, errors in zip(TOP_ESTIMATE, top_mse)]) + [""]
    lines += [
        "At MU 1 every update fits the latest reserved sample exactly, so the",
        "quantization error of each 12-bit sample passes into the parameters and the",
        "error settles at a floor instead of decaying.",
        "",
        "The next table gives the SNDR in dB of the two-pass aGSI-Q with tables over",
        "%d samples for the least-squares and minimax tables at d = %d to %d and" % (
            (TOP_SAMPLES,) + CENTRED_EQ),
        "for ``BWEQ_E`` (make study). The columns use the parameters estimated over",
        "%d samples, the plant's parameters, the plant's parameters with" % TOP_ESTIMATE[0],
        "unquantized samples, and the plant's parameters at the peak of case (a).",
        "",
    ]
    names = [("centred_ls_table", "least squares, d = %d to %d, table" % CENTRED_EQ),
             ("centred_table", "minimax, d = %d to %d, table" % CENTRED_EQ),
             ("table", "minimax, d = %d to %d, table (BWEQ_E)" % (
                 dm.design_coeffs.EQ_FIRST, dm.design_coeffs.EQ_LAST))]
    columns = ["estimated", "plant", "unquantized", "case_a_peak"]
    lines += rst_table(["Equalizer", "Estimated", "Plant", "Plant, unquantized",
                        "Plant, peak 0.98"],
                       [[text] + ["%.1f" % top_sndr[(name, c)] for c in columns]
                        for name, text in names]) + [""]

    def gain(column, old):
        return top_sndr[("table", column)] - top_sndr[(old, column)]

    def step(column):
        return top_sndr[("centred_table", column)] - top_sndr[("centred_ls_table", column)]

    lines += [
        "With unquantized samples the move from the least-squares to the minimax",
        "table at d = %d to %d gains %.1f dB at any peak. With 12-bit samples it" % (
            CENTRED_EQ + (step("unquantized"),)),
        "gains %.1f dB at the peak of case (a) and only %.1f dB at %.2f. The ten-tone" % (
            step("case_a_peak"), step("plant"), TOP_PEAK),
        "input repeats every 25 samples, so the quantization error is a fixed set of",
        "tones, and the part of it that each equalizer passes changes with the peak.",
        "With the estimated parameters the step shrinks further to %.1f dB, because" % (
            step("estimated")),
        "the parameter error then sets the floor. The figure of %.1f dB of the" % (
            step("case_a_peak")),
        "bandwidth table in section %d therefore does not carry over to" % (section - 1),
        "``top.bandwidth`` in auto mode. ``BWEQ_E``",
        "gains %.1f dB over the centred minimax table with the plant's parameters and" % (
            gain("plant", "centred_table")),
        "%.1f dB with the estimated ones in this case. ``top.bandwidth`` checks the" % (
            gain("estimated", "centred_table")),
        "compensation with the plant's parameters against %.1f dB, 1 dB below the" % (
            top_sndr[("table", "plant")] - 1.0),
        "figure of ``BWEQ_E`` in the second column.",
        "",
    ]
    with open(DOC_PATH, "w") as f:
        f.write("\n".join(lines).rstrip() + "\n")


if __name__ == "__main__":
    sys.exit(main())
