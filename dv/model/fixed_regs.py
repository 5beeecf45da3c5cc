# =============================================================================
# fixed_regs.py : mk_regs register file, counters and interrupt
# =============================================================================

MASK32 = 0xFFFFFFFF

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
REG_ID = 0x000
REG_CTRL = 0x004
REG_MSIGMA = 0x008
REG_LEAD = 0x00C
REG_LANE_DELAY = 0x010
REG_MU = 0x014
REG_ZETA = 0x018
REG_REF_FREQ = 0x01C
REG_REF_AMP = 0x020
REG_TRIM_PHASE = 0x024
REG_TRIM_AMP = 0x028
REG_COMMIT_INTERVAL = 0x02C
REG_CMD = 0x030
REG_STATUS = 0x034
REG_FIFO_LEVEL = 0x038
REG_LATENCY = 0x03C
REG_IRQ_STATUS = 0x040
REG_IRQ_ENABLE = 0x044
REG_OVR_STATUS = 0x048
REG_GUARD_CTRL = 0x04C
REG_OUTLIER_MULT = 0x050
REG_OUTLIER_FLOOR = 0x054
REG_OUTLIER_CEIL = 0x058
REG_ACQ_EXIT = 0x05C
REG_OOB_THRESH = 0x060
REG_WDOG_MULT = 0x064
REG_WDOG_WINDOW = 0x068
REG_REJECT_RESTART = 0x06C
REG_RESIDUAL = 0x074
REG_RESIDUAL_FLOOR = 0x078
REG_OOB_POWER = 0x07C
REG_STAGE_BASE = 0x100
REG_LIVE_BASE = 0x200
REG_BANK_A_BASE = 0x300
REG_BANK_B_BASE = 0x400
REG_BANK_DERIVED = 0x500

ID_VALUE = 0x4D4B5401

# Read-write registers: offset, reset value and stored bits
RW_REGISTERS = {
    REG_CTRL:            (0x00000168, 0x000001FF),
    REG_MSIGMA:          (0x00000007, 0x0000003F),
    REG_LEAD:            (0x00000000, 0x0000003F),
    REG_LANE_DELAY:      (0x00000000, 0xFFFFFFFF),
    REG_MU:              (0x00010000, 0x0003FFFF),
    REG_ZETA:            (0x00000432, 0x00FFFFFF),
    REG_REF_FREQ:        (0x09800000, 0xFFFFFFFF),
    REG_REF_AMP:         (0x00000400, 0x00000FFF),
    REG_TRIM_PHASE:      (0x00000000, 0xFFFFFFFF),
    REG_TRIM_AMP:        (0x00008000, 0x0003FFFF),
    REG_COMMIT_INTERVAL: (0x00000400, 0x000FFFFF),
    REG_IRQ_ENABLE:      (0x00000000, 0x000001FF),
    REG_GUARD_CTRL:      (0x00000002, 0x0000000F),
    REG_OUTLIER_MULT:    (0x00000000, 0xFFFFFFFF),
    REG_OUTLIER_FLOOR:   (0x00000000, 0xFFFFFFFF),
    REG_OUTLIER_CEIL:    (0x00000000, 0xFFFFFFFF),
    REG_ACQ_EXIT:        (0x00000000, 0xFFFFFFFF),
    REG_OOB_THRESH:      (0x00000000, 0xFFFFFFFF),
    REG_WDOG_MULT:       (0x00000000, 0xFFFFFFFF),
    REG_WDOG_WINDOW:     (0x00000000, 0xFFFFFFFF),
    REG_REJECT_RESTART:  (0x00000000, 0xFFFFFFFF),
}

# Write limits on the whole merged word, so no bit may be set above the field
MSIGMA_MIN = 7
MSIGMA_MAX = 63
MU_MAX = 0x1FFFF
TRIM_AMP_MAX = 0x145A2
WRITE_LIMITS = {
    REG_MSIGMA:   lambda value: value % 2 == 1 and MSIGMA_MIN <= value <= MSIGMA_MAX,
    REG_MU:       lambda value: value <= MU_MAX,
    REG_TRIM_AMP: lambda value: value <= TRIM_AMP_MAX,
}

