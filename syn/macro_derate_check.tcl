# Macro paths with and without the derates

# Takes the results folder of a routed unit (MACRO_CHECK_RESULTS) and the
# platform (FLOW_HOME). A unit that holds a block laid out before it cannot be
# read here, because the block's timing models are not loaded.
set results $::env(MACRO_CHECK_RESULTS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Read both corners
define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  set libs [list asap7sc7p5t_AO_RVT_${tag}_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_${tag}_nldm_220122.lib.gz \
    asap7sc7p5t_OA_RVT_${tag}_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib \
    asap7sc7p5t_SIMPLE_RVT_${tag}_nldm_211120.lib.gz fakeram7_2048x39.lib fakeram7_64x256.lib \
    fakeregfile_128x64.lib]
  foreach lib $libs {
    read_liberty -corner $corner $lib_dir/$lib
  }
}

# Read the routed unit
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

# Find the macro pins
set macro_cells [get_cells -hierarchical -filter "ref_name =~ fakeram7_* || ref_name =~ fakeregfile_*"]
if {![llength $macro_cells]} {
  error "no memory macro in $results"
}
set macro_outputs [get_pins -of_objects $macro_cells -filter "direction == output"]
set macro_inputs [get_pins -of_objects $macro_cells -filter "direction == input"]

proc report_macro_paths {label} {
  foreach {corner kind through} {WC max 1 WC max 0 BC min 1 BC min 0 WC min 1 WC min 0} {
    if {$through} {
      set points [list -through $::macro_outputs]
      set side "from the macro outputs"
    } else {
      set points [list -to $::macro_inputs]
      set side "to the macro inputs"
    }
    puts "macro check: $label, $corner $kind, $side"
    report_checks -corner $corner -path_delay $kind {*}$points -format full -digits 1
  }
  foreach corner {WC BC} {
    puts [format "macro check: %s, %s worst setup %.1f hold %.1f" $label $corner \
      [sta::worst_slack -max -corner $corner] [sta::worst_slack -min -corner $corner]]
  }
}

# Report with the derates, then without
report_macro_paths "derated"
unset_timing_derate
report_macro_paths "not derated"
