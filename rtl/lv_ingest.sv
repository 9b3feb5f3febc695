// Sample frame ingest

module lv_ingest #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic [lv_pkg::INDEX_W+lv_pkg::SAMPLE_W*N_CH-1:0] s_axis_tdata,
    input  logic                                             s_axis_tvalid,
    output logic                                             s_axis_tready,

    lv_cfg_if.ingest cfg,

    lv_stream_if.source samples
);

  import lv_pkg::*;

  localparam int unsigned FRAME_CYCLES = 8;
  localparam int unsigned PACE_W = $clog2(FRAME_CYCLES);
  localparam int unsigned POS_W = (N_CH > 1) ? $clog2(N_CH) : 1;
  localparam run_len_t RUN_LEN_MAX = '1;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef enum logic [1:0] {
    IN_EMPTY,
    IN_DIFF,
    IN_DECIDE
  } in_state_e;

  // Input frame
  in_state_e in_state;
  in_state_e in_state_next;
  sample_t [N_CH-1:0] in_samples;
  index_t in_index;
  logic in_run;
  logic in_paused;
  epoch_t in_epoch;
  index_t diff;

  // Index tracking
  logic has_last;
  index_t last_index;
  logic paused;
  logic restart;
  run_len_t run_len;

  // Beat serializer
  logic send_busy;
  logic [POS_W-1:0] send_pos;
  sample_t [N_CH-1:0] send_samples;
  epoch_t send_epoch;
  index_t send_gap_lo;
  logic send_move;
  logic send_free;

  // Output beat
  logic out_valid;
  sample_beat_t out_beat;

  // Pacing and ready
  logic [PACE_W-1:0] pace;
  logic [PACE_W-1:0] pace_next;
  logic ready_q;
  logic accept;

  // Classification
  logic stale;
  logic contiguous;
  logic keep;
  logic starts_run;
  logic decide;

  // Accept frames
  assign s_axis_tready = ready_q && rst_n;
  assign accept = s_axis_tvalid && s_axis_tready;

  // Classify against the last accepted index
  assign stale = has_last && (diff[INDEX_W-1] || diff == '0);
  assign contiguous = has_last && diff == INDEX_W'(1);
  assign keep = in_run && !stale;
  assign starts_run = !has_last || !contiguous || restart || in_paused;

  // Decide once the serializer can take the frame
  assign send_move = send_busy && (!out_valid || samples.ready);
  assign send_free = !send_busy || (send_move && send_pos == POS_W'(N_CH - 1));
  assign decide = in_state == IN_DECIDE && (send_free || !keep);

  // Next input state
  always_comb begin
    in_state_next = in_state;
    unique case (in_state)
      IN_EMPTY:  if (accept) in_state_next = IN_DIFF;
      IN_DIFF:   in_state_next = IN_DECIDE;
      IN_DECIDE: if (decide) in_state_next = IN_EMPTY;
      default:   in_state_next = IN_EMPTY;
    endcase
  end

  // Pace frame acceptance
  always_comb begin
    if (accept) begin
      pace_next = PACE_W'(FRAME_CYCLES - 1);
    end else if (pace != '0) begin
      pace_next = pace - 1'b1;
    end else begin
      pace_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_state <= IN_EMPTY;
      pace <= '0;
      ready_q <= 1'b1;
    end else begin
      in_state <= in_state_next;
      pace <= pace_next;
      ready_q <= in_state_next == IN_EMPTY && pace_next == '0;
    end
  end

  // Capture frame
  always_ff @(posedge clk) begin
    if (accept) begin
      in_index <= s_axis_tdata[INDEX_W-1:0];
      in_samples <= s_axis_tdata[INDEX_W+:SAMPLE_W*N_CH];
      in_run <= cfg.run;
      in_paused <= paused;
      in_epoch <= cfg.epoch;
    end
    if (in_state == IN_DIFF) begin
      diff <= in_index - last_index;
    end
  end

  // Note pauses between accepted frames
  // A frame belongs to the run state seen when it was accepted, so a pause that
  // starts while it waits for the serializer counts only for later frames.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paused <= 1'b1;
    end else if (!cfg.run) begin
      paused <= 1'b1;
    end else if (accept) begin
      paused <= 1'b0;
    end
  end

  // Track index and run
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_last <= 1'b0;
      last_index <= '0;
      restart <= 1'b1;
      run_len <= '0;
    end else if (decide && keep) begin
      has_last <= 1'b1;
      last_index <= in_index;
      restart <= 1'b0;
      if (starts_run) begin
        run_len <= '0;
      end else if (run_len != RUN_LEN_MAX) begin
        run_len <= run_len + 1'b1;
      end
    end else if (decide && (in_paused || !in_run)) begin
      restart <= 1'b1;
    end
  end

  // Report frame events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.ev_frame <= 1'b0;
      cfg.ev_stopped <= 1'b0;
      cfg.ev_gap <= 1'b0;
      cfg.ev_stale <= 1'b0;
      cfg.ev_wrap <= 1'b0;
    end else begin
      cfg.ev_frame <= decide && keep;
      cfg.ev_stopped <= decide && !in_run;
      cfg.ev_gap <= decide && keep && has_last && !contiguous;
      cfg.ev_stale <= decide && in_run && stale;
      cfg.ev_wrap <= decide && keep && contiguous && in_index == '0;
    end
  end

  // Load serializer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_busy <= 1'b0;
      send_pos  <= '0;
    end else if (decide && keep) begin
      send_busy <= 1'b1;
      send_pos  <= '0;
    end else if (send_move) begin
      send_busy <= send_pos != POS_W'(N_CH - 1);
      send_pos  <= send_pos + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (decide && keep) begin
      send_samples <= in_samples;
      send_epoch   <= in_epoch;
      send_gap_lo  <= has_last ? last_index : in_index - 1'b1;
    end
  end

  // Emit channel beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (send_move) begin
      out_valid <= 1'b1;
    end else if (samples.ready) begin
      out_valid <= 1'b0;
    end
  end

  // The serializer always holds the last kept frame, so its index and run length
  // come straight from the tracking registers.
  always_ff @(posedge clk) begin
    if (send_move) begin
      out_beat.ch <= CH_W'(send_pos);
      out_beat.sample <= send_samples[send_pos];
      out_beat.index <= last_index;
      out_beat.tag <= index_to_tag(last_index) - TAG_W'(cfg.cable_delay[send_pos]);
      out_beat.run_len <= run_len;
      out_beat.epoch <= send_epoch;
      out_beat.gap_lo <= send_gap_lo;
    end
  end

  assign samples.valid = out_valid;
  assign samples.data  = out_beat;

endmodule
