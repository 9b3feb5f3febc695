// DDC oscillator and mixer

module lv_ddc_mixer #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    lv_cfg_if.ddc cfg,

    lv_stream_if.sink   samples,
    lv_ddc_mix_if.mixer mixed
);

  import lv_pkg::*;

  `include "lv_ddc_tables.svh"

  // Beat position
  localparam int unsigned POS_W = (N_CH > 1) ? $clog2(N_CH) : 1;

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

  // Frame fields
  localparam int unsigned GROUP_DELAY_SAMPLES = (DDC_TAPS - 1) / 2;
  localparam tag_t GROUP_DELAY = tag_t'(GROUP_DELAY_SAMPLES) << FRAC_W;
  localparam logic [CH_W:0] CH_COUNT = (CH_W + 1)'(N_CH);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [HALF_PART_W-1:0] half_t;
  typedef logic signed [TRIG_PART_W-1:0] trig_part_t;
  typedef logic signed [MIX_PIECE_W-1:0] mix_piece_t;
  typedef logic signed [MIX_PART_W-1:0] mix_part_t;

  // Products of one sample half by the upper and lower oscillator halves
  typedef struct packed {
    mix_piece_t upper;
    mix_piece_t lower;
  } mix_pair_t;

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
  logic job_has_out;
  ddc_meta_t job_meta;
  logic frame_first;
  logic frame_has_out;

  // Run start owed to the next channel-sample
  logic start_owed;
  index_t start_gap_lo;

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

  // Accept beats
  // A new frame waits until the filter has taken the previous one, which keeps
  // the writes of frame n+2 behind the last read of frame n.
  assign samples.ready = !frame_open || beat_pos != '0;
  assign accept = samples.valid && samples.ready;
  assign beat = samples.data;
  assign frame_last = beat_pos == POS_W'(N_CH - 1);
  assign frame_first = accept && beat_pos == '0;
  assign frame_has_out = {1'b0, beat.index[CH_W-1:0]} < CH_COUNT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_pos <= '0;
      frame_open <= 1'b0;
      job_has_out <= 1'b0;
    end else begin
      if (accept) begin
        beat_pos <= frame_last ? '0 : beat_pos + 1'b1;
      end
      if (frame_first) begin
        job_has_out <= frame_has_out;
        frame_open  <= 1'b1;
      end else if (mixed.take) begin
        frame_open <= 1'b0;
      end
    end
  end

  // Hold a run start that falls on a frame without a channel-sample
  // Below eight channels the next channel-sample carries run_len 0 and the
  // gap_lo of the earliest such start, or the detector would miss the
  // discontinuity. With eight channels every frame has an output, so this
  // logic is constant there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_owed <= 1'b0;
    end else if (frame_first) begin
      if (frame_has_out) begin
        start_owed <= 1'b0;
      end else if (beat.run_len == '0) begin
        start_owed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_first && !frame_has_out && !start_owed && beat.run_len == '0) begin
      start_gap_lo <= beat.gap_lo;
    end
  end

  // Capture frame fields
  always_ff @(posedge clk) begin
    if (frame_first) begin
      job_meta.ch <= beat.index[CH_W-1:0];
      job_meta.index <= beat.index;
      job_meta.run_len <= start_owed ? '0 : beat.run_len;
      job_meta.epoch <= beat.epoch;
      job_meta.gap_lo <= start_owed ? start_gap_lo : beat.gap_lo;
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

  // Pass samples and the open frame to the filter
  assign mixed.valid = mix_valid;
  assign mixed.pos = mix_pos;
  assign mixed.i = mix_i;
  assign mixed.q = mix_q;
  assign mixed.job_has_out = job_has_out;
  assign mixed.job_meta = job_meta;

endmodule
