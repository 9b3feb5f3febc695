// Solver checker

module lv_solve_checker #(
    parameter int unsigned T_SOLVE = 2400,
    parameter int unsigned T_ABORT = 16
) (
    input logic clk,
    input logic rst_n,

    input logic jobs_valid,
    input logic jobs_ready,
    input lv_pkg::job_t jobs_data,
    input logic fixes_valid,
    input logic fixes_ready,
    input lv_pkg::fix_t fixes_data,
    input lv_pkg::fpe_op_e main_op,
    input lv_pkg::fpe_long_e long_op,
    input logic [lv_pkg::BANKS-1:0] solve_busy
);

  import lv_pkg::*;

  localparam int unsigned COUNT_W = $clog2(T_SOLVE + 2);

  logic job_accept;
  logic fix_accept;
  logic first_offer;
  logic holding;
  logic pending;
  // The range differences never reach the record, so their bits stay unread.
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COUNT_W-1:0] elapsed;
  logic not_valid;

  assign job_accept = jobs_valid && jobs_ready;
  assign fix_accept = fixes_valid && fixes_ready;
  assign first_offer = fixes_valid && !holding;
  assign not_valid = fixes_data.status[ST_SINGULAR] || fixes_data.status[ST_FEW]
      || fixes_data.status[ST_GAP] || fixes_data.status[ST_ABORTED]
      || fixes_data.status[ST_NONFINITE];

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
      end else if (pending && elapsed <= COUNT_W'(T_SOLVE)) begin
        elapsed <= elapsed + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job <= jobs_data;
    end
  end

  // One job at a time, one record per job
  a_accept_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> !pending)
  else $error("solver took a job while one is in progress");

  a_record_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) fixes_valid |-> pending)
  else $error("solver offered a record without a job");

  // Constant latency from job to record
  a_solve_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_offer && !job.flags.aborted |-> elapsed == COUNT_W'(T_SOLVE))
  else $error("solved record offered after %0d cycles, not %0d", elapsed, T_SOLVE);

  a_abort_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_offer && job.flags.aborted |-> elapsed == COUNT_W'(T_ABORT))
  else $error("aborted record offered after %0d cycles, not %0d", elapsed, T_ABORT);

  a_record_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && !holding && !fixes_valid |-> elapsed < COUNT_W'(job.flags.aborted ? T_ABORT : T_SOLVE))
  else $error("solver missed the record cycle");

  // Aborted jobs never reach the engine
  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pending || job.flags.aborted) |-> main_op == FOP_NOP && long_op == FLONG_NOP)
  else $error("engine operation without a job to solve");

  // Record belongs to the job in progress
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_data.code == job.code && fixes_data.t_ref == job.t_ref
      && fixes_data.ref_ch == job.ref_ch && fixes_data.mask == job.mask
      && fixes_data.count == job.count && fixes_data.bank == job.bank && fixes_data.dt == job.dt)
  else $error("record does not belong to the job in progress");

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_data.release_cycle == job.close_cycle + CYCLE_W'(T_FIX))
  else $error("record release cycle is not close plus T_FIX");

  // Status rules
  a_flags_copied :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_data.status[ST_FEW] == job.flags.few
      && fixes_data.status[ST_GAP] == job.flags.gap
      && fixes_data.status[ST_ABORTED] == job.flags.aborted
      && fixes_data.status[ST_DUPLICATE] == job.flags.duplicate
      && fixes_data.status[ST_CAND_OVERFLOW] == job.flags.overflow)
  else $error("job flags not copied into the record");

  a_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid |-> fixes_data.status[ST_VALID] == !not_valid)
  else $error("VALID does not follow the status rule");

  a_nan_when_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && !fixes_data.status[ST_VALID] |-> fixes_data.x == QNAN
      && fixes_data.y == QNAN && fixes_data.z == QNAN && fixes_data.range == QNAN)
  else $error("invalid record carries a position");

  a_aborted_unsolved :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && job.flags.aborted |-> !fixes_data.status[ST_SINGULAR]
      && !fixes_data.status[ST_NEG_RADICAND] && !fixes_data.status[ST_DIVERGED]
      && !fixes_data.status[ST_NONFINITE] && !fixes_data.status[ST_AMBIGUOUS])
  else $error("aborted record carries solver status");

  a_ambiguous_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fixes_valid && fixes_data.status[ST_AMBIGUOUS] |-> fixes_data.status[ST_VALID])
  else $error("AMBIGUOUS record without a fix");

  a_late_on_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_offer |-> fixes_data.status[ST_LATE] == !fixes_ready)
  else $error("LATE does not follow the first offer");

  // Bank held for the whole job
  a_bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> solve_busy[job.bank])
  else $error("bank of the job in progress released");

  // Status bits of offered records
  c_status_valid :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_VALID]);

  c_status_singular :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_SINGULAR]);

  c_status_neg_radicand :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_NEG_RADICAND]);

  c_status_few :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_FEW]);

  c_status_diverged :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_DIVERGED]);

  c_status_gap :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_GAP]);

  c_status_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_ABORTED]);

  c_status_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_DUPLICATE]);

  c_status_late :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_LATE]);

  c_status_cand_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_CAND_OVERFLOW]);

  c_status_nonfinite :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_NONFINITE]);

  c_status_ambiguous :
  cover property (@(posedge clk) disable iff (!rst_n) first_offer && fixes_data.status[ST_AMBIGUOUS]);

endmodule
