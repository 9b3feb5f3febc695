// Correlator unit testbench

module tb_corr;

  import lv_pkg::*;

  parameter int unsigned N_CH = 8;
  parameter int unsigned N_CODES = 8;
  parameter int unsigned MAX_TAPS = 2044;
  parameter int unsigned MIN_READS = 256;

  localparam int unsigned MAX_SAMPLES = 16384;
  localparam int unsigned MAX_BEATS = MAX_SAMPLES * N_CODES;
  localparam int unsigned MAX_PHASES = 16;
  localparam int unsigned IDLE_LIMIT = 20000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SHOW_ERRORS = 10;

  logic clk = 1'b0;
  logic rst_n;

  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(bb_beat_t)
  ) baseband (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(corr_beat_t)
  ) corr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_corr #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .MAX_TAPS(MAX_TAPS),
      .MIN_READS(MIN_READS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .baseband(baseband),
      .corr(corr)
  );

  always #1 clk = !clk;

  // Vectors
  int unsigned gap[MAX_SAMPLES];
  bb_beat_t samples[MAX_SAMPLES];
  corr_beat_t expected[MAX_BEATS];
  int unsigned phase_samples[MAX_PHASES];
  int unsigned phase_reset[MAX_PHASES];
  int unsigned phases;
  int unsigned phase_reads[MAX_PHASES];
  logic [CODE_LEN_W-1:0] phase_len[MAX_PHASES][N_CODES];
  logic [CHIP_BITS-1:0] phase_chips[MAX_PHASES][N_CODES];

  // Read the vector file
  task automatic load_vectors(input string path);
    int fd;
    int unsigned codes;
    int unsigned length;
    int unsigned longest;
    int unsigned sample_base;
    int unsigned beat_base;
    logic [CHIP_BITS-1:0] chips;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s", path);
    void'($fscanf(fd, "%h", codes));
    if (codes != N_CODES) $fatal(1, "tb: vectors are for %0d codes", codes);
    void'($fscanf(fd, "%h", phases));
    if (phases > MAX_PHASES) $fatal(1, "tb: more than %0d phases", MAX_PHASES);

    sample_base = 0;
    beat_base   = 0;
    for (int p = 0; p < phases; p++) begin
      longest = 0;
      for (int c = 0; c < N_CODES; c++) begin
        void'($fscanf(fd, "%h %h", length, chips));
        phase_len[p][c]   = CODE_LEN_W'(length);
        phase_chips[p][c] = chips;
        if (length > longest) longest = length;
      end
      phase_reads[p] = (4 * longest > MIN_READS) ? 4 * longest : MIN_READS;

      void'($fscanf(fd, "%h %h", phase_samples[p], phase_reset[p]));
      if (sample_base + phase_samples[p] > MAX_SAMPLES) begin
        $fatal(1, "tb: more than %0d channel-samples", MAX_SAMPLES);
      end
      for (int n = 0; n < phase_samples[p]; n++) begin
        bb_beat_t beat;
        logic [BB_W-1:0] i;
        logic [BB_W-1:0] q;
        logic [CH_W-1:0] ch;
        index_t index;
        tag_t tag;
        run_len_t run_len;
        epoch_t epoch;
        index_t gap_lo;
        void'($fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h",
            gap[sample_base+n],
            ch,
            i,
            q,
            index,
            tag,
            run_len,
            epoch,
            gap_lo
        ));
        beat.ch = ch;
        beat.i = i;
        beat.q = q;
        beat.index = index;
        beat.tag = tag;
        beat.run_len = run_len;
        beat.epoch = epoch;
        beat.gap_lo = gap_lo;
        samples[sample_base+n] = beat;
      end
      for (int n = 0; n < phase_samples[p] * N_CODES; n++) begin
        corr_beat_t beat;
        logic [CODE_W-1:0] code;
        logic [CH_W-1:0] ch;
        logic [ACC_W-1:0] ci;
        logic [ACC_W-1:0] cq;
        logic [ENERGY_W-1:0] energy;
        index_t index;
        tag_t tag;
        run_len_t run_len;
        epoch_t epoch;
        index_t gap_lo;
        logic last;
        void'($fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h",
            code,
            ch,
            ci,
            cq,
            energy,
            index,
            tag,
            run_len,
            epoch,
            gap_lo,
            last
        ));
        beat.code = code;
        beat.ch = ch;
        beat.i = ci;
        beat.q = cq;
        beat.energy = energy;
        beat.index = index;
        beat.tag = tag;
        beat.run_len = run_len;
        beat.epoch = epoch;
        beat.gap_lo = gap_lo;
        beat.last = last;
        expected[beat_base+n] = beat;
      end
      sample_base += phase_samples[p];
      beat_base += phase_samples[p] * N_CODES;
    end
    $fclose(fd);
    $display("tb: %0d phases, %0d channel-samples", phases, sample_base);
  endtask

  // Tie off the configuration the correlator does not read
  initial begin
    cfg.run = 1'b0;
    cfg.epoch = '0;
    cfg.code_en = '0;
    cfg.cycle = '0;
    cfg.nco_fword = '0;
    cfg.ddc_shift = '0;
    cfg.cable_delay = '0;
    cfg.w_det = '0;
    cfg.holdoff = '0;
    cfg.cfar_alpha = '0;
    cfg.cfar_floor_mant = '0;
    cfg.cfar_floor_exp = '0;
    cfg.gate_shift = '0;
  end

  // Drive, receive and check cycle by cycle
  initial begin
    string path;
    int unsigned stall;
    int unsigned seed;
    bit rate_check;
    int unsigned sample_base;
    int unsigned beat_base;
    int unsigned send;
    int unsigned recv;
    int unsigned wait_left;
    int unsigned hold_left;
    int unsigned idle;
    int unsigned errors;
    int unsigned beats_checked;
    longint unsigned cycle;
    longint unsigned first_beat_cycle;
    int unsigned interval;
    int unsigned interval_max;
    int unsigned interval_min;
    int unsigned groups;
    bit failed;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "tb: +vectors=FILE is required");
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rate_check = $test$plusargs("rate");
    void'($urandom(seed));
    load_vectors(path);

    errors = 0;
    beats_checked = 0;
    cycle = 0;
    failed = 1'b0;
    sample_base = 0;
    beat_base = 0;

    for (int p = 0; p < phases && !failed; p++) begin
      // Reset before every phase, the later ones in mid-traffic, and load its codes
      rst_n <= 1'b0;
      baseband.valid <= 1'b0;
      corr.ready <= 1'b0;
      for (int c = 0; c < N_CODES; c++) begin
        cfg.code_len[c]   <= phase_len[p][c];
        cfg.code_chips[c] <= phase_chips[p][c];
      end
      repeat (RESET_CYCLES) @(posedge clk);
      rst_n <= 1'b1;
      $display("tb: phase %0d, %0d channel-samples, T %0d, reset after %0d beats", p,
               phase_samples[p], phase_reads[p], phase_reset[p]);

      send = 0;
      recv = 0;
      idle = 0;
      wait_left = gap[sample_base];
      hold_left = 0;
      groups = 0;
      first_beat_cycle = 0;
      interval_max = 0;
      interval_min = '1;

      forever begin
        @(posedge clk);
        cycle++;
        idle++;

        // Account for the transfers of the cycle that just ended
        if (baseband.valid && baseband.ready) begin
          send++;
          if (send < phase_samples[p]) wait_left = gap[sample_base+send];
        end else if (wait_left > 0) begin
          wait_left--;
        end

        if (corr.valid && corr.ready) begin
          corr_beat_t want;
          want = expected[beat_base+recv];
          if (corr.data !== want) begin
            errors++;
            if (errors <= SHOW_ERRORS) begin
              $display("tb: MISMATCH phase %0d beat %0d (code %0d ch %0d)", p, recv, want.code,
                       want.ch);
              $display("tb:   got  ci %0d cq %0d energy %0d tag %h index %h last %0d",
                       $signed(corr.data.i), $signed(corr.data.q), corr.data.energy, corr.data.tag,
                       corr.data.index, corr.data.last);
              $display("tb:   want ci %0d cq %0d energy %0d tag %h index %h last %0d", $signed(
                                                                                           want.i),
                       $signed(want.q), want.energy, want.tag, want.index, want.last);
            end
          end
          if (corr.data.code == '0) begin
            // Measure from the third channel-sample on, once the pipeline is full
            if (groups >= 2) begin
              interval = int'(cycle - first_beat_cycle);
              if (interval > interval_max) interval_max = interval;
              if (interval < interval_min) interval_min = interval;
            end
            first_beat_cycle = cycle;
            groups++;
            if (groups % 500 == 0) begin
              $display("tb: phase %0d, %0d channel-samples out, %0d errors", p, groups, errors);
            end
          end
          recv++;
          beats_checked++;
          idle = 0;
        end

        // Leave before driving, so the reset of the next phase is the only drive in this step
        if (recv >= phase_samples[p] * N_CODES || recv >= phase_reset[p]) break;

        if (idle > IDLE_LIMIT) begin
          $display("tb: FAIL no output for %0d cycles (phase %0d, %0d of %0d beats)", IDLE_LIMIT,
                   p, recv, phase_samples[p] * N_CODES);
          failed = 1'b1;
          break;
        end

        // Offer the next sample
        baseband.valid <= send < phase_samples[p] && wait_left == 0;
        baseband.data  <= samples[sample_base+((send<phase_samples[p])?send : 0)];

        // Draw the output stall, with a long block now and then
        if (hold_left > 0) begin
          hold_left--;
        end else if (stall != 0 && $urandom_range(999, 0) < 2) begin
          hold_left = $urandom_range(2 * phase_reads[p] + 100, 10);
        end
        corr.ready <= hold_left == 0 && $urandom_range(99, 0) >= stall;
      end

      if (rate_check && interval_max > 0) begin
        $display("tb: phase %0d cycles per channel-sample: min %0d, max %0d, limit T + 4 = %0d", p,
                 interval_min, interval_max, phase_reads[p] + 4);
      end
      if (rate_check && (interval_max == 0 || interval_max > phase_reads[p] + 4)) begin
        $display("tb: FAIL channel-sample rate above T + 4");
        failed = 1'b1;
      end
      sample_base += phase_samples[p];
      beat_base += phase_samples[p] * N_CODES;
    end

    $display("tb: %0d beats checked, %0d mismatches", beats_checked, errors);
    if (errors != 0) failed = 1'b1;
    $display("tb: %s", failed ? "FAIL" : "PASS");
    $finish;
  end

endmodule
