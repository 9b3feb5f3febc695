// Detector power and cell encoding

module lv_detect_power (
    input logic clk,

    input logic signed [lv_pkg::ACC_W-1:0] ci,
    input logic signed [lv_pkg::ACC_W-1:0] cq,

    output lv_detect_pkg::cell_t level
);

  import lv_pkg::*;
  import lv_detect_pkg::*;

  localparam int unsigned LIMB_W = 12;
  localparam int unsigned PROD_W = 2 * LIMB_W;
  localparam int unsigned PARTS = 2;
  localparam int unsigned TERMS = 4 * PARTS;
  localparam int unsigned LOW_W = POWER_W / 2;
  localparam int unsigned HIGH_W = POWER_W - LOW_W;
  localparam int unsigned LOW_SUM_W = LOW_W + $clog2(TERMS);
  localparam int unsigned BITLEN_W = $clog2(POWER_W + 1);

  typedef logic [LIMB_W-1:0] limb_t;
  typedef logic [PROD_W-1:0] prod_t;

  typedef struct packed {
    prod_t square_0;
    prod_t square_1;
    prod_t square_2;
    prod_t cross_01;
    prod_t cross_02;
    prod_t cross_12;
  } square_parts_t;

  logic [PARTS-1:0][ACC_W-1:0] magnitude;
  square_parts_t [PARTS-1:0] parts;
  power_t [TERMS-1:0] terms;
  logic [LOW_SUM_W-1:0] low_sum_next;
  logic [LOW_SUM_W-1:0] low_sum;
  logic [HIGH_W-1:0] high_sum;
  power_t power;
  logic [BITLEN_W-1:0] bitlen;
  logic [CELL_EXP_W-1:0] exponent;

  // Take magnitudes
  always_ff @(posedge clk) begin
    magnitude[0] <= ci[ACC_W-1] ? ACC_W'(-ci) : ACC_W'(ci);
    magnitude[1] <= cq[ACC_W-1] ? ACC_W'(-cq) : ACC_W'(cq);
  end

  // Multiply 12-bit limbs
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    limb_t limb_0;
    limb_t limb_1;
    limb_t limb_2;

    assign limb_0 = magnitude[p][LIMB_W-1:0];
    assign limb_1 = magnitude[p][2*LIMB_W-1:LIMB_W];
    assign limb_2 = LIMB_W'(magnitude[p][ACC_W-1:2*LIMB_W]);

    always_ff @(posedge clk) begin
      parts[p].square_0 <= PROD_W'(limb_0) * PROD_W'(limb_0);
      parts[p].square_1 <= PROD_W'(limb_1) * PROD_W'(limb_1);
      parts[p].square_2 <= PROD_W'(limb_2) * PROD_W'(limb_2);
      parts[p].cross_01 <= PROD_W'(limb_0) * PROD_W'(limb_1);
      parts[p].cross_02 <= PROD_W'(limb_0) * PROD_W'(limb_2);
      parts[p].cross_12 <= PROD_W'(limb_1) * PROD_W'(limb_2);
    end

    // Place partial products, doubling the cross terms
    assign terms[4*p]   = power_t'({parts[p].square_2, parts[p].square_1, parts[p].square_0});
    assign terms[4*p+1] = power_t'(parts[p].cross_01) << (LIMB_W + 1);
    assign terms[4*p+2] = power_t'(parts[p].cross_02) << (2 * LIMB_W + 1);
    assign terms[4*p+3] = power_t'(parts[p].cross_12) << (3 * LIMB_W + 1);
  end

  // Add the low halves, then the high halves with their carry
  always_comb begin
    low_sum_next = '0;
    for (int t = 0; t < TERMS; t++) begin
      low_sum_next = low_sum_next + LOW_SUM_W'(terms[t][LOW_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    low_sum <= low_sum_next;
  end

  always_comb begin
    high_sum = HIGH_W'(low_sum[LOW_SUM_W-1:LOW_W]);
    for (int t = 0; t < TERMS; t++) begin
      high_sum = high_sum + terms[t][POWER_W-1:LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    power <= {high_sum, low_sum[LOW_W-1:0]};
  end

  // Find the leading one
  always_comb begin
    bitlen = '0;
    for (int k = 0; k < POWER_W; k++) begin
      if (power[k]) bitlen = BITLEN_W'(k + 1);
    end
  end

  always_ff @(posedge clk) begin
    exponent <= (bitlen > BITLEN_W'(CELL_MANT_W)) ? CELL_EXP_W'(bitlen - BITLEN_W'(CELL_MANT_W)) : '0;
  end

  // Keep 33 mantissa bits
  always_ff @(posedge clk) begin
    level <= {exponent, CELL_MANT_W'(power >> exponent)};
  end

endmodule
