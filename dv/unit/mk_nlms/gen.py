#!/usr/bin/env python3
# =============================================================================
# gen.py : estimator unit stimulus, plant and bit-accurate expectation
# =============================================================================
"""Write one stimulus and expectation file per estimator unit test.

The expectation follows the Merak-TIADC Estimator specification cycle by
cycle. The plant is a set of sixteen sub-ADCs
with offset, gain and timing skew that sample the reference tone and are
quantized to 12 bits.
"""

import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import coeff_table as coef  # noqa: E402

LANES = 16
SLOTS = 3
PAR_FRAC = 22
ALPHA_LIMIT = 1048576
BETA_LIMIT = 1048576
PHI_LIMIT = 419430
G_HOLD = 272
GUARD_EVT_LAT = 18
MASK32 = (1 << 32) - 1


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def clamp(value, limit):
    return max(-limit, min(limit, value))


def cos_t(index):
    quarter, rest = index >> 10, index & 1023
    table = coef.COS_QUARTER
    return (table[rest], -table[1024 - rest], -table[rest], table[1024 - rest])[quarter]


def sin_t(index):
    return cos_t((index - 1024) % 4096)


def idx(phase):
    return ((phase + (1 << 19)) >> 20) % 4096


SEED = [((1 << 19) + 257 + 2 * j) // (514 + 4 * j) for j in range(128)]


def subfilters(model):
    """C_l[d] for d = -32..32 as lists of 65 integers, l = 0..3."""
    if model == 0:
        pad = [0] * 16
        return [None] + [pad + list(t) + pad for t in (coef.VDF_T_C1, coef.VDF_T_C2, coef.VDF_T_C3)]
    return [list(coef.EST_B_C0), list(coef.EST_B_C1), list(coef.EST_B_C2), list(coef.EST_B_C3)]


def responses(freq, model):
    taps = subfilters(model)
    result = []
    for order in range(4):
        if taps[order] is None:
            result.append((1 << 18, 0))
            continue
        re_sum = im_sum = 0
        for position, tap in enumerate(taps[order]):
            phase = (-(position - 32) * freq) & MASK32
            residual = ((phase + (1 << 19)) & 0xFFFFF) - (1 << 19)
            index = ((phase - residual) & MASK32) >> 20
            angle = rnd(residual * 25736, 20)
            cosine = cos_t(index) - rnd(sin_t(index) * angle, 24)
            sine = sin_t(index) + rnd(cos_t(index) * angle, 24)
            re_sum += tap * cosine
            im_sum += tap * sine
        result.append((sat(rnd(re_sum, 19), 22), sat(rnd(im_sum, 19), 22)))
    return result


def reference_terms(phase, amp, g):
    cs = cos_t(idx(phase))
    sn = sin_t(idx(phase))
    ac = rnd(amp * cs, 13)
    as_ = rnd(amp * sn, 13)
    return [sat(rnd(gr * ac - gi * as_, 18), 23) for gr, gi in g]


def rnd_e(value, shift):
    return value if shift == 0 else rnd(value, shift)


def normalization(u, beta, phi, phi2, phi3, mu, zeta, lms):
    gain = (1 << 22) + beta
    k2 = rnd(gain * phi, 21)
    k3 = rnd(3 * gain * phi2, 22)
    model = u[0] + rnd(u[1] * phi + u[2] * phi2 + u[3] * phi3, 22)
    g3 = u[1] + rnd(u[1] * beta + u[2] * k2 + u[3] * k3, 22)
    den = rnd((1 << 40) + zeta * 1024 + model * model + g3 * g3, 10)
    pm = rnd(model * mu, 18)
    gm = rnd(g3 * mu, 18)
    if lms:
        return (4 * mu, sat(pm, 22), sat(gm, 22))
    exponent = den.bit_length() - 31
    assert 0 <= exponent <= 5
    mant = den >> (exponent + 10)
    x0 = SEED[(mant >> 13) % 128]
    z = rnd((1 << 30) - mant * x0, 12)
    assert -2048 <= z < 2048
    scale = x0 * ((1 << 18) + z)
    return (rnd(rnd_e(mu, exponent) * scale, 26), sat(rnd(rnd_e(pm, exponent) * scale, 28), 22),
            sat(rnd(rnd_e(gm, exponent) * scale, 28), 22))


def loop_update(u, code, alpha, beta, phi, phi2, phi3, norm):
    model = u[0] + rnd(u[1] * phi + u[2] * phi2 + u[3] * phi3, 22)
    product = rnd(((1 << 22) + beta) * model, 22)
    error = code * 2048 - alpha - 4 * product
    ed = sat(error, 24)
    sums = [alpha + rnd(ed * norm[0], 18), beta + rnd(ed * norm[1], 18),
            phi + rnd(ed * norm[2], 18)]
    limits = (ALPHA_LIMIT, BETA_LIMIT, PHI_LIMIT)
    clamped = any(abs(v) > lim for v, lim in zip(sums, limits))
    return [clamp(v, lim) for v, lim in zip(sums, limits)], clamped, ed


def square(phi):
    return rnd(phi * phi, 22)


def cube(phi2, phi):
    return rnd(phi2 * phi, 22)


# -----------------------------------------------------------------------------
# Test plans
# -----------------------------------------------------------------------------
def base_plan(name, seed):
    return {
        "name": name, "seed": seed, "cycles": 6000, "model": 0, "lms": 0,
        "mu": 1 << 16, "zeta": 1074, "freq": 0x34000000, "amp": 0x8000,
        "guard_ctrl": 2, "msigma": lambda cycle: 7, "mode": lambda cycle: 0,
        "freq_at": None, "loads": [], "ovr_rate": 0.0, "invalid_rate": 0.0,
        "converge": True, "no_busy": True,
        # Guard registers: OUTLIER_MULT, OUTLIER_FLOOR, OUTLIER_CEIL, ACQ_EXIT,
        # REJECT_RESTART. Zero leaves the guard in acquisition with no test.
        "outlier_mult": 0, "outlier_floor": 0, "outlier_ceil": 0, "acq_exit": 0,
        "reject_restart": 0, "outlier_rate": 0.0, "step": None,
        # Watchdog: WDOG_MULT, WDOG_WINDOW, the raw snapshot of the active bank
        # and a step size raised at a given cycle
        "wdog_mult": 0, "wdog_window": 0, "bank": None, "mu_at": None,
    }


def plans():
    result = []
    plan = base_plan("nlms", 1)
    result.append(plan)

    plan = base_plan("lms", 2)
    plan["lms"] = 1
    plan["cycles"] = 9000
    result.append(plan)

    plan = base_plan("bandwidth", 3)
    plan["model"] = 1
    result.append(plan)

    plan = base_plan("guard", 4)
    plan["ovr_rate"] = 0.002
    plan["invalid_rate"] = 0.003
    plan["guard_ctrl"] = 3
    result.append(plan)

    plan = base_plan("msigma", 5)
    steps = [(0, 7), (900, 9), (1400, 7), (1900, 11), (2300, 7), (2700, 63), (3400, 7),
             (3800, 9), (4300, 7)]
    plan["msigma"] = lambda cycle: [m for start, m in steps if start <= cycle][-1]
    plan["no_busy"] = False
    plan["converge"] = False
    result.append(plan)

    plan = base_plan("load", 6)
    plan["loads"] = [1500, 1507, 2600, 4100]
    plan["mode"] = lambda cycle: 1 if 3000 <= cycle < 3300 else (2 if 3600 <= cycle < 3700 else 0)
    plan["freq_at"] = (2000, 0x2E000000)
    plan["converge"] = False
    result.append(plan)

    # Reference frequencies off the 2^20 grid, where the residual correction acts
    plan = base_plan("offgrid", 7)
    plan["freq"] = 0x34054321
    plan["freq_at"] = (2500, 0x2E0ABCDF)
    plan["model"] = 1
    result.append(plan)

    # Residual test with the recommended settings: replaced codes, a real
    # parameter step on one sub-ADC, a freeze and a reference change
    plan = base_plan("outlier", 8)
    plan["cycles"] = 7000
    plan["outlier_mult"] = 0x40
    plan["outlier_floor"] = 0x800
    plan["outlier_ceil"] = 0x100000
    plan["acq_exit"] = 0x800
    plan["reject_restart"] = 8
    plan["outlier_rate"] = 0.01
    plan["step"] = (3000, 5, 0.03)
    plan["mode"] = lambda cycle: 1 if 4200 <= cycle < 4300 else 0
    plan["freq_at"] = (5200, 0x2E000000)
    plan["converge"] = False
    result.append(plan)

    # Watchdog: a step size above 2 diverges, the rollback loads the last good
    # copy and halves the step, clean windows restore it
    plan = base_plan("rollback", 9)
    plan["cycles"] = 9000
    plan["acq_exit"] = 0x800
    plan["wdog_mult"] = 0x40
    plan["wdog_window"] = 256
    plan["mu_at"] = (3000, 0x24000)
    plan["converge"] = False
    result.append(plan)
    return result


# -----------------------------------------------------------------------------
# Plant and schedule
# -----------------------------------------------------------------------------
def plant_code(plan, plant, lane, phase, freq, g_float):
    alpha, beta, phi = plant[lane]
    theta = 2.0 * math.pi * phase / 2.0 ** 32
    amp = plan["amp"] / 65536.0
    if plan["model"] == 0:
        omega = 2.0 * math.pi * freq / 2.0 ** 32
        reference = amp * math.cos(theta - omega * phi)
    else:
        response = sum(g * phi ** order for order, g in enumerate(g_float))
        reference = amp * (response * complex(math.cos(theta), math.sin(theta))).real
    sigma = alpha + (1.0 + beta) * reference
    return max(-2048, min(2047, int(round(sigma * 2048.0))))


def float_responses(model, freq):
    taps = subfilters(model)
    omega = 2.0 * math.pi * freq / 2.0 ** 32
    result = []
    for order in range(4):
        if taps[order] is None:
            result.append(1.0 + 0j)
            continue
        result.append(sum(t / 2.0 ** 20 * complex(math.cos(omega * (p - 32)), -math.sin(omega * (p - 32)))
                          for p, t in enumerate(taps[order])))
    return result


def schedule(plan, rng, plant):
    """Per-cycle inputs: the slots of the block that leaves mk_ingest."""
    cycles = plan["cycles"]
    freq_of = lambda c: plan["freq_at"][1] if plan["freq_at"] and c >= plan["freq_at"][0] else plan["freq"]
    rows = []
    instant = 0
    last = None
    previous_msigma = plan["msigma"](0)
    blk_valid = [rng.random() >= plan["invalid_rate"] for _ in range(cycles)]
    ovr_vec = [sum((rng.random() < plan["ovr_rate"]) << k for k in range(LANES)) for _ in range(cycles)]
    g_float = {}
    for cycle in range(cycles):
        msigma = plan["msigma"](cycle)
        if msigma != previous_msigma and last is not None:
            instant = max(16 * cycle, last + msigma)
        previous_msigma = msigma
        slots = []
        while instant < 16 * (cycle + 1):
            if instant >= 16 * cycle:
                slots.append(instant % 16)
                last = instant
            instant += msigma
        rows.append({"lanes": slots, "blk_valid": blk_valid[cycle], "ovr_vec": ovr_vec[cycle]})
    # NCO phase
    phase = 0
    for cycle in range(cycles):
        freq = freq_of(cycle)
        key = (plan["model"], freq)
        if key not in g_float:
            g_float[key] = float_responses(plan["model"], freq)
        row = rows[cycle]
        row["freq"] = freq
        row["slots"] = []
        if plan["step"] and cycle == plan["step"][0]:
            plant[plan["step"][1]][0] += plan["step"][2]
        for lane in row["lanes"]:
            slot_phase = (phase + lane * freq) & MASK32
            code = plant_code(plan, plant, lane, slot_phase, freq, g_float[key])
            if plan["outlier_rate"] and rng.random() < plan["outlier_rate"]:
                code = rng.randrange(-2048, 2048)
            ovr = int(rng.random() < plan["ovr_rate"] * 4)
            ovr_prev = int(rng.random() < plan["ovr_rate"] * 4)
            row["slots"].append({"lane": lane, "phase": slot_phase, "code": code,
                                 "ovr": ovr, "ovr_prev": ovr_prev})
        phase = (phase + 16 * freq) & MASK32
    return rows


# -----------------------------------------------------------------------------
# Bit-accurate estimator
# -----------------------------------------------------------------------------
def mu_of(plan, cycle):
    if plan["mu_at"] and cycle >= plan["mu_at"][0]:
        return plan["mu_at"][1]
    return plan["mu"]


def run_model(plan, rows, load_values):
    cycles = plan["cycles"]
    state = {name: [0] * LANES for name in ("alpha", "beta", "phi", "phi2", "phi3")}
    busy_until = [-1] * LANES   # last cycle in which the bit is set
    horizon = cycles + 40
    out = [{"writes": [], "update": 0, "clamp": 0, "busy": 0, "rej_ovr": 0, "rej_inv": 0,
            "evt": 0, "est_busy": 0, "outlier": 0, "acq": 0, "acquire": 0, "shift": 0,
            "good": 0, "freeze": 0, "rollback": 0, "rb_evt": 0}
           for _ in range(horizon)]
    rollback_loads = set()

    # Guard state of the estimator specification, sections 7.3 to 7.7
    wcnt, first, wd_floor, backoff = 0, 1, 0, 0
    cand_valid, good_valid = 0, 0
    rollback_at = None
    mean = 1 << 29
    thr = 0
    acq = 1
    run = [0] * LANES
    accepted_before = []        # ae of the slots accepted in the cycle before
    previous = None             # (freq, mode) of the cycle before
    end_writes = [[] for _ in range(horizon)]   # (priority, name, lane, value)
    loads = set(plan["loads"])

    pass_start = None
    captured = None
    g_table = None
    history = []
    slots = []      # dicts with T0 and everything computed so far
    sweep_from = None
    for cycle in range(cycles):
        row = rows[cycle]
        mode = plan["mode"](cycle)

        # Pass start and hold
        if captured != (row["freq"], plan["model"]):
            captured = (row["freq"], plan["model"])
            pass_start = cycle
            g_table = responses(row["freq"], plan["model"])
        held = cycle - pass_start < G_HOLD
        in_sweep = sweep_from is not None and sweep_from + 1 <= cycle <= sweep_from + 17
        out[cycle]["est_busy"] = int(held or in_sweep)

        # Guard
        window = 0
        for depth in range(1, plan["guard_ctrl"] + 1):
            if depth <= len(history):
                window |= history[-depth]
        rejected = False
        for slot in row["slots"]:
            lane = slot["lane"]
            accept = False
            if not row["blk_valid"]:
                out[cycle + 1]["rej_inv"] += 1
                rejected = True
            elif slot["ovr"] or slot["ovr_prev"] or (window >> lane) & 1:
                out[cycle + 1]["rej_ovr"] += 1
                rejected = True
            else:
                accept = True
            use = accept and mode == 0 and not held
            if use:
                u = reference_terms(slot["phase"], plan["amp"], g_table)
                slots.append({"t0": cycle, "lane": lane, "code": slot["code"], "u": u,
                              "mu": mu_of(plan, cycle) >> backoff, "zeta": plan["zeta"],
                              "lms": plan["lms"]})
        if rejected:
            out[cycle + GUARD_EVT_LAT]["evt"] = 1
        history.append(row["ovr_vec"] if row["blk_valid"] else 0)
        history = history[-15:]

        # Reads in this cycle see the state as it stands now
        for slot in slots:
            if slot["t0"] + 3 == cycle:
                lane = slot["lane"]
                slot["norm"] = normalization(slot["u"], state["beta"][lane], state["phi"][lane],
                                             state["phi2"][lane], state["phi3"][lane],
                                             slot["mu"], slot["zeta"], slot["lms"])
            if slot["t0"] + 9 == cycle:
                lane = slot["lane"]
                if busy_until[lane] >= cycle:
                    slot["started"] = False
                    out[cycle + 1]["busy"] += 1
                else:
                    slot["started"] = True
                    busy_until[lane] = cycle + 6
                    slot["read"] = [state[n][lane] for n in ("alpha", "beta", "phi", "phi2", "phi3")]

        # Residual test in T0+14
        out[cycle]["acq"] = acq
        mult, floor, ceil = plan["outlier_mult"], plan["outlier_floor"], plan["outlier_ceil"]
        accepted_now = []
        restart = False
        outliers = 0
        for slot in slots:
            if slot["t0"] + 14 == cycle and slot.get("started"):
                if any(slot["t0"] - 13 <= load <= slot["t0"] + 14 for load in loads):
                    continue
                alpha, beta, phi, phi2, phi3 = slot["read"]
                _, _, ed = loop_update(slot["u"], slot["code"], alpha, beta, phi, phi2, phi3,
                                       slot["norm"])
                ae = abs(ed)
                outlier = (ceil != 0 and ae > ceil) or \
                    (not acq and mult != 0 and ae > thr and ae > floor)
                lane = slot["lane"]
                slot["outlier"] = outlier
                if outlier:
                    outliers += 1
                    out[cycle + 4]["evt"] = 1
                    rr = plan["reject_restart"]
                    if rr and not acq and run[lane] + 1 >= rr:
                        restart = True
                else:
                    accepted_now.append(ae)
                if not acq:
                    run[lane] = min(run[lane] + 1, 255) if outlier else 0
        out[cycle + 1]["outlier"] = outliers

        # Acquisition entry and the running residual, written at the end of
        # this cycle
        now = (row["freq"], mode)
        entry = restart
        if cycle >= 1:
            entry = entry or now[0] != previous[0] or (now[1] == 0 and previous[1] != 0)
        previous = now
        out[cycle + 1]["acquire"] = int(entry)

        # Watchdog, section 7.6
        out[cycle]["shift"] = backoff
        out[cycle]["good"] = good_valid
        wmult, wwin = plan["wdog_mult"], plan["wdog_window"]
        armed = not acq and mode == 0 and not entry and wmult != 0 and wwin != 0
        level = mean >> 6
        diverge = False
        next_floor, next_backoff = wd_floor, backoff
        if not armed:
            wcnt, first = 0, 1
        elif first:
            first = 0
            cand_valid = 1
            next_floor = level
        else:
            last = wcnt >= wwin - 1
            wcnt = 0 if last else wcnt + 1
            if last and rollback_at != cycle:
                diverge = 16 * level > wmult * wd_floor and level >= 64
                if diverge:
                    cand_valid = good_valid
                    next_backoff = min(backoff + 1, 7)
                else:
                    good_valid = cand_valid
                    cand_valid = 1
                    rise = wd_floor + ((level - wd_floor) >> 3)
                    next_floor = level if level <= wd_floor else rise
                    next_backoff = max(backoff - 1, 0)
        if entry:
            next_backoff = 0
        if diverge:
            out[cycle + 1]["freeze"] = 1
            rollback_at = cycle + 1
            if good_valid:
                out[cycle + 1]["rollback"] = 1
                for later in range(cycle + 1, cycle + 19):
                    out[later]["rb_evt"] = 1
                loads.add(cycle + 1)
                rollback_loads.add(cycle + 1)
        wd_floor, backoff = next_floor, next_backoff

        thr = (mean * mult) >> 10
        if entry:
            run = [0] * LANES
            next_acq = 1
            next_mean = 1 << 29
        elif diverge:
            next_acq = acq
            next_mean = wd_floor << 6
        else:
            next_acq = 0 if (acq and (mean >> 6) < plan["acq_exit"]) else acq
            next_mean = mean - len(accepted_before) * (mean >> 6) + sum(accepted_before)
        accepted_before = accepted_now
        acq, mean = next_acq, next_mean

        # Write-backs at the end of this cycle
        for slot in slots:
            if slot["t0"] + 15 == cycle and slot.get("started"):
                cancelled = any(slot["t0"] - 13 <= load <= slot["t0"] + 15 for load in loads)
                if cancelled or slot.get("outlier"):
                    continue
                alpha, beta, phi, phi2, phi3 = slot["read"]
                new, clamped, _ = loop_update(slot["u"], slot["code"], alpha, beta, phi, phi2,
                                              phi3, slot["norm"])
                lane = slot["lane"]
                end_writes[cycle].append((0, "alpha", lane, new[0]))
                end_writes[cycle].append((0, "beta", lane, new[1]))
                end_writes[cycle].append((0, "phi", lane, new[2]))
                phi2_new = square(new[2])
                end_writes[cycle + 2].append((1, "phi2", lane, phi2_new))
                end_writes[cycle + 4].append((1, "phi3", lane, cube(phi2_new, new[2])))
                out[cycle + 1]["update"] += 1
                out[cycle + 1]["clamp"] += int(clamped)
                out[cycle + 1]["writes"].append((lane, new[0], new[1], new[2]))
        slots = [s for s in slots if s["t0"] + 15 > cycle]

        # Sweep after a load, two sub-ADCs a cycle, then the load itself
        if sweep_from is not None:
            for lane in range(LANES):
                value = square(state["phi"][lane])
                if cycle - sweep_from == 3 + lane // 2:
                    end_writes[cycle].append((2, "phi2", lane, value))
                if cycle - sweep_from == 5 + lane // 2:
                    end_writes[cycle].append((2, "phi3", lane, cube(value, state["phi"][lane])))
        if cycle in loads:
            values = plan["bank"] if cycle in rollback_loads else load_values
            for lane in range(LANES):
                loaded = (clamp(values[0][lane], ALPHA_LIMIT),
                          clamp(values[1][lane], BETA_LIMIT),
                          clamp(values[2][lane], PHI_LIMIT))
                for name, value in zip(("alpha", "beta", "phi"), loaded):
                    end_writes[cycle].append((3, name, lane, value))
                out[cycle + 1]["writes"].append((lane,) + loaded)
            sweep_from = cycle

        for _, name, lane, value in sorted(end_writes[cycle], key=lambda w: w[0]):
            state[name][lane] = value
    return out, state


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def hex24(value):
    return "%06x" % (value & 0xFFFFFF)


def write_plan(plan, directory):
    rng = random.Random(plan["seed"])
    plant = [[rng.uniform(-0.1, 0.1) for _ in range(3)] for _ in range(LANES)]
    plant_int = [[int(round(v * 2 ** PAR_FRAC)) for v in p] for p in plant]
    load_values = [[rng.randrange(-1 << 21, 1 << 21) for _ in range(LANES)] for _ in range(3)]
    # Raw snapshot of the active bank, the plant itself
    plan["bank"] = [[plant_int[k][i] for k in range(LANES)] for i in range(3)]
    rows = schedule(plan, rng, plant)
    out, state = run_model(plan, rows, load_values)

    lines = []
    flags = int(plan["converge"]) | (int(plan["no_busy"]) << 1)
    lines.append("%d %x %x %x %x %x %x %x %x %x %x %x %x" % (
        plan["cycles"], flags, plan["model"], plan["lms"], plan["mu"], plan["zeta"], plan["amp"],
        plan["guard_ctrl"], plan["outlier_mult"], plan["outlier_floor"], plan["outlier_ceil"],
        plan["acq_exit"], plan["reject_restart"]))
    lines[-1] += " %x %x" % (plan["wdog_mult"], plan["wdog_window"])
    lines.append(" ".join(hex24(v) for values in plan["bank"] for v in values))
    lines.append(" ".join(hex24(v) for p in plant_int for v in p))
    lines.append(" ".join(hex24(v) for values in load_values for v in values))
    for cycle in range(plan["cycles"]):
        row = rows[cycle]
        slots = row["slots"] + [None] * (SLOTS - len(row["slots"]))
        valid = sum(1 << i for i, s in enumerate(slots) if s)
        fields = ["%x" % valid]
        for s in slots:
            fields += ["%x" % (s["lane"] if s else 0), "%03x" % ((s["code"] if s else 0) & 0xFFF),
                       "%08x" % (s["phase"] if s else 0),
                       "%x" % ((s["ovr"] | (s["ovr_prev"] << 1)) if s else 0)]
        expect = out[cycle]
        writes = expect["writes"]
        fields += ["%x" % int(row["blk_valid"]), "%04x" % row["ovr_vec"], "%x" % plan["mode"](cycle),
                   "%08x" % row["freq"], "%x" % int(cycle in plan["loads"]),
                   "%05x" % mu_of(plan, cycle)]
        fields += ["%x" % expect["update"], "%x" % expect["clamp"], "%x" % expect["busy"],
                   "%x" % expect["rej_ovr"], "%x" % expect["rej_inv"], "%x" % expect["evt"],
                   "%x" % expect["est_busy"], "%x" % expect["outlier"], "%x" % expect["acq"],
                   "%x" % expect["acquire"], "%x" % expect["shift"], "%x" % expect["good"],
                   "%x" % expect["freeze"], "%x" % expect["rollback"], "%x" % expect["rb_evt"],
                   "%x" % len(writes)]
        lines.append(" ".join(fields))
        for lane, alpha, beta, phi in writes:
            lines.append("%x %s %s %s" % (lane, hex24(alpha), hex24(beta), hex24(phi)))
    (directory / ("%s.txt" % plan["name"])).write_text("\n".join(lines) + "\n")

    error = sum((state[n][k] / 2 ** PAR_FRAC - plant[k][i]) ** 2
                for k in range(LANES) for i, n in enumerate(("alpha", "beta", "phi"))) / 48.0
    updates = sum(o["update"] for o in out)
    print("%-10s updates %5d  busy %3d  rej_ovr %3d  rej_inv %3d  outlier %3d  acquire %2d  "
          "acq cycles %5d  final mse %.3e" % (
              plan["name"], updates, sum(o["busy"] for o in out), sum(o["rej_ovr"] for o in out),
              sum(o["rej_inv"] for o in out), sum(o["outlier"] for o in out),
              sum(o["acquire"] for o in out), sum(o["acq"] for o in out[:plan["cycles"]]), error))
    if plan["wdog_mult"]:
        print("%-10s rollbacks %d  freezes %d" % (plan["name"], sum(o["rollback"] for o in out),
                                                 sum(o["freeze"] for o in out)))


def main():
    directory = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    directory.mkdir(parents=True, exist_ok=True)
    for plan in plans():
        write_plan(plan, directory)


if __name__ == "__main__":
    main()
