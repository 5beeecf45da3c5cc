# =============================================================================
# fixed_bank.py : mk_pbank commits, derived terms and banks
# =============================================================================

import numpy as np

from . import coeff_table as tables
from .fixed_signal import (ALPHA_LIMIT, BANK_HOLDOFF, BETA_LIMIT, PHI_LIMIT,
                           VDF_HALF, rnd, sat_value)

MODE_AUTO = 0
MODE_FREEZE = 1
MODE_MANUAL = 2
MODE_OFF = 3

COMMIT_ITEMS = 32
ITEM_ENTRY = 2
ITEM_WRITE = 29
FLIP_OFFSET = 61
MIN_INTERVAL = 128
TIMER_MASK = (1 << 20) - 1

DERIVED_FIELDS = ("g", "o", "hinv", "hp1", "hp2", "hp3")

CENTRE_TAPS = {
    0: [tables.VDF_T_C1[VDF_HALF], tables.VDF_T_C2[VDF_HALF], tables.VDF_T_C3[VDF_HALF]],
    1: [tables.VDF_B_C1[VDF_HALF], tables.VDF_B_C2[VDF_HALF], tables.VDF_B_C3[VDF_HALF]],
}


# -----------------------------------------------------------------------------
# Commit arithmetic
# -----------------------------------------------------------------------------
def div(numerator, denominator):
    """Restoring divider quotient, exact for its stated input range."""
    if not (1 << 21) <= denominator < (1 << 23) or not 0 <= numerator < 2 * denominator:
        raise ValueError(f"divider input out of range: {numerator} / {denominator}")
    return (numerator << 19) // denominator


def clamp(value, limit):
    return min(max(value, -limit), limit)


def mean_terms(beta, phi, model, cm_remove):
    bm = (sum(beta) >> 4) if cm_remove else 0
    pm = (sum(phi) >> 4) if cm_remove and model == 0 else 0
    return bm, pm


def derive_entry(alpha, beta, phi, bm, pm, model):
    """Derived terms of one sub-ADC from its clamped snapshot."""
    g = (div((1 << 22) + bm, (1 << 22) + beta) + 1) >> 1
    o = rnd(-alpha * g, 11) + (1 << 12)
    q1 = phi - pm
    q2 = rnd(q1 * q1, 22)
    q3 = rnd(q2 * q1, 22)
    k1, k2, k3 = CENTRE_TAPS[model]
    h = (1 << 22) + rnd(k1 * q1, 20) + rnd(k2 * q2, 20) + rnd(k3 * q3, 20)
    hinv = (div(1 << 22, h) + 1) >> 1
    return {
        "g": g,
        "o": o,
        "hinv": hinv,
        "hp1": sat_value(rnd(hinv * q1, 18), 20),
        "hp2": sat_value(rnd(hinv * q2, 18), 17),
        "hp3": sat_value(rnd(hinv * q3, 18), 14),
    }


def derive_bank(alpha, beta, phi, model, cm_remove):
    bm, pm = mean_terms(beta, phi, model, cm_remove)
    entries = [derive_entry(alpha[k], beta[k], phi[k], bm, pm, model) for k in range(16)]
    return {name: [entry[name] for entry in entries] for name in DERIVED_FIELDS}


# -----------------------------------------------------------------------------
# Bank state
# -----------------------------------------------------------------------------
class Bank:
    def __init__(self):
        self.alpha = [0] * 16
        self.beta = [0] * 16
        self.phi = [0] * 16
        self.derived = derive_bank(self.alpha, self.beta, self.phi, 0, 0)
        self.model = 0
        self.frozen = None

    def arrays(self):
        """Derived terms as read by the signal path, cached while unchanged."""
        if self.frozen is None:
            self.frozen = {name: np.array(self.derived[name], np.int64)
                           for name in DERIVED_FIELDS}
            self.frozen["model"] = self.model
        return self.frozen


