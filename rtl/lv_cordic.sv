// Vectoring CORDIC phase

module lv_cordic (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic signed [lv_pkg::ACC_W-1:0] in_i,
    input logic signed [lv_pkg::ACC_W-1:0] in_q,

    output logic out_valid,
    output lv_pkg::turn_t out_phase
);

  import lv_pkg::*;

  `include "lv_cordic_table.svh"

  // Normalizing shift
  localparam int unsigned MAG_W = ACC_W - 1;
  localparam int unsigned SHIFT_W = $clog2(MAG_W + 1);
  localparam int unsigned FINE_W = 3;
  localparam int unsigned COARSE_STEP = 1 << FINE_W;

  // Rotation widths
  localparam int unsigned IN_W = 24;
  localparam int unsigned XY_W = IN_W + 2;
  localparam int unsigned DROP_W = ACC_W - IN_W;

  // Stages: count, coarse shift, fine shift, pre-rotation, rotations, output
  localparam int unsigned FRONT_STAGES = 4;
  localparam int unsigned LATENCY = FRONT_STAGES + CORDIC_STEPS + 1;

  localparam logic [CORDIC_ANGLE_W-1:0] ROUND_BIAS = CORDIC_ANGLE_W'(1) << (CORDIC_ANGLE_W - TURN_W - 1);
  localparam logic [CORDIC_ANGLE_W-1:0] HALF_TURN = CORDIC_ANGLE_W'(1) << (CORDIC_ANGLE_W - 1);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [IN_W-1:0] in_t;
  typedef logic signed [XY_W-1:0] xy_t;
  typedef logic [CORDIC_ANGLE_W-1:0] angle_t;

  logic [LATENCY-1:0] valid_pipe;
  logic [LATENCY-2:0] zero_pipe;

  // Stage 1
  logic [MAG_W-1:0] folded;
  logic [SHIFT_W-1:0] lead;
  acc_t count_i;
  acc_t count_q;
  logic [SHIFT_W-1:0] count;

  // Stage 2
  acc_t coarse_i;
  acc_t coarse_q;
  logic [FINE_W-1:0] fine;

  // Stage 3
  in_t norm_x;
  in_t norm_y;

  // Rotation registers, entry 0 from the pre-rotation
  xy_t x[CORDIC_STEPS+1];
  xy_t y[CORDIC_STEPS+1];
  angle_t z[CORDIC_STEPS+1];

  // Track valid and the zero vector
  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    zero_pipe <= {zero_pipe[LATENCY-3:0], in_i == '0 && in_q == '0};
  end

  // Fold each part onto its magnitude, less one where negative, and count leading zeros
  assign folded = MAG_W'(in_i ^ {ACC_W{in_i[ACC_W-1]}}) | MAG_W'(in_q ^ {ACC_W{in_q[ACC_W-1]}});

  always_comb begin
    lead = SHIFT_W'(MAG_W);
    for (int k = 0; k < MAG_W; k++) begin
      if (folded[k]) lead = SHIFT_W'(MAG_W - 1 - k);
    end
  end

  always_ff @(posedge clk) begin
    count_i <= in_i;
    count_q <= in_q;
    count   <= lead;
  end

  // Shift by whole bytes
  always_ff @(posedge clk) begin
    coarse_i <= count_i <<< (COARSE_STEP * count[SHIFT_W-1:FINE_W]);
    coarse_q <= count_q <<< (COARSE_STEP * count[SHIFT_W-1:FINE_W]);
    fine <= count[FINE_W-1:0];
  end

  // Shift by the remainder and keep the top bits
  always_ff @(posedge clk) begin
    norm_x <= in_t'((coarse_i <<< fine) >>> DROP_W);
    norm_y <= in_t'((coarse_q <<< fine) >>> DROP_W);
  end

  // Turn the left half-plane by half a turn, then rotate toward the positive x axis
  always_ff @(posedge clk) begin
    if (norm_x < 0) begin
      x[0] <= -xy_t'(norm_x);
      y[0] <= -xy_t'(norm_y);
      z[0] <= ROUND_BIAS + HALF_TURN;
    end else begin
      x[0] <= xy_t'(norm_x);
      y[0] <= xy_t'(norm_y);
      z[0] <= ROUND_BIAS;
    end

    for (int i = 0; i < CORDIC_STEPS; i++) begin
      if (y[i] < 0) begin
        x[i+1] <= x[i] - (y[i] >>> i);
        y[i+1] <= y[i] + (x[i] >>> i);
        z[i+1] <= z[i] - CORDIC_ATAN[i];
      end else begin
        x[i+1] <= x[i] + (y[i] >>> i);
        y[i+1] <= y[i] - (x[i] >>> i);
        z[i+1] <= z[i] + CORDIC_ATAN[i];
      end
    end
  end

  // Hold the phase between results
  always_ff @(posedge clk) begin
    if (valid_pipe[LATENCY-2]) begin
      out_phase <= zero_pipe[LATENCY-2] ? '0 : z[CORDIC_STEPS][CORDIC_ANGLE_W-1-:TURN_W];
    end
  end

  assign out_valid = valid_pipe[LATENCY-1];

endmodule
