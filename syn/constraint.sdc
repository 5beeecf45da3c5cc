# =============================================================================
# constraint.sdc : clock and port timing at 533.33 MHz
# =============================================================================

# The flow reads the ABC delay target from a "set clk_period" line, so the
# period must keep this name and a literal value.
set clk_period     1875
set input_max      [expr {0.30 * $clk_period}]
set input_min      [expr {0.05 * $clk_period}]
set output_max     [expr {0.30 * $clk_period}]
set output_min     [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# -----------------------------------------------------------------------------
# Inputs driven by a register of another unit
# -----------------------------------------------------------------------------
# Budget: 10 % of the period (187.5 ps) for the clock-to-Q delay of the driving
# flop and the wire between the units, in place of the 30 % of other inputs.
# Each port below is wired in mk_top to a net that its driving unit assigns
# straight from a register, or from two registers through the one OR gate with
# which mk_guard adds its flags to a passing tag. cfg_mu of mk_farrow_est is
# the step after the backoff shift in mk_guard, so cfg_mu keeps the budget of
# other inputs in every unit. The minimum delay stays at 5 %. Driving unit,
# then its ports:
#   mk_regs        cfg_* cmd_*
#   mk_pbank       bank_* inc_commit
#   mk_calsched    sched_* lead_draining
#   mk_ingest      res_* s_code_data s_code_tag ovr_sticky
#   mk_ogcorr      s_x_data s_y_data s_x_tag (stage 1)
#   mk_gsi_stage   s_x_data s_y_data (stages 2 to 6, mk_bweq), s_x_tag (stages 3 to 6,
#                  mk_bweq, mk_guard), oob_data oob_tag
#   mk_bweq        s_out_data, s_out_tag (mk_guard)
#   mk_axis_out    fifo_level
#   mk_farrow_est  fe_* other than fe_busy
#   mk_nlms        est_alpha est_beta est_phi inc_busy_skip inc_update inc_clamp
#                  nl_test_error nl_test_lane
#   mk_guard       gd_slot_accept inc_rej_ovr inc_rej_invalid inc_rej_outlier inc_freeze inc_oob,
#                  s_x_tag (stage 2) and s_out_tag (mk_axis_out) through the OR gate
set register_input_max [expr {0.10 * $clk_period}]
set register_input_names {
  cfg_* cmd_*
  bank_active bank_model bank_a_* bank_b_* inc_commit
  sched_res_mask sched_slot_valid sched_slot_lane sched_slot_phase lead_draining
  res_slot_valid res_slot_lane res_slot_code res_slot_phase res_slot_ovr
  res_slot_ovr_prev res_blk_valid res_ovr_vec s_code_data s_code_tag ovr_sticky
  s_x_data s_y_data s_x_tag oob_data oob_tag
  s_out_data s_out_tag
  fifo_level
  fe_read_lane fe_slot_use fe_slot_lane fe_slot_code fe_slot_u fe_mu fe_zeta fe_lms
  est_alpha est_beta est_phi inc_busy_skip inc_update inc_clamp nl_test_error nl_test_lane
  gd_slot_accept inc_rej_ovr inc_rej_invalid inc_rej_outlier inc_freeze inc_oob
}
set register_inputs [get_ports -quiet -filter "direction == input && name !~ cfg_mu*" \
  $register_input_names]
if { [llength $register_inputs] > 0 } {
  set_input_delay -max $register_input_max -clock clk $register_inputs
}
