# Merak-TIADC

Merak-TIADC is an online mismatch-calibration block for a sixteen-way, 12-bit
time-interleaved ADC. At 533.33 MHz it takes sixteen samples a clock, injects a
known tone at reserved instants `n = r*Msigma`, estimates the offset, gain and
spectral parameter phi of every sub-ADC with an NLMS or LMS estimator through a
Farrow filter, and corrects every sample with up to six pipelined block-parallel
Gauss-Seidel iterations that also rebuild the reserved samples from the band
limit. The RTL is Verilog-2005, the testbench SystemVerilog under Verilator,
and the flow targets ASAP7 with the OpenROAD flow scripts.

## Block diagram

```
 s_adc_* ──► mk_ingest ──► mk_ogcorr ──► mk_gsi_stage x6 ──► mk_bweq ──► mk_axis_out ──► m_axis_*
   16x12b       │  ▲           ▲               ▲                              (64-beat FIFO)
                │  │ mask,     │ g, o          │ hinv, hinv*phi^l
   reserved     │  │ phases    │               │
   samples      ▼  │           └─── mk_pbank ──┘ (banks A/B, commits, mean removal)
  mk_guard ◄─ mk_calsched ──► cal_inject, cal_dac_word (LEAD clocks ahead)
      │                             ▲
      ▼                             │ live state, manual load
  mk_farrow_est ──► mk_nlms ────────┘
 s_apb_* ──► mk_regs (configuration, counters, readback, irq)
```

## Features

- Sixteen 12-bit lanes with over-range bits and block valid, per-lane
  alignment delays of 0 to 3 clocks.
- Reserved-instant sequencer for any odd Msigma from 7 to 63, inject strobes
  and calibration-DAC word with a programmable lead of 0 to 63 clocks, NCO
  reference with phase and amplitude trims.
- NLMS or LMS estimation of offset, gain and phi for every sub-ADC, closing
  its update loop in seven clocks, with subfilter responses accurate at any
  reference frequency and parameter clamping.
- Guard: over-range and invalid-block rejection, a residual outlier test
  against the running mean, an acquisition state after reset and mode
  changes, an out-of-band power monitor that flags without gating, and a
  divergence watchdog that rolls the estimator back to the last good bank
  and halves the step size.
- Double-buffered parameter banks with auto, freeze, manual and off control,
  mean gain and timing removal at commit, and readback of both banks and the
  live state.
- Timing-skew and bandwidth mismatch models, the latter with its fixed
  33-tap equalizer on constant digit trees over `d = -8 .. 24`. Zero to six iterations in GSI or aGSI form, with a fixed latency
  of 107 clocks in every mode.
- AXI4-Stream output of sixteen 16-bit samples a beat with reconstructed,
  clipped, overflow, window-invalid and guard event flags, and a 64-beat
  FIFO on register-file macros whose overflow discards the backlog, is
  counted and is flagged at resumption.
- APB4 register file with counters and a level interrupt, and a C register
  header in `include/mk_tiadc_regs.h`.

Every open item is listed in `doc/known_issues.rst`.

## Measured results

The figures below were measured on the committed design, each by the make
target named beside it. Targets are the customer's requirements.

