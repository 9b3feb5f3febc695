# Layout sign-off figures

set report_path $::env(REPORTS_DIR)/signoff.txt
set report [open $report_path w]

# Time each corner on the extracted wires
foreach corner {WC BC} {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  set setup_tns [sta::total_negative_slack -max -corner $corner]
  set hold_tns [sta::total_negative_slack -min -corner $corner]
  puts $report [format "setup_slack %s %.2f" $corner $setup]
  puts $report [format "hold_slack %s %.2f" $corner $hold]
  puts $report [format "setup_tns %s %.2f" $corner $setup_tns]
  puts $report [format "hold_tns %s %.2f" $corner $hold_tns]
}

# Write the worst paths through the memory macros at each corner
set macro_cells [get_cells -hierarchical -filter "ref_name =~ fakeram7_* || ref_name =~ fakeregfile_*"]
if {[llength $macro_cells]} {
  set macro_outputs [get_pins -of_objects $macro_cells -filter "direction == output"]
  set macro_inputs [get_pins -of_objects $macro_cells -filter "direction == input"]
  sta::redirect_file_begin $::env(REPORTS_DIR)/macro_paths.rpt
  foreach corner {WC BC} {
    foreach kind {max min} {
      report_checks -corner $corner -path_delay $kind -through $macro_outputs -format full -digits 1
      report_checks -corner $corner -path_delay $kind -to $macro_inputs -format full -digits 1
    }
  }
  sta::redirect_file_end
}

# Count signal nets with two pins or more, and those without wires
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# Count the macros, and those not fixed in place
set macros 0
set unplaced_macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  incr macros
  if {![$inst isFixed]} {
    incr unplaced_macros
  }
}
puts $report "macros $macros"
puts $report "unplaced_macros $unplaced_macros"

# Count the cells inside the halo of a macro
source [file join [file dirname [info script]] macro_halo.tcl]
lassign $::env(SIGNOFF_MACRO_HALO) halo_x halo_y
puts $report "halo_intrusions [count_halo_intrusions $block $halo_x $halo_y]"

# Take the cell count and area without fill and tap cells
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report [format "area %.1f" $area]

close $report
puts "signoff: figures written to $report_path"
