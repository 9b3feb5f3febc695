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
  localparam int unsigned NCO_SPLIT = HALF_W / 2;
  localparam int unsigned FOLD_W = HALF_W + 1;
  localparam int unsigned PHASE_W = SINE_ADDR_W + 2;
  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned SEGMENT_SEL_W = $clog2(SEGMENTS);
  localparam int unsigned SEGMENT_ADDR_W = SINE_ADDR_W - SEGMENT_SEL_W;
  localparam int unsigned SPLIT = 12;
  localparam int unsigned HALF_PART_W = SAMPLE_W - SPLIT + 1;
  localparam int unsigned TRIG_SPLIT = TRIG_W / 2;
  localparam int unsigned TRIG_PART_W = TRIG_W - TRIG_SPLIT + 1;
  localparam int unsigned MIX_PIECE_W = HALF_PART_W + TRIG_PART_W;
  localparam int unsigned MIX_PART_W = SAMPLE_W - SPLIT + TRIG_W + 1;
  localparam int unsigned MIX_SUM_W = SAMPLE_W + TRIG_W + 1;
  localparam int unsigned MIX_SHIFT = TRIG_W - 1;

  // Filter widths
  localparam int unsigned COEF_SPLIT = COEF_W / 2;
  localparam int unsigned COEF_PART_W = COEF_W - COEF_SPLIT + 1;
  localparam int unsigned TAP_PIECE_W = HALF_PART_W + COEF_PART_W;
  localparam int unsigned TAP_PART_W = SAMPLE_W - SPLIT + COEF_W + 1;
  localparam int unsigned ACC_PART_W = TAP_PART_W + TAP_W + 1;
  localparam int unsigned ACC_LO_W = ACC_PART_W / 2;
  localparam int unsigned ACC_HI_W = ACC_PART_W - ACC_LO_W;
  localparam int unsigned FIR_W = ACC_PART_W + SPLIT + 1;
  localparam int unsigned JOIN_LO_W = ACC_LO_W + SPLIT;
  localparam int unsigned JOIN_HI_W = FIR_W - JOIN_LO_W;
  localparam int unsigned OUT_FIFO_DEPTH = 2;
  localparam int unsigned LEVEL_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned GROUP_DELAY_SAMPLES = (DDC_TAPS - 1) / 2;
  localparam tag_t GROUP_DELAY = tag_t'(GROUP_DELAY_SAMPLES) << FRAC_W;
  localparam logic [CH_W:0] CH_COUNT = (CH_W + 1)'(N_CH);
  localparam logic signed [BB_W-1:0] BB_MAX = {1'b0, {(BB_W - 1) {1'b1}}};
  localparam logic signed [BB_W-1:0] BB_MIN = {1'b1, {(BB_W - 1) {1'b0}}};

  // Filter products, one per sample half of I and Q
  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_I_HIGH = 0;
  localparam int unsigned PART_I_LOW = 1;
  localparam int unsigned PART_Q_HIGH = 2;
  localparam int unsigned PART_Q_LOW = 3;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [HALF_PART_W-1:0] half_t;
  typedef logic signed [TRIG_PART_W-1:0] trig_part_t;
  typedef logic signed [COEF_PART_W-1:0] coef_part_t;
  typedef logic signed [MIX_PIECE_W-1:0] mix_piece_t;
  typedef logic signed [TAP_PIECE_W-1:0] tap_piece_t;
  typedef logic signed [MIX_PART_W-1:0] mix_part_t;
  typedef logic signed [TAP_PART_W-1:0] tap_part_t;
  typedef logic signed [ACC_PART_W-1:0] acc_part_t;
  typedef logic signed [FIR_W-1:0] fir_t;

  // Products of one half by the upper and lower halves of the other factor
  typedef struct packed {
    mix_piece_t upper;
    mix_piece_t lower;
  } mix_pair_t;

  typedef struct packed {
    tap_piece_t upper;
    tap_piece_t lower;
  } tap_pair_t;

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
  (* keep *) logic [HALF_W-1:0] low_fword;
  (* keep *) logic [NCO_W-1:0] cross_fword;
  logic [HALF_W-1:0] nco_low_ll;
  logic [HALF_W-1:0] nco_low_lh;
  logic [HALF_W-1:0] nco_low_hl;
  logic [HALF_W-1:0] nco_low_hh;
  logic [HALF_W-1:0] nco_cross_a;
  logic [HALF_W-1:0] nco_cross_b;

  logic fold_valid;
  logic [POS_W-1:0] fold_pos;
  sample_t fold_sample;
  logic [FOLD_W-1:0] fold_mid;
  logic [HALF_W-1:0] fold_top;

  logic phase_valid;
  logic [POS_W-1:0] phase_pos;
  sample_t phase_sample;
  logic [HALF_W-1:0] phase_high;
  logic [PHASE_W-1:0] phase;
  logic [1:0] quadrant;
  logic [SINE_ADDR_W-1:0] entry;
  logic [1:0] phase_quadrant;
  logic [SINE_ADDR_W-1:0] sin_entry;
  logic [SINE_ADDR_W-1:0] cos_entry;

  logic table_valid;
  logic [POS_W-1:0] table_pos;
  sample_t table_sample;
  logic [1:0] table_quadrant;
  logic [SEGMENT_SEL_W-1:0] sin_select;
  logic [SEGMENT_SEL_W-1:0] cos_select;
  logic [SINE_MAG_W-1:0] sin_segment[SEGMENTS];
  logic [SINE_MAG_W-1:0] cos_segment[SEGMENTS];
  logic [SINE_MAG_W-1:0] sin_mag;
  logic [SINE_MAG_W-1:0] cos_mag;

  logic trig_valid;
  logic [POS_W-1:0] trig_pos;
  sample_t trig_sample;
  trig_t trig_cos;
  trig_t trig_nsin;
  half_t trig_high;
  half_t trig_low;
  trig_part_t cos_upper;
  trig_part_t cos_lower;
  trig_part_t nsin_upper;
  trig_part_t nsin_lower;

  logic pair_valid;
  logic [POS_W-1:0] pair_pos;
  mix_pair_t pair_i_high;
  mix_pair_t pair_i_low;
  mix_pair_t pair_q_high;
  mix_pair_t pair_q_low;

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
  (* keep *) logic signed [COEF_W-1:0] tap_coef[PARTS];
  half_t tap_half[PARTS];
  coef_part_t coef_upper[PARTS];
  coef_part_t coef_lower[PARTS];

  logic piece_valid;
  logic piece_first;
  logic piece_last;
  tap_pair_t piece[PARTS];

  logic mac_valid;
  logic mac_first;
  logic mac_last;
  tap_part_t mac[PARTS];

  acc_part_t round_const;
  acc_part_t acc_init[PARTS];
  logic [ACC_LO_W-1:0] acc_lo[PARTS];
  logic [PARTS-1:0] acc_carry;
  logic [ACC_HI_W-1:0] acc_hi_in[PARTS];

  logic high_valid;
  logic high_first;
  logic high_last;
  logic [ACC_HI_W-1:0] acc_hi[PARTS];
  logic [ACC_LO_W-1:0] acc_lo_late[PARTS];
  acc_part_t acc_total[PARTS];
  logic [DDC_SHIFT_W-1:0] acc_shift;
  logic acc_done;

  // Join, scale and saturate
  logic join_valid;
  logic [JOIN_LO_W:0] join_lo_i;
  logic [JOIN_LO_W:0] join_lo_q;
  logic [JOIN_HI_W-1:0] join_hi_i;
  logic [JOIN_HI_W-1:0] join_hi_q;
  logic [DDC_SHIFT_W-1:0] join_shift;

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

  // Copy the frequency word next to its multipliers
  // Two copies halve the fan-out of each bit, and keep stops synthesis from
  // merging them. The word is static while frames flow.
  always_ff @(posedge clk) begin
    low_fword   <= cfg.nco_fword[HALF_W-1:0];
    cross_fword <= cfg.nco_fword;
  end

  // Multiply index by frequency word
  // Only the upper half of the low product is kept, and it needs every carry of
  // that product. It is formed from four 8x8 products to keep each stage short.
  function automatic logic [HALF_W-1:0] byte_product(input logic [NCO_SPLIT-1:0] a,
                                                     input logic [NCO_SPLIT-1:0] b);
    return HALF_W'(a * b);
  endfunction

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
    nco_low_ll <= byte_product(in_count[NCO_SPLIT-1:0], low_fword[NCO_SPLIT-1:0]);
    nco_low_lh <= byte_product(in_count[NCO_SPLIT-1:0], low_fword[HALF_W-1:NCO_SPLIT]);
    nco_low_hl <= byte_product(in_count[HALF_W-1:NCO_SPLIT], low_fword[NCO_SPLIT-1:0]);
    nco_low_hh <= byte_product(in_count[HALF_W-1:NCO_SPLIT], low_fword[HALF_W-1:NCO_SPLIT]);
    nco_cross_a <= HALF_W'(in_count[HALF_W-1:0] * cross_fword[NCO_W-1:HALF_W]);
    nco_cross_b <= HALF_W'(in_count[NCO_W-1:HALF_W] * cross_fword[HALF_W-1:0]);
  end

  // Fold the byte products
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_valid <= 1'b0;
    end else begin
      fold_valid <= nco_valid;
    end
  end

  always_ff @(posedge clk) begin
    fold_pos <= nco_pos;
    fold_sample <= nco_sample;
    fold_mid <= FOLD_W'(nco_low_lh) + FOLD_W'(nco_low_hl) + FOLD_W'(nco_low_ll >> NCO_SPLIT);
    fold_top <= nco_low_hh + nco_cross_a + nco_cross_b;
  end

  // Add partial phases
  assign phase_high = fold_top + HALF_W'(fold_mid >> NCO_SPLIT);
  assign phase = PHASE_W'(phase_high >> (HALF_W - PHASE_W));
  assign quadrant = phase[PHASE_W-1-:2];
  assign entry = phase[SINE_ADDR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_valid <= 1'b0;
    end else begin
      phase_valid <= fold_valid;
    end
  end

  always_ff @(posedge clk) begin
    phase_pos <= fold_pos;
    phase_sample <= fold_sample;
    phase_quadrant <= quadrant;
    sin_entry <= quadrant[0] ? ~entry : entry;
    cos_entry <= quadrant[0] ? entry : ~entry;
  end

  // Look up sine and cosine in four segments
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid <= 1'b0;
    end else begin
      table_valid <= phase_valid;
    end
  end

  always_ff @(posedge clk) begin
    table_pos <= phase_pos;
    table_sample <= phase_sample;
    table_quadrant <= phase_quadrant;
    sin_select <= sin_entry[SINE_ADDR_W-1-:SEGMENT_SEL_W];
    cos_select <= cos_entry[SINE_ADDR_W-1-:SEGMENT_SEL_W];
    for (int k = 0; k < SEGMENTS; k++) begin
      sin_segment[k] <= quarter_sine({SEGMENT_SEL_W'(k), sin_entry[SEGMENT_ADDR_W-1:0]});
      cos_segment[k] <= quarter_sine({SEGMENT_SEL_W'(k), cos_entry[SEGMENT_ADDR_W-1:0]});
    end
  end

  assign sin_mag = sin_segment[sin_select];
  assign cos_mag = cos_segment[cos_select];

  // Sign by quadrant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trig_valid <= 1'b0;
    end else begin
      trig_valid <= table_valid;
    end
  end

  always_ff @(posedge clk) begin
    trig_pos <= table_pos;
    trig_sample <= table_sample;
    trig_cos <= (table_quadrant[1] ^ table_quadrant[0]) ? -trig_t'(cos_mag) : trig_t'(cos_mag);
    trig_nsin <= table_quadrant[1] ? trig_t'(sin_mag) : -trig_t'(sin_mag);
  end

  // Split sample and oscillator into halves
  assign trig_high  = {trig_sample[SAMPLE_W-1], trig_sample[SAMPLE_W-1:SPLIT]};
  assign trig_low   = {1'b0, trig_sample[SPLIT-1:0]};
  assign cos_upper  = {trig_cos[TRIG_W-1], trig_cos[TRIG_W-1:TRIG_SPLIT]};
  assign cos_lower  = {1'b0, trig_cos[TRIG_SPLIT-1:0]};
  assign nsin_upper = {trig_nsin[TRIG_W-1], trig_nsin[TRIG_W-1:TRIG_SPLIT]};
  assign nsin_lower = {1'b0, trig_nsin[TRIG_SPLIT-1:0]};

  // Form mixer partial products
  function automatic mix_pair_t mix_pair(input half_t half, input trig_part_t upper,
                                         input trig_part_t lower);
    mix_pair_t pair;
    pair.upper = MIX_PIECE_W'(half * upper);
    pair.lower = MIX_PIECE_W'(half * lower);
    return pair;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid <= 1'b0;
    end else begin
      pair_valid <= trig_valid;
    end
  end

  always_ff @(posedge clk) begin
    pair_pos <= trig_pos;
    pair_i_high <= mix_pair(trig_high, cos_upper, cos_lower);
    pair_i_low <= mix_pair(trig_low, cos_upper, cos_lower);
    pair_q_high <= mix_pair(trig_high, nsin_upper, nsin_lower);
    pair_q_low <= mix_pair(trig_low, nsin_upper, nsin_lower);
  end

  // Join partial products of each sample half
  function automatic mix_part_t mix_join(input mix_pair_t pair);
    return (MIX_PART_W'(pair.upper) <<< TRIG_SPLIT) + MIX_PART_W'(pair.lower);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    prod_pos <= pair_pos;
    prod_i_high <= mix_join(pair_i_high);
    prod_i_low <= mix_join(pair_i_low);
    prod_q_high <= mix_join(pair_q_high);
    prod_q_low <= mix_join(pair_q_low);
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

  // Taps not yet written since reset are skipped and read as zero. Every
  // product gets its own coefficient register to cut the fan-out, and keep
  // stops synthesis from merging the copies.
  always_ff @(posedge clk) begin
    tap_i <= rd_keep[1] ? rd_word[SAMPLE_W+:SAMPLE_W] : '0;
    tap_q <= rd_keep[1] ? rd_word[SAMPLE_W-1:0] : '0;
    for (int p = 0; p < PARTS; p++) begin
      tap_coef[p] <= ddc_coef(rd_tap[1]);
    end
  end

  // Split taps and coefficients into halves
  assign tap_half[PART_I_HIGH] = {tap_i[SAMPLE_W-1], tap_i[SAMPLE_W-1:SPLIT]};
  assign tap_half[PART_I_LOW]  = {1'b0, tap_i[SPLIT-1:0]};
  assign tap_half[PART_Q_HIGH] = {tap_q[SAMPLE_W-1], tap_q[SAMPLE_W-1:SPLIT]};
  assign tap_half[PART_Q_LOW]  = {1'b0, tap_q[SPLIT-1:0]};

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      coef_upper[p] = {tap_coef[p][COEF_W-1], tap_coef[p][COEF_W-1:COEF_SPLIT]};
      coef_lower[p] = {1'b0, tap_coef[p][COEF_SPLIT-1:0]};
    end
  end

  // Form filter partial products
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_valid <= 1'b0;
      piece_first <= 1'b0;
      piece_last  <= 1'b0;
    end else begin
      piece_valid <= tap_valid;
      piece_first <= tap_first;
      piece_last  <= tap_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      piece[p].upper <= TAP_PIECE_W'(tap_half[p] * coef_upper[p]);
      piece[p].lower <= TAP_PIECE_W'(tap_half[p] * coef_lower[p]);
    end
  end

  // Join partial products of each tap half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid <= 1'b0;
      mac_first <= 1'b0;
      mac_last  <= 1'b0;
    end else begin
      mac_valid <= piece_valid;
      mac_first <= piece_first;
      mac_last  <= piece_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      mac[p] <= (TAP_PART_W'(piece[p].upper) <<< COEF_SPLIT) + TAP_PART_W'(piece[p].lower);
    end
  end

  // Accumulate low halves
  // The rounding constant of the output shift is added with the first tap of
  // the low parts. Each low half passes its carry to the high half a cycle later.
  assign round_const = (read_shift == '0) ? '0 : ACC_PART_W'(1) << (read_shift - 1'b1);

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      acc_init[p] = (p == PART_I_LOW || p == PART_Q_LOW) ? round_const : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_valid) begin
      for (int p = 0; p < PARTS; p++) begin
        {acc_carry[p], acc_lo[p]} <= {1'b0, mac_first ? acc_init[p][ACC_LO_W-1:0] : acc_lo[p]}
            + {1'b0, mac[p][ACC_LO_W-1:0]};
        acc_hi_in[p] <= ACC_HI_W'(mac[p] >>> ACC_LO_W);
      end
    end
  end

  // Accumulate high halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_valid <= 1'b0;
      high_first <= 1'b0;
      high_last  <= 1'b0;
      acc_done   <= 1'b0;
    end else begin
      high_valid <= mac_valid;
      high_first <= mac_first;
      high_last  <= mac_last;
      acc_done   <= high_valid && high_last;
    end
  end

  always_ff @(posedge clk) begin
    if (high_valid) begin
      for (int p = 0; p < PARTS; p++) begin
        acc_hi[p] <= (high_first ? acc_init[p][ACC_PART_W-1:ACC_LO_W] : acc_hi[p]) + acc_hi_in[p]
            + ACC_HI_W'(acc_carry[p]);
        acc_lo_late[p] <= acc_lo[p];
      end
    end
    if (high_valid && high_first) begin
      acc_shift <= read_shift;
    end
  end

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      acc_total[p] = {acc_hi[p], acc_lo_late[p]};
    end
  end

  // Join partial sums, the low word a cycle ahead of the high word
  function automatic logic [JOIN_LO_W:0] join_low(input logic [ACC_LO_W-1:0] high,
                                                  input logic [JOIN_LO_W-1:0] low);
    return {1'b0, high, SPLIT'(0)} + {1'b0, low};
  endfunction

  function automatic logic [JOIN_HI_W-1:0] join_high(input acc_part_t high, input acc_part_t low);
    return JOIN_HI_W'(high >>> ACC_LO_W) + JOIN_HI_W'(low >>> JOIN_LO_W);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      join_valid <= 1'b0;
      sum_valid  <= 1'b0;
    end else begin
      join_valid <= acc_done;
      sum_valid  <= join_valid;
    end
  end

  always_ff @(posedge clk) begin
    join_lo_i <= join_low(
        acc_total[PART_I_HIGH][ACC_LO_W-1:0], acc_total[PART_I_LOW][JOIN_LO_W-1:0]
    );
    join_lo_q <= join_low(
        acc_total[PART_Q_HIGH][ACC_LO_W-1:0], acc_total[PART_Q_LOW][JOIN_LO_W-1:0]
    );
    join_hi_i <= join_high(acc_total[PART_I_HIGH], acc_total[PART_I_LOW]);
    join_hi_q <= join_high(acc_total[PART_Q_HIGH], acc_total[PART_Q_LOW]);
    join_shift <= acc_shift;
  end

  always_ff @(posedge clk) begin
    sum_fir_i <= {join_hi_i + JOIN_HI_W'(join_lo_i[JOIN_LO_W]), join_lo_i[JOIN_LO_W-1:0]};
    sum_fir_q <= {join_hi_q + JOIN_HI_W'(join_lo_q[JOIN_LO_W]), join_lo_q[JOIN_LO_W-1:0]};
    sum_shift <= join_shift;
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
