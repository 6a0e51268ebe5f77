# The flow sources this after clock tree synthesis and after its final
# report. Routed wires tell the two apart.
set stage 4_cts
foreach net [[ord::get_db_block] getNets] {
  if { [$net getWire] != "NULL" } {
    set stage 6_finish
    break
  }
}
set report $::env(REPORTS_DIR)/${stage}_timing.rpt
set channel [open $report w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

puts $channel "design $::env(DESIGN_NAME), stage $stage"

# area
# Fill, tap and decap cells have no signal pins and are left out of the cells.
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $inst_area }]
  } elseif { [has_signal_pins $master] } {
    incr cells
    set cell_area [expr { $cell_area + $inst_area }]
  }
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $channel [format "cells %d, cell area %.1f um2, macros %d, macro area %.1f um2, core area %.1f um2, utilization %.1f %%" \
  $cells $cell_area $macros $macro_area $core_area \
  [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]

# Cells from launch to capture, not counting the launching flop or macro.
proc logic_depth { path_end } {
  set depth 0
  set start [get_property $path_end startpoint]
  set start_instance ""
  if { ![$start is_top_level_port] } {
    set start_instance [get_full_name [$start instance]]
  }
  foreach pin [[$path_end path] pins] {
    if { $pin == $start } {
      break
    }
    if { [$pin is_top_level_port] || [get_property $pin direction] != "output" } {
      continue
    }
    if { [get_full_name [$pin instance]] != $start_instance } {
      incr depth
    }
  }
  return $depth
}

proc worst_path { kind args } {
  upvar 1 channel channel
  set path_end [lindex [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] 0]
  if { $path_end == "" } {
    puts $channel "$kind none"
    return
  }
  puts $channel [format "%s %.1f ps, depth %d, %s -> %s" $kind [expr { [$path_end slack] * 1e12 }] \
    [logic_depth $path_end] [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [$path_end pin]]]
}

# nets with two or more terminals and no wire
set unrouted 0
if { $stage == "6_finish" } {
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  puts $channel "unrouted nets $unrouted"
}

# data pins
set_propagated_clock [all_clocks]
# The reset checks are switched off here so that setup and hold are those of
# the data pins alone, and come back on below.
set ::sta_recovery_removal_checks_enabled 0
foreach corner {WC BC} {
  puts $channel [format "setup %s worst %.1f ps, total %.1f ps" $corner \
    [sta::worst_slack -max -corner $corner] [sta::total_negative_slack -max -corner $corner]]
  puts $channel [format "hold %s worst %.1f ps, total %.1f ps" $corner \
    [sta::worst_slack -min -corner $corner] [sta::total_negative_slack -min -corner $corner]]
}
foreach corner {WC BC} {
  worst_path "setup $corner path" -path_delay max -corner $corner
  worst_path "hold $corner path" -path_delay min -corner $corner
}

# asynchronous set and clear pins
set ::sta_recovery_removal_checks_enabled 1
set reset_pins [all_registers -async_pins]
foreach corner {WC BC} {
  worst_path "recovery $corner path" -path_delay max -corner $corner -to $reset_pins
  worst_path "removal $corner path" -path_delay min -corner $corner -to $reset_pins
}

puts $channel "end of report"
close $channel
