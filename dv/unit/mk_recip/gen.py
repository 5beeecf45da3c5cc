#!/usr/bin/env python3
# =============================================================================
# gen.py : mk_recip denominators and expected seeds and corrections
# =============================================================================
"""Write denominators for tb_mk_recip with E, x0 and z from the estimator model.

Usage: gen.py BUILD_DIR
"""

import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.fixed_estimator import reciprocal_seed  # noqa: E402

DEN_MIN_BITS = 31
DEN_MAX_BITS = 36
SEED = 20260105
RANDOM_PER_OCTAVE = 1000


def denominators(rng):
    values = []

    # Octave edges and every seed-table step
    for bits in range(DEN_MIN_BITS, DEN_MAX_BITS + 1):
        low = 1 << (bits - 1)
        values += [low, low + 1, 2 * low - 1, 2 * low - 2]
        step = low >> 7
        for index in range(128):
            values += [low + index * step, low + index * step + step - 1]

    # Random values, half of them with the low mantissa bits clear
    for bits in range(DEN_MIN_BITS, DEN_MAX_BITS + 1):
        low = 1 << (bits - 1)
        for count in range(RANDOM_PER_OCTAVE):
            value = rng.randrange(low, 2 * low)
            if count % 2:
                value &= ~((1 << (bits - 21)) * 0xF)
                value = max(value, low)
            values.append(value)
    return values


def main():
    out = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)
    values = denominators(rng)
    with open(out / "recip.txt", "w") as vectors:
        for den in values:
            exponent, seed, correction = reciprocal_seed(den)
            recip = seed * ((1 << 18) + correction) / 2.0 ** (exponent + 58)
            assert abs(recip * den - 1) < 2.2e-5, (den, exponent, seed, correction)
            vectors.write(f"{den:09x} {exponent:x} {seed:03x} {correction & 0xFFF:03x}\n")
    print(f"gen.py: {len(values)} denominators")


if __name__ == "__main__":
    main()
