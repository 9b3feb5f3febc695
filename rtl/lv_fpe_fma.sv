// Fused multiply-add pipeline

module lv_fpe_fma (
    input logic clk,

    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] c,

    output logic [31:0] result
);

  import lv_pkg::*;
  import lv_fp32_pkg::*;

  localparam int unsigned HALF_W = SIG_W / 2;
  localparam int unsigned PROD_W = 2 * SIG_W;
  localparam int unsigned PART_W = 2 * HALF_W;

  // The sum window holds, from the top, a leading addend, a two-bit gap, the
  // product and three guard bits. An addend that falls under the window is
  // jammed into its lowest bit, which stays under the round bit even when one
  // product operand is subnormal and the sum loses a bit.
  localparam int unsigned GAP_W = 2;
  localparam int unsigned GUARD_W = 3;
  localparam int unsigned SUM_W = SIG_W + GAP_W + PROD_W + GUARD_W;
  localparam int unsigned HEAD_W = SUM_W - PROD_W - GUARD_W;
  localparam int unsigned LOW_W = PROD_W + GUARD_W;
  localparam int unsigned ALIGN_W = SUM_W + SIG_W;
  localparam int unsigned SHIFT_W = $clog2(SUM_W + 1);
  localparam int unsigned LZC_W = $clog2(SUM_W + 1);

  // Biased exponent of the window's top bit for the product: ea + eb - 127 + 27
  localparam int signed PROD_TOP_OFFSET = 100;

  // Normalization frame: the window followed by room for a right shift of
  // up to DENORM_MAX bits, which sends every window bit below the round bit.
  localparam int unsigned DENORM_MAX = SIG_W + 1;
  localparam int unsigned NORM_W = SUM_W + DENORM_MAX;
  localparam int unsigned DENORM_W = $clog2(DENORM_MAX + 1);
  localparam int unsigned STICKY_W = NORM_W - 1 - SIG_W;
  localparam int unsigned STICKY_GROUP_W = 8;
  localparam int unsigned STICKY_GROUPS = (STICKY_W + STICKY_GROUP_W - 1) / STICKY_GROUP_W;

  localparam logic signed [EXP_W-1:0] SUM_SPAN = EXP_W'(SUM_W);
  localparam logic signed [EXP_W-1:0] DENORM_FLOOR = -EXP_W'(DENORM_MAX);

  typedef struct packed {
    logic is_zero;
    logic is_inf;
    logic is_nan;
    logic [SIG_W-1:0] sig;
    logic signed [EXP_W-1:0] exp;
  } operand_t;

  function automatic operand_t unpack(input logic [30:0] value);
    operand_t unpacked;
    logic [BEXP_W-1:0] field;
    field = value[30:FIELD_W];
    unpacked.is_zero = value[30:0] == '0;
    unpacked.is_inf = field == EXP_ONES && value[FIELD_W-1:0] == '0;
    unpacked.is_nan = field == EXP_ONES && value[FIELD_W-1:0] != '0;
    unpacked.sig = {field != '0, value[FIELD_W-1:0]};
    unpacked.exp = (field == '0) ? EXP_W'(1) : EXP_W'(field);
    return unpacked;
  endfunction

  // Unpack, classify and find the addend shift
  operand_t op_a;
  operand_t op_b;
  operand_t op_c;
  logic prod_sign;
  logic addend_sign;
  logic prod_zero;
  logic prod_inf;
  logic any_nan;
  logic invalid;
  logic signed [EXP_W-1:0] prod_top;
  logic signed [EXP_W-1:0] shift_raw;
  logic addend_leads;
  logic [SHIFT_W-1:0] shift;

  assign op_a = unpack(a[30:0]);
  assign op_b = unpack(b[30:0]);
  assign op_c = unpack(c[30:0]);
  assign prod_sign = a[31] ^ b[31];
  assign addend_sign = c[31];
  assign prod_zero = op_a.is_zero || op_b.is_zero;
  assign prod_inf = op_a.is_inf || op_b.is_inf;
  assign any_nan = op_a.is_nan || op_b.is_nan || op_c.is_nan;
  assign invalid = (op_a.is_inf && op_b.is_zero) || (op_b.is_inf && op_a.is_zero)
      || (prod_inf && op_c.is_inf && prod_sign != addend_sign);

  assign prod_top = op_a.exp + op_b.exp - EXP_W'(PROD_TOP_OFFSET);
  assign shift_raw = prod_top - op_c.exp;

  // Place the addend at the top when the product cannot reach its round bit
  assign addend_leads = prod_zero || (!op_c.is_zero && shift_raw < 0);

  always_comb begin
    if (addend_leads || shift_raw < 0) begin
      shift = '0;
    end else if (shift_raw > SUM_SPAN) begin
      shift = SHIFT_W'(SUM_W);
    end else begin
      shift = SHIFT_W'(shift_raw);
    end
  end

  logic [SIG_W-1:0] s1_sig_a;
  logic [SIG_W-1:0] s1_sig_b;
  logic [SIG_W-1:0] s1_sig_c;
  logic [SHIFT_W-1:0] s1_shift;
  logic signed [EXP_W-1:0] s1_top_exp;
  logic s1_prod_sign;
  logic s1_addend_sign;
  logic s1_zero_sign;
  logic s1_special;
  logic [31:0] s1_special_value;

  always_ff @(posedge clk) begin
    s1_sig_a <= op_a.sig;
    s1_sig_b <= op_b.sig;
    s1_sig_c <= op_c.sig;
    s1_shift <= shift;
    s1_top_exp <= addend_leads ? op_c.exp : prod_top;
    s1_prod_sign <= prod_sign;
    s1_addend_sign <= addend_sign;
    s1_zero_sign <= prod_zero && op_c.is_zero && prod_sign && addend_sign;
    s1_special <= any_nan || invalid || prod_inf || op_c.is_inf;
    if (any_nan || invalid) begin
      s1_special_value <= QNAN;
    end else if (prod_inf) begin
      s1_special_value <= {prod_sign, INF_MAGNITUDE};
    end else begin
      s1_special_value <= {addend_sign, INF_MAGNITUDE};
    end
  end

  // Multiply halves and align the addend
  logic [ALIGN_W-1:0] aligned;
  logic [  SUM_W-1:0] addend_window;

  assign aligned = {s1_sig_c, {SUM_W{1'b0}}} >> s1_shift;

  // Jam the shifted-out addend bits into the lowest window bit
  always_comb begin
    addend_window = aligned[ALIGN_W-1:SIG_W];
    addend_window[0] = aligned[SIG_W] || (aligned[SIG_W-1:0] != '0);
  end

  logic [PART_W-1:0] s2_part_ll;
  logic [PART_W-1:0] s2_part_lh;
  logic [PART_W-1:0] s2_part_hl;
  logic [PART_W-1:0] s2_part_hh;
  logic [SUM_W-1:0] s2_addend;
  logic signed [EXP_W-1:0] s2_top_exp;
  logic s2_prod_sign;
  logic s2_addend_sign;
  logic s2_zero_sign;
  logic s2_special;
  logic [31:0] s2_special_value;

  always_ff @(posedge clk) begin
    s2_part_ll <= s1_sig_a[HALF_W-1:0] * s1_sig_b[HALF_W-1:0];
    s2_part_lh <= s1_sig_a[HALF_W-1:0] * s1_sig_b[SIG_W-1:HALF_W];
    s2_part_hl <= s1_sig_a[SIG_W-1:HALF_W] * s1_sig_b[HALF_W-1:0];
    s2_part_hh <= s1_sig_a[SIG_W-1:HALF_W] * s1_sig_b[SIG_W-1:HALF_W];
    s2_addend <= addend_window;
    s2_top_exp <= s1_top_exp;
    s2_prod_sign <= s1_prod_sign;
    s2_addend_sign <= s1_addend_sign;
    s2_zero_sign <= s1_zero_sign;
    s2_special <= s1_special;
    s2_special_value <= s1_special_value;
  end

  // Choose between add and subtract one stage early, and prepare the head of
  // the window for both carries. The add stage then starts from registers and
  // its carry chain covers only the product bits.
  logic s2_subtract;
  logic [SUM_W:0] s2_addend_term;

  assign s2_subtract = s2_prod_sign ^ s2_addend_sign;
  assign s2_addend_term = s2_subtract ? ~{1'b0, s2_addend} : {1'b0, s2_addend};

  // Sum the partial products
  logic [PROD_W-1:0] product;
  logic signed [EXP_W-1:0] limit;
  logic [SUM_W-1:0] limit_mask;
  logic denorm;
  logic [DENORM_W-1:0] denorm_shift;

  assign product = {s2_part_hh, {PART_W{1'b0}}}
      + {{HALF_W{1'b0}}, s2_part_lh, {HALF_W{1'b0}}}
      + {{HALF_W{1'b0}}, s2_part_hl, {HALF_W{1'b0}}}
      + {{PART_W{1'b0}}, s2_part_ll};

  // Stop the left shift where the exponent reaches 1, and shift right when
  // the window top already lies under it
  assign limit = s2_top_exp - EXP_W'(1);
  assign denorm = limit < 0;

  always_comb begin
    limit_mask = '0;
    if (!denorm && limit < SUM_SPAN) begin
      limit_mask[LZC_W'(SUM_W-1)-LZC_W'(limit)] = 1'b1;
    end
    if (!denorm) begin
      denorm_shift = '0;
    end else if (limit < DENORM_FLOOR) begin
      denorm_shift = DENORM_W'(DENORM_MAX);
    end else begin
      denorm_shift = DENORM_W'(-limit);
    end
  end

  logic [PROD_W-1:0] s3_product;
  logic [SUM_W-1:0] s3_addend;
  logic signed [EXP_W-1:0] s3_top_exp;
  logic [SUM_W-1:0] s3_limit_mask;
  logic s3_denorm;
  logic [DENORM_W-1:0] s3_denorm_shift;
  logic s3_prod_sign;
  logic s3_addend_sign;
  logic s3_subtract;
  logic [SUM_W:0] s3_addend_term;
  logic [HEAD_W:0] s3_term_head_carried;
  logic [HEAD_W-1:0] s3_addend_head_borrowed;
  logic s3_zero_sign;
  logic s3_special;
  logic [31:0] s3_special_value;

  always_ff @(posedge clk) begin
    s3_product <= product;
    s3_addend <= s2_addend;
    s3_top_exp <= s2_top_exp;
    s3_limit_mask <= limit_mask;
    s3_denorm <= denorm;
    s3_denorm_shift <= denorm_shift;
    s3_prod_sign <= s2_prod_sign;
    s3_addend_sign <= s2_addend_sign;
    s3_subtract <= s2_subtract;
    s3_addend_term <= s2_addend_term;
    s3_term_head_carried <= s2_addend_term[SUM_W:LOW_W] + 1'b1;
    s3_addend_head_borrowed <= s2_addend[SUM_W-1:LOW_W] - 1'b1;
    s3_zero_sign <= s2_zero_sign;
    s3_special <= s2_special;
    s3_special_value <= s2_special_value;
  end

  // Add, or subtract in both orders. The product lies under the head of the
  // window, so the head only takes the carry or borrow of the low part.
  logic [LOW_W-1:0] prod_low;
  logic [LOW_W:0] forward_low;
  logic [LOW_W:0] reverse_low;
  logic [SUM_W:0] forward;
  logic [SUM_W-1:0] reverse;
  logic negative;

  assign prod_low = {s3_product, {GUARD_W{1'b0}}};
  assign forward_low = {1'b0, prod_low} + {1'b0, s3_addend_term[LOW_W-1:0]}
      + (LOW_W + 1)'(s3_subtract);
  assign reverse_low = {1'b0, s3_addend[LOW_W-1:0]} - {1'b0, prod_low};
  assign forward = {
    forward_low[LOW_W] ? s3_term_head_carried : s3_addend_term[SUM_W:LOW_W], forward_low[LOW_W-1:0]
  };
  assign reverse = {
    reverse_low[LOW_W] ? s3_addend_head_borrowed : s3_addend[SUM_W-1:LOW_W], reverse_low[LOW_W-1:0]
  };
  assign negative = s3_subtract && forward[SUM_W];

  logic [SUM_W-1:0] s4_forward;
  logic [SUM_W-1:0] s4_reverse;
  logic s4_negative;
  logic s4_sign;
  logic signed [EXP_W-1:0] s4_top_exp;
  logic [SUM_W-1:0] s4_limit_mask;
  logic s4_denorm;
  logic [DENORM_W-1:0] s4_denorm_shift;
  logic s4_zero_sign;
  logic s4_special;
  logic [31:0] s4_special_value;

  always_ff @(posedge clk) begin
    s4_forward <= forward[SUM_W-1:0];
    s4_reverse <= reverse;
    s4_negative <= negative;
    s4_sign <= negative ? s3_addend_sign : s3_prod_sign;
    s4_top_exp <= s3_top_exp;
    s4_limit_mask <= s3_limit_mask;
    s4_denorm <= s3_denorm;
    s4_denorm_shift <= s3_denorm_shift;
    s4_zero_sign <= s3_zero_sign;
    s4_special <= s3_special;
    s4_special_value <= s3_special_value;
  end

  // Pick the positive result, counting leading zeros of both beside the pick.
  // The choice waits for this stage because the sign of the sum settles last.
  logic [SUM_W-1:0] magnitude;
  logic [LZC_W-1:0] forward_zeros;
  logic [LZC_W-1:0] reverse_zeros;
  logic [LZC_W-1:0] lead_zeros;

  assign magnitude  = s4_negative ? s4_reverse : s4_forward;
  assign lead_zeros = s4_negative ? reverse_zeros : forward_zeros;

  lv_fpe_lzc #(
      .WIDTH(SUM_W)
  ) u_lzc_forward (
      .value(s4_forward | s4_limit_mask),
      .count(forward_zeros)
  );

  lv_fpe_lzc #(
      .WIDTH(SUM_W)
  ) u_lzc_reverse (
      .value(s4_reverse | s4_limit_mask),
      .count(reverse_zeros)
  );

  // Normalize down to the subnormal boundary
  logic [NORM_W-1:0] left_frame;
  logic [NORM_W-1:0] right_frame;
  logic [NORM_W-1:0] frame;
  logic [SIG_W-1:0] mantissa;
  logic round_bit;
  logic [STICKY_GROUPS-1:0] sticky_groups;
  logic signed [EXP_W-1:0] norm_exp;
  logic magnitude_zero;
  logic overflow;

  assign left_frame = {magnitude, {DENORM_MAX{1'b0}}} << lead_zeros;
  assign right_frame = {magnitude, {DENORM_MAX{1'b0}}} >> s4_denorm_shift;
  assign frame = s4_denorm ? right_frame : left_frame;
  assign mantissa = frame[NORM_W-1-:SIG_W];
  assign round_bit = frame[NORM_W-1-SIG_W];
  assign norm_exp = s4_top_exp - signed'(EXP_W'(lead_zeros));
  assign magnitude_zero = magnitude == '0;
  assign overflow = mantissa[SIG_W-1] && norm_exp > EXP_MAX;

  // Gather the sticky bits in groups, finished in the round stage
  always_comb begin
    for (int g = 0; g < STICKY_GROUPS; g++) begin
      sticky_groups[g] = STICKY_GROUP_W'(frame[STICKY_W-1:0] >> (g * STICKY_GROUP_W)) != '0;
    end
  end

  logic [FIELD_W-1:0] s5_fraction;
  logic s5_round_bit;
  logic [STICKY_GROUPS-1:0] s5_sticky_groups;
  logic [BEXP_W-1:0] s5_exp_field;
  logic s5_overflow;
  logic s5_sign;
  logic s5_zero;
  logic s5_zero_sign;
  logic s5_special;
  logic [31:0] s5_special_value;

  always_ff @(posedge clk) begin
    s5_fraction <= mantissa[FIELD_W-1:0];
    s5_round_bit <= round_bit;
    s5_sticky_groups <= sticky_groups;
    s5_exp_field <= mantissa[SIG_W-1] ? norm_exp[BEXP_W-1:0] : '0;
    s5_overflow <= overflow;
    s5_sign <= s4_sign;
    s5_zero <= magnitude_zero;
    s5_zero_sign <= s4_zero_sign;
    s5_special <= s4_special;
    s5_special_value <= s4_special_value;
  end

  // Round to nearest even and pack
  logic round_up;
  logic [30:0] rounded;

  assign round_up = s5_round_bit && (s5_sticky_groups != '0 || s5_fraction[0]);
  assign rounded  = {s5_exp_field, s5_fraction} + 31'(round_up);

  always_comb begin
    if (s5_special) begin
      result = s5_special_value;
    end else if (s5_zero) begin
      result = {s5_zero_sign, 31'b0};
    end else if (s5_overflow) begin
      result = {s5_sign, INF_MAGNITUDE};
    end else begin
      result = {s5_sign, rounded};
    end
  end

endmodule