# Counters in register order, named by their increment
COUNTERS = {
    0x080: "rej_ovr",
    0x084: "rej_invalid",
    0x088: "rej_outlier",
    0x08C: "busy_skip",
    0x090: "clamp",
    0x094: "freeze",
    0x098: "overflow",
    0x09C: "oob",
    0x0A0: "update",
    0x0A4: "commit",
}

# Registers whose value comes from the units
LIVE_REGISTERS = (REG_STATUS, REG_FIFO_LEVEL, REG_OVR_STATUS, REG_RESIDUAL, REG_RESIDUAL_FLOOR,
                  REG_OOB_POWER)

CMD_COMMIT = 0
CMD_DISCARD = 1
CMD_CNT_CLEAR = 2
CMD_OVR_CLEAR = 3

IRQ_OVERFLOW = 0
IRQ_REJECT = 1
IRQ_CLAMP = 2
IRQ_COMMIT = 3
IRQ_OOB = 4
IRQ_ROLLBACK = 5
IRQ_BUSY_SKIP = 6
IRQ_ACQUIRE = 7
IRQ_REF_ERROR = 8
IRQ_MASK = 0x1FF

# CTRL and STATUS fields: bit offset and width
CTRL_FIELDS = {
    "mode":      (0, 2),
    "model":     (2, 1),
    "form":      (3, 1),
    "iter":      (4, 3),
    "est_lms":   (7, 1),
    "cm_remove": (8, 1),
}
STATUS_FIELDS = {
    "active_bank":    (0, 1),
    "commit_pending": (1, 1),
    "est_busy":       (2, 1),
    "acquisition":    (3, 1),
    "lead_draining":  (4, 1),
    "bank_model":     (5, 1),
    "last_good":      (6, 1),
    "backoff":        (7, 3),
    "oob":            (10, 1),
    "ref_error":      (11, 1),
}
STATUS_REF_ERROR = STATUS_FIELDS["ref_error"][0]

LATENCY_VALUE = 107
PAR_MASK = 0xFFFFFF


def field(word, offset, width):
    return (word >> offset) & ((1 << width) - 1)


def status_word(fields):
    """STATUS from its field values, by name."""
    word = 0
    for name, value in fields.items():
        offset, width = STATUS_FIELDS[name]
        word |= (int(value) & ((1 << width) - 1)) << offset
    return word


def sign_extend(value, width):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value & MASK32


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if (strobe >> byte) & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def legal_write(addr, merged):
    """Limit of a register on the whole merged word."""
    if addr not in WRITE_LIMITS:
        return True
    return WRITE_LIMITS[addr](merged)


def region_field(addr, base):
    """Sub-ADC and word of a 16-entry region, or None outside it."""
    if base <= addr < base + 0x100:
        return (addr - base) >> 4, (addr >> 2) & 3
    return None


