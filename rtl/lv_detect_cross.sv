// CFAR threshold, floor and energy gate

module lv_detect_cross (
    input logic clk,

    input lv_detect_pkg::cell_t level,
    input lv_detect_pkg::ref_sum_t ref_sum,
    input logic [lv_pkg::CODE_LEN_W-1:0] code_len,
    input logic [lv_pkg::ENERGY_W-1:0] energy,

    input logic [lv_pkg::ALPHA_W-1:0] alpha,
    input logic [lv_pkg::FLOOR_MANT_W-1:0] floor_mant,
    input logic [lv_pkg::CELL_EXP_W-1:0] floor_exp,
    input logic [lv_pkg::GATE_SHIFT_W-1:0] gate_shift,

    output logic crossed
);

  import lv_pkg::*;
  import lv_detect_pkg::*;

  // Reference sum times alpha, from 16-bit limbs
  localparam int unsigned SUM_LIMB_W = 16;
  localparam int unsigned SUM_LIMBS = (CFAR_SUM_W + SUM_LIMB_W - 1) / SUM_LIMB_W;
  localparam int unsigned ALPHA_PROD_W = ALPHA_W + SUM_LIMB_W;
  localparam int unsigned SCALED_W = 3 * ALPHA_PROD_W;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned HALVES = 2;
  localparam int unsigned QUARTER_W = SUM_LIMB_W / QUARTERS;
  localparam int unsigned QUARTER_PROD_W = ALPHA_W + QUARTER_W;
  localparam int unsigned HALF_LIMB_W = SUM_LIMB_W / HALVES;
  localparam int unsigned HALF_PROD_W = ALPHA_W + HALF_LIMB_W;
  localparam int unsigned CHUNK_W = 24;
  localparam int unsigned SCALED_CHUNKS = SCALED_W / CHUNK_W;

  // Code span energy times 4L, from 16-bit limbs
  localparam int unsigned ENERGY_LIMB_W = 16;
  localparam int unsigned ENERGY_LIMBS = (ENERGY_W + ENERGY_LIMB_W - 1) / ENERGY_LIMB_W;
  localparam int unsigned LEN_PROD_W = CODE_LEN_W + ENERGY_LIMB_W;
  localparam int unsigned SPAN_W = ENERGY_W + CODE_LEN_W + 2;
  localparam int unsigned PAIR_W = 2 * ENERGY_LIMB_W + LEN_PROD_W;
  localparam int unsigned SPAN_CHUNKS = (SPAN_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned SPAN_TOP_LSB = (SPAN_CHUNKS - 1) * CHUNK_W;
  localparam int unsigned WIDE_W = SCALED_W;

  // Floor and gate ranges
  localparam int unsigned FLOOR_W = FLOOR_MANT_W + (1 << CELL_EXP_W) - 1;
  localparam int unsigned GATE_MAX = 31;
  localparam int unsigned SHIFTED_W = POWER_W + GATE_MAX;

  ref_sum_t sum_copy;
  logic [CODE_LEN_W-1:0] code_len_copy;
  logic [ENERGY_W-1:0] energy_copy;
  logic [SUM_LIMBS*SUM_LIMB_W-1:0] sum_padded;
  logic [ENERGY_LIMBS*ENERGY_LIMB_W-1:0] energy_padded;

  power_t value;
  logic [SUM_LIMBS-1:0][QUARTERS-1:0][QUARTER_PROD_W-1:0] alpha_quarters;
  logic [SUM_LIMBS-1:0][HALVES-1:0][HALF_PROD_W-1:0] alpha_halves;
  logic [SUM_LIMBS-1:0][ALPHA_PROD_W-1:0] alpha_parts;
  logic [ENERGY_LIMBS-1:0][LEN_PROD_W-1:0] energy_parts;
  logic [FLOOR_W-1:0] floor_value;

  logic [SCALED_W-1:0] scaled_even;
  logic [SCALED_W-1:0] scaled_odd;
  logic [SCALED_CHUNKS-1:0] scaled_carry;
  logic [SCALED_CHUNKS-1:0][CHUNK_W:0] scaled_part;
  logic [SCALED_W-1:ALPHA_FRAC] scaled;
  logic [PAIR_W-1:0] span_even;
  logic [PAIR_W-1:0] span_odd;
  logic [SPAN_W-1:0] span_first;
  logic [SPAN_W-1:0] span_second;
  logic [SPAN_CHUNKS-1:0] span_carry;
  logic [SPAN_CHUNKS-1:0][CHUNK_W:0] span_part;
  logic [SPAN_W-1:0] span_energy;
  logic [SHIFTED_W-1:0] shifted_value;
  logic gate_off;

  logic floor_ok;
  logic gate_ok;
  logic alpha_ok;

  // Copy the operands of the products. The reference sum also feeds the
  // update's sum and the code length comes through a select by code, so the
  // products would otherwise start late.
  always_ff @(posedge clk) begin
    sum_copy <= ref_sum;
    code_len_copy <= code_len;
    energy_copy <= energy;
    value <= cell_value(level);
    floor_value <= FLOOR_W'(floor_mant) << floor_exp;
  end

  assign sum_padded = (SUM_LIMBS * SUM_LIMB_W)'(sum_copy);
  assign energy_padded = (ENERGY_LIMBS * ENERGY_LIMB_W)'(energy_copy);

  // One chunk of a word of up to four chunks
  function automatic logic [CHUNK_W-1:0] chunk_of(input logic [WIDE_W-1:0] word,
                                                  input int unsigned index);
    return CHUNK_W'(word >> (index * CHUNK_W));
  endfunction

  // Form partial products, alpha times each sum limb a quarter at a time
  always_ff @(posedge clk) begin
    for (int k = 0; k < SUM_LIMBS; k++) begin
      for (int q = 0; q < QUARTERS; q++) begin
        alpha_quarters[k][q] <= QUARTER_PROD_W'(alpha)
            * QUARTER_PROD_W'(sum_padded[k*SUM_LIMB_W+q*QUARTER_W+:QUARTER_W]);
      end
      for (int h = 0; h < HALVES; h++) begin
        alpha_halves[k][h] <= HALF_PROD_W'(alpha_quarters[k][2*h])
            + (HALF_PROD_W'(alpha_quarters[k][2*h+1]) << QUARTER_W);
      end
      alpha_parts[k] <= ALPHA_PROD_W'(alpha_halves[k][0])
          + (ALPHA_PROD_W'(alpha_halves[k][1]) << HALF_LIMB_W);
    end
    for (int k = 0; k < ENERGY_LIMBS; k++) begin
      energy_parts[k] <=
          LEN_PROD_W'(code_len_copy) * LEN_PROD_W'(energy_padded[k*ENERGY_LIMB_W+:ENERGY_LIMB_W]);
    end
    shifted_value <= SHIFTED_W'(value) << gate_shift[$clog2(GATE_MAX+1)-1:0];
    gate_off <= gate_shift > GATE_SHIFT_W'(GATE_MAX);
    floor_ok <= FLOOR_W'(value) > floor_value;
  end

  // Interleave even and odd limbs so each pair needs one add
  assign scaled_even = {alpha_parts[4], alpha_parts[2], alpha_parts[0]};
  assign scaled_odd = SCALED_W'({alpha_parts[3], alpha_parts[1]}) << SUM_LIMB_W;
  assign span_even = PAIR_W'({energy_parts[2], ENERGY_LIMB_W'(0)}) << ENERGY_LIMB_W
      | PAIR_W'(energy_parts[0]);
  assign span_odd = PAIR_W'({energy_parts[3], ENERGY_LIMB_W'(0)}) << ENERGY_LIMB_W
      | PAIR_W'(energy_parts[1]);
  assign span_first = SPAN_W'(span_even) << 2;
  assign span_second = SPAN_W'(span_odd) << (ENERGY_LIMB_W + 2);

  // Add the scaled sum and the span energy a chunk per cycle, lowest first
  always_comb begin
    scaled_carry[0] = 1'b0;
    for (int k = 1; k < SCALED_CHUNKS; k++) begin
      scaled_carry[k] = scaled_part[k-1][CHUNK_W];
    end
    span_carry[0] = 1'b0;
    for (int k = 1; k < SPAN_CHUNKS; k++) begin
      span_carry[k] = span_part[k-1][CHUNK_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < SCALED_CHUNKS; k++) begin
      scaled_part[k] <= (CHUNK_W + 1)'(chunk_of(scaled_even, k)) +
          (CHUNK_W + 1)'(chunk_of(scaled_odd, k)) + (CHUNK_W + 1)'(scaled_carry[k]);
    end
    for (int k = 0; k < SPAN_CHUNKS; k++) begin
      span_part[k] <= (CHUNK_W + 1)'(chunk_of(WIDE_W'(span_first), k)) +
          (CHUNK_W + 1)'(chunk_of(WIDE_W'(span_second), k)) + (CHUNK_W + 1)'(span_carry[k]);
    end
  end

  always_comb begin
    scaled[CHUNK_W-1:ALPHA_FRAC] = scaled_part[0][CHUNK_W-1:ALPHA_FRAC];
    for (int k = 1; k < SCALED_CHUNKS; k++) begin
      scaled[k*CHUNK_W+:CHUNK_W] = scaled_part[k][CHUNK_W-1:0];
    end
    for (int k = 0; k < SPAN_CHUNKS - 1; k++) begin
      span_energy[k*CHUNK_W+:CHUNK_W] = span_part[k][CHUNK_W-1:0];
    end
    span_energy[SPAN_W-1:SPAN_TOP_LSB] = span_part[SPAN_CHUNKS-1][SPAN_W-SPAN_TOP_LSB-1:0];
  end

  // Test the gate
  always_ff @(posedge clk) begin
    gate_ok <= gate_off || shifted_value[SHIFTED_W-1:SPAN_W] != '0
        || shifted_value[SPAN_W-1:0] >= span_energy;
  end

  // Compare with alpha times the sum over 4096
  always_ff @(posedge clk) begin
    alpha_ok <= scaled[SCALED_W-1:POWER_W+ALPHA_FRAC] == '0
        && value > scaled[POWER_W+ALPHA_FRAC-1:ALPHA_FRAC];
  end

  always_ff @(posedge clk) begin
    crossed <= alpha_ok && floor_ok && gate_ok;
  end

endmodule
