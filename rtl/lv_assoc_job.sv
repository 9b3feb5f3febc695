// Association job formation

module lv_assoc_job #(
    parameter  int unsigned N_CH         = 8,
    parameter  int unsigned OFFSET_W     = 34,
    parameter  bit          PHASE        = 1'b0,
    parameter  int unsigned MIN_ARRIVALS = 5,
    parameter  type         job_type     = lv_pkg::job_t,
    localparam int unsigned CH_IDX_W     = (N_CH > 1) ? $clog2(N_CH) : 1,
    localparam int unsigned WORD_W       = lv_pkg::RANGE_W + lv_pkg::DT_W
) (
    input logic clk,
    input logic rst_n,

    input logic fire,
    input logic [lv_pkg::CODE_W-1:0] fire_code,
    input logic fire_bank,
    input lv_pkg::tag_t fire_t_a,
    input logic [lv_pkg::CH_W-1:0] fire_ref_ch,
    input logic [N_CH-1:0][OFFSET_W-1:0] fire_offset,
    input logic [N_CH-1:0] fire_mask,
    // verilator lint_off UNUSEDSIGNAL
    // Only the phase build reads the phases.
    input logic [N_CH-1:0][lv_pkg::TURN_W-1:0] fire_phase,
    // verilator lint_on UNUSEDSIGNAL
    input logic fire_gap,
    input logic fire_aborted,
    input logic fire_duplicate,
    input logic fire_overflow,
    input logic [lv_pkg::SCALE_W-1:0] fire_scale,
    input lv_pkg::cycle_t cycle,

    output logic word_write,
    output logic [CH_IDX_W-1:0] word_ch,
    output logic [WORD_W-1:0] word_data,
    output logic push,
    output job_type header
);

  import lv_pkg::*;

  localparam int unsigned COUNT_W = 4;

  // Reference tag, added in three parts
  localparam int unsigned TAG_PART_W = 20;
  localparam int unsigned TAG_HIGH_W = TAG_W - 2 * TAG_PART_W;

  // Steps after a close, at least one per channel and enough for the tag
  localparam int unsigned TAG_STEPS = 3;
  localparam int unsigned STEPS = (N_CH > TAG_STEPS) ? N_CH : TAG_STEPS + 1;
  localparam int unsigned STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam logic [STEP_W-1:0] STEP_TAG_LOW = 0;
  localparam logic [STEP_W-1:0] STEP_TAG_MID = 1;
  localparam logic [STEP_W-1:0] STEP_TAG_HIGH = 2;

  // Offset difference, subtracted in two halves
  localparam int unsigned DT_HALF_W = DT_W / 2;

  // Multiplier pieces and the column sums of the product
  localparam int unsigned DT_PART_W = 4;
  localparam int unsigned DT_PARTS = DT_W / DT_PART_W;
  localparam int unsigned SCALE_PART_W = 9;
  localparam int unsigned SCALE_PARTS = SCALE_W / SCALE_PART_W;
  localparam int unsigned PARTIAL_W = DT_PART_W + SCALE_PART_W;
  localparam int unsigned PRODUCT_W = 2 * DT_W;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = PRODUCT_W / CHUNK_W;
  localparam int unsigned CHUNK_SUM_W = CHUNK_W + 4;
  localparam int unsigned CARRY_W = CHUNK_SUM_W - CHUNK_W;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << (DT_W - 1);

  // Window snapshot
  // The snapshot holds until the next close, CLOSE_SPACING cycles later, and
  // every channel is issued from it within that time.
  logic [CODE_W-1:0] s_code;
  logic s_bank;
  tag_t s_t_a;
  logic [CH_W-1:0] s_ref_ch;
  logic [OFFSET_W-1:0] s_ref_offset;
  logic [N_CH-1:0][DT_W-1:0] s_offset;
  logic [N_CH-1:0] s_mask;
  logic s_gap;
  logic s_aborted;
  logic s_duplicate;
  logic s_overflow;
  logic [SCALE_W-1:0] s_scale;

  always_ff @(posedge clk) begin
    if (fire) begin
      s_code <= fire_code;
      s_bank <= fire_bank;
      s_t_a <= fire_t_a;
      s_ref_ch <= fire_ref_ch;
      s_ref_offset <= fire_offset[fire_ref_ch[CH_IDX_W-1:0]];
      for (int ch = 0; ch < N_CH; ch++) s_offset[ch] <= fire_offset[ch][DT_W-1:0];
      s_mask <= fire_mask;
      s_gap <= fire_gap;
      s_aborted <= fire_aborted;
      s_duplicate <= fire_duplicate;
      s_overflow <= fire_overflow;
      s_scale <= fire_scale;
    end
  end

  // Step through the snapshot, one channel per step
  // The header is taken on the last step, which comes after the reference
  // tag is complete and before the next snapshot.
  logic busy;
  logic [STEP_W-1:0] step;
  logic step_last;
  logic issue_active;
  logic [CH_IDX_W-1:0] issue_ch;
  logic issue_last;

  assign step_last  = step == STEP_W'(STEPS - 1);
  assign issue_ch   = CH_IDX_W'(step);
  assign issue_last = step == STEP_W'(N_CH - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
    end else if (fire) begin
      busy <= 1'b1;
      step <= '0;
    end else if (busy) begin
      if (step_last) begin
        busy <= 1'b0;
      end else begin
        step <= step + 1'b1;
      end
    end
  end

  if (N_CH < STEPS) begin : g_issue_part
    assign issue_active = busy && step < STEP_W'(N_CH);
  end else begin : g_issue_all
    assign issue_active = busy;
  end

  // Add the reference offset to the anchor tag
  logic [TAG_W-1:0] ref_extended;
  logic [TAG_PART_W:0] t_low;
  logic [TAG_PART_W:0] t_mid;
  logic [TAG_HIGH_W-1:0] t_high;

  assign ref_extended = TAG_W'(signed'(s_ref_offset));

  always_ff @(posedge clk) begin
    if (busy && step == STEP_TAG_LOW) begin
      t_low <= {1'b0, s_t_a[0+:TAG_PART_W]} + {1'b0, ref_extended[0+:TAG_PART_W]};
    end

    if (busy && step == STEP_TAG_MID) begin
      t_mid <= {1'b0, s_t_a[TAG_PART_W+:TAG_PART_W]} + {1'b0, ref_extended[TAG_PART_W+:TAG_PART_W]}
          + (TAG_PART_W + 1)'(t_low[TAG_PART_W]);
    end

    if (busy && step == STEP_TAG_HIGH) begin
      t_high <= s_t_a[TAG_W-1-:TAG_HIGH_W] + ref_extended[TAG_W-1-:TAG_HIGH_W]
          + TAG_HIGH_W'(t_mid[TAG_PART_W]);
    end
  end

  // Count the arrivals
  logic [COUNT_W-1:0] s_count;

  always_comb begin
    s_count = '0;
    for (int ch = 0; ch < N_CH; ch++) s_count = s_count + COUNT_W'(s_mask[ch]);
  end

  // Subtract the low half of the reference
  // A channel without an arrival subtracts zero from zero, so its dt and
  // range are both 0.
  logic [DT_W-1:0] issue_offset;
  logic [DT_W-1:0] issue_ref;

  assign issue_offset = s_mask[issue_ch] ? s_offset[issue_ch] : '0;
  assign issue_ref = s_mask[issue_ch] ? s_ref_offset[DT_W-1:0] : '0;

  logic p_valid;
  logic p_last;
  logic [CH_IDX_W-1:0] p_ch;
  logic [DT_HALF_W:0] p_low;
  logic [DT_HALF_W-1:0] p_offset_high;
  logic [DT_HALF_W-1:0] p_ref_high;
  logic [SCALE_W-1:0] p_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= issue_active;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_active) begin
      p_last <= issue_last;
      p_ch <= issue_ch;
      p_low <= {1'b0, issue_offset[DT_HALF_W-1:0]} - {1'b0, issue_ref[DT_HALF_W-1:0]};
      p_offset_high <= issue_offset[DT_W-1:DT_HALF_W];
      p_ref_high <= issue_ref[DT_W-1:DT_HALF_W];
      p_scale <= s_scale;
    end
  end

  // Stage 0, subtract the high half with the borrow
  logic m0_valid;
  logic m0_last;
  logic [CH_IDX_W-1:0] m0_ch;
  logic [DT_W-1:0] m0_dt;
  logic [SCALE_W-1:0] m0_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m0_valid <= 1'b0;
    end else begin
      m0_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p_valid) begin
      m0_last <= p_last;
      m0_ch <= p_ch;
      m0_dt[DT_HALF_W-1:0] <= p_low[DT_HALF_W-1:0];
      m0_dt[DT_W-1:DT_HALF_W] <= p_offset_high - p_ref_high - DT_HALF_W'(p_low[DT_HALF_W]);
      m0_scale <= p_scale;
    end
  end

  // Stage 1, 32 unsigned partial products of 4 x 9 bits
  // dt is taken as unsigned, and a negative dt takes K << 32 back off the
  // product through the two's complement of the low word of K.
  logic [DT_PARTS-1:0][DT_PART_W-1:0] dt_part;
  logic [SCALE_PARTS-1:0][SCALE_PART_W-1:0] scale_part;

  assign dt_part = m0_dt;
  assign scale_part = m0_scale;

  logic m1_valid;
  logic m1_last;
  logic [CH_IDX_W-1:0] m1_ch;
  logic [DT_W-1:0] m1_dt;
  logic [PARTIAL_W-1:0] m1_partial[DT_PARTS][SCALE_PARTS];
  logic m1_negative;
  logic [DT_W-1:0] m1_correction;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1_valid <= 1'b0;
    end else begin
      m1_valid <= m0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m0_valid) begin
      m1_last <= m0_last;
      m1_ch   <= m0_ch;
      m1_dt   <= m0_dt;
      for (int i = 0; i < DT_PARTS; i++) begin
        for (int k = 0; k < SCALE_PARTS; k++) begin
          m1_partial[i][k] <= PARTIAL_W'(dt_part[i]) * PARTIAL_W'(scale_part[k]);
        end
      end
      m1_negative   <= m0_dt[DT_W-1];
      m1_correction <= m0_dt[DT_W-1] ? ~m0_scale[DT_W-1:0] : '0;
    end
  end

  // Stage 2, one column sum per 16-bit chunk of the product
  // The rounding half sits at bit 31 and the correction above it, so the two
  // share one term. Only the carry of the low chunk is kept.
  logic [PRODUCT_W-1:0] fixed_terms;
  logic [CHUNK_SUM_W-1:0] chunk_sum[CHUNKS];

  assign fixed_terms = {m1_correction, {DT_W{1'b0}}} | ROUND_HALF;

  always_comb begin
    logic [PRODUCT_W-1:0] placed;
    for (int c = 0; c < CHUNKS; c++) begin
      chunk_sum[c] = CHUNK_SUM_W'(fixed_terms[c*CHUNK_W+:CHUNK_W]);
    end
    chunk_sum[DT_W/CHUNK_W] = chunk_sum[DT_W/CHUNK_W] + CHUNK_SUM_W'(m1_negative);
    for (int i = 0; i < DT_PARTS; i++) begin
      for (int k = 0; k < SCALE_PARTS; k++) begin
        placed = PRODUCT_W'(m1_partial[i][k]) << (i * DT_PART_W + k * SCALE_PART_W);
        for (int c = 0; c < CHUNKS; c++) begin
          chunk_sum[c] = chunk_sum[c] + CHUNK_SUM_W'(placed[c*CHUNK_W+:CHUNK_W]);
        end
      end
    end
  end

  logic m2_valid;
  logic m2_last;
  logic [CH_IDX_W-1:0] m2_ch;
  logic [DT_W-1:0] m2_dt;
  logic [CARRY_W-1:0] m2_carry;
  logic [CHUNK_SUM_W-1:0] m2_chunk[1:2];
  logic [CHUNK_W-1:0] m2_top;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m2_valid <= 1'b0;
    end else begin
      m2_valid <= m1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m1_valid) begin
      m2_last <= m1_last;
      m2_ch <= m1_ch;
      m2_dt <= m1_dt;
      m2_carry <= chunk_sum[0][CHUNK_SUM_W-1:CHUNK_W];
      m2_chunk[1] <= chunk_sum[1];
      m2_chunk[2] <= chunk_sum[2];
      m2_top <= chunk_sum[CHUNKS-1][CHUNK_W-1:0];
    end
  end

  // Stages 3 to 5, carry one chunk into the next per stage
  logic m3_valid;
  logic m3_last;
  logic [CH_IDX_W-1:0] m3_ch;
  logic [DT_W-1:0] m3_dt;
  logic [CARRY_W-1:0] m3_carry;
  logic [CHUNK_SUM_W-1:0] m3_chunk;
  logic [CHUNK_W-1:0] m3_top;

  logic m4_valid;
  logic m4_last;
  logic [CH_IDX_W-1:0] m4_ch;
  logic [DT_W-1:0] m4_dt;
  logic [CHUNK_SUM_W-1:0] m4_low;
  logic [CHUNK_W-1:0] m4_top;

  logic m5_valid;
  logic m5_last;
  logic [CH_IDX_W-1:0] m5_ch;
  logic [DT_W-1:0] m5_dt;
  // verilator lint_off UNUSEDSIGNAL
  // The phase build leaves the range unused.
  logic [RANGE_W-1:0] m5_range;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m3_valid <= 1'b0;
      m4_valid <= 1'b0;
      m5_valid <= 1'b0;
    end else begin
      m3_valid <= m2_valid;
      m4_valid <= m3_valid;
      m5_valid <= m4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m2_valid) begin
      m3_last <= m2_last;
      m3_ch <= m2_ch;
      m3_dt <= m2_dt;
      m3_carry <= CARRY_W'((m2_chunk[1] + CHUNK_SUM_W'(m2_carry)) >> CHUNK_W);
      m3_chunk <= m2_chunk[2];
      m3_top <= m2_top;
    end

    if (m3_valid) begin
      m4_last <= m3_last;
      m4_ch   <= m3_ch;
      m4_dt   <= m3_dt;
      m4_low  <= m3_chunk + CHUNK_SUM_W'(m3_carry);
      m4_top  <= m3_top;
    end

    if (m4_valid) begin
      m5_last <= m4_last;
      m5_ch <= m4_ch;
      m5_dt <= m4_dt;
      m5_range <= {m4_top + CHUNK_W'(m4_low[CHUNK_SUM_W-1:CHUNK_W]), m4_low[CHUNK_W-1:0]};
    end
  end

  // Write one word per channel to the queue
  // The phase build puts the phase where the range difference would go and
  // leaves the range unused, so the multiplier drops out in synthesis.
  assign word_write = m5_valid;
  assign word_ch = m5_ch;

  if (PHASE) begin : g_phase
    localparam int unsigned PAD_W = RANGE_W - TURN_W;

    turn_t s_phase[N_CH];
    turn_t phase_pipe[7];

    always_ff @(posedge clk) begin
      if (fire) begin
        for (int ch = 0; ch < N_CH; ch++) s_phase[ch] <= fire_phase[ch];
      end
    end

    // Follow the issued channel down to the queue write
    always_ff @(posedge clk) begin
      if (issue_active) phase_pipe[0] <= s_mask[issue_ch] ? s_phase[issue_ch] : '0;
      if (p_valid) phase_pipe[1] <= phase_pipe[0];
      if (m0_valid) phase_pipe[2] <= phase_pipe[1];
      if (m1_valid) phase_pipe[3] <= phase_pipe[2];
      if (m2_valid) phase_pipe[4] <= phase_pipe[3];
      if (m3_valid) phase_pipe[5] <= phase_pipe[4];
      if (m4_valid) phase_pipe[6] <= phase_pipe[5];
    end

    assign word_data = {{PAD_W{1'b0}}, phase_pipe[6], m5_dt};
  end else begin : g_range
    assign word_data = {m5_range, m5_dt};
  end

  // Copy the header
  logic [CODE_W-1:0] j_code;
  logic j_bank;
  tag_t j_t_ref;
  logic [CH_W-1:0] j_ref_ch;
  logic [N_CH-1:0] j_mask;
  logic [COUNT_W-1:0] j_count;
  job_flags_t j_flags;

  always_ff @(posedge clk) begin
    if (busy && step_last) begin
      j_code <= s_code;
      j_bank <= s_bank;
      j_t_ref <= {t_high, t_mid[TAG_PART_W-1:0], t_low[TAG_PART_W-1:0]};
      j_ref_ch <= s_ref_ch;
      j_mask <= s_mask;
      j_count <= s_count;
      j_flags.gap <= s_gap;
      j_flags.aborted <= s_aborted;
      j_flags.duplicate <= s_duplicate;
      j_flags.few <= s_count < COUNT_W'(MIN_ARRIVALS);
      j_flags.overflow <= s_overflow;
    end
  end

  // Push the header with the last word
  assign push = m5_valid && m5_last;

  always_comb begin
    header = '0;
    header.code = j_code;
    header.bank = j_bank;
    header.t_ref = j_t_ref;
    header.ref_ch = j_ref_ch;
    header.mask[N_CH-1:0] = j_mask;
    header.count = j_count;
    header.flags = j_flags;
    header.close_cycle = cycle;
  end

endmodule
