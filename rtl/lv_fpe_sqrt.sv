// Radix-4 square root

module lv_fpe_sqrt (
    input logic clk,
    input logic rst_n,

    input logic        start,
    input logic [31:0] a,

    output logic        busy,
    output logic        done,
    output logic [31:0] result
);

  import lv_pkg::*;
  import lv_fp32_pkg::*;

  localparam int unsigned LZC_W = $clog2(SIG_W + 1);
  localparam int unsigned STEP_W = $clog2(FPE_LONG_LATENCY);

  // Two root bits per step after the leading one give the fraction and the
  // round bit. Each step takes four radicand bits.
  localparam int unsigned DIGIT_W = 2;
  localparam int unsigned DIGITS = SIG_W / DIGIT_W;
  localparam int unsigned ROOT_W = 1 + DIGIT_W * DIGITS;
  localparam int unsigned PAIR_W = 2 * DIGIT_W;
  localparam int unsigned RAD_W = PAIR_W * DIGITS;
  localparam int unsigned REM_W = ROOT_W + 2;
  localparam int unsigned PARTIAL_W = REM_W + PAIR_W;
  localparam int unsigned PIECES = 3;
  localparam int unsigned PIECE_W = (REM_W + PIECES - 1) / PIECES;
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
  localparam logic [STEP_W-1:0] STEP_ALIGN = STEP_W'(DIGITS + 2);
  localparam logic [STEP_W-1:0] STEP_ROUND = STEP_W'(FPE_LONG_LATENCY - 1);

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

  // Unpack at issue
  logic [BEXP_W-1:0] a_field;
  logic a_zero;
  logic a_inf;
  logic a_nan;
  logic [SIG_W-1:0] a_sig;
  logic [LZC_W-1:0] a_lead;

  assign a_field = a[30:FIELD_W];
  assign a_zero  = a[30:0] == '0;
  assign a_inf   = a_field == EXP_ONES && a[FIELD_W-1:0] == '0;
  assign a_nan   = a_field == EXP_ONES && a[FIELD_W-1:0] != '0;
  assign a_sig   = {a_field != '0, a[FIELD_W-1:0]};

  lv_fpe_lzc #(
      .WIDTH(SIG_W)
  ) u_lzc (
      .value(a_sig),
      .count(a_lead)
  );

  logic [SIG_W-1:0] in_sig;
  logic [LZC_W-1:0] in_lead;
  logic signed [EXP_W-1:0] in_exp;
  logic in_special;
  logic [31:0] in_special_value;

  always_ff @(posedge clk) begin
    if (start && !busy) begin
      in_sig <= a_sig;
      in_lead <= a_lead;
      in_exp <= EXP_W'(a_field == '0 ? 8'd1 : a_field);
      in_special <= a_nan || a_inf || a_zero || a[31];
      if (a_nan || (a[31] && !a_zero)) begin
        in_special_value <= QNAN;
      end else begin
        in_special_value <= a;
      end
    end
  end

  // Normalize, and double the radicand when the exponent is odd
  logic [SIG_W-1:0] norm_sig;
  logic signed [EXP_W-1:0] norm_exp;
  logic odd_exp;
  logic [RAD_W+1:0] radicand;
  logic [BEXP_W-1:0] half_exp;

  assign norm_sig = in_sig << in_lead;
  assign norm_exp = in_exp - signed'(EXP_W'(in_lead));

  // The biased exponent is even exactly when the true exponent is odd
  assign odd_exp = !norm_exp[0];
  assign radicand = odd_exp ? {norm_sig, {(RAD_W + 2 - SIG_W) {1'b0}}}
      : {1'b0, norm_sig, {(RAD_W + 1 - SIG_W) {1'b0}}};
  assign half_exp = BEXP_W'((norm_exp + EXP_BIAS) >>> 1);

  localparam int unsigned OFFSETS = 3;

  // Select each digit against 8kQ + k*k for k = 1, 2, 3. Three times the root
  // is kept as 3Q, 3Q + 1 and 3Q + 2, so that each step only chooses the next
  // three values and no adder sits behind the digit select.
  logic [ROOT_W-1:0] root;
  logic [OFFSETS-1:0][ROOT_W+1:0] triple;
  logic [REM_W-1:0] remainder;
  logic [RAD_W-1:0] rest;
  logic [BEXP_W-1:0] root_exp;
  logic [PARTIAL_W-1:0] partial;
  logic [OFFSETS-1:0][PARTIAL_W-1:0] offset;
  logic [OFFSETS-1:0] short;
  logic [OFFSETS-1:0][REM_W-1:0] trial;
  logic [DIGIT_W-1:0] digit;
  logic [REM_W-1:0] next_rem;
  logic [OFFSETS-1:0][ROOT_W+1:0] next_triple;

  assign partial   = {remainder, rest[RAD_W-1-:PAIR_W]};
  assign offset[0] = PARTIAL_W'({root, 3'b001});
  assign offset[1] = PARTIAL_W'({root, 4'b0100});
  assign offset[2] = PARTIAL_W'({triple[1], 3'b001});

  // Compare the whole partial remainder, and subtract only its low bits, in
  // pieces that each take both borrows. The digit select then waits on a tree
  // of less and equal flags, and the remainder on one piece and its choices.
  for (genvar k = 0; k < OFFSETS; k++) begin : g_trial
    logic [PIECES-1:0] borrow;

    assign short[k]  = less_than(partial, offset[k]);
    assign borrow[0] = 1'b0;

    for (genvar j = 0; j < PIECES; j++) begin : g_piece
      localparam int unsigned LSB = j * PIECE_W;
      localparam int unsigned WIDTH = (j == PIECES - 1) ? REM_W - LSB : PIECE_W;
      localparam int unsigned SUM_W = (j == PIECES - 1) ? WIDTH : WIDTH + 1;

      logic [SUM_W-1:0] plain;
      logic [SUM_W-1:0] borrowed;

      assign plain = SUM_W'(partial[LSB+:WIDTH]) - SUM_W'(offset[k][LSB+:WIDTH]);
      assign borrowed = SUM_W'(partial[LSB+:WIDTH]) + ~SUM_W'(offset[k][LSB+:WIDTH]);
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
      next_triple[0] = {triple[2][ROOT_W-1:0], 2'd1};
      next_triple[1] = {triple[2][ROOT_W-1:0], 2'd2};
      next_triple[2] = {triple[2][ROOT_W-1:0], 2'd3};
    end else if (!short[1]) begin
      digit = 2'd2;
      next_rem = trial[1];
      next_triple[0] = {triple[1][ROOT_W-1:0], 2'd2};
      next_triple[1] = {triple[1][ROOT_W-1:0], 2'd3};
      next_triple[2] = {triple[2][ROOT_W-1:0], 2'd0};
    end else if (!short[0]) begin
      digit = 2'd1;
      next_rem = trial[0];
      next_triple[0] = {triple[0][ROOT_W-1:0], 2'd3};
      next_triple[1] = {triple[1][ROOT_W-1:0], 2'd0};
      next_triple[2] = {triple[1][ROOT_W-1:0], 2'd1};
    end else begin
      digit = 2'd0;
      next_rem = partial[REM_W-1:0];
      next_triple[0] = {triple[0][ROOT_W-1:0], 2'd0};
      next_triple[1] = {triple[0][ROOT_W-1:0], 2'd1};
      next_triple[2] = {triple[0][ROOT_W-1:0], 2'd2};
    end
  end

  always_ff @(posedge clk) begin
    if (step == STEP_NORMALIZE) begin
      root <= ROOT_W'(1);
      triple[0] <= (ROOT_W + 2)'(3);
      triple[1] <= (ROOT_W + 2)'(4);
      triple[2] <= (ROOT_W + 2)'(5);
      remainder <= REM_W'(radicand[RAD_W+1:RAD_W] - 2'd1);
      rest <= radicand[RAD_W-1:0];
      root_exp <= half_exp;
    end else if (step >= STEP_FIRST_DIGIT && step <= STEP_LAST_DIGIT) begin
      root <= {root[ROOT_W-DIGIT_W-1:0], digit};
      triple <= next_triple;
      remainder <= next_rem;
      rest <= {rest[RAD_W-PAIR_W-1:0], {PAIR_W{1'b0}}};
    end
  end

  // The root lies in [1, 2) and never underflows or overflows
  logic [FIELD_W-1:0] out_fraction;
  logic out_round_bit;
  logic out_sticky;
  logic [BEXP_W-1:0] out_exp_field;

  always_ff @(posedge clk) begin
    if (step == STEP_ALIGN) begin
      out_fraction <= root[FIELD_W:1];
      out_round_bit <= root[0];
      out_sticky <= remainder != '0;
      out_exp_field <= root_exp;
    end
  end

  // Round to nearest even and pack
  logic round_up;
  logic [30:0] rounded;

  assign round_up = out_round_bit && (out_sticky || out_fraction[0]);
  assign rounded  = {out_exp_field, out_fraction} + 31'(round_up);

  always_comb begin
    if (in_special) begin
      result = in_special_value;
    end else begin
      result = {1'b0, rounded};
    end
  end

endmodule
