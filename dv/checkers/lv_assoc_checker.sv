// Association checker

module lv_assoc_checker #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter bit PHASE = 1'b0,
    parameter int unsigned MIN_ARRIVALS = 5,
    parameter type msg_type = lv_pkg::det_msg_t,
    parameter type job_type = lv_pkg::job_t
) (
    input logic clk,
    input logic rst_n,

    input logic run,
    input logic [N_CODES-1:0] code_en,
    input logic [N_CODES-1:0][lv_pkg::CODE_LEN_W-1:0] code_len,
    input logic [lv_pkg::W_DET_W-1:0] w_det,
    input logic [lv_pkg::BANKS-1:0][lv_pkg::WIN_W-1:0] geom_window,
    input logic [lv_pkg::BANKS-1:0][lv_pkg::SCALE_W-1:0] geom_scale,
    input logic [lv_pkg::BANKS-1:0] assoc_busy,
    input logic ev_arr_dropped,
    input logic ev_duplicate,

    input logic msgs_valid,
    input logic msgs_ready,
    input msg_type msgs_data,
    input logic jobs_valid,
    input logic jobs_ready,
    input job_type jobs_data,

    input logic issue,
    input logic issue_marker,
    input logic [lv_pkg::CODE_W-1:0] issue_code,
    input lv_pkg::tag_t issue_time,
    input logic [N_CODES-1:0] win_open,
    input logic [N_CODES-1:0] win_queued,
    input logic [N_CODES-1:0] win_bank,
    input logic [N_CODES-1:0][N_CH-1:0] win_mask,
    input lv_pkg::tag_t win_t_a[N_CODES],
    input logic do_add,
    input logic [lv_pkg::CODE_W-1:0] add_code,
    input logic [lv_pkg::CH_W-1:0] add_ch,
    input logic close_push,
    input logic close_ready,
    input logic fire,
    input logic [lv_pkg::CODE_W-1:0] fire_code,
    input logic fire_aborted,
    input logic job_push,
    input logic job_ready,
    input logic [$clog2(lv_pkg::JOB_DEPTH + 1)-1:0] job_level,
    input logic [1:0] jobs_in_flight
);

  import lv_pkg::*;

  localparam int unsigned JOB_LEVEL_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned CLOSE_WAIT = CLOSE_SPACING * (N_CODES + 1) + 8;
  localparam int unsigned WAIT_W = $clog2(CLOSE_WAIT + 2);
  localparam int unsigned MAX_IN_FLIGHT = 2;

  // Window span of a bank, widened in the phase build
  function automatic logic [TAG_W-1:0] span(input logic [WIN_W-1:0] window);
    if (PHASE) return TAG_W'(window) + TAG_W'(window >> 4) + TAG_W'(2);
    return TAG_W'(window);
  endfunction

  logic job_room;

  assign job_room = JOB_LEVEL_W'(job_level) + JOB_LEVEL_W'(jobs_in_flight) < JOB_LEVEL_W'(JOB_DEPTH);

  // Handshakes
  a_msgs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      msgs_valid && !msgs_ready |=> msgs_valid && $stable(
      msgs_data
  ))
  else $error("msgs changed before ready");

  a_jobs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_valid && !jobs_ready |=> jobs_valid && $stable(
      jobs_data
  ))
  else $error("jobs changed before ready");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !msgs_ready && !jobs_valid)
  else $error("association link active in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {msgs_ready, jobs_valid, ev_arr_dropped, ev_duplicate, assoc_busy}
  ))
  else $error("association control output unknown");

  // One arrival per channel and window
  a_one_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n) do_add |-> !win_mask[add_code][add_ch])
  else $error("code %0d channel %0d took a second arrival", add_code, add_ch);

  for (genvar c = 0; c < N_CODES; c++) begin : g_window
    a_open_has_arrival :
    assert property (@(posedge clk) disable iff (!rst_n) win_open[c] |-> win_mask[c] != '0)
    else $error("code %0d window open with no arrival", c);

    a_queued_is_open :
    assert property (@(posedge clk) disable iff (!rst_n) win_queued[c] |-> win_open[c])
    else $error("code %0d queued without a window", c);
  end

  // Events
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_arr_dropped && ev_duplicate))
  else $error("drop and duplicate in one cycle");

  // Close spacing
  a_fire_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> !fire [* CLOSE_SPACING - 1])
  else $error("closes less than %0d cycles apart", CLOSE_SPACING);

  a_push_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |=> !job_push [* CLOSE_SPACING - 1])
  else $error("jobs queued less than %0d cycles apart", CLOSE_SPACING);

  // The queue reads N_CH words per job, so jobs leave at least N_CH + 4 cycles apart
  a_job_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_valid && jobs_ready |=> !(jobs_valid && jobs_ready) [* N_CH + 3])
  else $error("jobs left less than %0d cycles apart", N_CH + 4);

  a_fire_queued :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> win_queued[fire_code])
  else $error("close of code %0d fired without a request", fire_code);

  // Queues never overflow
  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_push |-> close_ready)
  else $error("close queue overflow");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> job_ready)
  else $error("job queue overflow");

  a_job_ready_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_ready == (JOB_LEVEL_W'(job_level) < JOB_LEVEL_W'(JOB_DEPTH)))
  else $error("job queue ready disagrees with its level");

  a_job_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      JOB_LEVEL_W'(job_level) + JOB_LEVEL_W'(jobs_in_flight) <= JOB_LEVEL_W'(JOB_DEPTH)
      && jobs_in_flight <= 2'(MAX_IN_FLIGHT))
  else $error("job queue reservation broken");

  // Busy banks keep their geometry
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n) assoc_busy[b] |=> $stable(
        geom_window[b]
    ) && $stable(
        geom_scale[b]
    ))
    else $error("bank %0d changed while association used it", b);
  end

  // Closes due on a marker fire within CLOSE_WAIT cycles that have room in the job queue
  logic [N_CODES-1:0] due;
  logic [N_CODES-1:0] must_abort;
  logic [ WAIT_W-1:0] wait_count [N_CODES];

  function automatic logic [TAG_W-1:0] close_edge(input int unsigned code);
    logic [TAG_W-1:0] samples;
    samples = span(geom_window[win_bank[code]]) + TAG_W'(64 * code_len[code]) + TAG_W'(8 * w_det) +
        TAG_W'(CLOSE_MARGIN);
    return samples << FRAC_W;
  endfunction

  // Read a marker against a window from -2**34 up, so that a marker past a
  // gap of up to 2**47 - 1 samples still lies after the window
  localparam int unsigned BEHIND_W = 34;

  function automatic logic marker_past(input tag_t marker_time, input tag_t t_a,
                                       input logic [TAG_W-1:0] edge_offset);
    logic [TAG_W-1:0] diff;
    diff = marker_time - t_a;
    return !(&diff[TAG_W-1:BEHIND_W]) && diff > edge_offset;
  endfunction

  for (genvar c = 0; c < N_CODES; c++) begin : g_close
    logic issue_due;
    logic abort_now;

    assign issue_due = issue && issue_marker && issue_code == CODE_W'(c) && win_open[c]
        && !win_queued[c] && run && code_en[c] && marker_past(
        issue_time, win_t_a[c], close_edge(c)
    );
    assign abort_now = win_open[c] && !win_queued[c] && (!run || !code_en[c]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        due[c] <= 1'b0;
        must_abort[c] <= 1'b0;
        wait_count[c] <= '0;
      end else begin
        if (fire && fire_code == CODE_W'(c)) begin
          due[c] <= 1'b0;
          must_abort[c] <= 1'b0;
          wait_count[c] <= '0;
        end else begin
          if (issue_due) due[c] <= 1'b1;
          if (abort_now) must_abort[c] <= 1'b1;
          if ((due[c] || must_abort[c]) && job_room && wait_count[c] <= WAIT_W'(CLOSE_WAIT)) begin
            wait_count[c] <= wait_count[c] + 1'b1;
          end
        end
      end
    end

    a_close_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) wait_count[c] <= WAIT_W'(CLOSE_WAIT))
    else $error("code %0d close waited past %0d cycles", c, CLOSE_WAIT);

    a_abort_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        fire && fire_code == CODE_W'(c) |-> fire_aborted == must_abort[c])
    else $error("code %0d closed with ABORTED %0b", c, fire_aborted);
  end

  // Arrivals on the association window edges
  logic arrival_in_open;
  logic signed [TAG_W-1:0] arrival_offset;
  logic signed [TAG_W-1:0] upper_edge;
  logic signed [TAG_W-1:0] lower_edge;

  assign arrival_in_open = issue && !issue_marker && win_open[issue_code];
  assign arrival_offset = tag_diff(issue_time, win_t_a[issue_code]);
  assign upper_edge = signed'(span(geom_window[win_bank[issue_code]]) << FRAC_W);
  assign lower_edge = -signed'((TAG_W'(8) * (TAG_W'(4) * TAG_W'(code_len[issue_code]) + TAG_W'(w_det)
      + TAG_W'(2)) + TAG_W'(256)) << FRAC_W);

  c_arrival_on_upper_edge :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_in_open && arrival_offset == upper_edge);

  c_arrival_past_upper_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      arrival_in_open && arrival_offset == upper_edge + 1);

  c_arrival_on_lower_edge :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_in_open && arrival_offset == lower_edge);

  c_arrival_past_lower_edge :
  cover property (@(posedge clk) disable iff (!rst_n)
      arrival_in_open && arrival_offset == lower_edge - 1);

  // Job contents
  a_few :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_valid |-> jobs_data.flags.few == (jobs_data.count < 4'(MIN_ARRIVALS)))
  else $error("FEW is %0b with %0d arrivals", jobs_data.flags.few, jobs_data.count);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobs_valid |-> jobs_data.count == 4'($countones(
      jobs_data.mask
  )))
  else $error("job count %0d disagrees with its mask", jobs_data.count);

  if (PHASE) begin : g_phase
    for (genvar ch = 0; ch < MAX_CH; ch++) begin : g_channel
      a_absent_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          jobs_valid && !jobs_data.mask[ch] |-> jobs_data.dt[ch] == '0 && jobs_data.phase[ch] == '0)
      else $error("channel %0d has a dt or phase but no arrival", ch);
    end

    a_reference_dt :
    assert property (@(posedge clk) disable iff (!rst_n)
        jobs_valid |-> jobs_data.mask[jobs_data.ref_ch] && jobs_data.dt[jobs_data.ref_ch] == '0)
    else $error("reference channel %0d has no arrival or a dt", jobs_data.ref_ch);
  end

  // Discontinuities, closes and queues
  c_gap_in_open_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      msgs_valid && msgs_ready && msgs_data.kind == MSG_MARKER && msgs_data.disc && win_open != '0);

  c_all_closes_due :
  cover property (@(posedge clk) disable iff (!rst_n) win_queued == '1);

  // Count closes over the time that N_CODES closes take at their least spacing
  logic [CLOSE_WAIT-1:0] fire_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_history <= '0;
    end else begin
      fire_history <= {fire_history[CLOSE_WAIT-2:0], fire};
    end
  end

  c_every_code_closes_at_once :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(fire_history) == N_CODES);

  c_close_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) fire && fire_aborted);

  c_job_with_gap :
  cover property (@(posedge clk) disable iff (!rst_n) jobs_valid && jobs_ready && jobs_data.flags.gap);

  c_job_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) JOB_LEVEL_W'(job_level) == JOB_LEVEL_W'(JOB_DEPTH));

  c_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) ev_duplicate);

  c_arrival_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) ev_arr_dropped);

endmodule
