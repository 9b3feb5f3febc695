// Issue and read-out port of the floating-point engine

interface lv_fpe_if (
    // verilator lint_off UNUSEDSIGNAL
    // Clock and reset are carried for the bound checkers only.
    input logic clk,
    input logic rst_n
    // verilator lint_on UNUSEDSIGNAL
);

  import lv_pkg::*;

  // Issue, one word per cycle
  fpe_main_t main_op;
  fpe_long_t long_op;
  logic [31:0] ext_data;

  // Read-out, data one cycle after the address
  logic [FPE_ADDR_W-1:0] rd_addr;
  logic [31:0] rd_data;
  logic [FPE_PREDS-1:0] preds;

  modport solver(output main_op, long_op, ext_data, rd_addr, input rd_data, preds);
  modport fpe(input main_op, long_op, ext_data, rd_addr, output rd_data, preds);
  modport monitor(input main_op, long_op, ext_data, rd_addr, rd_data, preds);

endinterface
