dv/checkers/lv_assoc_bind.sv
dv/checkers/lv_assoc_checker.sv
dv/checkers/lv_corr_bind.sv
dv/checkers/lv_corr_checker.sv
dv/checkers/lv_ddc_bind.sv
dv/checkers/lv_ddc_checker.sv
dv/checkers/lv_detect_bind.sv
dv/checkers/lv_detect_checker.sv
dv/checkers/lv_fifo_bind.sv
dv/checkers/lv_fifo_checker.sv
dv/checkers/lv_fpe_bind.sv
dv/checkers/lv_fpe_checker.sv
dv/checkers/lv_ingest_bind.sv
dv/checkers/lv_ingest_checker.sv
dv/checkers/lv_prop_latency.sv
dv/checkers/lv_prop_order.sv
dv/checkers/lv_prop_queue.sv
dv/checkers/lv_prop_window.sv
dv/checkers/lv_ram_bind.sv
dv/checkers/lv_ram_checker.sv
dv/checkers/lv_regs_bind.sv
dv/checkers/lv_regs_checker.sv
dv/checkers/lv_solve_bind.sv
dv/checkers/lv_solve_checker.sv
dv/checkers/lv_stream_checker.sv
dv/checkers/lv_top_bind.sv
dv/checkers/lv_top_checker.sv
