# Only the slow corner is loaded. Every input port bit seeds its own tags, so
# the arrival search of a unit with wide configuration ports slows down with
# each added corner.
set corner WC
set ::env(CORNERS) $corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement the synchronized reset is one unbuffered net that reaches
# every flop. In the top it leaves the synchronizer, and in a unit it enters at
# the rst_n port. Its slew would reach every gate that also uses the reset as
# data (the ready outputs gated with it) and, through them, paths from other
# start points, so the arcs from its load pins are disabled until the layout
# flow buffers it. Recovery and removal are checked after layout.
set sta_recovery_removal_checks_enabled 0
set block [ord::get_db_block]
set reset_nets {}
set reset_sources [get_cells -quiet -hierarchical {*rst_sync_n*}]
set port_release [get_cells -quiet -hierarchical {*reset_port_ready*}]
if {[llength [get_cells -quiet -hierarchical {*reset_meta_n*}]] > 0
    && ([llength $reset_sources] == 0 || [llength $port_release] == 0)} {
  puts stderr "report_timing.tcl: the release flops of the reset synchronizer were merged,\
    which puts the handshake outputs on the reset tree"
  exit 1
}
if {[llength $reset_sources] > 0} {
  set reset_nets [get_nets -of_objects [get_pins -of_objects $reset_sources -filter "direction == output"]]
  set reset_origin "the [llength $reset_sources] reset synchronizer flop(s)"
} elseif {[$block findBTerm rst_n] ne "NULL" && [[$block findBTerm rst_n] getNet] ne "NULL"} {
  set reset_nets [get_nets [[[$block findBTerm rst_n] getNet] getName]]
  set reset_origin "the rst_n port"
}

# a block with no flop of asynchronous set or reset needs no reset source
set async_pins 0
foreach inst [$block getInsts] {
  foreach mterm [[$inst getMaster] getMTerms] {
    if {[$mterm getIoType] eq "INPUT" && [regexp {^(RESET|SET)(B|N)?$} [$mterm getName]]} {
      incr async_pins
    }
  }
}

if {[llength $reset_nets] > 0} {
  set reset_loads [get_pins -of_objects $reset_nets -filter "direction == input"]
  set_disable_timing $reset_loads
  set reset_note "data pins only, with no recovery or removal check and no arc from\
    the [llength $reset_loads] load pins of the reset net from $reset_origin, because\
    before placement that net is unbuffered"
} elseif {$async_pins == 0} {
  set reset_note "data pins only, no asynchronous set or reset pin in the netlist and\
    no reset net"
} else {
  puts stderr "report_timing.tcl: $async_pins asynchronous set or reset pins but no reset\
    synchronizer and no rst_n port found"
  exit 1
}
puts "report_timing.tcl: $reset_note"

set summary_file $::env(TIMING_SUMMARY)
set report_file [file join [file dirname $summary_file] timing_paths.rpt]

# cell count and area
set dbu [$block getDefUnits]
set cells 0
set macros 0
set area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  incr cells
  set area [expr {$area + $inst_area}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $inst_area}]
  }
}

# worst setup path
set paths [find_timing_paths -path_delay max -corner $corner -group_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  puts stderr "report_timing.tcl: no constrained setup path at $corner"
  exit 1
}
set worst [lindex $paths 0]
set worst_slack [get_property $worst slack]
set worst_start [get_full_name [get_property $worst startpoint]]
set worst_end [get_full_name [get_property $worst endpoint]]
set wns [worst_slack -max -corner $corner]
set tns [total_negative_slack -max -corner $corner]
set violators [sta::endpoint_violation_count max]

# Worst setup path from an input port and to an output port. Path ends do not
# outlive the next search, so each is read at once.
set port_lines {}
set port_reports {}
foreach {kind ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  if {$kind eq "input"} {
    set port_paths [find_timing_paths -from $ports -path_delay max -corner $corner]
  } else {
    set port_paths [find_timing_paths -to $ports -path_delay max -corner $corner]
  }
  if {[llength $port_paths] == 0} {
    lappend port_lines "${kind}_max_path none"
    continue
  }
  set port_path [lindex $port_paths 0]
  set port_pin [get_full_name [get_property $port_path [expr {$kind eq "input" ? "startpoint" : "endpoint"}]]]
  lappend port_lines [format "%s_max_path %.1f %s" $kind [get_property $port_path slack] $port_pin]
  lappend port_reports $kind $port_pin
}

# full report
sta::redirect_file_begin $report_file
puts "timed: $reset_note\n"
report_checks -path_delay max -corner $corner -group_path_count 5 \
  -format full_clock_expanded -fields {slew cap fanout} -digits 1
report_checks -path_delay max -corner $corner -group_path_count 50 \
  -endpoint_path_count 1 -format end -digits 1
foreach {kind pin} $port_reports {
  if {$kind eq "input"} {
    report_checks -path_delay max -corner $corner -from [get_ports $pin] \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1
  } else {
    report_checks -path_delay max -corner $corner -to [get_ports $pin] \
      -format full_clock_expanded -fields {slew cap fanout} -digits 1
  }
}
sta::redirect_file_end
report_checks -path_delay max -corner $corner -format full_clock_expanded -fields {fanout} -digits 1

set channel [open $summary_file w]
puts $channel "design [$block getName]"
puts $channel "corner $corner"
puts $channel [format "period %.0f" [get_property [get_clocks clk] period]]
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "area %.2f" $area]
puts $channel [format "macro_area %.2f" $macro_area]
puts $channel [format "wns %.1f" $wns]
puts $channel [format "tns %.1f" $tns]
puts $channel "violating_endpoints $violators"
puts $channel "async_pins $async_pins"
puts $channel [format "worst_slack %.1f" $worst_slack]
puts $channel "worst_start $worst_start"
puts $channel "worst_end $worst_end"
foreach line $port_lines {
  puts $channel $line
}
puts $channel "timed $reset_note"
close $channel
puts "summary in $summary_file, paths in $report_file"
