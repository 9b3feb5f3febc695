// Unwrap job order proof

module lv_unwrap_proof
  import lv_pkg::*;
  import lv_usbl_pkg::*;
#(
    parameter int unsigned N_CH = 2
) (
    input logic clk,
    input logic rst_n,

    input logic       jobs_valid,
    input job_phase_t jobs_data,
    input logic       ujobs_ready,

    input logic [NCO_W-1:0] nco_fword,
    input logic [N_CH-1:0][CABLE_W-1:0] cable_delay,
    input logic [BANKS-1:0][N_CH-1:0] elem_mask,
    input logic [BANKS-1:0][N_CH-1:0][TURN_W-1:0] trim,
    input logic [MARGIN_W-1:0] margin_limit
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned HELD_MAX = 3;
  localparam int unsigned STAGES = 8;

  // Fields that pass through unchanged
  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic bank;
    tag_t t_ref;
    logic [CH_W-1:0] ref_ch;
    job_flags_t flags;
    cycle_t close_cycle;
  } carried_t;

  // Start from reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Unwrap
  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(2)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_usbl_cfg_if #(
      .N_CH(N_CH)
  ) ucfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(job_phase_t)
  ) jobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_job_t)
  ) ujobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign cfg.nco_fword = nco_fword;
  assign cfg.cable_delay = cable_delay;
  assign ucfg.elem_mask = elem_mask;
  assign ucfg.trim = trim;
  assign ucfg.margin_limit = margin_limit;
  assign jobs.valid = jobs_valid;
  assign jobs.data = jobs_data;
  assign ujobs.ready = ujobs_ready;

  lv_usbl_unwrap #(
      .N_CH(N_CH)
  ) u_unwrap (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .jobs (jobs),
      .ujobs(ujobs)
  );

  // Keep the reference channel in range
  always_comb begin
    assume (int'(jobs_data.ref_ch) < N_CH);
  end

  function automatic carried_t carried_in(input job_phase_t job);
    return '{job.code, job.bank, job.t_ref, job.ref_ch, job.flags, job.close_cycle};
  endfunction

  function automatic carried_t carried_out(input usbl_job_t job);
    return '{job.code, job.bank, job.t_ref, job.ref_ch, job.flags, job.close_cycle};
  endfunction

  // Pick one job
  logic [COUNT_W-1:0] watch;

  always_ff @(posedge clk) watch <= watch;

  // Count jobs in and out
  logic take;
  logic give;
  logic [COUNT_W-1:0] taken;
  logic [COUNT_W-1:0] given;
  logic [COUNT_W-1:0] held;
  carried_t watch_data;

  assign take = jobs.valid && jobs.ready;
  assign give = ujobs.valid && ujobs.ready;
  assign held = taken - given;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
      given <= '0;
    end else begin
      if (take) taken <= taken + 1'b1;
      if (give) given <= given + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && taken == watch) watch_data <= carried_in(jobs.data);
  end

  // Check every job that leaves
  always @(posedge clk) begin
    if (rst_n) begin
      assert (held <= COUNT_W'(HELD_MAX));
      assert (!give || held != '0);
      assert (!(give && given == watch) || carried_out(ujobs.data) == watch_data);
    end
  end

  // Unwrap state seen from the counters
  // These invariants make the checks above provable by induction.
  logic in_full;
  logic running;
  logic write_slot;
  logic read_slot;
  logic job_slot;
  logic [1:0] slot_used;
  logic [1:0] slot_done;
  logic [1:0] slots;
  logic waiting;
  logic [COUNT_W-1:0] watch_ahead;
  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0] stage_slot;

  assign in_full = u_unwrap.in_full;
  assign running = u_unwrap.running;
  assign write_slot = u_unwrap.write_slot;
  assign read_slot = u_unwrap.read_slot;
  assign job_slot = u_unwrap.job_slot;
  assign slot_used = u_unwrap.slot_used;
  assign slot_done = u_unwrap.slot_done;
  assign slots = 2'(slot_used[0]) + 2'(slot_used[1]);
  assign waiting = in_full && !running;
  assign watch_ahead = watch - given;
  assign stage_valid = {u_unwrap.s7_valid, u_unwrap.s6_valid, u_unwrap.s5_valid, u_unwrap.s4_valid,
                        u_unwrap.s3_valid, u_unwrap.s2_valid, u_unwrap.s1_valid, u_unwrap.s0_valid};
  assign stage_slot = {u_unwrap.s7_ctl.slot, u_unwrap.s6_ctl.slot, u_unwrap.s5_ctl.slot,
                       u_unwrap.s4_ctl.slot, u_unwrap.s3_ctl.slot, u_unwrap.s2_ctl.slot,
                       u_unwrap.s1_ctl.slot, u_unwrap.s0_ctl.slot};

  always @(posedge clk) begin
    if (rst_n) begin
      assert (held == COUNT_W'(slots) + COUNT_W'(waiting));
      assert (!running || in_full);
      assert (write_slot == (read_slot ^ slot_used[0] ^ slot_used[1]));
      assert (!slot_used[!read_slot] || slot_used[read_slot]);
      assert ((slot_done & ~slot_used) == '0);
      assert (!running || (job_slot == !write_slot && slot_used[job_slot] && !slot_done[job_slot]));
      for (int k = 0; k < STAGES; k++) begin
        if (stage_valid[k]) assert (slot_used[stage_slot[k]] && !slot_done[stage_slot[k]]);
      end
    end
  end

  // The watched job, wherever it waits
  always @(posedge clk) begin
    if (rst_n) begin
      if (watch_ahead < COUNT_W'(slots)) begin
        assert (carried_out(u_unwrap.slot_job[read_slot ^ watch_ahead[0]]) == watch_data);
      end else if (waiting && watch_ahead == COUNT_W'(slots)) begin
        assert (carried_in(u_unwrap.in_job) == watch_data);
      end
    end
  end

  // Reach three jobs held with the output stalled
  always @(posedge clk) begin
    if (rst_n) begin
      cover (held == COUNT_W'(HELD_MAX) && ujobs.valid && !ujobs.ready);
      cover (give && given == COUNT_W'(3));
    end
  end

endmodule
