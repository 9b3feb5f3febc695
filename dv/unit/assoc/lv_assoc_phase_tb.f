rtl/lv_pkg.sv
rtl/lv_usbl_pkg.sv
rtl/if/lv_cfg_if.sv
rtl/if/lv_geom_if.sv
rtl/if/lv_stream_if.sv
rtl/lv_fifo.sv
rtl/ram/lv_ram_1r1w.sv
rtl/sim/fakeregfile_128x64.sv
rtl/lv_assoc_job.sv
rtl/lv_assoc_queue.sv
rtl/lv_assoc.sv
dv/checkers/lv_assoc_checker.sv
dv/checkers/lv_assoc_bind.sv
dv/checkers/lv_fifo_checker.sv
dv/checkers/lv_fifo_bind.sv
dv/unit/assoc/lv_assoc_tb.sv
dv/unit/assoc/lv_assoc_phase_tb.sv
