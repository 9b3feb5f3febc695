// Detector checker

module lv_detect_checker #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter bit PHASE = 1'b0,
    parameter type msg_type = lv_pkg::det_msg_t,
    localparam int unsigned N_DET = N_CH * N_CODES,
    localparam int unsigned DET_W = $clog2(N_DET)
) (
    input logic clk,
    input logic rst_n,

    input logic corr_valid,
    input logic corr_ready,
    input lv_pkg::corr_beat_t corr_data,
    input logic msgs_valid,
    input logic msgs_ready,
    input msg_type msgs_data,

    input logic [3:0] stage_valid,
    input logic [3:0][DET_W-1:0] stage_det,
    input logic msg_in_valid,
    input logic msg_in_ready,
    input logic push_arrival,
    input logic state_write,
    input lv_detect_pkg::det_state_t written_state,
    input logic [lv_pkg::MAX_CODES-1:0][lv_pkg::CODE_LEN_W-1:0] code_len,
    input logic [lv_pkg::W_DET_W-1:0] w_det,

    input logic slot_end,
    input logic cordic_start,
    input logic cordic_valid,
    input lv_detect_pkg::det_turns_t written_turns,
    input lv_pkg::turn_t arrival_turn
);

  import lv_pkg::*;
  import lv_detect_pkg::*;

  // A beat waits at most one slot, plus three more where a detector can recur within the pipeline
  localparam int unsigned STAGES = 4;
  localparam int unsigned UPDATE_BUDGET = (N_CODES >= STAGES) ? 2 * PHASES : STAGES * PHASES;
  localparam int unsigned WAIT_W = $clog2(UPDATE_BUDGET + 1);
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned GAP_W = $clog2(PHASES + 1);

  logic take;
  logic send;
  logic backpressure;
  logic [DET_W-1:0] take_det;

  assign take = corr_valid && corr_ready;
  assign take_det = DET_W'(int'(corr_data.code) * N_CH + int'(corr_data.ch));
  assign send = msgs_valid && msgs_ready;
  assign backpressure = msgs_valid && !msgs_ready;

  // Handshakes
  a_corr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid && !corr_ready |=> corr_valid && $stable(
      corr_data
  ))
  else $error("corr beat withdrawn or changed before it was taken");

  a_msgs_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      msgs_valid && !msgs_ready |=> msgs_valid && $stable(
      msgs_data
  ))
  else $error("message withdrawn or changed before it was taken");

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !corr_ready && !msgs_valid)
  else $error("detector link active in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({corr_ready, msgs_valid}))
  else $error("detector handshake unknown");

  // Message queue room
  a_msg_room :
  assert property (@(posedge clk) disable iff (!rst_n) msg_in_valid |-> msg_in_ready)
  else $error("message pushed into a full queue");

  // One update per detector in flight
  for (genvar a = 0; a < STAGES; a++) begin : g_stage_a
    for (genvar b = a + 1; b < STAGES; b++) begin : g_stage_b
      a_one_in_flight :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(stage_valid[a] && stage_valid[b] && stage_det[a] == stage_det[b]))
      else $error("detector %0d in two stages", stage_det[a]);
    end
  end

  // Intake spacing and wait
  logic [ GAP_W-1:0] since_take;
  logic [WAIT_W-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_take <= GAP_W'(PHASES);
      waiting <= '0;
    end else begin
      if (take) since_take <= '0;
      else if (since_take != GAP_W'(PHASES)) since_take <= since_take + 1'b1;
      if (take || backpressure || !corr_valid) waiting <= '0;
      else if (waiting != '1) waiting <= waiting + 1'b1;
    end
  end

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> since_take >= GAP_W'(PHASES - 1))
  else $error("two updates within one slot");

  a_update_budget :
  assert property (@(posedge clk) disable iff (!rst_n) waiting < WAIT_W'(UPDATE_BUDGET))
  else $error("beat waited past %0d cycles without backpressure", UPDATE_BUDGET);

  // Channel-samples waiting for their marker, oldest first
  logic [QUEUE_DEPTH-1:0][CH_W-1:0] queue_ch;
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [QUEUE_W:0] queue_count;
  logic mid_sample;
  logic sample_start;
  logic marker_sent;
  logic arrival_sent;

  assign sample_start = take && !mid_sample;
  assign marker_sent  = send && msgs_data.kind == MSG_MARKER;
  assign arrival_sent = send && msgs_data.kind == MSG_ARRIVAL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_sample  <= 1'b0;
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (take) mid_sample <= !corr_data.last;
      if (sample_start) begin
        queue_ch[queue_tail] <= corr_data.ch;
        queue_tail <= queue_tail + 1'b1;
      end
      if (marker_sent) queue_head <= queue_head + 1'b1;
      queue_count <= queue_count + (QUEUE_W + 1)'(sample_start) - (QUEUE_W + 1)'(marker_sent);
    end
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= (QUEUE_W + 1)'(QUEUE_DEPTH))
  else $error("more channel-samples in flight than the checker tracks");

  a_marker_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_sent |-> queue_count != '0 && msgs_data.ch == queue_ch[queue_head])
  else $error("marker for channel %0d out of order", msgs_data.ch);

  a_arrival_before_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrival_sent |-> queue_count != '0 && msgs_data.ch == queue_ch[queue_head])
  else $error("arrival on channel %0d after its marker", msgs_data.ch);

  // Marker time never moves backwards
  // The step is read from -2**34 up, as association reads a marker against a
  // window, because the jump past a gap of up to 2**47 - 1 samples reaches
  // beyond half the tag range.
  localparam int unsigned BEHIND_W = 34;

  logic marker_seen;
  tag_t marker_last;
  tag_t marker_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_seen <= 1'b0;
      marker_last <= '0;
    end else if (marker_sent) begin
      marker_seen <= 1'b1;
      marker_last <= msgs_data.time_tag;
    end
  end

  assign marker_step = msgs_data.time_tag - marker_last;

  a_marker_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_sent && marker_seen |-> !(&marker_step[TAG_W-1:BEHIND_W]))
  else $error("marker time moved back");

  // One arrival per window, and the window within 4L + W_DET samples
  logic [N_DET-1:0] arrived;
  logic window_opens;
  logic [DET_W-1:0] write_det;
  logic [CODE_W-1:0] write_code;
  logic [HOLDOFF_W-1:0] window_limit;

  assign write_det = stage_det[3];
  assign write_code = CODE_W'(int'(write_det) / N_CH);
  assign window_opens = state_write && written_state.mode == MODE_WINDOW
      && written_state.count == HOLDOFF_W'(1);
  assign window_limit = (HOLDOFF_W'(code_len[write_code]) << 2) + HOLDOFF_W'(w_det);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= '0;
    end else begin
      if (push_arrival) arrived[write_det] <= 1'b1;
      if (window_opens) arrived[write_det] <= 1'b0;
    end
  end

  a_one_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) push_arrival |-> !arrived[write_det])
  else $error("second arrival from detector %0d in one window", write_det);

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_write && written_state.mode == MODE_WINDOW |-> written_state.count <= window_limit)
  else $error("window of detector %0d past %0d samples", write_det, window_limit);

  // Markers carry no enable count
  a_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n) marker_sent |-> msgs_data.enable_count == '0)
  else $error("marker carries enable count %0d", msgs_data.enable_count);

  // Cover the cases the testbench aims at
  c_arrival_cut :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_sent && msgs_data.cut);

  c_arrival_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) arrival_sent && msgs_data.overflow);

  c_marker_disc :
  cover property (@(posedge clk) disable iff (!rst_n) marker_sent && msgs_data.disc);

  c_backpressure_stall :
  cover property (@(posedge clk) disable iff (!rst_n) corr_valid && !corr_ready && backpressure);

  // Find the offered detector in stages 0 to 2, whose updates are not yet written back.
  // Every channel-sample carries each code in turn, so consecutive beats never share a detector
  // and a recurrence meets its earlier update in stage 1 or 2.
  logic recur;

  always_comb begin
    recur = 1'b0;
    for (int stage = 0; stage < STAGES - 1; stage++) begin
      if (stage_valid[stage] && stage_det[stage] == take_det) recur = 1'b1;
    end
  end

  c_recur_stall :
  cover property (@(posedge clk) disable iff (!rst_n) corr_valid && recur);

  // Track which detectors have a window open
  logic [N_DET-1:0] in_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_window <= '0;
    end else if (state_write) begin
      in_window[stage_det[STAGES-1]] <= written_state.mode == MODE_WINDOW;
    end
  end

  c_window_opens :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_write && written_state.mode == MODE_WINDOW && !in_window[stage_det[STAGES-1]]);

  // An open window whose contiguous run crosses the index wrap
  c_wrap_in_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && in_window[take_det] && corr_data.run_len != '0
      && corr_data.index < INDEX_W'(corr_data.run_len));

  // Phase build
  if (PHASE) begin : g_phase
    // Count the slot ends that each CORDIC input in flight has seen, oldest first
    localparam int unsigned FLIGHT = 2;

    logic [FLIGHT-1:0][1:0] flight_ends;
    logic [1:0] flight_count;

    always_ff @(posedge clk) begin
      logic [FLIGHT-1:0][1:0] aged;
      logic [1:0] kept;
      if (!rst_n) begin
        flight_ends  <= '0;
        flight_count <= '0;
      end else begin
        for (int e = 0; e < FLIGHT; e++) begin
          aged[e] = flight_ends[e] + 2'((slot_end && flight_ends[e] != 2'd3));
        end
        kept = flight_count;
        if (cordic_valid && flight_count != '0) begin
          aged[0] = aged[1];
          aged[1] = '0;
          kept = flight_count - 1'b1;
        end
        if (cordic_start && kept < 2'(FLIGHT)) aged[kept[0]] = '0;
        flight_ends  <= aged;
        flight_count <= kept + 2'(cordic_start);
      end
    end

    // The result lands while its own update is in stage 1, before the stage advances
    a_turn_in_stage_1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        cordic_valid |-> flight_count != '0 && flight_ends[0] == 2'd1 && !slot_end && stage_valid[1])
    else $error("carrier phase outside stage 1 of its update");

    a_turn_flight :
    assert property (@(posedge clk) disable iff (!rst_n) flight_count <= 2'(FLIGHT))
    else $error("more CORDIC inputs in flight than slots allow");

    a_turns_known :
    assert property (@(posedge clk) disable iff (!rst_n) state_write |-> !$isunknown(written_turns))
    else $error("detector %0d writes unknown phases", stage_det[3]);

    // The arrival's phase is that of the first entry it was taken from
    a_arrival_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        push_arrival |-> arrival_turn == written_turns.cands[0])
    else
      $error(
          "arrival phase %0d is not the first entry's %0d", arrival_turn, written_turns.cands[0]
      );

    a_marker_turn :
    assert property (@(posedge clk) disable iff (!rst_n) marker_sent |-> msgs_data.phase == '0)
    else $error("marker carries phase %0d", msgs_data.phase);

    a_message_turn_known :
    assert property (@(posedge clk) disable iff (!rst_n) msgs_valid |-> !$isunknown(
        msgs_data.phase
    ))
    else $error("message phase unknown");

    c_arrival_turn :
    cover property (@(posedge clk) disable iff (!rst_n) arrival_sent && msgs_data.phase != '0);
  end

endmodule
