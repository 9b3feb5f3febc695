// Radix-4 divider

module lv_fpe_div (
    input logic clk,
    input logic rst_n,

    input logic        start,
    input logic [31:0] a,
    input logic [31:0] b,

    output logic        busy,
    output logic        done,
    output logic [31:0] result
);

  import lv_pkg::*;
  import lv_fp32_pkg::*;

  localparam int unsigned LZC_W = $clog2(SIG_W + 1);
  localparam int unsigned STEP_W = $clog2(FPE_LONG_LATENCY);

  // Two quotient bits per step after the leading one give the fraction and
  // the round bit
  localparam int unsigned DIGIT_W = 2;
  localparam int unsigned DIGITS = SIG_W / DIGIT_W;
  localparam int unsigned QUOT_W = 1 + DIGIT_W * DIGITS;
  localparam int unsigned PARTIAL_W = SIG_W + DIGIT_W;
  localparam int unsigned MULTIPLES = 3;
  localparam int unsigned PIECES = 3;
  localparam int unsigned PIECE_W = (SIG_W + PIECES - 1) / PIECES;
  localparam int unsigned COMPARE_W = 1 << $clog2(PARTIAL_W);

  // Compare in a tree of less and equal flags, pairing neighbours at each level
  function automatic logic less_than(input logic [PARTIAL_W-1:0] left,
                                     input logic [PARTIAL_W-1:0] right);
    logic [COMPARE_W-1:0] less;
    logic [COMPARE_W-1:0] equal;
    less  = ~COMPARE_W'(left) & COMPARE_W'(right);
    equal = ~(COMPARE_W'(left) ^ COMPARE_W'(right));
    for (int span = 1; span < COMPARE_W; span *= 2) begin
      for (int i = 0; i < COMPARE_W; i += 2 * span) begin
        less[i]  = less[i+span] || (equal[i+span] && less[i]);
        equal[i] = equal[i+span] && equal[i];
      end
    end
    return less[0];
  endfunction

  // Steps after issue
  localparam logic [STEP_W-1:0] STEP_IDLE = STEP_W'(0);
  localparam logic [STEP_W-1:0] STEP_NORMALIZE = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_FIRST_DIGIT = STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_LAST_DIGIT = STEP_W'(DIGITS + 1);
  localparam logic [STEP_W-1:0] STEP_ROUND = STEP_W'(FPE_LONG_LATENCY - 1);

  localparam int unsigned DENORM_MAX = QUOT_W;
  localparam int unsigned DENORM_W = $clog2(DENORM_MAX + 1);
  localparam logic signed [EXP_W-1:0] DENORM_FLOOR = -EXP_W'(DENORM_MAX - 1);

  // Step counter
  logic [STEP_W-1:0] step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= STEP_IDLE;
    end else if (step == STEP_IDLE) begin
      if (start) step <= STEP_NORMALIZE;
    end else if (step == STEP_ROUND) begin
      step <= STEP_IDLE;
    end else begin
      step <= step + 1'b1;
    end
  end

  assign busy = step != STEP_IDLE;
  assign done = step == STEP_ROUND;

  // Unpack and normalize at issue
  logic [BEXP_W-1:0] a_field;
  logic [BEXP_W-1:0] b_field;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [LZC_W-1:0] a_lead;
  logic [LZC_W-1:0] b_lead;
  logic quotient_sign;

  assign a_field = a[30:FIELD_W];
  assign b_field = b[30:FIELD_W];
  assign a_zero = a[30:0] == '0;
  assign b_zero = b[30:0] == '0;
  assign a_inf = a_field == EXP_ONES && a[FIELD_W-1:0] == '0;
  assign b_inf = b_field == EXP_ONES && b[FIELD_W-1:0] == '0;
  assign a_nan = a_field == EXP_ONES && a[FIELD_W-1:0] != '0;
  assign b_nan = b_field == EXP_ONES && b[FIELD_W-1:0] != '0;
  assign a_sig = {a_field != '0, a[FIELD_W-1:0]};
  assign b_sig = {b_field != '0, b[FIELD_W-1:0]};
  assign quotient_sign = a[31] ^ b[31];

  lv_fpe_lzc #(
      .WIDTH(SIG_W)
  ) u_lzc_a (
      .value(a_sig),
      .count(a_lead)
  );

  lv_fpe_lzc #(
      .WIDTH(SIG_W)
  ) u_lzc_b (
      .value(b_sig),
      .count(b_lead)
  );

  logic [SIG_W-1:0] in_a_sig;
  logic [SIG_W-1:0] in_b_sig;
  logic [LZC_W-1:0] in_a_lead;
  logic [LZC_W-1:0] in_b_lead;
  logic signed [EXP_W-1:0] in_exp_diff;
  logic in_sign;
  logic in_special;
  logic [31:0] in_special_value;

  always_ff @(posedge clk) begin
    if (start && !busy) begin
      in_a_sig <= a_sig << a_lead;
      in_b_sig <= b_sig << b_lead;
      in_a_lead <= a_lead;
      in_b_lead <= b_lead;
      in_exp_diff <= EXP_W'(a_field == '0 ? 8'd1 : a_field) - EXP_W'(b_field == '0 ? 8'd1 : b_field);
      in_sign <= quotient_sign;
      in_special <= a_nan || b_nan || a_inf || b_inf || a_zero || b_zero;
      if (a_nan || b_nan || (a_zero && b_zero) || (a_inf && b_inf)) begin
        in_special_value <= QNAN;
      end else if (a_inf || b_zero) begin
        in_special_value <= {quotient_sign, INF_MAGNITUDE};
      end else begin
        in_special_value <= {quotient_sign, 31'b0};
      end
    end
  end

  // Take the leading one of the quotient from the normalized significands
  logic [SIG_W-1:0] dividend;
  logic [SIG_W-1:0] divisor_norm;
  logic [SIG_W:0] first_rem;
  logic [SIG_W-1:0] second_rem;
  logic signed [EXP_W-1:0] norm_exp;

  assign dividend = in_a_sig;
  assign divisor_norm = in_b_sig;
  assign first_rem = {1'b0, dividend} - {1'b0, divisor_norm};
  assign second_rem = {dividend[SIG_W-2:0], 1'b0} - divisor_norm;
  assign norm_exp = in_exp_diff + EXP_BIAS - signed'(EXP_W'(in_a_lead)) + signed'(EXP_W'(in_b_lead));

  // Select each digit against one, two and three divisors. A quotient under one
  // takes its exponent step in the first digit cycle, off the compare path.
  logic [SIG_W-1:0] divisor;
  logic [PARTIAL_W-1:0] divisor3;
  logic [SIG_W-1:0] remainder;
  logic [QUOT_W-1:0] quotient;
  logic signed [EXP_W-1:0] quot_exp;
  logic below_one;
  logic [PARTIAL_W-1:0] partial;
  logic [MULTIPLES-1:0][PARTIAL_W-1:0] multiple;
  logic [MULTIPLES-1:0] short;
  logic [MULTIPLES-1:0][SIG_W-1:0] trial;
  logic [DIGIT_W-1:0] digit;
  logic [SIG_W-1:0] next_rem;

  assign partial = {remainder, {DIGIT_W{1'b0}}};
  assign multiple[0] = PARTIAL_W'(divisor);
  assign multiple[1] = PARTIAL_W'({divisor, 1'b0});
  assign multiple[2] = divisor3;

  // Compare the whole partial remainder, and subtract only its low bits, in
  // pieces that each take both borrows. The digit select then waits on a tree
  // of less and equal flags, and the remainder on one piece and its choices.
  for (genvar k = 0; k < MULTIPLES; k++) begin : g_trial
    logic [PIECES-1:0] borrow;

    assign short[k]  = less_than(partial, multiple[k]);
    assign borrow[0] = 1'b0;

    for (genvar j = 0; j < PIECES; j++) begin : g_piece
      localparam int unsigned LSB = j * PIECE_W;
      localparam int unsigned WIDTH = (j == PIECES - 1) ? SIG_W - LSB : PIECE_W;
      localparam int unsigned SUM_W = (j == PIECES - 1) ? WIDTH : WIDTH + 1;

      logic [SUM_W-1:0] plain;
      logic [SUM_W-1:0] borrowed;

      assign plain = SUM_W'(partial[LSB+:WIDTH]) - SUM_W'(multiple[k][LSB+:WIDTH]);
      assign borrowed = SUM_W'(partial[LSB+:WIDTH]) + ~SUM_W'(multiple[k][LSB+:WIDTH]);
      assign trial[k][LSB+:WIDTH] = borrow[j] ? borrowed[WIDTH-1:0] : plain[WIDTH-1:0];

      if (j < PIECES - 1) begin : g_borrow
        assign borrow[j+1] = borrow[j] ? borrowed[WIDTH] : plain[WIDTH];
      end
    end
  end

  always_comb begin
    if (!short[2]) begin
      digit = 2'd3;
      next_rem = trial[2];
    end else if (!short[1]) begin
      digit = 2'd2;
      next_rem = trial[1];
    end else if (!short[0]) begin
      digit = 2'd1;
      next_rem = trial[0];
    end else begin
      digit = 2'd0;
      next_rem = partial[SIG_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (step == STEP_NORMALIZE) begin
      divisor   <= divisor_norm;
      divisor3  <= {1'b0, divisor_norm, 1'b0} + {2'b0, divisor_norm};
      quotient  <= QUOT_W'(1);
      quot_exp  <= norm_exp;
      below_one <= first_rem[SIG_W];
      if (!first_rem[SIG_W]) begin
        remainder <= first_rem[SIG_W-1:0];
      end else begin
        remainder <= second_rem;
      end
    end else if (step >= STEP_FIRST_DIGIT && step <= STEP_LAST_DIGIT) begin
      remainder <= next_rem;
      quotient  <= {quotient[QUOT_W-DIGIT_W-1:0], digit};
      if (step == STEP_FIRST_DIGIT) quot_exp <= quot_exp - EXP_W'(below_one);
    end
  end

  // Shift a subnormal quotient right, keeping the lost bits as sticky. The
  // exponent is final after the first digit, so the shift is registered during
  // the digit steps and the last step only shifts.
  logic [DENORM_W-1:0] denorm_shift;
  logic [DENORM_W-1:0] denorm_shift_q;
  logic [2*QUOT_W-1:0] frame;
  logic [FIELD_W-1:0] fraction;
  logic round_bit;
  logic sticky;

  always_comb begin
    if (quot_exp > 0) begin
      denorm_shift = '0;
    end else if (quot_exp < DENORM_FLOOR) begin
      denorm_shift = DENORM_W'(DENORM_MAX);
    end else begin
      denorm_shift = DENORM_W'(EXP_W'(1) - quot_exp);
    end
  end

  always_ff @(posedge clk) begin
    denorm_shift_q <= denorm_shift;
  end

  assign frame = {quotient, {QUOT_W{1'b0}}} >> denorm_shift_q;
  assign fraction = frame[2*QUOT_W-2-:FIELD_W];
  assign round_bit = frame[2*QUOT_W-1-SIG_W];
  assign sticky = frame[2*QUOT_W-2-SIG_W:0] != '0 || remainder != '0;

  logic [FIELD_W-1:0] out_fraction;
  logic out_round_bit;
  logic out_sticky;
  logic [BEXP_W-1:0] out_exp_field;
  logic out_overflow;

  // Load the rounding inputs every cycle, so that they settle in the step
  // after the last digit. Under a step enable, synthesis shares the
  // denormalizing shifter with the one at issue, and the register file read
  // then runs through both.
  always_ff @(posedge clk) begin
    out_fraction <= fraction;
    out_round_bit <= round_bit;
    out_sticky <= sticky;
    out_exp_field <= (quot_exp > 0) ? quot_exp[BEXP_W-1:0] : '0;
    out_overflow <= quot_exp > EXP_MAX;
  end

  // Round to nearest even and pack
  logic round_up;
  logic [30:0] rounded;

  assign round_up = out_round_bit && (out_sticky || out_fraction[0]);
  assign rounded  = {out_exp_field, out_fraction} + 31'(round_up);

  always_comb begin
    if (in_special) begin
      result = in_special_value;
    end else if (out_overflow) begin
      result = {in_sign, INF_MAGNITUDE};
    end else begin
      result = {in_sign, rounded};
    end
  end

endmodule
