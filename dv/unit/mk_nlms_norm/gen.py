#!/usr/bin/env python3
# =============================================================================
# gen.py : mk_nlms_norm operands and expected normalized gradients
# =============================================================================
"""Write operands for tb_mk_nlms_norm with n_a, n_b and n_p from the estimator model.

The reference terms range up to the saturation of u_l, so the denominator
reaches every exponent E of the reciprocal, and LMS steps reach the
saturation of n_b and n_p.

Usage: gen.py BUILD_DIR
"""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.fixed_estimator import normalization, reciprocal_seed  # noqa: E402
from dv.model.fixed_signal import PHI_LIMIT, BETA_LIMIT, rnd  # noqa: E402

SEED = 20261220
VECTORS = 12000
U_MAX = (1 << 22) - 1
AMPLITUDES = (0.02, 0.5, 1.0, 2.0, 3.0, 4.0)


def operands(rng, index):
    amplitude = AMPLITUDES[index % len(AMPLITUDES)]
    u = [max(-U_MAX - 1, min(U_MAX, int(rng.uniform(-amplitude, amplitude) * 2 ** 20)))
         for _ in range(4)]
    phi = rng.choice([rng.randint(-PHI_LIMIT, PHI_LIMIT), PHI_LIMIT, -PHI_LIMIT, 0])
    beta = rng.choice([rng.randint(-BETA_LIMIT, BETA_LIMIT), BETA_LIMIT, -BETA_LIMIT])
    phi2 = rnd(phi * phi, 22)
    phi3 = rnd(phi2 * phi, 22)
    mu = rng.choice([rng.randrange(1 << 18), (1 << 18) - 1, 1 << 16, 1 << 9, 1])
    zeta = rng.choice([rng.randrange(1 << 24), (1 << 24) - 1, 0, 1074])
    lms = int(index % 5 == 4)
    return u, beta, phi, phi2, phi3, mu, zeta, lms


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    exponents = set()
    saturated = 0
    with open(out / "norm.txt", "w") as vectors:
        for index in range(VECTORS):
            u, beta, phi, phi2, phi3, mu, zeta, lms = operands(rng, index)
            steps = normalization(u, beta, phi, phi2, phi3, mu, zeta, lms)
            model = u[0] + rnd(u[1] * phi + u[2] * phi2 + u[3] * phi3, 22)
            if not lms:
                k2 = rnd(((1 << 22) + beta) * phi, 21)
                k3 = rnd(3 * ((1 << 22) + beta) * phi2, 22)
                slope = u[1] + rnd(u[1] * beta + u[2] * k2 + u[3] * k3, 22)
                den = rnd((1 << 40) + zeta * (1 << 10) + model * model + slope * slope, 10)
                exponents.add(reciprocal_seed(den)[0])
            saturated += any(abs(step) == (1 << 21) or step == (1 << 21) - 1 for step in steps)
            fields = [value & 0x7FFFFF for value in u]
            fields += [beta & 0x3FFFFF, phi & 0xFFFFF, phi2 & 0x1FFFF, phi3 & 0x3FFF, mu, zeta, lms]
            fields += [step & 0x3FFFFF for step in steps]
            vectors.write(" ".join(f"{value:x}" for value in fields) + "\n")
    assert exponents == set(range(6)), exponents
    assert saturated > 0
    print(f"gen.py: {VECTORS} operand sets, exponents {sorted(exponents)}, "
          f"{saturated} with a saturated step")


if __name__ == "__main__":
    main()
