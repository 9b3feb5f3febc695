# DDC history RAM placement

# Place the four RAMs in a row along the bottom edge, turned so that their
# pins face right. Each pin edge lies midway between two M5 supply strap pairs
# (pitch 5.4 um from x = 0.3 um), because a strap pair over the pin column
# left the router with spacing violations on M4 there.
set pitch 16.2
set left 5.596
set bottom 4.32
for {set bank 0} {$bank < 4} {incr bank} {
  place_macro -macro_name "u_filter.g_bank\\\[$bank\\\].u_history.g_file.u_macro" \
    -location [list [expr {$left + $bank * $pitch}] $bottom] -orientation R180
}
