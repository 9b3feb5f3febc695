// Geometry banks and commit

module lv_regs_geom
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                               commit,
    input  logic [      N_CH-1:0][COORD_W-1:0] shadow_x,
    input  logic [      N_CH-1:0][COORD_W-1:0] shadow_y,
    input  logic [      N_CH-1:0][COORD_W-1:0] shadow_z,
    input  logic [   SPEED_W-1:0]              shadow_speed,
    input  logic [APERTURE_W-1:0]              shadow_aperture,
    input  logic [     BANKS-1:0]              extra_busy,
    output logic                               pending,
    output logic                               load,
    output logic                               target,

    lv_geom_if.regs geom
);

  // The window dividend A * 192000 needs 45 bits and the scale quotient 34, so 45 steps serve both.
  localparam int unsigned STEPS = 45;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned SAMPLE_RATE = 192000;
  localparam int unsigned SCALE_SHIFT = 25;
  localparam int unsigned SCALE_DIVISOR = 2 * SAMPLE_RATE;
  localparam int unsigned SCALE_REM_W = $clog2(SCALE_DIVISOR) + 1;
  localparam int unsigned PRODUCT_W = APERTURE_W + 9;
  localparam int unsigned WINDOW_REM_W = SPEED_W + 1;
  localparam logic [WIN_W-1:0] WINDOW_MAX = '1;

  typedef enum logic [2:0] {
    GEOM_IDLE,
    GEOM_PRODUCT,
    GEOM_LOAD,
    GEOM_DIVIDE,
    GEOM_FINISH
  } geom_state_e;

  geom_state_e state;
  logic requested;
  logic target_free;
  logic start;
  logic [STEP_W-1:0] step;

  logic [APERTURE_W-1:0] aperture;
  logic [SPEED_W-1:0] speed;
  logic [PRODUCT_W-1:0] product_high;
  logic [PRODUCT_W-1:0] product_low;

  logic [STEPS-1:0] window_quot;
  logic [WINDOW_REM_W-1:0] window_rem;
  logic [WINDOW_REM_W:0] window_trial;
  logic [STEPS-1:0] scale_quot;
  logic [SCALE_REM_W-1:0] scale_rem;
  logic [SCALE_REM_W:0] scale_trial;
  logic window_over;
  logic [WIN_W:0] window_ceil;
  logic [WIN_W-1:0] window_value;

  // Commit into the bank that is not current, once nothing holds it
  // A COMMIT that arrives while one is pending, computing included, is merged into it.
  assign target = !geom.current;
  assign target_free = !geom.assoc_busy[target] && !geom.solve_busy[target] && !extra_busy[target];
  assign start = (state == GEOM_IDLE) && requested && target_free;
  assign pending = requested || (state != GEOM_IDLE);
  assign load = start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= 1'b0;
    end else if (commit && !pending) begin
      requested <= 1'b1;
    end else if (start) begin
      requested <= 1'b0;
    end
  end

  // Sequence the commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= GEOM_IDLE;
      step  <= '0;
    end else begin
      unique case (state)
        GEOM_IDLE: begin
          if (start) begin
            state <= GEOM_PRODUCT;
          end
        end

        GEOM_PRODUCT: begin
          state <= GEOM_LOAD;
        end

        GEOM_LOAD: begin
          state <= GEOM_DIVIDE;
          step  <= '0;
        end

        GEOM_DIVIDE: begin
          step <= step + 1'b1;
          if (step == STEP_W'(STEPS - 1)) begin
            state <= GEOM_FINISH;
          end
        end

        GEOM_FINISH: begin
          state <= GEOM_IDLE;
        end

        default: begin
          state <= GEOM_IDLE;
        end
      endcase
    end
  end

  // Copy the shadow registers into the bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom.x <= '0;
      geom.y <= '0;
      geom.z <= '0;
    end else if (start) begin
      geom.x[target] <= shadow_x;
      geom.y[target] <= shadow_y;
      geom.z[target] <= shadow_z;
    end
  end

  // Form A * 375 from shifted copies, split over two cycles
  always_ff @(posedge clk) begin
    if (start) begin
      aperture <= shadow_aperture;
      speed <= shadow_speed;
    end

    if (state == GEOM_PRODUCT) begin
      product_high <= (PRODUCT_W'(aperture) << 8) + (PRODUCT_W'(aperture) << 7);
      product_low  <= (PRODUCT_W'(aperture) << 3) + PRODUCT_W'(aperture);
    end
  end

  // Restoring division, one quotient bit of each value per cycle
  // The quotient registers start with the dividends and shift the quotient bits in from the bottom.
  assign window_trial = {window_rem, window_quot[STEPS-1]} - (WINDOW_REM_W + 1)'(speed);
  assign scale_trial  = {scale_rem, scale_quot[STEPS-1]} - (SCALE_REM_W + 1)'(SCALE_DIVISOR);

  always_ff @(posedge clk) begin
    if (state == GEOM_LOAD) begin
      window_rem  <= '0;
      window_quot <= STEPS'(product_high - product_low) << 9;
      scale_rem   <= SCALE_REM_W'({speed, SCALE_SHIFT'(SAMPLE_RATE)} >> STEPS);
      scale_quot  <= STEPS'({speed, SCALE_SHIFT'(SAMPLE_RATE)});
    end else if (state == GEOM_DIVIDE) begin
      if (window_trial[WINDOW_REM_W]) begin
        window_rem  <= {window_rem[WINDOW_REM_W-2:0], window_quot[STEPS-1]};
        window_quot <= {window_quot[STEPS-2:0], 1'b0};
      end else begin
        window_rem  <= window_trial[WINDOW_REM_W-1:0];
        window_quot <= {window_quot[STEPS-2:0], 1'b1};
      end

      if (scale_trial[SCALE_REM_W]) begin
        scale_rem  <= {scale_rem[SCALE_REM_W-2:0], scale_quot[STEPS-1]};
        scale_quot <= {scale_quot[STEPS-2:0], 1'b0};
      end else begin
        scale_rem  <= scale_trial[SCALE_REM_W-1:0];
        scale_quot <= {scale_quot[STEPS-2:0], 1'b1};
      end
    end
  end

  // Round the window up and saturate it
  // A zero speed is caught separately because the remainder is no longer bounded by the divisor.
  assign window_ceil  = (WIN_W + 1)'(window_quot[WIN_W-1:0]) + (WIN_W + 1)'(window_rem != '0);
  assign window_over  = (speed == '0) || (window_quot[STEPS-1:WIN_W] != '0) || window_ceil[WIN_W];
  assign window_value = window_over ? WINDOW_MAX : window_ceil[WIN_W-1:0];

  // Publish the bank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom.window  <= '0;
      geom.scale   <= '0;
      geom.current <= 1'b0;
    end else if (state == GEOM_FINISH) begin
      geom.window[target] <= window_value;
      geom.scale[target] <= SCALE_W'(scale_quot);
      geom.current <= target;
    end
  end

endmodule
