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
  localparam int unsigned SCALED_LOW_W = SCALED_W / 2;
  localparam int unsigned SCALED_HIGH_W = SCALED_W - SCALED_LOW_W;

  // Code span energy times 4L, from 16-bit limbs
  localparam int unsigned ENERGY_LIMB_W = 16;
  localparam int unsigned ENERGY_LIMBS = (ENERGY_W + ENERGY_LIMB_W - 1) / ENERGY_LIMB_W;
  localparam int unsigned LEN_PROD_W = CODE_LEN_W + ENERGY_LIMB_W;
  localparam int unsigned SPAN_W = ENERGY_W + CODE_LEN_W + 2;
  localparam int unsigned PAIR_W = 2 * ENERGY_LIMB_W + LEN_PROD_W;

  // Floor and gate ranges
  localparam int unsigned FLOOR_W = FLOOR_MANT_W + (1 << CELL_EXP_W) - 1;
  localparam int unsigned GATE_MAX = 31;
  localparam int unsigned SHIFTED_W = POWER_W + GATE_MAX;

  logic [SUM_LIMBS*SUM_LIMB_W-1:0] sum_padded;
  logic [ENERGY_LIMBS*ENERGY_LIMB_W-1:0] energy_padded;

  power_t value;
  logic [SUM_LIMBS-1:0][ALPHA_PROD_W-1:0] alpha_parts;
  logic [ENERGY_LIMBS-1:0][LEN_PROD_W-1:0] energy_parts;
  logic [FLOOR_W-1:0] floor_value;

  logic [SCALED_W-1:0] scaled_even;
  logic [SCALED_W-1:0] scaled_odd;
  logic [SCALED_LOW_W:0] scaled_low;
  logic [SCALED_W-1:ALPHA_FRAC] scaled;
  logic [PAIR_W-1:0] span_even;
  logic [PAIR_W-1:0] span_odd;
  logic [SPAN_W-1:0] span_energy;
  logic [SHIFTED_W-1:0] shifted_value;
  logic gate_off;

  logic floor_ok;
  logic gate_ok;
  logic alpha_ok;

  assign sum_padded = (SUM_LIMBS * SUM_LIMB_W)'(ref_sum);
  assign energy_padded = (ENERGY_LIMBS * ENERGY_LIMB_W)'(energy);

  // Expand the cell and form partial products
  always_ff @(posedge clk) begin
    value <= cell_value(level);
    floor_value <= FLOOR_W'(floor_mant) << floor_exp;
    for (int k = 0; k < SUM_LIMBS; k++) begin
      alpha_parts[k] <= ALPHA_PROD_W'(alpha) * ALPHA_PROD_W'(sum_padded[k*SUM_LIMB_W+:SUM_LIMB_W]);
    end
    for (int k = 0; k < ENERGY_LIMBS; k++) begin
      energy_parts[k] <=
          LEN_PROD_W'(code_len) * LEN_PROD_W'(energy_padded[k*ENERGY_LIMB_W+:ENERGY_LIMB_W]);
    end
  end

  // Interleave even and odd limbs so each pair needs one add
  assign scaled_even = {alpha_parts[4], alpha_parts[2], alpha_parts[0]};
  assign scaled_odd = SCALED_W'({alpha_parts[3], alpha_parts[1]}) << SUM_LIMB_W;
  assign span_even = PAIR_W'({energy_parts[2], ENERGY_LIMB_W'(0)}) << ENERGY_LIMB_W
      | PAIR_W'(energy_parts[0]);
  assign span_odd = PAIR_W'({energy_parts[3], ENERGY_LIMB_W'(0)}) << ENERGY_LIMB_W
      | PAIR_W'(energy_parts[1]);

  always_ff @(posedge clk) begin
    scaled_low <= (SCALED_LOW_W + 1)'(scaled_even[SCALED_LOW_W-1:0])
        + (SCALED_LOW_W + 1)'(scaled_odd[SCALED_LOW_W-1:0]);
    span_energy <= (SPAN_W'(span_even) + (SPAN_W'(span_odd) << ENERGY_LIMB_W)) << 2;
    shifted_value <= SHIFTED_W'(value) << gate_shift[$clog2(GATE_MAX+1)-1:0];
    gate_off <= gate_shift > GATE_SHIFT_W'(GATE_MAX);
    floor_ok <= FLOOR_W'(value) > floor_value;
  end

  // Finish the scaled sum and the gate
  always_ff @(posedge clk) begin
    scaled <= {
      SCALED_HIGH_W'(scaled_even[SCALED_W-1:SCALED_LOW_W])
          + SCALED_HIGH_W'(scaled_odd[SCALED_W-1:SCALED_LOW_W])
          + SCALED_HIGH_W'(scaled_low[SCALED_LOW_W]),
      scaled_low[SCALED_LOW_W-1:ALPHA_FRAC]
    };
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
