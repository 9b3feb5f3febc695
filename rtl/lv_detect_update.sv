// Detector update decision

module lv_detect_update #(
    parameter bit PHASE = 1'b0
) (
    input logic clk,

    input lv_detect_pkg::det_state_t state,
    // verilator lint_off UNUSEDSIGNAL
    // Only the phase build reads the phases.
    input lv_detect_pkg::det_turns_t turns,
    // verilator lint_on UNUSEDSIGNAL
    input lv_detect_pkg::cell_t level,
    input lv_detect_pkg::cell_t prev_1,
    input lv_detect_pkg::cell_t prev_2,
    input lv_detect_pkg::cell_t back_8,
    input lv_detect_pkg::cell_t back_32,
    input lv_pkg::tag_t tag,
    input lv_pkg::run_len_t run_len,
    input logic [lv_pkg::ENERGY_W-1:0] energy,
    input logic [lv_pkg::CODE_LEN_W-1:0] code_len,

    input logic [     lv_pkg::W_DET_W-1:0] w_det,
    input logic [   lv_pkg::HOLDOFF_W-1:0] holdoff,
    input logic [     lv_pkg::ALPHA_W-1:0] alpha,
    input logic [lv_pkg::FLOOR_MANT_W-1:0] floor_mant,
    input logic [  lv_pkg::CELL_EXP_W-1:0] floor_exp,
    input logic [lv_pkg::GATE_SHIFT_W-1:0] gate_shift,

    output lv_detect_pkg::det_state_t next_state,
    output lv_detect_pkg::det_turns_t next_turns,
    output lv_pkg::turn_t arrival_turn,
    output lv_detect_pkg::det_arrival_t arrival,
    output logic new_in_list,
    output logic [lv_detect_pkg::CAND_POS_W-1:0] new_pos,
    output lv_detect_pkg::div_operands_t operands
);

  import lv_pkg::*;
  import lv_detect_pkg::*;

  localparam int unsigned PRUNE_W = POWER_W + FIRST_PATH_SHIFT;
  localparam int unsigned PEAK_TERMS = 5;
  localparam int unsigned DIFF_W = POWER_W + 2;

  // Wide adds run a 16-bit chunk per cycle, lowest first
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned WIDE_W = 6 * CHUNK_W;
  localparam int unsigned SUM_CHUNKS = (CFAR_SUM_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned SUM_TOP_LSB = (SUM_CHUNKS - 1) * CHUNK_W;
  localparam int unsigned DIFF_CHUNKS = (DIFF_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned DIFF_TOP_LSB = (DIFF_CHUNKS - 1) * CHUNK_W;
  localparam int unsigned PEAK_CHUNKS = (PRUNE_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned PEAK_TOP_LSB = (PEAK_CHUNKS - 1) * CHUNK_W;
  localparam int unsigned PEAK_SUM_W = CHUNK_W + $clog2(PEAK_TERMS);
  localparam int unsigned PEAK_CARRY_W = PEAK_SUM_W - CHUNK_W;
  localparam int unsigned SPAN_W = RUN_LEN_W + 1;
  localparam logic [AGE_W-1:0] AGE_FULL = AGE_W'(CFAR_CELLS);
  localparam logic [AGE_W-1:0] AGE_GUARD = AGE_W'(CFAR_GUARD);

  // Run-length margins beyond 32L: filter and code span, then the CFAR cells
  localparam logic [SPAN_W-1:0] CLEAN_MARGIN = SPAN_W'(54);
  localparam logic [SPAN_W-1:0] ARMED_MARGIN = SPAN_W'(310);

  // First-path factor 4135 / 65536 as shifts of the peak
  localparam int unsigned PEAK_SHIFTS[PEAK_TERMS] = '{12, 5, 2, 1, 0};

  // Expanded cells
  power_t value_a;
  power_t value_b;
  power_t value_c;
  power_t value_8;
  power_t value_32;
  power_t [CANDIDATES-1:0] entry_value;

  // Flags
  logic clean;
  logic armed;
  logic peak;
  logic higher;
  logic [WINDOW_W-1:0] window_len;
  logic crossed;

  // Interpolation terms and the reference sum
  logic [DIFF_CHUNKS-1:0] numerator_carry;
  logic [DIFF_CHUNKS-1:0][CHUNK_W:0] numerator_chunk;
  logic [DIFF_W-1:0] numerator;
  logic [DIFF_W-1:0] twice_b;
  logic [DIFF_W-1:0] minus_a;
  logic [DIFF_W-1:0] minus_c;
  logic [DIFF_W-2:0] denominator_majority;
  logic [DIFF_W-1:0] denominator_row;
  logic [DIFF_W-1:0] denominator_carry;
  logic [DIFF_CHUNKS-1:0] denominator_chunk_carry;
  logic [DIFF_CHUNKS-1:0][CHUNK_W:0] denominator_chunk;
  logic [DIFF_W-1:0] denominator;
  logic negative;
  logic [DIFF_W-1:0] signed_numerator;
  logic [DIFF_W-1:0] scaled_denominator;
  logic [DIFF_CHUNKS-1:0] remainder_carry;
  logic [DIFF_CHUNKS-1:0][CHUNK_W:0] remainder_chunk;
  logic [DIV_W-2:0] remainder;
  logic [DIV_W-1:0] divisor;
  logic [QUOTIENT_W-1:0] low_bits;
  ref_sum_t entering;
  ref_sum_t leaving;
  logic [CFAR_SUM_W-2:0] majority;
  ref_sum_t sum_row;
  ref_sum_t carry_row;
  logic [SUM_CHUNKS-1:0] sum_carry;
  logic [SUM_CHUNKS-1:0][CHUNK_W:0] sum_chunk;
  ref_sum_t sum_next;

  // Peak times 4135 for the first-path test
  logic [PEAK_TERMS-1:0][PRUNE_W-1:0] peak_terms;
  logic [PEAK_CHUNKS-1:0][PEAK_CARRY_W-1:0] peak_carry;
  logic [PEAK_CHUNKS-1:0][PEAK_SUM_W-1:0] peak_chunk_next;
  logic [PEAK_CHUNKS-1:0][PEAK_SUM_W-1:0] peak_chunk;
  logic [PRUNE_W-1:0] scaled_peak;
  logic [CANDIDATES-1:0] faint;

  // Candidate list after the offer
  cand_t [CANDIDATES-1:0] offered;
  cand_t [CANDIDATES-1:0] kept;
  logic [CAND_COUNT_W-1:0] offered_count;
  logic offered_overflow;
  logic [CAND_POS_W-1:0] offered_pos;
  logic [CAND_POS_W-1:0] dropped;
  logic [CAND_POS_W-1:0] kept_pos;
  logic offer_taken;
  logic dropping;

  // Decision
  det_state_t decided;
  det_arrival_t decided_arrival;
  det_mode_e mode;
  logic [HOLDOFF_W-1:0] count;
  logic decided_open;

  lv_detect_cross u_cross (
      .clk(clk),
      .level(level),
      .ref_sum(state.ref_sum),
      .code_len(code_len),
      .energy(energy),
      .alpha(alpha),
      .floor_mant(floor_mant),
      .floor_exp(floor_exp),
      .gate_shift(gate_shift),
      .crossed(crossed)
  );

  // Expand cells and test the run, the peak and the newest entry
  always_ff @(posedge clk) begin
    value_a  <= cell_value(prev_2);
    value_b  <= cell_value(prev_1);
    value_c  <= cell_value(level);
    value_8  <= (state.age >= AGE_GUARD) ? cell_value(back_8) : '0;
    value_32 <= (state.age >= AGE_FULL) ? cell_value(back_32) : '0;
    for (int k = 0; k < CANDIDATES; k++) begin
      entry_value[k] <= cell_value(state.cands[k].level);
    end
    clean <= SPAN_W'(run_len) >= (SPAN_W'(code_len) << 5) + CLEAN_MARGIN;
    armed <= SPAN_W'(run_len) >= (SPAN_W'(code_len) << 5) + ARMED_MARGIN && state.age >= AGE_FULL;
    peak <= prev_2 < prev_1 && prev_1 >= level;
    higher <= prev_1 > state.cands[CAND_POS_W'(state.n_cands-1'b1)].level;
    window_len <= (WINDOW_W'(code_len) << 2) + WINDOW_W'(w_det);
  end

  // One chunk of a word of up to six chunks
  function automatic logic [CHUNK_W-1:0] chunk_of(input logic [WIDE_W-1:0] word,
                                                  input int unsigned index);
    return CHUNK_W'(word >> (index * CHUNK_W));
  endfunction

  // Compress ref_sum + value_8 - value_32 into two rows. The carry row takes the
  // +1 of the subtraction in its free low bit.
  assign entering = CFAR_SUM_W'(value_8);
  assign leaving = ~CFAR_SUM_W'(value_32);
  assign majority = state.ref_sum[CFAR_SUM_W-2:0] & entering[CFAR_SUM_W-2:0]
      | (state.ref_sum[CFAR_SUM_W-2:0] | entering[CFAR_SUM_W-2:0]) & leaving[CFAR_SUM_W-2:0];

  // Compress 2b - a - c the same way. Its two rows take one +1 as the free low
  // bit of the carry row and the other as the carry into the first chunk.
  assign twice_b = DIFF_W'(value_b) << 1;
  assign minus_a = ~DIFF_W'(value_a);
  assign minus_c = ~DIFF_W'(value_c);
  assign denominator_majority = twice_b[DIFF_W-2:0] & minus_a[DIFF_W-2:0]
      | (twice_b[DIFF_W-2:0] | minus_a[DIFF_W-2:0]) & minus_c[DIFF_W-2:0];

  always_ff @(posedge clk) begin
    sum_row <= state.ref_sum ^ entering ^ leaving;
    carry_row <= {majority, 1'b1};
    denominator_row <= twice_b ^ minus_a ^ minus_c;
    denominator_carry <= {denominator_majority, 1'b1};
  end

  // Chain the chunk carries
  always_comb begin
    sum_carry[0] = 1'b0;
    for (int k = 1; k < SUM_CHUNKS; k++) begin
      sum_carry[k] = sum_chunk[k-1][CHUNK_W];
    end
    numerator_carry[0] = 1'b1;
    denominator_chunk_carry[0] = 1'b1;
    remainder_carry[0] = negative;
    for (int k = 1; k < DIFF_CHUNKS; k++) begin
      numerator_carry[k] = numerator_chunk[k-1][CHUNK_W];
      denominator_chunk_carry[k] = denominator_chunk[k-1][CHUNK_W];
      remainder_carry[k] = remainder_chunk[k-1][CHUNK_W];
    end
  end

  // Add N = c + ~a + 1, D and the next reference sum a chunk per cycle
  always_ff @(posedge clk) begin
    for (int k = 0; k < SUM_CHUNKS; k++) begin
      sum_chunk[k] <= (CHUNK_W + 1)'(chunk_of(WIDE_W'(sum_row), k)) +
          (CHUNK_W + 1)'(chunk_of(WIDE_W'(carry_row), k)) + (CHUNK_W + 1)'(sum_carry[k]);
    end
    for (int k = 0; k < DIFF_CHUNKS; k++) begin
      numerator_chunk[k] <= (CHUNK_W + 1)'(chunk_of(
          WIDE_W'(value_c), k
      )) + (CHUNK_W + 1)'(chunk_of(
          WIDE_W'(minus_a), k
      )) + (CHUNK_W + 1)'(numerator_carry[k]);
      denominator_chunk[k] <= (CHUNK_W + 1)'(chunk_of(
          WIDE_W'(denominator_row), k
      )) + (CHUNK_W + 1)'(chunk_of(
          WIDE_W'(denominator_carry), k
      )) + (CHUNK_W + 1)'(denominator_chunk_carry[k]);
    end
  end

  always_comb begin
    for (int k = 0; k < SUM_CHUNKS - 1; k++) begin
      sum_next[k*CHUNK_W+:CHUNK_W] = sum_chunk[k][CHUNK_W-1:0];
    end
    sum_next[CFAR_SUM_W-1:SUM_TOP_LSB] = sum_chunk[SUM_CHUNKS-1][CFAR_SUM_W-SUM_TOP_LSB-1:0];
    for (int k = 0; k < DIFF_CHUNKS - 1; k++) begin
      numerator[k*CHUNK_W+:CHUNK_W]   = numerator_chunk[k][CHUNK_W-1:0];
      denominator[k*CHUNK_W+:CHUNK_W] = denominator_chunk[k][CHUNK_W-1:0];
    end
    numerator[DIFF_W-1:DIFF_TOP_LSB]   = numerator_chunk[DIFF_CHUNKS-1][DIFF_W-DIFF_TOP_LSB-1:0];
    denominator[DIFF_W-1:DIFF_TOP_LSB] = denominator_chunk[DIFF_CHUNKS-1][DIFF_W-DIFF_TOP_LSB-1:0];
  end

  // Scale the peak by 4135 a chunk per cycle
  always_comb begin
    for (int t = 0; t < PEAK_TERMS; t++) begin
      peak_terms[t] = PRUNE_W'(value_b) << PEAK_SHIFTS[t];
    end
    peak_carry[0] = '0;
    for (int k = 1; k < PEAK_CHUNKS; k++) begin
      peak_carry[k] = peak_chunk[k-1][PEAK_SUM_W-1:CHUNK_W];
    end
    for (int k = 0; k < PEAK_CHUNKS; k++) begin
      peak_chunk_next[k] = PEAK_SUM_W'(peak_carry[k]);
      for (int t = 0; t < PEAK_TERMS; t++) begin
        peak_chunk_next[k] = peak_chunk_next[k] + PEAK_SUM_W'(chunk_of(WIDE_W'(peak_terms[t]), k));
      end
    end
  end

  always_ff @(posedge clk) begin
    peak_chunk <= peak_chunk_next;
  end

  always_comb begin
    for (int k = 0; k < PEAK_CHUNKS - 1; k++) begin
      scaled_peak[k*CHUNK_W+:CHUNK_W] = peak_chunk[k][CHUNK_W-1:0];
    end
    scaled_peak[PRUNE_W-1:PEAK_TOP_LSB] = peak_chunk[PEAK_CHUNKS-1][PRUNE_W-PEAK_TOP_LSB-1:0];
  end

  // Find entries more than 12 dB below the peak
  always_ff @(posedge clk) begin
    for (int k = 0; k < CANDIDATES; k++) begin
      faint[k] <= entry_value[k] < scaled_peak[PRUNE_W-1:FIRST_PATH_SHIFT]
          || (entry_value[k] == scaled_peak[PRUNE_W-1:FIRST_PATH_SHIFT]
          && scaled_peak[FIRST_PATH_SHIFT-1:0] != '0);
    end
  end

  // Build divider operands for (4096|N| + D) / 2D, taking |N| as ~N + 1 when N
  // is negative so that the magnitude and the sum share one add
  always_ff @(posedge clk) begin
    negative <= numerator[DIFF_W-1];
    signed_numerator <= numerator[DIFF_W-1] ? ~numerator : numerator;
    scaled_denominator <= denominator >> QUOTIENT_W;
    divisor <= DIV_W'(denominator) << 1;
    low_bits <= denominator[QUOTIENT_W-1:0];
    for (int k = 0; k < DIFF_CHUNKS; k++) begin
      remainder_chunk[k] <= (CHUNK_W + 1)'(chunk_of(WIDE_W'(signed_numerator), k)) + (CHUNK_W + 1)
          '(chunk_of(WIDE_W'(scaled_denominator), k)) + (CHUNK_W + 1)'(remainder_carry[k]);
    end
  end

  always_comb begin
    for (int k = 0; k < DIFF_CHUNKS - 1; k++) begin
      remainder[k*CHUNK_W+:CHUNK_W] = remainder_chunk[k][CHUNK_W-1:0];
    end
    remainder[DIV_W-2:DIFF_TOP_LSB] = remainder_chunk[DIFF_CHUNKS-1][DIV_W-2-DIFF_TOP_LSB:0];
    operands.remainder = remainder;
    operands.divisor = divisor;
    operands.low_bits = low_bits;
    operands.negative = negative;
  end

  // Offer the peak to the candidate list
  always_comb begin
    offered = state.cands;
    offered_count = state.n_cands;
    offered_overflow = state.overflow;
    offered_pos = '0;
    offer_taken = 1'b0;
    if (peak) begin
      if (state.n_cands == '0) begin
        offer_taken   = 1'b1;
        offered_count = CAND_COUNT_W'(1);
      end else if (higher) begin
        offer_taken = 1'b1;
        if (state.n_cands < CAND_COUNT_W'(CANDIDATES)) begin
          offered_pos   = CAND_POS_W'(state.n_cands);
          offered_count = state.n_cands + 1'b1;
        end else begin
          offered_pos = CAND_POS_W'(CANDIDATES - 1);
          offered_overflow = 1'b1;
        end
      end
    end
    if (offer_taken) begin
      offered[offered_pos].level  = prev_1;
      offered[offered_pos].offset = OFFSET_W'(state.count - 1'b1);
      offered[offered_pos].delta  = '0;
    end

    // Drop faint entries from the front
    dropped  = '0;
    dropping = offer_taken;
    for (int k = 0; k < CANDIDATES - 1; k++) begin
      dropping = dropping && faint[k] && CAND_POS_W'(k) < offered_pos;
      if (dropping) dropped = CAND_POS_W'(k + 1);
    end
    for (int k = 0; k < CANDIDATES; k++) begin
      if (CAND_COUNT_W'(k) + CAND_COUNT_W'(dropped) < CAND_COUNT_W'(CANDIDATES)) begin
        kept[k] = offered[CAND_POS_W'(k)+dropped];
      end else begin
        kept[k] = '0;
      end
    end
    kept_pos = offered_pos - dropped;
  end

  // Step the window, holdoff and arming
  always_comb begin
    decided = state;
    decided_arrival = '0;
    decided_open = 1'b0;
    mode = state.mode;
    count = state.count;
    if (!clean) begin
      if (state.mode == MODE_WINDOW && state.n_cands != '0) begin
        decided_arrival.valid = 1'b1;
        decided_arrival.cut = 1'b1;
        decided_arrival.overflow = state.overflow;
        decided_arrival.open_tag = state.open_tag;
        decided_arrival.offset = state.cands[0].offset;
        decided_arrival.delta = state.cands[0].delta;
      end
      mode = MODE_IDLE;
    end else begin
      if (state.mode == MODE_WINDOW) begin
        decided.cands = kept;
        decided.n_cands = offered_count - CAND_COUNT_W'(dropped);
        decided.overflow = offered_overflow;
        // Close at or past N_w, so a window of length 0 (no code length, no W_DET) still closes
        if (count >= HOLDOFF_W'(window_len)) begin
          if (decided.n_cands != '0) begin
            decided_arrival.valid = 1'b1;
            decided_arrival.overflow = offered_overflow;
            decided_arrival.pending = offer_taken && kept_pos == '0;
            decided_arrival.open_tag = state.open_tag;
            decided_arrival.offset = kept[0].offset;
            decided_arrival.delta = kept[0].delta;
          end
          mode  = MODE_HOLDOFF;
          count = holdoff;
        end else begin
          count = count + 1'b1;
        end
      end
      // Only a holdoff from an earlier update counts down here
      if (state.mode == MODE_HOLDOFF) begin
        if (state.count == '0) mode = MODE_IDLE;
        else count = state.count - 1'b1;
      end
      if (mode == MODE_IDLE && armed && crossed) begin
        mode = MODE_WINDOW;
        count = HOLDOFF_W'(1);
        decided.n_cands = '0;
        decided.overflow = 1'b0;
        decided.open_tag = tag;
        decided_open = 1'b1;
      end
    end
    decided.mode = mode;
    decided.count = count;
    decided.age = (state.age < AGE_FULL) ? state.age + 1'b1 : state.age;
    decided.head = state.head + 1'b1;
    decided.ref_sum = sum_next;
  end

  // Move the candidate phases with their entries, the new peak taking the newest phase
  if (PHASE) begin : g_turns
    turn_t [CANDIDATES-1:0] offered_turns;
    turn_t [CANDIDATES-1:0] kept_turns;
    det_turns_t decided_turns;
    turn_t decided_arrival_turn;

    always_comb begin
      offered_turns = turns.cands;
      if (offer_taken) offered_turns[offered_pos] = turns.newest;
      for (int k = 0; k < CANDIDATES; k++) begin
        if (CAND_COUNT_W'(k) + CAND_COUNT_W'(dropped) < CAND_COUNT_W'(CANDIDATES)) begin
          kept_turns[k] = offered_turns[CAND_POS_W'(k)+dropped];
        end else begin
          kept_turns[k] = '0;
        end
      end

      decided_turns = turns;
      decided_arrival_turn = '0;
      if (clean && state.mode == MODE_WINDOW) decided_turns.cands = kept_turns;
      if (decided_arrival.valid) decided_arrival_turn = clean ? kept_turns[0] : turns.cands[0];
    end

    always_ff @(posedge clk) begin
      next_turns   <= decided_turns;
      arrival_turn <= decided_arrival_turn;
    end
  end else begin : g_no_turns
    assign next_turns   = '0;
    assign arrival_turn = '0;
  end

  always_ff @(posedge clk) begin
    next_state <= decided;
    arrival <= decided_arrival;
    new_in_list <= clean && state.mode == MODE_WINDOW && offer_taken && !decided_open;
    new_pos <= kept_pos;
  end

endmodule
