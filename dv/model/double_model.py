# =============================================================================
# double_model.py : double-precision model of the calibration method
# =============================================================================
"""Floating-point model of the method of Tsui and Chan, "A Novel Iterative
Structure for Online Calibration of M-Channel Time-Interleaved ADCs".

Plant, compensation (sequential GSI and aGSI, RI, pure Jacobi and the
two-pass block-parallel form of the datapath) and the NLMS and LMS
estimators. Filters are the designed taps before quantization unless
quantized=True is asked for.
"""

import functools
import os
import sys

import numpy as np
from scipy import sparse
from scipy.sparse.linalg import spsolve_triangular

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
for _path in (HERE, os.path.join(ROOT, "scripts")):
    if _path not in sys.path:
        sys.path.insert(0, _path)

import coeff_table  # noqa: E402
import design_coeffs  # noqa: E402

LANES = 16
ADC_BITS = 12
VDF_HALF = design_coeffs.VDF_HALF
LPF_HALF = design_coeffs.LPF_HALF

# Test vectors of the paper, section VI-A (four channels, repeated to sixteen)
PAPER_ALPHA = np.tile([-0.03, 0.05, -0.08, -0.02], 4)
PAPER_BETA = np.tile([0.05, -0.04, 0.02, -0.09], 4)
PAPER_PHI = np.tile([0.01, -0.05, 0.04, -0.03], 4)


# -----------------------------------------------------------------------------
# Filters
# -----------------------------------------------------------------------------
class Filters:
    """Fixed filter taps as floats, index d + half.

    The equalizer table spans d = BWEQ_E_FIRST..BWEQ_E_LAST and is padded
    with zeros to a centred filter.
    """

    def __init__(self, tables):
        self.vdf = {"timing": np.array([tables["VDF_T_C%d" % o] for o in (1, 2, 3)]),
                    "bandwidth": np.array([tables["VDF_B_C%d" % o] for o in (1, 2, 3)])}
        self.lpf_w = np.asarray(tables["LPF_W"], dtype=float)
        self.lpf_q = np.asarray(tables["LPF_Q"], dtype=float)
        first = tables.get("BWEQ_E_FIRST", design_coeffs.EQ_FIRST)
        self.bweq = design_coeffs.centred(np.asarray(tables["BWEQ_E"], dtype=float), first)
        self.estimator = np.array([tables["EST_B_C%d" % o] for o in range(4)], dtype=float)

    def h0(self, model, phi):
        """Centre tap h(0, phi) = 1 + sum_l c_l[0] phi^l."""
        c = self.vdf[model][:, VDF_HALF]
        phi = np.asarray(phi, dtype=float)
        return 1.0 + c[0] * phi + c[1] * phi ** 2 + c[2] * phi ** 3

    def taps(self, model, phi):
        """Full VDF impulse responses, one row per phi."""
        phi = np.atleast_1d(np.asarray(phi, dtype=float))
        h = np.zeros((len(phi), 2 * VDF_HALF + 1))
        h[:, VDF_HALF] = 1.0
        for order in range(3):
            h += np.outer(phi ** (order + 1), self.vdf[model][order])
        return h


@functools.lru_cache(maxsize=None)
def designed_filters(quantized=False, stop_weight=design_coeffs.LPF_STOP_WEIGHT):
    """Designed filters before quantization, or the committed tables."""
    if quantized:
        scale = float(1 << coeff_table.COEF_FRAC)
        tables = {name: np.array(getattr(coeff_table, name)) / scale
                  for name in design_coeffs.TABLE_ORDER}
        tables["BWEQ_E_FIRST"] = coeff_table.BWEQ_E_FIRST
        return Filters(tables)
    return Filters(design_coeffs.design(quantized=False, stop_weight=stop_weight))


# -----------------------------------------------------------------------------
# Plant
# -----------------------------------------------------------------------------
class Multitone:
    """Analytic input sum_i a_i cos(w_i t + p_i), t in sample periods."""

    def __init__(self, freqs, amps, phases=None):
        self.freqs = np.asarray(freqs, dtype=float)
        self.amps = np.broadcast_to(np.asarray(amps, dtype=float), self.freqs.shape)
        self.phases = (np.zeros_like(self.freqs) if phases is None
                       else np.asarray(phases, dtype=float))

    def at(self, t):
        t = np.asarray(t, dtype=float)
        return np.sum(self.amps[:, None] * np.cos(np.outer(self.freqs, t) + self.phases[:, None]),
                      axis=0)

    def filtered(self, n, response):
        """Samples at n of the input through a response(w), one per sample."""
        out = np.zeros(len(n))
        for w, a, p in zip(self.freqs, self.amps, self.phases):
            h = response(w)
            out += a * np.abs(h) * np.cos(w * n + p + np.angle(h))
        return out


