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

    estimator = target2()
    print("target 2 mean MSE alpha %.2e beta %.2e phi %.2e, below 1e-6 from sample %s"
          % (tuple(estimator[0]) + (estimator[1],)))

    print("study time %.0f s" % (time.time() - start))
    if not args.no_write:
        write_doc(results, lowpass, spurs, estimator)
    return 0


def gap(results, key, bits, msigma, label):
    return results[(key, bits, msigma, "sequential aGSI")][-1] - results[(key, bits, msigma, label)][-1]


def write_doc(results, lowpass, spurs, estimator):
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
    with open(DOC_PATH, "w") as f:
        f.write("\n".join(lines).rstrip() + "\n")


if __name__ == "__main__":
    sys.exit(main())
