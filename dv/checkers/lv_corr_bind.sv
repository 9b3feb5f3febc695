// Correlator checker attachment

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
