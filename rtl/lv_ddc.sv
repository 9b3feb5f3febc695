// Digital down-converter

module lv_ddc #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    lv_cfg_if.ddc cfg,

    lv_stream_if.sink   samples,
    lv_stream_if.source baseband
);

  import lv_pkg::*;

  `include "lv_ddc_tables.svh"

  // History layout
  // Every channel owns one slot more than the filter span, so the next frame can
  // write its samples while the filter still reads the previous window.
  localparam int unsigned SLOTS = 64;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned BANK_CHANNELS = 2;
  localparam int unsigned BANKS_USED = (N_CH + BANK_CHANNELS - 1) / BANK_CHANNELS;
  localparam int unsigned BANK_DEPTH = BANK_CHANNELS * SLOTS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_SEL_W = CH_W - 1;
  localparam int unsigned HIST_W = 2 * SAMPLE_W;
  localparam int unsigned POS_W = (N_CH > 1) ? $clog2(N_CH) : 1;
  localparam int unsigned TAP_W = COEF_ADDR_W;

  // Oscillator and mixer widths
  localparam int unsigned HALF_W = NCO_W / 2;
  localparam int unsigned PHASE_W = SINE_ADDR_W + 2;
  localparam int unsigned SPLIT = 12;
  localparam int unsigned MIX_PART_W = SAMPLE_W - SPLIT + TRIG_W + 1;
  localparam int unsigned MIX_SUM_W = SAMPLE_W + TRIG_W + 1;
  localparam int unsigned MIX_SHIFT = TRIG_W - 1;

  // Filter widths
  localparam int unsigned TAP_PART_W = SAMPLE_W - SPLIT + COEF_W + 1;
  localparam int unsigned ACC_PART_W = TAP_PART_W + TAP_W + 1;
  localparam int unsigned FIR_W = ACC_PART_W + SPLIT + 1;
  localparam int unsigned OUT_FIFO_DEPTH = 2;
  localparam int unsigned LEVEL_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned GROUP_DELAY_SAMPLES = (DDC_TAPS - 1) / 2;
  localparam tag_t GROUP_DELAY = tag_t'(GROUP_DELAY_SAMPLES) << FRAC_W;
  localparam logic [CH_W:0] CH_COUNT = (CH_W + 1)'(N_CH);
  localparam logic signed [BB_W-1:0] BB_MAX = {1'b0, {(BB_W - 1) {1'b1}}};
  localparam logic signed [BB_W-1:0] BB_MIN = {1'b1, {(BB_W - 1) {1'b0}}};

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [MIX_PART_W-1:0] mix_part_t;
  typedef logic signed [TAP_PART_W-1:0] tap_part_t;
  typedef logic signed [ACC_PART_W-1:0] acc_part_t;
  typedef logic signed [FIR_W-1:0] fir_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    index_t index;
    tag_t tag;
    run_len_t run_len;
    epoch_t epoch;
    index_t gap_lo;
  } out_meta_t;

  typedef struct packed {
    logic signed [BB_W-1:0] i;
    logic signed [BB_W-1:0] q;
  } out_iq_t;

  // Frame intake
  // The beat position counter stands in for the channel field, which only the
  // bound checker reads.
  /* verilator lint_off UNUSEDSIGNAL */
  sample_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POS_W-1:0] beat_pos;
  logic frame_open;
  logic accept;
  logic frame_last;

  // Mixer pipeline
  logic in_valid;
  logic [POS_W-1:0] in_pos;
  sample_t in_sample;
  logic [NCO_W-1:0] in_count;

  logic nco_valid;
  logic [POS_W-1:0] nco_pos;
  sample_t nco_sample;
  logic [HALF_W-1:0] nco_low;
  logic [HALF_W-1:0] nco_cross_a;
  logic [HALF_W-1:0] nco_cross_b;

  logic phase_valid;
  logic [POS_W-1:0] phase_pos;
  sample_t phase_sample;
  logic [PHASE_W-1:0] phase;
  logic [HALF_W-1:0] phase_high;

  logic trig_valid;
  logic [POS_W-1:0] trig_pos;
  sample_t trig_sample;
  trig_t trig_cos;
  trig_t trig_nsin;
  logic [1:0] quadrant;
  logic [SINE_ADDR_W-1:0] entry;
  logic [SINE_MAG_W-1:0] sin_mag;
  logic [SINE_MAG_W-1:0] cos_mag;
  logic signed [SAMPLE_W-SPLIT-1:0] trig_high;
  logic signed [SPLIT:0] trig_low;

  logic prod_valid;
  logic [POS_W-1:0] prod_pos;
  mix_part_t prod_i_high;
  mix_part_t prod_i_low;
  mix_part_t prod_q_high;
  mix_part_t prod_q_low;
  logic signed [MIX_SUM_W-1:0] sum_i;
  logic signed [MIX_SUM_W-1:0] sum_q;

  logic mix_valid;
  logic [POS_W-1:0] mix_pos;
  sample_t mix_i;
  sample_t mix_q;

  // History
  logic [SLOT_W-1:0] write_slot;
  logic [TAP_W-1:0] filled;
  logic [TAP_W-1:0] filled_next;
  logic [BANKS_USED-1:0] bank_we;
  logic [BANKS_USED-1:0] bank_re;
  logic [BANK_ADDR_W-1:0] bank_waddr;
  logic [BANK_ADDR_W-1:0] bank_raddr;
  logic [HIST_W-1:0] bank_wdata;
  logic [HIST_W-1:0] bank_rdata[BANKS_USED];

  // Next job
  logic job_ready;
  logic job_has_out;
  logic [TAP_W-1:0] job_fill;
  logic [SLOT_W-1:0] job_slot;
  out_meta_t job_meta;
  logic take;

  // Tap reads
  logic busy;
  logic [TAP_W-1:0] tap;
  logic issue_last;
  logic [CH_W-1:0] read_ch;
  logic [SLOT_W-1:0] read_slot;
  logic [TAP_W-1:0] read_fill;
  logic [DDC_SHIFT_W-1:0] read_shift;

  logic [1:0] rd_valid;
  logic [1:0] rd_first;
  logic [1:0] rd_last;
  logic [1:0] rd_keep;
  logic [TAP_W-1:0] rd_tap[2];
  logic [BANK_SEL_W-1:0] rd_bank[2];
  logic [HIST_W-1:0] rd_word;

  // Multiply and accumulate
  logic tap_valid;
  logic tap_first;
  logic tap_last;
  sample_t tap_i;
  sample_t tap_q;
  logic signed [COEF_W-1:0] tap_coef;
  logic signed [SAMPLE_W-SPLIT-1:0] tap_i_high;
  logic signed [SPLIT:0] tap_i_low;
  logic signed [SAMPLE_W-SPLIT-1:0] tap_q_high;
  logic signed [SPLIT:0] tap_q_low;

  logic mac_valid;
  logic mac_first;
  logic mac_last;
  tap_part_t mac_i_high;
  tap_part_t mac_i_low;
  tap_part_t mac_q_high;
  tap_part_t mac_q_low;

  logic acc_done;
  acc_part_t acc_i_high;
  acc_part_t acc_i_low;
  acc_part_t acc_q_high;
  acc_part_t acc_q_low;
  logic [DDC_SHIFT_W-1:0] acc_shift;
  acc_part_t round_const;

  // Scale and saturate
  logic sum_valid;
  fir_t sum_fir_i;
  fir_t sum_fir_q;
  logic [DDC_SHIFT_W-1:0] sum_shift;

  logic scaled_valid;
  fir_t scaled_i;
  fir_t scaled_q;
  out_iq_t result;

  // Output buffers
  // Buffer status not used by the logic is read by the bound checker.
  logic meta_in_ready;
  out_meta_t meta_out;
  logic iq_out_valid;
  out_iq_t iq_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic meta_out_valid;
  logic [LEVEL_W-1:0] meta_level;
  logic iq_in_ready;
  logic [LEVEL_W-1:0] iq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept beats
  // A new frame waits until the filter has taken the previous one, which keeps
  // the writes of frame n+2 behind the last read of frame n.
  assign samples.ready = !frame_open || beat_pos != '0;
  assign accept = samples.valid && samples.ready;
  assign beat = samples.data;
  assign frame_last = beat_pos == POS_W'(N_CH - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_pos <= '0;
      frame_open <= 1'b0;
      job_has_out <= 1'b0;
    end else begin
      if (accept) begin
        beat_pos <= frame_last ? '0 : beat_pos + 1'b1;
      end
      if (accept && beat_pos == '0) begin
        job_has_out <= {1'b0, beat.index[CH_W-1:0]} < CH_COUNT;
        frame_open  <= 1'b1;
      end else if (take) begin
        frame_open <= 1'b0;
      end
    end
  end

  // Capture frame fields
  always_ff @(posedge clk) begin
    if (accept && beat_pos == '0) begin
      job_meta.ch <= beat.index[CH_W-1:0];
      job_meta.index <= beat.index;
      job_meta.run_len <= beat.run_len;
      job_meta.epoch <= beat.epoch;
      job_meta.gap_lo <= beat.gap_lo;
    end
    if (accept && CH_W'(beat_pos) == beat.index[CH_W-1:0]) begin
      job_meta.tag <= beat.tag - GROUP_DELAY;
    end
  end

  // Register beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_pos <= beat_pos;
      in_sample <= beat.sample;
      in_count <= beat.index[NCO_W-1:0];
    end
  end

  // Multiply index by frequency word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nco_valid <= 1'b0;
    end else begin
      nco_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    nco_pos <= in_pos;
    nco_sample <= in_sample;
    nco_low <= HALF_W'((NCO_W'(in_count[HALF_W-1:0]) * NCO_W'(cfg.nco_fword[HALF_W-1:0])) >> HALF_W);
    nco_cross_a <= HALF_W'(in_count[HALF_W-1:0] * cfg.nco_fword[NCO_W-1:HALF_W]);
    nco_cross_b <= HALF_W'(in_count[NCO_W-1:HALF_W] * cfg.nco_fword[HALF_W-1:0]);
  end

  // Add partial phases
  assign phase_high = nco_low + nco_cross_a + nco_cross_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_valid <= 1'b0;
    end else begin
      phase_valid <= nco_valid;
    end
  end

  always_ff @(posedge clk) begin
    phase_pos <= nco_pos;
    phase_sample <= nco_sample;
    phase <= PHASE_W'(phase_high >> (HALF_W - PHASE_W));
  end

  // Look up sine and cosine
  assign quadrant = phase[PHASE_W-1-:2];
  assign entry = phase[SINE_ADDR_W-1:0];
  assign sin_mag = quarter_sine(quadrant[0] ? ~entry : entry);
  assign cos_mag = quarter_sine(quadrant[0] ? entry : ~entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_valid <= 1'b0;
    end else begin
      trig_valid <= phase_valid;
    end
  end

  always_ff @(posedge clk) begin
    trig_pos <= phase_pos;
    trig_sample <= phase_sample;
    trig_cos <= (quadrant[1] ^ quadrant[0]) ? -trig_t'(cos_mag) : trig_t'(cos_mag);
    trig_nsin <= quadrant[1] ? trig_t'(sin_mag) : -trig_t'(sin_mag);
  end

  // Form mixer partial products
  assign trig_high = trig_sample[SAMPLE_W-1:SPLIT];
  assign trig_low  = {1'b0, trig_sample[SPLIT-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= trig_valid;
    end
  end

  always_ff @(posedge clk) begin
    prod_pos <= trig_pos;
    prod_i_high <= MIX_PART_W'(trig_high) * MIX_PART_W'(trig_cos);
    prod_i_low <= MIX_PART_W'(trig_low) * MIX_PART_W'(trig_cos);
    prod_q_high <= MIX_PART_W'(trig_high) * MIX_PART_W'(trig_nsin);
    prod_q_low <= MIX_PART_W'(trig_low) * MIX_PART_W'(trig_nsin);
  end

  // Sum and round mixer outputs
  assign sum_i = (MIX_SUM_W'(prod_i_high) <<< SPLIT) + MIX_SUM_W'(prod_i_low)
      + MIX_SUM_W'(1 << (MIX_SHIFT - 1));
  assign sum_q = (MIX_SUM_W'(prod_q_high) <<< SPLIT) + MIX_SUM_W'(prod_q_low)
      + MIX_SUM_W'(1 << (MIX_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mix_valid <= 1'b0;
    end else begin
      mix_valid <= prod_valid;
    end
  end

  always_ff @(posedge clk) begin
    mix_pos <= prod_pos;
    mix_i   <= SAMPLE_W'(sum_i >>> MIX_SHIFT);
    mix_q   <= SAMPLE_W'(sum_q >>> MIX_SHIFT);
  end

  // Write history
  assign bank_waddr  = {mix_pos[0], write_slot};
  assign bank_wdata  = {mix_i, mix_q};
  assign filled_next = (filled == TAP_W'(DDC_TAPS)) ? filled : filled + 1'b1;

  always_comb begin
    for (int unsigned b = 0; b < BANKS_USED; b++) begin
      bank_we[b] = mix_valid && (int'(mix_pos) >> 1) == b;
    end
  end

  // Close frame after its last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= '0;
      filled <= '0;
      job_ready <= 1'b0;
    end else begin
      if (mix_valid && mix_pos == POS_W'(N_CH - 1)) begin
        write_slot <= write_slot + 1'b1;
        filled <= filled_next;
        job_ready <= 1'b1;
      end else if (take) begin
        job_ready <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mix_valid && mix_pos == POS_W'(N_CH - 1)) begin
      job_slot <= write_slot;
      job_fill <= filled_next;
    end
  end

  // Take next job
  assign issue_last = busy && tap == TAP_W'(DDC_TAPS - 1);
  assign take = job_ready && (!busy || issue_last) && (!job_has_out || meta_in_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      tap  <= '0;
    end else if (take && job_has_out) begin
      busy <= 1'b1;
      tap  <= '0;
    end else if (issue_last) begin
      busy <= 1'b0;
    end else if (busy) begin
      tap <= tap + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && job_has_out) begin
      read_ch <= job_meta.ch;
      read_slot <= job_slot;
      read_fill <= job_fill;
      read_shift <= cfg.ddc_shift;
    end
  end

  // Read taps newest first
  assign bank_raddr = {read_ch[0], read_slot - SLOT_W'(tap)};

  always_comb begin
    for (int unsigned b = 0; b < BANKS_USED; b++) begin
      bank_re[b] = busy && tap < read_fill && read_ch[CH_W-1:1] == BANK_SEL_W'(b);
    end
  end

  for (genvar b = 0; b < BANKS_USED; b++) begin : g_bank
    lv_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(HIST_W)
    ) u_history (
        .clk(clk),
        .re(bank_re[b]),
        .raddr(bank_raddr),
        .rdata(bank_rdata[b]),
        .we(bank_we[b]),
        .waddr(bank_waddr),
        .wdata(bank_wdata)
    );
  end

  // Follow reads to the RAM output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid <= '0;
      rd_first <= '0;
      rd_last  <= '0;
    end else begin
      rd_valid <= {rd_valid[0], busy};
      rd_first <= {rd_first[0], tap == '0};
      rd_last  <= {rd_last[0], issue_last};
    end
  end

  always_ff @(posedge clk) begin
    rd_keep <= {rd_keep[0], tap < read_fill};
    rd_tap[0] <= tap;
    rd_tap[1] <= rd_tap[0];
    rd_bank[0] <= read_ch[CH_W-1:1];
    rd_bank[1] <= rd_bank[0];
  end

  // Select bank and coefficient
  always_comb begin
    rd_word = '0;
    for (int unsigned b = 0; b < BANKS_USED; b++) begin
      if (rd_bank[1] == BANK_SEL_W'(b)) begin
        rd_word = bank_rdata[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid <= 1'b0;
      tap_first <= 1'b0;
      tap_last  <= 1'b0;
    end else begin
      tap_valid <= rd_valid[1];
      tap_first <= rd_first[1];
      tap_last  <= rd_last[1];
    end
  end

  // Taps not yet written since reset are skipped and read as zero.
  always_ff @(posedge clk) begin
    tap_i <= rd_keep[1] ? rd_word[SAMPLE_W+:SAMPLE_W] : '0;
    tap_q <= rd_keep[1] ? rd_word[SAMPLE_W-1:0] : '0;
    tap_coef <= ddc_coef(rd_tap[1]);
  end

  // Form filter partial products
  assign tap_i_high = tap_i[SAMPLE_W-1:SPLIT];
  assign tap_i_low  = {1'b0, tap_i[SPLIT-1:0]};
  assign tap_q_high = tap_q[SAMPLE_W-1:SPLIT];
  assign tap_q_low  = {1'b0, tap_q[SPLIT-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid <= 1'b0;
      mac_first <= 1'b0;
      mac_last  <= 1'b0;
    end else begin
      mac_valid <= tap_valid;
      mac_first <= tap_first;
      mac_last  <= tap_last;
    end
  end

  always_ff @(posedge clk) begin
    mac_i_high <= TAP_PART_W'(tap_i_high) * TAP_PART_W'(tap_coef);
    mac_i_low  <= TAP_PART_W'(tap_i_low) * TAP_PART_W'(tap_coef);
    mac_q_high <= TAP_PART_W'(tap_q_high) * TAP_PART_W'(tap_coef);
    mac_q_low  <= TAP_PART_W'(tap_q_low) * TAP_PART_W'(tap_coef);
  end

  // Accumulate
  // The rounding constant of the output shift is added with the first tap.
  assign round_const = (read_shift == '0) ? '0 : ACC_PART_W'(1) << (read_shift - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
    end else begin
      acc_done <= mac_valid && mac_last;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_valid) begin
      acc_i_high <= (mac_first ? '0 : acc_i_high) + ACC_PART_W'(mac_i_high);
      acc_i_low  <= (mac_first ? round_const : acc_i_low) + ACC_PART_W'(mac_i_low);
      acc_q_high <= (mac_first ? '0 : acc_q_high) + ACC_PART_W'(mac_q_high);
      acc_q_low  <= (mac_first ? round_const : acc_q_low) + ACC_PART_W'(mac_q_low);
    end
    if (mac_valid && mac_first) begin
      acc_shift <= read_shift;
    end
  end

  // Join partial sums
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= acc_done;
    end
  end

  always_ff @(posedge clk) begin
    sum_fir_i <= (FIR_W'(acc_i_high) <<< SPLIT) + FIR_W'(acc_i_low);
    sum_fir_q <= (FIR_W'(acc_q_high) <<< SPLIT) + FIR_W'(acc_q_low);
    sum_shift <= acc_shift;
  end

  // Shift by DDC_SHIFT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    scaled_i <= sum_fir_i >>> sum_shift;
    scaled_q <= sum_fir_q >>> sum_shift;
  end

  // Saturate to the baseband width
  function automatic logic signed [BB_W-1:0] saturate(input fir_t value);
    if (value > FIR_W'(BB_MAX)) begin
      return BB_MAX;
    end else if (value < FIR_W'(BB_MIN)) begin
      return BB_MIN;
    end
    return value[BB_W-1:0];
  endfunction

  assign result.i = saturate(scaled_i);
  assign result.q = saturate(scaled_q);

  // Buffer results
  // Frame fields enter their buffer when the job starts and reserve the entry,
  // so the filter never stalls once it has started reading.
  lv_fifo #(
      .payload_t(out_meta_t),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_meta_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take && job_has_out),
      .in_ready(meta_in_ready),
      .in_data(job_meta),
      .out_valid(meta_out_valid),
      .out_ready(baseband.ready && iq_out_valid),
      .out_data(meta_out),
      .level(meta_level)
  );

  lv_fifo #(
      .payload_t(out_iq_t),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_iq_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scaled_valid),
      .in_ready(iq_in_ready),
      .in_data(result),
      .out_valid(iq_out_valid),
      .out_ready(baseband.ready),
      .out_data(iq_out),
      .level(iq_level)
  );

  // Drive baseband
  assign baseband.valid = iq_out_valid;
  assign baseband.data.ch = meta_out.ch;
  assign baseband.data.i = iq_out.i;
  assign baseband.data.q = iq_out.q;
  assign baseband.data.index = meta_out.index;
  assign baseband.data.tag = meta_out.tag;
  assign baseband.data.run_len = meta_out.run_len;
  assign baseband.data.epoch = meta_out.epoch;
  assign baseband.data.gap_lo = meta_out.gap_lo;

endmodule
