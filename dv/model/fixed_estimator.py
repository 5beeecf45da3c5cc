# =============================================================================
# fixed_estimator.py : guard, Farrow reference terms and NLMS loop
# =============================================================================
"""mk_guard, mk_farrow_est and mk_nlms at slot level.

Each reserved sample (slot) is followed from the cycle T0 in which its block
leaves mk_ingest. State reads happen in the cycle the specification names and
see every write made at the end of an earlier cycle, so the one-update-old
regressor at Msigma 7 follows from the schedule, not from a rule of its own.
"""

from collections import deque

from . import coeff_table as tables
from .fixed_signal import ALPHA_LIMIT, BETA_LIMIT, PHI_LIMIT, cos_t, idx, rnd, sin_t

MODE_AUTO = 0
G_HOLD = 272
HISTORY = 15
LOAD_SWEEP = 17

# Slot schedule relative to T0
NORM_READ = 3
LOOP_READ = 9
BUSY_LAST = 15
WRITE_BACK = 15
PHI2_WRITE = 17
PHI3_WRITE = 19
COUNT_REJECT = 1
COUNT_BUSY = 10
COUNT_UPDATE = 16
CANCEL_FIRST = -13
CANCEL_LAST = 15

# Load sweep relative to L, two sub-ADCs a cycle
SWEEP_PHI2 = 3
SWEEP_PHI3 = 5
SWEEP_WIDTH = 2

