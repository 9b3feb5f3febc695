// Solver latency proof

module lv_latency_proof
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic jobs_valid,
    input job_t jobs_data,
    input logic fixes_ready,

    input logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_x,
    input logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_y,
    input logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] geom_z
);

  `include "lv_solve_rom.svh"

  localparam int unsigned ELAPSED_W = $clog2(T_SOLVE + 2);
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = ELAPSED_W'(T_SOLVE + 1);

  // Start from reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Solver and engine
  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_fpe_if fpe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(job_t)
  ) jobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign geom.x = geom_x;
  assign geom.y = geom_y;
  assign geom.z = geom_z;
  assign geom.window = '0;
  assign geom.scale = '0;
  assign geom.current = 1'b0;
  assign geom.assoc_busy = '0;
  assign jobs.valid = jobs_valid;
  assign jobs.data = jobs_data;
  assign fixes.ready = fixes_ready;

  lv_fpe u_fpe (
      .clk  (clk),
      .rst_n(rst_n),
      .port (fpe)
  );

  lv_solve #(
      .N_CH(N_CH)
  ) u_solve (
      .clk  (clk),
      .rst_n(rst_n),
      .geom (geom),
      .jobs (jobs),
      .fixes(fixes),
      .fpe  (fpe)
  );

  // Track the job in progress
  logic job_accept;
  logic fix_accept;
  logic busy;
  logic aborted;
  logic held;
  logic [ELAPSED_W-1:0] elapsed;
  logic [ELAPSED_W-1:0] latency;

  assign job_accept = jobs.valid && jobs.ready;
  assign fix_accept = fixes.valid && fixes.ready;
  assign latency = aborted ? ELAPSED_W'(T_ABORT) : ELAPSED_W'(T_SOLVE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      aborted <= 1'b0;
      held <= 1'b0;
      elapsed <= '0;
    end else begin
      held <= fixes.valid && !fixes.ready;
      if (job_accept) begin
        busy <= 1'b1;
        aborted <= jobs.data.flags.aborted;
        elapsed <= ELAPSED_W'(1);
      end else begin
        if (fix_accept) busy <= 1'b0;
        if (busy && elapsed != ELAPSED_MAX) elapsed <= elapsed + 1'b1;
      end
    end
  end

  // Check the offer time
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!job_accept || !busy);
      assert (!fixes.valid || busy);
      assert (!fixes.valid || held || elapsed == latency);
      assert (!busy || held || elapsed != latency || fixes.valid);
      assert (!held || fixes.valid);
      assert (busy || jobs.ready);
    end
  end

  // Tie the tracker to the step counter
  always @(posedge clk) begin
    if (rst_n) begin
      assert (busy == !jobs.ready);
      assert (elapsed <= ELAPSED_MAX);
      assert (!u_solve.solving || (!aborted && u_solve.step == elapsed));
      assert (!u_solve.solving || elapsed < ELAPSED_W'(T_SOLVE));
      assert (!busy || jobs.ready || u_solve.solving || fixes.valid
          || (aborted && u_solve.step == elapsed && elapsed < ELAPSED_W'(T_ABORT)));
      assert (!fixes.valid || elapsed >= latency);
      assert (!held || elapsed > latency);
    end
  end

  // Reach an aborted record that waits for the queue
  always @(posedge clk) begin
    if (rst_n) begin
      cover (fix_accept && aborted && held);
    end
  end

endmodule
