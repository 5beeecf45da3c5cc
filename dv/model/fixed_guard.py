# =============================================================================
# fixed_guard.py : mk_guard residual test, watchdog and out-of-band monitor
# =============================================================================

import numpy as np

from . import coeff_table as tables
from .fixed_signal import COEF_FRAC, LANES, LAT_INGEST, LAT_OGCORR, LAT_STAGE, NUM_STAGES

MODE_AUTO = 0
M_INIT = 1 << 29
RUN_MAX = 255
B_MAX = 7
DIV_LEVEL = 64

EVT_REJECT = 1 << 0
EVT_OOB = 1 << 1
EVT_ROLLBACK = 1 << 2
EVT_ACQUIRE = 1 << 3

IRQ_REJECT = 1 << 1
IRQ_OOB = 1 << 4
IRQ_ROLLBACK = 1 << 5
IRQ_ACQUIRE = 1 << 7

# Slot schedule relative to T0
TEST = 14
COUNT_OUTLIER = 15
EVENT = 18
CANCEL_FIRST = -13
ROLLBACK_EVENT_CYCLES = 18

# Block on oob_data in cycle c is c - OOB_DATA; its P update lands at the end
# of c + 5 and its tag takes the flag of cycle c + 6
OOB_DATA = LAT_INGEST + LAT_OGCORR + NUM_STAGES * LAT_STAGE
OOB_LANE = 8
OOB_SPAN = 6
OOB_UPDATE = 5
HPF_HALF = 51

# Fold measure: accumulators take block b at the end of c + 2
FOLD_SHIFT = 8
FOLD_UPDATE = 2
FOLD_DECAY = 4
FOLD_RATIO = 4
FOLD_SCALE = 12
U24 = (1 << 24) - 1


def high_pass_taps():
    taps = [-value for value in tables.LPF_W]
    taps[HPF_HALF] += 1 << COEF_FRAC
    return np.array(taps, np.int64)


HPF = high_pass_taps()


