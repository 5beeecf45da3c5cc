#!/usr/bin/env python3
# =============================================================================
# gen.py : mk_gsi_stage stimulus and expected output streams
# =============================================================================
"""Write random stimulus for one mk_gsi_stage and its expected output.

The expected stream is computed sample by sample from the stage equations of
Merak-TIADC Datapath and Unit Contract, section 4.4, independently of the RTL
structure.

Usage: gen.py BUILD_DIR
"""

import importlib.util
import re
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]

# -----------------------------------------------------------------------------
# Contract constants
# -----------------------------------------------------------------------------
def read_defs():
    """Plain integer localparams of rtl/mk_defs.vh."""
    text = (ROOT / "rtl" / "mk_defs.vh").read_text()
    pattern = r"^\s*localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;"
    return {name: int(value) for name, value in re.findall(pattern, text, re.MULTILINE)}


STAGE = 3
LAT_STAGE = 16
X_W = 18
V_W = 20
HINV_W, HP1_W, HP2_W, HP3_W = 20, 20, 17, 14
PAD_BLOCKS = 16

# Tag layout
DEFS = read_defs()
LANES = DEFS["LANES"]
TAG_W = DEFS["TAG_W"]
TAG_VALID = DEFS["TAG_VALID"]
TAG_BANK = DEFS["TAG_BANK"]
TAG_MODEL = DEFS["TAG_MODEL"]
TAG_FORM = DEFS["TAG_FORM"]
TAG_ITER_LSB = DEFS["TAG_ITER_LSB"]
TAG_ITER_W = DEFS["TAG_ITER_W"]
TAG_WINV = DEFS["TAG_WINV"]
TAG_EVT_LSB = DEFS["TAG_EVT_LSB"]
TAG_EVT_W = DEFS["TAG_EVT_W"]
TAG_RES_LSB = DEFS["TAG_RES_LSB"]
TAG_CLIP_LSB = DEFS["TAG_CLIP_LSB"]
ITER_MASK = (1 << TAG_ITER_W) - 1
LANE_MASK = (1 << LANES) - 1

# Vector sets: name, seed, cycles, mid-stream reset (start, length). The
# gap and slot sets take their length from their episode lists.
SETS = [
    ("mixed", 11, 3000, (1700, 1)),
    ("saturate", 23, 2000, (900, 3)),
    ("rounding", 37, 600, (0, 0)),
    ("reset_edges", 41, 3000, None),
    ("gap_edges", 53, None, None),
    ("slot_sweep", 67, None, None),
]

# Reserved samples are never closer than the smallest Msigma
SPACING = 7