SEED = [(2 ** 19 + 257 + 2 * j) // (514 + 4 * j) for j in range(128)]

# round(pi * 2^13), residual phase to an angle of LSB 2^-24 rad
RESIDUAL_RADIANS = 25736

TIMING_TAPS = [tables.VDF_T_C1, tables.VDF_T_C2, tables.VDF_T_C3]
BANDWIDTH_TAPS = [tables.EST_B_C0, tables.EST_B_C1, tables.EST_B_C2, tables.EST_B_C3]


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
def clamp(value, limit):
    return min(max(value, -limit), limit)


def sat_value(value, width):
    high = (1 << (width - 1)) - 1
    if value > high:
        return high
    if value < -high - 1:
        return -high - 1
    return value


def corrected_phasor(phase):
    """cf and sf of a 32-bit tap phase, table value and first-order residual."""
    index = idx(phase)
    residual = phase & 0xFFFFF
    if residual >= 1 << 19:
        residual -= 1 << 20
    angle = rnd(residual * RESIDUAL_RADIANS, 20)
    cosine = cos_t(index)
    sine = sin_t(index)
    return cosine - rnd(sine * angle, 24), sine + rnd(cosine * angle, 24)


def subfilter_response(taps, freq):
    """GR and GI of one subfilter at phase step freq."""
    half = len(taps) // 2
    real = 0
    imag = 0
    for position, tap in enumerate(taps):
        d = position - half
        cosine, sine = corrected_phasor((-d * freq) % (1 << 32))
        real += tap * cosine
        imag += tap * sine
    return sat_value(rnd(real, 19), 22), sat_value(rnd(imag, 19), 22)


def responses(freq, model):
    """[(GR_l, GI_l)] for l = 0..3."""
    if model == 0:
        return [(1 << 18, 0)] + [subfilter_response(taps, freq) for taps in TIMING_TAPS]
    return [subfilter_response(taps, freq) for taps in BANDWIDTH_TAPS]


def reference_terms(gains, amplitude, phase):
    index = idx(phase)
    ac = rnd(amplitude * cos_t(index), 13)
    as_ = rnd(amplitude * sin_t(index), 13)
    return [sat_value(rnd(gr * ac - gi * as_, 18), 23) for gr, gi in gains]


def model_sum(u, phi, phi2, phi3):
    return u[0] + rnd(u[1] * phi + u[2] * phi2 + u[3] * phi3, 22)


def round_by(value, shift):
    """rnd(value, shift) with rnd(value, 0) = value."""
    return value if shift == 0 else rnd(value, shift)


def reciprocal_seed(den):
    """E, x0 and the Newton-Raphson correction z of the reciprocal of den."""
    exponent = den.bit_length() - 31
    if not 0 <= exponent <= 5:
        raise ValueError(f"normalization denominator out of range: {den}")
    scaled = den >> (exponent + 10)
    seed = SEED[(scaled >> 13) % 128]
    return exponent, seed, rnd((1 << 30) - scaled * seed, 12)


def normalization(u, beta, phi, phi2, phi3, mu, zeta, lms):
    """Step factors n_a, n_b, n_p from the state read in T0+3."""
    k2 = rnd(((1 << 22) + beta) * phi, 21)
    k3 = rnd(3 * ((1 << 22) + beta) * phi2, 22)
    p = model_sum(u, phi, phi2, phi3)
    g3 = u[1] + rnd(u[1] * beta + u[2] * k2 + u[3] * k3, 22)
    den = rnd((1 << 40) + zeta * (1 << 10) + p * p + g3 * g3, 10)
    pm = rnd(p * mu, 18)
    gm = rnd(g3 * mu, 18)
    if lms:
        return 4 * mu, sat_value(pm, 22), sat_value(gm, 22)
    exponent, seed, correction = reciprocal_seed(den)
    scale = seed * ((1 << 18) + correction)
    return (rnd(round_by(mu, exponent) * scale, 26),
            sat_value(rnd(round_by(pm, exponent) * scale, 28), 22),
            sat_value(rnd(round_by(gm, exponent) * scale, 28), 22))


def loop_update(u, code, alpha, beta, phi, phi2, phi3, steps):
    """New alpha, beta, phi and the clamp flag from the state read in T0+9."""
    p = model_sum(u, phi, phi2, phi3)
    q = rnd(((1 << 22) + beta) * p, 22)
    error = code * (1 << 11) - alpha - 4 * q
    error = sat_value(error, 24)
    sums = [alpha + rnd(error * steps[0], 18),
            beta + rnd(error * steps[1], 18),
            phi + rnd(error * steps[2], 18)]
    limits = (ALPHA_LIMIT, BETA_LIMIT, PHI_LIMIT)
    new = [clamp(value, limit) for value, limit in zip(sums, limits)]
    return new, new != sums, error


# -----------------------------------------------------------------------------
# Estimator
# -----------------------------------------------------------------------------
class Estimator:
    def __init__(self):
        self.state = [[0] * 16, [0] * 16, [0] * 16]
        self.phi2 = [0] * 16
        self.phi3 = [0] * 16
        self.pass_start = None
        self.pass_key = None
        self.gains = None
        self.loads = []
        self.busy_until = [-1] * 16
        self.slots = deque()
        self.ovr_history = deque([0] * HISTORY, maxlen=HISTORY)
        self.writes = {}
        self.increments = {}
        self.sweep_id = 0
        self.guard = None
        self.tested = []

    # Status in a cycle
    def busy(self, cycle):
        held = self.pass_start is not None and cycle < self.pass_start + G_HOLD
        sweeping = any(load + 1 <= cycle <= load + LOAD_SWEEP for load in self.loads)
        return held or sweeping

    def acquiring(self, cycle):
        return False

    def cancelled(self, t0):
        return any(t0 + CANCEL_FIRST <= load <= t0 + CANCEL_LAST for load in self.loads)

    def add(self, cycle, name, count=1):
        counts = self.increments.setdefault(cycle, {})
        counts[name] = counts.get(name, 0) + count

    def schedule(self, cycle, action):
        self.writes.setdefault(cycle, []).append(action)

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def start_pass(self, cycle, cfg):
        """Farrow pass start, decided before anything reads the status."""
        key = (cfg["ref_freq"], cfg["model"])
        if self.pass_start is None or key != self.pass_key:
            self.pass_start = cycle
            self.pass_key = key
            self.gains = responses(*key)

    def step(self, cycle, cfg, export, load):
        """Advance to the end of the cycle; export is the block leaving mk_ingest."""
        self.start_pass(cycle, cfg)
        events = []
        if export is not None:
            events = self.qualify(cycle, cfg, export)

        for slot in self.slots:
            if slot["t0"] + NORM_READ != cycle:
                continue
            k = slot["lane"]
            slot["steps"] = normalization(slot["u"], self.state[1][k], self.state[2][k],
                                          self.phi2[k], self.phi3[k], slot["mu"],
                                          slot["zeta"], slot["lms"])

        while self.slots and self.slots[0]["t0"] + LOOP_READ == cycle:
            self.loop_read(cycle, self.slots.popleft())

        # Residual test of mk_guard, ahead of the write-backs of this cycle
        if self.guard is not None:
            loads = self.loads + ([cycle] if load is not None else [])
            self.tested = self.guard.residual_test(cycle, cfg, loads)

        # End of cycle writes, the load last because it follows write-backs. A
        # load in T0+15 still cancels that slot's write-back (section 5.3).
        if load is not None:
            self.loads.append(cycle)
        for action in self.writes.pop(cycle, []):
            action()
        if load is not None:
            self.apply_load(cycle, load)

        counts = self.increments.pop(cycle, {})
        if self.loads and self.loads[0] < cycle - 40:
            self.loads = [old for old in self.loads if old >= cycle - 40]
        return {"increments": counts, "irq": irq_events(counts), "guard_events": events}

    def qualify(self, t0, cfg, export):
        """Guard qualification of the slots of the block leaving mk_ingest."""
        depth = cfg["guard_ctrl"] & 0xF
        history = 0
        for back in range(depth):
            history |= self.ovr_history[HISTORY - 1 - back]
        held = t0 < self.pass_start + G_HOLD
        rejected = False
        for slot in export["slots"]:
            k = slot["lane"]
            # Dropped before qualification under a reference configuration error
            if slot["ref_error"]:
                continue
            if not export["valid"]:
                self.add(t0 + COUNT_REJECT, "rej_invalid")
                rejected = True
                continue
            if slot["ovr"] or slot["ovr_prev"] or (history >> k) & 1:
                self.add(t0 + COUNT_REJECT, "rej_ovr")
                rejected = True
                continue
            if cfg["mode"] != MODE_AUTO or held:
                continue
            self.slots.append({
                "t0": t0, "lane": k, "code": slot["code"],
                "u": reference_terms(self.gains, cfg["trim_amp"], slot["phase"]),
                "mu": cfg["mu"] >> (self.guard.backoff if self.guard else 0),
                "zeta": cfg["zeta"], "lms": cfg["est_lms"],
            })
        self.ovr_history.append(export["ovr"] if export["valid"] else 0)
        return [(t0 - 2, 1)] if rejected else []

    def loop_read(self, cycle, slot):
        k = slot["lane"]
        t0 = slot["t0"]
        if self.busy_until[k] >= cycle:
            self.add(t0 + COUNT_BUSY, "busy_skip")
            return
        self.busy_until[k] = t0 + BUSY_LAST
        new, clamped, error = loop_update(slot["u"], slot["code"], self.state[0][k],
                                          self.state[1][k], self.state[2][k], self.phi2[k],
                                          self.phi3[k], slot["steps"])
        phi2 = rnd(new[2] * new[2], 22)
        phi3 = rnd(phi2 * new[2], 22)
        test = {"t0": t0, "lane": k, "ae": abs(error), "outlier": False}
        if self.guard is not None:
            self.guard.enqueue(t0, test)

        def write_back():
            if self.cancelled(t0) or test["outlier"]:
                return
            for field in range(3):
                self.state[field][k] = new[field]
            self.add(t0 + COUNT_UPDATE, "update")
            if clamped:
                self.add(t0 + COUNT_UPDATE, "clamp")

        def write_phi2():
            if not self.cancelled(t0) and not test["outlier"]:
                self.phi2[k] = phi2

        def write_phi3():
            if not self.cancelled(t0) and not test["outlier"]:
                self.phi3[k] = phi3

        self.schedule(t0 + WRITE_BACK, write_back)
        self.schedule(t0 + PHI2_WRITE, write_phi2)
        self.schedule(t0 + PHI3_WRITE, write_phi3)

    def apply_load(self, cycle, load):
        limits = (ALPHA_LIMIT, BETA_LIMIT, PHI_LIMIT)
        self.state = [[clamp(value, limit) for value in values]
                      for values, limit in zip(load, limits)]
        phi = list(self.state[2])

        # A later load abandons the writes of this sweep
        self.sweep_id += 1
        sweep = self.sweep_id

        for j in range(16):
            square = rnd(phi[j] * phi[j], 22)

            def write_phi2(j=j, square=square):
                if self.sweep_id == sweep:
                    self.phi2[j] = square

            def write_phi3(j=j, square=square):
                if self.sweep_id == sweep:
                    self.phi3[j] = rnd(square * phi[j], 22)

            self.schedule(cycle + SWEEP_PHI2 + j // SWEEP_WIDTH, write_phi2)
            self.schedule(cycle + SWEEP_PHI3 + j // SWEEP_WIDTH, write_phi3)


def irq_events(counts):
    bits = 0
    if counts.get("rej_ovr") or counts.get("rej_invalid") or counts.get("rej_outlier"):
        bits |= 1 << 1
    if counts.get("clamp"):
        bits |= 1 << 2
    if counts.get("busy_skip"):
        bits |= 1 << 6
    return bits
