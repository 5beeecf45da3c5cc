#!/usr/bin/env python3
# =============================================================================
# check.py : post-run check of a top-level test
# =============================================================================
"""Usage: check.py <run_dir>

Replays <run_dir>/timeline.txt through the bit-accurate model and compares
the expectation with <run_dir>/observed.txt record by record. For target
tests it also measures SNDR and interleave spurs on the observed beats and
compares them with the double-precision model run on the same 12-bit codes.
Prints TEST PASSED (exit 0) or TEST FAILED <reasons>. A run that equals the
model and fails only on figures of the requirements also prints TARGET MISSED
<reasons> and exits with TARGET_EXIT, any other failure exits with 1.
"""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
if str(ROOT) not in sys.path:
    sys.path.insert(0, str(ROOT))

RANK = {"B": 0, "I": 1, "Q": 2, "E": 3}
SHOWN = 8
SPUR_LIMIT_DBFS = -80.0
SNDR_MARGIN_DB = 1.0
MOVE_LIMIT = 1e-3
# cycles before the events over which the converged parameter values are taken
SETTLED_CYCLES = 1024
PARAM_LSB = 2.0 ** -22
TUSER_CLIP = 16
TUSER_REJECT = 34
TUSER_OOB = 35
# T0 of a reserved sample is the cycle its block reaches the port plus LAT_INGEST
LAT_INGEST = 2
REG_CTRL = 0x004
CTRL_RESET = 0x168
REG_LANE_DELAY = 0x010
REG_MU = 0x014
REG_COMMIT_INTERVAL = 0x02C
COMMIT_INTERVAL_RESET = 0x400
REG_CMD = 0x030
REG_GUARD_CTRL = 0x04C
GUARD_CTRL_RESET = 0x2
# The estimate written back in cycle T0+15 is seen by a commit from T0+16
WRITE_BACK_SEEN = 16
# A commit requested this many clocks before the first block of a target 1
# window has flipped its bank before it, even behind the hold-off of a
# previous commit (start within 128 + 61 clocks, flip 61 clocks later)
BANK_SETTLE = 256
# The replaced count must lie within this many binomial standard deviations
SHARE_SIGMAS = 4.0
# blocks after the tone starts before its power reaches the threshold, and
# after it ends before the power has fallen below it
OOB_RISE_BLOCKS = 8
OOB_FALL_BLOCKS = 80
# Target of each target test, and the sizes the requirements fix
TARGET_TESTS = {"target1_accuracy": "1", "target3_robustness": "3"}
FFT_POINTS = 65536
EVENT_SAMPLES = {"burst": 1000, "tone": 5000}
REPLACED_SHARE = 0.01
# Figures the testbench measures and notes in meta.txt, with their limits
FIGURE_NOTES = {"target2": 1e-6, "convergence": 1e-6, "oob_missed": 1}
TARGET_EXIT = 3


class CheckError(Exception):
    pass


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def read_meta(run_dir):
    path = run_dir / "meta.txt"
    if not path.is_file():
        raise CheckError(f"{path} is missing")
    meta = {"event": [], "spoiled": set(), "missed": []}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        key, _, value = line.partition(" ")
        if key == "event":
            meta["event"].append(value.split())
        elif key == "missed":
            meta["missed"].append(value.strip())
        elif key == "spoiled":
            meta["spoiled"].add(int(value, 16))
        else:
            meta[key] = value.strip()
    if "errors" not in meta:
        raise CheckError("meta.txt has no errors line, so the simulation did not finish")
    return meta


def read_records(path):
    """Observation records as (cycle, rank, kind, fields), canonically ordered."""
    records = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if fields[0] not in RANK or len(fields) < 3:
            raise CheckError(f"{path.name} line {number}: cannot parse {line!r}")
        try:
            cycle = int(fields[1], 16)
            values = tuple(int(f, 16) for f in fields[2:])
        except ValueError:
            raise CheckError(f"{path.name} line {number}: not hexadecimal: {line!r}") from None
        records.append((cycle, RANK[fields[0]], fields[0], values))
    records.sort(key=lambda r: (r[0], r[1]))
    return records


def read_timeline(path):
    """Port codes, valid and over-range bits, APB writes and resets of the timeline."""
    codes, valid, ovr, writes, resets = {}, {}, {}, [], []
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        cycle = int(fields[1], 16)
        if fields[0] == "C":
            raw = fields[4]
            lanes = [int(raw[3 * (15 - k):3 * (15 - k) + 3], 16) for k in range(16)]
            codes[cycle] = np.array([c - 4096 if c >= 2048 else c for c in lanes])
            valid[cycle] = int(fields[2], 16)
            ovr[cycle] = int(fields[3], 16)
        elif fields[0] == "W":
            writes.append((cycle, int(fields[2], 16), int(fields[3], 16), int(fields[4], 16)))
        elif fields[0] == "R":
            resets.append(cycle)
    return codes, valid, ovr, writes, resets


def read_ideal(path):
    ideal = {}
    for line in path.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        ideal[int(fields[0], 16)] = np.array([float(v) for v in fields[1:17]])
    return ideal


