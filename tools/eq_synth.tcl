# ============================================================================
# eq_synth.tcl : synthesis with stages for eqcheck
# ============================================================================

# The stages only guide eqcheck and leave the netlist as it is, so this run
# writes the netlist of tools/synth.tcl byte for byte.
if {![info exists ::env(SYN_STAGES)] || $::env(SYN_STAGES) eq ""} {
  puts "eq_synth.tcl: SYN_STAGES is not set"
  exit 2
}

rename synthesize synthesize_without_stages
proc synthesize {args} {
  synthesize_without_stages {*}$args -stages $::env(SYN_STAGES)
}

source [file join [file dirname [info script]] synth.tcl]
