=========================
Merak-TIADC Known Issues
=========================

1. Open Items
=============

Each line below is a failing test, a missed target, a feature not yet built or
a weakness found by reasoning, with its reason. Failing tests stay in the suite
and are listed in ``dv/known_failures.txt``, so they run in ``make test`` and
are reported without failing it. The table lists the open items.

.. list-table:: Known issues
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Outlier gate, acquisition state, out-of-band monitor and divergence
       watchdog with rollback are not built
     - Their rules are in the Merak-TIADC Estimator specification. Their
       registers are stored and read back, and their TUSER flags (bits 35 to
       37), counters (``CNT_REJ_OUTLIER``, ``CNT_FREEZE``, ``CNT_OOB``) and
       interrupts stay at zero. Design-review findings R2, R3, R10 and R16
       have no passing test yet, and ``mk_pbank`` has no rollback input.
   * - ``top.target3_robustness`` fails (requirements target 3)
     - Needs the outlier gate and the watchdog. With 1% of reserved samples
       replaced by random codes the largest parameter move is 0.30 against a
       limit of 1e-3, and the reject flag stays clear.
   * - Full-size ``mk_gsi_stage`` misses 1875 ps
     - Best figure after two attempts (``make synth-stage``, mapped module by
       module with the ABC area script): worst slack -2034.5 ps at 3,793
       endpoints, 2,674,146 cells. Every worst path starts at the
       ``TAG_MODEL`` bit of the tag history, whose fan-out to all 48 Pass 2
       trees is left unbuffered before placement. With those paths excluded
       only 3 endpoints fail, by at most 4.7 ps. Flat mapping with the speed
       script did not finish within an hour. The cell count is far above the
       planned 130,000 and is overstated by the module-by-module mapping.
   * - ``make synth`` (whole design) and the layout of ``make pnr`` were not
       run
     - Six full stages do not map in reasonable time on this machine. The
       reduced stage (4 lanes) synthesizes to 104,632 cells and meets timing
       (+103.4 ps), but it is above the 40,000-cell layout guide, so the
       layout steps were not started. The synthesized netlist has not been
       simulated.
   * - mk_nlms misses 1875 ps
     - Best figure after two attempts: worst slack -682.5 ps, -240.6 ps
       register to register, 228,809 cells (Merak-TIADC Estimator, section
       11). The final adds synthesize as ripple chains in the flattened flow.
   * - mk_farrow_est misses 1875 ps
     - Best figure after two attempts: worst slack -108.7 ps, 117,140 cells.
       The reference-term multiplies are 22 by 23 bits, above the house
       limit of about 20 by 20.
   * - mk_calsched misses 1875 ps under the unit constraints
     - -374 to -421 ps with 30% input delay on the configuration inputs,
       +39 to +81 ps when those inputs are treated as register outputs, which
       they are in ``mk_regs``.
   * - Sequencer reset values are kept twice
     - ``mk_calsched`` loads its cycle-0 outputs from local copies of the
       register reset values of ``mk_regs``, so a change of one reset value
       must be made in both.
   * - Skid FIFO and lead delay line are behavioural arrays
     - ``mk_ram_1r1w`` holds a plain array. Mapping the 64 by 296 FIFO and the
       64 by 127 delay line to the ASAP7 register-file macros needs simulation
       models of the macros, which are not written.
   * - Estimator reference accuracy away from 0x3400_0000
     - The serial pass rounds each tap phase to 1/4096 of a turn, so at other
       reference frequencies of the Msigma rule the responses ``G_l`` are off
       by up to 1.1e-3, which biases the bandwidth-model estimates.
   * - Bandwidth-model compensation is 1.35 dB below the sequential aGSI
     - With the bandwidth model the two-pass stage output reaches 56.25 dB
       against 57.60 dB for the double-precision sequential aGSI. No target
       case uses this model.
   * - ``cal_inject`` is gated by ``rst_n``
     - The strobe register holds the cycle-0 strobes at reset, and an AND
       with ``rst_n`` keeps the port low during reset. It is the only output
       that does not leave a register directly.
   * - Two reachable coverage points are never hit
     - ``mk_axis_out`` lines 121 to 123 (the offered beat is taken while the
       second register is held and a FIFO read returns) and ``mk_calsched``
       lines 235 and 236 (saturation of the distance counter). Coverage is
       99.4% of line points and 100% of branch points, but Verilator places
       no point on a continuous assignment, so most of the datapath is judged
       by the model comparison instead.
   * - Formal proofs leave the arithmetic out
     - The slot-phase arithmetic of ``mk_calsched`` and the update arithmetic
       of ``mk_nlms`` are not proved, and the bank hold-off is proved on the
       bank write enables rather than on the bank values.
   * - One mutant is waived
     - M09 changes an aGSI product by one LSB, which shows only when a
       rounded sum lies within 14 LSB of a rounding step, about 1.3e-5 of
       corrected samples. No directed test reaches it yet.

