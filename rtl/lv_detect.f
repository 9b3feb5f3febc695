+incdir+.
lv_detect_pkg.sv
lv_cordic.sv
lv_detect_power.sv
lv_detect_cross.sv
lv_detect_divider.sv
lv_detect_update.sv
lv_detect.sv
