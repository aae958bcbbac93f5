# ============================================================================
# bkd_reset_tree.sdc : reset release net on its own
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 2778
if {[info exists ::env(LCLK_PERIOD_PS)] && $::env(LCLK_PERIOD_PS) ne ""} {
  set clock_period $::env(LCLK_PERIOD_PS)
}

create_clock -name lclk -period $clock_period [get_ports lclk]
set_clock_uncertainty -setup 50 [get_clocks lclk]
set_clock_uncertainty -hold  20 [get_clocks lclk]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# lrst_n has no timing relation to lclk at the pin. Recovery and removal of
# every clear and set that the synchronizer releases are timed.
set_false_path -from [get_ports lrst_n]

# apb_pready is the same net, with the port budget of the adapter
set_output_delay -max [expr {0.30 * $clock_period}] -clock lclk [get_ports apb_pready]
set_output_delay -min -20 -clock lclk [get_ports apb_pready]
set_load 2 [get_ports apb_pready]
