# =============================================================================
# fixed_front.py : mk_calsched sequencer and mk_ingest alignment
# =============================================================================

from .fixed_signal import LANES, cos_t, idx, rnd

MODE_OFF = 3
PHASE_MASK = 0xFFFFFFFF
DAC_MASK = 0xFFF
MAX_RESERVED = 3

# Design band of the subfilters, |F| <= 0.4 turn
REF_BAND_HIGH = 0x66666666
REF_BAND_LOW = 0x9999999A


def reference_error(cfg):
    """1 when the inject-timeline settings break a reference rule."""
    return int(REF_BAND_HIGH < cfg["ref_freq"] < REF_BAND_LOW)


# -----------------------------------------------------------------------------
# mk_calsched
# -----------------------------------------------------------------------------
class CalSched:
    def __init__(self):
        self.phase = 0
        self.pending = 0
        self.last = None
        self.msigma = None
        self.lead = 0
        self.lead_next = 0
        self.drain_end = None
        self.hold_end = 0
        self.cleared_before = 0
        self.line = {}

    def step(self, cycle, cfg):
        """Inject outputs of this cycle and the entry that reaches mk_ingest."""
        # Lead change and drain
        if self.drain_end == cycle:
            self.finish_drain(cycle)
        if self.drain_end is None and cfg["lead"] != self.lead:
            self.lead_next = cfg["lead"]
            self.drain_end = cycle + self.lead
            self.hold_end = cycle + max(self.lead - self.lead_next, 0)
            if self.lead == 0:
                self.finish_drain(cycle)
        draining = self.drain_end is not None

        # A decrease holds the sequence for its first L_old - L_new cycles.
        # Moving both indices one block later keeps the Msigma rule exactly
        # as it reads on the cycles the sequence runs on.
        instants = []
        if cycle < self.hold_end:
            self.pending += 16
            self.last += 16
        else:
            # Msigma change moves the pending instant
            msigma = cfg["msigma"]
            if self.msigma is not None and msigma != self.msigma:
                self.pending = max(16 * cycle, self.last + msigma)
            self.msigma = msigma

            while self.pending < 16 * (cycle + 1):
                instants.append(self.pending - 16 * cycle)
                self.last = self.pending
                self.pending += msigma

        strobe = cfg["mode"] != MODE_OFF and not draining
        lanes = instants if strobe else []
        mask = 0
        for lane in lanes:
            mask |= 1 << lane

        # NCO
        freq = cfg["ref_freq"]
        dac = rnd(cfg["ref_amp"] * cos_t(idx(self.phase)), 17) & DAC_MASK
        slots = [(lane, (self.phase + lane * freq + cfg["trim_phase"]) & PHASE_MASK)
                 for lane in lanes[:MAX_RESERVED]]
        error = reference_error(cfg)
        self.line[cycle] = (mask, slots, error)
        self.phase = (self.phase + 16 * freq) & PHASE_MASK

        # Delay line read
        source = cycle - self.lead
        entry = (0, [], 0)
        if source >= self.cleared_before:
            entry = self.line.get(source, entry)
        self.line.pop(cycle - 64, None)
        return {
            "inject": mask,
            "dac": dac,
            "res_mask": entry[0],
            "slots": entry[1],
            "res_ref_error": entry[2],
            "ref_error": error,
            "draining": draining,
            "instants": instants,
        }

    def finish_drain(self, cycle):
        self.cleared_before = cycle
        self.lead = self.lead_next
        self.drain_end = None


# -----------------------------------------------------------------------------
# mk_ingest lane alignment
# -----------------------------------------------------------------------------
class Ingest:
    """Aligned blocks from the port history of the last four cycles."""

    def __init__(self):
        self.history = []

    def step(self, port, delays):
        """port is (valid, ovr bits, codes) of this cycle."""
        self.history.insert(0, port)
        del self.history[4:]
        valid = True
        ovr = 0
        codes = [0] * LANES
        for lane in range(LANES):
            delay = delays[lane]
            if delay >= len(self.history):
                valid = False
                continue
            lane_valid, lane_ovr, lane_codes = self.history[delay]
            valid = valid and bool(lane_valid)
            ovr |= ((lane_ovr >> lane) & 1) << lane
            codes[lane] = lane_codes[lane]
        return valid, ovr, codes
