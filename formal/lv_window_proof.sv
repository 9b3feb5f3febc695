// Detector window proof

module lv_window_proof
  import lv_pkg::*;
  import lv_detect_pkg::*;
#(
    parameter int unsigned N_CH = 2,
    parameter int unsigned N_CODES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic       corr_valid,
    input corr_beat_t corr_data,
    input logic       msgs_ready,

    input logic                      run,
    input epoch_t                    epoch,
    input logic   [     N_CODES-1:0] code_en,
    input logic   [     ALPHA_W-1:0] cfar_alpha,
    input logic   [FLOOR_MANT_W-1:0] cfar_floor_mant,
    input logic   [  CELL_EXP_W-1:0] cfar_floor_exp,
    input logic   [GATE_SHIFT_W-1:0] gate_shift
);

  localparam int unsigned N_DET = N_CH * N_CODES;
  localparam int unsigned DET_W = $clog2(N_DET);
  localparam int unsigned CODE_IDX_W = (N_CODES > 1) ? $clog2(N_CODES) : 1;
  localparam int unsigned CH_IDX_W = (N_CH > 1) ? $clog2(N_CH) : 1;

  // Detector build
`ifdef WINDOW_PHASE
  localparam bit PHASE = 1'b1;
  typedef det_phase_msg_t msg_t;
`else
  localparam bit PHASE = 1'b0;
  typedef det_msg_t msg_t;
