// Unwrap checker

module lv_usbl_unwrap_checker #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [lv_pkg::BANKS-1:0][N_CH-1:0] elem_mask,
    input logic [lv_pkg::BANKS-1:0][N_CH-1:0][lv_pkg::TURN_W-1:0] trim,
    input logic [lv_pkg::BANKS-1:0] unwrap_busy,

    input logic jobs_valid,
    input logic jobs_ready,
    input lv_pkg::job_phase_t jobs_data,
    input logic ujobs_valid,
    input logic ujobs_ready,
    input lv_usbl_pkg::usbl_job_t ujobs_data
);

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  // One job being read in and two results
  localparam int unsigned HELD_MAX = 3;
  localparam int unsigned HELD_W = 2;
  localparam int unsigned WAIT_MAX = HELD_MAX * (N_CH + 2) + 16;
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 2);

  logic take;
  logic give;

  assign take = jobs_valid && jobs_ready;
  assign give = ujobs_valid && ujobs_ready;

  // Handshakes
  a_jobs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_valid && !jobs_ready |=> jobs_valid && $stable(
      jobs_data
  ))
  else $error("jobs changed before ready");

  a_ujobs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ujobs_valid && !ujobs_ready |=> ujobs_valid && $stable(
      ujobs_data
  ))
  else $error("ujobs changed before ready");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !jobs_ready && !ujobs_valid)
  else $error("unwrap link active in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {jobs_ready, ujobs_valid, unwrap_busy}
  ))
  else $error("unwrap control output unknown");

  // Jobs inside, oldest first
  job_phase_t held_job[HELD_MAX];
  logic [HELD_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(take) - HELD_W'(give);
    end
  end

  always_ff @(posedge clk) begin
    if (give) begin
      for (int k = 0; k < HELD_MAX - 1; k++) held_job[k] <= held_job[k+1];
    end
    if (take) held_job[give?held-1'b1 : held] <= jobs_data;
  end

  // One output per job
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HELD_W'(HELD_MAX))
  else $error("unwrap holds %0d jobs", held);

  a_output_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) ujobs_valid |-> held != '0)
  else $error("unwrap offers a job it did not take");

  // Pass-through fields
  job_phase_t oldest;
  logic [N_CH-1:0] oldest_part;

  assign oldest = held_job[0];
  assign oldest_part = oldest.mask[N_CH-1:0] & elem_mask[oldest.bank];

  a_pass_through :
  assert property (@(posedge clk) disable iff (!rst_n)
      ujobs_valid |-> ujobs_data.code == oldest.code && ujobs_data.bank == oldest.bank
      && ujobs_data.t_ref == oldest.t_ref && ujobs_data.ref_ch == oldest.ref_ch
      && ujobs_data.flags == oldest.flags && ujobs_data.close_cycle == oldest.close_cycle)
  else $error("unwrap output does not carry the oldest job");

  a_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      ujobs_valid |-> ujobs_data.mask == MAX_CH'(oldest_part)
      && ujobs_data.count == 4'($countones(
      oldest_part
  )))
  else $error("unwrap mask or count is not the arrivals that take part");

  for (genvar ch = 0; ch < MAX_CH; ch++) begin : g_fine
    a_fine_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        ujobs_valid && (!ujobs_data.mask[ch] || ujobs_data.ref_ch == CH_W'(ch))
        |-> ujobs_data.fine[ch] == '0)
    else $error("element %0d has a fine difference but does not take part", ch);
  end

  // Busy exactly for the banks of the jobs inside
  logic [BANKS-1:0] held_banks;

  always_comb begin
    held_banks = '0;
    for (int k = 0; k < HELD_MAX; k++) begin
      if (HELD_W'(k) < held) held_banks[held_job[k].bank] = 1'b1;
    end
  end

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) unwrap_busy == held_banks)
  else $error("unwrap busy 0b%b, jobs inside hold 0b%b", unwrap_busy, held_banks);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n) unwrap_busy[b] |=> $stable(
        elem_mask[b]
    ) && $stable(
        trim[b]
    ))
    else $error("bank %0d changed while the unwrap used it", b);
  end

  // A job inside reaches the output within WAIT_MAX cycles
  logic [WAIT_W-1:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n || ujobs_valid || held == '0) begin
      wait_count <= '0;
    end else if (wait_count <= WAIT_W'(WAIT_MAX)) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= WAIT_W'(WAIT_MAX))
  else $error("unwrap held a job %0d cycles without an output", WAIT_MAX);

  // Coverage
  c_take_and_give :
  cover property (@(posedge clk) disable iff (!rst_n) take && give);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) held == HELD_W'(HELD_MAX));

  c_output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) ujobs_valid && !ujobs_ready);

  c_margin :
  cover property (@(posedge clk) disable iff (!rst_n) give && ujobs_data.margin);

  c_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n) unwrap_busy == '1);

  c_reference_outside :
  cover property (@(posedge clk) disable iff (!rst_n) give && !ujobs_data.mask[ujobs_data.ref_ch]);

  c_trimmed :
  cover property (@(posedge clk) disable iff (!rst_n) take && trim[jobs_data.bank] != '0);

endmodule
