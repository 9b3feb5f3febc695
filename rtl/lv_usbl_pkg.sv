// Levee-USBL shared definitions

package lv_usbl_pkg;

  import lv_pkg::*;

  // Fine phase differences, signed cycles
  localparam int unsigned FINE_W = 32;
  localparam int unsigned FINE_FRAC = 20;
  typedef logic signed [FINE_W-1:0] fine_t;

  // Element coordinates, signed metres
  localparam int unsigned ELEM_W = 32;
  localparam int unsigned ELEM_FRAC = 24;

  // Unwrap margin limit, unsigned cycles
  localparam int unsigned MARGIN_W = 16;
  localparam int unsigned MARGIN_FRAC = 16;

  // Arrivals that association needs before FEW
  localparam int unsigned USBL_MIN_ARRIVALS = 3;
  localparam int unsigned MIN_ELEMENTS_3D = 4;
  localparam int unsigned MIN_ELEMENTS_PLANAR = 3;

  // Latency
  localparam int unsigned T_DIR_MAX = 1000;
  localparam int unsigned T_UFIX = 10000;

  // Record status bits, shared positions as in Levee-TDOA
  localparam int unsigned UST_VALID = 0;
  localparam int unsigned UST_SINGULAR = 1;
  localparam int unsigned UST_CLAMPED = 2;
  localparam int unsigned UST_FEW = 3;
  localparam int unsigned UST_RESIDUAL = 4;
  localparam int unsigned UST_GAP = 5;
  localparam int unsigned UST_ABORTED = 6;
  localparam int unsigned UST_DUPLICATE = 7;
  localparam int unsigned UST_LATE = 8;
  localparam int unsigned UST_CAND_OVERFLOW = 9;
  localparam int unsigned UST_NONFINITE = 10;
  localparam int unsigned UST_MARGIN = 11;

  // Unwrap to direction solve
  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic bank;
    tag_t t_ref;
    logic [CH_W-1:0] ref_ch;
    logic [MAX_CH-1:0] mask;
    logic [3:0] count;
    fine_t [MAX_CH-1:0] fine;
    job_flags_t flags;
    logic margin;
    cycle_t close_cycle;
  } usbl_job_t;

  // Solved direction, before the queue adds its sequence number
  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic [CODE_W-1:0] code;
    logic bank;
    logic [CH_W-1:0] ref_ch;
    logic planar;
    logic [MAX_CH-1:0] mask;
    logic [3:0] count;
    tag_t t_ref;
    logic [31:0] ux;
    logic [31:0] uy;
    logic [31:0] uz;
    logic [31:0] rho;
    fine_t [MAX_CH-1:0] fine;
    cycle_t release_cycle;
  } usbl_fix_t;

  // Register map, byte addresses beyond those shared with Levee-TDOA
  localparam logic [31:0] USBL_BLOCK_ID = 32'h4C56_5553;
  localparam logic [RELEASE_W-1:0] USBL_RELEASE_MAJOR = 8'd0;
  localparam logic [RELEASE_W-1:0] USBL_RELEASE_MINOR = 8'd1;

  localparam logic [11:0] REG_MARGIN_LIMIT = 12'h03C;
  localparam logic [11:0] REG_ELEM_X = 12'h080;
  localparam logic [11:0] REG_ELEM_Y = 12'h0A0;
  localparam logic [11:0] REG_ELEM_Z = 12'h0C0;
  localparam logic [11:0] REG_ARRAY = 12'h0E8;
  localparam logic [11:0] REG_RESIDUAL_LIMIT = 12'h0EC;
  localparam logic [11:0] REG_NORM_LIMIT = 12'h0F0;
  localparam logic [11:0] REG_PHASE_TRIM = 12'h140;

  // ARRAY fields
  localparam int unsigned ARRAY_PLANAR = 8;
  localparam int unsigned ARRAY_BELOW = 9;

  // Live register defaults
  localparam logic [MARGIN_W-1:0] MARGIN_LIMIT_DEFAULT = 16'h4000;
  localparam logic [31:0] RESIDUAL_LIMIT_DEFAULT = 32'h3E00_0000;
  localparam logic [31:0] NORM_LIMIT_DEFAULT = 32'h3D4C_CCCD;

endpackage
