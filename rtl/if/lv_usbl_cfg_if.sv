// Levee-USBL array banks and live limits

interface lv_usbl_cfg_if #(
    parameter int unsigned N_CH = 8
) (
    // verilator lint_off UNUSEDSIGNAL
    // Clock and reset are carried for the bound checkers only.
    input logic clk,
    input logic rst_n
    // verilator lint_on UNUSEDSIGNAL
);

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  // Array banks, written by COMMIT beside the coordinates
  logic [BANKS-1:0][N_CH-1:0] elem_mask;
  logic [BANKS-1:0] planar;
  logic [BANKS-1:0] below;
  logic [BANKS-1:0][N_CH-1:0][TURN_W-1:0] trim;
  logic [BANKS-1:0][SPEED_W-1:0] speed;

  // Live limits
  logic [MARGIN_W-1:0] margin_limit;
  logic [31:0] residual_limit;
  logic [31:0] norm_limit;

  // Banks held by jobs inside the unwrap
  logic [BANKS-1:0] unwrap_busy;

  modport regs(
      output elem_mask, planar, below, trim, speed, margin_limit, residual_limit, norm_limit,
      input unwrap_busy
  );

  modport unwrap(input elem_mask, trim, margin_limit, output unwrap_busy);

  modport dir(input planar, below, speed, residual_limit, norm_limit);

  modport monitor(
      input elem_mask, planar, below, trim, speed, margin_limit, residual_limit, norm_limit,
      input unwrap_busy
  );

endinterface
