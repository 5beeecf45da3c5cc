# =============================================================================
# fixed_stimulus.py : timeline writer for the model's own tests
# =============================================================================

import numpy as np

from .fixed_regs import REG_LIVE_BASE
from .fixed_signal import LANES


class Timeline:
    """Builds an input timeline in the testbench's text format."""

    def __init__(self, reset_cycles=2):
        self.lines = []
        self.cycle = 0
        self.apb = {}
        self.reset(reset_cycles)

    def reset(self, cycles=2):
        for _ in range(cycles):
            self.lines.append(f"R {self.cycle:x}")
            self.port()
        self.start = self.cycle

    def port(self, codes=None, valid=1, ovr=0, tready=1):
        """One C line; codes are sixteen signed 12-bit values."""
        codes = np.zeros(LANES, np.int64) if codes is None else np.asarray(codes)
        data = "".join(f"{int(code) & 0xFFF:03x}" for code in codes[::-1])
        access = self.apb.pop(self.cycle, None)
        if access is not None:
            self.lines.append(access)
        self.lines.append(f"C {self.cycle:x} {valid:x} {ovr:04x} {data} {tready:x}")
        self.cycle += 1

    def write(self, addr, value, strobe=0xF):
        """APB write in the next port cycle."""
        self.claim()
        self.apb[self.cycle] = f"W {self.cycle:x} {addr:03x} {value & 0xFFFFFFFF:08x} {strobe:x}"

    def read(self, addr):
        self.claim()
        self.apb[self.cycle] = f"Q {self.cycle:x} {addr:03x}"

    def read_idle(self, addresses):
        """Read each address in a port cycle of its own, block valid low."""
        for addr in addresses:
            self.read(addr)
            self.port(valid=0)

    def read_live_state(self):
        """Read alpha, beta and phi of every sub-ADC, in that order."""
        self.read_idle(REG_LIVE_BASE + 16 * k + 4 * word
                       for k in range(LANES) for word in range(3))

    def claim(self):
        if self.cycle in self.apb:
            raise ValueError(f"two APB accesses in cycle {self.cycle}")

    def text(self):
        return list(self.lines)


def to_codes(samples, noise=0.0, rng=None):
    """Full-scale samples to 12-bit codes, clipped.

    noise is the rms of white Gaussian noise added ahead of the quantizer, in
    code LSB, drawn from rng.
    """
    samples = np.asarray(samples, dtype=float)
    if noise:
        samples = samples + noise / 2048 * rng.standard_normal(samples.shape)
    return np.clip(np.round(samples * 2048), -2048, 2047).astype(np.int64)


def param_word(value):
    """A parameter in Q2.22."""
    return int(round(value * (1 << 22)))
