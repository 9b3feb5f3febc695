-f rtl/lv_top.f
-f rtl/sim/macros.f
-f dv/checkers/tdoa.f
dv/unit/run_start/lv_run_start_tb.sv
