// Conversion, compare, select and sign operations

module lv_fpe_misc (
    input logic clk,

    input lv_pkg::fpe_op_e         op,
    input lv_pkg::fpe_cmp_e        cmp,
    input logic             [ 5:0] scale,
    input logic                    pred_set,
    input logic             [31:0] a,
    input logic             [31:0] b,
    input logic             [31:0] ext,

    output logic [31:0] result,
    output logic        cmp_result
);

  import lv_pkg::*;
  import lv_fp32_pkg::*;

  localparam int unsigned INT_W = 32;
  localparam int unsigned LZC_W = $clog2(INT_W + 1);
  localparam int unsigned LOW_W = INT_W - SIG_W - 1;

  // Biased exponent of an integer whose top bit is bit 31
  localparam logic [BEXP_W-1:0] INT_TOP_EXP = BEXP_W'(127 + INT_W - 1);

  // Result registers up to the write stage, and the one the conversion joins
  localparam int unsigned DELAY = FPE_MAIN_LATENCY - 1;
  localparam int unsigned CVT_STAGE = 2;

  // Compare at issue
  logic a_nan;
  logic b_nan;
  logic both_zero;
  logic equal;
  logic less;
  logic compare;

  assign a_nan = a[30:FIELD_W] == '1 && a[FIELD_W-1:0] != '0;
  assign b_nan = b[30:FIELD_W] == '1 && b[FIELD_W-1:0] != '0;
  assign both_zero = (a[30:0] | b[30:0]) == '0;
  assign equal = !a_nan && !b_nan && (a == b || both_zero);

  always_comb begin
    if (a_nan || b_nan) begin
      less = 1'b0;
    end else if (a[31] != b[31]) begin
      less = a[31] && !both_zero;
    end else if (a[31]) begin
      less = a[30:0] > b[30:0];
    end else begin
      less = a[30:0] < b[30:0];
    end
  end

  always_comb begin
    unique case (cmp)
      FCMP_LT: compare = less;
      FCMP_LE: compare = less || equal;
      FCMP_EQ: compare = equal;
      FCMP_NONFINITE: compare = a[30:FIELD_W] == '1;
      default: compare = 1'b0;
    endcase
  end

  // Form bit operations at issue
  logic [31:0] simple;

  always_comb begin
    unique case (op)
      FOP_LDX:  simple = ext;
      FOP_SEL:  simple = pred_set ? a : b;
      FOP_ABS:  simple = {1'b0, a[30:0]};
      FOP_NEG:  simple = {!a[31], a[30:0]};
      FOP_CPYS: simple = {b[31], a[30:0]};
      default:  simple = a;
    endcase
  end

  // Take the integer magnitude
  logic [INT_W-1:0] cvt_magnitude;
  logic cvt_sign;
  logic [5:0] cvt_scale;

  always_ff @(posedge clk) begin
    cvt_magnitude <= ext[INT_W-1] ? INT_W'(-ext) : ext;
    cvt_sign <= ext[INT_W-1];
    cvt_scale <= scale;
  end

  // Normalize the integer
  logic [LZC_W-1:0] cvt_lead;
  logic [INT_W-1:0] cvt_norm;
  logic [BEXP_W-1:0] cvt_exp;
  logic cvt_norm_sign;
  logic cvt_zero;

  lv_fpe_lzc #(
      .WIDTH(INT_W)
  ) u_lzc (
      .value(cvt_magnitude),
      .count(cvt_lead)
  );

  always_ff @(posedge clk) begin
    cvt_norm <= cvt_magnitude << cvt_lead;
    cvt_exp <= INT_TOP_EXP - BEXP_W'(cvt_lead) - BEXP_W'(cvt_scale);
    cvt_norm_sign <= cvt_sign;
    cvt_zero <= cvt_magnitude == '0;
  end

  // Round to nearest even and scale
  logic cvt_round_up;
  logic [30:0] cvt_rounded;
  logic [31:0] cvt_value;

  assign cvt_round_up = cvt_norm[LOW_W] && (cvt_norm[LOW_W-1:0] != '0 || cvt_norm[LOW_W+1]);
  assign cvt_rounded = {cvt_exp, cvt_norm[INT_W-2-:FIELD_W]} + 31'(cvt_round_up);
  assign cvt_value = cvt_zero ? 32'b0 : {cvt_norm_sign, cvt_rounded};

  // Delay every result to the common write stage
  logic [31:0] result_pipe[DELAY];
  logic cvt_pipe[CVT_STAGE];
  logic compare_pipe[DELAY];

  always_ff @(posedge clk) begin
    result_pipe[0] <= simple;
    cvt_pipe[0] <= op == FOP_CVT;
    compare_pipe[0] <= compare;
    for (int stage = 1; stage < DELAY; stage++) begin
      result_pipe[stage]  <= result_pipe[stage-1];
      compare_pipe[stage] <= compare_pipe[stage-1];
    end
    for (int stage = 1; stage < CVT_STAGE; stage++) begin
      cvt_pipe[stage] <= cvt_pipe[stage-1];
    end
    if (cvt_pipe[CVT_STAGE-1]) begin
      result_pipe[CVT_STAGE] <= cvt_value;
    end
  end

  assign result = result_pipe[DELAY-1];
  assign cmp_result = compare_pipe[DELAY-1];

endmodule
