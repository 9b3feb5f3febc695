// Association unit testbench, phase build

module lv_assoc_phase_tb #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter int unsigned SEED = 1
);

  lv_assoc_tb #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .SEED(SEED),
      .PHASE(1'b1),
      .MIN_ARRIVALS(lv_usbl_pkg::USBL_MIN_ARRIVALS),
      .msg_type(lv_pkg::det_phase_msg_t),
      .job_type(lv_pkg::job_phase_t)
  ) u_tb ();

endmodule
