# Merak-TIADC 1.0

Merak-TIADC is an online mismatch-calibration block for a sixteen-way, 12-bit
time-interleaved ADC, at 533.33 MHz with sixteen samples a clock (8.533 GS/s).
At reserved instants `n = r*Msigma` a known tone is injected and the sample
is zeroed in the signal path. The estimator fits the offset, gain and
spectral parameter phi of every sub-ADC to these samples with NLMS or LMS
through a Farrow filter. Up to six pipelined block-parallel Gauss-Seidel
iterations correct every sample and rebuild the reserved ones from the band
limit, and each corrected block leaves as one AXI4-Stream beat after a fixed
107 clocks.

This README describes release 1.0. The RTL is hand-written
Verilog-2005, the testbench is SystemVerilog under Verilator with a
bit-accurate NumPy model, and synthesis and layout use the OpenROAD flow
scripts for ASAP7. The ports, registers and
behaviour are specified in the Merak-TIADC Interface Specification, with
the Datapath and Unit Contract, the Iteration Stage Microarchitecture, the
Estimator and the Parameter Bank documents beside it in `doc/`.

## 1. Block Diagram

The main paths between the units of `mk_top` are drawn below.

```
 s_adc_* ──► mk_ingest ──► mk_ogcorr ──► mk_gsi_stage x6 ──► mk_bweq ──► mk_axis_out ──► m_axis_*
              ▲    │           ▲            ▲   ▲ │             │             ▲        64-beat FIFO
     mask,    │    │           │ g, o       │   │ │ tags,       │ tag         │ tag with
     phases   │    │           │       hinv │   │ │ stage 6     │             │ guard flags
              │    │           │            │   │ ▼ output      │             │
              │    │           └─ mk_pbank ─┘  mk_guard ◄───────┘             │
              │    │                  ▲  │        │   └───────────────────────┘
              │    │       live state │  │ load   │ accept, step size
              │    │                  │  ▼        ▼
              │    │                 mk_nlms ◄── mk_farrow_est
              │    │                                  ▲
              │    └──── reserved samples ────────────┘
              │
 mk_calsched ─┴──► cal_inject, cal_dac_word (LEAD clocks ahead)

 s_apb_* ──► mk_regs (configuration, counters, status, readback, irq) ◄──► every unit
```

`mk_guard` passes the block tags from stage 1 to stage 2 and from `mk_bweq`
to `mk_axis_out`, adding its event flags, and reads the stage 6 output for
the out-of-band monitor. It also takes the reserved samples, tests the
residual of every update in `mk_nlms`, and rolls the estimator back through
`mk_pbank`.

## 2. Features

- Sixteen 12-bit lanes with over-range bits and a block valid, per-lane
  alignment delays of 0 to 3 clocks and sticky over-range status.
- Reserved instants for every odd Msigma from 7 to 63, inject strobes and a
  12-bit calibration-DAC word from an NCO with a lead of 0 to 63 clocks, and
  phase and amplitude trims of the estimator's reference. A reference
  frequency outside the design band of the subfilters stops updates and
  raises a status bit and an interrupt.
- NLMS or LMS estimation for every sub-ADC, up to three reserved samples a
  clock, with an update loop of seven clocks and parameter clamping.
- Guard with rejection of invalid blocks and of over-range near a reserved
  sample, a residual outlier test, acquisition after reset, a model or
  reference change and a return to auto, an out-of-band monitor that flags
  without gating, and a divergence watchdog that rolls back to the last good
  bank and halves the step size.
- Double-buffered parameter banks with auto, freeze, manual and off control,
  removal of the mean gain and, in the timing model, the mean phi at commit,
  and readback of both banks, the derived terms and the live estimator state.
- Timing-skew and bandwidth mismatch models, the latter with its fixed 33-tap
  equalizer, and 0 to 6 iterations in GSI or aGSI form at 107 clocks in every
  mode, readable in `LATENCY`.
- AXI4-Stream output of sixteen 16-bit samples a beat with reconstructed,
  clipped, overflow, window-invalid and guard event flags, and a 64-beat FIFO
  on register-file macros. An overflow discards the backlog, is counted and
  is flagged at resumption.
