# ============================================================================
# bkd_unit.sdc : lclk and port delays for one unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# The 512-byte builds run lclk at 500 MHz, and make passes their period in
# LCLK_PERIOD_PS. The other builds run at 360 MHz.
set clock_period 2778
if {[info exists ::env(LCLK_PERIOD_PS)] && $::env(LCLK_PERIOD_PS) ne ""} {
  set clock_period $::env(LCLK_PERIOD_PS)
}
set clock_port   lclk

create_clock -name lclk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks lclk]
set_clock_uncertainty -hold  20 [get_clocks lclk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Each unit port is budgeted as an adapter port is, with 30% of the period
# taken by the neighbouring unit. Inside the adapter that unit's register is
# on the same clock tree, so the delays count from the clock at a register of
# this unit, not from lclk at the port. Counted from the port, every input
# bit would need a hold buffer as long as the clock tree.
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min -20

# rst_n is timed like the other inputs, because inside the adapter it comes
# from the reset synchronizer's register and must meet recovery and removal
set unit_inputs  [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set reference    [lindex [all_registers -clock_pins] 0]

set_input_delay  -max $input_max  -clock lclk -reference_pin $reference $unit_inputs
set_input_delay  -min $input_min  -clock lclk -reference_pin $reference $unit_inputs
set_output_delay -max $output_max -clock lclk -reference_pin $reference $unit_outputs
set_output_delay -min $output_min -clock lclk -reference_pin $reference $unit_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 2 $unit_outputs