def ten_tone(peak=0.98):
    """The paper's ten-tone input, w_i = 2 i pi / 25, scaled to the given peak.

    The default peak keeps alpha + (1 + beta) x of the paper's vectors inside
    the 12-bit code range, so the test input never clips.
    """
    freqs = 2.0 * np.pi * np.arange(1, 11) / 25.0
    return Multitone(freqs, peak / 10.0)


def adc_quantize(y, bits=ADC_BITS):
    full = 1 << (bits - 1)
    code = np.clip(np.round(y * full), -full, full - 1)
    return code / full


def plant(signal, count, alpha, beta, phi, model="timing", bits=None, response=None):
    """Sixteen sub-ADC outputs y[n] and the ideal samples x[n], n = 0..count-1.

    Sub-ADC k = n mod 16 samples at (n - phi_k) T in the timing model, or
    through F(e^jw, phi_k) of the bandwidth model, then applies offset and
    gain: y = alpha_k + (1 + beta_k) * sample. A response(w, phi) given
    replaces F.
    """
    n = np.arange(count)
    lane = n % LANES
    x = signal.at(n)
    sampled = np.zeros(count)
    response = response or design_coeffs.bandwidth_response
    for k in range(LANES):
        sel = lane == k
        if model == "timing":
            sampled[sel] = signal.at(n[sel] - phi[k])
        else:
            sampled[sel] = signal.filtered(n[sel], lambda w, p=phi[k]: response(w, p))
    y = alpha[lane] + (1.0 + beta[lane]) * sampled
    if bits:
        y = adc_quantize(y, bits)
    return y, x


def reserved_mask(count, msigma, first=0):
    n = np.arange(count)
    return (n >= first) & ((n - first) % msigma == 0)


def og_correct(y, alpha, beta, reserved):
    """Offset and gain removed, reserved instants zeroed (paper eq. 10)."""
    lane = np.arange(len(y)) % LANES
    x0 = (y - alpha[lane]) / (1.0 + beta[lane])
    x0[reserved] = 0.0
    return x0


# -----------------------------------------------------------------------------
# Square system (paper eq. 33 and 34)
# -----------------------------------------------------------------------------
def system_matrix(phi, reserved, filters, model="timing"):
    """A~ with VDF rows at observed and high-pass rows at reserved instants.

    Row n holds h_n[d] at column n - d, so (A~ x)[n] = sum_d h_n[d] x[n-d].
    """
    count = len(reserved)
    n = np.arange(count)
    h = filters.taps(model, phi)
    rows, cols, vals = [], [], []

    observed = n[~reserved]
    for i, d in enumerate(range(-VDF_HALF, VDF_HALF + 1)):
        col = observed - d
        ok = (col >= 0) & (col < count)
        rows.append(observed[ok])
        cols.append(col[ok])
        vals.append(h[observed[ok] % LANES, i])

    high = -filters.lpf_w.copy()
    high[LPF_HALF] += 1.0
    res = n[reserved]
    for i, d in enumerate(range(-LPF_HALF, LPF_HALF + 1)):
        col = res - d
        ok = (col >= 0) & (col < count)
        rows.append(res[ok])
        cols.append(col[ok])
        vals.append(np.full(ok.sum(), high[i]))

    return sparse.csr_matrix((np.concatenate(vals), (np.concatenate(rows), np.concatenate(cols))),
                             shape=(count, count))


def lowpass(x, filters):
    return np.convolve(x, filters.lpf_w, mode="same")


# -----------------------------------------------------------------------------
# Iterations; each returns the iterates x(0) .. x(iterations)
# -----------------------------------------------------------------------------
def sequential(matrix, y, reserved, filters, iterations, accelerated=False):
    """Sequential GSI (paper eq. 36 to 38), or aGSI (eq. 39 and 40)."""
    lower = sparse.tril(matrix, format="csr")
    upper = sparse.triu(matrix, k=1, format="csr")
    x = y.copy()
    out = [x]
    for _ in range(iterations):
        prior = x
        if accelerated:
            prior = x.copy()
            prior[reserved] = lowpass(x, filters)[reserved]
        x = spsolve_triangular(lower, y - upper @ prior, lower=True)
        out.append(x)
    return out


