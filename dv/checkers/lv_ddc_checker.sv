// DDC checker

module lv_ddc_checker
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic         samples_valid,
    input logic         samples_ready,
    input sample_beat_t samples_data,

    input logic     baseband_valid,
    input logic     baseband_ready,
    input bb_beat_t baseband_data,

    input logic take,
    input logic job_has_out,
    input logic job_ready,
    input logic meta_in_ready,
    input logic result_push,
    input logic iq_in_ready,
    input logic meta_out_valid,
    input logic [1:0] meta_level,
    input logic [1:0] iq_level
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned TIMER_W = 16;

  logic beat;
  logic frame_done;
  logic frame_has_out;
  logic out_beat;
  logic stalled;
  logic [3:0] control;
  logic [CH_W-1:0] next_ch;
  logic [TIMER_W-1:0] now;
  logic [TIMER_W-1:0] waiting;

  // Frames owed an output, oldest first
  sample_beat_t expected[QUEUE_DEPTH];
  logic [QUEUE_W-1:0] exp_head;
  logic [QUEUE_W-1:0] exp_tail;
  logic [QUEUE_W:0] exp_count;

  // Run start not yet carried by a channel-sample
  logic start_owed;
  index_t start_gap_lo;
  sample_beat_t frame_expected;

  // Start times of jobs in the filter
  logic [TIMER_W-1:0] started[2];
  logic job_head;
  logic job_tail;

  assign beat = samples_valid && samples_ready;
  assign frame_done = beat && samples_data.ch == CH_W'(N_CH - 1);
  assign frame_has_out = {1'b0, samples_data.index[CH_W-1:0]} < (CH_W + 1)'(N_CH);
  assign out_beat = baseband_valid && baseband_ready;
  assign control = {samples_ready, baseband_valid, take, result_push};
  assign stalled = baseband_valid && !baseband_ready;

  // Track beats, frames and jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ch <= '0;
      now <= '0;
      waiting <= '0;
      exp_head <= '0;
      exp_tail <= '0;
      exp_count <= '0;
      job_head <= 1'b0;
      job_tail <= 1'b0;
    end else begin
      now <= now + 1'b1;
      if (beat) begin
        next_ch <= (next_ch == CH_W'(N_CH - 1)) ? '0 : next_ch + 1'b1;
      end
      if (job_ready && !take && meta_in_ready) begin
        waiting <= waiting + 1'b1;
      end else begin
        waiting <= '0;
      end
      if (frame_done && frame_has_out) begin
        exp_tail <= exp_tail + 1'b1;
      end
      if (out_beat) begin
        exp_head <= exp_head + 1'b1;
      end
      exp_count <= exp_count + (QUEUE_W + 1)'(frame_done && frame_has_out)
          - (QUEUE_W + 1)'(out_beat);
      if (take && job_has_out) begin
        job_tail <= !job_tail;
      end
      if (result_push) begin
        job_head <= !job_head;
      end
    end
  end

  // Carry a run start without a channel-sample to the next one
  always_comb begin
    frame_expected = samples_data;
    if (start_owed) begin
      frame_expected.run_len = '0;
      frame_expected.gap_lo  = start_gap_lo;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_owed   <= 1'b0;
      start_gap_lo <= '0;
    end else if (frame_done && frame_has_out) begin
      start_owed <= 1'b0;
    end else if (frame_done && samples_data.run_len == '0 && !start_owed) begin
      start_owed   <= 1'b1;
      start_gap_lo <= samples_data.gap_lo;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_done) begin
      expected[exp_tail] <= frame_expected;
    end
    if (take && job_has_out) begin
      started[job_tail] <= now;
    end
  end

  // Control known
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control));

  // Input order
  a_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> samples_data.ch == next_ch);

  a_no_stall_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) samples_valid && next_ch != '0 |-> samples_ready);

  // Output link
  a_baseband_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(baseband_data));

  a_baseband_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> baseband_valid);

  a_output_channel :
  assert property (@(posedge clk) disable iff (!rst_n) baseband_valid |->
      baseband_data.ch == baseband_data.index[CH_W-1:0] && {1'b0, baseband_data.ch} < (CH_W + 1)'(N_CH));

  // One output per frame, in order
  a_output_owed :
  assert property (@(posedge clk) disable iff (!rst_n) out_beat |-> exp_count != '0);

  a_output_matches_frame :
  assert property (@(posedge clk) disable iff (!rst_n) out_beat |->
      baseband_data.index == expected[exp_head].index
      && baseband_data.run_len == expected[exp_head].run_len
      && baseband_data.epoch == expected[exp_head].epoch
      && baseband_data.gap_lo == expected[exp_head].gap_lo);

  a_backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) exp_count <= (QUEUE_W + 1)'(QUEUE_DEPTH - 1));

  // Work per frame
  a_job_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) result_push |->
      now - started[job_head] <= TIMER_W'(DDC_CYCLES));

  a_job_taken_promptly :
  assert property (@(posedge clk) disable iff (!rst_n) waiting < TIMER_W'(DDC_CYCLES));

  // Output buffers
  a_result_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> iq_in_ready);

  a_fields_lead_results :
  assert property (@(posedge clk) disable iff (!rst_n) iq_level <= meta_level);

  a_valid_has_fields :
  assert property (@(posedge clk) disable iff (!rst_n) baseband_valid |-> meta_out_valid);

endmodule
