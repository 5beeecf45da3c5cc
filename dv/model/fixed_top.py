# =============================================================================
# fixed_top.py : cycle loop of mk_top between two resets
# =============================================================================
"""Transaction-level model of mk_top.

Control state (registers, sequencer, tags, banks, estimator, output FIFO)
advances one cycle at a time. The sample values of the signal path are a pure
function of the block stream and its tags, so they are computed afterwards for
the whole run and joined to the beats the FIFO accepted.
"""

from collections import deque

import numpy as np

from . import fixed_regs as regs_map
from .fixed_bank import DERIVED_FIELDS, ParameterBank
from .fixed_estimator import Estimator
from .fixed_front import CalSched, Ingest
from .fixed_guard import EVT_OOB, IRQ_OOB, OOB_DATA, Guard, oob_monitor
from .fixed_regs import RegisterFile, region_field, sign_extend
from .fixed_signal import FIFO_DEPTH, LANES, LAT_AXIS, LAT_INGEST, LAT_TOTAL, signal_path

# Cycle at which the block aligned in cycle t reaches mk_axis_out
AXIS_ARRIVAL = LAT_TOTAL - LAT_AXIS


class Stimulus:
    """Port inputs of one run from reset, indexed by model cycle."""

    def __init__(self, valid, ovr, codes, tready, apb):
        self.valid = np.asarray(valid, np.int64)
        self.ovr = np.asarray(ovr, np.int64)
        self.codes = np.asarray(codes, np.int64).reshape(-1, LANES)
        self.tready = np.asarray(tready, np.int64)
        self.apb = apb
        self.cycles = self.valid.shape[0]


class Units:
    """Readback of the unit state seen by mk_regs."""

    def __init__(self, top):
        self.top = top

    def read(self, addr):
        top = self.top
        if addr == regs_map.REG_STATUS:
            return top.status()
        if addr == regs_map.REG_FIFO_LEVEL:
            return len(top.fifo)
        if addr == regs_map.REG_OVR_STATUS:
            return top.ovr_sticky
        if addr == regs_map.REG_RESIDUAL:
            return top.guard.residual()
        if addr == regs_map.REG_RESIDUAL_FLOOR:
            return top.guard.floor
        if addr == regs_map.REG_OOB_POWER:
            top.oob_read = True
            return top.oob_power(top.cycle)
        field = region_field(addr, regs_map.REG_LIVE_BASE)
        if field is not None:
            return sign_extend(top.estimator.state[field[1]][field[0]], 24)
        for bank, base in ((0, regs_map.REG_BANK_A_BASE), (1, regs_map.REG_BANK_B_BASE)):
            field = region_field(addr, base)
            if field is not None:
                value, width = top.pbank.read(bank, field[0], field[1])
                return sign_extend(value, width)
        field = region_field(addr, regs_map.REG_BANK_DERIVED)
        if field is not None:
            value, width = top.pbank.read_derived(field[0], field[1])
            return sign_extend(value, width) if width < 32 else value
        raise KeyError(f"no unit holds address {addr:03x}")


