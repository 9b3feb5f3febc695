// Solver latency property

module lv_prop_latency #(
    parameter int unsigned T_SOLVE = 2347,
    parameter int unsigned T_ABORT = 16
) (
    input logic clk,
    input logic rst_n,

    input logic jobs_valid,
    input logic jobs_ready,
    input logic jobs_aborted,
    input logic fixes_valid,
    input logic fixes_ready
);

  localparam int unsigned ELAPSED_W = $clog2(T_SOLVE + 2);
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = ELAPSED_W'(T_SOLVE + 1);

  // Count cycles from the accepted job
  logic job_accept;
  logic fix_accept;
  logic busy;
  logic aborted;
  logic held;
  logic [ELAPSED_W-1:0] elapsed;
  logic [ELAPSED_W-1:0] latency;

  assign job_accept = jobs_valid && jobs_ready;
  assign fix_accept = fixes_valid && fixes_ready;
  assign latency = aborted ? ELAPSED_W'(T_ABORT) : ELAPSED_W'(T_SOLVE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      aborted <= 1'b0;
      held <= 1'b0;
      elapsed <= '0;
    end else begin
      held <= fixes_valid && !fixes_ready;
      if (job_accept) begin
        busy <= 1'b1;
        aborted <= jobs_aborted;
        elapsed <= ELAPSED_W'(1);
      end else begin
        if (fix_accept) busy <= 1'b0;
        if (busy && elapsed != ELAPSED_MAX) elapsed <= elapsed + 1'b1;
      end
    end
  end

  // The record is offered exactly T_SOLVE (or T_ABORT) cycles after the job
  a_latency_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> !busy)
  else $error("solver took a job while one was in progress");

  a_latency_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> jobs_ready && !fixes_valid)
  else $error("solver not idle without a job");

  a_latency_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) fixes_valid && !held |-> elapsed == latency)
  else $error("record offered before its fixed latency");

  a_latency_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) busy && elapsed == latency |-> fixes_valid)
  else $error("record not offered at its fixed latency");

  a_latency_held :
  assert property (@(posedge clk) disable iff (!rst_n) held |-> fixes_valid)
  else $error("record withdrawn before the queue took it");

  c_latency_solved :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && !aborted);

  c_latency_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && aborted);

endmodule
