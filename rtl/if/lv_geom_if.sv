// Active geometry banks and their users

interface lv_geom_if #(
    parameter int unsigned N_CH = 8
) (
    // verilator lint_off UNUSEDSIGNAL
    // Clock and reset are carried for the bound checkers only.
    input logic clk,
    input logic rst_n
    // verilator lint_on UNUSEDSIGNAL
);

  import lv_pkg::*;

  // Banks, written by COMMIT
  logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] x;
  logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] y;
  logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] z;
  logic [BANKS-1:0][WIN_W-1:0] window;
  logic [BANKS-1:0][SCALE_W-1:0] scale;
  logic current;

  // Banks held by open windows, queued jobs and the solve in progress
  logic [BANKS-1:0] assoc_busy;
  logic [BANKS-1:0] solve_busy;

  modport regs(output x, y, z, window, scale, current, input assoc_busy, solve_busy);
  modport assoc(input window, scale, current, output assoc_busy);
  modport solver(input x, y, z, output solve_busy);
  modport monitor(input x, y, z, window, scale, current, assoc_busy, solve_busy);

endinterface
