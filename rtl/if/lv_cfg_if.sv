// Configuration from the register block and event pulses back to it

interface lv_cfg_if #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8
) (
    // verilator lint_off UNUSEDSIGNAL
    // Clock and reset are carried for the bound checkers only.
    input logic clk,
    input logic rst_n
    // verilator lint_on UNUSEDSIGNAL
);

  import lv_pkg::*;

  // Mode
  logic run;
  epoch_t epoch;
  logic [N_CODES-1:0] code_en;
  cycle_t cycle;

  // Front end
  logic [NCO_W-1:0] nco_fword;
  logic [DDC_SHIFT_W-1:0] ddc_shift;
  logic [N_CH-1:0][CABLE_W-1:0] cable_delay;

  // Codes
  logic [N_CODES-1:0][CODE_LEN_W-1:0] code_len;
  logic [N_CODES-1:0][CHIP_BITS-1:0] code_chips;

  // Detection
  logic [W_DET_W-1:0] w_det;
  logic [HOLDOFF_W-1:0] holdoff;
  logic [ALPHA_W-1:0] cfar_alpha;
  logic [FLOOR_MANT_W-1:0] cfar_floor_mant;
  logic [CELL_EXP_W-1:0] cfar_floor_exp;
  logic [GATE_SHIFT_W-1:0] gate_shift;

  // Ingest events
  logic ev_frame;
  logic ev_stopped;
  logic ev_gap;
  logic ev_stale;
  logic ev_wrap;

  // Association events
  logic ev_arr_dropped;
  logic ev_duplicate;

  modport regs(
      output run, epoch, code_en, cycle, nco_fword, ddc_shift, cable_delay, code_len, code_chips,
      output w_det, holdoff, cfar_alpha, cfar_floor_mant, cfar_floor_exp, gate_shift,
      input ev_frame, ev_stopped, ev_gap, ev_stale, ev_wrap, ev_arr_dropped, ev_duplicate
  );

  modport ingest(
      input run, epoch, cable_delay,
      output ev_frame, ev_stopped, ev_gap, ev_stale, ev_wrap
  );

  modport ddc(input nco_fword, ddc_shift);

  modport corr(input code_len, code_chips);

  modport detect(
      input run, epoch, code_en, code_len, w_det, holdoff, cfar_alpha, cfar_floor_mant, cfar_floor_exp,
      input gate_shift
  );

  modport assoc(
      input run, epoch, code_en, cycle, code_len, w_det,
      output ev_arr_dropped, ev_duplicate
  );

  modport phase(input nco_fword, cable_delay);

  modport monitor(
      input run, epoch, code_en, cycle, nco_fword, ddc_shift, cable_delay, code_len, code_chips,
      input w_det, holdoff, cfar_alpha, cfar_floor_mant, cfar_floor_exp, gate_shift,
      input ev_frame, ev_stopped, ev_gap, ev_stale, ev_wrap, ev_arr_dropped, ev_duplicate
  );

endinterface
