# Slow-corner synthesis script

# Take the words of the command line
lassign $argv platform_dir file_list sdc_file out_dir threads effort
if {$effort eq ""} {
  set effort medium
}

set units {lv_ingest lv_ddc lv_corr lv_detect lv_assoc lv_fpe lv_solve lv_regs}
set instances {u_ingest u_ddc u_corr u_detect u_assoc u_fpe u_solve u_regs}

proc say {text} {
  puts "synth: $text"
  flush stdout
}

# Read the libraries and the design
source [file join [file dirname [info script]] read_design.tcl]

# Aim at nine tenths of the period. Synthesis spends the slack of its layout
# estimate on area. The netlist timing has no repair buffers and counts wires
# by fan-out alone, and single paths came out over 250 ps later there than in
# the estimate. The margin keeps both measures positive.
set aim 0.9
set_layout_estimate -figures [list aim $aim]

say "synthesizing at $effort effort, aiming at [expr {round($aim * 100)}]% of the period"
read_sdc $sdc_file
synthesize -effort $effort

# Write the netlist and reports
say "writing the netlist and reports to $out_dir"
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_memories > $out_dir/memories.txt
report_self_check > $out_dir/self_check.txt
report_check_types > $out_dir/design_rules.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 1000 -format end > $out_dir/endpoints.txt

# Find the worst slack of the layout estimate, and add back what the aim
# leaves unused, so that it counts against the clock
set estimate_worst 1e30
set aim_unused ""
set estimate_handle [open $out_dir/estimate.txt r]
foreach line [split [read $estimate_handle] "\n"] {
  regexp {of which the aim leaves ([0-9.]+) unused} $line -> aim_unused
  if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack] && $slack < $estimate_worst} {
    set estimate_worst $slack
  }
}
close $estimate_handle
if {$aim_unused eq "" || $estimate_worst == 1e30} {
  error "no aim or no paths in $out_dir/estimate.txt"
}
set estimate_aimed $estimate_worst
set estimate_worst [expr {$estimate_worst + $aim_unused}]

# Read the totals
set results_handle [open $out_dir/results.txt r]
set results [read $results_handle]
close $results_handle
regexp -line {^cells (\d+)} $results -> cell_count
regexp -line {^registers (\d+)} $results -> register_count
regexp -line {^area ([0-9.]+)} $results -> area
set netlist_worst [worst_slack]

# Find the worst endpoint among pins or ports, and count the failing ones
proc worst_endpoint {ends} {
  set worst 1e30
  set worst_end -
  set failing 0
  foreach end $ends {
    set slack [get_property $end slack_max]
    if {$slack < 0} {
      incr failing
    }
    if {$slack < $worst} {
      set worst $slack
      set worst_end [get_full_name $end]
    }
  }
  return [list $worst $failing $worst_end]
}

# Write the summary, with the paths that end in each unit
set summary [open $out_dir/summary.txt w]
puts $summary "cells $cell_count, of them registers $register_count"
puts $summary "area $area um2"
puts $summary "worst slack by the layout estimate [format %.1f $estimate_worst] ps, [format %.1f $estimate_aimed] ps at the aimed period"
puts $summary "worst slack of the netlist [format %.1f $netlist_worst] ps"
puts $summary "total negative slack of the netlist [format %.1f [total_negative_slack]] ps"
puts $summary ""
puts $summary [format "%-10s %10s %9s  %s" unit slack_ps failing endpoint]
foreach unit $units instance $instances {
  set ends [get_pins -quiet -of_objects [get_cells -quiet $instance.*] -filter "direction == input"]
  lassign [worst_endpoint $ends] worst failing worst_end
  puts $summary [format "%-10s %10.1f %9d  %s" $unit $worst $failing $worst_end]
  report_checks -to $ends -path_count 3 > $out_dir/paths_$unit.txt
}
lassign [worst_endpoint [all_outputs]] worst failing worst_end
puts $summary [format "%-10s %10.1f %9d  %s" outputs $worst $failing $worst_end]
close $summary

# Print the summary
set summary [open $out_dir/summary.txt r]
puts -nonewline [read $summary]
close $summary

say "worst slack [format %.1f $estimate_worst] ps by the layout estimate, [format %.1f $netlist_worst] ps in the netlist"

# Fail on a missed clock by either measure
if {$estimate_worst < 0 || $netlist_worst < 0} {
  say "clock missed, see $out_dir/summary.txt"
  exit 1
}
say "clock met"
