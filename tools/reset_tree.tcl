# ============================================================================
# reset_tree.tcl : placed and buffered reset release net in laypnr
# ============================================================================

foreach name {RST_NETLIST RST_PLACES RST_SDC RST_DIE RST_LIBS RST_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "reset_tree.tcl: $name is not set"
    exit 2
  }
}
set platform $::env(PLATFORM_DIR)
set die      $::env(RST_DIE)
set out      $::env(RST_OUT)

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(RST_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RST_NETLIST)
link_design bkd_reset_tree
read_sdc $::env(RST_SDC)
source $platform/setRC.tcl

# ----------------------------------------------------------------------------
# Floorplan and sink places
# ----------------------------------------------------------------------------
initialize_floorplan -die_area "0 0 $die $die" -core_area "2 2 [expr {$die - 2}] [expr {$die - 2}]" \
  -site asap7sc7p5t
source $platform/openRoad/make_tracks.tcl
set_routing_layers -signal M2-M7
place_pins -hor_layers M4 -ver_layers M5

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set handle [open $::env(RST_PLACES) r]
foreach line [split [read $handle] "\n"] {
  if {[llength $line] != 3} {
    continue
  }
  lassign $line name x y
  set inst [$block findInst $name]
  if {$inst eq "NULL"} {
    puts "reset_tree.tcl: no instance $name"
    exit 2
  }
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus PLACED
}
close $handle
detailed_placement

# ----------------------------------------------------------------------------
# Buffer the net
# ----------------------------------------------------------------------------
estimate_parasitics -placement
repair_design
detailed_placement
estimate_parasitics -placement

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
puts "reset_tree.tcl: buffers [llength [get_cells -filter {ref_name =~ BUF*}]]"
report_net apb_pready
report_checks -path_delay max -to [all_registers -async_pins] -format full_clock_expanded
report_checks -path_delay min -to [all_registers -async_pins] -format full_clock_expanded
report_checks -path_delay max -to [get_ports apb_pready]
proc async_slack {delay} {
  set paths [find_timing_paths -path_delay $delay -to [all_registers -async_pins]]
  if {[llength $paths] == 0} {
    puts "reset_tree.tcl: no $delay path reaches a set or clear"
    exit 2
  }
  return [get_property [lindex $paths 0] slack]
}
set recovery [async_slack max]
set removal  [async_slack min]
puts "reset_tree.tcl: recovery slack $recovery, removal slack $removal"
write_def $out/bkd_reset_tree.def
if {$recovery < 0 || $removal < 0} {
  exit 1
}