# -----------------------------------------------------------------------------
# Exact match (property 1)
# -----------------------------------------------------------------------------
def describe(record):
    if record is None:
        return "nothing"
    cycle, _, kind, values = record
    if kind == "B":
        return f"B cycle {cycle} tdata {values[0]:064x} tuser {values[1]:010x}"
    if kind == "I":
        irq = values[2] if len(values) > 2 else "missing"
        return f"I cycle {cycle} inject {values[0]:04x} dac {values[1]:03x} irq {irq}"
    if kind == "Q":
        return f"Q cycle {cycle} addr {values[0]:03x} rdata {values[1]:08x} pslverr {values[2]}"
    return f"E cycle {cycle} addr {values[0]:03x} pslverr {values[1]}"


def lane_diff(expected, observed):
    """Lanes and TUSER fields in which two beats differ."""
    notes = []
    for k in range(16):
        e = (expected[3][0] >> (16 * k)) & 0xFFFF
        o = (observed[3][0] >> (16 * k)) & 0xFFFF
        if e != o:
            es = e - 65536 if e >= 32768 else e
            os_ = o - 65536 if o >= 32768 else o
            notes.append(f"lane {k}: {es} vs {os_}")
    if expected[3][1] != observed[3][1]:
        notes.append(f"tuser {expected[3][1]:010x} vs {observed[3][1]:010x}")
    return ", ".join(notes[:6])


def compare(expected, observed):
    mismatches = []
    for index in range(max(len(expected), len(observed))):
        e = expected[index] if index < len(expected) else None
        o = observed[index] if index < len(observed) else None
        if e != o:
            mismatches.append((e, o))
    return mismatches


def report_mismatches(mismatches):
    print(f"exact match: {len(mismatches)} records differ; first cases:")
    for e, o in mismatches[:SHOWN]:
        print(f"  expected {describe(e)}")
        print(f"  observed {describe(o)}")
        if e is not None and o is not None and e[2] == "B" and o[2] == "B":
            print(f"    differs in {lane_diff(e, o)}")


def irq_record_gaps(timeline_path, observed):
    """Cycles with rst_n high that have no irq field, and the cycles with irq high."""
    active = set()
    resets = set()
    for line in timeline_path.read_text().splitlines():
        if line[:2] == "C ":
            active.add(int(line.split(None, 2)[1], 16))
        elif line[:2] == "R ":
            resets.add(int(line.split()[1], 16))
    active -= resets
    recorded = {cycle for cycle, _, kind, values in observed if kind == "I" and len(values) == 3}
    high = sum(1 for _, _, kind, values in observed
               if kind == "I" and len(values) == 3 and values[2])
    return sorted(active - recorded), len(active & recorded), high