`endif

  // Start from reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Hold the static registers
  // Code lengths, W_DET and HOLDOFF are written only while RUN is low, so one
  // free value per run stands for them.
  logic [N_CODES-1:0][CODE_LEN_W-1:0] code_len;
  logic [W_DET_W-1:0] w_det;
  logic [HOLDOFF_W-1:0] holdoff;

  always_ff @(posedge clk) begin
    code_len <= code_len;
    w_det <= w_det;
    holdoff <= holdoff;
  end

  // Detector
  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(corr_beat_t)
  ) corr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(msg_t)
  ) msgs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign cfg.run = run;
  assign cfg.epoch = epoch;
  assign cfg.code_en = code_en;
  assign cfg.code_len = code_len;
  assign cfg.w_det = w_det;
  assign cfg.holdoff = holdoff;
  assign cfg.cfar_alpha = cfar_alpha;
  assign cfg.cfar_floor_mant = cfar_floor_mant;
  assign cfg.cfar_floor_exp = cfar_floor_exp;
  assign cfg.gate_shift = gate_shift;
  assign corr.valid = corr_valid;
  assign corr.data = corr_data;
  assign msgs.ready = msgs_ready;

  lv_detect #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .PHASE(PHASE),
      .msg_type(msg_t)
  ) u_detect (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .corr (corr),
      .msgs (msgs)
  );

  // Keep input beats in range
  always_comb begin
    assume (int'(corr_data.code) < N_CODES);
    assume (int'(corr_data.ch) < N_CH);
  end

  // Pick one detector
  logic [CODE_IDX_W-1:0] watch_code;
  logic [CH_IDX_W-1:0] watch_ch;
  logic [DET_W-1:0] watch_det;

  always_ff @(posedge clk) begin
    watch_code <= watch_code;
    watch_ch   <= watch_ch;
  end

  always_comb begin
    assume (int'(watch_code) < N_CODES);
    assume (int'(watch_ch) < N_CH);
  end

  assign watch_det = DET_W'(int'(watch_code) * N_CH + int'(watch_ch));

  // Window length N_w = 4L + W_DET, at least one update
  logic [HOLDOFF_W-1:0] window_len;
  logic [HOLDOFF_W-1:0] window_bound;

  assign window_len   = (HOLDOFF_W'(code_len[watch_code]) << 2) + HOLDOFF_W'(w_det);
  assign window_bound = (window_len == '0) ? HOLDOFF_W'(1) : window_len;

  // Follow the watched detector through its written states
  logic written;
  logic pushed;
  logic opens;
  logic continues;
  logic window_open;
  logic emitted;
  logic push_pending;
  logic [HOLDOFF_W-1:0] updates;
  logic window_live;
  logic push_live;

  assign written = u_detect.state_write && u_detect.s3_det == watch_det;
  assign pushed = u_detect.push_arrival && u_detect.s3_det == watch_det;
  assign opens = written && u_detect.s3_next.mode == MODE_WINDOW
      && u_detect.s3_next.count == HOLDOFF_W'(1);
  assign continues = written && u_detect.s3_next.mode == MODE_WINDOW && !opens;

  // A RUN rise or a disabled code clears the entry, and the window with it
  assign window_live = window_open && u_detect.det_valid[watch_det];
  assign push_live = push_pending && u_detect.det_valid[watch_det];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      emitted <= 1'b0;
      push_pending <= 1'b0;
      updates <= '0;
    end else begin
      if (pushed) begin
        emitted <= 1'b1;
        push_pending <= 1'b1;
      end
      if (written) begin
        push_pending <= 1'b0;
        window_open  <= u_detect.s3_next.mode == MODE_WINDOW;
        if (opens) begin
          emitted <= 1'b0;
          updates <= HOLDOFF_W'(1);
        end else if (continues) begin
          updates <= updates + 1'b1;
        end
      end
    end
  end

  // One arrival per window, sent by the update that closes it
  always @(posedge clk) begin
    if (rst_n && pushed) begin
      assert (window_live);
      assert (!emitted);
      assert (u_detect.arrival_msg.code == CODE_W'(watch_code));
      assert (u_detect.arrival_msg.ch == CH_W'(watch_ch));
    end
    if (rst_n && written && push_live) begin
      assert (u_detect.s3_next.mode != MODE_WINDOW);
    end
  end

  // Every window closes within N_w updates
  always @(posedge clk) begin
    if (rst_n && continues) begin
      assert (window_live);
      assert (u_detect.s3_next.count == updates + 1'b1);
      assert (u_detect.s3_next.count <= window_bound);
    end
  end

  // Place the watched detector's state
  // These invariants make the checks above provable by induction. The state
  // sits in the state RAM, or in one pipeline stage at a time, and the stage
  // copies agree with the RAM word they were read from.
  localparam logic [PHASE_W-1:0] PHASE_CAPTURED = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] PHASE_PUSH = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] PHASE_WRITE = PHASE_W'(4);

  det_state_t stored;
  logic stored_open;
  logic [PHASE_W-1:0] phase;
  logic [3:0] holds;
  logic [3:0] live;

  assign stored = u_detect.u_state_ram.g_flops.mem[watch_det][$bits(det_state_t)-1:0];
  assign stored_open = u_detect.det_valid[watch_det] && stored.mode == MODE_WINDOW;
  assign phase = u_detect.phase;
  assign holds = {
    u_detect.s3_valid && u_detect.s3_det == watch_det,
    u_detect.s2_valid && u_detect.s2_det == watch_det,
    u_detect.s1_valid && u_detect.s1_det == watch_det,
    u_detect.s0_valid && u_detect.s0_det == watch_det
  };
  assign live = holds & ~{u_detect.s3_kill, u_detect.s2_kill, u_detect.s1_kill, u_detect.s0_kill};

  // Next state of an open window: one more update, or closed
  function automatic logic steps(input det_state_t next, input logic [HOLDOFF_W-1:0] count);
    return next.mode != MODE_WINDOW || next.count == HOLDOFF_W'(1)
        || (stored_open && next.count == count + 1'b1 && count < window_bound);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // The tracker follows the RAM word
      assert (window_live == stored_open);
      assert (!stored_open || stored.count == updates);
      assert (!stored_open || (updates != '0 && updates <= window_bound));
      assert (!window_live || !emitted || push_live);
      assert (!push_live || (live[3] && phase > PHASE_PUSH && phase <= PHASE_WRITE));
      assert (!push_live || u_detect.s3_next.mode != MODE_WINDOW);
      assert ($countones(holds) <= 1);
      assert (!holds[0] || (u_detect.s0_beat.code == CODE_W'(watch_code)
          && u_detect.s0_beat.ch == CH_W'(watch_ch)));
      assert (!holds[1] || (u_detect.s1_info.code == CODE_W'(watch_code)
          && u_detect.s1_info.ch == CH_W'(watch_ch)));
      assert (!holds[2] || (u_detect.s2_info.code == CODE_W'(watch_code)
          && u_detect.s2_info.ch == CH_W'(watch_ch)));
      assert (!holds[3] || (u_detect.s3_info.code == CODE_W'(watch_code)
          && u_detect.s3_info.ch == CH_W'(watch_ch)));

      // Stage 0 reads the word, stage 1 holds it
      if (live[0] && phase >= PHASE_CAPTURED && !u_detect.s0_fresh) begin
        assert ((u_detect.s0_raw.mode == MODE_WINDOW) == stored_open);
        assert (!stored_open || u_detect.s0_raw.count == stored.count);
      end
      if (live[1] && u_detect.s1_state.mode == MODE_WINDOW) begin
        assert (stored_open);
        assert (u_detect.s1_state.count == stored.count);
      end
      if (live[1] && phase >= PHASE_CAPTURED) begin
        assert (steps(u_detect.upd_next, u_detect.s1_state.count));
        assert (!u_detect.upd_arrival.valid || (u_detect.s1_state.mode == MODE_WINDOW
            && u_detect.upd_next.mode != MODE_WINDOW));
      end

      // Stages 2 and 3 hold the next word until it is written
      if (live[2]) begin
        assert (steps(u_detect.s2_next, stored.count));
        assert (!u_detect.s2_arrival.valid || (stored_open && u_detect.s2_next.mode != MODE_WINDOW));
      end
      if (live[3] && phase <= PHASE_WRITE) begin
        assert (steps(u_detect.s3_next, stored.count));
      end
      if (live[3] && phase <= PHASE_PUSH) begin
        assert (!u_detect.s3_arrival.valid || (stored_open && u_detect.s3_next.mode != MODE_WINDOW));
        assert (!emitted || !window_live);
      end
    end
  end

  // Reach an arrival from the watched detector
  always @(posedge clk) begin
    if (rst_n) begin
      cover (pushed);
    end
  end

endmodule
