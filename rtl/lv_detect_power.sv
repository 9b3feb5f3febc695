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
  localparam int unsigned LIMBS = 3;
  localparam int unsigned PIECE_W = 4;
  localparam int unsigned PIECES = LIMB_W / PIECE_W;
  localparam int unsigned PIECE_PROD_W = LIMB_W + PIECE_W;
  localparam int unsigned PROD_W = 2 * LIMB_W;
  localparam int unsigned PARTS = 2;
  localparam int unsigned PRODUCTS = 6;
  localparam int unsigned TERMS = 4 * PARTS;
  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned CHUNKS = (POWER_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned CHUNK_SUM_W = CHUNK_W + $clog2(TERMS);
  localparam int unsigned CARRY_W = CHUNK_SUM_W - CHUNK_W;
  localparam int unsigned TOP_CHUNK_LSB = (CHUNKS - 1) * CHUNK_W;
  localparam int unsigned BITLEN_W = $clog2(POWER_W + 1);

  // Limb pairs of the three squares and the three cross products
  localparam int unsigned LEFT_LIMB[PRODUCTS] = '{0, 1, 2, 0, 0, 1};
  localparam int unsigned RIGHT_LIMB[PRODUCTS] = '{0, 1, 2, 1, 2, 2};
  localparam int unsigned SQUARE_0 = 0;
  localparam int unsigned SQUARE_1 = 1;
  localparam int unsigned SQUARE_2 = 2;
  localparam int unsigned CROSS_01 = 3;
  localparam int unsigned CROSS_02 = 4;
  localparam int unsigned CROSS_12 = 5;

  typedef logic [LIMB_W-1:0] limb_t;
  typedef logic [PIECE_PROD_W-1:0] piece_prod_t;
  typedef logic [PROD_W-1:0] prod_t;

  logic [PARTS-1:0][ACC_W-1:0] magnitude;
  limb_t [PARTS-1:0][LIMBS-1:0] limbs;
  piece_prod_t [PARTS-1:0][PRODUCTS-1:0][PIECES-1:0] pieces;
  prod_t [PARTS-1:0][PRODUCTS-1:0] products;
  power_t [TERMS-1:0] terms;
  logic [CHUNKS*CHUNK_W-1:0] padded_terms[TERMS];
  logic [CHUNKS-1:0][CARRY_W-1:0] chunk_carry;
  logic [CHUNKS-1:0][CHUNK_SUM_W-1:0] chunk_next;
  logic [CHUNKS-1:0][CHUNK_SUM_W-1:0] chunk_sum;
  power_t power;
  logic [BITLEN_W-1:0] bitlen;
  logic [CELL_EXP_W-1:0] exponent;

  // Take magnitudes
  always_ff @(posedge clk) begin
    magnitude[0] <= ci[ACC_W-1] ? ACC_W'(-ci) : ACC_W'(ci);
    magnitude[1] <= cq[ACC_W-1] ? ACC_W'(-cq) : ACC_W'(cq);
  end

  // Multiply 12-bit limbs by 4-bit pieces of the right limb, and add the
  // pieces a cycle later. Each magnitude bit drives many products, so the
  // products themselves are kept short.
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    for (genvar l = 0; l < LIMBS; l++) begin : g_limb
      assign limbs[p][l] = LIMB_W'(magnitude[p] >> (l * LIMB_W));
    end

    for (genvar m = 0; m < PRODUCTS; m++) begin : g_product
      limb_t left;
      limb_t right;
      prod_t sum;

      assign left  = limbs[p][LEFT_LIMB[m]];
      assign right = limbs[p][RIGHT_LIMB[m]];

      always_ff @(posedge clk) begin
        for (int q = 0; q < PIECES; q++) begin
          pieces[p][m][q] <= PIECE_PROD_W'(left) * PIECE_PROD_W'(right[q*PIECE_W+:PIECE_W]);
        end
      end

      always_comb begin
        sum = '0;
        for (int q = 0; q < PIECES; q++) begin
          sum = sum + (PROD_W'(pieces[p][m][q]) << (q * PIECE_W));
        end
      end

      always_ff @(posedge clk) begin
        products[p][m] <= sum;
      end
    end

    // Place partial products, doubling the cross terms
    assign terms[4*p] = power_t'({
      products[p][SQUARE_2], products[p][SQUARE_1], products[p][SQUARE_0]
    });
    assign terms[4*p+1] = power_t'(products[p][CROSS_01]) << (LIMB_W + 1);
    assign terms[4*p+2] = power_t'(products[p][CROSS_02]) << (2 * LIMB_W + 1);
    assign terms[4*p+3] = power_t'(products[p][CROSS_12]) << (3 * LIMB_W + 1);
  end

  // Add the terms a chunk per cycle, lowest first
  always_comb begin
    for (int t = 0; t < TERMS; t++) begin
      padded_terms[t] = (CHUNKS * CHUNK_W)'(terms[t]);
    end
    chunk_carry[0] = '0;
    for (int k = 1; k < CHUNKS; k++) begin
      chunk_carry[k] = chunk_sum[k-1][CHUNK_SUM_W-1:CHUNK_W];
    end
  end

  always_comb begin
    for (int k = 0; k < CHUNKS; k++) begin
      chunk_next[k] = CHUNK_SUM_W'(chunk_carry[k]);
      for (int t = 0; t < TERMS; t++) begin
        chunk_next[k] = chunk_next[k] + CHUNK_SUM_W'(padded_terms[t][k*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  always_ff @(posedge clk) begin
    chunk_sum <= chunk_next;
  end

  always_comb begin
    for (int k = 0; k < CHUNKS - 1; k++) begin
      power[k*CHUNK_W+:CHUNK_W] = chunk_sum[k][CHUNK_W-1:0];
    end
    power[POWER_W-1:TOP_CHUNK_LSB] = chunk_sum[CHUNKS-1][POWER_W-TOP_CHUNK_LSB-1:0];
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
