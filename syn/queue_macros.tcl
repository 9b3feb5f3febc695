# Queue RAM placement

# Place the one RAM of the unit at the lower left, turned so that its pins
# face right, with the pin edge midway between two M5 supply strap pairs as
# in ddc_macros.tcl. The macro placer put the association queue's RAM with
# its pin column beside a strap pair, and the router left 280 spacing and
# short violations on M4 and M5 along that column.
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [$inst getName]
  }
}
if {[llength $macros] != 1} {
  error "queue_macros.tcl places one RAM, the unit has [llength $macros]"
}
place_macro -macro_name [lindex $macros 0] -location {5.596 4.32} -orientation R180
