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
 16 x 12 b    ▲    │           ▲                ▲                        64-beat FIFO
              │    │           │ g, o           │ hinv, hinv*phi^l
              │    │           └─── mk_pbank ───┘ banks A/B, commit, mean removal
              │    │                   ▲ live state, rollback
              │    │ reserved samples  └───────────┐
              │    ▼                               │
              │  mk_guard ──► mk_farrow_est ──► mk_nlms
              │ mask, phases
 mk_calsched ─┴──► cal_inject, cal_dac_word (LEAD clocks ahead)

 s_apb_* ──► mk_regs (configuration, counters, readback, irq) ──► every unit
```

## Features

- Sixteen 12-bit lanes with over-range bits and block valid, and per-lane
  alignment delays of 0 to 3 clocks.
- Reserved-instant sequencer for any odd Msigma from 7 to 63, inject strobes
  and calibration-DAC word with a programmable lead of 0 to 63 clocks, and an
  NCO reference with phase and amplitude trims. A reference frequency outside
  the design band of the subfilters is a configuration error that stops
  updates and raises a status bit and an interrupt.
- NLMS or LMS estimation of offset, gain and phi for every sub-ADC, with an
  update loop of seven clocks and parameter clamping.
- Guard with over-range and invalid-block rejection, a residual outlier test
  against the running mean, an acquisition state after reset and mode
  changes, an out-of-band power monitor that flags without gating, and a
  divergence watchdog that rolls the estimator back to the last good bank
  and halves the step size.
- Double-buffered parameter banks with auto, freeze, manual and off control,
  mean gain and timing removal at commit, and readback of both banks and the
  live state.
- Timing-skew and bandwidth mismatch models, the latter with its fixed 33-tap
  equalizer over `d = -8 .. 24`, and zero to six iterations in GSI or aGSI
  form with a fixed latency of 107 clocks in every mode.
- AXI4-Stream output of sixteen 16-bit samples a beat with reconstructed,
  clipped, overflow, window-invalid and guard event flags, and a 64-beat FIFO
  on register-file macros whose overflow discards the backlog, is counted and
  is flagged at resumption.
- APB4 register file with counters and a level interrupt, read data selected
  in the setup phase into a register, writes refused with `PSLVERR` beyond
  the limits of `MSIGMA`, `MU` (below 2) and `TRIM_AMP` (no reference term
  saturates), and a C register header
  (`include/mk_tiadc_regs.h`) that a model test checks against the register
  map of the model.

## Measured results

Each figure below was measured by the make target in its row, on the commit
or run given beside it. The requirement column holds the customer's figure.
The target and CI figures come from `.ci/run` on two cores at seed 1, at
commit `0952f7e`, whose RTL is that of `de623b8`, and again at `7fbdee1`,
whose RTL is the same, and the checks and target 1 again at `bdda73b` on
eight cores, whose RTL and checks are those of the present tree
(Merak-TIADC Build and Check Flow, section 9.1). Layout is at
1875 ps, with setup at the slow corner and hold at the fast corner after
routing. Layout and gate-level results take one row for
each run, or for each group of runs in the same state, and a run that has not
been made says so.

| Item | Requirement | Measured | Make target | Run |
|---|---|---|---|---|
| Target 1, accuracy | SNDR within 1 dB of the double-precision model on the same 12-bit samples, every interleave spur below -80 dBFS | 57.83 dB against 58.04 dB, worst spur -86.5 dBFS, with 0.14 LSB rms thermal noise | `make test T=top.target1_accuracy` | CI at `7fbdee1` and `bdda73b`, Verification Plan, section 5 |
| Target 2, convergence | parameter MSE below 1e-6 within 20,000 sample periods, mean of 32 seeds | alpha 8.2e-9, beta 4.1e-8, phi 2.5e-8 | `make test T=top.target2_convergence` | CI at `7fbdee1`, Verification Plan, section 5 |
| Target 3, robustness | every event flagged, no parameter moves more than 1e-3, SNDR outside the events within 1 dB of target 1 | four seeds with thermal noise, largest move 6.91e-4 (seed 4), worst SNDR 57.42 dB against 57.79 dB (seed 3), every replaced sample rejected | `make test T='top.target3_robustness*'` | CI at `7fbdee1`, Verification Plan, section 5 |
| Target 4, latency | fixed, at most 120 cycles with six iterations, the same in every mode | 107 cycles, 1,620 beats over 112 mode settings | `make test T=top.target4_latency` | CI at `7fbdee1`, Verification Plan, section 5 |
| Exact match | output equals the bit-accurate model | every beat, strobe, DAC word and APB response, and `irq` in every cycle, in every passing top-level test | `make test` | CI at `bdda73b` |
| Block-parallel form | convergence shown against a double-precision model | two-pass aGSI-Q with the committed tables 60.9 dB against 61.1 dB for the sequential aGSI in the target 1 case, largest shortfall 0.4 dB over the study | `make study` | `d666040`, Convergence Study, section 9 |
| Coefficient tables | frequency response checked by the design script | within the bound of every subfilter | `make coeffs-check` | CI at `bdda73b` |
| Lint, elaboration | Verilator `-Wall` and slang clean with every waiver reasoned, no latch, loop, undriven or multiply driven net | passed | `make lint`, `make elab` | CI at `bdda73b` |
| Code coverage | 90 % of lines and branches, the test plan's cover points | 100 % of lines and branches | `make coverage` | CI at `bdda73b` |
| Formal | proofs at small sizes where the block has ordering, ownership, loss or progress to show | 8 runs passed, a k-induction proof and a cover run each for `mk_axis_out`, `mk_calsched`, `mk_nlms` and `mk_pbank` | `make formal` | CI at `bdda73b` |
| Mutants | 30 one-line faults, survivors killed or proved equivalent, at most 2 waived | 33 rows, 33 killed | `make mutants` | CI at `bdda73b` |
| CI time | aims at half an hour | 32 min at `0952f7e` and 40 min at `7fbdee1` on two cores, above the aim (known issue), 23 min at `ae9f49f` on six shared cores and 17 min at `bdda73b` on eight shared cores, each on a fresh clone with an empty `HOME` | `.ci/run` (`make ci`) | Build and Check Flow, section 9.1 |
| Synthesis, every unit and the stage, 1875 ps | full-size design synthesized and timed, failing paths fixed in the RTL | met in every unit, least setup slack +2.5 ps (`mk_farrow_est`), least hold slack +1.4 ps (`mk_calsched`), stage 1,983,885 cells at +59.4 / +36.7 ps, 1 h 2 min and 6.2 GB peak | `make synth` | `aa03c9c`, Build and Check Flow, section 6.5 |
| Synthesis, every unit of the present RTL | as above | met at both corners in every unit but `mk_axis_out`, least setup slack +2.5 ps (`mk_farrow_est`); `mk_axis_out` -1.4 ps of hold at the macro write pins with ideal clocks; `mk_regs` with its write limits 29,224 cells at +716.0 / +47.4 ps | `make synth-unit UNIT=<unit>` | `0952f7e`, `mk_regs` at `2ab3d29`, Build and Check Flow, section 6.6 |
| Synthesis, stage and glue of the present RTL | as above | stage 1,983,885 cells at +59.4 / +36.7 ps, glue at +1253.1 / +21.7 ps, no failing endpoint | `make synth-stage-netlist`, `make synth-stage-sta`, `make synth-stage-hold`, `make synth-glue-sta` | `0952f7e`, Build and Check Flow, section 6.6 |
| Layout, `mk_ingest` whole | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | met, +986.3 / +28.5 ps, 0 DRC | `make pnr-unit RUN=mk_ingest` | `146b180` |
| Layout, `mk_ogcorr` whole | as above | met, +174.6 / +39.2 ps, 0 DRC | `make pnr-unit RUN=mk_ogcorr` | `4942a30` |
| Layout, `mk_calsched` whole | as above | met, +99.4 / +13.5 ps, 0 DRC, macro pins on their routing tracks | `make pnr-unit RUN=mk_calsched` | `146b180` |
| Layout, `mk_guard_resid` (8.9 % of `mk_guard`) | as above | met, +72.2 / +45.4 ps, 0 DRC | `make pnr-unit RUN=mk_guard_resid` | `157ea5c` |
| Layout, `mk_pbank_div` (9.0 % of `mk_pbank`) | as above | met, +688.0 / +28.5 ps, 0 DRC | `make pnr-unit RUN=mk_pbank_div` | `157ea5c` |
| Layout, `mk_gsi_agsi` at one slot (0.6 % of the stage) | as above | met, +158.0 / +32.0 ps, 0 DRC | `make pnr-unit RUN=mk_gsi_agsi_slot1` | `157ea5c` |
| Layout, one `mk_bweq` lane filter (6.9 % of `mk_bweq`) | as above | met, +81.1 / +60.7 ps, 0 DRC | `make pnr-unit RUN=mk_bweq_lane` | `0d1668a` |
| Layout, `mk_axis_out` whole | as above | met in the sixth attempt, +328.8 / +1.7 ps, 0 DRC, with the macro pins snapped onto their routing tracks and a 5 ps hold repair margin; the earlier attempts stopped at pins off their tracks (`DRT-0255`) or missed hold at the macro write pins (-1.8 ps in the fifth) | `make pnr-unit RUN=mk_axis_out` | `eefbaba`, Build and Check Flow, sections 7.2 and 7.4 |
| Layout, `mk_regs` whole | as above | met, +279.9 / +52.2 ps, 0 DRC, on its RTL before the write limits | `make pnr-unit RUN=mk_regs` | `0952f7e` |
| Layout, `mk_cos_lookup` (6.6 % of `mk_farrow_est`) | as above | met, +119.0 / +95.6 ps, 0 DRC | `make pnr-unit RUN=mk_cos_lookup` | `0952f7e` |
| Layout, `mk_guard_wdog` | as above | no result | `make pnr-unit RUN=mk_guard_wdog` | Build and Check Flow, section 7.5 |
| Layout, `mk_nlms_loop` (1 of 3 in `mk_nlms`) | as above | met in the second attempt with its port budget from `mk_nlms`, +96.9 / +23.9 ps, 0 DRC; the first, at the unit-port budget, missed setup at 70 output ports (-261.2 ps) | `make pnr-budget RUN=mk_nlms_loop`, `make pnr-unit RUN=mk_nlms_loop` | `fdf5898`, Build and Check Flow, sections 7.2.1 and 7.4 |
| Layout, `mk_nlms_norm` (1 of 3 in `mk_nlms`) | as above | met, +3.7 / +24.9 ps, 0 DRC | `make pnr-unit RUN=mk_nlms_norm` | `0952f7e` |
| Layout, `mk_gsi_pass1_slot2` (Pass 1 slot 2, 2.0 % of the stage) | as above | met in the second attempt with its port budget from the stage netlist, +34.2 / +32.9 ps, 0 DRC; the first, at the unit-port budget, missed setup at 74 endpoints from input ports (-190.2 ps) | `make pnr-budget RUN=mk_gsi_pass1_slot2`, `make pnr-unit RUN=mk_gsi_pass1_slot2` | `6e8736c`, Build and Check Flow, section 7.4 |
| Layout, `mk_gsi_pass2` (one Pass 2 lane, 2.8 % of the stage) | as above | met, +52.3 / +45.2 ps, 0 DRC, 57,830 cells, 15.6 GB | `make pnr-unit RUN=mk_gsi_pass2` | `6e8736c`, Build and Check Flow, section 7.4 |
| Layout, `mk_guard` and `mk_pbank` whole | as above | not run to the end; taken to global routing with port delays from a register clock pin, 0 and 12 hold buffers, setup -35.8 and -83.8 ps; detailed routing not run (about 19.6 and 22.5 GB) | `make pnr-unit RUN=mk_guard`, `make pnr-unit RUN=mk_pbank` (flow to `grt`) | `2aa7d3e`, Build and Check Flow, section 7.5 |
| Layout, `mk_gsi_pass1` (Pass 1 slot 0, 3.0 % of the stage) | as above | not met in the first attempt, 0 DRC, hold +32.2 ps, setup -198.0 ps at 71 endpoints on paths from the lane select `s_lane` into the window sum | `make pnr-unit RUN=mk_gsi_pass1` | `6e8736c`, Build and Check Flow, section 7.4 |
| Layout, `mk_guard_oob`, `mk_gsi_agsi` | as above | not run | `make pnr-unit RUN=<run>` | Build and Check Flow, section 7.5 |
| Gate level, every unit netlist and the glue | the netlist passes one top-level test | `top.smoke` and `top.mode_change` exact in every unit netlist and the glue; `top.bandwidth` and `top.apb_read_timing` (`irq` raised and cleared) exact in every unit netlist and the glue; `top.soak` exact in `mk_farrow_est` and `mk_bweq`; the four tests exact with the `mk_regs` netlist of the write limits | `make gate` | `0952f7e`, `d666040`, `mk_regs` at `2ab3d29`, Build and Check Flow, section 10.4 |
| Gate level, stage aGSI and Pass 1 slot 0 | as above | `top.smoke` and `top.mode_change` exact, each in stage 1 | `make gate GATE_UNITS=stage.<part>` | `0952f7e`, Build and Check Flow, section 10.4 |
| Gate level, stage Pass 1 slots 1 and 2, Pass 2 lane, own module | as above | `top.smoke` and `top.mode_change` exact, each in stage 1, and `top.bandwidth` and `top.apb_read_timing` exact with the own module | `make gate GATE_UNITS=stage.<part>` | `d666040`, RTL of `0952f7e`, Build and Check Flow, section 10.4 |
| X-start, every unit netlist, the stage's own module and the glue wiring | started from X in Icarus, every control output known after reset | passed after resets of one and four edges; a valid that `mk_top` holds low for some cycles after reset is held as long on the bench, and the producer's run checks that hold, the tag valids of `mk_ogcorr` and `mk_bweq` included | `make gate-reset` | `0952f7e`, `d666040`, `14a9fe4` and `2ab3d29`, Build and Check Flow, section 10.4 |
| X-start, single-reset removals | (no requirement) | 10 of 13 found, the 3 missed cannot reach a port | `make gate-reset-break` | `0952f7e`, Build and Check Flow, section 10.4 |

The 13 known failures are twelve estimator runs at Msigma 63 or with the
bandwidth model and LMS at the step size of the method paper, which miss the
target 2 figure. They and every other open item are listed in the
Merak-TIADC Known Issues (`doc/known_issues.rst`).

## Use

`make ci` is the command that continuous integration runs (through
`.ci/run`). It creates a Python environment in `build/venv` and runs lint,
the coefficient check, the model tests, every unit testbench, the top-level
tests with their comparison against the bit-accurate model, the elaboration
checks, the formal proofs, the mutants and coverage. `make help` lists the
targets, and the Merak-TIADC Build and Check Flow (`doc/flow.rst`)
describes them.

`make synth` synthesizes each unit of `mk_top` once at full size, and the
stage once with its Pass 1 slots, Pass 2 lanes and aGSI unit kept as modules,
because six full stages do not fit a 24 GB machine flat. It times each
netlist with OpenSTA for setup at the slow corner and hold at the fast
corner, and times the glue of `mk_top` against a register on every unit
port. No path is timed through two units, and stages 2 to 6 are not
synthesized apart from stage 1. `make synth` does not fail on a negative
slack, so its table must be read (Build and Check Flow, section 6).

`make pnr` lays out, from one config (`syn/config.mk`), the units of up to
70,000 cells whole (`mk_ingest`, `mk_ogcorr`, `mk_calsched`,
`mk_axis_out`, `mk_regs`, `mk_guard` and `mk_pbank`, three of them with
floorplans of their own). The larger units have no parameter for fewer lanes
or slots and go as the modules they contain, and `mk_guard` and `mk_pbank`
also do: `mk_pbank_div`, `mk_cos_lookup` of `mk_farrow_est`,
`mk_guard_resid`, `mk_guard_wdog` and `mk_guard_oob`, `mk_nlms_loop` and
`mk_nlms_norm`, and one `mk_bweq` lane filter. A stage with fewer lanes does
not fit its latency at full filter length, so the stage goes as the modules
that its synthesis keeps: Pass 1 slots 0 and 2, one Pass 2 lane, and aGSI at
three slots and at one. The runs of `mk_nlms_loop` and of the stage
modules take their port delays from the logic of their unit around them,
which `make pnr-budget` measures on the unit netlist. The whole `mk_guard`
and `mk_pbank` take the budgets between units of `syn/constraint.sdc` from a
register clock pin of the unit, and the other runs take them from the ideal
clock edge. After macro placement every register-file macro is turned and
moved so that its pins lie on their routing tracks. Every run synthesizes its
RTL again, and the logic of a unit outside its modules has no layout (Build
and Check Flow, section 7).

`make gate` runs `top.smoke`, `top.mode_change`, `top.bandwidth` and
`top.apb_read_timing` with the netlists of one or a few units in an otherwise
RTL design, and with one kept module of the stage netlist at a time in stage
1, and compares every beat with the model.
`make gate-reset` starts each unit netlist alone from X in Icarus and checks
the wiring of the glue (Build and Check Flow, section 10). Both run outside
CI.

The specification is the Merak-TIADC Interface Specification
(`doc/interface.rst`, ports, registers and behaviour), with the Datapath and
Unit Contract, the Estimator and the Parameter Bank documents in `doc/`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `mk_top.f` (whole design) and a file list per unit (`mk_gsi_stage.f` for one stage), generated coefficient tables |
| `dv/tb/`, `dv/unit/` | top-level and unit testbenches |
| `dv/sva/`, `dv/formal/` | bound assertion checkers, SymbiYosys proofs |
| `dv/sim_models/` | simulation models of the ASAP7 register-file macros |
| `dv/model/` | double-precision and bit-accurate NumPy models |
| `dv/mutants/` | mutant table and fault operators |
| `dv/gate/` | gate-level simulation and X-start reset check |
| `doc/` | specification and reports (reStructuredText) |
| `syn/` | OpenROAD flow configuration, constraints and timing scripts |
| `scripts/` | coefficient design, test, coverage and mutant runners |
| `include/` | register header |
