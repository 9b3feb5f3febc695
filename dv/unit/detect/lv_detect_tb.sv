// Detector unit testbench

module lv_detect_tb;

  import lv_pkg::*;
  import lv_detect_pkg::with_phase;

  parameter int unsigned N_CH = 8;
  parameter int unsigned N_CODES = 8;
  parameter bit PHASE = 1'b0;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned REPORT_LIMIT = 5;

  typedef struct {
    byte kind;
    int unsigned code;
    int unsigned ch;
    tag_t time_tag;
    int unsigned epoch;
    int unsigned enable_count;
    int unsigned cut;
    int unsigned overflow;
    int unsigned disc;
    tag_t gap_lo;
    tag_t gap_hi;
    int unsigned phase;
  } expect_t;

  logic clk;
  logic rst_n;

  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(corr_beat_t)
  ) corr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Messages of either build, with phase 0 where the build has none
  logic msg_valid;
  logic msg_ready;
  det_phase_msg_t msg_data;

  // Arrival that leaves stage 3 in the next cycle, read inside the detector
  logic leave_next;
  logic [CODE_W-1:0] leave_code;

  if (PHASE) begin : g_phase
    lv_stream_if #(
        .payload_t(det_phase_msg_t)
    ) msgs (
        .clk  (clk),
        .rst_n(rst_n)
    );

    lv_detect #(
        .N_CH(N_CH),
        .N_CODES(N_CODES),
        .PHASE(1'b1),
        .msg_type(det_phase_msg_t)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .corr (corr),
        .msgs (msgs)
    );

    assign msg_valid = msgs.valid;
    assign msg_data = msgs.data;
    assign msgs.ready = msg_ready;
    assign leave_next = dut.s3_valid && !dut.s3_kill && dut.s3_arrival.valid
        && dut.phase == dut.PH_ARRIVAL - 1'b1;
    assign leave_code = dut.s3_info.code;
  end else begin : g_plain
    lv_stream_if #(
        .payload_t(det_msg_t)
    ) msgs (
        .clk  (clk),
        .rst_n(rst_n)
    );

    lv_detect #(
        .N_CH(N_CH),
        .N_CODES(N_CODES)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .corr (corr),
        .msgs (msgs)
    );

    assign msg_valid = msgs.valid;
    assign msg_data = with_phase(msgs.data, '0);
    assign msgs.ready = msg_ready;
    assign leave_next = dut.s3_valid && !dut.s3_kill && dut.s3_arrival.valid
        && dut.phase == dut.PH_ARRIVAL - 1'b1;
    assign leave_code = dut.s3_info.code;
  end

  // Test state
  corr_beat_t beats[$];
  expect_t expected[$];
  int unsigned backpressure;
  int unsigned offer;
  int unsigned samples_sent;
  int unsigned beats_taken;
  int unsigned beats_queued;
  int unsigned last_beat[N_CODES];
  int unsigned markers_seen;
  int unsigned arrivals_seen;
  int unsigned errors;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;
  longint unsigned case_start;
  logic [N_CODES-1:0] code_en;
  logic [N_CODES-1:0] code_en_cleared;
  int unsigned toggles_asked;
  int unsigned toggles_done;
  logic toggle_busy;
  logic toggle_at_arrival;
  logic [N_CODES-1:0] toggle_mask;
  int unsigned toggle_cycles;
  int unsigned toggle_left;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Drive beats, holding each offer until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      corr.valid <= 1'b0;
    end else begin
      if (corr.valid && corr.ready) beats_taken <= beats_taken + 1;
      if (corr.valid && corr.ready && corr.data.last) samples_sent <= samples_sent + 1;
      if (!corr.valid || corr.ready) begin
        if (beats.size() != 0 && $urandom_range(99) < offer) begin
          corr.valid <= 1'b1;
          corr.data  <= beats.pop_front();
        end else begin
          corr.valid <= 1'b0;
        end
      end
    end
  end

  assign cfg.code_en = code_en & ~code_en_cleared;

  // Clear the enables of a mask for a few cycles, at once or so that they read clear in the cycle
  // an arrival of the mask leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      code_en_cleared <= '0;
      toggle_busy <= 1'b0;
      toggles_done <= toggles_asked;
    end else if (toggles_asked != toggles_done && !toggle_busy
        && (!toggle_at_arrival || (leave_next && toggle_mask[leave_code]))) begin
      code_en_cleared <= toggle_mask;
      toggle_left <= toggle_cycles - 1;
      toggle_busy <= 1'b1;
    end else if (toggle_busy) begin
      if (toggle_left == 0) begin
        code_en_cleared <= '0;
        toggle_busy <= 1'b0;
        toggles_done <= toggles_asked;
      end else begin
        toggle_left <= toggle_left - 1;
      end
    end
  end

  // Take messages under random backpressure and compare them in order
  always @(posedge clk) begin
    if (!rst_n) begin
      msg_ready <= 1'b0;
    end else begin
      msg_ready <= $urandom_range(99) >= backpressure;
      if (msg_valid && msg_ready) check(msg_data);
    end
  end

  function automatic void check(input det_phase_msg_t msg);
    expect_t want;
    logic match;
    if (msg.kind == MSG_MARKER) markers_seen++;
    else arrivals_seen++;
    if (expected.size() == 0 || expected[0].kind == "X" || expected[0].kind == "E") begin
      report(msg, "unexpected message");
      return;
    end
    want = expected.pop_front();
    if (want.kind == "A") begin
      match = msg.kind == MSG_ARRIVAL && msg.code == CODE_W'(want.code) && msg.ch == CH_W'(want.ch)
          && msg.time_tag == want.time_tag && msg.epoch == EPOCH_W'(want.epoch)
          && msg.enable_count == EPOCH_W'(want.enable_count) && msg.cut == want.cut[0]
          && msg.overflow == want.overflow[0] && !msg.disc
          && msg.gap_lo == '0 && msg.gap_hi == '0 && (!PHASE || msg.phase == TURN_W'(want.phase));
    end else begin
      match = msg.kind == MSG_MARKER && msg.code == '0 && msg.ch == CH_W'(want.ch)
          && msg.time_tag == want.time_tag && msg.epoch == EPOCH_W'(want.epoch)
          && msg.enable_count == '0 && !msg.cut && !msg.overflow && msg.disc == want.disc[0]
          && msg.gap_lo == want.gap_lo && msg.gap_hi == want.gap_hi && msg.phase == '0;
    end
    if (!match) begin
      report(msg, "mismatch");
      if (errors <= REPORT_LIMIT) begin
        $display(
            "    expected %s code %0d ch %0d time %h epoch %0d count %0d cut %0d overflow %0d disc %0d phase %h",
            want.kind == "A" ? "arrival" : "marker", want.code, want.ch, want.time_tag, want.epoch,
            want.enable_count, want.cut, want.overflow, want.disc, PHASE ? want.phase : 0);
      end
    end
  endfunction

  function automatic void report(input det_phase_msg_t msg, input string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display(
          "  %s at cycle %0d: got %s code %0d ch %0d time %h epoch %0d count %0d cut %0d overflow %0d disc %0d phase %h",
          what, cycle, msg.kind == MSG_MARKER ? "marker" : "arrival", msg.code, msg.ch,
          msg.time_tag, msg.epoch, msg.enable_count, msg.cut, msg.overflow, msg.disc, msg.phase);
    end
  endfunction

  // Wait until every queued beat has its marker back, while markers keep coming
  task automatic drain();
    int unsigned waited;
    int unsigned last_seen;
    waited = 0;
    last_seen = markers_seen;
    while ((beats.size() != 0 || corr.valid || markers_seen != samples_sent) && waited < STALL_LIMIT)
    begin
      @(posedge clk);
      waited = (markers_seen == last_seen) ? waited + 1 : 0;
      last_seen = markers_seen;
    end
    if (waited >= STALL_LIMIT) begin
      $display("  time-out with %0d beats queued, %0d of %0d markers back", beats.size(),
               markers_seen, samples_sent);
      errors++;
    end
    repeat (4) @(posedge clk);
  endtask

  // Clear enables after a drain, or at the next arrival of the mask once its last queued beat is
  // taken, and wait until they are restored
  task automatic toggle(input int unsigned mask, input int unsigned cycles, input int at_arrival);
    int unsigned waited;
    int unsigned taken;
    int unsigned last;
    last = 0;
    for (int code = 0; code < N_CODES; code++) begin
      if (mask[code] && last_beat[code] > last) last = last_beat[code];
    end
    if (at_arrival == 0) drain();
    waited = 0;
    while (beats_taken < last && waited < STALL_LIMIT) begin
      taken = beats_taken;
      @(posedge clk);
      waited = (beats_taken == taken) ? waited + 1 : 0;
    end
    toggle_mask = N_CODES'(mask);
    toggle_cycles = cycles;
    toggle_at_arrival = at_arrival != 0;
    toggles_asked++;
    waited = 0;
    while (toggles_done != toggles_asked && waited < STALL_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (toggles_done != toggles_asked) begin
      $display("  time-out waiting to clear enables %b", toggle_mask);
      errors++;
    end
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    beats.delete();
    repeat (RESET_CYCLES) @(posedge clk);
    samples_sent = 0;
    beats_taken  = 0;
    beats_queued = 0;
    for (int code = 0; code < N_CODES; code++) last_beat[code] = 0;
    markers_seen = 0;
    rst_n <= 1'b1;
    @(posedge clk);
    case_start = cycle;
  endtask

  task automatic configure(input string key, input longint unsigned value);
    case (key)
      "run": cfg.run = value[0];
      "code_en": code_en = N_CODES'(value);
      "w_det": cfg.w_det = W_DET_W'(value);
      "holdoff": cfg.holdoff = HOLDOFF_W'(value);
      "alpha": cfg.cfar_alpha = ALPHA_W'(value);
      "floor_mant": cfg.cfar_floor_mant = FLOOR_MANT_W'(value);
      "floor_exp": cfg.cfar_floor_exp = CELL_EXP_W'(value);
      "gate": cfg.gate_shift = GATE_SHIFT_W'(value);
      default: begin
        for (int code = 0; code < N_CODES; code++) begin
          if (key == $sformatf("code_len%0d", code)) cfg.code_len[code] = CODE_LEN_W'(value);
        end
      end
    endcase
  endtask

  // Read the expected messages of one case
  task automatic load_expected(input int fd, input string name);
    string   line;
    string   word;
    expect_t item;
    expected.delete();
    forever begin
      if ($fgets(line, fd) == 0) begin
        $display("  expected messages of %s end early", name);
        errors++;
        return;
      end
      item = '{kind: line[0], default: 0};
      if (line[0] == "T") begin
        void'($sscanf(line, "T %s", word));
        if (word != name) begin
          $display("  expected messages are for %s, not %s", word, name);
          errors++;
        end
        continue;
      end
      if (line[0] == "A") begin
        void'($sscanf(
            line,
            "A %d %d %h %d %d %d %h %d",
            item.code,
            item.ch,
            item.time_tag,
            item.epoch,
            item.cut,
            item.overflow,
            item.phase,
            item.enable_count
        ));
      end else if (line[0] == "M") begin
        void'($sscanf(
            line,
            "M %d %h %d %d %h %h",
            item.ch,
            item.time_tag,
            item.epoch,
            item.disc,
            item.gap_lo,
            item.gap_hi
        ));
      end
      expected.push_back(item);
      if (line[0] == "E") return;
    end
  endtask

  initial begin
    string stim_path;
    string expect_path;
    string line;
    string name;
    string key;
    int stim_fd;
    int expect_fd;
    int in_case;
    longint unsigned value;
    int unsigned delay;
    int unsigned mask;
    int at_arrival;
    corr_beat_t beat;
    logic [ACC_W-1:0] beat_i;
    logic [ACC_W-1:0] beat_q;
    int unsigned beat_code;
    int unsigned beat_ch;
    int unsigned beat_last;
    logic [ENERGY_W-1:0] beat_energy;
    index_t beat_index;
    tag_t beat_tag;
    run_len_t beat_run_len;
    epoch_t beat_epoch;
    index_t beat_gap_lo;

    rst_n = 1'b0;
    corr.valid = 1'b0;
    msg_ready = 1'b0;
    cfg.run = 1'b0;
    cfg.epoch = '0;
    code_en = '0;
    cfg.cycle = '0;
    cfg.code_len = '0;
    cfg.w_det = W_DET_DEFAULT;
    cfg.holdoff = HOLDOFF_DEFAULT;
    cfg.cfar_alpha = ALPHA_DEFAULT;
    cfg.cfar_floor_mant = '0;
    cfg.cfar_floor_exp = '0;
    cfg.gate_shift = GATE_SHIFT_DEFAULT;
    toggles_asked = 0;
    passed = 0;
    failed = 0;
    in_case = 0;

    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $display("lv_detect_tb: +stim= and +expect= are required");
      $display("0 passed, 1 failed");
      $fatal(1, "lv_detect_tb: no stimulus");
    end
    stim_fd   = $fopen(stim_path, "r");
    expect_fd = $fopen(expect_path, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $display("lv_detect_tb: cannot open %s or %s", stim_path, expect_path);
      $display("0 passed, 1 failed");
      $fatal(1, "lv_detect_tb: no stimulus");
    end
    $display("lv_detect_tb: N_CH %0d N_CODES %0d PHASE %0d", N_CH, N_CODES, PHASE);

    while ($fgets(
        line, stim_fd
    ) != 0) begin
      case (line[0])
        "T": begin
          void'($sscanf(line, "T %s %d %d", name, backpressure, offer));
          errors = 0;
          arrivals_seen = 0;
          load_expected(expect_fd, name);

          // Start stopped with every code disabled, as the model does
          cfg.run = 1'b0;
          code_en = '0;
          apply_reset();
          in_case = 1;
        end
        "C": begin
          void'($sscanf(line, "C %s %d", key, value));
          drain();
          configure(key, value);
          @(posedge clk);
        end
        "B": begin
          void'($sscanf(
              line,
              "B %d %d %h %h %h %h %h %h %h %h %d",
              beat_code,
              beat_ch,
              beat_i,
              beat_q,
              beat_energy,
              beat_index,
              beat_tag,
              beat_run_len,
              beat_epoch,
              beat_gap_lo,
              beat_last
          ));
          beat.code = CODE_W'(beat_code);
          beat.ch = CH_W'(beat_ch);
          beat.i = signed'(beat_i);
          beat.q = signed'(beat_q);
          beat.energy = beat_energy;
          beat.index = beat_index;
          beat.tag = beat_tag;
          beat.run_len = beat_run_len;
          beat.epoch = beat_epoch;
          beat.gap_lo = beat_gap_lo;
          beat.last = beat_last[0];
          beats.push_back(beat);
          beats_queued++;
          last_beat[beat_code] = beats_queued;
        end
        "K": begin
          void'($sscanf(line, "K %d %d %d", mask, delay, at_arrival));
          toggle(mask, delay, at_arrival);
        end
        "X": begin
          void'($sscanf(line, "X %d", delay));
          repeat (delay) @(posedge clk);
          $display("  reset after %0d cycles with %0d beats queued", delay, beats.size());
          while (expected.size() != 0 && expected[0].kind != "X") void'(expected.pop_front());
          if (expected.size() != 0) void'(expected.pop_front());
          apply_reset();
        end
        "E": begin
          drain();
          if (expected.size() != 1 || expected[0].kind != "E") begin
            $display("  %0d expected messages missing", expected.size() - 1);
            errors++;
          end
          if (errors == 0) begin
            passed++;
            $display("PASS %s: %0d markers, %0d arrivals, measured %0.1f cycles per update", name,
                     markers_seen, arrivals_seen, real'(cycle - case_start) / real'(beats_taken));
          end else begin
            failed++;
            $display("FAIL %s: %0d errors", name, errors);
          end
          in_case = 0;
        end
        default: ;
      endcase
    end
    if (in_case != 0) begin
      $display("FAIL %s: stimulus ends inside the case", name);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lv_detect_tb: %0d cases failed", failed);
    $finish;
  end

endmodule
