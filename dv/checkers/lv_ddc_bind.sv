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
    .take(mixed.take),
    .job_has_out(mixed.job_has_out),
    .job_ready(u_filter.job_ready),
    .meta_in_ready(u_filter.meta_in_ready),
    .result_push(u_filter.scaled_valid),
    .iq_in_ready(u_filter.iq_in_ready),
    .meta_out_valid(u_filter.meta_out_valid),
    .meta_level(u_filter.meta_level),
    .iq_level(u_filter.iq_level)
);
