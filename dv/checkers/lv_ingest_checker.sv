// Ingest checker

module lv_ingest_checker
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic s_axis_tvalid,
    input logic s_axis_tready,

    input logic ev_frame,
    input logic ev_stopped,
    input logic ev_gap,
    input logic ev_stale,
    input logic ev_wrap,
    input logic [N_CH-1:0][CABLE_W-1:0] cable_delay,

    input logic         samples_valid,
    input logic         samples_ready,
    input sample_beat_t samples_data
);

  localparam int unsigned FRAME_CYCLES = 8;
  localparam int unsigned COUNT_W = 8;
  localparam run_len_t RUN_LEN_MAX = '1;

  logic accept;
  logic beat;
  logic decided;
  logic stalled;
  logic [6:0] control;
  tag_t expected_tag;
  run_len_t next_run_len;
  logic [COUNT_W-1:0] since_accept;
  logic [COUNT_W-1:0] undecided;
  logic [COUNT_W-1:0] owed;
  logic [CH_W-1:0] next_ch;
  logic have_prev;
  index_t head_index;
  run_len_t head_run_len;
  epoch_t head_epoch;
  index_t head_gap_lo;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign beat = samples_valid && samples_ready;
  assign decided = ev_frame || ev_stopped || ev_stale;
  assign control = {s_axis_tready, samples_valid, ev_frame, ev_stopped, ev_gap, ev_stale, ev_wrap};
  assign stalled = samples_valid && !samples_ready;
  assign next_run_len = (head_run_len == RUN_LEN_MAX) ? RUN_LEN_MAX : head_run_len + 1'b1;
  assign expected_tag = index_to_tag(samples_data.index) - TAG_W'(cable_delay[samples_data.ch]);

  // Track frames and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_accept <= COUNT_W'(FRAME_CYCLES);
      undecided <= '0;
      owed <= '0;
      next_ch <= '0;
      have_prev <= 1'b0;
    end else begin
      if (accept) begin
        since_accept <= COUNT_W'(1);
      end else if (since_accept != '1) begin
        since_accept <= since_accept + 1'b1;
      end
      undecided <= undecided + COUNT_W'(accept) - COUNT_W'(decided);
      owed <= owed + (ev_frame ? COUNT_W'(N_CH) : '0) - COUNT_W'(beat);
      if (beat) begin
        next_ch <= (next_ch == CH_W'(N_CH - 1)) ? '0 : next_ch + 1'b1;
      end
      if (beat && samples_data.ch == '0) begin
        have_prev <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat && samples_data.ch == '0) begin
      head_index   <= samples_data.index;
      head_run_len <= samples_data.run_len;
      head_epoch   <= samples_data.epoch;
      head_gap_lo  <= samples_data.gap_lo;
    end
  end

  // Reset and pacing
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_one_frame_per_eight_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> since_accept >= COUNT_W'(FRAME_CYCLES));

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control));

  // Events
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({ev_frame, ev_stopped, ev_stale}));

  a_gap_is_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) ev_gap |-> ev_frame && !ev_wrap);

  a_wrap_is_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) ev_wrap |-> ev_frame);

  a_outcome_follows_frame :
  assert property (@(posedge clk) disable iff (!rst_n) decided |-> undecided != '0);

  a_one_frame_in_decision :
  assert property (@(posedge clk) disable iff (!rst_n) undecided <= COUNT_W'(1));

  // Beats
  a_samples_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> $stable(samples_data));

  a_samples_held :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> samples_valid);

  a_beat_owed :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> owed != '0);

  a_backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= COUNT_W'(N_CH + 1));

  a_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> samples_data.ch == next_ch);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> samples_data.tag == expected_tag);

  a_frame_fields_constant :
  assert property (@(posedge clk) disable iff (!rst_n) beat && samples_data.ch != '0 |->
      samples_data.index == head_index && samples_data.run_len == head_run_len
      && samples_data.epoch == head_epoch && samples_data.gap_lo == head_gap_lo);

  // Frame order
  a_index_increases :
  assert property (@(posedge clk) disable iff (!rst_n) beat && samples_data.ch == '0 && have_prev |->
      signed'(samples_data.index - head_index) > 0 && samples_data.gap_lo == head_index);

  a_run_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && samples_data.ch == '0 && samples_data.run_len != '0 |->
      have_prev && samples_data.index == head_index + 1'b1
      && samples_data.epoch == head_epoch
      && samples_data.run_len == next_run_len);

  a_first_gap_lo :
  assert property (@(posedge clk) disable iff (!rst_n) beat && samples_data.ch == '0 && !have_prev |->
      samples_data.run_len == '0 && samples_data.gap_lo == samples_data.index - 1'b1);

  // Frame outcomes
  c_gap :
  cover property (@(posedge clk) disable iff (!rst_n) ev_gap);

  c_stale :
  cover property (@(posedge clk) disable iff (!rst_n) ev_stale);

  c_stale_inside_run :
  cover property (@(posedge clk) disable iff (!rst_n) ev_stale && have_prev && head_run_len != '0);

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) ev_wrap);

  c_stopped :
  cover property (@(posedge clk) disable iff (!rst_n) ev_stopped);

  c_samples_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stalled);

endmodule
