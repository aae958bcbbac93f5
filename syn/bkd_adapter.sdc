# ============================================================================
# bkd_adapter.sdc : lclk at 360 MHz and port delays
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 2778
set clock_port   lclk

create_clock -name lclk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks lclk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# Every FDI, RDI, sideband and APB port meets a register of the neighbouring
# block in the same clock, which is taken to use 30% of the period outside.
set input_max  [expr {0.30 * $clock_period}]
set input_min  50
set output_max [expr {0.30 * $clock_period}]
set output_min -20

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay  -max $input_max  -clock lclk $data_inputs
set_input_delay  -min $input_min  -clock lclk $data_inputs
set_output_delay -max $output_max -clock lclk [all_outputs]
set_output_delay -min $output_min -clock lclk [all_outputs]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