class ParameterBank:
    def __init__(self):
        self.banks = [Bank(), Bank()]
        self.active = 0
        self.pending = False
        self.holdoff = 0
        self.timer = 0
        self.commit = None
        self.version = 0

    # Outputs in this cycle
    def active_model(self):
        return self.banks[self.active].model

    def active_snapshot(self):
        bank = self.banks[self.active]
        return bank.alpha, bank.beta, bank.phi

    def busy(self, cycle):
        return self.commit is not None and cycle > self.commit["start"]

    def commit_pending(self, cycle):
        return self.pending or self.busy(cycle)

    def read(self, bank, sub_adc, word):
        entry = self.banks[bank]
        if word == 0:
            return entry.alpha[sub_adc], 24
        if word == 1:
            return entry.beta[sub_adc], 24
        if word == 2:
            return entry.phi[sub_adc], 24
        return entry.derived["g"][sub_adc], 20

    def read_derived(self, sub_adc, word):
        derived = self.banks[self.active].derived
        if word == 0:
            return derived["o"][sub_adc], 30
        if word == 1:
            return derived["hinv"][sub_adc], 20
        if word == 2:
            return derived["hp1"][sub_adc], 20
        # hp3 is the upper field, so its sign fills bit 31
        hp2 = derived["hp2"][sub_adc] & ((1 << 17) - 1)
        hp3 = derived["hp3"][sub_adc] & ((1 << 15) - 1)
        return hp2 | (hp3 << 17), 32

    # -------------------------------------------------------------------------
    # One cycle; returns the manual load and whether the bank flips at its end
    # -------------------------------------------------------------------------
    def step(self, cycle, cfg, cmd_commit, est_state, rollback=None):
        mode = cfg["mode"]
        interval = max(cfg["commit_interval"], MIN_INTERVAL)
        busy = self.busy(cycle)

        start = self.pending and not busy and self.holdoff == 0 and rollback is None
        last_model = self.commit["model"] if busy else self.active_model()
        timer_request = mode == MODE_AUTO and self.timer + 1 >= interval
        model_request = cfg["model"] != last_model and not start
        request = timer_request or cmd_commit or model_request or rollback is not None

        load = None
        flip = False
        if rollback is not None:
            load = tuple(list(values) for values in rollback)
            if self.commit is not None:
                flip = self.advance_commit(cycle)
        elif start:
            load = self.start_commit(cycle, cfg, est_state)
        elif self.commit is not None:
            flip = self.advance_commit(cycle)

        self.pending = request or (self.pending and not start)
        if mode != MODE_AUTO or timer_request:
            self.timer = 0
        else:
            self.timer = (self.timer + 1) & TIMER_MASK
        if self.holdoff > 0:
            self.holdoff -= 1
        if flip:
            self.holdoff = BANK_HOLDOFF
        return load, flip

    def start_commit(self, cycle, cfg, est_state):
        if cfg["mode"] in (MODE_AUTO, MODE_FREEZE):
            source = est_state
        else:
            source = [[stage[word] for stage in cfg["stage"]] for word in range(3)]
            source = [[_signed24(value) for value in values] for values in source]
        alpha = [clamp(value, ALPHA_LIMIT) for value in source[0]]
        beta = [clamp(value, BETA_LIMIT) for value in source[1]]
        phi = [clamp(value, PHI_LIMIT) for value in source[2]]
        model = cfg["model"]

        target = self.banks[1 - self.active]
        target.alpha, target.beta, target.phi = alpha, beta, phi
        self.commit = {
            "start": cycle,
            "model": model,
            "derived": derive_bank(alpha, beta, phi, model, cfg["cm_remove"]),
        }
        if cfg["mode"] in (MODE_MANUAL, MODE_OFF):
            return (list(alpha), list(beta), list(phi))
        return None

    def advance_commit(self, cycle):
        """Item writes at the end of this cycle, and the flip after the last."""
        offset = cycle - self.commit["start"]
        item = offset - ITEM_WRITE
        target = self.banks[1 - self.active]
        if 0 <= item < COMMIT_ITEMS:
            sub_adc = item >> 1
            names = ("g", "o") if item % 2 == 0 else ("hinv", "hp1", "hp2", "hp3")
            for name in names:
                target.derived[name][sub_adc] = self.commit["derived"][name][sub_adc]
            target.frozen = None
        if offset == FLIP_OFFSET - 1:
            target.model = self.commit["model"]
            target.frozen = None
            self.active = 1 - self.active
            self.commit = None
            self.version += 1
            return True
        return False


def _signed24(value):
    value &= 0xFFFFFF
    return value - (1 << 24) if value >> 23 else value
