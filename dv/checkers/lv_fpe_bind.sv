// Floating-point engine checker attachment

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
