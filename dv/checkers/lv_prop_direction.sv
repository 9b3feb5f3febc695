// Direction record property

module lv_prop_direction
  import lv_pkg::*;
  import lv_usbl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      ujobs_valid,
    input logic      ujobs_ready,
    input usbl_job_t ujobs_data,
    input logic      fixes_valid,
    input logic      fixes_ready,
    input usbl_fix_t fixes_data
);

  // Keep the job in progress and the first answer of the queue
  logic job_accept;
  logic held;
  logic refused;
  cycle_t close_cycle;
  logic aborted;

  assign job_accept = ujobs_valid && ujobs_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
      refused <= 1'b0;
    end else begin
      held <= fixes_valid && !fixes_ready;
      if (fixes_valid && !held) refused <= !fixes_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      close_cycle <= ujobs_data.close_cycle;
      aborted <= ujobs_data.flags.aborted;
    end
  end

  // The record is released T_UFIX after its close and marked LATE on a refusal
  a_direction_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_data.release_cycle == close_cycle + CYCLE_W'(T_UFIX))
  else $error("direction record release cycle is not close_cycle + T_UFIX");

  a_direction_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_data.status[UST_LATE] == (held ? refused : !fixes_ready))
  else $error("direction record LATE differs from the first answer of the queue");

  a_direction_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_data.status[UST_ABORTED] == aborted)
  else $error("direction record ABORTED differs from its job");

  a_direction_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && !fixes_ready |=> fixes_valid && $stable(fixes_data))
  else $error("direction record withdrawn or changed before the queue took it");

  c_direction_late :
  cover property (@(posedge clk) disable iff (!rst_n) fixes_valid && fixes_ready && held);

endmodule