class Top:
    def __init__(self):
        self.regs = RegisterFile()
        self.calsched = CalSched()
        self.ingest = Ingest()
        self.pbank = ParameterBank()
        self.estimator = Estimator()
        self.guard = Guard()
        self.estimator.guard = self.guard
        self.oob = None
        self.oob_read = False
        self.trace = None
        self.units = Units(self)
        self.fifo = deque()
        self.overflow_flag = False
        self.ovr_sticky = 0
        self.draining = False
        self.ref_error = 0
        self.cycle = 0

    def status(self):
        return regs_map.status_word({
            "active_bank": self.pbank.active,
            "commit_pending": self.pbank.commit_pending(self.cycle),
            "est_busy": self.estimator.busy(self.cycle),
            "acquisition": self.guard.acq,
            "lead_draining": self.draining,
            "bank_model": self.pbank.active_model(),
            "last_good": self.guard.good_valid,
            "backoff": self.guard.backoff,
            "oob": self.oob_flag(self.cycle),
            "ref_error": self.ref_error,
        })

    def read_record(self, access_cycle, addr):
        rdata, error = self.regs.read(addr, self.units)
        return (access_cycle, 2, f"Q {access_cycle} {addr:03x} {rdata:08x} {error:x}")

    # Out-of-band monitor from the first pass over the run
    def oob_power(self, cycle):
        if self.oob is None or cycle < 0:
            return 0
        return int(self.oob[0][cycle])

    def oob_flag(self, cycle):
        if self.oob is None or cycle < 0:
            return 0
        return int(self.oob[1][cycle])

    # -------------------------------------------------------------------------
    # Whole run
    # -------------------------------------------------------------------------
    def run(self, stim, trace=False, before_reset=None):
        """Expected records and accepted beats of a run.

        The out-of-band monitor reads the stage 6 output, which the model
        computes after the cycle loop, so a run whose monitor flag rises or
        whose OOB_POWER is read is run a second time with the monitor's
        record of the first pass. The monitor never acts on the estimator.
        """
        records, beats = self.run_pass(stim, trace, before_reset)
        power, flag = self.oob_first
        if flag.any() or self.oob_read:
            self.__init__()
            self.oob = (power, flag)
            records, beats = self.run_pass(stim, trace, before_reset)
        return records, beats

    def run_pass(self, stim, trace, before_reset):
        cycles = stim.cycles
        thresholds = []
        if trace:
            self.trace = {"writes": [], "tests": self.guard.log, "windows": self.guard.windows,
                          "rollbacks": self.guard.loads, "acq": [], "backoff": []}
            last_state = [list(values) for values in self.estimator.state]
        valid = []
        reserved = []
        ovr = []
        codes = []
        form = []
        iterations = []
        model = []
        version = []
        events = np.zeros(cycles, np.int64)
        versions = []
        last_arrays = None

        records = []
        beats = []
        slots = {}
        pulses = 0
        inc_commit = 0
        port_codes = stim.codes.tolist()
        port_valid = stim.valid.tolist()
        port_ovr = stim.ovr.tolist()
        port_tready = stim.tready.tolist()

        inject_cfg = self.regs.config()
        # A read with its setup phase in the last reset cycle returns the
        # values of that cycle. After a reset of one cycle these are the
        # values the run before the reset left. After a longer one the pass
        # of cycle 0 is already pending, so est_busy reads high.
        first = stim.apb.get(0)
        if first is not None and first[0] == "Q":
            self.cycle = -1
            if before_reset is not None:
                records.append(before_reset.read_record(0, first[1]))
            else:
                self.estimator.start_pass(0, inject_cfg)
                records.append(self.read_record(0, first[1]))
        for cycle in range(cycles):
            self.cycle = cycle
            cfg = self.regs.config()
            irq = self.regs.irq()
            cmd_commit = (pulses >> regs_map.CMD_COMMIT) & 1
            cmd_discard = (pulses >> regs_map.CMD_DISCARD) & 1
            cnt_clear = (pulses >> regs_map.CMD_CNT_CLEAR) & 1
            ovr_clear = (pulses >> regs_map.CMD_OVR_CLEAR) & 1
            pulses = 0

            # Inject timeline, on the register values of the cycle before
            sched = self.calsched.step(cycle, inject_cfg)
            inject_cfg = cfg
            self.draining = sched["draining"]
            ref_error_rise = sched["ref_error"] and not self.ref_error
            self.ref_error = sched["ref_error"]
            records.append((cycle, 1,
                            f"I {cycle} {sched['inject']:04x} {sched['dac']:03x} {irq:x}"))

            # Aligned block and its tag
            port = (port_valid[cycle], port_ovr[cycle], port_codes[cycle])
            block_valid, block_ovr, block_codes = self.ingest.step(port, cfg["lane_delay"])
            valid.append(block_valid)
            reserved.append(sched["res_mask"])
            ovr.append(block_ovr)
            codes.append(block_codes)
            form.append(cfg["form"])
            iterations.append(cfg["iter"])
            model.append(self.pbank.active_model())
            arrays = self.pbank.banks[self.pbank.active].arrays()
            if arrays is not last_arrays:
                versions.append(arrays)
                last_arrays = arrays
            version.append(len(versions) - 1)
            previous_ovr = (ovr[cycle - 1] >> (LANES - 1)) & 1 if cycle > 0 else 0
            slots[cycle] = [
                {"lane": lane, "code": block_codes[lane], "phase": phase,
                 "ovr": (block_ovr >> lane) & 1,
                 "ovr_prev": ((block_ovr >> (lane - 1)) & 1) if lane > 0 else previous_ovr,
                 "valid": block_valid, "ref_error": sched["res_ref_error"]}
                for lane, phase in sched["slots"]
            ]

            # Read data taken in the setup phase, one cycle before the access
            self.estimator.start_pass(cycle, cfg)
            access = stim.apb.get(cycle)
            setup = stim.apb.get(cycle + 1)
            if setup is not None and setup[0] == "Q":
                records.append(self.read_record(cycle + 1, setup[1]))

            increments = {"commit": inc_commit}
            irq_events = inc_commit << regs_map.IRQ_COMMIT
            irq_events |= int(ref_error_rise) << regs_map.IRQ_REF_ERROR

            # Estimator on the export of the block aligned LAT_INGEST cycles ago
            export_cycle = cycle - LAT_INGEST
            export = None
            if export_cycle >= 0:
                export = {"slots": slots.pop(export_cycle),
                          "valid": valid[export_cycle],
                          "ovr": ovr[export_cycle]}
            snapshot = self.pbank.active_snapshot()
            rollback = self.guard.rollback_copy(cycle)
            load, flip = self.pbank.step(cycle, cfg, cmd_commit, self.estimator.state, rollback)
            result = self.estimator.step(cycle, cfg, export, load)
            for name, value in result["increments"].items():
                increments[name] = increments.get(name, 0) + value
            irq_events |= result["irq"]
            for block, flags in result["guard_events"]:
                events[block] |= flags
            inc_commit = int(flip)

            # Guard registers at the end of the cycle
            if trace:
                self.trace["acq"].append(self.guard.acq)
                self.trace["backoff"].append(self.guard.backoff)
            self.guard.end_cycle(cycle, cfg, self.estimator.tested, snapshot)
            counts, guard_irq, guard_events = self.guard.take(cycle)
            for name, value in counts.items():
                increments[name] = increments.get(name, 0) + value
            irq_events |= guard_irq
            for block, flags in guard_events:
                if 0 <= block < cycles:
                    events[block] |= flags
            thresholds.append(cfg["oob_thresh"])
            if self.oob_flag(cycle) and not (cycle > 0 and self.oob_flag(cycle - 1)):
                increments["oob"] = increments.get("oob", 0) + 1
                irq_events |= IRQ_OOB
            if trace:
                for field in range(3):
                    for k, value in enumerate(self.estimator.state[field]):
                        if value != last_state[field][k]:
                            self.trace["writes"].append((cycle, field, k, value))
                            last_state[field][k] = value

            # Output FIFO
            level = len(self.fifo)
            arrival = cycle - AXIS_ARRIVAL
            arriving = arrival >= 0 and valid[arrival]
            accepted = level > 0 and bool(port_tready[cycle])
            dropped = 0
            if accepted:
                beats.append((cycle,) + self.fifo[0])
            if arriving and level == FIFO_DEPTH and not accepted:
                dropped = level
                while len(self.fifo) > 1:
                    self.fifo.pop()
                self.overflow_flag = True
            else:
                if cmd_discard and level > 1:
                    dropped = level - 1
                    while len(self.fifo) > 1:
                        self.fifo.pop()
                    self.overflow_flag = True
                if accepted:
                    self.fifo.popleft()
                if arriving:
                    self.fifo.append((arrival, self.overflow_flag))
                    self.overflow_flag = False
            increments["overflow"] = dropped
            if dropped:
                irq_events |= 1 << regs_map.IRQ_OVERFLOW

            # Sticky over-range of the block leaving mk_ingest
            sticky_set = ovr[export_cycle] if export_cycle >= 0 and valid[export_cycle] else 0
            self.ovr_sticky = (0 if ovr_clear else self.ovr_sticky) | sticky_set

            # APB write holds from the next cycle
            if access is not None and access[0] == "W":
                _, addr, wdata, strobe = access
                error, pulses = self.regs.write(addr, wdata, strobe)
                records.append((cycle, 3, f"E {cycle} {addr:03x} {error:x}"))

            self.regs.update_counters(increments, cnt_clear)
            self.regs.update_irq(irq_events)

        # State held in the cycle after the run
        self.cycle = cycles
        sched = self.calsched.step(cycles, inject_cfg)
        self.draining = sched["draining"]
        self.ref_error = sched["ref_error"]
        self.estimator.start_pass(cycles, self.regs.config())

        # Sample values of the whole run
        lanes = np.arange(LANES)
        version = np.array(version, np.int64)
        bank = {name: np.stack([entry[name] for entry in versions])[version]
                for name in DERIVED_FIELDS}
        tags = {"valid": np.array(valid, bool),
                "reserved": (np.array(reserved, np.int64)[:, None] >> lanes) & 1 == 1,
                "ovr": (np.array(ovr, np.int64)[:, None] >> lanes) & 1 == 1,
                "form": np.array(form, np.int64),
                "iterations": np.array(iterations, np.int64),
                "model": np.array(model, np.int64)}
        if self.oob is not None:
            flags = self.oob[1]
            for block in range(cycles):
                if block + OOB_DATA + 6 < flags.shape[0] and flags[block + OOB_DATA + 6]:
                    events[block] |= EVT_OOB
        path = signal_path(np.array(codes, np.int64).reshape(-1, LANES), tags, bank, events)
        self.fold_trace = {}
        self.oob_first = oob_monitor(path["stage6"], tags["valid"], tags["reserved"], thresholds,
                                     cycles, self.fold_trace)
        self.path = path
        self.tags = tags
        for text in format_beats(path, beats):
            records.append(text)
        records.sort(key=lambda record: (record[0], record[1]))
        return [text for _, _, text in records], beats


def format_beats(path, beats):
    """B records of the accepted beats."""
    if not beats:
        return []
    blocks = np.array([block for _, block, _ in beats], np.int64)
    words = path["out"][blocks] & 0xFFFF
    weights = 1 << np.arange(LANES, dtype=np.int64)
    res = path["reserved"][blocks].astype(np.int64) @ weights
    clip = path["clip"][blocks].astype(np.int64) @ weights
    winv = path["winv"][blocks].astype(np.int64)
    events = path["events"][blocks] & 0xF
    out = []
    for index, (cycle, _, overflow) in enumerate(beats):
        data = "".join(f"{word:04x}" for word in words[index][::-1].tolist())
        user = (int(res[index]) | (int(clip[index]) << 16) | (int(overflow) << 32)
                | (int(winv[index]) << 33) | (int(events[index]) << 34))
        out.append((cycle, 0, f"B {cycle} {data} {user:010x}"))
    return out
