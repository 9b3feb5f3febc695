// Detector checker attachments

bind lv_detect lv_detect_checker #(
    .N_CH(N_CH),
    .N_CODES(N_CODES),
    .PHASE(PHASE),
    .msg_type(msg_type)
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
    .w_det(cfg.w_det),
    .slot_end(slot_end),
    .cordic_start(cordic_start),
    .cordic_valid(cordic_valid),
    .written_turns(s3_turns),
    .arrival_turn(s3_arrival_turn)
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