def run_replay(run_dir, python, trace=None):
    expected = run_dir / "expected.txt"
    command = [python, "-m", "dv.model.replay", str(run_dir / "timeline.txt"), str(expected)]
    if trace is not None:
        command += ["--trace", str(trace)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        tail = (result.stderr or result.stdout).strip().splitlines()
        raise CheckError("replay failed: " + (tail[-1] if tail else f"exit {result.returncode}"))
    return expected


# -----------------------------------------------------------------------------
# Target metrics
# -----------------------------------------------------------------------------
def register_trace(writes, start, end, addr, reset_value, delay=1):
    """Register value in force for every cycle of [start, end).

    A write holds from the cycle after its access phase. The settings of the
    inject timeline reach it one cycle later (delay 2).
    """
    values = np.full(end - start, reset_value, dtype=np.int64)
    value = reset_value
    for cycle, a, data, strb in sorted(writes):
        if a != addr or cycle < start:
            continue
        for byte in range(4):
            if (strb >> byte) & 1:
                value = (value & ~(0xFF << (8 * byte))) | (data & (0xFF << (8 * byte)))
        if cycle + delay < end:
            values[max(cycle + delay - start, 0):] = value
    return values


def commit_requests(writes, reset_end, end):
    """Cycles in [reset_end, end) with a commit request from CMD.COMMIT or the timer.

    The timer follows the Merak-TIADC Parameter Bank, section 2.1. Model
    changes and rollbacks, which also request commits, are not modelled.
    """
    ctrl = register_trace(writes, reset_end, end, REG_CTRL, CTRL_RESET)
    interval = register_trace(writes, reset_end, end, REG_COMMIT_INTERVAL, COMMIT_INTERVAL_RESET)
    requests = [cycle + 1 for cycle, addr, data, strb in writes
                if addr == REG_CMD and strb & 1 and data & 1 and reset_end <= cycle + 1 < end]
    timer = 0
    for offset in range(end - reset_end):
        if ctrl[offset] & 3:
            timer = 0
        elif timer + 1 >= max(int(interval[offset]) & 0xFFFFF, 128):
            requests.append(reset_end + offset)
            timer = 0
        else:
            timer += 1
    return sorted(requests)


def double_model_output(obs, codes, writes, reset_end, first, count, lead, spoiled,
                        bank_start=None):
    """Estimate from the reserved codes and compensate, in double precision.

    Reserved samples that the testbench spoiled, and clipped ones, are left
    out of the estimate, as a perfect guard would. The estimator updates in
    auto mode only, with CTRL and MU as sampled in T0 of each slot. With
    bank_start, the start cycle of the one commit in force over the window,
    the whole window is compensated with the estimate that commit snapshots.
    Otherwise the estimate taken at the start of the window and the running
    estimate taken every COMMIT_INTERVAL cycles, as the banks of the design
    do, give two compensated windows. Returns the window with the estimate
    frozen at its start, the committed window, the estimate at the start of
    the window and the interval (None for one bank).
    """
    from dv.model import double_model as dm

    filters = dm.designed_filters()
    end = first + count // 16
    cycles = np.arange(reset_end, end)
    slot_end = end + lead + LAT_INGEST + 1
    freq = register_trace(writes, reset_end, end, 0x01C, 0x09800000, delay=2)
    trim_phase = register_trace(writes, reset_end, end, 0x024, 0, delay=2)
    trim_amp = register_trace(writes, reset_end, end, 0x028, 0x8000)
    ctrl = register_trace(writes, reset_end, slot_end, REG_CTRL, CTRL_RESET)
    mu = register_trace(writes, reset_end, slot_end, REG_MU, 0x10000)
    zeta = register_trace(writes, reset_end, slot_end, 0x018, 0x432)
    if bank_start is None:
        interval = int(register_trace(writes, reset_end, end, REG_COMMIT_INTERVAL, 0)
                       [first - reset_end])
        interval = interval if 0 < interval < count // 16 else count // 16
        boundaries = list(range(first, end, interval))
    else:
        interval = None
        boundaries = [first]
    phase = np.zeros(len(cycles), dtype=np.int64)
    phase[1:] = np.cumsum(16 * freq[:-1]) % (1 << 32)

    # Estimate, with a snapshot at the start of every commit interval
    snapshots = {}
    bank = None
    strobes = {r[0]: r[3][0] for r in obs if r[2] == "I"}
    gamma = np.zeros((16, 3))
    gains_cache = {}
    for index, cycle in enumerate(cycles):
        block = int(cycle) + lead
        slot = block + LAT_INGEST - reset_end
        while boundaries and block >= boundaries[0]:
            snapshots[boundaries.pop(0)] = gamma.copy()
        if bank_start is not None and bank is None \
                and slot + WRITE_BACK_SEEN > bank_start - reset_end:
            bank = gamma.copy()
        mask = strobes.get(int(cycle), 0)
        if not mask or block not in codes or ctrl[slot] & 3:
            continue
        f = int(freq[index])
        if f not in gains_cache:
            gains_cache[f] = dm.subfilter_gains(filters, 2 * np.pi * f / 2 ** 32)
        for lane in range(16):
            code = codes[block][lane]
            if mask >> lane & 1 and 16 * block + lane not in spoiled and -2048 < code < 2047:
                theta = 2 * np.pi * ((int(phase[index]) + lane * f + int(trim_phase[index]))
                                     % (1 << 32)) / 2 ** 32
                sigma = code / 2048.0
                gamma[lane], _ = dm.update(gamma[lane], sigma, gains_cache[f],
                                           trim_amp[index] / 65536.0, theta,
                                           mu[slot] / 65536.0, zeta[slot] / 2 ** 30)
    for boundary in boundaries:
        snapshots[boundary] = gamma.copy()
    if bank_start is not None and bank is None:
        bank = gamma.copy()

    # Compensation of each interval with the margin of the stage windows
    margin = 64

    def compensate(segment_first, segment_end, parameters):
        blocks = range(segment_first - margin, segment_end + margin)
        y = np.concatenate([codes[b] / 2048.0 for b in blocks])
        reserved = np.zeros(len(y), dtype=bool)
        for i, b in enumerate(blocks):
            mask = strobes.get(b - lead, 0)
            for lane in range(16):
                reserved[16 * i + lane] = bool(mask >> lane & 1)
        out = dm.compensate(y, parameters[:, 0], parameters[:, 1], parameters[:, 2], reserved,
                            filters, "agsi", 6)
        return out[-1][16 * margin:16 * (margin + segment_end - segment_first)]

    frozen = compensate(first, end, snapshots[first])
    if bank_start is not None:
        return frozen, compensate(first, end, bank), bank, None
    committed = np.concatenate([compensate(b, min(b + interval, end), snapshots[b])
                                for b in range(first, end, interval)])
    return frozen, committed, snapshots[first], interval


def sndr(ideal, estimate, keep):
    err = np.sum((ideal[keep] - estimate[keep]) ** 2)
    return 10.0 * np.log10(np.sum(ideal[keep] ** 2) / max(err, 1e-300))


def target_metrics(run_dir, meta, obs):
    """Returns a list of failure reasons."""
    from dv.model import double_model as dm

    failures = []
    latency = int(meta["latency"])
    first = int(meta["metrics_from"], 16)
    count = 16 * int(meta["metrics_beats"])
    lead = int(meta.get("lead", "0"))
    tones = [2.0 * np.pi * i / 25.0 for i in range(1, 11)]
    codes, _, _, writes, resets = read_timeline(run_dir / "timeline.txt")
    ideal = read_ideal(run_dir / "ideal.txt")
    reset_end = max(resets) + 1

    beats = {r[0]: r[3] for r in obs if r[2] == "B"}
    observed = np.zeros(count)
    truth = np.zeros(count)
    for i in range(count // 16):
        block = first + i
        beat = beats.get(block + latency)
        if beat is None or block not in ideal:
            raise CheckError(f"no beat at the fixed latency for block {block} of the "
                             "measurement window")
        for lane in range(16):
            word = (beat[0] >> (16 * lane)) & 0xFFFF
            observed[16 * i + lane] = (word - 65536 if word >= 32768 else word) / 32768.0
        truth[16 * i:16 * i + 16] = ideal[block]

    keep = np.ones(count, dtype=bool)
    for kind, start, stop in meta["event"]:
        start, stop = int(start, 16), int(stop, 16)
        lo, hi = max(start - 16 * first - 1024, 0), min(stop - 16 * first + 1024, count)
        if hi > lo:
            keep[lo:hi] = False
    if keep.sum() < count // 4:
        raise CheckError("too few samples outside the events for SNDR")

    # Target 1 is measured on one committed bank
    bank_start = None
    if meta.get("target") == "1":
        end = first + count // 16
        requests = commit_requests(writes, reset_end, end)
        before = [r for r in requests if r <= first - BANK_SETTLE]
        inside = [r for r in requests if r > first - BANK_SETTLE]
        if not before or inside:
            raise CheckError(f"target 1 window from block {first} is not under one bank: commit "
                             f"requests {before[-1:]} before it and {inside[:4]} within "
                             f"{BANK_SETTLE} clocks of it or inside it")
        bank_start = before[-1] + 1
        mu = register_trace(writes, reset_end, end, REG_MU, 0x10000)
        print(f"target 1: one bank, committed from cycle {bank_start}, MU {mu[0] / 65536:.4g} "
              f"from reset, {mu[bank_start - reset_end] / 65536:.4g} at the commit")

    frozen, reference, gamma, interval = double_model_output(
        obs, codes, writes, reset_end, first, count, lead, meta["spoiled"], bank_start)
    sndr_rtl = sndr(truth, observed, keep)
    sndr_ref = sndr(truth, reference, keep)
    sndr_frozen = sndr(truth, frozen, keep)
    spur_rtl, bin_rtl = dm.interleave_spur(observed, tones)
    spur_ref, bin_ref = dm.interleave_spur(reference, tones)
    source = (f"the estimate committed in cycle {bank_start}" if interval is None
              else f"its estimate taken every {interval} cycles")
    print(f"target metrics over {int(keep.sum())} samples from block {first}, plant noise "
          f"{meta.get('noise_lsb', '0')} LSB rms:")
    print(f"  SNDR RTL {sndr_rtl:.2f} dB, double-precision model {sndr_ref:.2f} dB with "
          f"{source} (margin {SNDR_MARGIN_DB} dB), {sndr_frozen:.2f} dB with the estimate "
          "frozen at the first block")
    print(f"  worst interleave spur RTL {spur_rtl:.1f} dBFS at bin {bin_rtl} "
          f"({bin_rtl / count:.4f} fs), model {spur_ref:.1f} dBFS at bin {bin_ref} "
          f"(limit {SPUR_LIMIT_DBFS} dBFS)")
    print(f"  double-model estimate alpha {np.round(gamma[:4, 0], 4)} beta "
          f"{np.round(gamma[:4, 1], 4)} phi {np.round(gamma[:4, 2], 4)} (lanes 0..3)")
    if sndr_rtl < sndr_ref - SNDR_MARGIN_DB:
        failures.append(f"SNDR {sndr_rtl:.2f} dB more than {SNDR_MARGIN_DB} dB below the "
                        f"double-precision model's {sndr_ref:.2f} dB")
    if meta.get("target") == "1" and spur_rtl >= SPUR_LIMIT_DBFS:
        failures.append(f"interleave spur {spur_rtl:.1f} dBFS not below {SPUR_LIMIT_DBFS} dBFS")
    return failures


# -----------------------------------------------------------------------------
# Target 3 from the model's record of the run
# -----------------------------------------------------------------------------
def parameter_moves(trace, reference_cycle):
    """Distances of the 48 parameters from their converged values.

    The converged value of a parameter is its mean over the SETTLED_CYCLES
    cycles before the reference cycle, because with thermal noise in the plant
    the state of any single cycle carries the estimator's own jitter. Returns
    the largest distance of each parameter from it in the reference cycle and
    at every later write, the largest distance inside the averaging span, the
    largest move from the state of the reference cycle, and the number of
    later writes.
    """
    state = np.zeros((3, 16), dtype=np.int64)
    writes = sorted(trace["writes"])
    index = 0

    def apply_until(cycle):
        nonlocal index
        while index < len(writes) and writes[index][0] < cycle:
            _, field, k, value = writes[index]
            state[field][k] = value
            index += 1

    span_start = reference_cycle - SETTLED_CYCLES
    settled = np.zeros((SETTLED_CYCLES, 3, 16))
    for offset in range(SETTLED_CYCLES):
        apply_until(span_start + offset)
        settled[offset] = state
    apply_until(reference_cycle)
    converged = settled.mean(axis=0)
    spread = np.abs(settled - converged).max(axis=0)
    reference = state.copy()
    moves = np.abs(reference - converged)
    snapshot = np.zeros((3, 16))
    for _, field, k, value in writes[index:]:
        moves[field][k] = max(moves[field][k], abs(value - converged[field][k]))
        snapshot[field][k] = max(snapshot[field][k], abs(value - reference[field][k]))
    return (moves * PARAM_LSB, spread * PARAM_LSB, snapshot * PARAM_LSB,
            len(writes) - index)


def aligned_blocks(valid, ovr, writes, reset_end, first, last):
    """Valid bit and over-range lanes of the aligned blocks of [first, last).

    Lane k of the aligned block of cycle t comes from port cycle t - D_k, with
    D_k from LANE_DELAY in force in cycle t. A block that takes a lane from
    before the end of reset is invalid, and its over-range lanes count as zero.
    """
    first = max(first, reset_end)
    delays = register_trace(writes, reset_end, last, REG_LANE_DELAY, 0)
    blocks = {}
    for t in range(first, last):
        word = int(delays[t - reset_end])
        good, mask = True, 0
        for k in range(16):
            source = t - ((word >> (2 * k)) & 3)
            if source < reset_end or not valid.get(source, 0):
                good = False
            elif (ovr.get(source, 0) >> k) & 1:
                mask |= 1 << k
        blocks[t] = (good, mask if good else 0)
    return blocks


def overrange_rejections(blocks, reserved, writes, reset_end, first, last):
    """Lanes of each block in [first, last) rejected for over-range.

    Estimator specification, section 7.1: a slot is rejected when its own
    lane, the lane before it (lane 15 of the previous aligned block for lane 0)
    or its lane in any of the H valid blocks before it is over-range, with H
    from GUARD_CTRL[3:0] in T0.
    """
    hold = register_trace(writes, reset_end, last + LAT_INGEST, REG_GUARD_CTRL,
                          GUARD_CTRL_RESET)
    rejected = {}
    for b in range(first, last):
        good, own = blocks.get(b, (False, 0))
        mask = reserved.get(b, 0) if good else 0
        depth = int(hold[b + LAT_INGEST - reset_end]) & 0xF
        history = 0
        for j in range(1, depth + 1):
            history |= blocks.get(b - j, (False, 0))[1]
        before = (own << 1) | (blocks.get(b - 1, (False, 0))[1] >> 15)
        lanes = mask & (own | before | history)
        if lanes:
            rejected[b] = lanes
    return rejected


def flag_check(tuser, blocks, reserved, reject_blocks, first, last):
    """Reconstructed, clipped and reject flags of every beat of the window.

    Interface Specification, section 5.2: every over-range lane carries its
    clipped flag, and a beat carries the reject flag exactly when a reserved
    sample of its block was rejected. Returns a list of failure reasons.
    """
    failures = []
    missing_beats = wrong_reserved = 0
    clip_missing = clip_missing_beats = clip_extra = 0
    reject_missing, reject_extra = [], []
    for b in range(first, last):
        good, ovr = blocks.get(b, (False, 0))
        user = tuser.get(b)
        if not good or user is None:
            missing_beats += 1
            continue
        if user & 0xFFFF != reserved.get(b, 0):
            wrong_reserved += 1
        clipped = (user >> TUSER_CLIP) & 0xFFFF
        lost = ovr & ~clipped
        clip_missing += bin(lost).count("1")
        clip_missing_beats += int(lost != 0)
        clip_extra += bin(clipped & ~ovr).count("1")
        flag = (user >> TUSER_REJECT) & 1
        if b in reject_blocks and not flag:
            reject_missing.append(b)
        elif flag and b not in reject_blocks:
            reject_extra.append(b)
    print(f"target 3: {last - first} beats of the window: {clip_missing} over-range lanes "
          f"without the clipped flag on {clip_missing_beats} beats, {clip_extra} clipped flags "
          f"on lanes in range (saturation on the path), {len(reject_blocks)} beats that must "
          f"carry the reject flag, {len(reject_missing)} without it, {len(reject_extra)} with it "
          "and no rejected reserved sample")
    if missing_beats:
        failures.append(f"{missing_beats} blocks of the window without a valid beat")
    if wrong_reserved:
        failures.append(f"{wrong_reserved} beats whose reconstructed flags differ from the "
                        "strobed lanes")
    if clip_missing:
        failures.append(f"clipped flag missing on {clip_missing} over-range lanes of "
                        f"{clip_missing_beats} beats")
    if reject_missing:
        failures.append(f"reject flag missing on {len(reject_missing)} beats, first block "
                        f"{reject_missing[0]}")
    if reject_extra:
        failures.append(f"reject flag on {len(reject_extra)} beats with no rejected reserved "
                        f"sample, first block {reject_extra[0]}")
    return failures


def burst_report(begin, end, blocks, reserved, ovr_rejected, tuser, hold):
    """Flags of one clipping burst over samples [begin, end). Returns failure reasons."""
    first_block, last_block = begin // 16, (end - 1) // 16
    over = in_range = flagged = 0
    for n in range(begin, end):
        b, k = divmod(n, 16)
        if (blocks.get(b, (False, 0))[1] >> k) & 1:
            over += 1
            flagged += (tuser.get(b, 0) >> (TUSER_CLIP + k)) & 1
        else:
            in_range += 1
    slots = near = carried = 0
    for b in range(first_block, last_block + hold + 2):
        slots += bin(reserved.get(b, 0)).count("1")
        if b in ovr_rejected:
            near += bin(ovr_rejected[b]).count("1")
            carried += (tuser.get(b, 0) >> TUSER_REJECT) & 1
    beats = sum(1 for b in ovr_rejected if first_block <= b <= last_block + hold + 1)
    print(f"target 3: burst at block {first_block}: {last_block - first_block + 1} beats, "
          f"{over} of {end - begin} samples over-range at the ADC and {flagged} of them with "
          f"the clipped flag, {in_range} in range with no flag defined; {near} of {slots} "
          f"reserved samples up to {hold + 1} blocks after it near over-range, on {beats} "
          f"beats, {carried} of them with the reject flag")
    if over == 0:
        return [f"burst at block {first_block} put no sample over range"]
    return []


def replacement_report(meta, obs, trace, tuser, ovr_rejected):
    """Share of replaced reserved samples and the fate of each one.

    A replaced code is rejected, as an outlier or at qualification for
    over-range, with the reject flag on its beat, or accepted with its error
    at or below the relative outlier threshold in force outside acquisition.
    Returns a list of failure reasons.
    """
    failures = []
    start = trace["start"]
    lead = int(meta.get("lead", "0"))
    span_from, span_to, _ = meta["replacement"].split()
    span_from, span_to, rate = int(span_from, 16), int(span_to, 16), REPLACED_SHARE
    replaced, drawn = (int(value) for value in meta["replaced"].split())

    # Share against the binomial spread of the reserved samples of the span
    candidates = sum(1 for r in obs if r[2] == "I" for lane in range(16)
                     if (r[3][0] >> lane) & 1 and span_from <= 16 * (r[0] + lead) + lane < span_to)
    spoiled = sorted(meta["spoiled"])
    inside = [n for n in spoiled if span_from <= n < span_to]
    sigma = np.sqrt(candidates * rate * (1.0 - rate))
    low = candidates * rate - SHARE_SIGMAS * sigma
    high = candidates * rate + SHARE_SIGMAS * sigma
    share = len(inside) / candidates if candidates else 0.0
    print(f"target 3: {len(inside)} of {candidates} reserved samples of the span replaced "
          f"({100 * share:.2f} %), expected {candidates * rate:.1f} within "
          f"{SHARE_SIGMAS:.0f} sigma = {SHARE_SIGMAS * sigma:.1f} ({low:.1f} to {high:.1f}, "
          f"{100 * low / max(candidates, 1):.2f} to {100 * high / max(candidates, 1):.2f} %)")
    if drawn != candidates:
        failures.append(f"testbench drew {drawn} reserved samples for replacement, the strobes "
                        f"give {candidates}")
    if replaced != len(spoiled) or len(inside) != len(spoiled):
        failures.append(f"testbench replaced {replaced} samples, {len(spoiled)} recorded, "
                        f"{len(inside)} inside the span")
    if not low <= len(inside) <= high:
        failures.append(f"{len(inside)} of {candidates} reserved samples replaced, outside "
                        f"{low:.1f} to {high:.1f}")

    # Fate of every replaced sample
    tests = {(t0 + start, lane): (ae, limit, acq, outlier)
             for _, t0, lane, ae, limit, acq, outlier in trace["tests"]}
    outliers = qualified = unflagged = 0
    accepted, unchecked, unused = [], [], []
    for n in inside:
        block, lane = divmod(n, 16)
        result = tests.get((block + LAT_INGEST, lane))
        flag = (tuser.get(block, 0) >> TUSER_REJECT) & 1
        if result is not None:
            ae, limit, acq, outlier = result
            if outlier:
                outliers += 1
                unflagged += int(not flag)
            elif acq or limit < 0 or ae > limit:
                unchecked.append(n)
            else:
                accepted.append((ae, limit))
        elif (ovr_rejected.get(block, 0) >> lane) & 1:
            qualified += 1
            unflagged += int(not flag)
        else:
            unused.append(n)
    largest = max(accepted) if accepted else (0, 0)
    ratio = max(ae / limit for ae, limit in accepted) if accepted else 0.0
    print(f"target 3: replaced samples: {outliers} rejected as outliers, {qualified} rejected "
          f"for over-range, {unflagged} of these without the reject flag; {len(accepted)} "
          f"accepted inside the threshold in force (largest |e| {largest[0] * PARAM_LSB:.3e}, "
          f"{largest[0] * PARAM_LSB * 2048:.2f} code LSB, against {largest[1] * PARAM_LSB:.3e}; "
          f"largest |e| over its threshold {ratio:.2f}); {len(unchecked)} accepted in "
          f"acquisition or above the threshold; {len(unused)} neither tested nor rejected")
    if unflagged:
        failures.append(f"{unflagged} rejected replaced samples without the reject flag")
    if unchecked:
        failures.append(f"{len(unchecked)} replaced samples accepted in acquisition or above the "
                        f"relative threshold, first sample {unchecked[0]:x}")
    return failures, unused


def robustness(run_dir, meta, obs, traces):
    """Returns the failure reasons, and the missed figures apart."""
    failures = []
    missed = []
    trace = traces[-1]
    start = trace["start"]
    latency = int(meta["latency"])
    lead = int(meta.get("lead", "0"))
    first = int(meta["metrics_from"], 16)
    last = first + int(meta["metrics_beats"])
    tuser = {r[0] - latency: r[3][1] for r in obs if r[2] == "B"}

    # Every parameter at every write
    reference_cycle = int(meta["reference_state"], 16) - start
    moves, spread, snapshot, writes = parameter_moves(trace, reference_cycle)
    worst = moves.max()
    field, lane = np.unravel_index(np.argmax(moves), moves.shape)
    names = ("alpha", "beta", "phi")
    updates = sum(1 for entry in trace["tests"] if entry[0] >= reference_cycle and not entry[6])
    print(f"target 3: largest parameter move {worst:.3e} from the converged mean "
          f"({names[field]} of sub-ADC {lane}) over {updates} accepted updates ({writes} "
          f"changed values), limit {MOVE_LIMIT:.0e}; largest alpha {moves[0].max():.3e}, beta "
          f"{moves[1].max():.3e}, phi {moves[2].max():.3e}")
    print(f"target 3: before the events the state stays within {spread.max():.3e} of the "
          f"mean of its last {SETTLED_CYCLES} cycles; largest move from the state of the "
          f"reference cycle {snapshot.max():.3e}")
    if worst > MOVE_LIMIT:
        missed.append(f"parameter move {worst:.3e} above {MOVE_LIMIT:.0e}")

    # Aligned input, reserved lanes and the rejections the specification requires
    _, valid, ovr, apb_writes, resets = read_timeline(run_dir / "timeline.txt")
    reset_end = max(resets) + 1
    strobes = {r[0]: r[3][0] for r in obs if r[2] == "I"}
    blocks = aligned_blocks(valid, ovr, apb_writes, reset_end, first - 32, last)
    reserved = {b: strobes.get(b - lead, 0) for b in blocks if blocks[b][0]}
    ovr_rejected = overrange_rejections(blocks, reserved, apb_writes, reset_end, first, last)
    outlier_blocks = {t0 + start - LAT_INGEST for _, t0, _, _, _, _, outlier in trace["tests"]
                      if outlier}
    reject_blocks = set(ovr_rejected) | {b for b in outlier_blocks if first <= b < last}
    failures += flag_check(tuser, blocks, reserved, reject_blocks, first, last)

    # Replaced reserved samples
    unused = []
    if "replacement" in meta and "replaced" in meta:
        replacement_failures, unused = replacement_report(meta, obs, trace, tuser, ovr_rejected)
        failures += replacement_failures
    clean = [entry for entry in trace["tests"] if entry[1] >= reference_cycle
             and 16 * (entry[1] + start - LAT_INGEST) + entry[2] not in meta["spoiled"]]
    print(f"target 3: {sum(1 for entry in clean if entry[6])} of {len(clean)} clean reserved "
          "samples rejected as outliers")
    if unused:
        print(f"target 3: {len(unused)} replaced samples neither tested nor rejected (held, "
              "busy or cancelled), for which the specification defines no flag")

    # Bursts and tone on the beats. Clipping also puts power out of band, so
    # the out-of-band flag is allowed over every event and its decay.
    hold = int(register_trace(apb_writes, reset_end, last, REG_GUARD_CTRL,
                              GUARD_CTRL_RESET)[-1]) & 0xF
    spans = [(int(begin, 16) // 16, (int(end, 16) - 1) // 16 + OOB_FALL_BLOCKS)
             for _, begin, end in meta["event"]]
    for kind, begin, end in meta["event"]:
        if kind == "burst":
            begin, end = int(begin, 16), int(end, 16)
            if begin // 16 < first or (end - 1) // 16 + hold + 1 >= last:
                failures.append(f"burst at sample {begin:x} not inside the window")
                continue
            failures += burst_report(begin, end, blocks, reserved, ovr_rejected, tuser, hold)
        elif kind == "tone":
            begin, end = int(begin, 16) // 16, (int(end, 16) - 1) // 16
            inside = range(begin + OOB_RISE_BLOCKS, end + 1)
            unflagged = [b for b in inside if not (tuser.get(b, 0) >> TUSER_OOB) & 1]
            outside = [b for b in range(first, last) if (tuser.get(b, 0) >> TUSER_OOB) & 1
                       and not any(low <= b <= high for low, high in spans)]
            print(f"target 3: tone at block {begin}: {len(inside) - len(unflagged)} of "
                  f"{len(inside)} beats flagged out of band, {len(outside)} flagged beats "
                  "away from the events")
            if unflagged or outside:
                failures.append(f"out-of-band flag missed on {len(unflagged)} tone beats, set "
                                f"on {len(outside)} other beats")

    divergences = sum(1 for window in trace["windows"] if window[3])
    print(f"target 3: {len(trace['windows'])} watchdog windows, {divergences} divergences, "
          f"{len(trace['rollbacks'])} rollbacks")
    if divergences:
        failures.append(f"{divergences} watchdog divergences")
    return failures, missed


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def required_measurements(meta):
    """Failures of a target test whose run description lacks a measurement.

    The target checks run only on what meta.txt names, so a target test that
    lost a note would otherwise pass without its measurement.
    """
    test = meta.get("test")
    target = TARGET_TESTS.get(test)
    if target is None:
        return []
    failures = []
    if meta.get("target") != target:
        failures.append(f"{test} names no target {target} in meta.txt")
    if "metrics_from" not in meta or "latency" not in meta:
        failures.append(f"{test} has no measurement window")
    elif target == "1" and 16 * int(meta.get("metrics_beats", "0")) != FFT_POINTS:
        failures.append(f"{test} measures {16 * int(meta.get('metrics_beats', '0'))} samples, "
                        f"not {FFT_POINTS}")
    if target == "3":
        for kind, length in EVENT_SAMPLES.items():
            spans = [int(end, 16) - int(begin, 16) for name, begin, end in meta["event"]
                     if name == kind]
            if not spans or any(span != length for span in spans):
                failures.append(f"{test} has no {kind} event of {length} samples")
        for key in ("reference_state", "replacement", "replaced"):
            if key not in meta:
                failures.append(f"{test} has no {key} line in meta.txt")
        if "replacement" in meta and float(meta["replacement"].split()[2]) != REPLACED_SHARE:
            failures.append(f"{test} replaces at {meta['replacement'].split()[2]}, not "
                            f"{REPLACED_SHARE}")
    return failures


def testbench_misses(meta):
    """Failures of the testbench's error count, and its missed figures.

    Every error of the testbench is a failure of the run unless the testbench
    noted it as a missed figure and the figure's own note in meta.txt is at or
    above its limit.
    """
    errors = int(meta["errors"])
    missed = meta["missed"]
    measured = []
    for key, limit in FIGURE_NOTES.items():
        if key in meta:
            values = [float(value) for value in meta[key].split()]
            if max(values) >= limit:
                measured.append(f"{key} {max(values):.3e} not below {limit:.0e}")
    if errors == 0 and not missed:
        return [], []
    if len(missed) > errors or len(missed) != len(measured):
        return [f"simulation reported {errors} errors, {len(missed)} of them missed figures, "
                f"and the figure notes show {len(measured)} missed"], []
    failures = []
    if errors > len(missed):
        failures.append(f"simulation reported {errors} errors, {errors - len(missed)} of them "
                        "not a missed figure")
    return failures, [f"testbench: {text} ({figure})" for text, figure in zip(missed, measured)]


def check(run_dir, python):
    """Returns the failure reasons of the run and its missed figures."""
    meta = read_meta(run_dir)
    failures, missed = testbench_misses(meta)
    failures += required_measurements(meta)

    trace_path = run_dir / "trace.json" if meta.get("target") == "3" else None
    expected_path = run_replay(run_dir, python, trace_path)
    expected = read_records(expected_path)
    observed = read_records(run_dir / "observed.txt")
    mismatches = compare(expected, observed)
    print(f"exact match: {len(observed)} observed records, {len(expected)} expected")
    if mismatches:
        report_mismatches(mismatches)
        failures.append(f"{len(mismatches)} records differ from the bit-accurate model")

    # irq is part of the I record, so every cycle out of reset must carry it
    gaps, compared, high = irq_record_gaps(run_dir / "timeline.txt", observed)
    print(f"irq: {compared} cycles compared with the model, high in {high}")
    if gaps:
        failures.append(f"irq not recorded in {len(gaps)} cycles out of reset, first {gaps[0]:x}")
    elif compared == 0:
        failures.append("irq compared in no cycle")

    if "metrics_from" in meta:
        missed += target_metrics(run_dir, meta, observed)
    if trace_path is not None:
        robustness_failures, robustness_missed = robustness(
            run_dir, meta, observed, json.loads(trace_path.read_text()))
        failures += robustness_failures
        missed += robustness_missed
    return failures, missed


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("--python", default=sys.executable, help="Python of the project venv")
    args = parser.parse_args(argv)
    try:
        failures, missed = check(args.run_dir.resolve(), args.python)
    except CheckError as exc:
        failures, missed = [str(exc)], []
    except Exception as exc:  # a crash of the checker is a failure, never a pass
        failures, missed = [f"checker crashed: {type(exc).__name__}: {exc}"], []
    if failures:
        print("TEST FAILED " + "; ".join(failures + missed))
        return 1
    if missed:
        print("TARGET MISSED " + "; ".join(missed))
        print("TEST FAILED " + "; ".join(missed))
        return TARGET_EXIT
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
