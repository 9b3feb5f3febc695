// Levee-USBL property attachments

bind lv_usbl_dir lv_prop_latency #(
    .T_SOLVE(T_DIR),
    .T_ABORT(T_ABORT)
) u_prop_latency (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(ujobs.valid),
    .jobs_ready(ujobs.ready),
    .jobs_aborted(ujobs.data.flags.aborted),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready)
);

bind lv_usbl_dir lv_prop_direction u_prop_direction (
    .clk(clk),
    .rst_n(rst_n),
    .ujobs_valid(ujobs.valid),
    .ujobs_ready(ujobs.ready),
    .ujobs_data(ujobs.data),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_data(fixes.data)
);

bind lv_usbl_unwrap lv_prop_unwrap u_prop_unwrap (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_data(jobs.data),
    .ujobs_valid(ujobs.valid),
    .ujobs_ready(ujobs.ready),
    .ujobs_data(ujobs.data)
);

bind lv_usbl_regs lv_prop_record u_prop_record (
    .clk(clk),
    .rst_n(rst_n),
    .cycle(cfg.cycle),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_data(fixes.data),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);
