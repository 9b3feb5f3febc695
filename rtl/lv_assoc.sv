// Association unit

module lv_assoc #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter bit PHASE = 1'b0,
    parameter int unsigned MIN_ARRIVALS = 5,
    parameter type msg_type = lv_pkg::det_msg_t,
    parameter type job_type = lv_pkg::job_t
) (
    input logic clk,
    input logic rst_n,
    lv_cfg_if.assoc cfg,
    lv_geom_if.assoc geom,
    lv_stream_if.sink msgs,
    lv_stream_if.source jobs
);

  import lv_pkg::*;

  // Widths
  localparam int unsigned OFFSET_W = 34;
  localparam int unsigned GUARD_W = 16;
  localparam int unsigned LIMIT_W = 21;
  localparam int unsigned CODE_IDX_W = (N_CODES > 1) ? $clog2(N_CODES) : 1;
  localparam int unsigned CH_IDX_W = (N_CH > 1) ? $clog2(N_CH) : 1;
  localparam int unsigned SPACING_W = $clog2(CLOSE_SPACING);
  localparam int unsigned JOB_LEVEL_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned FLIGHT_W = 2;
  localparam int unsigned RESERVE_W = JOB_LEVEL_W + 1;
  localparam int unsigned BANK_JOBS_W = $clog2(JOB_DEPTH + 4);
  localparam int unsigned MSG_BUFFER_DEPTH = 2;
  localparam int unsigned MSG_LEVEL_W = $clog2(MSG_BUFFER_DEPTH + 1);
  localparam int unsigned CLOSE_LEVEL_W = $clog2(N_CODES + 1);
  localparam int unsigned PIECE_W = TAG_W / 3;
  localparam int unsigned BEHIND_W = 34;

  // Fixed terms of the window limits, in samples
  localparam int unsigned GUARD_BASE = 2 * 8 + CABLE_RANGE_SAMPLES;
  localparam int unsigned EXTENT_BASE = CABLE_RANGE_SAMPLES;
  localparam int unsigned CLOSE_BASE = CLOSE_MARGIN;

  typedef logic signed [TAG_W-1:0] tag_diff_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;

  // Tag difference in three pieces, the upper two for either borrow
  typedef struct packed {
    logic [PIECE_W-1:0] high;
    logic [PIECE_W-1:0] high_less;
    logic [PIECE_W:0]   mid;
    logic [PIECE_W:0]   mid_less;
    logic [PIECE_W:0]   low;
  } split_diff_t;

  // Borrows of each piece, the upper two for either borrow in
  typedef struct packed {
    logic high;
    logic high_less;
    logic mid;
    logic mid_less;
    logic low;
  } split_borrow_t;

  typedef struct packed {
    logic marker;
    logic [CODE_W-1:0] code;
    logic [CH_W-1:0] ch;
    epoch_t epoch;
    logic cut;
    logic overflow;
    logic opening;
    logic bank;
    logic check_gap;
    epoch_t enable_count;
  } op_t;

  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic aborted;
  } close_req_t;

  // Message buffer
  msg_type head;
  logic head_valid;
  logic head_pop;
  logic buffer_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The buffer only breaks the ready path, so its level is not needed.
  logic [MSG_LEVEL_W-1:0] buffer_level;
  // verilator lint_on UNUSEDSIGNAL

  lv_fifo #(
      .payload_t(msg_type),
      .DEPTH(MSG_BUFFER_DEPTH)
  ) u_msg_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msgs.valid),
      .in_ready(buffer_ready),
      .in_data(msgs.data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .level(buffer_level)
  );

  assign msgs.ready = buffer_ready && rst_n;

  // Window state
  logic [N_CODES-1:0] win_open;
  logic [N_CODES-1:0] win_queued;
  logic [N_CODES-1:0] win_bank;
  logic [N_CODES-1:0] win_gap;
  logic [N_CODES-1:0] win_duplicate;
  logic [N_CODES-1:0] win_overflow;
  logic [N_CODES-1:0][N_CH-1:0] win_mask;
  logic [N_CODES-1:0][CH_W-1:0] win_ref_ch;
  tag_t win_t_a[N_CODES];
  offset_t win_offset[N_CODES][N_CH];

  // Last discontinuity
  logic last_valid;
  tag_t last_lo;
  tag_t last_hi;

  // Pipeline registers
  logic a_valid;
  op_t a_op;
  tag_t a_time;
  tag_t a_base;
  tag_t a_gap_lo;
  tag_t a_gap_hi;
  offset_t a_ref_offset;
  logic [CH_W-1:0] a_ref_ch;
  logic [CODE_LEN_W-1:0] a_len;
  logic [W_DET_W-1:0] a_w_det;
  logic [LIMIT_W-1:0] a_window;

  logic b_valid;
  op_t b_op;
  tag_t b_time;
  split_diff_t b_split_time;
  split_diff_t b_split_lo;
  split_diff_t b_split_hi;
  split_borrow_t b_borrow_lo;
  split_borrow_t b_borrow_hi;
  split_borrow_t b_borrow_span;
  offset_t b_ref_offset;
  logic [CH_W-1:0] b_ref_ch;
  logic [GUARD_W-1:0] b_guard;
  logic [LIMIT_W-1:0] b_window;
  logic [LIMIT_W-1:0] b_extent;
  logic [LIMIT_W-1:0] b_close;

  logic c_valid;
  op_t c_op;
  tag_t c_time;
  offset_t c_offset;
  logic c_in_window;
  logic c_overlap;
  logic c_due;
  logic c_earlier;

  // Codes held by the pipeline
  logic [N_CODES-1:0] code_busy;
  logic [BANKS-1:0] opener_bank_busy;

  always_comb begin
    code_busy = '0;
    opener_bank_busy = '0;
    for (int c = 0; c < N_CODES; c++) begin
      code_busy[c] = (a_valid && a_op.code == CODE_W'(c)) || (b_valid && b_op.code == CODE_W'(c))
          || (c_valid && c_op.code == CODE_W'(c));
    end
    for (int b = 0; b < BANKS; b++) begin
      opener_bank_busy[b] = (a_valid && a_op.opening && a_op.bank == b[0])
          || (b_valid && b_op.opening && b_op.bank == b[0])
          || (c_valid && c_op.opening && c_op.bank == b[0]);
    end
  end

  // Close queue head
  logic close_head_valid;
  close_req_t close_head;
  logic [N_CODES-1:0] close_head_hit;

  always_comb begin
    close_head_hit = '0;
    for (int c = 0; c < N_CODES; c++) begin
      close_head_hit[c] = close_head_valid && close_head.code == CODE_W'(c);
    end
  end

  // Issue, one arrival or one window of a marker per cycle
  logic [CODE_W-1:0] scan_code;
  logic head_marker;
  logic [CODE_W-1:0] issue_code;
  logic [N_CODES-1:0] issue_hit;
  logic issue_blocked;
  logic issue;
  logic [CODE_IDX_W-1:0] issue_idx;

  assign head_marker = head.kind == MSG_MARKER;
  assign issue_code  = head_marker ? scan_code : head.code;

  always_comb begin
    issue_hit = '0;
    for (int c = 0; c < N_CODES; c++) issue_hit[c] = issue_code == CODE_W'(c);
  end

  // Hold arrivals until the close of their own window has left, an abort included
  // Markers also wait while any abort is due and not yet queued, so that no
  // close under the close rule taken after the abort can leave ahead of it.
  logic [N_CODES-1:0] abort_due;

  assign issue_blocked = |(issue_hit & (code_busy | close_head_hit
      | ((win_queued | abort_due) & {N_CODES{!head_marker}}))) || (head_marker && abort_due != '0);
  assign issue = head_valid && !issue_blocked;
  assign head_pop = issue && (!head_marker || scan_code == CODE_W'(N_CODES - 1));
  assign issue_idx = (issue_hit != '0) ? CODE_IDX_W'(issue_code) : '0;

  // Read the window and form its limits
  logic issue_open;
  logic issue_opening;
  logic issue_bank;
  logic [CH_W-1:0] issue_ref_ch;
  logic [CODE_LEN_W-1:0] issue_len;
  logic [WIN_W-1:0] issue_window;

  assign issue_open = win_open[issue_idx];
  assign issue_opening = !head_marker && !issue_open;
  assign issue_bank = issue_opening ? geom.current : win_bank[issue_idx];
  assign issue_ref_ch = win_ref_ch[issue_idx];
  assign issue_len = cfg.code_len[issue_idx];
  assign issue_window = geom.window[issue_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_code <= '0;
    end else if (issue && head_marker) begin
      scan_code <= (scan_code == CODE_W'(N_CODES - 1)) ? '0 : scan_code + 1'b1;
    end
  end

  // Remember the last discontinuity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (head_pop && head_marker && head.disc) begin
      last_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head_marker && head.disc) begin
      last_lo <= head.gap_lo;
      last_hi <= head.gap_hi;
    end
  end

  // Stage A
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      a_op.marker <= head_marker;
      a_op.code <= issue_code;
      a_op.ch <= head.ch;
      a_op.epoch <= head.epoch;
      a_op.cut <= head.cut;
      a_op.overflow <= head.overflow;
      a_op.opening <= issue_opening;
      a_op.bank <= issue_bank;
      a_op.check_gap <= head_marker ? head.disc : last_valid;
      a_op.enable_count <= head.enable_count;
      a_time <= head.time_tag;
      a_base <= issue_opening ? head.time_tag : win_t_a[issue_idx];
      a_gap_lo <= head_marker ? head.gap_lo : last_lo;
      a_gap_hi <= head_marker ? head.gap_hi : last_hi;
      a_ref_offset <= win_offset[issue_idx][issue_ref_ch[CH_IDX_W-1:0]];
      a_ref_ch <= issue_ref_ch;
      a_len <= issue_len;
      a_w_det <= cfg.w_det;
      a_window <= LIMIT_W'(issue_window);
    end
  end

  // Stage B, differences from the anchor and the window limits
  // Each difference is cut into 20-bit pieces, the upper two formed for
  // either borrow, and stage C picks them. A 60-bit subtract does not fit the
  // cycle.
  function automatic split_diff_t split_diff(input tag_t a, input tag_t b);
    logic [  PIECE_W:0] a_low;
    logic [  PIECE_W:0] b_low;
    logic [  PIECE_W:0] a_mid;
    logic [  PIECE_W:0] b_mid;
    logic [PIECE_W-1:0] a_high;
    logic [PIECE_W-1:0] b_high;

    a_low = {1'b0, a[0+:PIECE_W]};
    b_low = {1'b0, b[0+:PIECE_W]};
    a_mid = {1'b0, a[PIECE_W+:PIECE_W]};
    b_mid = {1'b0, b[PIECE_W+:PIECE_W]};
    a_high = a[TAG_W-1-:PIECE_W];
    b_high = b[TAG_W-1-:PIECE_W];

    split_diff.low = a_low - b_low;
    split_diff.mid = a_mid - b_mid;
    split_diff.mid_less = a_mid - b_mid - 1'b1;
    split_diff.high = a_high - b_high;
    split_diff.high_less = a_high - b_high - 1'b1;
  endfunction

  // Take the pieces by the borrows, the top bit of each lower piece
  function automatic tag_diff_t join_diff(input split_diff_t d);
    logic [PIECE_W:0] mid;
    mid = d.low[PIECE_W] ? d.mid_less : d.mid;
    return {mid[PIECE_W] ? d.high_less : d.high, mid[PIECE_W-1:0], d.low[PIECE_W-1:0]};
  endfunction

  function automatic split_borrow_t split_borrow(input tag_t a, input tag_t b);
    logic [PIECE_W-1:0] a_low;
    logic [PIECE_W-1:0] b_low;
    logic [PIECE_W-1:0] a_mid;
    logic [PIECE_W-1:0] b_mid;
    logic [PIECE_W-1:0] a_high;
    logic [PIECE_W-1:0] b_high;

    a_low = a[0+:PIECE_W];
    b_low = b[0+:PIECE_W];
    a_mid = a[PIECE_W+:PIECE_W];
    b_mid = b[PIECE_W+:PIECE_W];
    a_high = a[TAG_W-1-:PIECE_W];
    b_high = b[TAG_W-1-:PIECE_W];

    split_borrow.low = a_low < b_low;
    split_borrow.mid = a_mid < b_mid;
    split_borrow.mid_less = a_mid <= b_mid;
    split_borrow.high = a_high < b_high;
    split_borrow.high_less = a_high <= b_high;
  endfunction

  // Take the borrow out of the whole difference
  function automatic logic join_borrow(input split_borrow_t w);
    logic mid;
    mid = w.low ? w.mid_less : w.mid;
    return mid ? w.high_less : w.high;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_op <= a_op;
      b_time <= a_time;
      b_split_time <= split_diff(a_time, a_base);
      b_split_lo <= split_diff(a_gap_lo, a_base);
      b_split_hi <= split_diff(a_gap_hi, a_base);
      b_borrow_lo <= split_borrow(a_gap_lo, a_base);
      b_borrow_hi <= split_borrow(a_gap_hi, a_base);
      b_borrow_span <= split_borrow(a_gap_hi, a_gap_lo);
      b_ref_offset <= a_ref_offset;
      b_ref_ch <= a_ref_ch;
      b_guard <= GUARD_W'({a_len, 5'b0}) + GUARD_W'({a_w_det, 3'b0}) + GUARD_W'(GUARD_BASE);
    end
  end

  // Window limits, widened in the phase build
  // The phase build adds W/16 + 2 samples, so an element a full aperture
  // behind the first still lands inside when the sound speed is slow.
  if (PHASE) begin : g_limits_wide
    localparam int unsigned SPAN_PAD = 2;

    logic [LIMIT_W-1:0] a_widen;

    assign a_widen = a_window >> 4;

    always_ff @(posedge clk) begin
      if (a_valid) begin
        b_window <= a_window + a_widen + LIMIT_W'(SPAN_PAD);
        b_extent <= a_window + a_widen + LIMIT_W'({a_len, 5'b0}) + LIMIT_W'(EXTENT_BASE + SPAN_PAD);
        b_close <= a_window + a_widen + LIMIT_W'({a_len, 6'b0}) + LIMIT_W'({a_w_det, 3'b0})
            + LIMIT_W'(CLOSE_BASE + SPAN_PAD);
      end
    end
  end else begin : g_limits
    always_ff @(posedge clk) begin
      if (a_valid) begin
        b_window <= a_window;
        b_extent <= a_window + LIMIT_W'({a_len, 5'b0}) + LIMIT_W'(EXTENT_BASE);
        b_close <= a_window + LIMIT_W'({a_len, 6'b0}) + LIMIT_W'({a_w_det, 3'b0}) + LIMIT_W'(CLOSE_BASE);
      end
    end
  end

  // Stage C, compare against the limits
  tag_diff_t b_diff_time;
  tag_diff_t b_diff_lo;
  tag_diff_t b_diff_hi;
  tag_diff_t low_edge;
  tag_diff_t window_edge;
  tag_diff_t extent_edge;
  tag_diff_t close_edge;
  offset_t   b_offset;

  assign b_diff_time = join_diff(b_split_time);
  assign b_diff_lo = join_diff(b_split_lo);
  assign b_diff_hi = join_diff(b_split_hi);
  assign low_edge = -tag_diff_t'({b_guard, {FRAC_W{1'b0}}});
  assign window_edge = tag_diff_t'({b_window, {FRAC_W{1'b0}}});
  assign extent_edge = tag_diff_t'({b_extent, {FRAC_W{1'b0}}});
  assign close_edge = tag_diff_t'({b_close, {FRAC_W{1'b0}}});
  assign b_offset = b_diff_time[OFFSET_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  // Read the gap and marker differences as far as a gap can reach
  // The unsigned test t_a - gap_lo <= G + (gap_hi - gap_lo) holds when t_a
  // lies inside the gap, or else when t_a - gap_hi is within G. t_a lies inside
  // when (gap_lo - t_a) + (gap_hi - gap_lo) carries, which is the parity of the
  // three borrows, so no 60-bit sum or compare is formed. A marker reads as
  // behind the window only within 2**34 of it, so that one past a gap of
  // 2**47 - 1 samples still lies after the window.
  logic lo_borrow;
  logic hi_borrow;
  logic span_borrow;
  logic inside_gap;
  logic after_gap;
  logic before_gap;
  logic marker_behind;

  assign lo_borrow = join_borrow(b_borrow_lo);
  assign hi_borrow = join_borrow(b_borrow_hi);
  assign span_borrow = join_borrow(b_borrow_span);
  assign inside_gap = lo_borrow ^ hi_borrow ^ span_borrow;
  assign after_gap = b_diff_hi[TAG_W-1] && b_diff_hi >= low_edge;
  assign before_gap = unsigned'(b_diff_lo) <= unsigned'(extent_edge);
  assign marker_behind = &b_diff_time[TAG_W-1:BEHIND_W];

  always_ff @(posedge clk) begin
    if (b_valid) begin
      c_op <= b_op;
      c_time <= b_time;
      c_offset <= b_offset;
      c_in_window <= b_diff_time >= low_edge && b_diff_time <= window_edge;
      c_overlap <= inside_gap || after_gap || before_gap;
      c_due <= !marker_behind && unsigned'(b_diff_time) > unsigned'(close_edge);
      c_earlier <= b_offset < b_ref_offset || (b_offset == b_ref_offset && b_op.ch < b_ref_ch);
    end
  end

  // Commit decisions
  logic [CODE_IDX_W-1:0] c_idx;
  logic [CH_IDX_W-1:0] c_ch_idx;
  logic c_code_ok;
  logic c_ch_ok;
  logic arrival_live;
  logic arrival_allowed;
  logic [N_CODES-1:0] abort_held;
  logic marker_live;
  logic do_open;
  logic do_add;
  logic do_duplicate;
  logic do_drop;
  logic do_mark_gap;
  logic do_close;

  if (N_CODES < 2 ** CODE_W) begin : g_code_check
    assign c_code_ok = c_op.code < CODE_W'(N_CODES);
  end else begin : g_code_full
    assign c_code_ok = 1'b1;
  end

  if (N_CH < 2 ** CH_W) begin : g_ch_check
    assign c_ch_ok = c_op.ch < CH_W'(N_CH);
  end else begin : g_ch_full
    assign c_ch_ok = 1'b1;
  end
  assign c_idx = c_code_ok ? CODE_IDX_W'(c_op.code) : '0;
  assign c_ch_idx = c_ch_ok ? CH_IDX_W'(c_op.ch) : '0;

  // Keep an abort due until it is queued, also when RUN or the enable returns first
  always_comb begin
    for (int c = 0; c < N_CODES; c++) begin
      abort_due[c] = win_open[c] && !win_queued[c] && (abort_held[c] || !cfg.run || !cfg.code_en[c]);
    end
  end

  // Count each code's disables as the detector does, so both copies agree every cycle
  logic [N_CODES-1:0] code_en_q;
  epoch_t enable_count[N_CODES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_en_q <= '0;
      for (int c = 0; c < N_CODES; c++) enable_count[c] <= '0;
    end else begin
      code_en_q <= cfg.code_en;
      for (int c = 0; c < N_CODES; c++) begin
        if (code_en_q[c] && !cfg.code_en[c]) enable_count[c] <= enable_count[c] + 1'b1;
      end
    end
  end

  assign arrival_live = c_valid && !c_op.marker;
  assign arrival_allowed = cfg.run && c_code_ok && c_ch_ok && cfg.code_en[c_idx]
      && c_op.epoch == cfg.epoch && c_op.enable_count == enable_count[c_idx];
  assign do_open = arrival_live && arrival_allowed && c_op.opening;
  assign do_add = arrival_live && arrival_allowed && !c_op.opening && c_in_window
      && !win_mask[c_idx][c_ch_idx];
  assign do_duplicate = arrival_live && arrival_allowed && !c_op.opening && c_in_window
      && win_mask[c_idx][c_ch_idx];
  assign do_drop = arrival_live && !do_open && !do_add && !do_duplicate;

  // A window that is due to abort ignores markers until its abort is queued
  assign marker_live = c_valid && c_op.marker && c_code_ok && win_open[c_idx] && !win_queued[c_idx]
      && !abort_due[c_idx];
  assign do_mark_gap = marker_live && c_op.check_gap && c_overlap && !c_due;
  assign do_close = marker_live && c_due;

  // Queue closes, markers first, then aborts in code order
  logic abort_push;
  logic [CODE_W-1:0] abort_code;
  logic close_push;
  close_req_t close_req;
  logic fire;
  // verilator lint_off UNUSEDSIGNAL
  // The close queue holds each code at most once, so it always has room. The
  // checker watches close_ready.
  logic close_ready;
  logic [CLOSE_LEVEL_W-1:0] close_level;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    abort_code = '0;
    for (int c = N_CODES - 1; c >= 0; c--) begin
      if (abort_due[c]) abort_code = CODE_W'(c);
    end
  end

  // Queue no abort while an earlier marker is still in the pipeline, so that its close leaves first
  logic marker_ahead;

  assign marker_ahead = (a_valid && a_op.marker) || (b_valid && b_op.marker);
  assign abort_push = (abort_due != '0) && !do_close && !marker_ahead;
  assign close_push = do_close || abort_push;
  assign close_req.code = do_close ? c_op.code : abort_code;
  assign close_req.aborted = !do_close;

  // Hold the aborts not queued this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_held <= '0;
    end else begin
      for (int c = 0; c < N_CODES; c++) begin
        abort_held[c] <= abort_due[c] && !(abort_push && abort_code == CODE_W'(c));
      end
    end
  end

  lv_fifo #(
      .payload_t(close_req_t),
      .DEPTH(N_CODES)
  ) u_close_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(close_push),
      .in_ready(close_ready),
      .in_data(close_req),
      .out_valid(close_head_valid),
      .out_ready(fire),
      .out_data(close_head),
      .level(close_level)
  );

  // Fire closes at least CLOSE_SPACING cycles apart with room reserved in the job queue
  logic [SPACING_W-1:0] spacing;
  logic [FLIGHT_W-1:0] jobs_in_flight;
  logic [JOB_LEVEL_W-1:0] job_level;
  logic job_room;
  logic [CODE_IDX_W-1:0] fire_idx;
  logic job_push;

  assign job_room = RESERVE_W'(job_level) + RESERVE_W'(jobs_in_flight) < RESERVE_W'(JOB_DEPTH);
  assign fire = close_head_valid && spacing == '0 && job_room && !(|(close_head_hit & code_busy));
  assign fire_idx = CODE_IDX_W'(close_head.code);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing <= '0;
      jobs_in_flight <= '0;
    end else begin
      if (fire) begin
        spacing <= SPACING_W'(CLOSE_SPACING - 1);
      end else if (spacing != '0) begin
        spacing <= spacing - 1'b1;
      end
      jobs_in_flight <= jobs_in_flight + FLIGHT_W'(fire) - FLIGHT_W'(job_push);
    end
  end

  // Update control state of the windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_open <= '0;
      win_queued <= '0;
      win_bank <= '0;
      win_gap <= '0;
      win_duplicate <= '0;
      win_overflow <= '0;
      win_mask <= '0;
    end else begin
      if (do_open) begin
        win_open[c_idx] <= 1'b1;
        win_bank[c_idx] <= c_op.bank;
        win_gap[c_idx] <= c_op.cut || (c_op.check_gap && c_overlap);
        win_duplicate[c_idx] <= 1'b0;
        win_overflow[c_idx] <= c_op.overflow;
        win_mask[c_idx] <= '0;
        win_mask[c_idx][c_ch_idx] <= 1'b1;
      end

      if (do_add) begin
        win_mask[c_idx][c_ch_idx] <= 1'b1;
        if (c_op.cut) win_gap[c_idx] <= 1'b1;
        if (c_op.overflow) win_overflow[c_idx] <= 1'b1;
      end

      if (do_duplicate) win_duplicate[c_idx] <= 1'b1;

      if (do_mark_gap) win_gap[c_idx] <= 1'b1;

      if (close_push) win_queued[close_req.code[CODE_IDX_W-1:0]] <= 1'b1;

      if (fire) begin
        win_open[fire_idx]   <= 1'b0;
        win_queued[fire_idx] <= 1'b0;
      end
    end
  end

  // Store tags as offsets from the anchor
  always_ff @(posedge clk) begin
    if (do_open) begin
      win_t_a[c_idx] <= c_time;
      win_ref_ch[c_idx] <= c_op.ch;
      win_offset[c_idx][c_ch_idx] <= '0;
    end

    if (do_add) begin
      win_offset[c_idx][c_ch_idx] <= c_offset;
      if (c_earlier) win_ref_ch[c_idx] <= c_op.ch;
    end
  end

  // Carry the arrival phase beside the tag
  logic [N_CH-1:0][TURN_W-1:0] fire_phase;

  if (PHASE) begin : g_phase
    turn_t a_phase;
    turn_t b_phase;
    turn_t c_phase;
    turn_t win_phase[N_CODES][N_CH];

    always_ff @(posedge clk) begin
      if (issue) a_phase <= head.phase;
      if (a_valid) b_phase <= a_phase;
      if (b_valid) c_phase <= b_phase;
    end

    always_ff @(posedge clk) begin
      if (do_open || do_add) win_phase[c_idx][c_ch_idx] <= c_phase;
    end

    always_comb begin
      for (int ch = 0; ch < N_CH; ch++) fire_phase[ch] = win_phase[fire_idx][ch];
    end
  end else begin : g_no_phase
    assign fire_phase = '0;
  end

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg.ev_arr_dropped <= 1'b0;
      cfg.ev_duplicate   <= 1'b0;
    end else begin
      cfg.ev_arr_dropped <= do_drop;
      cfg.ev_duplicate   <= do_duplicate;
    end
  end

  // Form jobs
  localparam int unsigned WORD_W = RANGE_W + DT_W;

  logic [N_CH-1:0][OFFSET_W-1:0] fire_offset;
  logic word_write;
  logic [CH_IDX_W-1:0] word_ch;
  logic [WORD_W-1:0] word_data;
  job_type job_header;

  always_comb begin
    for (int ch = 0; ch < N_CH; ch++) fire_offset[ch] = win_offset[fire_idx][ch];
  end

  lv_assoc_job #(
      .N_CH(N_CH),
      .OFFSET_W(OFFSET_W),
      .PHASE(PHASE),
      .MIN_ARRIVALS(MIN_ARRIVALS),
      .job_type(job_type)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .fire(fire),
      .fire_code(close_head.code),
      .fire_bank(win_bank[fire_idx]),
      .fire_t_a(win_t_a[fire_idx]),
      .fire_ref_ch(win_ref_ch[fire_idx]),
      .fire_offset(fire_offset),
      .fire_mask(win_mask[fire_idx]),
      .fire_phase(fire_phase),
      .fire_gap(win_gap[fire_idx]),
      .fire_aborted(close_head.aborted),
      .fire_duplicate(win_duplicate[fire_idx]),
      .fire_overflow(win_overflow[fire_idx]),
      .fire_scale(geom.scale[win_bank[fire_idx]]),
      .cycle(cfg.cycle),
      .word_write(word_write),
      .word_ch(word_ch),
      .word_data(word_data),
      .push(job_push),
      .header(job_header)
  );

  // Job queue
  // verilator lint_off UNUSEDSIGNAL
  // Room is reserved before a close fires, so a push always finds the queue
  // ready. The checker watches job_ready.
  logic job_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic job_pop;

  lv_assoc_queue #(
      .N_CH(N_CH),
      .PHASE(PHASE),
      .job_type(job_type)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .word_write(word_write),
      .word_ch(word_ch),
      .word_data(word_data),
      .push(job_push),
      .header(job_header),
      .level(job_level),
      .room(job_ready),
      .jobs(jobs)
  );

  assign job_pop = jobs.valid && jobs.ready;

  // Hold banks for open windows and unsolved jobs
  logic [BANK_JOBS_W-1:0] bank_jobs[BANKS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) bank_jobs[b] <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        bank_jobs[b] <= bank_jobs[b] + BANK_JOBS_W'(fire && win_bank[fire_idx] == b[0])
            - BANK_JOBS_W'(job_pop && jobs.data.bank == b[0]);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      geom.assoc_busy[b] = bank_jobs[b] != '0 || opener_bank_busy[b]
          || |(win_open & (b[0] ? win_bank : ~win_bank));
    end
  end

endmodule
