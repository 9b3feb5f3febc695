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

  logic [STEP_W-1:0] steps_left;
  logic [DIV_W-2:0] remainder;
  logic [DIV_W-1:0] divisor;
  logic [QUOTIENT_W-1:0] low_bits;
  logic [QUOTIENT_W-1:0] quotient;
  logic negative;
  logic busy;

  logic [DIV_W-1:0] shifted;
  logic [DIV_W:0] trial;
  logic fits;
  delta_t bias;
  delta_t corrected;

  assign busy = steps_left != '0;

  // Bring down one numerator bit and try the divisor
  assign shifted = {remainder, low_bits[QUOTIENT_W-1]};
  assign trial = {1'b0, shifted} - {1'b0, divisor};
  assign fits = !trial[DIV_W];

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
      remainder <= fits ? trial[DIV_W-2:0] : shifted[DIV_W-2:0];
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
