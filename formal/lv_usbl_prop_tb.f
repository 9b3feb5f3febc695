-f rtl/lv_usbl_top.f
-f rtl/sim/macros.f
-f dv/checkers/usbl.f
formal/lv_usbl_prop_tb.sv