- APB4 register file with counters and one level interrupt, read data taken
  in the setup phase, and `PSLVERR` on unmapped or read-only addresses and
  beyond the limits of `MSIGMA`, `MU` and `TRIM_AMP`. The C header
  `include/mk_tiadc_regs.h` is compiled and compared with the model by a
  model test.

## 3. Installation and Use

CI needs `make`, Python 3.11 with `venv`, Verilator 5.052, slang, Yosys with
`read_slang`, Verible, SymbiYosys with Yices, and EQY. Synthesis and layout
need the OpenROAD flow scripts in `FLOW_HOME` (default `/opt/orfs/flow`), and
`make gate-reset` needs Icarus Verilog. `make venv` installs pinned NumPy,
SciPy and pytest into `build/venv`, so a clean machine with an empty `HOME`
needs no other set-up. The versions are given in the Merak-TIADC Build and
Check Flow, section 1, and the main commands are listed below.

```
.ci/run                            # continuous integration, make venv then make -k ci
make test T=top.target1_accuracy   # one test, by name, glob or unit
make synth                         # every unit, the stage and the glue at full size
make pnr                           # every layout run, then the layout table
make gate GATE_UNITS=mk_guard      # unit netlist in mk_top against the model
make gate-reset                    # each unit netlist from X in Icarus
```

`make ci` runs test, lint, elab, formal and mutants side by side and then
coverage. Synthesis, layout, the convergence study and the gate-level targets
run outside CI. No synthesis target fails on a negative slack, so its table
must be read.

Six full stages do not fit one flat run in 24 GB, so `make synth` maps each
distinct unit at full size and stage 1 with its Pass 1 slots, Pass 2 lanes
and aGSI unit kept as modules, and no path is timed through two units.
`make pnr` takes the config of each run in `syn/pnr/`, which includes
`syn/config.mk`, and takes every port delay from a register clock pin of the
run, with the budgets of `syn/constraint.sdc` or a port budget of its own. The units of up to 70,000 cells run whole (`mk_ingest`,
`mk_axis_out`, `mk_calsched`, `mk_ogcorr`, `mk_regs` and `mk_pbank`), and
`mk_guard`, above that count, also runs whole, with a swap file for its
detailed routing. `mk_farrow_est`, `mk_nlms`, `mk_bweq` and the stage have no
parameter for fewer lanes or slots and run as their modules. Their
other logic, stages 2 to 6 and the glue have no layout.

## 4. Measured Results

Each figure below was measured by the make target of its row at the commit
given. Simulations ran at seed 1, and timing is at 1875 ps with setup at the
slow corner and hold at the fast corner. The requirement column holds the
customer's figure. The RTL of `0952f7e` and `7fbdee1` is that of `de623b8`.
The target tests passed again in the CI runs at `bdda73b`, `a8c39e2`, `c71eb6f`, `aa9fb0e` and `c6b9b70`, where
their figures were not recorded. The full tables are in the Merak-TIADC Verification Plan, section
5, the Convergence Study, section 9, and the Build and Check Flow, sections
6.5, 6.6, 7.4, 7.5, 9.1 and 10.4.