def jacobi(matrix, y, iterations):
    """Pure Jacobi sweep: every row from the previous iterate."""
    diag = matrix.diagonal()
    rest = matrix - sparse.diags(diag)
    x = y.copy()
    out = [x]
    for _ in range(iterations):
        x = (y - rest @ x) / diag
        out.append(x)
    return out


def richardson(matrix, y, iterations):
    """RI on the square system (paper eq. 6 with A~)."""
    x = y.copy()
    out = [x]
    for _ in range(iterations):
        x = x + y - matrix @ x
        out.append(x)
    return out


def two_pass(y, phi, reserved, filters, iterations, accelerated=False, model="timing",
             correction="w"):
    """Block-parallel stage of the datapath, repeated.

    Pass 1 rebuilds every reserved sample from the previous iterate. In aGSI
    form it adds, for each reserved sample j before n in the window,
    c[n-j] * (Rg[j] - x[j]) with c = LPF_W (correction "w", the prefilter
    W~x of the paper's eq. 39 and 40) or c = LPF_Q (correction "q", which
    uses the Pass 1 value of the earlier reserved sample itself).
    Pass 2 runs the VDF rows of the observed samples over the previous
    iterate with the reserved samples replaced by their Pass 1 values.
    """
    count = len(y)
    lane = np.arange(count) % LANES
    hinv = 1.0 / filters.h0(model, phi)
    vdf = filters.vdf[model].copy()
    vdf[:, VDF_HALF] = 0.0
    causal = (filters.lpf_w if correction == "w" else filters.lpf_q).copy()
    causal[:LPF_HALF + 1] = 0.0  # d = 1..51 only
    x = y.copy()
    out = [x]
    for _ in range(iterations):
        rebuilt = np.convolve(x, filters.lpf_q, mode="same")
        if accelerated:
            step = np.where(reserved, rebuilt - x, 0.0)
            rebuilt = rebuilt + np.convolve(step, causal, mode="same")
        xr = np.where(reserved, rebuilt, x)
        new = hinv[lane] * y
        for order in range(3):
            v = np.convolve(xr, vdf[order], mode="same")
            new -= hinv[lane] * phi[lane] ** (order + 1) * v
        x = np.where(reserved, rebuilt, new)
        out.append(x)
    return out


METHODS = ("gsi", "agsi", "two_pass_gsi", "two_pass_agsi", "two_pass_agsi_q", "jacobi", "ri")


def compensate(y, alpha, beta, phi, reserved, filters, method, iterations, model="timing"):
    """Offset and gain correction then the chosen iteration.

    Returns the iterates; in the bandwidth model each is equalized by BWEQ_E.
    """
    y0 = og_correct(y, alpha, beta, reserved)
    if method.startswith("two_pass"):
        out = two_pass(y0, phi, reserved, filters, iterations, method != "two_pass_gsi", model,
                       "q" if method == "two_pass_agsi_q" else "w")
    else:
        matrix = system_matrix(phi, reserved, filters, model)
        if method in ("gsi", "agsi"):
            out = sequential(matrix, y0, reserved, filters, iterations, method == "agsi")
        elif method == "jacobi":
            out = jacobi(matrix, y0, iterations)
        elif method == "ri":
            out = richardson(matrix, y0, iterations)
        else:
            raise ValueError(method)
    if model == "bandwidth":
        out = [np.convolve(x, filters.bweq, mode="same") for x in out]
    return out


# -----------------------------------------------------------------------------
# Measures
# -----------------------------------------------------------------------------
def sndr_db(x, estimate, margin=1024):
    """SNDR of the paper's eq. 43 over n = margin .. N-margin-1."""
    sl = slice(margin, len(x) - margin)
    err = np.sum((x[sl] - estimate[sl]) ** 2)
    return 10.0 * np.log10(np.sum(x[sl] ** 2) / max(err, 1e-300))


def spectrum_dbfs(signal):
    """Blackman-Harris windowed amplitude spectrum in dBFS (sine of peak 1 is 0 dBFS)."""
    from scipy.signal import windows
    window = windows.blackmanharris(len(signal), sym=False)
    amp = 2.0 * np.abs(np.fft.rfft(signal * window)) / np.sum(window)
    return 20.0 * np.log10(np.maximum(amp, 1e-20))


