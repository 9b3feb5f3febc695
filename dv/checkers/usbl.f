dv/checkers/lv_stream_checker.sv
dv/checkers/lv_fifo_checker.sv
dv/checkers/lv_fifo_bind.sv
dv/checkers/lv_ram_checker.sv
dv/checkers/lv_ram_bind.sv
dv/checkers/lv_ingest_checker.sv
dv/checkers/lv_ingest_bind.sv
dv/checkers/lv_ddc_checker.sv
dv/checkers/lv_ddc_bind.sv
dv/checkers/lv_corr_checker.sv
dv/checkers/lv_corr_bind.sv
dv/checkers/lv_cordic_checker.sv
dv/checkers/lv_cordic_bind.sv
dv/checkers/lv_prop_window.sv
dv/checkers/lv_detect_checker.sv
dv/checkers/lv_detect_bind.sv
dv/checkers/lv_assoc_checker.sv
dv/checkers/lv_assoc_bind.sv
dv/checkers/lv_usbl_unwrap_checker.sv
dv/checkers/lv_usbl_unwrap_bind.sv
dv/checkers/lv_fpe_checker.sv
dv/checkers/lv_fpe_bind.sv
dv/checkers/lv_usbl_dir_checker.sv
dv/checkers/lv_usbl_dir_bind.sv
dv/checkers/lv_regs_checker.sv
dv/checkers/lv_prop_order.sv
dv/checkers/lv_top_checker.sv
dv/checkers/usbl/lv_usbl_regs_checker.sv
dv/checkers/usbl/lv_usbl_regs_bind.sv
dv/checkers/usbl/lv_usbl_top_checker.sv
dv/checkers/usbl/lv_usbl_top_bind.sv
dv/checkers/lv_prop_latency.sv
dv/checkers/lv_prop_direction.sv
dv/checkers/lv_prop_unwrap.sv
dv/checkers/lv_prop_record.sv
dv/checkers/usbl/lv_usbl_prop_bind.sv