| Item | Requirement | Measured | Make target | Commit |
|---|---|---|---|---|
| Target 1, accuracy | SNDR within 1 dB of the double-precision model on the same 12-bit samples, every interleave spur below -80 dBFS | one committed bank, after acquisition at `MU` 1.0 and `MU` 0.125 from clock 1,200 (Estimator specification, section 7.11), eight noise seeds and one auto run: SNDR 59.17 to 59.52 dB against 59.35 to 59.68 dB, worst spur -89.4 dBFS, plant noise 0.14 LSB rms | `make test T='top.target1*'` | `ff90b4f` |
| Target 2, convergence, timing model | parameter MSE below 1e-6 within 20,000 sample periods counted from cycle 0 after reset, mean of 32 seeds | alpha 8.0e-9, beta 4.0e-8, phi 2.5e-8 at `REF_FREQ` 0x3400_0000 | `make test T=top.target2_convergence` | `fae8569` |
| Target 2, convergence, bandwidth model | as above | alpha 2.1e-8, beta 1.4e-7, phi 1.2e-7 at the recommended `REF_FREQ` 0x6400_0000; missed at 0x3400_0000 with alpha 1.7e-7, beta 2.9e-6, phi 5.5e-6 (known failure); noisy plant, 20,000 samples from cycle 0 after reset | `make test T=top.est_m7_band_high`, `make test T=top.est_m7_band` | `25ed74c` |
| Target 3, robustness | every event flagged, no parameter moves more than 1e-3, SNDR outside the events within 1 dB | four seeds, largest move 6.91e-4 (seed 4), worst SNDR 57.42 dB against 57.79 dB (seed 3), every replaced sample rejected and flagged | `make test T='top.target3_robustness top.target3_robustness_seed*'` | `0952f7e`, `7fbdee1` |
| Target 3, robustness, steady-state step | as above | `MU` 0.125 from clock 1,200 (Estimator specification, section 7.11), four seeds, largest move 2.35e-4 (seed 2), worst SNDR 59.32 dB against 59.49 dB (seed 3), every replaced sample rejected and flagged | `make test T='top.target3_robustness_steady*'` | `05f9ed2` |
| Target 4, latency | fixed, at most 120 cycles with six iterations, the same in every mode, readable | 107 cycles for 1,620 beats over 112 mode settings, `LATENCY` reads 107 | `make test T=top.target4_latency` | `0952f7e`, `7fbdee1` |
| Exact match | output equals the bit-accurate model | every beat, strobe, DAC word and APB response, and `irq` in every cycle, in every top-level test | `make test` | `c6b9b70` |
| Block-parallel form | convergence shown against a double-precision model | two-pass aGSI-Q with the committed tables 60.9 dB against 61.1 dB for the sequential aGSI in the target 1 case, largest shortfall 0.4 dB | `make study` | `5b19c63` |
| Coefficient tables | frequency response checked by the design script | within the bound of every subfilter | `make coeffs-check` | `c6b9b70` |
| Lint | Verilator `-Wall` and slang clean, every waiver with a reason | passed | `make lint` | `c6b9b70` |
| Elaboration | no latch, loop, undriven or multiply driven net | passed | `make elab` | `c6b9b70` |
| Code coverage | 90 % of lines and branches, the cover points of the test plan | 100 % of 392 lines and 473 branches, every cover point hit | `make coverage` | `c6b9b70` |
| Formal | proofs at small sizes of ordering, ownership, loss and progress | 8 runs passed, a k-induction proof and a cover run each for `mk_axis_out`, `mk_calsched`, `mk_nlms` and `mk_pbank` | `make formal` | `c6b9b70` |
| Mutants | 30 one-line faults, survivors killed or proved equivalent, at most 2 waived | 33 rows, 33 killed | `make mutants` | `c6b9b70` |
| CI time | at most two hours on two cores, aims at half an hour | 21 min on eight cores; on two cores 28 min at `a8c39e2`, not measured since | `.ci/run` | `c6b9b70` |
| Synthesis, one whole run | full-size design synthesized and timed, failing paths fixed in the RTL | every unit and the stage met, least setup slack +2.5 ps (`mk_farrow_est`), least hold slack +1.4 ps (`mk_calsched`), stage 1,983,885 cells at +59.4 and +36.7 ps, 1 h 2 min, 6.2 GB peak | `make synth` | `aa03c9c` |
| Synthesis, units of the present RTL | as above | both corners met in every unit but `mk_axis_out`, whose macro write pins miss hold by 1.4 ps with ideal clocks; `mk_regs` 29,224 cells at +716.0 and +47.4 ps, `mk_pbank` 67,222 cells at +428.1 and +36.7 ps, `mk_guard` 73,466 cells at +301.5 and +36.7 ps, `mk_calsched` 9,985 cells at +309.2 and +1.4 ps | `make synth-unit UNIT=<unit>` | `0952f7e`, `mk_regs` at `2ab3d29`, `mk_pbank` at `c009974`, `mk_guard` at `a5e3e6b`, `mk_calsched` at `b9e73f2` |
| Synthesis, stage and glue of the present RTL | as above | stage 1,911,275 cells at +258.0 and +36.7 ps, glue at +1253.1 and +21.7 ps | `make synth-stage-netlist`, `make synth-glue-netlist`, then `make synth-stage-sta`, `make synth-stage-hold`, `make synth-glue-sta` | stage at `19f82e7`, glue made at `0952f7e` and timed at `d666040` |
| Layout, port delays from a register clock pin | every net routed, no router DRC violation, no negative setup slack at the slow corner or hold slack at the fast corner | `mk_ingest`, `mk_axis_out`, `mk_calsched`, `mk_ogcorr`, `mk_regs`, `mk_pbank`, `mk_guard` (77,982 cells at +93.9 and +24.7 ps) and Pass 1 slot 0 met on the present RTL with 0 DRC, least setup slack +35.1 ps (`mk_pbank`) and least hold slack +0.1 ps (`mk_axis_out`), and Pass 1 slot 2 met on earlier RTL (Merak-TIADC Build and Check Flow, section 7.4, Results) | `make pnr-unit RUN=<run>`, with `make pnr-budget RUN=<run>` first for the Pass 1 runs | `08798f4`, `02a4d62`, `c009974`, `af11bc1`, `5848a81`, earlier RTL at `6e8736c` |
| Layout, port delays from the ideal clock edge | as above | eight module runs met with 0 DRC only under the SDC of an earlier commit, which took some or all port delays from the ideal clock edge, so each would fail the present check: `mk_guard_resid` (of earlier RTL), `mk_pbank_div`, `mk_gsi_agsi` at one slot, `mk_bweq_lane`, `mk_cos_lookup`, `mk_nlms_loop`, `mk_nlms_norm` and one Pass 2 lane, least setup slack +3.7 ps (`mk_nlms_norm`), least hold slack +23.9 ps (`mk_nlms_loop`), each with its ports in the Build and Check Flow, section 7.4 | `make pnr-unit RUN=<run>`, with `make pnr-budget RUN=<run>` first for `mk_nlms_loop` and `mk_gsi_pass2` | `10af748`, `0d1668a`, `0952f7e`, `fdf5898`, `6e8736c` |
| Gate level, unit netlists and glue | the netlist passes one top-level test | `top.smoke`, `top.mode_change`, `top.bandwidth` and `top.apb_read_timing` exact with every unit netlist and the glue, `top.soak` exact with `mk_farrow_est` and `mk_bweq` | `make gate` | `d666040`, `mk_regs` at `2ab3d29`, `mk_pbank` at `c009974`, `mk_calsched` at `b9e73f2`, `mk_guard` at `a645c39` |
| Gate level, stage netlist | as above | the four tests exact with the own module and Pass 1 slots 0 to 2 of the present stage netlist, `top.smoke` and `top.mode_change` exact with the aGSI and Pass 2 modules of the netlist before the window register | `make gate GATE_UNITS=stage.<part>` | `5848a81`, `a8c39e2`; aGSI and Pass 2 at `0952f7e`, `d666040` |
| X-start | from X in Icarus, every control output known after reset | passed with resets of one and four edges for every unit netlist, the own module of the stage and the glue wiring | `make gate-reset` | `d6e63f4`, `14a9fe4`, `2ab3d29`, `c009974`, `5848a81`, `b9e73f2`, `af11bc1`, the glue before `d6e63f4` |
| X-start, single-reset removals | (no requirement) | 10 of 13 found, the 3 missed never reach a port | `make gate-reset-break` | `d6e63f4`, `14a9fe4` |

## 5. Known Issues

Every open item is listed with its reason in the Merak-TIADC Known Issues.
The 15 known failures of `make test` are thirteen estimator runs at Msigma 63
or in the bandwidth model and one LMS run at the step size of the method
paper, which miss the target 2 figure while their output equals the model,
and `top.guard_oob_band_082`, a tone at 0.82 pi that the out-of-band monitor
does not flag.
In the bandwidth model target 2 is met only at its own reference frequency.
The eight module layouts of section 4 with port delays from the ideal clock
edge have not been laid out again. The layouts of earlier RTL, the logic without a layout, the CI time against
its half-hour aim and the gate-level runs, which cover the design one part at
a time, are open as well. Cascaded timing and bandwidth compensation, the first item
of the later work, is not built.
