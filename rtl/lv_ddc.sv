// Digital down-converter

module lv_ddc #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    lv_cfg_if.ddc cfg,

    lv_stream_if.sink   samples,
    lv_stream_if.source baseband
);

  lv_ddc_mix_if #(
      .N_CH(N_CH)
  ) mixed (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Oscillator and mixer
  lv_ddc_mixer #(
      .N_CH(N_CH)
  ) u_mixer (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .samples(samples),
      .mixed(mixed)
  );

  // Sample history and decimating filter
  lv_ddc_filter #(
      .N_CH(N_CH)
  ) u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .mixed(mixed),
      .baseband(baseband)
  );

endmodule
