+incdir+rtl
rtl/lv_pkg.sv
rtl/lv_usbl_pkg.sv
rtl/lv_detect_pkg.sv
rtl/if/lv_stream_if.sv
rtl/if/lv_cfg_if.sv
rtl/if/lv_geom_if.sv
rtl/if/lv_fpe_if.sv
rtl/if/lv_usbl_cfg_if.sv
rtl/if/lv_ddc_mix_if.sv
rtl/lv_fifo.sv
rtl/ram/lv_ram_sp.sv
rtl/ram/lv_ram_1r1w.sv
rtl/lv_ingest.sv
rtl/lv_ddc_mixer.sv
rtl/lv_ddc_filter.sv
rtl/lv_ddc.sv
rtl/lv_corr.sv
rtl/lv_cordic.sv
rtl/lv_detect_power.sv
rtl/lv_detect_cross.sv
rtl/lv_detect_divider.sv
rtl/lv_detect_update.sv
rtl/lv_detect.sv
rtl/lv_assoc_job.sv
rtl/lv_assoc_queue.sv
rtl/lv_assoc.sv
rtl/lv_usbl_unwrap.sv
rtl/lv_fp32_pkg.sv
rtl/lv_fpe_lzc.sv
rtl/lv_fpe_fma.sv
rtl/lv_fpe_div.sv
rtl/lv_fpe_sqrt.sv
rtl/lv_fpe_misc.sv
rtl/lv_fpe.sv
rtl/lv_fpe_seq.sv
rtl/lv_regs_core.sv
rtl/lv_regs_geom.sv
rtl/lv_regs_queue.sv
rtl/lv_usbl_dir.sv
rtl/lv_usbl_regs.sv
rtl/lv_usbl_top.sv
