// Valid/ready link between units

interface lv_stream_if #(
    parameter type payload_t = logic
) (
    // verilator lint_off UNUSEDSIGNAL
    // Clock and reset are carried for the bound checkers only.
    input logic clk,
    input logic rst_n
    // verilator lint_on UNUSEDSIGNAL
);

  logic valid;
  logic ready;
  payload_t data;

  modport source(output valid, output data, input ready);
  modport sink(input valid, input data, output ready);
  modport monitor(input valid, input data, input ready);

endinterface
