# Platform libraries and the design read for synthesis

# Takes platform_dir, file_list and threads, and optionally keep_units, from
# the script that sources it, which also defines say. The top is lv_top unless
# the environment names another in SYNTH_TOP.

# Choose the top, and for lv_usbl_top the units of its slack table
set top lv_top
if {[info exists ::env(SYNTH_TOP)] && $::env(SYNTH_TOP) ne ""} {
  set top $::env(SYNTH_TOP)
}
if {$top eq "lv_usbl_top" && [info exists units]} {
  set units {lv_ingest lv_ddc lv_corr lv_detect lv_assoc lv_usbl_unwrap lv_fpe lv_usbl_dir lv_usbl_regs}
  set instances {u_ingest u_ddc u_corr u_detect u_assoc u_unwrap u_fpe u_dir u_regs}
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

# Bar the cells that the platform bars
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

# Keep the listed units as modules of their own when the caller asks
if {[info exists keep_units]} {
  set_keep_hierarchy -in_place $keep_units
}

set rtl_options [list -top $top]
foreach dir $include_dirs {
  lappend rtl_options -include $dir
}
say "reading [llength $sources] sources of $top from $file_list"
read_rtl {*}$rtl_options {*}$sources

# Keep stored values in their own polarity for equivalence checks
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads
