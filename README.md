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
  its update loop in seven clocks, with parameter clamping. A reference
  frequency outside the design band of the subfilters is a configuration
  error that stops updates and raises a status bit and an interrupt.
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
- APB4 register file with counters and a level interrupt, read data taken
  from a register loaded in the setup phase, and a C register header in `include/mk_tiadc_regs.h`, checked against the register map of
  the model by `dv/model/tests/test_regs_header.py`.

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
| Exact match | RTL output equals the bit-accurate model | every beat, strobe, DAC word and APB response, and `irq` in every cycle, of every top-level test | `make test` |
| Block-parallel form | within 1 dB of the sequential aGSI | 60.9 dB against 61.1 dB in the target 1 case, worst shortfall 0.4 dB over Msigma 7, 9, 11, 63 | `make study` |
| Code coverage | 90% of RTL lines and branches | 100.0% of line points (378), 100.0% of branch points (437), all 30 test plan cover points hit, in the CI run at commit `de623b8` | `make coverage` |
| Formal | ordering, ownership, nothing lost, progress | 4 unbounded proofs with their cover runs (FIFO order and stability, reserved spacing, one update in flight with no stale write-back, bank hold-off, commit progress and rollback order) | `make formal` |
| Mutants | 30 one-line faults and each unit's share, survivors killed, proved equivalent or waived (at most 2) | 33 rows, all 33 killed, none proved equivalent or waived, in the CI run at commit `de623b8` | `make mutants` |
| Subfilter responses | bound of the Estimator specification, section 3.3 | largest error 2.7e-5 at any reference frequency | `make coeffs-check` |
| Synthesis at 1875 ps, slow corner setup and fast corner hold | no negative slack | one `make synth` run before the fixes of this release met in every unit (least setup slack `mk_farrow_est` +2.5 ps, least hold slack `mk_calsched` +1.4 ps; `mk_nlms` +155.0 / +36.7 ps at 291,874 cells, full stage +59.4 / +36.7 ps at 1,983,885 cells, `mk_bweq` +574.9 / +36.7 ps at 178,543 cells; 1 h 2 min, 6.2 GB peak, `doc/flow.rst`, section 6.5); the units changed since, each by `make synth-unit`: `mk_regs` +716.5 / +52.0 ps at 29,496 cells, `mk_guard` +92.2 / +36.7 ps at 65,271, `mk_calsched` +91.3 / +1.4 ps at 10,000, `mk_ingest` +1161.3 / +36.7 ps at 4,678, `mk_axis_out` +399.4 / -1.4 ps at 5,195 (hold at its macro write pins with ideal clocks, met at the fast corner after the clock tree step of a check run); `make synth` not run again on the present RTL | `make synth`, `make synth-unit UNIT=<unit>` |
| Layout at 1875 ps | every net routed, no router DRC violation, no negative setup (slow corner) or hold (fast corner) slack | met by `mk_ingest` +958.1 / +27.6 ps, `mk_ogcorr` +174.6 / +39.2 ps and `mk_calsched` +163.7 / +2.2 ps whole (the first and last on their RTL before the reference configuration error), and by `mk_guard_resid` (8.9 % of `mk_guard`) +72.2 / +45.4 ps, `mk_pbank_div` (9.0 % of `mk_pbank`) +688.0 / +28.5 ps, `mk_bweq_lane` (6.9 % of `mk_bweq`) +81.1 / +60.7 ps and `mk_gsi_agsi` at one slot +158.0 / +32.0 ps, 0 DRC each; `mk_axis_out` missed hold at its macro write-data pins in two attempts on its earlier RTL, and after its RAM write change met hold at the clock tree step but stopped in detailed routing with no path to some macro pins in two attempts; `mk_regs` not laid out on its registered read path; other runs not made (`doc/flow.rst`, sections 7.4 and 7.5) | `make pnr-unit RUN=<run>` |
| Gate level | one top-level test beat for beat with the model, control outputs known after reset from X | on the RTL before the fixes of this release: `top.smoke` and `top.mode_change` exact with the `mk_ingest`, `mk_calsched`, `mk_ogcorr`, `mk_regs`, `mk_pbank` and `mk_guard` netlists, the stage's own module and its Pass 1 slot 2 and Pass 2 lane modules, each in an otherwise RTL design, `top.smoke` with the `mk_axis_out` netlist, and both with the glue netlist, which keeps the `STAGE` of each stage; X-start check with valid inputs rising over unknown data after resets of one and four edges passed on the `mk_ingest`, `mk_calsched`, `mk_axis_out`, `mk_ogcorr`, `mk_regs`, `mk_pbank` and `mk_farrow_est` netlists and on `mk_guard` after one edge, finding 7 of 10 single-reset removals; not run on the netlists of the changed units, on `mk_farrow_est`, `mk_nlms` and `mk_bweq` beat for beat, or on the aGSI module and Pass 1 slots 0 and 1 (`doc/flow.rst`, section 11.4) | `make gate`, `make gate-reset`, `make gate-reset-break` |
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
config and SDC (`mk_regs` with a floorplan of its own for its 9,208 ports).
The larger units have no parameter for fewer lanes or slots and go as the
modules they contain, each with a config naming its unit and its share:
`mk_pbank_div` 6,047 cells, `mk_cos_lookup` 8,162, `mk_guard_resid` 5,650,
`mk_guard_wdog` 13,574, `mk_guard_oob` 45,109, `mk_nlms_loop` 23,008 and
`mk_nlms_norm` 39,367 (one of three each), and one `mk_bweq` lane filter
12,372. A stage with fewer lanes does not fit its latency at full filter
length, so the stage goes as the modules its synthesis keeps: Pass 1 slot 0
59,867 and slot 2 39,483, one Pass 2 lane 56,153, and aGSI 96,707 (11,549 at
one slot). Runs above 40,000 cells are not laid out, and the logic of a unit
outside its modules has no layout (section 7 of `doc/flow.rst`).

`make gate` runs the top-level tests with the netlists of one or a few units
at a time in an otherwise RTL design, and with one kept module of the stage
netlist (or the stage's own module) at a time in stage 1, because the whole
netlist does not fit a 24 GB machine under Verilator. `make gate-reset`
starts every unit netlist alone from X in Icarus, the stage as its own module
with the kept modules as X sources, and checks the wiring of the glue
(section 11 of `doc/flow.rst`). Both run outside CI and do not yet cover
every netlist, as `doc/known_issues.rst` lists.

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
