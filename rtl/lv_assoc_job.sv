// Association job formation

module lv_assoc_job #(
    parameter  int unsigned N_CH     = 8,
    parameter  int unsigned OFFSET_W = 34,
    localparam int unsigned CH_IDX_W = (N_CH > 1) ? $clog2(N_CH) : 1,
    localparam int unsigned WORD_W   = lv_pkg::RANGE_W + lv_pkg::DT_W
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
    output lv_pkg::job_t header
);

  import lv_pkg::*;

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned FEW_LIMIT = 5;
  localparam int unsigned DT_PART_W = 8;
  localparam int unsigned DT_PARTS = DT_W / DT_PART_W;
  localparam int unsigned SCALE_PART_W = 12;
  localparam int unsigned SCALE_PARTS = SCALE_W / SCALE_PART_W;
  localparam int unsigned PARTIAL_W = DT_PART_W + SCALE_PART_W + 2;
  localparam int unsigned PRODUCT_W = 2 * DT_W;
  localparam logic [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(1) << (DT_W - 1);

  typedef logic signed [OFFSET_W-1:0] offset_t;

  // Window snapshot
  logic s_valid;
  logic [CODE_W-1:0] s_code;
  logic s_bank;
  tag_t s_t_a;
  logic [CH_W-1:0] s_ref_ch;
  logic [N_CH-1:0][OFFSET_W-1:0] s_offset;
  logic [N_CH-1:0] s_mask;
  logic s_gap;
  logic s_aborted;
  logic s_duplicate;
  logic s_overflow;
  logic [SCALE_W-1:0] s_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
    end else begin
      s_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      s_code <= fire_code;
      s_bank <= fire_bank;
      s_t_a <= fire_t_a;
      s_ref_ch <= fire_ref_ch;
      s_offset <= fire_offset;
      s_mask <= fire_mask;
      s_gap <= fire_gap;
      s_aborted <= fire_aborted;
      s_duplicate <= fire_duplicate;
      s_overflow <= fire_overflow;
      s_scale <= fire_scale;
    end
  end

  // Select the reference offset
  // The snapshot holds until the next close, CLOSE_SPACING cycles later, so
  // the later stages read it directly.
  logic r_valid;
  offset_t ref_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      r_valid <= s_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s_valid) ref_offset <= s_offset[s_ref_ch[CH_IDX_W-1:0]];
  end

  // Offsets from the reference
  logic [COUNT_W-1:0] s_count;
  logic [N_CH-1:0][DT_W-1:0] s_dt;

  always_comb begin
    s_count = '0;
    for (int ch = 0; ch < N_CH; ch++) begin
      s_count  = s_count + COUNT_W'(s_mask[ch]);
      s_dt[ch] = s_mask[ch] ? DT_W'(offset_t'(s_offset[ch]) - ref_offset) : '0;
    end
  end

  logic [CODE_W-1:0] d_code;
  logic d_bank;
  tag_t d_t_ref;
  logic [CH_W-1:0] d_ref_ch;
  logic [N_CH-1:0] d_mask;
  logic [COUNT_W-1:0] d_count;
  job_flags_t d_flags;
  logic [SCALE_W-1:0] d_scale;
  logic [N_CH-1:0][DT_W-1:0] d_dt;

  always_ff @(posedge clk) begin
    if (r_valid) begin
      d_code <= s_code;
      d_bank <= s_bank;
      d_t_ref <= s_t_a + TAG_W'(ref_offset);
      d_ref_ch <= s_ref_ch;
      d_mask <= s_mask;
      d_count <= s_count;
      d_flags.gap <= s_gap;
      d_flags.aborted <= s_aborted;
      d_flags.duplicate <= s_duplicate;
      d_flags.few <= s_count < COUNT_W'(FEW_LIMIT);
      d_flags.overflow <= s_overflow;
      d_scale <= s_scale;
      d_dt <= s_dt;
    end
  end

  // Issue one channel per cycle to the multiplier
  logic issue_active;
  logic [CH_IDX_W-1:0] issue_ch;
  logic issue_last;

  assign issue_last = issue_ch == CH_IDX_W'(N_CH - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_ch <= '0;
    end else if (r_valid) begin
      issue_active <= 1'b1;
      issue_ch <= '0;
    end else if (issue_active) begin
      if (issue_last) begin
        issue_active <= 1'b0;
      end else begin
        issue_ch <= issue_ch + 1'b1;
      end
    end
  end

  // Stage 0, operands
  logic m0_valid;
  logic m0_last;
  logic [CH_IDX_W-1:0] m0_ch;
  logic [DT_W-1:0] m0_dt;
  logic [SCALE_W-1:0] m0_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m0_valid <= 1'b0;
    end else begin
      m0_valid <= issue_active;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_active) begin
      m0_last <= issue_last;
      m0_ch <= issue_ch;
      m0_dt <= d_dt[issue_ch];
      m0_scale <= d_scale;
    end
  end

  // Stage 1, twelve partial products of 9 x 13 signed bits
  logic [DT_PARTS-1:0][DT_PART_W-1:0] dt_part;
  logic [SCALE_PARTS-1:0][SCALE_PART_W-1:0] scale_part;
  logic signed [DT_PART_W:0] dt_factor[DT_PARTS];

  assign dt_part = m0_dt;
  assign scale_part = m0_scale;

  // Only the top part of dt carries its sign
  always_comb begin
    for (int i = 0; i < DT_PARTS; i++) begin
      dt_factor[i] = (i == DT_PARTS - 1) ? signed'({dt_part[i][DT_PART_W-1], dt_part[i]})
          : signed'({1'b0, dt_part[i]});
    end
  end

  logic m1_valid;
  logic m1_last;
  logic [CH_IDX_W-1:0] m1_ch;
  logic [DT_W-1:0] m1_dt;
  logic signed [PARTIAL_W-1:0] m1_partial[DT_PARTS][SCALE_PARTS];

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
          m1_partial[i][k] <= PARTIAL_W'(dt_factor[i]) * PARTIAL_W'(signed'({1'b0, scale_part[k]}));
        end
      end
    end
  end

  // Stage 2, one sum per part of dt
  logic [PRODUCT_W-1:0] row_sum[DT_PARTS];

  always_comb begin
    for (int i = 0; i < DT_PARTS; i++) begin
      row_sum[i] = '0;
      for (int k = 0; k < SCALE_PARTS; k++) begin
        row_sum[i] = row_sum[i] + (PRODUCT_W'(m1_partial[i][k]) << (k * SCALE_PART_W));
      end
    end
  end

  logic m2_valid;
  logic m2_last;
  logic [CH_IDX_W-1:0] m2_ch;
  logic [DT_W-1:0] m2_dt;
  logic [PRODUCT_W-1:0] m2_row[DT_PARTS];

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
      m2_ch   <= m1_ch;
      m2_dt   <= m1_dt;
      for (int i = 0; i < DT_PARTS; i++) m2_row[i] <= row_sum[i];
    end
  end

  // Stage 3, two sums with the rounding half in the low one
  logic m3_valid;
  logic m3_last;
  logic [CH_IDX_W-1:0] m3_ch;
  logic [DT_W-1:0] m3_dt;
  logic [PRODUCT_W-1:0] m3_low_sum;
  logic [PRODUCT_W-1:0] m3_high_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m3_valid <= 1'b0;
    end else begin
      m3_valid <= m2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m2_valid) begin
      m3_last <= m2_last;
      m3_ch <= m2_ch;
      m3_dt <= m2_dt;
      m3_low_sum <= m2_row[0] + (m2_row[1] << DT_PART_W) + ROUND_HALF;
      m3_high_sum <= (m2_row[2] << (2 * DT_PART_W)) + (m2_row[3] << (3 * DT_PART_W));
    end
  end

  // Stage 4, final sum written to the queue as one word per channel
  // verilator lint_off UNUSEDSIGNAL
  // The low word of the sum only carries into the rounded result.
  logic [PRODUCT_W-1:0] product_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign product_sum = m3_low_sum + m3_high_sum;
  assign word_write = m3_valid;
  assign word_ch = m3_ch;
  assign word_data = {product_sum[PRODUCT_W-1:DT_W], m3_dt};

  // Copy the header on the last issue, before the next snapshot replaces it
  logic [CODE_W-1:0] j_code;
  logic j_bank;
  tag_t j_t_ref;
  logic [CH_W-1:0] j_ref_ch;
  logic [N_CH-1:0] j_mask;
  logic [COUNT_W-1:0] j_count;
  job_flags_t j_flags;

  always_ff @(posedge clk) begin
    if (issue_active && issue_last) begin
      j_code   <= d_code;
      j_bank   <= d_bank;
      j_t_ref  <= d_t_ref;
      j_ref_ch <= d_ref_ch;
      j_mask   <= d_mask;
      j_count  <= d_count;
      j_flags  <= d_flags;
    end
  end

  // Push the header with the last word
  assign push = m3_valid && m3_last;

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