# -----------------------------------------------------------------------------
# Residual test, running residual, acquisition and watchdog
# -----------------------------------------------------------------------------
class Guard:
    def __init__(self):
        self.acq = 1
        self.m = M_INIT
        self.thr = 0
        self.run = [0] * LANES
        self.wcnt = 0
        self.first = 1
        self.floor = 0
        self.backoff = 0
        self.candidate = None
        self.candidate_valid = 0
        self.good = None
        self.good_valid = 0
        self.prev = None
        self.tests = {}
        self.accepted = []
        self.rollbacks = []
        self.counts = {}
        self.events = []
        self.log = []
        self.windows = []
        self.loads = []
        self.divergence_at = -2

    # Register values seen in this cycle
    def residual(self):
        return self.m >> 6

    def rollback_copy(self, cycle):
        """Last good copy loaded in cycle L, or None."""
        for load, copy in self.rollbacks:
            if load == cycle:
                return copy
        return None

    def add(self, cycle, name, count=1):
        counts = self.counts.setdefault(cycle, {})
        counts[name] = counts.get(name, 0) + count

    def take(self, cycle):
        """Increments, interrupt events and block events of a cycle."""
        counts = self.counts.pop(cycle, {})
        irq = 0
        if counts.get("rej_outlier"):
            irq |= IRQ_REJECT
        if counts.get("freeze"):
            irq |= IRQ_ROLLBACK
        if counts.pop("acquire", 0):
            irq |= IRQ_ACQUIRE
        events, self.events = self.events, []
        return counts, irq, events

    # -------------------------------------------------------------------------
    # Residual test in T0+14
    # -------------------------------------------------------------------------
    def enqueue(self, t0, test):
        self.tests.setdefault(t0 + TEST, []).append(test)

    def residual_test(self, cycle, cfg, loads):
        """Tests of the slots whose T0+14 is this cycle; loads holds every
        est_load cycle up to and including this one."""
        ceil = cfg["outlier_ceil"] & U24
        floor = cfg["outlier_floor"] & U24
        mult = cfg["outlier_mult"] & 0xFF
        tested = []
        for test in self.tests.pop(cycle, []):
            t0 = test["t0"]
            if any(t0 + CANCEL_FIRST <= load <= cycle for load in loads):
                continue
            ae = test["ae"]
            ceil_out = ceil != 0 and ae > ceil
            rel_out = not self.acq and mult != 0 and ae > self.thr and ae > floor
            test["outlier"] = ceil_out or rel_out
            test["tested"] = True
            tested.append(test)
            # Threshold in force, -1 for none
            limits = [ceil] if ceil != 0 else []
            if not self.acq and mult != 0:
                limits.append(max(self.thr, floor))
            self.log.append((cycle, t0, test["lane"], ae, min(limits) if limits else -1,
                             self.acq, int(test["outlier"])))
            if test["outlier"]:
                self.add(t0 + COUNT_OUTLIER, "rej_outlier")
                self.events.append((t0 - LAT_INGEST, EVT_REJECT))
        return tested

    # -------------------------------------------------------------------------
    # End of cycle
    # -------------------------------------------------------------------------
    def end_cycle(self, cycle, cfg, tested, snapshot):
        """Register updates at the end of the cycle.

        tested holds the slots tested in this cycle and snapshot the raw
        snapshot of the active bank in this cycle.
        """
        key = (cfg["model"], cfg["ref_freq"], cfg["ref_amp"], cfg["trim_phase"],
               cfg["trim_amp"], cfg["mode"])
        prev = self.prev
        self.prev = key
        model_change = prev is not None and key[0] != prev[0]
        ref_change = prev is not None and key[1:5] != prev[1:5]
        to_auto = prev is not None and key[5] == MODE_AUTO and prev[5] != MODE_AUTO

        # Consecutive rejections and restart
        restart = False
        rr = cfg["reject_restart"] & 0xFF
        new_run = list(self.run)
        if not self.acq:
            for test in tested:
                k = test["lane"]
                if test["outlier"]:
                    if rr != 0 and self.run[k] + 1 >= rr:
                        restart = True
                    new_run[k] = min(self.run[k] + 1, RUN_MAX)
                else:
                    new_run[k] = 0
        entry = model_change or ref_change or to_auto or restart

        # Flags of this cycle's blocks
        if self.acq:
            self.events.append((cycle - EVENT - LAT_INGEST, EVT_ACQUIRE))
        if any(load <= cycle < load + ROLLBACK_EVENT_CYCLES for load, _ in self.rollbacks):
            self.events.append((cycle - EVENT - LAT_INGEST, EVT_ROLLBACK))
        self.rollbacks = [entry for entry in self.rollbacks
                          if entry[0] + ROLLBACK_EVENT_CYCLES > cycle]

        r = self.residual()
        accepted = self.accepted
        self.accepted = [test["ae"] for test in tested if not test["outlier"]]
        mult = cfg["outlier_mult"] & 0xFF
        thr = (self.m * mult) >> 10

        wmult = cfg["wdog_mult"] & 0xFF
        wwin = cfg["wdog_window"] & U24
        acq_exit = cfg["acq_exit"] & U24
        armed = (not self.acq and cfg["mode"] == MODE_AUTO and not entry and wmult != 0
                 and wwin != 0)
        divergence = False

        if entry:
            if cycle >= 1:
                self.add(cycle + 1, "acquire")
            self.acq = 1
            self.m = M_INIT
            self.run = [0] * LANES
            self.backoff = 0
        else:
            self.run = new_run
            if self.acq and r < acq_exit:
                self.acq = 0

        if not armed:
            self.wcnt = 0
            self.first = 1
        elif self.first:
            self.candidate = tuple(list(values) for values in snapshot)
            self.candidate_valid = 1
            self.floor = r
            self.first = 0
        else:
            end = self.wcnt >= wwin - 1
            self.wcnt = 0 if end else self.wcnt + 1
            # A window ending in the cycle after a divergence takes no decision
            if end and cycle != self.divergence_at + 1:
                divergence = 16 * r > wmult * self.floor and r >= DIV_LEVEL
                self.windows.append((cycle, r, self.floor, int(divergence)))
                if divergence:
                    self.divergence_at = cycle
                    self.candidate = self.good
                    self.candidate_valid = self.good_valid
                    self.backoff = min(self.backoff + 1, B_MAX)
                    self.add(cycle + 1, "freeze")
                    if self.good_valid:
                        self.rollbacks.append((cycle + 1, self.good))
                        self.loads.append(cycle + 1)
                else:
                    self.good = self.candidate
                    self.good_valid = self.candidate_valid
                    self.candidate = tuple(list(values) for values in snapshot)
                    self.candidate_valid = 1
                    if r <= self.floor:
                        self.floor = r
                    else:
                        self.floor = self.floor + ((r - self.floor) >> 3)
                    if self.backoff > 0:
                        self.backoff -= 1

        if not entry:
            if divergence:
                self.m = self.floor << 6
            else:
                self.m = self.m - len(accepted) * (self.m >> 6) + sum(accepted)
        self.thr = thr
        if model_change:
            self.candidate_valid = 0
            self.good_valid = 0


