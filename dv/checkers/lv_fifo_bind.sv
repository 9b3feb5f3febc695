// FIFO checker attachment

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
