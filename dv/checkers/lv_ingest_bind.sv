// Ingest checker attachment

bind lv_ingest lv_ingest_checker #(
    .N_CH(N_CH)
) u_ingest_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .ev_frame(cfg.ev_frame),
    .ev_stopped(cfg.ev_stopped),
    .ev_gap(cfg.ev_gap),
    .ev_stale(cfg.ev_stale),
    .ev_wrap(cfg.ev_wrap),
    .cable_delay(cfg.cable_delay),
    .samples_valid(samples.valid),
    .samples_ready(samples.ready),
    .samples_data(samples.data)
);
