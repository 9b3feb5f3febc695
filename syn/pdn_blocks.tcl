# Supply grid of a unit that holds blocks

# Connect the supply pins
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Lay the cell rails and the M5 and M6 straps as the platform's own grid does
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Sort the macros into memories, whose supply pins lie on M4, and blocks,
# whose rings end on M5
set memories {}
set blocks {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "BLOCK"} {
    continue
  }
  if {[string match fake* [$master getName]]} {
    lappend memories [$master getName]
  } else {
    lappend blocks [$master getName]
  }
}

# Reach the memories from the M5 straps and the blocks from the M6 straps
if {[llength $memories] > 0} {
  define_pdn_grid -name {memories} -voltage_domains {CORE} -macro -cells [lsort -unique $memories] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {memories} -layers {M4 M5}
}
if {[llength $blocks] > 0} {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells [lsort -unique $blocks] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {M5 M6}
}