| Item | Requirement | Measured | Make target |
|---|---|---|---|
| Target 1, accuracy | SNDR within 1 dB of the double-precision model on the same 12-bit samples, every interleave spur below -80 dBFS | with 0.14 LSB rms thermal noise, SNDR 57.83 dB against 58.04 dB, worst spur -86.5 dBFS | `make test T=top.target1_accuracy` |
| Target 2, convergence | parameter MSE below 1e-6 within 20,000 sample periods, mean of 32 seeds | alpha 8.2e-9, beta 4.1e-8, phi 2.5e-8 | `make test T=top.target2_convergence` |
| Target 3, robustness | every event flagged, no parameter moves more than 1e-3, SNDR outside the events within 1 dB of target 1 | with 0.14 LSB rms thermal noise at four seeds, worst seed 4 for parameters (largest move 6.91e-4 from the converged mean), worst seed 3 for SNDR (57.42 dB against 57.79 dB), every replaced sample rejected, both clipping bursts and every tone beat flagged | `make test T='top.target3_robustness*'` |
| Target 4, latency | fixed, at most 120 cycles with six iterations | 107 cycles in all 112 mode settings tried | `make test T=top.target4_latency` |
| Exact match | RTL output equals the bit-accurate model | every beat, strobe, DAC word and APB response of every top-level test | `make test` |
| Block-parallel form | within 1 dB of the sequential aGSI | 60.9 dB against 61.1 dB in the target 1 case, worst shortfall 0.4 dB over Msigma 7, 9, 11, 63 | `make study` |
| Code coverage | 90% of RTL lines and branches | 100.0% of line points, 99.6% of branch points, every test plan cover point hit, in the 2-core CI run before the directed saturation tests were added | `make coverage` |
| Formal | ordering, ownership, nothing lost, progress | 4 unbounded proofs with their cover runs (FIFO order and stability, reserved spacing, one update in flight with no stale write-back, bank hold-off, commit progress and rollback order) | `make formal` |
| Mutants | 30 one-line faults and each unit's share, survivors killed, proved equivalent or waived (at most 2) | 33 rows: 32 killed, 1 proved equivalent with eqy, none waived; the three equalizer rows drawn since were run alone and killed | `make mutants` |
| Subfilter responses | bound of the Estimator specification, section 3.3 | largest error 2.7e-5 at any reference frequency | `make coeffs-check` |
| Synthesis at 1875 ps, slow corner setup and fast corner hold | no negative slack | every unit met but `mk_nlms` (-229.4 ps at 461 endpoints); full stage +59.4 / +36.7 ps at 1,983,885 cells, `mk_bweq` +574.9 / +36.7 ps at 178,543 cells, 1 h 31 min and 6.2 GB peak for the whole run (table in `doc/flow.rst`, section 6.5) | `make synth` |
| Layout at 1875 ps | every net routed, no router DRC violation, no negative setup (slow corner) or hold (fast corner) slack | `mk_ogcorr` +174.6 / +39.2 ps, `mk_ingest` +1017.8 / +31.4 ps, 0 DRC each; `mk_axis_out` failed hold repair at its macro pins; other units not laid out | `make pnr-unit RUN=<unit>` |
| Gate level | one top-level test beat for beat with the model, control outputs known after reset from X | `top.smoke` and `top.mode_change` exact with the `mk_ingest`, `mk_calsched`, `mk_axis_out`, `mk_ogcorr` and `mk_regs` netlists; X-start check passed on the `mk_ingest`, `mk_calsched`, `mk_axis_out`, `mk_ogcorr`, `mk_regs`, `mk_pbank`, `mk_guard` and `mk_farrow_est` netlists; `mk_nlms` only on an earlier netlist, `mk_bweq`, the stage and the glue not run | `make gate`, `make gate-reset` |
| Bandwidth model | (no target) | 58.29 dB in auto mode, 59.85 dB with the plant's parameters against 59.8 dB for the double-precision model; 60.5 dB in the study with the committed tables | `make test T=top.bandwidth`, `make study` |

Thirteen estimator runs at Msigma 63 or with the bandwidth model, and LMS at
the step size of the method paper, miss the target 2 figure while matching
the model exactly. They, the layout and gate-level runs not yet made and
every other open item are in `doc/known_issues.rst`.

## Use

The test command, which continuous integration runs through `.ci/run`, is

```
make ci
```

It creates a Python environment in `build/venv`, then runs lint, the
coefficient check, the model tests, every unit testbench, the top-level tests
with their comparison against the bit-accurate model, the elaboration checks,
the formal proofs, the mutants and coverage. `make help` lists every target,
and `doc/flow.rst` describes them.

`make synth` is hierarchical, because six full stages do not fit a 24 GB
machine flat. Each unit is synthesized once at full size by the stock
OpenROAD flow for ASAP7 from `syn/config.mk` and `syn/constraint.sdc` and
timed by OpenSTA at the slow and fast corners, with hierarchy kept inside
the stage at one Pass 1 slot, one Pass 2 lane and the aGSI unit. The glue of
`mk_top` is timed with a register on every unit port. Stages 2 to 6 are not
synthesized apart from stage 1, and no path is timed through two units.
The steps run side by side under a memory bound, and the table of
`doc/flow.rst`, section 6.5, comes from one run.

`make pnr` lays out each unit of up to 40,000 cells whole from the same
config and SDC, and the stage as the three modules its synthesis keeps
(Pass 1 slot 0, 59,867 cells; one Pass 2 lane, 56,153; aGSI, 96,707),
because a stage with fewer lanes does not fit its latency at full filter
length. Only `mk_ogcorr` and `mk_ingest` have been laid out so far (section 7
of `doc/flow.rst`). `make gate` runs unit netlists in the top-level testbench
against the bit-accurate model, and `make gate-reset` starts each unit
netlist from X in Icarus (section 11). Both run outside CI and cover part of
the design, as `doc/known_issues.rst` lists.

The specification is `doc/interface.rst` (ports, registers and behaviour)
with `doc/datapath.rst`, `doc/estimator.rst` and `doc/bank.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `mk_top.f` (whole design), `mk_gsi_stage.f` (one stage), generated coefficient tables |
| `dv/tb/`, `dv/unit/` | top-level and unit testbenches |
| `dv/sva/`, `dv/formal/` | bound assertion checkers, SymbiYosys proofs |
| `dv/sim_models/` | simulation models of the ASAP7 register-file macros |
| `dv/model/` | double-precision and bit-accurate NumPy models |
| `dv/mutants/` | deliberate test bugs for mutation testing |
| `dv/gate/` | gate-level simulation and X-start reset check |
| `doc/` | specification and reports (reStructuredText) |
| `syn/` | OpenROAD flow configuration, constraints and timing scripts |
| `scripts/` | coefficient design, test, coverage and mutant runners |
| `include/` | register header |
