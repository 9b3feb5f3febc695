// DDC mixer to filter link

interface lv_ddc_mix_if #(
    parameter int unsigned N_CH = 8
) (
    // verilator lint_off UNUSEDSIGNAL
    // Clock and reset are carried for the bound checkers only.
    input logic clk,
    input logic rst_n
    // verilator lint_on UNUSEDSIGNAL
);

  import lv_pkg::*;

  localparam int unsigned POS_W = (N_CH > 1) ? $clog2(N_CH) : 1;

  // Mixed samples, one channel per cycle and no stall
  logic valid;
  logic [POS_W-1:0] pos;
  logic signed [SAMPLE_W-1:0] i;
  logic signed [SAMPLE_W-1:0] q;

  // Open frame, held until the filter takes it
  logic job_has_out;
  ddc_meta_t job_meta;
  logic take;

  modport mixer(output valid, pos, i, q, job_has_out, job_meta, input take);
  modport filter(input valid, pos, i, q, job_has_out, job_meta, output take);
  modport monitor(input valid, pos, i, q, job_has_out, job_meta, take);

endinterface