# -----------------------------------------------------------------------------
# Out-of-band monitor
# -----------------------------------------------------------------------------
def fold_sums(x, reserved):
    """Per block: reserved and observed sums of q^2, and the reserved lane count."""
    q = np.asarray(x, np.int64) >> FOLD_SHIFT
    square = q * q
    mask = np.asarray(reserved, bool)
    return (np.where(mask, square, 0).sum(axis=1), np.where(mask, 0, square).sum(axis=1),
            mask.sum(axis=1))


def fold_test(acc, threshold):
    a_res, a_obs, c_res, c_obs = acc
    return int(a_res * c_obs > FOLD_RATIO * a_obs * c_res
               and (a_res << FOLD_SCALE) > threshold * c_res)


def oob_monitor(x, valid, reserved, thresholds, cycles, fold_trace=None):
    """Power P and flag OOB seen in every cycle of the run.

    x holds the stage 6 output of every aligned block (18 bits, LSB 2^-16),
    valid and reserved the block tags and thresholds OOB_THRESH of every cycle.
    fold_trace, a dict, receives FOLD and the four accumulators of every cycle.
    """
    blocks = x.shape[0]
    stream = np.where(valid[:, None], x, 0).reshape(-1).astype(np.int64)
    taps = HPF
    power = np.zeros(cycles + 1, np.int64)
    flag = np.zeros(cycles + 1, np.int64)
    p = 0
    oob = 0
    lane_valid = np.asarray(valid, bool)
    s_res, s_obs, n_res = (values.tolist() for values in fold_sums(x, reserved))
    acc = (0, 0, 0, 0)
    acc_before = acc
    fold = 0
    if fold_trace is not None:
        fold_trace["fold"] = np.zeros(cycles + 1, np.int64)
        fold_trace["acc"] = np.zeros((cycles + 1, 4), np.int64)
    for cycle in range(cycles):
        # P and OOB written at the end of this cycle from the window of c - 5
        c = cycle - OOB_UPDATE
        b = c - OOB_DATA
        if b - OOB_SPAN >= 0 and b < blocks and lane_valid[b - OOB_SPAN:b + 1].all():
            n = LANES * (b - 3) + OOB_LANE
            window = stream[n - HPF_HALF:n + HPF_HALF + 1][::-1]
            s = int(np.dot(window, taps))
            hp = (s + (1 << (COEF_FRAC - 1))) >> COEF_FRAC
            hp = min(max(hp, -(1 << 17)), (1 << 17) - 1)
            sq = (hp * hp) >> 4
            p = p - (p >> 4) + (sq >> 4)
        threshold = int(thresholds[cycle]) & 0xFFFFFFFF
        oob = int(threshold != 0 and (p > threshold or fold == 1))

        # FOLD from the accumulators and OOB_THRESH of the cycle before
        if cycle == 0:
            fold = 0
        else:
            fold = fold_test(acc_before, int(thresholds[cycle - 1]) & 0xFFFFFFFF)

        # Accumulators take the block on oob_data two cycles ago
        acc_before = acc
        b = cycle - FOLD_UPDATE - OOB_DATA
        if 0 <= b < blocks and lane_valid[b]:
            sums = (s_res[b], s_obs[b], n_res[b], LANES - n_res[b])
            acc = tuple(value - (value >> FOLD_DECAY) + add for value, add in zip(acc, sums))

        power[cycle + 1] = p
        flag[cycle + 1] = oob
        if fold_trace is not None:
            fold_trace["fold"][cycle + 1] = fold
            fold_trace["acc"][cycle + 1] = acc
    return power, flag
