// BPSK matched-filter correlator

module lv_corr #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter int unsigned MAX_TAPS = 2044,
    parameter int unsigned MIN_READS = 256
) (
    input logic clk,
    input logic rst_n,
    lv_cfg_if.corr cfg,
    lv_stream_if.sink baseband,
    lv_stream_if.source corr
);

  import lv_pkg::*;

  // Delay line and schedule sizes
  localparam int unsigned MAX_LEN = MAX_TAPS / SAMPLES_PER_CHIP;
  localparam int unsigned TAPS_MAX = MAX_LEN * SAMPLES_PER_CHIP;
  localparam int unsigned READS_MAX = (TAPS_MAX > MIN_READS) ? TAPS_MAX : MIN_READS;
  localparam int unsigned LINE_DEPTH = 2 ** $clog2(MAX_TAPS + 1);
  localparam int unsigned LINE_W = 2 * BB_W;
  localparam int unsigned ADDR_W = $clog2(LINE_DEPTH);
  localparam int unsigned TAP_W = $clog2(READS_MAX + 1);
  localparam int unsigned FILL_W = $clog2(TAPS_MAX + 1);
  localparam int unsigned CMP_W = (TAP_W > CODE_LEN_W + 2) ? TAP_W : CODE_LEN_W + 2;
  localparam int unsigned POS_W = TAP_W - 2;
  localparam int unsigned CH_IDX_W = (N_CH > 1) ? $clog2(N_CH) : 1;
  localparam int unsigned CODE_IDX_W = (N_CODES > 1) ? $clog2(N_CODES) : 1;

  // Chip table layout
  localparam int unsigned CHIP_WORD_W = 32;
  localparam int unsigned CHIP_WORDS = CHIP_BITS / CHIP_WORD_W;
  localparam int unsigned WORD_SEL_W = $clog2(CHIP_WORDS);
  localparam int unsigned BIT_SEL_W = $clog2(CHIP_WORD_W);

  // Arithmetic widths
  localparam int unsigned SPAN_W = CODE_LEN_W + 6;
  localparam int unsigned HALF_W = BB_W / 2;
  localparam int unsigned SQUARE_W = 2 * HALF_W;
  localparam int unsigned CROSS_SHIFT = HALF_W + 1;
  localparam int unsigned CROSS_LO_W = SQUARE_W - CROSS_SHIFT;
  localparam int unsigned POWER_LO_W = SQUARE_W + 2;
  localparam int unsigned TAP_ENERGY_W = 2 * BB_W;
  localparam int unsigned POWER_HI_W = TAP_ENERGY_W - SQUARE_W;
  localparam int unsigned ENERGY_LO_W = ENERGY_W / 2;
  localparam int unsigned ENERGY_HI_W = ENERGY_W - ENERGY_LO_W;
  localparam int unsigned TAP_HI_W = TAP_ENERGY_W - ENERGY_LO_W;
  localparam int unsigned TAG_INDEX_W = TAG_W - FRAC_W;
  localparam int unsigned TAG_LO_W = TAG_INDEX_W / 2;
  localparam int unsigned TAG_HI_W = TAG_INDEX_W - TAG_LO_W;
  localparam int unsigned LANE_LO_W = ACC_W / 2;
  localparam int unsigned LANE_HI_W = ACC_W - LANE_LO_W;
  localparam int unsigned LATE_W = BB_W - LANE_LO_W;
  localparam int unsigned LEN_LEVELS = $clog2(N_CODES);
  localparam int unsigned LEN_LEAVES = 2 ** LEN_LEVELS;

  // Pipeline stages, in cycles after a read is issued
  localparam int unsigned ST_DATA = 2;
  localparam int unsigned ST_TAP = 3;
  localparam int unsigned ST_CHIP = 4;
  localparam int unsigned ST_LO = 6;
  localparam int unsigned ST_HI = 7;
  localparam int unsigned ST_LANE = 7;
  localparam int unsigned ST_LANE_HI = 8;
  localparam int unsigned ST_DONE = 9;
  localparam int unsigned LANE_DELAY = ST_LANE - ST_TAP;

  // The tail registers hold a channel-sample until its capture, ST_DONE cycles after its last read
  if (MIN_READS < 2 * ST_DONE) begin : g_min_reads
    $error("lv_corr: MIN_READS must be at least %0d", 2 * ST_DONE);
  end

  typedef struct packed {
    logic [CH_W-1:0] ch;
    index_t index;
    run_len_t run_len;
    epoch_t epoch;
    index_t gap_lo;
  } sample_meta_t;

  typedef struct packed {
    logic valid;
    logic fetch;
    logic first;
    logic last;
    logic [TAP_W-1:0] tap;
    logic [CH_IDX_W-1:0] ch;
  } tap_mark_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] ci;
    logic signed [ACC_W-1:0] cq;
    logic [ENERGY_W-1:0] energy;
    tag_t tag;
  } result_t;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_WRITE,
    ISSUE_READ
  } issue_state_e;

  // Link signals, named for the bound checker
  logic bb_valid;
  logic bb_ready;
  bb_beat_t bb_data;
  logic out_valid;
  logic out_ready;
  corr_beat_t out_data;

  assign bb_valid = baseband.valid;
  assign bb_data = baseband.data;
  assign baseband.ready = bb_ready;
  assign corr.valid = out_valid;
  assign corr.data = out_data;
  assign out_ready = corr.ready;

  // Input buffer

  logic accept_q;
  logic fifo_in_ready;
  logic fifo_valid;
  logic load;
  bb_beat_t fifo_data;
  // verilator lint_off UNUSEDSIGNAL
  // The fill level is read only by the bound checker.
  logic [1:0] fifo_level;
  // verilator lint_on UNUSEDSIGNAL

  // Hold ready low through reset and the cycle after it
  always_ff @(posedge clk) begin
    if (!rst_n) accept_q <= 1'b0;
    else accept_q <= 1'b1;
  end

  assign bb_ready = fifo_in_ready && accept_q;

  lv_fifo #(
      .payload_t(bb_beat_t),
      .DEPTH(2)
  ) u_in_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(bb_valid && accept_q),
      .in_ready(fifo_in_ready),
      .in_data(bb_data),
      .out_valid(fifo_valid),
      .out_ready(load),
      .out_data(fifo_data),
      .level(fifo_level)
  );

  // Code configuration

  logic [N_CODES-1:0][CODE_LEN_W-1:0] len_q;
  logic [N_CODES-1:0] len_zero_q;
  logic [N_CODES-1:0][SPAN_W-1:0] span_q;
  logic [N_CODES-1:0][CODE_LEN_W+1:0] code_last_q;
  logic [CODE_LEN_W-1:0] len_tree[LEN_LEVELS+1][LEN_LEAVES];
  logic [CODE_LEN_W-1:0] len_max;
  logic [CODE_LEN_W-1:0] len_max_q;
  logic [TAP_W-1:0] taps_q;
  logic [TAP_W-1:0] last_tap_q;
  logic [N_CODES-1:0][CODE_LEN_W-1:0] len_clamped;

  // Clamp lengths to what the delay line holds
  for (genvar c = 0; c < N_CODES; c++) begin : g_clamp
    if (MAX_LEN < 2 ** CODE_LEN_W - 1) begin : g_limit
      assign len_clamped[c] = (cfg.code_len[c] > CODE_LEN_W'(MAX_LEN)) ?
          CODE_LEN_W'(MAX_LEN) : cfg.code_len[c];
    end else begin : g_pass
      assign len_clamped[c] = cfg.code_len[c];
    end
  end

  // Find the longest code by pairs
  always_comb begin
    len_tree = '{default: '0};
    for (int c = 0; c < N_CODES; c++) len_tree[0][c] = len_q[c];
    for (int l = 0; l < LEN_LEVELS; l++) begin
      for (int n = 0; n < (LEN_LEAVES >> (l + 1)); n++) begin
        len_tree[l+1][n] = (len_tree[l][2*n] > len_tree[l][2*n+1]) ?
            len_tree[l][2*n] : len_tree[l][2*n+1];
      end
    end
  end

  assign len_max = len_tree[LEN_LEVELS][0];

  // Register lengths, tag spans and the read count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_q <= '0;
      len_zero_q <= '1;
      span_q <= '0;
      code_last_q <= '0;
      len_max_q <= '0;
      taps_q <= '0;
      last_tap_q <= TAP_W'(MIN_READS - 1);
    end else begin
      for (int c = 0; c < N_CODES; c++) begin
        len_q[c] <= len_clamped[c];
        len_zero_q[c] <= len_q[c] == '0;
        span_q[c] <= {1'b0, len_q[c], 5'b0} - SPAN_W'(SAMPLES_PER_CHIP);
        code_last_q[c] <= {len_q[c], 2'b00} - 1'b1;
      end
      len_max_q <= len_max;
      taps_q <= TAP_W'({len_max_q, 2'b00});
      if (TAP_W'({len_max_q, 2'b00}) > TAP_W'(MIN_READS)) begin
        last_tap_q <= TAP_W'({len_max_q, 2'b00}) - 1'b1;
      end else begin
        last_tap_q <= TAP_W'(MIN_READS - 1);
      end
    end
  end

  // Read schedule

  issue_state_e issue_state;
  logic [TAP_W-1:0] tap;
  logic [ADDR_W-1:0] line_addr;
  logic [CH_IDX_W-1:0] issue_ch;
  logic [FILL_W-1:0] issue_fill;
  logic signed [BB_W-1:0] issue_i;
  logic signed [BB_W-1:0] issue_q;
  sample_meta_t issue_meta;
  sample_meta_t tail_meta;
  tag_t issue_tag;
  tag_t tail_tag;
  logic [N_CH-1:0][ADDR_W-1:0] head;
  logic [N_CH-1:0][FILL_W-1:0] fill;
  logic [1:0] inflight;
  logic reading;
  logic writing;
  logic last_read;
  logic fetch;
  logic issue_free;
  logic room;
  logic capture;
  logic out_empty;
  logic [CH_IDX_W-1:0] load_ch;
  logic [ADDR_W-1:0] load_addr;
  logic [FILL_W-1:0] load_fill;

  assign reading = issue_state == ISSUE_READ;
  assign writing = issue_state == ISSUE_WRITE;
  assign last_read = reading && tap >= last_tap_q;
  assign fetch = reading && CMP_W'(tap) < CMP_W'(issue_fill) && tap < taps_q;

  // Start a channel-sample once the previous one can reach the output buffer
  assign issue_free = issue_state == ISSUE_IDLE || last_read;
  assign room = inflight == 2'd0 || (inflight == 2'd1 && out_empty);
  assign load = issue_free && fifo_valid && room;

  assign load_ch = CH_IDX_W'(fifo_data.ch);
  assign load_addr = head[load_ch] + 1'b1;
  assign load_fill = (fill[load_ch] == FILL_W'(TAPS_MAX)) ? fill[load_ch] : fill[load_ch] + 1'b1;

  // Step the schedule
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= ISSUE_IDLE;
      tap <= '0;
      head <= '0;
      fill <= '0;
      inflight <= '0;
    end else begin
      unique case (issue_state)
        ISSUE_IDLE: if (load) issue_state <= ISSUE_WRITE;
        ISSUE_WRITE: issue_state <= ISSUE_READ;
        ISSUE_READ: begin
          if (last_read) issue_state <= load ? ISSUE_WRITE : ISSUE_IDLE;
        end
        default: issue_state <= ISSUE_IDLE;
      endcase

      if (writing) tap <= '0;
      else if (reading) tap <= tap + 1'b1;

      if (load) begin
        head[load_ch] <= load_addr;
        fill[load_ch] <= load_fill;
      end

      inflight <= inflight + 2'(load) - 2'(capture);
    end
  end

  // Capture the channel-sample being started
  always_ff @(posedge clk) begin
    if (load) begin
      issue_ch <= load_ch;
      issue_fill <= load_fill;
      issue_i <= fifo_data.i;
      issue_q <= fifo_data.q;
      issue_meta.ch <= fifo_data.ch;
      issue_meta.index <= fifo_data.index;
      issue_tag <= fifo_data.tag;
      issue_meta.run_len <= fifo_data.run_len;
      issue_meta.epoch <= fifo_data.epoch;
      issue_meta.gap_lo <= fifo_data.gap_lo;
    end
    if (last_read) begin
      tail_meta <= issue_meta;
      tail_tag  <= issue_tag;
    end
  end

  // Walk the line from the new sample back, newest first
  always_ff @(posedge clk) begin
    if (load) line_addr <= load_addr;
    else if (reading) line_addr <= line_addr - 1'b1;
  end

  // Delay lines

  logic [N_CH-1:0][LINE_W-1:0] line_rdata;

  for (genvar ch = 0; ch < N_CH; ch++) begin : g_line
    lv_ram_sp #(
        .DEPTH(LINE_DEPTH),
        .WIDTH(LINE_W)
    ) u_line (
        .clk(clk),
        .rst_n(rst_n),
        .ce((writing || fetch) && issue_ch == CH_IDX_W'(ch)),
        .we(writing),
        .addr(line_addr),
        .wdata({issue_i, issue_q}),
        .rdata(line_rdata[ch])
    );
  end

  // Tap markers

  tap_mark_t mark[1:ST_DONE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 1; s <= ST_DONE; s++) mark[s] <= '0;
    end else begin
      mark[1].valid <= reading;
      mark[1].fetch <= fetch;
      mark[1].first <= tap == '0;
      mark[1].last <= last_read;
      mark[1].tap <= tap;
      mark[1].ch <= issue_ch;
      for (int s = 2; s <= ST_DONE; s++) mark[s] <= mark[s-1];
    end
  end

  // Tap energy

  logic [LINE_W-1:0] tap_q;
  logic signed [BB_W-1:0] tap_i;
  logic signed [BB_W-1:0] tap_q_part;
  logic [SQUARE_W-1:0] square_hi_i;
  logic [SQUARE_W-1:0] square_lo_i;
  logic signed [SQUARE_W-1:0] cross_i;
  logic [SQUARE_W-1:0] square_hi_q;
  logic [SQUARE_W-1:0] square_lo_q;
  logic signed [SQUARE_W-1:0] cross_q;
  logic [POWER_LO_W-1:0] power_lo;
  logic [POWER_HI_W-1:0] power_hi;
  logic [TAP_ENERGY_W-1:0] tap_energy_q;
  logic [ENERGY_LO_W-1:0] energy_lo;
  logic [TAP_HI_W-1:0] energy_hi_in;
  logic energy_carry;
  logic [ENERGY_HI_W-1:0] energy_hi;
  logic [N_CODES-1:0] grab_lo_q;
  logic [N_CODES-1:0] grab_hi_q;
  logic [N_CODES-1:0][ENERGY_LO_W-1:0] code_energy_lo;
  logic [N_CODES-1:0][ENERGY_HI_W-1:0] code_energy_hi;

  function automatic logic [SQUARE_W-1:0] square_high(input logic signed [HALF_W-1:0] high);
    return SQUARE_W'(high * high);
  endfunction

  function automatic logic [SQUARE_W-1:0] square_low(input logic [HALF_W-1:0] low);
    return SQUARE_W'(low * low);
  endfunction

  function automatic logic signed [SQUARE_W-1:0] cross_product(input logic signed [HALF_W-1:0] high,
                                                               input logic [HALF_W-1:0] low);
    logic signed [HALF_W:0] low_signed;
    low_signed = {1'b0, low};
    return SQUARE_W'(high * low_signed);
  endfunction

  // Select the channel's word, zero where the line holds no sample yet
  always_ff @(posedge clk) begin
    if (mark[ST_DATA].valid && mark[ST_DATA].fetch) tap_q <= line_rdata[mark[ST_DATA].ch];
    else tap_q <= '0;
  end

  assign tap_i = tap_q[LINE_W-1-:BB_W];
  assign tap_q_part = tap_q[BB_W-1:0];

  // Square each part as h^2, h*l and l^2 of its halves
  always_ff @(posedge clk) begin
    square_hi_i <= square_high(tap_i[BB_W-1:HALF_W]);
    square_lo_i <= square_low(tap_i[HALF_W-1:0]);
    cross_i <= cross_product(tap_i[BB_W-1:HALF_W], tap_i[HALF_W-1:0]);
    square_hi_q <= square_high(tap_q_part[BB_W-1:HALF_W]);
    square_lo_q <= square_low(tap_q_part[HALF_W-1:0]);
    cross_q <= cross_product(tap_q_part[BB_W-1:HALF_W], tap_q_part[HALF_W-1:0]);
  end

  // Add the terms below and above bit 24 apart to keep the carry chains short
  always_ff @(posedge clk) begin
    power_lo <= POWER_LO_W'(square_lo_i) + POWER_LO_W'(square_lo_q)
        + POWER_LO_W'({cross_i[CROSS_LO_W-1:0], CROSS_SHIFT'(0)})
        + POWER_LO_W'({cross_q[CROSS_LO_W-1:0], CROSS_SHIFT'(0)});
    power_hi <= square_hi_i + square_hi_q + POWER_HI_W'(cross_i >>> CROSS_LO_W)
        + POWER_HI_W'(cross_q >>> CROSS_LO_W);
  end

  // Join the halves
  always_ff @(posedge clk) begin
    tap_energy_q <= {power_hi, SQUARE_W'(0)} + TAP_ENERGY_W'(power_lo);
  end

  // Accumulate the low half, then the high half a cycle later
  always_ff @(posedge clk) begin
    if (mark[ST_LO].valid) begin
      if (mark[ST_LO].first) begin
        {energy_carry, energy_lo} <= {1'b0, tap_energy_q[ENERGY_LO_W-1:0]};
      end else begin
        {energy_carry, energy_lo} <= {1'b0, energy_lo} + (ENERGY_LO_W + 1)'(tap_energy_q[ENERGY_LO_W-1:0]);
      end
      energy_hi_in <= tap_energy_q[TAP_ENERGY_W-1:ENERGY_LO_W];
    end
    if (mark[ST_HI].valid) begin
      if (mark[ST_HI].first) begin
        energy_hi <= ENERGY_HI_W'(energy_hi_in) + ENERGY_HI_W'(energy_carry);
      end else begin
        energy_hi <= energy_hi + ENERGY_HI_W'(energy_hi_in) + ENERGY_HI_W'(energy_carry);
      end
    end
  end

  // Keep each code's sum at its last tap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grab_lo_q <= '0;
      grab_hi_q <= '0;
    end else begin
      for (int c = 0; c < N_CODES; c++) begin
        grab_lo_q[c] <= mark[ST_LO].valid && !len_zero_q[c] &&
            CMP_W'(mark[ST_LO].tap) == CMP_W'(code_last_q[c]);
      end
      grab_hi_q <= grab_lo_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < N_CODES; c++) begin
      if (grab_lo_q[c]) code_energy_lo[c] <= energy_lo;
      if (grab_hi_q[c]) code_energy_hi[c] <= energy_hi;
    end
  end

  // Chip selection

  logic [POS_W-1:0] chip_pos;
  logic [N_CODES-1:0] active_a;
  logic [N_CODES-1:0][CODE_LEN_W-1:0] chip_a;
  logic [N_CODES-1:0] active_b;
  logic [N_CODES-1:0][CHIP_WORD_W-1:0] word_b;
  logic [N_CODES-1:0][BIT_SEL_W-1:0] bit_b;
  logic [N_CODES-1:0] active_c;
  logic [N_CODES-1:0] negate_c;
  logic [N_CODES-1:0][CHIP_WORDS-1:0][CHIP_WORD_W-1:0] chip_words;

  // verilator lint_off UNUSEDSIGNAL
  // The two low tap bits pick the sample within a chip and do not select chips.
  logic [TAP_W-1:0] chip_tap;
  // verilator lint_on UNUSEDSIGNAL

  assign chip_words = cfg.code_chips;
  assign chip_tap   = mark[ST_CHIP].tap;
  assign chip_pos   = chip_tap[TAP_W-1:2];

  // Step from the last chip towards the first as taps get older
  always_ff @(posedge clk) begin
    for (int c = 0; c < N_CODES; c++) begin
      active_a[c] <= CMP_W'(chip_pos) < CMP_W'(len_q[c]);
      chip_a[c]   <= len_q[c] - 1'b1 - CODE_LEN_W'(chip_pos);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < N_CODES; c++) begin
      word_b[c] <= chip_words[c][chip_a[c][CODE_LEN_W-1-:WORD_SEL_W]];
      bit_b[c] <= chip_a[c][BIT_SEL_W-1:0];
      active_b[c] <= active_a[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < N_CODES; c++) begin
      negate_c[c] <= word_b[c][bit_b[c]];
      active_c[c] <= active_b[c];
    end
  end

  // Add/subtract lanes

  logic [LANE_DELAY-1:0][LINE_W-1:0] lane_tap_q;
  logic signed [BB_W-1:0] lane_i;
  logic signed [BB_W-1:0] lane_q;
  logic [LANE_LO_W-1:0] term_i_lo[N_CODES];
  logic [LANE_LO_W-1:0] term_q_lo[N_CODES];
  logic [LANE_LO_W-1:0] base_i_lo[N_CODES];
  logic [LANE_LO_W-1:0] base_q_lo[N_CODES];
  logic [N_CODES-1:0] carry_in;
  logic [LANE_LO_W-1:0] acc_i_lo[N_CODES];
  logic [LANE_LO_W-1:0] acc_q_lo[N_CODES];
  logic [N_CODES-1:0] carry_i;
  logic [N_CODES-1:0] carry_q;
  logic signed [LATE_W-1:0] late_i;
  logic signed [LATE_W-1:0] late_q;
  logic [N_CODES-1:0] late_active;
  logic [N_CODES-1:0] late_negate;
  logic [LANE_HI_W-1:0] term_i_hi[N_CODES];
  logic [LANE_HI_W-1:0] term_q_hi[N_CODES];
  logic [LANE_HI_W-1:0] base_i_hi[N_CODES];
  logic [LANE_HI_W-1:0] base_q_hi[N_CODES];
  logic [LANE_HI_W-1:0] acc_i_hi[N_CODES];
  logic [LANE_HI_W-1:0] acc_q_hi[N_CODES];

  // Delay taps to meet their chips
  always_ff @(posedge clk) begin
    lane_tap_q[0] <= tap_q;
    for (int s = 1; s < LANE_DELAY; s++) lane_tap_q[s] <= lane_tap_q[s-1];
  end

  assign lane_i = lane_tap_q[LANE_DELAY-1][LINE_W-1-:BB_W];
  assign lane_q = lane_tap_q[LANE_DELAY-1][BB_W-1:0];

  // Add the low halves, then the high halves with their carries a cycle later
  // Subtract as the inverted tap plus a carry-in, to keep one carry chain per lane.
  always_comb begin
    for (int c = 0; c < N_CODES; c++) begin
      term_i_lo[c] = '0;
      term_q_lo[c] = '0;
      if (active_c[c]) begin
        term_i_lo[c] = negate_c[c] ? ~lane_i[LANE_LO_W-1:0] : lane_i[LANE_LO_W-1:0];
        term_q_lo[c] = negate_c[c] ? ~lane_q[LANE_LO_W-1:0] : lane_q[LANE_LO_W-1:0];
      end
      carry_in[c]  = active_c[c] && negate_c[c];
      base_i_lo[c] = mark[ST_LANE].first ? '0 : acc_i_lo[c];
      base_q_lo[c] = mark[ST_LANE].first ? '0 : acc_q_lo[c];
    end
  end

  always_ff @(posedge clk) begin
    if (mark[ST_LANE].valid) begin
      for (int c = 0; c < N_CODES; c++) begin
        {carry_i[c], acc_i_lo[c]} <= {1'b0, base_i_lo[c]} + {1'b0, term_i_lo[c]}
            + (LANE_LO_W + 1)'(carry_in[c]);
        {carry_q[c], acc_q_lo[c]} <= {1'b0, base_q_lo[c]} + {1'b0, term_q_lo[c]}
            + (LANE_LO_W + 1)'(carry_in[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    late_i <= lane_i[BB_W-1:LANE_LO_W];
    late_q <= lane_q[BB_W-1:LANE_LO_W];
    late_active <= active_c;
    late_negate <= negate_c;
  end

  always_comb begin
    for (int c = 0; c < N_CODES; c++) begin
      term_i_hi[c] = '0;
      term_q_hi[c] = '0;
      if (late_active[c]) begin
        term_i_hi[c] = late_negate[c] ? ~LANE_HI_W'(late_i) : LANE_HI_W'(late_i);
        term_q_hi[c] = late_negate[c] ? ~LANE_HI_W'(late_q) : LANE_HI_W'(late_q);
      end
      base_i_hi[c] = mark[ST_LANE_HI].first ? '0 : acc_i_hi[c];
      base_q_hi[c] = mark[ST_LANE_HI].first ? '0 : acc_q_hi[c];
    end
  end

  always_ff @(posedge clk) begin
    if (mark[ST_LANE_HI].valid) begin
      for (int c = 0; c < N_CODES; c++) begin
        acc_i_hi[c] <= base_i_hi[c] + term_i_hi[c] + LANE_HI_W'(carry_i[c]);
        acc_q_hi[c] <= base_q_hi[c] + term_q_hi[c] + LANE_HI_W'(carry_q[c]);
      end
    end
  end

  // Output buffer

  logic done;
  logic capture_wait;
  logic [CODE_IDX_W-1:0] out_code;
  logic out_last;
  sample_meta_t out_meta;
  result_t results[N_CODES];
  logic [N_CODES-1:0][TAG_INDEX_W-1:0] span_index;
  logic [N_CODES-1:0][TAG_LO_W:0] tag_lo_q;
  logic [N_CODES-1:0] span_sign_q;
  logic [N_CODES-1:0][TAG_HI_W-1:0] tag_hi_q;

  assign done = mark[ST_DONE].valid && mark[ST_DONE].last;
  assign out_empty = !out_valid;
  assign capture = (done || capture_wait) && out_empty;
  assign out_last = out_code == CODE_IDX_W'(N_CODES - 1);

  // Hand results over once the buffer has drained
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_wait <= 1'b0;
      out_valid <= 1'b0;
      out_code <= '0;
    end else begin
      capture_wait <= (done || capture_wait) && !capture;
      if (capture) begin
        out_valid <= 1'b1;
        out_code  <= '0;
      end else if (out_valid && out_ready) begin
        out_valid <= !out_last;
        out_code  <= out_code + 1'b1;
      end
    end
  end

  // Take each code's span off the tail tag, low half first
  // The tail tag settles the cycle after the last read, and the difference two
  // cycles later, well before the capture.
  always_comb begin
    for (int c = 0; c < N_CODES; c++) begin
      span_index[c] = TAG_INDEX_W'(signed'(span_q[c]));
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < N_CODES; c++) begin
      tag_lo_q[c] <= {1'b0, tail_tag[FRAC_W+:TAG_LO_W]} - {1'b0, span_index[c][TAG_LO_W-1:0]};
      span_sign_q[c] <= span_index[c][TAG_INDEX_W-1];
      tag_hi_q[c] <= tail_tag[TAG_W-1-:TAG_HI_W] - {TAG_HI_W{span_sign_q[c]}}
          - TAG_HI_W'(tag_lo_q[c][TAG_LO_W]);
    end
  end

  // Load every code's result, then shift one out per beat
  always_ff @(posedge clk) begin
    if (capture) begin
      out_meta <= tail_meta;
      for (int c = 0; c < N_CODES; c++) begin
        results[c].ci <= {acc_i_hi[c], acc_i_lo[c]};
        results[c].cq <= {acc_q_hi[c], acc_q_lo[c]};
        results[c].energy <= len_zero_q[c] ? '0 : {code_energy_hi[c], code_energy_lo[c]};
        results[c].tag <= {tag_hi_q[c], tag_lo_q[c][TAG_LO_W-1:0], tail_tag[FRAC_W-1:0]};
      end
    end else if (out_valid && out_ready) begin
      for (int c = 0; c + 1 < N_CODES; c++) results[c] <= results[c+1];
    end
  end

  always_comb begin
    out_data.code = CODE_W'(out_code);
    out_data.ch = out_meta.ch;
    out_data.i = results[0].ci;
    out_data.q = results[0].cq;
    out_data.energy = results[0].energy;
    out_data.index = out_meta.index;
    out_data.tag = results[0].tag;
    out_data.run_len = out_meta.run_len;
    out_data.epoch = out_meta.epoch;
    out_data.gap_lo = out_meta.gap_lo;
    out_data.last = out_last;
  end

endmodule
