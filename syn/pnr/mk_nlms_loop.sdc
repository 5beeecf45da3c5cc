# =============================================================================
# mk_nlms_loop.sdc : port timing of the update loop inside mk_nlms
# =============================================================================

# The flow reads the ABC delay target from a "set clk_period" line, so the
# period must keep this name and a literal value.
set clk_period     1875
set unit_output    [expr {0.30 * $clk_period}]
set unit_hold      [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Budgets from the unit
# -----------------------------------------------------------------------------
# Every input is driven by a register of mk_nlms, and every output other than
# m_error reaches a register of mk_nlms, so the budgets between units do not
# apply. The figures are the worst delays of the mk_nlms logic at each port,
# from make pnr-budget on the mk_nlms netlist of make synth-unit, setup at the
# slow corner and hold at the fast corner.
#   register_q     clock-to-Q of the driving register
#   update_logic   write-back select into alpha_reg, beta_reg and phi_reg,
#                  with setup (worst of m_alpha, m_beta and m_phi)
#   clamp_logic    clamp count into the inc_clamp register, with setup
#   *_hold         the same at the fast corner, shortest path, with the
#                  hold time of the capturing register in place of setup
set register_q     108.9
set update_logic   229.4
set clamp_logic    179.3
set register_hold  43.6
set update_hold    -6.2
set clamp_hold     37.8

# The netlist has no wires, so every maximum gets 50 ps for the wires and
# clock skew of the unit layout. The minimums get no margin.
set wire_margin    50

set input_max      [expr {$register_q + $wire_margin}]
set update_max     [expr {$update_logic + $wire_margin}]
set clamp_max      [expr {$clamp_logic + $wire_margin}]

# -----------------------------------------------------------------------------
# Unit clock
# -----------------------------------------------------------------------------
# The port delays of the loop are taken from the clock pin of one register of
# the module (error_4_reg[0], named after m_error in the netlist). After the
# clock tree the registers of mk_nlms at the ports are thus clocked as late
# as the module's own, as on one tree of the unit. A port delay from the ideal
# edge would charge the whole insertion delay to the outputs and none to the
# inputs. Before the clock tree the pin is at the ideal edge.
set unit_clock_pin [get_pins -quiet {m_error[0]$_DFF_P_/CLK}]
if { [llength $unit_clock_pin] != 1 } {
  error "mk_nlms_loop.sdc: no register pin m_error\[0\]\$_DFF_P_/CLK in the netlist"
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set data_inputs    [all_inputs -no_clocks]
set update_outputs [get_ports {m_alpha[*] m_beta[*] m_phi[*]}]
set error_outputs  [get_ports {m_error[*]}]

set_input_delay  -max $input_max     -clock clk -reference_pin $unit_clock_pin $data_inputs
set_input_delay  -min $register_hold -clock clk -reference_pin $unit_clock_pin $data_inputs

set_output_delay -max $update_max    -clock clk -reference_pin $unit_clock_pin $update_outputs
set_output_delay -min $update_hold   -clock clk -reference_pin $unit_clock_pin $update_outputs
set_output_delay -max $clamp_max     -clock clk -reference_pin $unit_clock_pin [get_ports m_clamped]
set_output_delay -min $clamp_hold    -clock clk -reference_pin $unit_clock_pin [get_ports m_clamped]

# m_error is a register that mk_nlms passes to its own output, so it keeps
# the budgets between units of syn/constraint.sdc, taken from the same pin
# because the capturing unit hangs on the same tree.
set_output_delay -max $unit_output   -clock clk -reference_pin $unit_clock_pin $error_outputs
set_output_delay -min $unit_hold     -clock clk -reference_pin $unit_clock_pin $error_outputs
