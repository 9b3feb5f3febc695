// Detector

module lv_detect #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter bit PHASE = 1'b0,
    parameter type msg_type = lv_pkg::det_msg_t
) (
    input logic clk,
    input logic rst_n,

    lv_cfg_if.detect cfg,

    lv_stream_if.sink   corr,
    lv_stream_if.source msgs
);

  import lv_pkg::*;
  import lv_detect_pkg::*;

  localparam int unsigned N_DET = N_CH * N_CODES;
  localparam int unsigned DET_W = $clog2(N_DET);
  localparam int unsigned HIST_DEPTH = N_DET * CFAR_CELLS;
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int unsigned STATE_W = $bits(det_state_t);
  localparam int unsigned TURNS_W = $bits(det_turns_t);
  localparam int unsigned WORD_W = PHASE ? STATE_W + TURNS_W : STATE_W;
  localparam int unsigned MSG_DEPTH = 8;
  localparam int unsigned MSG_LEVEL_W = $clog2(MSG_DEPTH + 1);
  localparam int unsigned MSGS_PER_UPDATE = 2;
  localparam int unsigned HELD_RUN = 8;
  localparam int unsigned TAG_LOW_W = TAG_W / 2;
  localparam int unsigned SAMPLE_SHIFT = FRAC_W + 3;
  localparam int unsigned DELTA_SHIFT = 3;

  // Slot schedule, in phases from the start of a slot. Each stage holds one update for a whole
  // slot, and the arithmetic behind it runs as free-running registers that settle well inside it.
  localparam logic [PHASE_W-1:0] PH_STATE_READ = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] PH_STATE_CAPTURE = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] PH_HIST_READ = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] PH_HIST_CAPTURE = PHASE_W'(5);
  localparam logic [PHASE_W-1:0] PH_ARRIVAL = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] PH_MARKER = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] PH_STATE_WRITE = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] PH_HIST_WRITE = PHASE_W'(10);
  localparam logic [PHASE_W-1:0] PH_CORDIC = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] PH_LAST = PHASE_W'(PHASES - 1);

  // History cells read per update, by age
  localparam int unsigned HIST_READS = 4;
  localparam logic [SLOT_W-1:0] HIST_BACK[HIST_READS] = '{
      SLOT_W'(1),
      SLOT_W'(2),
      SLOT_W'(CFAR_GUARD),
      SLOT_W'(CFAR_CELLS)
  };

  typedef logic [DET_W-1:0] det_t;

  // Fields kept after the sample enters the decision
  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic [CH_W-1:0] ch;
    epoch_t epoch;
    run_len_t run_len;
    index_t index;
    index_t gap_lo;
    logic last;
  } sample_info_t;

  // Configuration views with full-size indices
  logic [MAX_CODES-1:0] code_en;
  logic [MAX_CODES-1:0][CODE_LEN_W-1:0] code_len;
  logic run_q;
  logic run_rise;

  // Enable counts, one per code
  logic [N_CODES-1:0] code_en_q;
  epoch_t [N_CODES-1:0] enable_count;
  epoch_t [MAX_CODES-1:0] enable_counts;

  // Slot timing
  logic [PHASE_W-1:0] phase;
  logic slot_end;

  // Intake
  det_t in_det;
  logic hazard;
  logic [1:0] ahead;
  logic room;
  logic take;

  // Stage 0: read state and history, form the power
  logic s0_valid;
  logic s0_kill;
  det_t s0_det;
  corr_beat_t s0_beat;
  det_state_t s0_raw;
  logic s0_fresh;
  logic [SLOT_W-1:0] s0_head;
  cell_t [HIST_READS-1:0] s0_hist;
  cell_t s0_cell;

  // Stage 1: decide
  logic s1_valid;
  logic s1_kill;
  det_t s1_det;
  sample_info_t s1_info;
  tag_t s1_tag;
  logic [ENERGY_W-1:0] s1_energy;
  det_state_t s1_state;
  det_turns_t s1_turns;
  cell_t [HIST_READS-1:0] s1_hist;
  cell_t s1_cell;
  det_state_t upd_next;
  // verilator lint_off UNUSEDSIGNAL
  // Only the phase build keeps the phases.
  det_turns_t upd_turns;
  turn_t upd_arrival_turn;
  // verilator lint_on UNUSEDSIGNAL
  det_arrival_t upd_arrival;
  logic upd_new_in_list;
  logic [CAND_POS_W-1:0] upd_new_pos;
  div_operands_t upd_operands;

  // Stage 2: divide
  logic s2_valid;
  logic s2_kill;
  det_t s2_det;
  sample_info_t s2_info;
  det_state_t s2_next;
  det_arrival_t s2_arrival;
  logic s2_new_in_list;
  logic [CAND_POS_W-1:0] s2_new_pos;
  cell_t s2_cell;
  logic [SLOT_W-1:0] s2_slot;
  delta_t div_delta;
  det_state_t s2_done_state;
  det_arrival_t s2_done_arrival;

  // Stage 3: write back and send
  logic s3_valid;
  logic s3_kill;
  det_t s3_det;
  sample_info_t s3_info;
  det_state_t s3_next;
  // verilator lint_off UNUSEDSIGNAL
  // The pending flag is settled in stage 2 and not read after it.
  det_arrival_t s3_arrival;
  // verilator lint_on UNUSEDSIGNAL
  cell_t s3_cell;
  logic [SLOT_W-1:0] s3_slot;
  logic s3_live;
  tag_t offset_term;
  tag_t delta_term;
  logic [TAG_LOW_W+1:0] tag_low;
  tag_t arrival_tag;
  tag_t held_time;
  tag_t marker_time;

  // Phase pipeline, tied off without the phase build
  // verilator lint_off UNUSEDSIGNAL
  // The checker reads these in both builds.
  logic cordic_start;
  logic cordic_valid;
  det_turns_t s3_turns;
  turn_t s3_arrival_turn;
  // verilator lint_on UNUSEDSIGNAL

  // Detector validity
  logic [N_DET-1:0] det_valid;
  logic state_write;

  // Memories
  logic state_ce;
  logic state_we;
  logic [DET_W-1:0] state_addr;
  det_state_t state_rdata;
  logic [WORD_W-1:0] word_wdata;
  logic [WORD_W-1:0] word_rdata;
  logic hist_ce;
  logic hist_we;
  logic [HIST_ADDR_W-1:0] hist_addr;
  cell_t hist_rdata;

  // Messages
  logic push_arrival;
  logic push_marker;
  logic msg_in_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The intake credit check keeps room for every message in flight, and the checker asserts it.
  logic msg_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  msg_type msg_in;
  det_msg_t arrival_msg;
  det_msg_t marker_msg;
  det_msg_t msg_plain;
  logic msg_out_valid;
  logic [MSG_LEVEL_W-1:0] msg_level;

  // Detector number of a code and channel
  function automatic det_t det_of(input logic [CODE_W-1:0] code, input logic [CH_W-1:0] ch);
    return det_t'(int'(code) * N_CH + int'(ch));
  endfunction

  // Updates in flight for a code that is disabled, or across RUN rising, leave no state
  function automatic logic kill_now(input logic [CODE_W-1:0] code);
    return run_rise || !code_en[code];
  endfunction

  assign code_en  = MAX_CODES'(cfg.code_en);
  assign code_len = (MAX_CODES * CODE_LEN_W)'(cfg.code_len);
  assign run_rise = cfg.run && !run_q;

  always_ff @(posedge clk) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= cfg.run;
  end

  // Advance a code's count after the first cycle in which its enable reads clear. An arrival sent
  // in that cycle keeps the old count, and association, which judges it later, sees the new one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_en_q <= '0;
      enable_count <= '0;
    end else begin
      code_en_q <= code_en[N_CODES-1:0];
      for (int code = 0; code < N_CODES; code++) begin
        if (code_en_q[code] && !code_en[code]) enable_count[code] <= enable_count[code] + 1'b1;
      end
    end
  end

  assign enable_counts = (MAX_CODES * EPOCH_W)'(enable_count);

  // Count phases of the slot
  always_ff @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else phase <= slot_end ? '0 : phase + 1'b1;
  end

  assign slot_end = phase == PH_LAST;

  // Take a beat when its detector is not in flight and two messages per update in flight have room
  assign in_det = det_of(corr.data.code, corr.data.ch);
  assign hazard = (s0_valid && s0_det == in_det) || (s1_valid && s1_det == in_det)
      || (s2_valid && s2_det == in_det);
  assign ahead = 2'(s0_valid) + 2'(s1_valid) + 2'(s2_valid);
  assign room = (MSG_LEVEL_W + 2)'(msg_level) + (MSG_LEVEL_W + 2)'(MSGS_PER_UPDATE) * (
      (MSG_LEVEL_W + 2)'(ahead) + 1'b1) <= (MSG_LEVEL_W + 2)'(MSG_DEPTH);
  assign corr.ready = rst_n && slot_end && room && !hazard;
  assign take = corr.valid && corr.ready;

  // Advance the stages once per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s0_kill  <= 1'b0;
      s1_kill  <= 1'b0;
      s2_kill  <= 1'b0;
      s3_kill  <= 1'b0;
    end else if (slot_end) begin
      s0_valid <= take;
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s0_kill  <= kill_now(corr.data.code);
      s1_kill  <= s0_kill || kill_now(s0_beat.code);
      s2_kill  <= s1_kill || kill_now(s1_info.code);
      s3_kill  <= s2_kill || kill_now(s2_info.code);
    end else begin
      s0_kill <= s0_kill || kill_now(s0_beat.code);
      s1_kill <= s1_kill || kill_now(s1_info.code);
      s2_kill <= s2_kill || kill_now(s2_info.code);
      s3_kill <= s3_kill || kill_now(s3_info.code);
    end
  end

  // Stage 0
  always_ff @(posedge clk) begin
    if (take) begin
      s0_beat <= corr.data;
      s0_det  <= in_det;
    end
    if (phase == PH_STATE_CAPTURE) s0_raw <= state_rdata;
    for (int k = 0; k < HIST_READS; k++) begin
      if (phase == PH_HIST_CAPTURE + PHASE_W'(k)) s0_hist[k] <= hist_rdata;
    end
  end

  // An entry never written since reset, RUN rising, disabling or another epoch starts fresh
  assign s0_fresh = !det_valid[s0_det] || s0_raw.epoch != s0_beat.epoch;
  assign s0_head  = s0_fresh ? '0 : s0_raw.head;

  lv_detect_power u_power (
      .clk(clk),
      .ci(s0_beat.i),
      .cq(s0_beat.q),
      .level(s0_cell)
  );

  // Stage 1
  always_ff @(posedge clk) begin
    if (slot_end) begin
      s1_det <= s0_det;
      s1_info.code <= s0_beat.code;
      s1_info.ch <= s0_beat.ch;
      s1_info.epoch <= s0_beat.epoch;
      s1_info.run_len <= s0_beat.run_len;
      s1_info.index <= s0_beat.index;
      s1_info.gap_lo <= s0_beat.gap_lo;
      s1_info.last <= s0_beat.last;
      s1_tag <= s0_beat.tag;
      s1_energy <= s0_beat.energy;
      s1_hist <= s0_hist;
      s1_cell <= s0_cell;
      if (s0_fresh) begin
        s1_state <= '0;
        s1_state.epoch <= s0_beat.epoch;
        s1_state.mode <= MODE_IDLE;
      end else begin
        s1_state <= s0_raw;
      end
    end
  end

  lv_detect_update #(
      .PHASE(PHASE)
  ) u_update (
      .clk(clk),
      .state(s1_state),
      .turns(s1_turns),
      .level(s1_cell),
      .prev_1(s1_hist[0]),
      .prev_2(s1_hist[1]),
      .back_8(s1_hist[2]),
      .back_32(s1_hist[3]),
      .tag(s1_tag),
      .run_len(s1_info.run_len),
      .energy(s1_energy),
      .code_len(code_len[s1_info.code]),
      .w_det(cfg.w_det),
      .holdoff(cfg.holdoff),
      .alpha(cfg.cfar_alpha),
      .floor_mant(cfg.cfar_floor_mant),
      .floor_exp(cfg.cfar_floor_exp),
      .gate_shift(cfg.gate_shift),
      .next_state(upd_next),
      .next_turns(upd_turns),
      .arrival_turn(upd_arrival_turn),
      .arrival(upd_arrival),
      .new_in_list(upd_new_in_list),
      .new_pos(upd_new_pos),
      .operands(upd_operands)
  );

  // Stage 2
  always_ff @(posedge clk) begin
    if (slot_end) begin
      s2_det <= s1_det;
      s2_info <= s1_info;
      s2_next <= upd_next;
      s2_arrival <= upd_arrival;
      s2_new_in_list <= upd_new_in_list;
      s2_new_pos <= upd_new_pos;
      s2_cell <= s1_cell;
      s2_slot <= s1_state.head;
    end
  end

  lv_detect_divider u_divider (
      .clk(clk),
      .rst_n(rst_n),
      .start(slot_end),
      .operands(upd_operands),
      .delta(div_delta)
  );

  // Place the delta of the new peak
  always_comb begin
    s2_done_state   = s2_next;
    s2_done_arrival = s2_arrival;
    if (s2_new_in_list) s2_done_state.cands[s2_new_pos].delta = div_delta;
    if (s2_arrival.pending) s2_done_arrival.delta = div_delta;
  end

  // Stage 3
  always_ff @(posedge clk) begin
    if (slot_end) begin
      s3_det <= s2_det;
      s3_info <= s2_info;
      s3_next <= s2_done_state;
      s3_arrival <= s2_done_arrival;
      s3_cell <= s2_cell;
      s3_slot <= s2_slot;
    end
  end

  assign s3_live = s3_valid && !s3_kill;

  // Time the arrival, open tag + 32768 * offset + 8 * delta, in two halves. A window only spans
  // clean updates, so its tags step by exactly one baseband sample from the open tag.
  assign offset_term = tag_t'(s3_arrival.offset) << SAMPLE_SHIFT;
  assign delta_term = tag_t'(signed'(s3_arrival.delta)) << DELTA_SHIFT;

  always_ff @(posedge clk) begin
    tag_low <= (TAG_LOW_W + 2)'(s3_arrival.open_tag[TAG_LOW_W-1:0])
        + (TAG_LOW_W + 2)'(offset_term[TAG_LOW_W-1:0])
        + (TAG_LOW_W + 2)'(delta_term[TAG_LOW_W-1:0]);
    arrival_tag <= {
      s3_arrival.open_tag[TAG_W-1:TAG_LOW_W] + offset_term[TAG_W-1:TAG_LOW_W]
          + delta_term[TAG_W-1:TAG_LOW_W] + (TAG_W - TAG_LOW_W)'(tag_low[TAG_LOW_W+1:TAG_LOW_W]),
      tag_low[TAG_LOW_W-1:0]
    };
  end

  // Hold progress at the gap until every channel has seen the new run
  always_comb begin
    if (s3_info.run_len == '0) marker_time = index_to_tag(s3_info.gap_lo);
    else if (s3_info.run_len < RUN_LEN_W'(HELD_RUN)) marker_time = held_time;
    else marker_time = index_to_tag(s3_info.index);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) held_time <= '0;
    else if (push_marker && s3_info.run_len == '0) held_time <= index_to_tag(s3_info.gap_lo);
  end

  // Messages
  always_comb begin
    arrival_msg = '0;
    arrival_msg.kind = MSG_ARRIVAL;
    arrival_msg.code = s3_info.code;
    arrival_msg.ch = s3_info.ch;
    arrival_msg.time_tag = arrival_tag;
    arrival_msg.epoch = s3_info.epoch;
    arrival_msg.enable_count = enable_counts[s3_info.code];
    arrival_msg.cut = s3_arrival.cut;
    arrival_msg.overflow = s3_arrival.overflow;

    marker_msg = '0;
    marker_msg.kind = MSG_MARKER;
    marker_msg.ch = s3_info.ch;
    marker_msg.time_tag = marker_time;
    marker_msg.epoch = s3_info.epoch;
    marker_msg.disc = s3_info.run_len == '0;
    marker_msg.gap_lo = index_to_tag(s3_info.gap_lo);
    marker_msg.gap_hi = index_to_tag(s3_info.index);
  end

  assign push_arrival = s3_live && s3_arrival.valid && phase == PH_ARRIVAL;
  assign push_marker = s3_valid && s3_info.last && phase == PH_MARKER;
  assign msg_in_valid = push_arrival || push_marker;
  assign msg_plain = push_marker ? marker_msg : arrival_msg;

  lv_fifo #(
      .payload_t(msg_type),
      .DEPTH(MSG_DEPTH)
  ) u_msg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msg_in_valid),
      .in_ready(msg_in_ready),
      .in_data(msg_in),
      .out_valid(msg_out_valid),
      .out_ready(msgs.ready),
      .out_data(msgs.data),
      .level(msg_level)
  );

  assign msgs.valid = rst_n && msg_out_valid;

  // Carrier phase of the phase build
  if (PHASE) begin : g_turns
    turn_t cordic_turn;
    det_turns_t s0_raw_turns;
    turn_t s1_newest;
    turn_t s2_newest;
    turn_t [CANDIDATES-1:0] s2_cands;
    turn_t s2_arrival_turn;

    if ($bits(msg_type) != $bits(det_phase_msg_t)) begin : g_bad_msg
      $error("the phase build sends det_phase_msg_t");
    end

    // Measure the phase beside the power
    assign cordic_start = s0_valid && phase == PH_CORDIC;

    lv_cordic u_cordic (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(cordic_start),
        .in_i(s0_beat.i),
        .in_q(s0_beat.q),
        .out_valid(cordic_valid),
        .out_phase(cordic_turn)
    );

    // The phase arrives while its update is in stage 1 and is held until the next one
    always_ff @(posedge clk) begin
      if (phase == PH_STATE_CAPTURE) s0_raw_turns <= word_rdata[WORD_W-1:STATE_W];
      if (cordic_valid) s1_newest <= cordic_turn;
      if (slot_end) begin
        s1_turns <= s0_fresh ? '0 : s0_raw_turns;
        s2_newest <= s1_newest;
        s2_cands <= upd_turns.cands;
        s2_arrival_turn <= upd_arrival_turn;
        s3_turns.newest <= s2_newest;
        s3_turns.cands <= s2_cands;
        s3_arrival_turn <= s2_arrival_turn;
      end
    end

    assign word_wdata = {s3_turns, s3_next};
    assign state_rdata = word_rdata[STATE_W-1:0];
    assign msg_in = msg_type'(with_phase(msg_plain, push_marker ? '0 : s3_arrival_turn));
  end else begin : g_no_turns
    if ($bits(msg_type) != $bits(det_msg_t)) begin : g_bad_msg
      $error("the detector without phase sends det_msg_t");
    end

    assign s1_turns = '0;
    assign cordic_start = 1'b0;
    assign cordic_valid = 1'b0;
    assign s3_turns = '0;
    assign s3_arrival_turn = '0;
    assign word_wdata = s3_next;
    assign state_rdata = word_rdata;
    assign msg_in = msg_type'(msg_plain);
  end

  // Mark entries written in this run and epoch
  assign state_write = s3_live && phase == PH_STATE_WRITE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_valid <= '0;
    end else begin
      for (int code = 0; code < N_CODES; code++) begin
        for (int ch = 0; ch < N_CH; ch++) begin
          if (run_rise || !cfg.code_en[code]) det_valid[code*N_CH+ch] <= 1'b0;
          else if (state_write && s3_det == DET_W'(code * N_CH + ch))
            det_valid[code*N_CH+ch] <= 1'b1;
        end
      end
    end
  end

  // State memory: read in stage 0, written in stage 3
  always_comb begin
    state_ce   = 1'b0;
    state_we   = 1'b0;
    state_addr = s0_det;
    if (phase == PH_STATE_READ && s0_valid) begin
      state_ce = 1'b1;
    end else if (state_write) begin
      state_ce   = 1'b1;
      state_we   = 1'b1;
      state_addr = s3_det;
    end
  end

  lv_ram_sp #(
      .DEPTH(N_DET),
      .WIDTH(WORD_W)
  ) u_state_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ce(state_ce),
      .we(state_we),
      .addr(state_addr),
      .wdata(word_wdata),
      .rdata(word_rdata)
  );

  // History memory: four reads in stage 0, the new cell written in stage 3
  always_comb begin
    hist_ce   = 1'b0;
    hist_we   = 1'b0;
    hist_addr = {s0_det, s0_head};
    for (int k = 0; k < HIST_READS; k++) begin
      if (s0_valid && phase == PH_HIST_READ + PHASE_W'(k)) begin
        hist_ce   = 1'b1;
        hist_addr = {s0_det, s0_head - HIST_BACK[k]};
      end
    end
    if (s3_live && phase == PH_HIST_WRITE) begin
      hist_ce   = 1'b1;
      hist_we   = 1'b1;
      hist_addr = {s3_det, s3_slot};
    end
  end

  lv_ram_sp #(
      .DEPTH(HIST_DEPTH),
      .WIDTH(CELL_W)
  ) u_hist_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ce(hist_ce),
      .we(hist_we),
      .addr(hist_addr),
      .wdata(s3_cell),
      .rdata(hist_rdata)
  );

endmodule
