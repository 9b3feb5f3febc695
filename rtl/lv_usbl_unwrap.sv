// Carrier phase unwrap

module lv_usbl_unwrap #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,
    lv_cfg_if.phase cfg,
    lv_usbl_cfg_if.unwrap ucfg,
    lv_stream_if.sink jobs,
    lv_stream_if.source ujobs
);

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  // Widths
  localparam int unsigned CH_IDX_W = (N_CH > 1) ? $clog2(N_CH) : 1;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned CABLE_HIGH_W = CABLE_W - HALF_W;
  localparam int unsigned PRODUCT_W = 2 * HALF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned PHASE_W = 20;
  localparam int unsigned PHASE_SHIFT = PHASE_W - TURN_W;
  localparam int unsigned MARGIN_SHIFT = PHASE_W - MARGIN_FRAC;

  // Products are kept from bit 24, rounded at bit 23
  localparam int unsigned KEEP_BIT = 24;
  localparam int unsigned ROUND_BIT = KEEP_BIT - 1;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned LIMIT_W = PHASE_W + 1;

  // Bits of the coarse product above the 16-bit middle, up to bit 55
  localparam int unsigned COARSE_TOP_W = 24;
  // Bits of the cable product above the 16-bit middle, up to bit 43
  localparam int unsigned CABLE_TOP_W = 12;
  // Width of the middle sum that still reaches the kept bits
  localparam int unsigned COARSE_MID_W = SUM_W + 1;
  localparam int unsigned CABLE_MID_W = HALF_W + CABLE_TOP_W;

  localparam logic [SUM_W-1:0] ROUND_HALF = SUM_W'(1) << ROUND_BIT;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [LIMIT_W-1:0] limit_t;

  // Element control, carried down the pipeline
  typedef struct packed {
    logic slot;
    logic [CH_IDX_W-1:0] ch;
    logic ref_pass;
    logic last;
    logic use_fine;
  } element_t;

  // Input job
  // verilator lint_off UNUSEDSIGNAL
  // The arrival count gives way to the count of elements that take part.
  job_phase_t in_job;
  // verilator lint_on UNUSEDSIGNAL
  logic in_full;
  logic [NCO_W-1:0] in_fword;
  logic [N_CH-1:0][CABLE_W-1:0] in_cable;
  logic [MARGIN_W-1:0] in_limit;
  logic take;
  logic issue_last;

  assign jobs.ready = rst_n && (!in_full || issue_last);
  assign take = jobs.valid && jobs.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_full <= 1'b0;
    end else if (take) begin
      in_full <= 1'b1;
    end else if (issue_last) begin
      in_full <= 1'b0;
    end
  end

  // Take the static settings with the job
  always_ff @(posedge clk) begin
    if (take) begin
      in_job   <= jobs.data;
      in_fword <= cfg.nco_fword;
      in_cable <= cfg.cable_delay;
      in_limit <= ucfg.margin_limit;
    end
  end

  // Elements that take part
  logic [N_CH-1:0] in_part;
  logic [COUNT_W-1:0] in_count;

  assign in_part = in_job.mask[N_CH-1:0] & ucfg.elem_mask[in_job.bank];

  always_comb begin
    in_count = '0;
    for (int ch = 0; ch < N_CH; ch++) in_count = in_count + COUNT_W'(in_part[ch]);
  end

  // Result slots
  usbl_job_t slot_job[SLOTS];
  limit_t slot_limit[SLOTS];
  limit_t slot_neg_limit[SLOTS];
  logic [SLOTS-1:0] slot_used;
  logic [SLOTS-1:0] slot_done;
  logic write_slot;
  logic read_slot;
  logic out_take;

  // Start a job once its slot is free
  logic running;
  logic start;
  logic job_slot;
  logic ref_pass;
  logic [CH_IDX_W-1:0] issue_ch;

  assign start = in_full && !running && !slot_used[write_slot];
  assign issue_last = running && !ref_pass && issue_ch == CH_IDX_W'(N_CH - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      write_slot <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
      write_slot <= !write_slot;
    end else if (issue_last) begin
      running <= 1'b0;
    end
  end

  // Issue the reference first, then every element
  always_ff @(posedge clk) begin
    if (start) begin
      job_slot <= write_slot;
      ref_pass <= 1'b1;
      issue_ch <= in_job.ref_ch[CH_IDX_W-1:0];
    end else if (running) begin
      ref_pass <= 1'b0;
      issue_ch <= ref_pass ? '0 : issue_ch + 1'b1;
    end
  end

  // Stage 0, read the element
  logic s0_valid;
  element_t s0_ctl;
  logic [DT_W-1:0] s0_dt;
  turn_t s0_theta;
  turn_t s0_trim;
  logic [CABLE_W-1:0] s0_cable;
  logic [NCO_W-1:0] s0_fword;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= running;
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      s0_ctl.slot <= job_slot;
      s0_ctl.ch <= issue_ch;
      s0_ctl.ref_pass <= ref_pass;
      s0_ctl.last <= issue_last;
      s0_ctl.use_fine <= in_part[issue_ch] && issue_ch != in_job.ref_ch[CH_IDX_W-1:0];
      s0_dt <= in_job.dt[issue_ch];
      s0_theta <= in_job.phase[issue_ch];
      s0_trim <= ucfg.trim[in_job.bank][issue_ch];
      s0_cable <= in_cable[issue_ch];
      s0_fword <= in_fword;
    end
  end

  // Stage 1, 16 x 16 partial products
  // dt is taken as unsigned, and a negative dt takes the word back off at
  // bit 32. Only the bits that reach bit 55 of the coarse product and bit 43
  // of the cable product are kept.
  logic [HALF_W-1:0] dt_low;
  logic [HALF_W-1:0] dt_high;
  logic [HALF_W-1:0] fword_low;
  logic [HALF_W-1:0] fword_high;
  logic [HALF_W-1:0] cable_low;
  logic [CABLE_HIGH_W-1:0] cable_high;

  assign dt_low = s0_dt[HALF_W-1:0];
  assign dt_high = s0_dt[DT_W-1:HALF_W];
  assign fword_low = s0_fword[HALF_W-1:0];
  assign fword_high = s0_fword[NCO_W-1:HALF_W];
  assign cable_low = s0_cable[HALF_W-1:0];
  assign cable_high = s0_cable[CABLE_W-1:HALF_W];

  logic s1_valid;
  element_t s1_ctl;
  logic [PRODUCT_W-1:0] s1_coarse_ll;
  logic [PRODUCT_W-1:0] s1_coarse_lh;
  logic [PRODUCT_W-1:0] s1_coarse_hl;
  logic [COARSE_TOP_W-1:0] s1_coarse_hh;
  logic [COARSE_TOP_W-1:0] s1_coarse_sign;
  logic [PRODUCT_W-1:0] s1_cable_ll;
  logic [PRODUCT_W-1:0] s1_cable_lh;
  logic [HALF_W+CABLE_HIGH_W-1:0] s1_cable_hl;
  logic [CABLE_TOP_W-1:0] s1_cable_hh;
  turn_t s1_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_ctl <= s0_ctl;
      s1_coarse_ll <= PRODUCT_W'(dt_low) * PRODUCT_W'(fword_low);
      s1_coarse_lh <= PRODUCT_W'(dt_low) * PRODUCT_W'(fword_high);
      s1_coarse_hl <= PRODUCT_W'(dt_high) * PRODUCT_W'(fword_low);
      s1_coarse_hh <= COARSE_TOP_W'(PRODUCT_W'(dt_high) * PRODUCT_W'(fword_high));
      s1_coarse_sign <= s0_dt[DT_W-1] ? s0_fword[COARSE_TOP_W-1:0] : '0;
      s1_cable_ll <= PRODUCT_W'(cable_low) * PRODUCT_W'(fword_low);
      s1_cable_lh <= PRODUCT_W'(cable_low) * PRODUCT_W'(fword_high);
      s1_cable_hl <= (HALF_W + CABLE_HIGH_W)'(cable_high) * (HALF_W + CABLE_HIGH_W)'(fword_low);
      s1_cable_hh <= CABLE_TOP_W'((HALF_W + CABLE_HIGH_W)'(cable_high)
          * (HALF_W + CABLE_HIGH_W)'(fword_high));
      s1_base <= s0_theta + s0_trim;
    end
  end

  // Stage 2, add the middle products and the rounding half
  // The low bits of the sums only carry into the kept ones.
  // verilator lint_off UNUSEDSIGNAL
  logic s2_valid;
  element_t s2_ctl;
  logic [SUM_W-1:0] s2_coarse_low;
  logic [SUM_W-1:0] s2_coarse_mid;
  logic [COARSE_TOP_W-1:0] s2_coarse_top;
  logic [SUM_W-1:0] s2_cable_low;
  logic [SUM_W-1:0] s2_cable_mid;
  logic [CABLE_TOP_W-1:0] s2_cable_top;
  turn_t s2_base;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_ctl <= s1_ctl;
      s2_coarse_low <= SUM_W'(s1_coarse_ll) + ROUND_HALF;
      s2_coarse_mid <= SUM_W'(s1_coarse_lh) + SUM_W'(s1_coarse_hl);
      s2_coarse_top <= s1_coarse_hh - s1_coarse_sign;
      s2_cable_low <= SUM_W'(s1_cable_ll) + ROUND_HALF;
      s2_cable_mid <= SUM_W'(s1_cable_lh) + SUM_W'(s1_cable_hl);
      s2_cable_top <= s1_cable_hh;
      s2_base <= s1_base;
    end
  end

  // Stage 3, add the low product above bit 16
  // verilator lint_off UNUSEDSIGNAL
  logic s3_valid;
  element_t s3_ctl;
  logic [COARSE_MID_W-1:0] s3_coarse_mid;
  logic [COARSE_TOP_W-1:0] s3_coarse_top;
  logic [CABLE_MID_W-1:0] s3_cable_mid;
  // verilator lint_on UNUSEDSIGNAL
  logic [CABLE_TOP_W-1:0] s3_cable_top;
  turn_t s3_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_ctl <= s2_ctl;
      s3_coarse_mid <= COARSE_MID_W'(s2_coarse_low[SUM_W-1:HALF_W]) + COARSE_MID_W'(s2_coarse_mid);
      s3_coarse_top <= s2_coarse_top;
      s3_cable_mid <= CABLE_MID_W'(s2_cable_low[SUM_W-1:HALF_W]) + CABLE_MID_W'(s2_cable_mid);
      s3_cable_top <= s2_cable_top;
      s3_base <= s2_base;
    end
  end

  // Stage 4, add the top products and keep bits 24 and up
  logic s4_valid;
  element_t s4_ctl;
  fine_t s4_coarse;
  phase_t s4_cable;
  turn_t s4_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_ctl <= s3_ctl;
      s4_coarse <= {
        s3_coarse_top + COARSE_TOP_W'(s3_coarse_mid[COARSE_MID_W-1:HALF_W]),
        s3_coarse_mid[HALF_W-1:KEEP_BIT-HALF_W]
      };
      s4_cable <= {
        s3_cable_top + s3_cable_mid[CABLE_MID_W-1:HALF_W], s3_cable_mid[HALF_W-1:KEEP_BIT-HALF_W]
      };
      s4_base <= s3_base;
    end
  end

  // Stage 5, corrected phase
  logic s5_valid;
  element_t s5_ctl;
  fine_t s5_coarse;
  phase_t s5_psi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_ctl <= s4_ctl;
      s5_coarse <= s4_coarse;
      s5_psi <= {s4_base, {PHASE_SHIFT{1'b0}}} + s4_cable;
    end
  end

  // Hold the reference phase for the elements behind it
  phase_t psi_ref;

  always_ff @(posedge clk) begin
    if (s5_valid && s5_ctl.ref_pass) psi_ref <= s5_psi;
  end

  // Stage 6, disagreement wrapped to half a cycle
  logic s6_valid;
  element_t s6_ctl;
  fine_t s6_coarse;
  phase_t s6_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6_ctl <= s5_ctl;
      s6_coarse <= s5_coarse;
      s6_error <= psi_ref - s5_psi - s5_coarse[PHASE_W-1:0];
    end
  end

  // Stage 7, fine difference and margin test
  limit_t error_wide;
  logic   error_over;

  assign error_wide = LIMIT_W'(signed'(s6_error));
  assign error_over = error_wide > slot_limit[s6_ctl.slot] || error_wide < slot_neg_limit[s6_ctl.slot];

  logic s7_valid;
  // verilator lint_off UNUSEDSIGNAL
  // Reference passes stop before the slots.
  element_t s7_ctl;
  // verilator lint_on UNUSEDSIGNAL
  fine_t s7_fine;
  logic s7_over;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
    end else begin
      s7_valid <= s6_valid && !s6_ctl.ref_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid) begin
      s7_ctl  <= s6_ctl;
      s7_fine <= s6_coarse + FINE_W'(signed'(s6_error));
      s7_over <= s6_ctl.use_fine && error_over;
    end
  end

  // Fill the slots
  // A slot starts with every fine difference at 0, and only elements that
  // take part and are not the reference overwrite theirs.
  always_ff @(posedge clk) begin
    if (start) begin
      slot_job[write_slot] <= '0;
      slot_job[write_slot].code <= in_job.code;
      slot_job[write_slot].bank <= in_job.bank;
      slot_job[write_slot].t_ref <= in_job.t_ref;
      slot_job[write_slot].ref_ch <= in_job.ref_ch;
      slot_job[write_slot].mask[N_CH-1:0] <= in_part;
      slot_job[write_slot].count <= in_count;
      slot_job[write_slot].flags <= in_job.flags;
      slot_job[write_slot].close_cycle <= in_job.close_cycle;
      slot_limit[write_slot] <= limit_t'({in_limit, {MARGIN_SHIFT{1'b0}}});
      slot_neg_limit[write_slot] <= -limit_t'({in_limit, {MARGIN_SHIFT{1'b0}}});
    end

    if (s7_valid) begin
      if (s7_ctl.use_fine) slot_job[s7_ctl.slot].fine[s7_ctl.ch] <= s7_fine;
      if (s7_over) slot_job[s7_ctl.slot].margin <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used <= '0;
      slot_done <= '0;
      read_slot <= 1'b0;
    end else begin
      if (start) slot_used[write_slot] <= 1'b1;
      if (s7_valid && s7_ctl.last) slot_done[s7_ctl.slot] <= 1'b1;
      if (out_take) begin
        slot_used[read_slot] <= 1'b0;
        slot_done[read_slot] <= 1'b0;
        read_slot <= !read_slot;
      end
    end
  end

  // Offer the oldest finished slot
  assign ujobs.valid = rst_n && slot_done[read_slot];
  assign ujobs.data = slot_job[read_slot];
  assign out_take = ujobs.valid && ujobs.ready;

  // Hold the banks of every job inside
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      ucfg.unwrap_busy[b] = (in_full && in_job.bank == b[0])
          || (slot_used[0] && slot_job[0].bank == b[0])
          || (slot_used[1] && slot_job[1].bank == b[0]);
    end
  end

endmodule
