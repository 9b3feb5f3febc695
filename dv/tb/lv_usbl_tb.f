+define+LV_USBL_TB
dv/tb/lv_tb_digitizer.sv
dv/tb/lv_tb_apb.sv
dv/tb/lv_tb_sink.sv
dv/tb/lv_tb_trace.sv
dv/tb/lv_tb_queue.sv
dv/tb/lv_tb_monitor.sv
dv/tb/lv_tb.sv
