// Interpolation divider and bias correction

module lv_detect_divider (
    input logic clk,
    input logic rst_n,

    input  logic                         start,
    input  lv_detect_pkg::div_operands_t operands,
    output lv_detect_pkg::delta_t        delta
);

  import lv_pkg::*;
  import lv_detect_pkg::*;

  `include "lv_detect_bias.svh"

  localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1);
  localparam int unsigned PIECES = 4;
  localparam int unsigned PIECE_W = (DIV_W - 1 + PIECES - 1) / PIECES;
  localparam int unsigned COMPARE_W = 1 << $clog2(DIV_W);

  logic [STEP_W-1:0] steps_left;
  logic [DIV_W-2:0] remainder;
  logic [DIV_W-1:0] divisor;
  logic [QUOTIENT_W-1:0] low_bits;
  logic [QUOTIENT_W-1:0] quotient;
  logic negative;
  logic busy;

  logic [DIV_W-1:0] shifted;
  logic [DIV_W-2:0] trial;
  logic fits;
  delta_t bias;
  delta_t corrected;

  assign busy = steps_left != '0;

  // Compare in a tree of less and equal flags, pairing neighbours at each level
  function automatic logic less_than(input logic [DIV_W-1:0] left, input logic [DIV_W-1:0] right);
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

  // Bring down one numerator bit and try the divisor
  assign shifted = {remainder, low_bits[QUOTIENT_W-1]};

  // Compare the whole value, and subtract only the remainder bits, in pieces
  // that each take both borrows. The remainder select then waits on a tree of
  // less and equal flags, and the difference on one piece and its choices.
  logic [PIECES-1:0] borrow;

  assign fits = !less_than(shifted, divisor);
  assign borrow[0] = 1'b0;

  for (genvar j = 0; j < PIECES; j++) begin : g_piece
    localparam int unsigned LSB = j * PIECE_W;
    localparam int unsigned WIDTH = (j == PIECES - 1) ? DIV_W - 1 - LSB : PIECE_W;
    localparam int unsigned SUM_W = (j == PIECES - 1) ? WIDTH : WIDTH + 1;

    logic [SUM_W-1:0] plain;
    logic [SUM_W-1:0] borrowed;

    assign plain = SUM_W'(shifted[LSB+:WIDTH]) - SUM_W'(divisor[LSB+:WIDTH]);
    assign borrowed = SUM_W'(shifted[LSB+:WIDTH]) + ~SUM_W'(divisor[LSB+:WIDTH]);
    assign trial[LSB+:WIDTH] = borrow[j] ? borrowed[WIDTH-1:0] : plain[WIDTH-1:0];

    if (j < PIECES - 1) begin : g_borrow
      assign borrow[j+1] = borrow[j] ? borrowed[WIDTH] : plain[WIDTH];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      steps_left <= '0;
    end else if (start) begin
      steps_left <= STEP_W'(QUOTIENT_W);
    end else if (busy) begin
      steps_left <= steps_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= operands.remainder;
      divisor   <= operands.divisor;
      low_bits  <= operands.low_bits;
      negative  <= operands.negative;
      quotient  <= '0;
    end else if (busy) begin
      remainder <= fits ? trial : shifted[DIV_W-2:0];
      low_bits  <= low_bits << 1;
      quotient  <= {quotient[QUOTIENT_W-2:0], fits};
    end
  end

  // Remove the parabola bias, then apply the sign of the numerator
  always_ff @(posedge clk) begin
    bias <= detect_bias(BIAS_ADDR_W'(quotient >> BIAS_SHIFT));
  end

  assign corrected = DELTA_W'(quotient) - bias;

  always_ff @(posedge clk) begin
    if (quotient == '0) delta <= '0;
    else delta <= negative ? -corrected : corrected;
  end

endmodule
