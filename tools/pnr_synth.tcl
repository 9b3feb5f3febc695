# Unit synthesis for layout

# Take the words of the command line
lassign $argv platform_dir file_list sdc_file out_dir threads units
if {$threads eq ""} {
  set threads 2
}

proc say {text} {
  puts "pnr-synth: $text"
  flush stdout
}

# Keep each unit as a module of its own, built where it stands in the top
# level, so that every unit keeps the ports of its text and can be laid out
# alone.
set keep_units $units

# Read the libraries and the design
source [file join [file dirname [info script]] read_design.tcl]

say "synthesizing with the units kept: $keep_units"
read_sdc $sdc_file
file mkdir $out_dir
synthesize -effort medium -stages $out_dir/stages

# Write the netlist and reports
say "writing the netlist and reports to $out_dir"
write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 10 > $out_dir/paths.txt
say "worst slack [format %.1f [worst_slack]] ps"
