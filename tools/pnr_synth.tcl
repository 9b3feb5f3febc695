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

# Check the platform
set lib_dir $platform_dir/lib/NLDM
if {$platform_dir eq "" || ![file isdirectory $lib_dir]} {
  error "no ASAP7 platform at '$platform_dir'"
}

# Read the slow-corner RVT cells first, since the first library sets the
# units, then the macros
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set macro_libs {fakeram7_2048x39.lib fakeram7_64x256.lib fakeregfile_128x64.lib}

say "reading libraries from $lib_dir"
foreach lib [concat $cell_libs $macro_libs] {
  read_liberty $lib_dir/$lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Estimate wires from the technology
read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
flow_source $platform_dir/setRC.tcl

# Read the file list
set include_dirs {}
set sources {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*?)\+?$} $word -> dir]} {
    lappend include_dirs $dir
  } else {
    lappend sources $word
  }
}
close $list_handle

# Keep each unit as a module of its own, built where it stands in the top
# level, so that every unit keeps the ports of its text and can be laid out
# alone.
set_keep_hierarchy -in_place $units

set rtl_options [list -top lv_top]
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
say "reading [llength $sources] sources from $file_list"
read_rtl {*}$rtl_options {*}$sources

# Keep stored values in their own polarity for equivalence checks
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

say "synthesizing with the units kept: $units"
read_sdc $sdc_file
file mkdir $out_dir
synthesize -effort medium -stages $out_dir/stages

# Write the netlist and reports
say "writing the netlist and reports to $out_dir"
write_netlist $out_dir/lv_top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 10 > $out_dir/paths.txt
say "worst slack [format %.1f [worst_slack]] ps"
