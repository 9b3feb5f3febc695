// Checker attachments

bind lv_assoc lv_assoc_checker #(
    .N_CH(N_CH),
    .N_CODES(N_CODES)
) u_lv_assoc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(cfg.run),
    .code_en(cfg.code_en),
    .code_len(cfg.code_len),
    .w_det(cfg.w_det),
    .geom_window(geom.window),
    .geom_scale(geom.scale),
    .assoc_busy(geom.assoc_busy),
    .ev_arr_dropped(cfg.ev_arr_dropped),
    .ev_duplicate(cfg.ev_duplicate),
    .msgs_valid(msgs.valid),
    .msgs_ready(msgs.ready),
    .msgs_data(msgs.data),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_data(jobs.data),
    .issue(issue),
    .issue_marker(head_marker),
    .issue_code(issue_code),
    .issue_time(head.time_tag),
    .win_open(win_open),
    .win_queued(win_queued),
    .win_bank(win_bank),
    .win_mask(win_mask),
    .win_t_a(win_t_a),
    .do_add(do_add),
    .add_code(c_op.code),
    .add_ch(c_op.ch),
    .close_push(close_push),
    .close_ready(close_ready),
    .fire(fire),
    .fire_code(close_head.code),
    .fire_aborted(close_head.aborted),
    .job_push(job_push),
    .job_ready(job_ready),
    .job_level(job_level),
    .jobs_in_flight(jobs_in_flight)
);

bind lv_detect lv_detect_checker #(
    .N_CH(N_CH),
    .N_CODES(N_CODES)
) u_detect_checker (
    .clk(clk),
    .rst_n(rst_n),
    .corr_valid(corr.valid),
    .corr_ready(corr.ready),
    .corr_data(corr.data),
    .msgs_valid(msgs.valid),
    .msgs_ready(msgs.ready),
    .msgs_data(msgs.data),
    .stage_valid({s3_valid, s2_valid, s1_valid, s0_valid}),
    .stage_det({s3_det, s2_det, s1_det, s0_det}),
    .msg_in_valid(msg_in_valid),
    .msg_in_ready(msg_in_ready),
    .push_arrival(push_arrival),
    .state_write(state_write),
    .written_state(s3_next),
    .code_len(code_len),
    .w_det(cfg.w_det)
);

bind lv_corr lv_corr_checker #(
    .N_CODES(N_CODES),
    .TAP_W  (TAP_W)
) u_corr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bb_valid(bb_valid),
    .bb_ready(bb_ready),
    .bb_data(bb_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .fifo_level(fifo_level),
    .load(load),
    .writing(writing),
    .reading(reading),
    .last_read(last_read),
    .last_tap_q(last_tap_q),
    .inflight(inflight),
    .room(room),
    .fifo_valid(fifo_valid),
    .done(done),
    .capture(capture)
);

bind lv_ram_sp lv_ram_checker #(
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk(clk),
    .re(ce && !we),
    .we(ce && we),
    .raddr(addr),
    .waddr(addr)
);

bind lv_fpe lv_fpe_checker u_fpe_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .main_op   (main_op),
    .long_op   (long_op),
    .preds     (preds),
    .main_we   (main_we),
    .main_waddr(main_waddr),
    .long_we   (long_we),
    .long_waddr(long_waddr),
    .div_busy  (div_busy),
    .div_done  (div_done),
    .sqrt_busy (sqrt_busy),
    .sqrt_done (sqrt_done)
);

bind lv_ram_1r1w lv_ram_checker #(
    .DEPTH(DEPTH)
) u_ram_checker (
    .clk(clk),
    .re(re),
    .we(we),
    .raddr(raddr),
    .waddr(waddr)
);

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

bind lv_regs lv_regs_checker #(
    .N_CH(N_CH),
    .N_CODES(N_CODES)
) u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .cycle(cycle),
    .nco_fword(nco_fword),
    .ddc_shift(ddc_shift),
    .w_det(w_det),
    .holdoff(holdoff),
    .code_len(code_len),
    .cable_delay(cable_delay),
    .code_chips(code_chips),
    .current(geom.current),
    .assoc_busy(geom.assoc_busy),
    .solve_busy(geom.solve_busy),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .irq(irq),
    .fix_valid(fixes.valid),
    .fix_ready(fixes.ready),
    .fix_data(fixes.data),
    .records(records),
    .released(released),
    .buffer_push(u_queue.read_valid[1]),
    .buffer_room(u_queue.buffer_room),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);

bind lv_top lv_top_checker u_top_checker (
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

bind lv_fifo lv_fifo_checker #(
    .DEPTH(DEPTH)
) u_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .level(level)
);

bind lv_top lv_stream_checker #(
    .payload_t(lv_pkg::sample_beat_t)
) u_samples_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(samples.valid),
    .ready(samples.ready),
    .data(samples.data)
);

bind lv_top lv_stream_checker #(
    .payload_t(lv_pkg::bb_beat_t)
) u_baseband_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(baseband.valid),
    .ready(baseband.ready),
    .data(baseband.data)
);

bind lv_top lv_stream_checker #(
    .payload_t(lv_pkg::corr_beat_t)
) u_corr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(corr.valid),
    .ready(corr.ready),
    .data(corr.data)
);

bind lv_top lv_stream_checker #(
    .payload_t(lv_pkg::det_msg_t)
) u_msgs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(msgs.valid),
    .ready(msgs.ready),
    .data(msgs.data)
);

bind lv_top lv_stream_checker #(
    .payload_t(lv_pkg::job_t)
) u_jobs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(jobs.valid),
    .ready(jobs.ready),
    .data(jobs.data)
);

bind lv_top lv_stream_checker #(
    .payload_t(lv_pkg::fix_t)
) u_fixes_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(fixes.valid),
    .ready(fixes.ready),
    .data(fixes.data)
);

bind lv_solve lv_solve_checker #(
    .T_SOLVE(T_SOLVE),
    .T_ABORT(T_ABORT)
) u_solve_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_data(jobs.data),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_data(fixes.data),
    .main_op(fpe.main_op.op),
    .long_op(fpe.long_op.op),
    .solve_busy(geom.solve_busy)
);

bind lv_top lv_prop_order #(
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

bind lv_detect lv_prop_window #(
    .N_CH(N_CH),
    .N_CODES(N_CODES)
) u_prop_window (
    .clk(clk),
    .rst_n(rst_n),
    .state_write(state_write),
    .push_arrival(push_arrival),
    .write_det(s3_det),
    .written_state(s3_next),
    .arrival_code(arrival_msg.code),
    .arrival_ch(arrival_msg.ch),
    .det_valid(det_valid),
    .code_len(code_len),
    .w_det(cfg.w_det)
);

bind lv_solve lv_prop_latency #(
    .T_SOLVE(T_SOLVE),
    .T_ABORT(T_ABORT)
) u_prop_latency (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_valid(jobs.valid),
    .jobs_ready(jobs.ready),
    .jobs_aborted(jobs.data.flags.aborted),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready)
);

bind lv_regs lv_prop_queue u_prop_queue (
    .clk(clk),
    .rst_n(rst_n),
    .fixes_valid(fixes.valid),
    .fixes_ready(fixes.ready),
    .fixes_data(fixes.data),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);