# -----------------------------------------------------------------------------
# Register file
# -----------------------------------------------------------------------------
class RegisterFile:
    def __init__(self):
        self.values = {offset: reset for offset, (reset, _) in RW_REGISTERS.items()}
        self.stage = [[0, 0, 0] for _ in range(16)]
        self.counters = {name: 0 for name in COUNTERS.values()}
        self.irq_status = 0
        self.irq_clear = 0
        self.cached = None

    # Configuration fields in force this cycle
    def config(self):
        if self.cached is None:
            self.cached = self.decode()
        return self.cached

    def decode(self):
        ctrl = self.values[REG_CTRL]
        decoded = {name: field(ctrl, *place) for name, place in CTRL_FIELDS.items()}
        return decoded | {
            "msigma": self.values[REG_MSIGMA],
            "lead": self.values[REG_LEAD],
            "lane_delay": [(self.values[REG_LANE_DELAY] >> (2 * k)) & 3 for k in range(16)],
            "mu": self.values[REG_MU],
            "zeta": self.values[REG_ZETA],
            "ref_freq": self.values[REG_REF_FREQ],
            "ref_amp": self.values[REG_REF_AMP],
            "trim_phase": self.values[REG_TRIM_PHASE],
            "trim_amp": self.values[REG_TRIM_AMP],
            "commit_interval": self.values[REG_COMMIT_INTERVAL],
            "guard_ctrl": self.values[REG_GUARD_CTRL],
            "outlier_mult": self.values[REG_OUTLIER_MULT],
            "outlier_floor": self.values[REG_OUTLIER_FLOOR],
            "outlier_ceil": self.values[REG_OUTLIER_CEIL],
            "acq_exit": self.values[REG_ACQ_EXIT],
            "oob_thresh": self.values[REG_OOB_THRESH],
            "wdog_mult": self.values[REG_WDOG_MULT],
            "wdog_window": self.values[REG_WDOG_WINDOW],
            "reject_restart": self.values[REG_REJECT_RESTART],
            "stage": [list(entry) for entry in self.stage],
            "irq_enable": self.values[REG_IRQ_ENABLE],
        }

    def mapped(self, addr):
        if addr in RW_REGISTERS or addr in COUNTERS:
            return True
        if addr in (REG_ID, REG_CMD, REG_LATENCY, REG_IRQ_STATUS) or addr in LIVE_REGISTERS:
            return True
        for base, words in ((REG_STAGE_BASE, 3), (REG_LIVE_BASE, 3), (REG_BANK_A_BASE, 4),
                            (REG_BANK_B_BASE, 4), (REG_BANK_DERIVED, 4)):
            field = region_field(addr, base)
            if field is not None:
                return field[1] < words
        return False

    def read(self, addr, units):
        """Read data and PSLVERR of a read whose setup phase is this cycle."""
        addr &= 0xFFC
        if not self.mapped(addr):
            return 0, 1
        if addr == REG_ID:
            return ID_VALUE, 0
        if addr == REG_LATENCY:
            return LATENCY_VALUE, 0
        if addr == REG_CMD:
            return 0, 0
        if addr == REG_IRQ_STATUS:
            return self.irq_status, 0
        if addr in RW_REGISTERS:
            return self.values[addr], 0
        if addr in COUNTERS:
            return self.counters[COUNTERS[addr]], 0
        field = region_field(addr, REG_STAGE_BASE)
        if field is not None:
            return sign_extend(self.stage[field[0]][field[1]], 24), 0
        return units.read(addr) & MASK32, 0

    def write(self, addr, wdata, strobe):
        """PSLVERR of a write and the CMD pulses it raises next cycle."""
        addr &= 0xFFC
        if not self.mapped(addr):
            return 1, 0
        mask = strobe_mask(strobe)
        if addr == REG_CMD:
            return 0, wdata & mask & 0xF
        if addr == REG_IRQ_STATUS:
            self.irq_clear = wdata & mask & IRQ_MASK
            return 0, 0
        self.cached = None
        field = region_field(addr, REG_STAGE_BASE)
        if field is not None:
            sub_adc, word = field
            merged = (self.stage[sub_adc][word] & ~mask) | (wdata & mask)
            self.stage[sub_adc][word] = merged & PAR_MASK
            return 0, 0
        if addr not in RW_REGISTERS:
            return 1, 0
        merged = (self.values[addr] & ~mask) | (wdata & mask)
        if not legal_write(addr, merged):
            return 1, 0
        self.values[addr] = merged & RW_REGISTERS[addr][1]
        return 0, 0

    # -------------------------------------------------------------------------
    # End of cycle: counters and interrupt status
    # -------------------------------------------------------------------------
    def update_counters(self, increments, clear):
        for name in self.counters:
            value = 0 if clear else self.counters[name]
            self.counters[name] = min(value + increments.get(name, 0), MASK32)

    def update_irq(self, events):
        clear = self.irq_clear
        self.irq_status = (self.irq_status & ~clear) | events
        self.irq_clear = 0

    def irq(self):
        return int((self.irq_status & self.values[REG_IRQ_ENABLE]) != 0)
