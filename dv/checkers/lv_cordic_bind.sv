// CORDIC checker attachments

bind lv_cordic lv_cordic_checker #(
    .LATENCY(LATENCY)
) u_cordic_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid),
    .out_phase(out_phase)
);
