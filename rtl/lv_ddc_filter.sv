// DDC decimating filter

module lv_ddc_filter #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,

    lv_cfg_if.ddc cfg,

    lv_ddc_mix_if.filter mixed,
    lv_stream_if.source  baseband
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

  // Sample halves
  localparam int unsigned SPLIT = 12;
  localparam int unsigned HALF_PART_W = SAMPLE_W - SPLIT + 1;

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
  localparam logic signed [BB_W-1:0] BB_MAX = {1'b0, {(BB_W - 1) {1'b1}}};
  localparam logic signed [BB_W-1:0] BB_MIN = {1'b1, {(BB_W - 1) {1'b0}}};

  // Filter products, one per sample half of I and Q
  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_I_HIGH = 0;
  localparam int unsigned PART_I_LOW = 1;
  localparam int unsigned PART_Q_HIGH = 2;
  localparam int unsigned PART_Q_LOW = 3;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [HALF_PART_W-1:0] half_t;
  typedef logic signed [COEF_PART_W-1:0] coef_part_t;
  typedef logic signed [TAP_PIECE_W-1:0] tap_piece_t;
  typedef logic signed [TAP_PART_W-1:0] tap_part_t;
  typedef logic signed [ACC_PART_W-1:0] acc_part_t;
  typedef logic signed [FIR_W-1:0] fir_t;

  // Products of one tap half by the upper and lower coefficient halves
  typedef struct packed {
    tap_piece_t upper;
    tap_piece_t lower;
  } tap_pair_t;

  typedef struct packed {
    logic signed [BB_W-1:0] i;
    logic signed [BB_W-1:0] q;
  } out_iq_t;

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
  logic [TAP_W-1:0] job_fill;
  logic [SLOT_W-1:0] job_slot;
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
  ddc_meta_t meta_out;
  logic iq_out_valid;
  out_iq_t iq_out;
  /* verilator lint_off UNUSEDSIGNAL */
  logic meta_out_valid;
  logic [LEVEL_W-1:0] meta_level;
  logic iq_in_ready;
  logic [LEVEL_W-1:0] iq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Write history
  assign bank_waddr  = {mixed.pos[0], write_slot};
  assign bank_wdata  = {mixed.i, mixed.q};
  assign filled_next = (filled == TAP_W'(DDC_TAPS)) ? filled : filled + 1'b1;

  always_comb begin
    for (int unsigned b = 0; b < BANKS_USED; b++) begin
      bank_we[b] = mixed.valid && (int'(mixed.pos) >> 1) == b;
    end
  end

  // Close frame after its last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= '0;
      filled <= '0;
      job_ready <= 1'b0;
    end else begin
      if (mixed.valid && mixed.pos == POS_W'(N_CH - 1)) begin
        write_slot <= write_slot + 1'b1;
        filled <= filled_next;
        job_ready <= 1'b1;
      end else if (take) begin
        job_ready <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mixed.valid && mixed.pos == POS_W'(N_CH - 1)) begin
      job_slot <= write_slot;
      job_fill <= filled_next;
    end
  end

  // Take next job
  assign issue_last = busy && tap == TAP_W'(DDC_TAPS - 1);
  assign take = job_ready && (!busy || issue_last) && (!mixed.job_has_out || meta_in_ready);
  assign mixed.take = take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      tap  <= '0;
    end else if (take && mixed.job_has_out) begin
      busy <= 1'b1;
      tap  <= '0;
    end else if (issue_last) begin
      busy <= 1'b0;
    end else if (busy) begin
      tap <= tap + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take && mixed.job_has_out) begin
      read_ch <= mixed.job_meta.ch;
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
      .payload_t(ddc_meta_t),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_meta_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take && mixed.job_has_out),
      .in_ready(meta_in_ready),
      .in_data(mixed.job_meta),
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
