rtl/lv_pkg.sv
rtl/lv_usbl_pkg.sv
rtl/if/lv_cfg_if.sv
rtl/if/lv_usbl_cfg_if.sv
rtl/if/lv_stream_if.sv
rtl/lv_usbl_unwrap.sv
dv/checkers/lv_usbl_unwrap_checker.sv
dv/checkers/lv_usbl_unwrap_bind.sv
dv/unit/unwrap/lv_usbl_unwrap_tb.sv
