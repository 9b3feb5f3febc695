lv_fp32_pkg.sv
lv_fpe_lzc.sv
lv_fpe_fma.sv
lv_fpe_div.sv
lv_fpe_sqrt.sv
lv_fpe_misc.sv
lv_fpe.sv
