// Direction solve checker

module lv_usbl_dir_checker #(
    parameter int unsigned T_DIR   = 1000,
    parameter int unsigned T_ABORT = 16,
    parameter int unsigned T_UFIX  = 10000
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input logic jobs_valid,
    input logic jobs_ready,
    input logic jobs_aborted,
    input logic jobs_bank,
    input logic [lv_pkg::CODE_W-1:0] jobs_code,
    input lv_pkg::tag_t jobs_t_ref,
    input lv_pkg::cycle_t jobs_close_cycle,

    // Records
    input logic fixes_valid,
    input logic fixes_ready,
    input logic [lv_pkg::STATUS_W-1:0] fixes_status,
    input logic fixes_bank,
    input logic [lv_pkg::CODE_W-1:0] fixes_code,
    input lv_pkg::tag_t fixes_t_ref,
    input lv_pkg::cycle_t fixes_release_cycle,
    input logic [31:0] fixes_ux,
    input logic [31:0] fixes_uy,
    input logic [31:0] fixes_uz,
    input logic [31:0] fixes_rho,

    // Engine issue and banks
    input lv_pkg::fpe_op_e main_op,
    input lv_pkg::fpe_long_e long_op,
    input logic [lv_pkg::BANKS-1:0] solve_busy
);

  import lv_pkg::*;

  // Status bits of the direction record
  localparam int unsigned VALID = 0;
  localparam int unsigned SINGULAR = 1;
  localparam int unsigned CLAMPED = 2;
  localparam int unsigned FEW = 3;
  localparam int unsigned RESIDUAL = 4;
  localparam int unsigned GAP = 5;
  localparam int unsigned ABORTED = 6;
  localparam int unsigned DUPLICATE = 7;
  localparam int unsigned LATE = 8;
  localparam int unsigned CAND_OVERFLOW = 9;
  localparam int unsigned NONFINITE = 10;
  localparam int unsigned MARGIN = 11;
  localparam int unsigned COUNT_W = $clog2(T_DIR + 2);

  logic job_accept;
  logic fix_accept;
  logic first_offer;
  logic holding;
  logic pending;
  logic aborted;
  logic bank;
  logic [CODE_W-1:0] code;
  tag_t t_ref;
  cycle_t close_cycle;
  logic [COUNT_W-1:0] elapsed;
  logic not_valid;

  assign job_accept = jobs_valid && jobs_ready;
  assign fix_accept = fixes_valid && fixes_ready;
  assign first_offer = fixes_valid && !holding;
  assign not_valid = fixes_status[SINGULAR] || fixes_status[FEW] || fixes_status[GAP]
      || fixes_status[ABORTED] || fixes_status[NONFINITE];

  // Track the job in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holding <= 1'b0;
      pending <= 1'b0;
      elapsed <= '0;
    end else begin
      holding <= fixes_valid && !fixes_ready;
      if (job_accept) begin
        pending <= 1'b1;
        elapsed <= COUNT_W'(1);
      end else if (fix_accept) begin
        pending <= 1'b0;
      end else if (pending && elapsed <= COUNT_W'(T_DIR)) begin
        elapsed <= elapsed + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      aborted <= jobs_aborted;
      bank <= jobs_bank;
      code <= jobs_code;
      t_ref <= jobs_t_ref;
      close_cycle <= jobs_close_cycle;
    end
  end

  // Handshakes
  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_valid && !jobs_ready |=> jobs_valid || !rst_n)
  else $error("job offer dropped before it was taken");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && !fixes_ready |=> fixes_valid || !rst_n)
  else $error("record offer dropped before it was taken");

  a_record_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && !fixes_ready |=> !rst_n || ($stable(
      fixes_status
  ) && $stable(
      fixes_ux
  ) && $stable(
      fixes_uy
  ) && $stable(
      fixes_uz
  ) && $stable(
      fixes_rho
  ) && $stable(
      fixes_t_ref
  )))
  else $error("record changed while it waited");

  a_idle_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !fixes_valid)
  else $error("record offered in the first cycle after reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      jobs_ready
  ) && !$isunknown(
      fixes_valid
  ) && !$isunknown(
      solve_busy
  ))
  else $error("direction solve handshake unknown");

  // One job at a time, one record per job
  a_accept_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> !pending)
  else $error("direction solve took a job while one is in progress");

  a_record_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) fixes_valid |-> pending)
  else $error("direction record offered without a job");

  // Constant latency from job to record
  a_solve_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_offer && !aborted |-> elapsed == COUNT_W'(T_DIR))
  else $error("solved record offered after %0d cycles, not %0d", elapsed, T_DIR);

  a_abort_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_offer && aborted |-> elapsed == COUNT_W'(T_ABORT))
  else $error("aborted record offered after %0d cycles, not %0d", elapsed, T_ABORT);

  a_record_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && !holding && !fixes_valid |-> elapsed < COUNT_W'(aborted ? T_ABORT : T_DIR))
  else $error("direction solve missed the record cycle");

  // Aborted jobs never reach the engine
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pending || aborted) |-> main_op == FOP_NOP && long_op == FLONG_NOP)
  else $error("engine operation without a job to solve");

  // Record belongs to the job in progress
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_code == code && fixes_t_ref == t_ref && fixes_bank == bank
      && fixes_status[ABORTED] == aborted)
  else $error("record does not belong to the job in progress");

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_release_cycle == close_cycle + CYCLE_W'(T_UFIX))
  else $error("record release cycle is not close plus T_UFIX");

  // Status rules
  a_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_status[VALID] == !not_valid)
  else $error("VALID does not follow the status rule");

  a_nan_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && !fixes_status[VALID] |-> fixes_ux == QNAN && fixes_uy == QNAN
      && fixes_uz == QNAN && fixes_rho == QNAN)
  else $error("invalid record carries a direction");

  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && (fixes_status[CLAMPED] || fixes_status[RESIDUAL]) |-> fixes_status[VALID])
  else $error("CLAMPED or RESIDUAL without VALID");

  a_aborted_unsolved :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && aborted |-> !fixes_status[SINGULAR] && !fixes_status[NONFINITE])
  else $error("aborted record carries solver status");

  a_late_on_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_offer |-> fixes_status[LATE] == !fixes_ready)
  else $error("LATE does not follow the first offer");

  // Bank held for the whole job, and for a job on offer
  a_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> solve_busy[bank])
  else $error("bank of the job in progress released");

  a_offered_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_valid |-> solve_busy[jobs_bank])
  else $error("bank of the offered job not held");

  // Status bits of offered records
  c_valid :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[VALID]);

  c_singular :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[SINGULAR]);

  c_clamped :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[CLAMPED]);

  c_few :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[FEW]);

  c_residual :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[RESIDUAL]);

  c_gap :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[GAP]);

  c_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[ABORTED]);

  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[DUPLICATE]);

  c_late :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[LATE]);

  c_cand_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[CAND_OVERFLOW]);

  c_nonfinite :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[NONFINITE]);

  c_margin :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_status[MARGIN]);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && jobs_valid);

endmodule
