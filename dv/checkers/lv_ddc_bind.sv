// DDC checker attachment

bind lv_ddc lv_ddc_checker #(
    .N_CH(N_CH)
) u_ddc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .samples_valid(samples.valid),
    .samples_ready(samples.ready),
    .samples_data(samples.data),
    .baseband_valid(baseband.valid),
    .baseband_ready(baseband.ready),
    .baseband_data(baseband.data),
    .take(take),
    .job_has_out(job_has_out),
    .job_ready(job_ready),
    .meta_in_ready(meta_in_ready),
    .result_push(scaled_valid),
    .iq_in_ready(iq_in_ready),
    .meta_out_valid(meta_out_valid),
    .meta_level(meta_level),
    .iq_level(iq_level)
);
