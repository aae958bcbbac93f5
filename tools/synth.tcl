# ============================================================================
# synth.tcl : synthesis of one build at the slow corner
# ============================================================================

foreach name {SYN_TOP SYN_FLIST SYN_SDC SYN_LIBS SYN_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "synth.tcl: $name is not set"
    exit 2
  }
}
set top      $::env(SYN_TOP)
set flist    $::env(SYN_FLIST)
set sdc      $::env(SYN_SDC)
set libs     $::env(SYN_LIBS)
set out      $::env(SYN_OUT)
set params   [expr {[info exists ::env(SYN_PARAMS)]   ? $::env(SYN_PARAMS)   : ""}]
set dont_use [expr {[info exists ::env(SYN_DONT_USE)] ? $::env(SYN_DONT_USE) : ""}]
set threads  [expr {[info exists ::env(SYN_THREADS)]  ? $::env(SYN_THREADS)  : 1}]
set mem_bits [expr {[info exists ::env(SYN_MEMORY_MAX_BITS)] ? $::env(SYN_MEMORY_MAX_BITS) : 4096}]
set resets   [expr {[info exists ::env(SYN_RESETS)]   ? $::env(SYN_RESETS)   : ""}]

# A unit synthesized for layout leaves the verdict on setup to the routed
# timing, so SYN_SLACK_GATE=0 reports a negative slack without failing
set gate     [expr {![info exists ::env(SYN_SLACK_GATE)] || $::env(SYN_SLACK_GATE) ne "0"}]

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Only the forms used by the project's .f files are taken: source files,
# +incdir+ and comments. Anything else stops the run.
proc read_flist {path} {
  set sources {}
  set includes {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    foreach word $line {
      if {[string match "+incdir+*" $word]} {
        foreach dir [split [string range $word 8 end] "+"] {
          if {$dir ne ""} {
            lappend includes $dir
          }
        }
      } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
        close $handle
        puts "synth.tcl: $path: option $word is not taken"
        exit 2
      } else {
        lappend sources $word
      }
    }
  }
  close $handle
  return [list $sources $includes]
}

lassign [read_flist $flist] sources includes

set rtl_options [list -top $top]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach param $params {
  lappend rtl_options -parameter $param
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------
file mkdir $out
set_thread_count $threads

# The first Liberty file sets the units, so macros come last.
read_liberty {*}$libs
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

# Without -same_polarity a register may hold its complement, which
# equivalence checking cannot match.
set_design_rules -same_polarity

# Arrays up to this size are built from flops, and a larger one stops the run
set_memory_limit $mem_bits

# Only the named ports are taken for resets
if {$resets ne ""} {
  set_reset_inputs $resets
}

read_rtl {*}$rtl_options {*}$sources
read_sdc $sdc

# ----------------------------------------------------------------------------
# Synthesize
# ----------------------------------------------------------------------------
synthesize

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------
report_results
report_estimate -path_count 4
report_checks -path_count 10 -format end
report_checks
report_check_types
report_cell_usage
report_memories
report_wns
report_tns

# Every endpoint that misses the clock, with its start point
puts "synth.tcl: failing endpoints"
report_checks -slack_max 0 -path_count 5000 -format end

write_netlist $out/$top.v

set wns [worst_slack -max]
if {$wns >= 1e29} {
  puts "synth.tcl: no path is timed"
  exit 1
}
if {$wns < 0} {
  puts "synth.tcl: setup slack $wns ps at the slow corner"
  if {$gate} {
    exit 1
  }
} else {
  puts "synth.tcl: setup met, worst slack $wns ps"
}
