// Unwrap checker attachment

bind lv_usbl_unwrap lv_usbl_unwrap_checker #(
    .N_CH(N_CH)
) u_lv_usbl_unwrap_checker (
    .clk(clk),
    .rst_n(rst_n),
    .elem_mask(ucfg.elem_mask),
    .trim(ucfg.trim),
    .unwrap_busy(ucfg.unwrap_busy),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_data(jobs.data),
    .ujobs_valid(ujobs.valid),
    .ujobs_ready(ujobs.ready),
    .ujobs_data(ujobs.data)
);
