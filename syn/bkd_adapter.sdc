# ============================================================================
# bkd_adapter.sdc : lclk, port delays, reset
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
set reset_port   lrst_n

create_clock -name lclk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks lclk]
set_clock_uncertainty -hold  20 [get_clocks lclk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every FDI, RDI, sideband and APB port meets a register of the neighbouring
# block in the same clock, which is taken to use 30% of the period outside.
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min -20

# lrst_n takes no delay, see below
set data_inputs  [delete_from_list [all_inputs -no_clocks] [get_ports $reset_port]]
set data_outputs [all_outputs]

set_input_delay  -max $input_max  -clock lclk $data_inputs
set_input_delay  -min $input_min  -clock lclk $data_inputs
set_output_delay -max $output_max -clock lclk $data_outputs
set_output_delay -min $output_min -clock lclk $data_outputs

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# lrst_n asserts asynchronously and is released through bkd_rst_sync, so it
# has no timing relation to lclk at the pin.
set_false_path -from [get_ports $reset_port]

# The synchronized reset reaches 2,213 set and clear pins and apb_pready
# over one net, which synthesis leaves unbuffered, so the paths to them are
# cut before placement only. A run on the buffered net sets
# RESET_NET_BUFFERED to 1 and times recovery and removal.
if {![info exists ::env(RESET_NET_BUFFERED)] || $::env(RESET_NET_BUFFERED) ne "1"} {
  set_false_path -to [all_registers -async_pins]
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs
