// Levee-USBL top-level checker attachments

bind lv_usbl_top lv_top_checker u_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .irq(irq)
);

bind lv_usbl_top lv_stream_checker #(
    .payload_t(lv_pkg::sample_beat_t)
) u_samples_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(samples.valid),
    .ready(samples.ready),
    .data (samples.data)
);

bind lv_usbl_top lv_stream_checker #(
    .payload_t(lv_pkg::bb_beat_t)
) u_baseband_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(baseband.valid),
    .ready(baseband.ready),
    .data (baseband.data)
);

bind lv_usbl_top lv_stream_checker #(
    .payload_t(lv_pkg::corr_beat_t)
) u_corr_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(corr.valid),
    .ready(corr.ready),
    .data (corr.data)
);

bind lv_usbl_top lv_stream_checker #(
    .payload_t(lv_pkg::det_phase_msg_t)
) u_msgs_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(msgs.valid),
    .ready(msgs.ready),
    .data (msgs.data)
);

bind lv_usbl_top lv_stream_checker #(
    .payload_t(lv_pkg::job_phase_t)
) u_jobs_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(jobs.valid),
    .ready(jobs.ready),
    .data (jobs.data)
);

bind lv_usbl_top lv_stream_checker #(
    .payload_t(lv_usbl_pkg::usbl_job_t)
) u_ujobs_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ujobs.valid),
    .ready(ujobs.ready),
    .data (ujobs.data)
);

bind lv_usbl_top lv_stream_checker #(
    .payload_t(lv_usbl_pkg::usbl_fix_t)
) u_fixes_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fixes.valid),
    .ready(fixes.ready),
    .data (fixes.data)
);

bind lv_usbl_top lv_prop_order #(
    .N_CH(N_CH),
    .N_CODES(N_CODES)
) u_prop_order (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .frame_index(s_axis_tdata[lv_pkg::INDEX_W-1:0]),
    .run(cfg.run),
    .corr_valid(corr.valid),
    .corr_ready(corr.ready),
    .corr_data(corr.data)
);

bind lv_usbl_top lv_usbl_top_checker #(
    .N_CH(N_CH)
) u_usbl_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_data(jobs.data),
    .ujobs_valid(ujobs.valid),
    .ujobs_ready(ujobs.ready),
    .ujobs_data(ujobs.data),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_data(fixes.data),
    .unwrap_busy(ucfg.unwrap_busy),
    .solve_busy(geom.solve_busy),
    .planar(ucfg.planar)
);
