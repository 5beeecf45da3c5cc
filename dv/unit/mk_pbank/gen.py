#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus and expected bank state for tb_mk_pbank
# =============================================================================
"""Cycle model of the parameter bank, written from Merak-TIADC Parameter Bank.

Writes stim.txt (inputs per cycle) and expect.txt (outputs per cycle) into the
build folder given as the only argument.
"""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model import coeff_table  # noqa: E402

LANES = 16
PAR_W, G_W, O_W, HINV_W = 24, 20, 30, 20
HP_W = (20, 17, 14)
ALPHA_LIMIT, BETA_LIMIT, PHI_LIMIT = 1048576, 1048576, 419430
HOLDOFF = 128
MODE_AUTO, MODE_FREEZE, MODE_MANUAL, MODE_OFF = range(4)
SEED = 20260101


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
def rnd(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def clamp(value, limit):
    return max(-limit, min(limit, value))


def div(num, den):
    assert (1 << 21) <= den < (1 << 23) and 0 <= num < 2 * den
    return (num << 19) // den


def centre_taps(model):
    names = ("VDF_T_C1", "VDF_T_C2", "VDF_T_C3") if model == 0 else \
            ("VDF_B_C1", "VDF_B_C2", "VDF_B_C3")
    return [getattr(coeff_table, name)[16] for name in names]


def derive(alpha, beta, phi, model, cm_remove):
    """Derived terms of one commit, Merak-TIADC Parameter Bank, section 3."""
    bm = (sum(beta) >> 4) if cm_remove else 0
    pm = (sum(phi) >> 4) if (cm_remove and model == 0) else 0
    k1, k2, k3 = centre_taps(model)
    entries = []
    for k in range(LANES):
        g = (div((1 << 22) + bm, (1 << 22) + beta[k]) + 1) >> 1
        o = rnd(-alpha[k] * g, 11) + (1 << 12)
        q1 = phi[k] - pm
        q2 = rnd(q1 * q1, 22)
        q3 = rnd(q2 * q1, 22)
        h = (1 << 22) + rnd(k1 * q1, 20) + rnd(k2 * q2, 20) + rnd(k3 * q3, 20)
        hinv = (div(1 << 22, h) + 1) >> 1
        hp = [sat(rnd(hinv * q, 18), w) for q, w in zip((q1, q2, q3), HP_W)]
        assert abs(o) < (1 << 29) and 0 < g < (1 << 19) and 0 < hinv < (1 << 19)
        entries.append({"g": g, "o": o, "hinv": hinv, "hp1": hp[0], "hp2": hp[1], "hp3": hp[2]})
    return entries


# -----------------------------------------------------------------------------
# Bank model
# -----------------------------------------------------------------------------
def reset_bank():
    return {"alpha": [0] * LANES, "beta": [0] * LANES, "phi": [0] * LANES,
            "g": [1 << 18] * LANES, "o": [1 << 12] * LANES, "hinv": [1 << 18] * LANES,
            "hp1": [0] * LANES, "hp2": [0] * LANES, "hp3": [0] * LANES}


class BankModel:
    def __init__(self):
        self.banks = [reset_bank(), reset_bank()]
        self.pending = 0
        self.busy = 0
        self.holdoff = 0
        self.timer = 0
        self.started_model = 0
        self.active = 0
        self.active_model = 0
        self.inc_commit = 0
        self.writes = {}   # end-of-cycle -> list of callables
        self.commits = 0

    def outputs(self, inputs):
        rollback = inputs["rb"]
        start = self.pending and not self.busy and self.holdoff == 0 and not rollback
        manual = inputs["mode"] in (MODE_MANUAL, MODE_OFF)
        est_load = int((start and manual) or rollback)
        if rollback:
            load = [list(inputs["rb_" + name]) for name in ("alpha", "beta", "phi")]
        else:
            load = [[clamp(v, limit) for v in inputs["stage_" + name]] for name, limit in
                    (("alpha", ALPHA_LIMIT), ("beta", BETA_LIMIT), ("phi", PHI_LIMIT))]
        return {"active": self.active, "model": self.active_model,
                "pending": int(self.pending or self.busy), "inc": self.inc_commit,
                "est_load": est_load,
                "load_alpha": load[0],
                "load_beta": load[1],
                "load_phi": load[2],
                "banks": [{key: list(values) for key, values in bank.items()}
                          for bank in self.banks]}

    def reset(self):
        commits = self.commits
        self.__init__()
        self.commits = commits

    def step(self, cycle, inputs):
        if inputs["rst"]:
            self.reset()
            return
        mode = inputs["mode"]
        interval = max(inputs["interval"], 128)
        timer_hit = mode == MODE_AUTO and self.timer + 1 >= interval
        # Bank specification, section 2.2: no start in a rollback cycle
        start = self.pending and not self.busy and self.holdoff == 0 and not inputs["rb"]
        request = (timer_hit or inputs["cmd"] or inputs["rb"]
                   or (inputs["model"] != self.started_model and not start))

        self.timer = 0 if (mode != MODE_AUTO or timer_hit) else self.timer + 1
        self.pending = int(request or (self.pending and not start))
        if self.holdoff:
            self.holdoff -= 1
        self.inc_commit = 0

        if start:
            self.begin(cycle, inputs)

        for action in self.writes.pop(cycle, []):
            action()

    def begin(self, cycle, inputs):
        manual = inputs["mode"] in (MODE_MANUAL, MODE_OFF)
        prefix = "stage_" if manual else "est_"
        alpha = [clamp(v, ALPHA_LIMIT) for v in inputs[prefix + "alpha"]]
        beta = [clamp(v, BETA_LIMIT) for v in inputs[prefix + "beta"]]
        phi = [clamp(v, PHI_LIMIT) for v in inputs[prefix + "phi"]]
        model = inputs["model"]
        target = 1 - self.active
        bank = self.banks[target]
        self.busy = 1
        self.started_model = model
        bank["alpha"], bank["beta"], bank["phi"] = alpha, beta, phi
        entries = derive(alpha, beta, phi, model, inputs["cm"])

        for item in range(2 * LANES):
            lane = item >> 1
            fields = ("g", "o") if item % 2 == 0 else ("hinv", "hp1", "hp2", "hp3")

            def write(lane=lane, fields=fields):
                for field in fields:
                    bank[field][lane] = entries[lane][field]
            self.writes.setdefault(cycle + 29 + item, []).append(write)

        def flip():
            self.busy = 0
            self.holdoff = HOLDOFF
            self.active = target
            self.active_model = model
            self.inc_commit = 1
            self.commits += 1
        self.writes.setdefault(cycle + 60, []).append(flip)


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def random_params(rng, spread=1.0):
    return ([rng.randint(-int(ALPHA_LIMIT * spread), int(ALPHA_LIMIT * spread)) for _ in range(LANES)],
            [rng.randint(-int(BETA_LIMIT * spread), int(BETA_LIMIT * spread)) for _ in range(LANES)],
            [rng.randint(-int(PHI_LIMIT * spread), int(PHI_LIMIT * spread)) for _ in range(LANES)])


def stimulus(rng):
    """Yield the inputs of every cycle after reset."""
    state = {"mode": MODE_AUTO, "model": 0, "cm": 1, "interval": 0x400, "cmd": 0, "rst": 0,
             "rb": 0}
    est = list(random_params(rng, 0.4))
    stage = [[0] * LANES for _ in range(3)]
    good = list(random_params(rng, 0.5))
    held = set()

    def cycle_inputs():
        lane = rng.randrange(LANES)
        which = rng.randrange(3)
        limit = (ALPHA_LIMIT, BETA_LIMIT, PHI_LIMIT)[which]
        if which not in held:
            est[which][lane] = rng.randint(-limit, limit)
        inputs = dict(state)
        inputs.update({"est_alpha": list(est[0]), "est_beta": list(est[1]), "est_phi": list(est[2]),
                       "stage_alpha": list(stage[0]), "stage_beta": list(stage[1]),
                       "stage_phi": list(stage[2]), "rb_alpha": list(good[0]),
                       "rb_beta": list(good[1]), "rb_phi": list(good[2])})
        return inputs

    def run(cycles, **changes):
        state.update(changes)
        for _ in range(cycles):
            yield cycle_inputs()
            state["cmd"] = 0

    def command():
        state["cmd"] = 1
        yield cycle_inputs()
        state["cmd"] = 0

    def rollback(with_command=False):
        good[:] = list(random_params(rng, 0.5))
        state["rb"] = 1
        state["cmd"] = int(with_command)
        yield cycle_inputs()
        state["rb"] = 0
        state["cmd"] = 0

    # Reset state, then the first timer commit at cycle 1023
    yield from run(1200)

    # Multiplicative gain case: odd betas at the upper limit, even ones at
    # minus half of it. The betas are held through the timer commit at cycle
    # 2047, because the random walk would otherwise replace them before it.
    est[1] = [BETA_LIMIT if k % 2 else -BETA_LIMIT // 2 for k in range(LANES)]
    held.add(1)
    yield from run(1000)
    held.clear()

    # Timer below the minimum acts as 128
    yield from run(600, interval=5)

    # Command during the drain after a flip, and requests that merge
    yield from run(300, mode=MODE_FREEZE, interval=0x400)
    yield from command()
    yield from run(70)
    yield from command()
    yield from run(3)
    yield from command()
    yield from run(300)

    # Manual load, staged values partly out of range
    stage[0], stage[1], stage[2] = [list(v) for v in random_params(rng, 1.5)]
    stage[2][3] = (1 << 23) - 1
    stage[1][5] = -(1 << 23)
    state["mode"] = MODE_MANUAL
    yield from command()
    yield from run(400)

    # Off mode with a mean-removed phi that saturates hp
    stage[2] = [PHI_LIMIT if k < 15 else -PHI_LIMIT for k in range(LANES)]
    state["mode"] = MODE_OFF
    yield from command()
    yield from run(400)

    # Model change requests a commit, bandwidth keeps phi
    yield from run(400, mode=MODE_FREEZE, model=1)

    # Model changed back while a commit runs
    yield from command()
    yield from run(10)
    yield from run(400, model=0)

    # Mean removal off
    yield from run(300, cm=0)
    yield from command()
    yield from run(300)

    # Random requests and modes
    for _ in range(60):
        choice = rng.randrange(6)
        if choice == 0:
            yield from command()
        elif choice == 1:
            state["model"] ^= 1
        elif choice == 2:
            state["mode"] = rng.randrange(4)
        elif choice == 3:
            state["cm"] ^= 1
        elif choice == 4:
            state["interval"] = rng.choice([0, 100, 128, 129, 200, 1000])
        else:
            stage[rng.randrange(3)] = list(random_params(rng, 1.2)[rng.randrange(3)])
        yield from run(rng.randrange(1, 120))
    yield from run(300, mode=MODE_FREEZE)

    # Rollback loads: alone, against a command, in the start cycle of a
    # pending commit, during a commit and in manual mode
    yield from run(300, mode=MODE_AUTO, model=0, cm=1, interval=0x400)
    yield from rollback()
    yield from run(200)
    yield from rollback(with_command=True)
    yield from run(5)
    yield from rollback()
    yield from run(250)
    yield from command()
    yield from run(20)
    yield from rollback()
    yield from run(300, mode=MODE_MANUAL)
    yield from command()
    yield from run(200)
    yield from command()
    for _ in range(130):
        if rng.randrange(8) == 0:
            yield from rollback()
        else:
            yield from run(1)
    yield from run(300, mode=MODE_FREEZE)

    # Reset while a request waits out the holdoff, then while a commit runs
    yield from run(300, model=0, cm=1)
    yield from command()
    yield from run(80)
    yield from command()
    yield from run(10)
    yield from run(2, rst=1)
    yield from run(300, rst=0)
    yield from command()
    yield from run(40)
    yield from run(3, rst=1)
    yield from run(300, rst=0)
    yield from command()
    yield from run(300)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------
def pack(values, width):
    word = 0
    for k, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (k * width)
    return f"{word:0{(len(values) * width + 3) // 4}x}"


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    model = BankModel()
    fields = (("alpha", PAR_W), ("beta", PAR_W), ("phi", PAR_W), ("g", G_W), ("o", O_W),
              ("hinv", HINV_W), ("hp1", HP_W[0]), ("hp2", HP_W[1]), ("hp3", HP_W[2]))
    cycles = 0
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as expect:
        for cycle, inputs in enumerate(stimulus(rng)):
            stim.write(" ".join([f"{inputs['mode']:x}", f"{inputs['model']:x}", f"{inputs['cm']:x}",
                                 f"{inputs['interval']:05x}", f"{inputs['cmd']:x}"]
                                + [pack(inputs[name], PAR_W) for name in
                                   ("est_alpha", "est_beta", "est_phi",
                                    "stage_alpha", "stage_beta", "stage_phi")]
                                + [f"{inputs['rst']:x}", f"{inputs['rb']:x}"]
                                + [pack(inputs[name], PAR_W) for name in
                                   ("rb_alpha", "rb_beta", "rb_phi")]) + "\n")
            result = model.outputs(inputs)
            line = [f"{result['active']:x}", f"{result['model']:x}", f"{result['pending']:x}",
                    f"{result['inc']:x}", f"{result['est_load']:x}",
                    pack(result["load_alpha"], PAR_W), pack(result["load_beta"], PAR_W),
                    pack(result["load_phi"], PAR_W)]
            for bank in result["banks"]:
                line += [pack(bank[name], width) for name, width in fields]
            expect.write(" ".join(line) + "\n")
            model.step(cycle, inputs)
            cycles += 1
    (out / "cycles.txt").write_text(f"{cycles}\n")
    print(f"gen.py: {cycles} cycles, {model.commits} commits")


if __name__ == "__main__":
    main()