def interleave_spur(signal, tone_freqs, lanes=LANES, guard=4):
    """Largest spur at k fs/lanes and k fs/lanes +- f_in, in dBFS, and its bin.

    The peak is taken within +-guard bins of each image (the window's main
    lobe); images that fall within that distance of an input tone are skipped.
    """
    spec = spectrum_dbfs(signal)
    count = len(signal)
    tones = np.asarray(tone_freqs) / (2.0 * np.pi)
    images = [k / lanes for k in range(1, lanes)]
    for f in tones:
        images += [k / lanes + s * f for k in range(lanes) for s in (1, -1)]
    worst, where = -np.inf, 0
    for f in images:
        f = abs(((f + 0.5) % 1.0) - 0.5)
        if np.min(np.abs(tones - f)) * count <= 2 * guard:
            continue
        b = int(round(f * count))
        lo, hi = max(b - guard, 0), min(b + guard + 1, len(spec))
        peak = lo + int(np.argmax(spec[lo:hi]))
        if spec[peak] > worst:
            worst, where = spec[peak], peak
    return worst, where


def interleave_spur_dbfs(signal, tone_freqs, lanes=LANES, guard=4):
    """Largest spur of interleave_spur in dBFS."""
    return interleave_spur(signal, tone_freqs, lanes, guard)[0]


# -----------------------------------------------------------------------------
# Estimator (paper eq. 12, 16, 17, 21 with the sign of e = sigma - sigma_hat)
# -----------------------------------------------------------------------------
def subfilter_gains(filters, freq, model="timing"):
    """G_l at the reference frequency, l = 0..3, nominal response included."""
    if model == "bandwidth":
        d = np.arange(-design_coeffs.EST_HALF, design_coeffs.EST_HALF + 1)
        return filters.estimator @ np.exp(-1j * freq * d)
    d = np.arange(-VDF_HALF, VDF_HALF + 1)
    return np.concatenate([[1.0], filters.vdf[model] @ np.exp(-1j * freq * d)])


def regressor(gains, amp, theta, gamma):
    """Model value sigma_hat and gradient g = [1, P, (1+beta) dP]."""
    alpha, beta, phi = gamma
    u = amp * np.real(gains * np.exp(1j * theta))
    powers = phi ** np.arange(4)
    p = np.dot(u, powers)
    dp = u[1] + 2.0 * u[2] * phi + 3.0 * u[3] * phi ** 2
    return alpha + (1.0 + beta) * p, np.array([1.0, p, (1.0 + beta) * dp])


def update(gamma, sigma, gains, amp, theta, mu, zeta=1e-6, lms=False):
    """One NLMS (eq. 21) or LMS (eq. 17) step with e = sigma - sigma_hat."""
    sigma_hat, g = regressor(gains, amp, theta, gamma)
    e = sigma - sigma_hat
    if lms:
        return gamma + mu * e * g, e
    return gamma + mu * e * g / (zeta + np.dot(g, g)), e


def reference_samples(count, msigma, alpha, beta, phi, amp, freq, phase=0.0,
                      model="timing", bits=None):
    """Reserved instants, their sub-ADC, reference phase and sampled value."""
    n = np.arange(0, count, msigma)
    lane = n % LANES
    theta = freq * n + phase
    if model == "timing":
        clean = amp * np.cos(theta - freq * phi[lane])
    else:
        h = design_coeffs.bandwidth_response(freq, phi[lane])
        clean = amp * np.abs(h) * np.cos(theta + np.angle(h))
    sigma = alpha[lane] + (1.0 + beta[lane]) * clean
    if bits:
        sigma = adc_quantize(sigma, bits)
    return n, lane, theta, sigma


def estimate(count, msigma, alpha, beta, phi, amp, freq, filters, mu=1.0, zeta=1e-6,
             lms=False, model="timing", bits=None, phase=0.0):
    """Run the estimator over count samples from zero parameters.

    Returns the reserved instants and the squared parameter error after each
    update, averaged over the sixteen sub-ADCs, one column each for alpha,
    beta and phi (paper eq. 46 for one trial).
    """
    truth = np.stack([alpha, beta, phi], axis=1)
    gamma = np.zeros((LANES, 3))
    gains = subfilter_gains(filters, freq, model)
    n, lane, theta, sigma = reference_samples(count, msigma, alpha, beta, phi, amp, freq,
                                              phase, model, bits)
    mse = np.zeros((len(n), 3))
    sq = (gamma - truth) ** 2
    for i in range(len(n)):
        k = lane[i]
        gamma[k], _ = update(gamma[k], sigma[i], gains, amp, theta[i], mu, zeta, lms)
        sq[k] = (gamma[k] - truth[k]) ** 2
        mse[i] = sq.mean(axis=0)
    return n, mse, gamma
