set summary_file $::env(SIGNOFF_SUMMARY)
set report_file [file join [file dirname $summary_file] signoff_paths.rpt]

# The summary of an earlier run is removed first, so that a run that stops
# before writing its own leaves no summary to pass.
file delete -force $summary_file

# Both corners are timed on the routed design with the parasitics that the
# flow extracted in its final step, and with propagated clocks.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef [file join $::env(RESULTS_DIR) 6_final.spef]
if {![file exists $spef]} {
  puts stderr "pnr_timing.tcl: no extracted parasitics in $spef"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

set channel [open $summary_file w]
puts $channel "design [[ord::get_db_block] getName]"
puts $channel [format "period %.0f" [get_property [get_clocks clk] period]]

# port budgets as loaded, counted per port so that a missing one shows
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
puts $channel "input_ports [llength $inputs]"
puts $channel "output_ports [llength $outputs]"

# asynchronous set and reset pins that are not tied off
set async_pins 0
foreach pin [all_registers -async_pins] {
  if {[sta::pin_sim_logic_value $pin] eq "X"} {
    incr async_pins
  }
}
puts $channel "async_pins $async_pins"

# early and late arrival of the rising clock edge at a clock pin
proc clock_arrival {pin corner} {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  if {![regexp {\(clk \^\) r ([-0-9.]+):([-0-9.]+)} $text -> early late]} {
    puts stderr "pnr_timing.tcl: no clock arrival at [get_full_name $pin] at $corner: $text"
    exit 1
  }
  return [list $early $late]
}

# Latency is read on the rising edge only, so a register clocked on the
# falling edge stops the run rather than being reported half a period late.
set register_clocks [all_registers -edge_triggered -clock_pins]
set falling [all_registers -edge_triggered -fall_clock [get_clocks clk] -clock_pins]
if {[llength $falling] > 0} {
  puts stderr "pnr_timing.tcl: [llength $falling] registers on the falling clock edge"
  exit 1
}

# reference flop of the port budgets, by the rule of the constraints
set reference none
foreach pin $register_clocks {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference $pin
    break
  }
}
puts $channel "reference_pin [expr {$reference eq "none" ? "none" : [get_full_name $reference]}]"

# clock latency at the reference flop and over all registers
foreach corner $::env(CORNERS) {
  if {$reference eq "none"} {
    puts $channel "$corner reference_latency_min none"
    puts $channel "$corner reference_latency_max none"
  } else {
    lassign [clock_arrival $reference $corner] early late
    puts $channel [format "%s reference_latency_min %.1f" $corner $early]
    puts $channel [format "%s reference_latency_max %.1f" $corner $late]
  }
  set earliest none
  set latest none
  foreach pin $register_clocks {
    lassign [clock_arrival $pin $corner] early late
    if {$earliest eq "none" || $early < $earliest} {
      set earliest $early
    }
    if {$latest eq "none" || $late > $latest} {
      set latest $late
    }
  }
  foreach {field value} [list clock_latency_min $earliest clock_latency_max $latest] {
    if {$value eq "none"} {
      puts $channel "$corner $field none"
    } else {
      puts $channel [format "%s %s %.1f" $corner $field $value]
    }
  }
}

sta::redirect_file_begin $report_file

# OpenSTA counts recovery and removal in worst_slack and total_negative_slack,
# so setup and hold are taken with them off and stay data checks. Recovery and
# removal are read from their own path group further down.
set sta_recovery_removal_checks_enabled 0
foreach corner $::env(CORNERS) {
  set setup_wns [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_wns [worst_slack -min -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  puts $channel [format "%s setup_wns %.1f" $corner $setup_wns]
  puts $channel [format "%s setup_tns %.1f" $corner $setup_tns]
  puts $channel [format "%s hold_wns %.1f" $corner $hold_wns]
  puts $channel [format "%s hold_tns %.1f" $corner $hold_tns]
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    -fields {slew cap fanout} -digits 1
}

# the worst input and output path at each limit, to show the delays are
# applied; path ends do not outlive the next search, so each is read at once
foreach {kind ports} [list input $inputs output $outputs] {
  foreach {limit corner} {max WC min BC} {
    if {$kind eq "input"} {
      set paths [find_timing_paths -from $ports -path_delay $limit -corner $corner]
    } else {
      set paths [find_timing_paths -to $ports -path_delay $limit -corner $corner]
    }
    if {[llength $paths] == 0} {
      puts $channel "${kind}_${limit}_path none"
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set pin [get_full_name [get_property $path [expr {$kind eq "input" ? "startpoint" : "endpoint"}]]]
    puts $channel [format "%s_%s_path %.1f %s" $kind $limit $slack $pin]
    if {$kind eq "input"} {
      report_checks -path_delay $limit -corner $corner -from [get_ports $pin] \
        -format full_clock_expanded -digits 1
    } else {
      report_checks -path_delay $limit -corner $corner -to [get_ports $pin] \
        -format full_clock_expanded -digits 1
    }
  }
}

# recovery and removal, one path per asynchronous pin
set sta_recovery_removal_checks_enabled 1
foreach corner $::env(CORNERS) {
  foreach {check limit} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -path_delay $limit -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1]
    set worst none
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
      set total [expr {$total + min($slack, 0.0)}]
    }
    if {$worst ne "none"} {
      set worst [format %.1f $worst]
      report_checks -path_group asynchronous -path_delay $limit -corner $corner \
        -format full_clock_expanded -fields {slew cap fanout} -digits 1
    }
    puts $channel "$corner ${check}_wns $worst"
    puts $channel [format "%s %s_tns %.1f" $corner $check $total]
    puts $channel "$corner ${check}_endpoints [llength $paths]"
  }
}
sta::redirect_file_end

# signal nets with two or more terminals and no detailed-route wire
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $channel "routed_nets $routed"
puts $channel "unrouted_nets $unrouted"

# logic cells and their area, without fill, tap and other physical cells
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST CORE_ANTENNACELL}} {
    continue
  }
  if {[$master isFiller] || [$master getName] eq "TAPCELL_ASAP7_75t_R"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $channel "cells $cells"
puts $channel [format "area %.2f" $area]
close $channel
puts "summary in $summary_file, paths in $report_file"
