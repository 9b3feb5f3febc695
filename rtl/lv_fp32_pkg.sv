// Binary32 fields

package lv_fp32_pkg;

  localparam int unsigned BEXP_W = 8;
  localparam int unsigned FIELD_W = 23;
  localparam int unsigned SIG_W = FIELD_W + 1;

  // Working exponents are signed and wide enough for every intermediate sum
  localparam int unsigned EXP_W = 11;

  localparam logic [BEXP_W-1:0] EXP_ONES = '1;
  localparam logic signed [EXP_W-1:0] EXP_BIAS = EXP_W'(127);
  localparam logic signed [EXP_W-1:0] EXP_MAX = EXP_W'(254);
  localparam logic [30:0] INF_MAGNITUDE = 31'h7F80_0000;

endpackage