class Config:
    """Lanes and filter half-lengths of one stage configuration."""

    def __init__(self, name, lanes, lpf_half, vdf_half):
        self.name = name
        self.lanes = lanes
        self.lpf_half = lpf_half
        self.vdf_half = vdf_half
        self.winv_back = -(-(vdf_half + 2 * lpf_half) // lanes)
        self.winv_ahead = -(-(vdf_half + lpf_half) // lanes)
        self.slots = -(-lanes // SPACING)

    def newest(self, lane):
        """Block offset of the last sample in the Pass 1 window of a lane."""
        return (lane + self.lpf_half) // self.lanes

    def oldest(self, lane):
        return (lane - self.lpf_half) // self.lanes


# The full stage and a reduced one
CONFIGS = [Config("full", 16, 51, 16), Config("reduced", 4, 12, 4)]


def load_coefficients():
    path = ROOT / "dv" / "model" / "coeff_table.py"
    spec = importlib.util.spec_from_file_location("coeff_table", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


COEF = load_coefficients()


# -----------------------------------------------------------------------------
# Arithmetic operators of the specification
# -----------------------------------------------------------------------------
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    clipped = np.clip(value, low, high)
    return clipped, clipped != value


def centre(taps, half):
    """Taps d = -half..half of a table."""
    middle = len(taps) // 2
    return list(taps[middle - half:middle + half + 1])


def convolve(samples, taps):
    """sum over d != 0 of taps[d] * samples[n - d], centre tap left out."""
    half = len(taps) // 2
    kernel = np.array(taps, dtype=np.int64)
    kernel[half] = 0
    return np.convolve(samples, kernel)[half:half + len(samples)]


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def make_stimulus(rng, cycles, reset, cfg):
    lanes = cfg.lanes
    rst_n = np.ones(cycles, dtype=np.int64)
    rst_n[:4] = 0
    rst_n[reset[0]:reset[0] + reset[1]] = 0

    tags = np.zeros(cycles, dtype=object)
    x = np.zeros((cycles, lanes), dtype=np.int64)
    y = np.zeros((cycles, lanes), dtype=np.int64)
    banks = [np.zeros((cycles, 4, lanes), dtype=np.int64) for _ in range(2)]

    def random_bank():
        bank = np.zeros((4, lanes), dtype=np.int64)
        if rng.random() < 0.7:
            bank[0] = rng.integers(int(0.7 * 2**18), int(1.3 * 2**18), lanes)
        else:
            bank[0] = rng.integers(-2**19, 2**19, lanes)
        scale = rng.choice([1.0, 0.1, 0.01])
        for row, width in ((1, HP1_W), (2, HP2_W), (3, HP3_W)):
            limit = max(1, int(scale * 2**(width - 1)))
            bank[row] = rng.integers(-limit, limit, lanes)
            if scale == 1.0:
                bank[row] = np.clip(bank[row], -2**(width - 1), 2**(width - 1) - 1)
        return bank

    bank_now = [random_bank(), random_bank()]
    last_use = [-1000, -1000]

    msigma = 7
    next_res = 0
    last_res = -1000
    valid = 1
    gap_left = 0
    iteration = 4
    form = 1
    model = 0
    bank_sel = 0
    x_regime = 0
    y_regime = 0
    zero_reserved = True
    phases = rng.uniform(0, 2 * np.pi, 3)
    freqs = rng.uniform(0.02, 0.45, 3) * np.pi
    amps = np.array([0.6, 0.5, 0.4])

    for t in range(cycles):
        # reserved sequence, Msigma changes as the sequencer applies them
        if rng.random() < 1 / 120:
            msigma = int(rng.choice([7, 7, 9, 11, 13, 15, 17, 21, 25, 31, 47, 51, 63]))
            next_res = max(lanes * t, last_res + msigma)
        res_mask = 0
        while next_res < lanes * t + lanes:
            res_mask |= 1 << (next_res - lanes * t)
            last_res = next_res
            next_res += msigma

        # valid gaps
        if gap_left > 0:
            gap_left -= 1
            valid = 0
        elif rng.random() < 0.02:
            gap_left = int(rng.choice([1, 1, 2, 3, 8, 20])) - 1
            valid = 0
        else:
            valid = 1

        # modes
        if rng.random() < 1 / 60:
            iteration = int(rng.integers(0, 1 << TAG_ITER_W))
        block_iter = int(rng.integers(0, 1 << TAG_ITER_W)) if rng.random() < 0.03 else iteration
        if rng.random() < 1 / 80:
            form ^= 1
        block_form = form ^ 1 if rng.random() < 0.03 else form
        if rng.random() < 1 / 90:
            model ^= 1
        block_model = model ^ 1 if rng.random() < 0.03 else model
        if rng.random() < 1 / 100:
            bank_sel ^= 1

        # rewrite the idle bank once no block in flight can read it
        other = bank_sel ^ 1
        if rng.random() < 1 / 30 and t - last_use[other] > 24:
            bank_now[other] = random_bank()
        last_use[bank_sel] = t

        tag = valid << TAG_VALID
        tag |= bank_sel << TAG_BANK
        tag |= block_model << TAG_MODEL
        tag |= block_form << TAG_FORM
        tag |= block_iter << TAG_ITER_LSB
        if rng.random() < 0.05:
            tag |= 1 << TAG_WINV
        if rng.random() < 0.05:
            tag |= int(rng.integers(0, 1 << TAG_EVT_W)) << TAG_EVT_LSB
        tag |= res_mask << TAG_RES_LSB
        if rng.random() < 0.05:
            tag |= int(rng.integers(0, 1 << LANES)) << TAG_CLIP_LSB
        if rng.random() < 0.02 and lanes < LANES:
            tag |= int(rng.integers(0, 1 << (LANES - lanes))) << (TAG_RES_LSB + lanes)
        tags[t] = tag

        # samples
        if rng.random() < 1 / 100:
            x_regime = int(rng.integers(0, 4))
        if rng.random() < 1 / 100:
            y_regime = int(rng.integers(0, 3))
        if rng.random() < 1 / 150:
            zero_reserved = not zero_reserved
        n = lanes * t + np.arange(lanes)
        if x_regime == 0:
            smooth = (amps[:, None] * np.cos(freqs[:, None] * n + phases[:, None])).sum(0)
            xs = np.round(smooth * 2**16).astype(np.int64)
        elif x_regime == 1:
            xs = rng.integers(-2**17, 2**17, lanes)
        elif x_regime == 2:
            xs = rng.choice([-1, 1], lanes) * (2**17 - rng.integers(1, 2**12, lanes))
        else:
            xs = rng.integers(-2**10, 2**10, lanes)
        xs = np.clip(xs, -2**17, 2**17 - 1)
        if zero_reserved:
            for lane in range(lanes):
                if res_mask >> lane & 1:
                    xs[lane] = 0
        if not valid:
            xs = rng.integers(-2**17, 2**17, lanes)
        if y_regime == 0:
            ys = np.clip(xs + rng.integers(-2**12, 2**12, lanes), -2**17, 2**17 - 1)
        elif y_regime == 1:
            ys = rng.integers(-2**17, 2**17, lanes)
        else:
            ys = rng.choice([-2**17, 2**17 - 1], lanes)
        x[t] = xs
        y[t] = ys
        for index in range(2):
            banks[index][t] = bank_now[index]

    return rst_n, tags, x, y, banks


# -----------------------------------------------------------------------------
# Directed set: aGSI sums one LSB below a rounding step
# -----------------------------------------------------------------------------
def pass1_sum(xs, m, half, taps):
    return sum(taps[half + d] * int(xs[m - d]) for d in range(-half, half + 1) if d)


def place_below_step(xs, reserved, n, half, taps):
    """Choose one earlier reserved sample so that rnd(Rg*2^20 + A, 20) of the
    reserved sample n sits one LSB below its next step, so that a sum one LSB
    larger rounds up. Return the chosen sample or None."""
    earlier = [j for j in reserved if n - half <= j < n]
    values = np.arange(-2**16, 2**16, dtype=np.int64)
    for chosen in [j for j in earlier if taps[half + n - j] % 2]:
        old = int(xs[chosen])
        xs[chosen] = 0

        def pass1(m):
            base = pass1_sum(xs, m, half, taps) + 0 * values
            if m != chosen and abs(m - chosen) <= half:
                base = base + taps[half + m - chosen] * values
            return sat(rnd(base, 20), X_W)[0]

        correction = 0 * values
        for j in earlier:
            sample = values if j == chosen else int(xs[j])
            correction = correction + taps[half + n - j] * (pass1(j) - sample)
        rg = pass1(n)
        r = (rg * 2**20 + correction + 2**19) >> 20
        hit = ((correction + 2**19) % 2**20 == 2**20 - 1) & (np.abs(r) < 2**16)
        if hit.any():
            found = np.flatnonzero(hit)
            xs[chosen] = values[found[np.argmin(np.abs(values[found] - old))]]
            return chosen
        xs[chosen] = old
    return None


def make_rounding_stimulus(rng, cycles, reset, cfg):
    """aGSI at Msigma 7 on smooth input, with reserved samples placed so that
    their aGSI sums lie one LSB below a rounding step."""
    lanes = cfg.lanes
    rst_n = np.ones(cycles, dtype=np.int64)
    rst_n[:4] = 0
    tag_base = (1 << TAG_VALID) | (1 << TAG_FORM) | (6 << TAG_ITER_LSB)
    bank = np.zeros((4, lanes), dtype=np.int64)
    bank[0] = rng.integers(int(0.9 * 2**18), int(1.1 * 2**18), lanes)
    for row, width in ((1, HP1_W), (2, HP2_W), (3, HP3_W)):
        limit = 2**(width - 5)
        bank[row] = rng.integers(-limit, limit, lanes)

    samples = cycles * lanes
    n = np.arange(samples)
    phases = rng.uniform(0, 2 * np.pi, 3)
    freqs = rng.uniform(0.02, 0.45, 3) * np.pi
    smooth = sum(a * np.cos(f * n + p) for a, f, p in zip((0.3, 0.2, 0.1), freqs, phases))
    xs = np.round(smooth * 2**16).astype(np.int64)
    xs[:4 * lanes] = 0
    reserved = [m for m in range(4 * lanes, samples) if m % 7 == 0]

    # Targets far enough apart that their windows never overlap
    taps = [int(v) for v in centre(COEF.LPF_Q, cfg.lpf_half)]
    placed = 0
    spacing = 4 * cfg.lpf_half + 16
    target = 8 * cfg.lpf_half + 8 * lanes
    while target < samples - 2 * cfg.lpf_half - 20 * lanes:
        n_res = target - target % 7
        if place_below_step(xs, reserved, n_res, cfg.lpf_half, taps) is not None:
            placed += 1
        target += spacing
    print(f"rounding_{cfg.name}: {placed} aGSI sums placed one LSB below a rounding step")

    tags = np.zeros(cycles, dtype=object)
    x = xs.reshape(cycles, lanes)
    y = np.clip(x + rng.integers(-2**12, 2**12, (cycles, lanes)), -2**17, 2**17 - 1)
    for t in range(cycles):
        mask = sum(1 << lane for lane in range(lanes) if (lanes * t + lane) % 7 == 0)
        tags[t] = tag_base | (mask << TAG_RES_LSB)
    banks = [np.broadcast_to(bank, (cycles, 4, lanes)).copy() for _ in range(2)]
    return rst_n, tags, x, y, banks


# -----------------------------------------------------------------------------
# Directed sets: resets and window edges
# -----------------------------------------------------------------------------
STEPS = [7, 7, 7, 9, 11, 13, 15, 17, 21, 25, 31, 47, 63]
EDGE_ITERATIONS = [6, 3, 7, 5, 4]
RESET_EPOCHS = [30, 26, 41, 1, 24, 35, 3, 28, 19, 33, 2, 45, 27, 9, 38, 25, 16, 31, 17, 29]
RESET_LENGTHS = [1, 2, 1, 3, 4, 1, 6, 2, 9, 1, 3]
GAP_OFFSETS = range(-5, 6)
GAP_LENGTHS = (1, 2, 3)
GAP_EPISODE = 14
SLOT_EPISODE = 12


class Schedule:
    """Reset, valid, modes and placed reserved samples of a directed set."""

    def __init__(self, cycles):
        self.rst_n = np.ones(cycles, dtype=np.int64)
        self.rst_n[:4] = 0
        self.valid = np.ones(cycles, dtype=bool)
        self.form = np.zeros(cycles, dtype=np.int64)
        self.model = np.zeros(cycles, dtype=np.int64)
        self.iteration = np.full(cycles, 6, dtype=np.int64)
        self.placed = set()
        self.closed = set()

    def modes(self, first, last, episode):
        self.form[first:last] = episode % 2
        self.model[first:last] = episode // 2 % 2
        self.iteration[first:last] = EDGE_ITERATIONS[episode % len(EDGE_ITERATIONS)]

    def place(self, position):
        """Reserve one sample unless it comes closer than SPACING to another."""
        if all(abs(position - other) >= SPACING for other in self.placed):
            self.placed.add(position)

    def block(self, block, lanes, cfg):
        """Reserve exactly these lanes of a block."""
        for lane in lanes:
            self.place(cfg.lanes * block + lane)
        self.closed.add(block)


def fill_reserved(rng, schedule, cfg):
    """Per-block reserved masks: the placed samples, and between them a
    sequence whose step changes now and then, kept SPACING clear of every
    placed sample and out of closed blocks."""
    lanes = cfg.lanes
    cycles = len(schedule.rst_n)
    end = cycles * lanes
    reserved = []
    step = SPACING
    position = int(rng.integers(0, SPACING))
    for target in sorted(schedule.placed) + [end + SPACING]:
        while position <= target - SPACING:
            if position // lanes in schedule.closed:
                position += 1
                continue
            reserved.append(position)
            if rng.random() < 0.05:
                step = int(rng.choice(STEPS))
            position += step
        if target < end:
            reserved.append(target)
            position = max(position, target + step)
    masks = np.zeros(cycles, dtype=np.int64)
    for position in reserved:
        masks[position // lanes] |= 1 << (position % lanes)
    return masks


def edge_bank(rng, lanes):
    bank = np.zeros((4, lanes), dtype=np.int64)
    bank[0] = rng.integers(int(0.8 * 2**18), int(1.2 * 2**18), lanes)
    for row, width in ((1, HP1_W), (2, HP2_W), (3, HP3_W)):
        limit = 2**(width - 2)
        bank[row] = rng.integers(-limit, limit, lanes)
    return bank


def edge_blocks(rng, schedule, cfg):
    """Tags, samples and banks of a directed set. Valid blocks carry a smooth
    signal, so a sample that leaks in from an invalid block, a reset cycle or
    an earlier epoch, where the samples are full-scale noise, shows at the
    output."""
    lanes = cfg.lanes
    cycles = len(schedule.rst_n)
    masks = fill_reserved(rng, schedule, cfg)

    n = np.arange(cycles * lanes)
    phases = rng.uniform(0, 2 * np.pi, 3)
    freqs = rng.uniform(0.02, 0.45, 3) * np.pi
    smooth = sum(a * np.cos(f * n + p) for a, f, p in zip((0.3, 0.2, 0.15), freqs, phases))
    smooth = np.round(smooth * 2**16).astype(np.int64).reshape(cycles, lanes)

    tags = np.zeros(cycles, dtype=object)
    x = np.zeros((cycles, lanes), dtype=np.int64)
    y = np.zeros((cycles, lanes), dtype=np.int64)
    banks = [np.zeros((cycles, 4, lanes), dtype=np.int64) for _ in range(2)]
    bank_now = [edge_bank(rng, lanes), edge_bank(rng, lanes)]
    last_use = [-1000, -1000]
    bank_sel = 0

    for t in range(cycles):
        # bank flips, idle bank rewritten once no block in flight can read it
        if rng.random() < 1 / 60:
            bank_sel ^= 1
        other = bank_sel ^ 1
        if rng.random() < 1 / 30 and t - last_use[other] > 24:
            bank_now[other] = edge_bank(rng, lanes)
        last_use[bank_sel] = t
        for index in range(2):
            banks[index][t] = bank_now[index]

        # modes, with a few blocks off the mode of their neighbours
        iteration = int(schedule.iteration[t])
        if rng.random() < 0.03:
            iteration = int(rng.integers(0, 1 << TAG_ITER_W))
        form = int(schedule.form[t]) ^ int(rng.random() < 0.03)
        model = int(schedule.model[t]) ^ int(rng.random() < 0.03)
        valid = int(schedule.valid[t])

        tag = valid << TAG_VALID
        tag |= bank_sel << TAG_BANK
        tag |= model << TAG_MODEL
        tag |= form << TAG_FORM
        tag |= iteration << TAG_ITER_LSB
        if rng.random() < 0.05:
            tag |= int(rng.integers(0, 1 << TAG_EVT_W)) << TAG_EVT_LSB
        if rng.random() < 0.05:
            tag |= int(rng.integers(0, 1 << LANES)) << TAG_CLIP_LSB
        tag |= int(masks[t]) << TAG_RES_LSB
        tags[t] = tag

        # samples, reserved lanes hold the previous iterate or zero
        if valid and schedule.rst_n[t]:
            xs = smooth[t] + rng.integers(-2**9, 2**9, lanes)
            if rng.random() < 0.5:
                xs = np.where([masks[t] >> lane & 1 for lane in range(lanes)], 0, xs)
            ys = np.clip(xs + rng.integers(-2**12, 2**12, lanes), -2**17, 2**17 - 1)
        else:
            xs = rng.integers(-2**17, 2**17, lanes)
            ys = rng.integers(-2**17, 2**17, lanes)
        x[t] = xs
        y[t] = ys
    return tags, x, y, banks


def make_reset_edges(rng, cycles, cfg):
    """Resets of one to nine clocks between epochs of 1 to 45 blocks, with
    traffic going on through every reset. The first block of each epoch is
    reserved on a lane that moves from epoch to epoch, so its window and the
    windows of the next blocks reach back across the reset, and the last
    block before a reset is reserved on its highest lane. Every fourth epoch
    starts with a one-block gap, and every fourth ends with one."""
    lanes = cfg.lanes
    plan = Schedule(cycles)
    t = 4
    episode = 0
    while t < cycles:
        epoch = RESET_EPOCHS[episode % len(RESET_EPOCHS)]
        length = RESET_LENGTHS[episode % len(RESET_LENGTHS)]
        last = min(t + epoch, cycles)
        plan.modes(t, last, episode)
        first = t
        if episode % 4 == 1:
            plan.valid[t] = False
            first = min(t + 1, last - 1)
        if episode % 4 == 3:
            plan.valid[last - 1] = False
        plan.place(lanes * first + 5 * episode % lanes)
        plan.place(lanes * (last - 1) + lanes - 1)

        reset = slice(last, min(last + length, cycles))
        plan.rst_n[reset] = 0
        plan.valid[reset] = rng.random(plan.valid[reset].size) < 0.75
        t = last + length
        episode += 1
    tags, x, y, banks = edge_blocks(rng, plan, cfg)
    return plan.rst_n, tags, x, y, banks


def edge_patterns(cfg):
    """Reserved lanes of a target block: each lane whose Pass 1 window reaches
    the newest or the oldest block alone, and the patterns that fill every
    slot."""
    lanes = cfg.lanes
    singles = [lane for lane in range(lanes)
               if cfg.newest(lane) == cfg.newest(lanes - 1)
               or cfg.oldest(lane) == cfg.oldest(0)]
    patterns = [[lane] for lane in singles]
    for first in range(SPACING):
        pattern = list(range(first, lanes, SPACING))
        if len(pattern) == cfg.slots > 1:
            patterns.append(pattern)
    high = min(lane for lane in singles if cfg.newest(lane) == cfg.newest(lanes - 1))
    if cfg.slots > 1 and high >= SPACING:
        patterns.append([high - SPACING, high])
    return patterns


def make_gap_edges(rng, cycles, cfg):
    """Valid gaps of one to three blocks that start at every offset from five
    blocks before to five blocks after a reserved target block, for every
    pattern of edge_patterns. A gap over the target itself leaves its reserved
    lanes unused."""
    patterns = edge_patterns(cfg)
    episodes = len(patterns) * len(GAP_OFFSETS) * len(GAP_LENGTHS)
    plan = Schedule(4 + episodes * GAP_EPISODE)
    episode = 0
    for pattern in patterns:
        for offset in GAP_OFFSETS:
            for length in GAP_LENGTHS:
                start = 4 + episode * GAP_EPISODE
                target = start + GAP_EPISODE // 2
                plan.modes(start, start + GAP_EPISODE, episode)
                plan.iteration[start:start + GAP_EPISODE] = 6
                plan.block(target, pattern, cfg)
                plan.valid[target + offset:target + offset + length] = False
                episode += 1
    tags, x, y, banks = edge_blocks(rng, plan, cfg)
    return plan.rst_n, tags, x, y, banks


def slot_targets(cfg):
    """(lane, slot, pattern, dense pattern) for every lane at every slot it
    can hold. The dense pattern steps by SPACING, the other by the largest
    step that still puts the lane in its slot."""
    targets = []
    for slot in range(cfg.slots):
        for lane in range(slot * SPACING, cfg.lanes):
            if slot == 0:
                sparse = [lane]
            else:
                step = max(s for s in range(SPACING, lane // slot + 1) if s % 2)
                sparse = list(range(lane - slot * step, cfg.lanes, step))
            dense = list(range(lane - slot * SPACING, cfg.lanes, SPACING))
            targets.append((lane, slot, sparse, dense))
    return targets


def make_slot_sweep(rng, cycles, cfg):
    """Every lane at every slot, in both forms and both models, with the
    Pass 1 window of the lane whole, with its newest block invalid, with the
    block before the newest invalid, and with its oldest block invalid. The
    second and fourth of these use the dense pattern."""
    targets = slot_targets(cfg)
    contexts = 4
    episodes = len(targets) * 4 * contexts
    plan = Schedule(4 + episodes * SLOT_EPISODE)
    episode = 0
    for lane, slot, sparse, dense in targets:
        for form in range(2):
            for model in range(2):
                for context in range(contexts):
                    start = 4 + episode * SLOT_EPISODE
                    target = start + SLOT_EPISODE // 2 - 1
                    span = slice(start, start + SLOT_EPISODE)
                    plan.form[span] = form
                    plan.model[span] = model
                    plan.iteration[span] = EDGE_ITERATIONS[episode % len(EDGE_ITERATIONS)]
                    plan.block(target, dense if context % 2 else sparse, cfg)
                    if context == 1:
                        plan.valid[target + cfg.newest(lane)] = False
                    if context == 2:
                        plan.valid[target + cfg.newest(lane) - 1] = False
                    if context == 3:
                        plan.valid[target + cfg.oldest(lane)] = False
                    episode += 1
    tags, x, y, banks = edge_blocks(rng, plan, cfg)
    return plan.rst_n, tags, x, y, banks


EDGE_MAKERS = {
    "reset_edges": make_reset_edges,
    "gap_edges": make_gap_edges,
    "slot_sweep": make_slot_sweep,
}


def edge_counts(rst_n, tags, expected, stage, cfg):
    """Reserved lanes compared at the output of an active block, those whose
    Pass 1 window reached an invalid block or one from before a reset, those
    with the newest block of the window unreadable, and the fewest compared
    at any lane and slot."""
    lanes = cfg.lanes
    cycles = len(rst_n)
    epoch = np.cumsum(np.concatenate([[0], np.diff(rst_n) > 0]))
    readable = np.array([int(tag) >> TAG_VALID & 1 for tag in tags], dtype=bool) & (rst_n == 1)
    counts = {"compared": 0, "window_edge": 0, "before_reset": 0, "newest_unread": 0}
    per_slot = {(lane, slot): 0 for slot in range(cfg.slots)
                for lane in range(slot * SPACING, lanes)}

    def read(block, home):
        return 0 <= block < cycles and readable[block] and epoch[block] == epoch[home]

    for cycle, (check, tag, _, _) in enumerate(expected):
        block = cycle - LAT_STAGE
        if not check or not tag >> TAG_VALID & 1:
            continue
        if min(tag >> TAG_ITER_LSB & ITER_MASK, 6) < stage:
            continue
        reserved = [lane for lane in range(lanes) if tag >> (TAG_RES_LSB + lane) & 1]
        for slot, lane in enumerate(reserved):
            counts["compared"] += 1
            per_slot[(lane, slot)] += 1
            reach = range(block + cfg.oldest(lane), block + cfg.newest(lane) + 1)
            if not all(read(other, block) for other in reach):
                counts["window_edge"] += 1
            if block + cfg.oldest(lane) < 0 or epoch[block + cfg.oldest(lane)] != epoch[block] \
                    or not rst_n[block + cfg.oldest(lane)]:
                counts["before_reset"] += 1
            if not read(block + cfg.newest(lane), block):
                counts["newest_unread"] += 1
    resets = int(np.sum(np.diff(rst_n[3:]) < 0))
    fewest = min(per_slot.values())
    return (f"{resets} resets in traffic, {counts['compared']} reserved lanes compared, "
            f"{counts['window_edge']} with the window reaching an unreadable block, "
            f"{counts['before_reset']} of them before a reset, "
            f"{counts['newest_unread']} with its newest block unreadable, "
            f"at least {fewest} at each of {len(per_slot)} lane and slot pairs")


# -----------------------------------------------------------------------------
# Stage equations over one reset epoch
# -----------------------------------------------------------------------------
def stage_epoch(first, last, tags, x, y, banks, stage, cfg):
    """Outputs of blocks first..last-1; blocks outside the range are invalid."""
    lanes = cfg.lanes
    count = last - first + 2 * PAD_BLOCKS
    block_tag = [0] * count
    for index in range(count):
        t = first - PAD_BLOCKS + index
        if first <= t < last:
            block_tag[index] = int(tags[t])
    valid = np.array([tag >> TAG_VALID & 1 for tag in block_tag], dtype=bool)
    samples = count * lanes

    xs = np.zeros(samples, dtype=np.int64)
    ys = np.zeros(samples, dtype=np.int64)
    res = np.zeros(samples, dtype=bool)
    form = np.zeros(samples, dtype=np.int64)
    model = np.zeros(samples, dtype=np.int64)
    terms = np.zeros((4, samples), dtype=np.int64)
    for index in range(count):
        if not valid[index]:
            continue
        t = first - PAD_BLOCKS + index
        tag = block_tag[index]
        span = slice(index * lanes, (index + 1) * lanes)
        xs[span] = x[t]
        ys[span] = y[t]
        res[span] = [(tag >> (TAG_RES_LSB + lane)) & 1 for lane in range(lanes)]
        form[span] = tag >> TAG_FORM & 1
        model[span] = tag >> TAG_MODEL & 1
        terms[:, span] = banks[tag >> TAG_BANK & 1][t]

    # Pass 1
    lpf_half = cfg.lpf_half
    rg, rg_clip = sat(rnd(convolve(xs, centre(COEF.LPF_Q, lpf_half)), 20), X_W)
    agsi_taps = centre(COEF.LPF_Q, lpf_half)
    r_value = rg.copy()
    r_clip = rg_clip.copy()
    reserved = np.flatnonzero(res)
    for n in reserved:
        if not form[n]:
            continue
        correction = 0
        for j in reserved[(reserved >= n - lpf_half) & (reserved < n)]:
            correction += agsi_taps[lpf_half + (n - j)] * (int(rg[j]) - int(xs[j]))
        value, clamped = sat(np.int64(rnd(int(rg[n]) * 2**20 + correction, 20)), X_W)
        r_value[n] = value
        r_clip[n] = clamped

    # Pass 2
    xr = np.where(res, r_value, xs)
    timing = [centre(c, cfg.vdf_half) for c in (COEF.VDF_T_C1, COEF.VDF_T_C2, COEF.VDF_T_C3)]
    band = [centre(c, cfg.vdf_half) for c in (COEF.VDF_B_C1, COEF.VDF_B_C2, COEF.VDF_B_C3)]
    v = []
    for level in range(3):
        v_timing = convolve(xr, timing[level])
        v_band = convolve(xr, band[level])
        v.append(sat(rnd(np.where(model == 1, v_band, v_timing), 20), V_W)[0])
    total = terms[0] * ys * 16 - terms[1] * v[0] - terms[2] * v[1] - terms[3] * v[2]
    x_prime, x_prime_clip = sat(rnd(total, 22), X_W)

    outputs = {}
    for index in range(PAD_BLOCKS, count - PAD_BLOCKS):
        t = first - PAD_BLOCKS + index
        tag = block_tag[index]
        span = slice(index * lanes, (index + 1) * lanes)
        iteration = min(tag >> TAG_ITER_LSB & ITER_MASK, 6)
        if not valid[index]:
            outputs[t] = (tag, [0] * lanes, [0] * lanes)
            continue
        if iteration < stage:
            outputs[t] = (tag, list(xs[span]), list(ys[span]))
            continue
        lanes_out = np.where(res[span], r_value[span], x_prime[span])
        clips = np.where(res[span], r_clip[span], x_prime_clip[span])
        clip_bits = sum(int(c) << lane for lane, c in enumerate(clips))
        window = valid[index - cfg.winv_back:index + cfg.winv_ahead + 1]
        tag |= clip_bits << TAG_CLIP_LSB
        if not window.all():
            tag |= 1 << TAG_WINV
        outputs[t] = (tag, list(lanes_out), list(ys[span]))
    return outputs


def expected_stream(rst_n, tags, x, y, banks, stage, cfg):
    lanes = cfg.lanes
    cycles = len(rst_n)
    outputs = {}
    t = 0
    while t < cycles:
        if not rst_n[t]:
            t += 1
            continue
        first = t
        while t < cycles and rst_n[t]:
            t += 1
        outputs.update(stage_epoch(first, t, tags, x, y, banks, stage, cfg))

    expected = []
    for cycle in range(cycles):
        block = cycle - LAT_STAGE
        flight = rst_n[max(block, 0):cycle]
        if block < 0 or not flight.all():
            expected.append((cycle > 0, 0, [0] * lanes, [0] * lanes))
        else:
            tag, xo, yo = outputs[block]
            expected.append((True, tag, xo, yo))
    return expected


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def write_words(path, words, bits):
    digits = (bits + 3) // 4
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{word:0{digits}x}\n")


def write_set(build, name, seed, cycles, reset, cfg):
    lanes = cfg.lanes
    rng = np.random.default_rng(seed)
    if name in EDGE_MAKERS:
        rst_n, tags, x, y, banks = EDGE_MAKERS[name](rng, cycles, cfg)
        cycles = len(rst_n)
    else:
        maker = make_rounding_stimulus if name == "rounding" else make_stimulus
        rst_n, tags, x, y, banks = maker(rng, cycles, reset, cfg)
    expected = expected_stream(rst_n, tags, x, y, banks, STAGE, cfg)

    name = f"{name}_{cfg.name}"
    prefix = build / name
    write_words(f"{prefix}_rst.hex", [int(v) for v in rst_n], 1)
    write_words(f"{prefix}_tag.hex", [int(v) for v in tags], TAG_W)
    write_words(f"{prefix}_x.hex", [pack(row, X_W) for row in x], lanes * X_W)
    write_words(f"{prefix}_y.hex", [pack(row, X_W) for row in y], lanes * X_W)
    for index, label in enumerate("ab"):
        words = []
        for t in range(cycles):
            bank = banks[index][t]
            word = pack(bank[0], HINV_W)
            word |= pack(bank[1], HP1_W) << (lanes * HINV_W)
            word |= pack(bank[2], HP2_W) << (lanes * (HINV_W + HP1_W))
            word |= pack(bank[3], HP3_W) << (lanes * (HINV_W + HP1_W + HP2_W))
            words.append(word)
        write_words(f"{prefix}_bank_{label}.hex", words,
                    lanes * (HINV_W + HP1_W + HP2_W + HP3_W))
    write_words(f"{prefix}_check.hex", [int(e[0]) for e in expected], 1)
    write_words(f"{prefix}_exp_tag.hex", [e[1] for e in expected], TAG_W)
    write_words(f"{prefix}_exp_x.hex", [pack(e[2], X_W) for e in expected], lanes * X_W)
    write_words(f"{prefix}_exp_y.hex", [pack(e[3], X_W) for e in expected], lanes * X_W)
    (build / f"{name}_meta.txt").write_text(f"{cycles} {STAGE}\n")

    active = sum(1 for e in expected
                 if e[1] >> TAG_VALID & 1 and min(e[1] >> TAG_ITER_LSB & ITER_MASK, 6) >= STAGE)
    clipped = sum(bin(e[1] >> TAG_CLIP_LSB & LANE_MASK).count("1") for e in expected)
    print(f"{name}: {cycles} cycles, {active} active blocks, {clipped} clip flags out")
    print(f"{name}: {edge_counts(rst_n, tags, expected, STAGE, cfg)}")


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 1
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    for name, seed, cycles, reset in SETS:
        for cfg in CONFIGS:
            write_set(build, name, seed, cycles, reset, cfg)
    return 0


if __name__ == "__main__":
    sys.exit(main())
