// Association unit testbench

module lv_assoc_tb #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter int unsigned SEED = 1,
    parameter bit PHASE = 1'b0,
    parameter int unsigned MIN_ARRIVALS = 5,
    parameter type msg_type = lv_pkg::det_msg_t,
    parameter type job_type = lv_pkg::job_t
);

  import lv_pkg::*;

  localparam int unsigned QUEUE_LATENCY = N_CH + 4;
  localparam int unsigned DRAIN_CYCLES = 40 + (CLOSE_SPACING + QUEUE_LATENCY) * (N_CODES + 2);
  localparam int unsigned TIMEOUT_CYCLES = 4_000_000;
  localparam longint unsigned SAMPLE = 4096;
  localparam logic [SCALE_W-1:0] SCALE_1500 = 36'd8589934592;
  localparam logic [SCALE_W-1:0] SCALE_1480 = 36'd8475402131;
  localparam longint PING_STEP = 64'sd9_000_000_000;
  localparam longint FAR_STEP = 64'sd20_000_000_000;

  // The testbench builds phase messages and reads jobs through both views
  localparam int unsigned MSG_BITS = $bits(msg_type);
  localparam int unsigned PHASE_MSG_BITS = $bits(det_phase_msg_t);
  localparam int unsigned PHASE_JOB_BITS = $bits(job_phase_t);
  localparam int unsigned RANGE_JOB_BITS = $bits(job_t);

  typedef struct {
    job_t  job;
    turn_t phase[MAX_CH];
  } expect_t;

  typedef enum int {
    SINK_READY,
    SINK_HOLD,
    SINK_RANDOM
  } sink_mode_e;

  typedef struct {
    bit open;
    tag_t t_a;
    bit bank;
    bit bank_waits;
    tag_t tags[MAX_CH];
    turn_t phases[MAX_CH];
    bit [MAX_CH-1:0] mask;
    bit gap;
    bit duplicate;
    bit overflow;
  } model_window_t;

  logic clk;
  logic rst_n;

  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(msg_type)
  ) msgs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(job_type)
  ) jobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_assoc #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .PHASE(PHASE),
      .MIN_ARRIVALS(MIN_ARRIVALS),
      .msg_type(msg_type),
      .job_type(job_type)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .geom (geom),
      .msgs (msgs),
      .jobs (jobs)
  );

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cycle_t cycle_count = '0;

  always @(posedge clk) cycle_count <= cycle_count + 1'b1;

  assign cfg.cycle = cycle_count;

  // Test bookkeeping
  string test_name;
  int errors;
  int passed;
  int failed;
  int test_errors_at_start;

  task automatic error(input string text);
    errors++;
    $display("[%0d] %s: ERROR %s", cfg.cycle, test_name, text);
  endtask

  // Convert between the phase message and the message of the build
  function automatic msg_type to_msg(input det_phase_msg_t msg);
    if (PHASE) return msg_type'(MSG_BITS'(msg));
    return msg_type'(MSG_BITS'(msg >> TURN_W));
  endfunction

  function automatic det_phase_msg_t from_msg(input msg_type msg);
    if (PHASE) return det_phase_msg_t'(PHASE_MSG_BITS'(msg));
    return det_phase_msg_t'(PHASE_MSG_BITS'({msg, TURN_W'(0)}));
  endfunction

  // Message source
  det_phase_msg_t send_queue[$];
  int send_gap_percent;
  int stall_cycles;
  logic source_flush;

  always @(posedge clk) begin
    if (msgs.valid && msgs.ready) model_accept(from_msg(msgs.data));
    if (msgs.valid && !msgs.ready && rst_n) stall_cycles++;
    if (source_flush) begin
      msgs.valid <= 1'b0;
    end else if (!msgs.valid || msgs.ready) begin
      if (send_queue.size() != 0 && ($urandom_range(99) >= send_gap_percent)) begin
        msgs.valid <= 1'b1;
        msgs.data  <= to_msg(send_queue.pop_front());
      end else begin
        msgs.valid <= 1'b0;
      end
    end
  end

  task automatic send(input det_phase_msg_t msg);
    send_queue.push_back(msg);
  endtask

  task automatic flush_source();
    send_queue.delete();
    source_flush <= 1'b1;
    @(posedge clk);
    source_flush <= 1'b0;
  endtask

  // Keep each code's enable count as the detector does
  epoch_t enable_counts[N_CODES];
  logic [N_CODES-1:0] code_en_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_en_seen <= '0;
      for (int c = 0; c < N_CODES; c++) enable_counts[c] <= '0;
    end else begin
      code_en_seen <= cfg.code_en;
      for (int c = 0; c < N_CODES; c++) begin
        if (code_en_seen[c] && !cfg.code_en[c]) enable_counts[c] <= enable_counts[c] + 1'b1;
      end
    end
  end

  function automatic epoch_t count_of(input int code);
    return (code < N_CODES) ? enable_counts[code] : '0;
  endfunction

  // Give every arrival its own phase unless one is asked for
  function automatic turn_t phase_of(input int code, input int ch, input tag_t tag);
    return TURN_W'(tag ^ (tag >> 21) ^ (tag >> 42)) ^ TURN_W'(ch * 40503 + code * 257 + 1);
  endfunction

  function automatic det_phase_msg_t arrival(input int code, input int ch, input tag_t tag,
                                             input bit cut = 1'b0, input bit overflow = 1'b0);
    det_phase_msg_t msg;
    msg = '0;
    msg.kind = MSG_ARRIVAL;
    msg.code = CODE_W'(code);
    msg.ch = CH_W'(ch);
    msg.time_tag = tag;
    msg.epoch = cfg.epoch;
    msg.enable_count = count_of(code);
    msg.cut = cut;
    msg.overflow = overflow;
    msg.phase = phase_of(code, ch, tag);
    return msg;
  endfunction

  function automatic det_phase_msg_t marker(input tag_t time_tag, input bit disc = 1'b0,
                                            input tag_t gap_lo = '0, input tag_t gap_hi = '0);
    det_phase_msg_t msg;
    msg = '0;
    msg.kind = MSG_MARKER;
    msg.time_tag = time_tag;
    msg.epoch = cfg.epoch;
    msg.disc = disc;
    msg.gap_lo = gap_lo;
    msg.gap_hi = gap_hi;
    return msg;
  endfunction

  // Tag helpers
  function automatic tag_t tag_add(input tag_t base, input longint delta);
    return base + tag_t'(delta);
  endfunction

  function automatic longint tag_sub(input tag_t a, input tag_t b);
    logic signed [TAG_W-1:0] diff;
    diff = signed'(a - b);
    return longint'(diff);
  endfunction

  function automatic longint guard_of(input int code);
    return longint'((4 * cfg.code_len[code] + cfg.w_det + 2) * 8 + 256);
  endfunction

  // The phase build widens the window by W/16 + 2 samples
  function automatic longint window_of(input bit bank);
    longint window;
    window = longint'(geom.window[bank]);
    return PHASE ? window + window / 16 + 2 : window;
  endfunction

  function automatic longint close_of(input int code, input bit bank);
    return window_of(bank) + 64 * longint'(cfg.code_len[code]) + 8 * longint'(cfg.w_det) + 320;
  endfunction

  function automatic longint extent_of(input int code, input bit bank);
    return window_of(bank) + 32 * longint'(cfg.code_len[code]) + 256;
  endfunction

  // Reference model
  model_window_t mwin[N_CODES];
  bit model_last_valid;
  tag_t model_last_lo;
  tag_t model_last_hi;
  expect_t expected[$];
  int expected_dropped;
  int expected_duplicates;

  // Read t_a - gap_lo, gap_lo - t_a and gap_hi - gap_lo as unsigned 60-bit values
  function automatic bit model_overlap(input int code, input tag_t lo, input tag_t hi);
    longint unsigned after_lo;
    longint unsigned before_lo;
    longint unsigned span;
    longint unsigned guard;
    longint unsigned extent;
    after_lo = longint'(tag_t'(mwin[code].t_a - lo));
    before_lo = longint'(tag_t'(lo - mwin[code].t_a));
    span = longint'(tag_t'(hi - lo));
    guard = guard_of(code) * longint'(SAMPLE);
    extent = extent_of(code, mwin[code].bank) * longint'(SAMPLE);
    return after_lo <= guard + span || before_lo <= extent;
  endfunction

  // Read a marker against a window from -2**34 up, so that a marker past a
  // gap of up to 2**47 - 1 samples still lies after the window
  localparam int unsigned BEHIND_W = 34;

  function automatic longint marker_offset(input tag_t time_tag, input tag_t t_a);
    tag_t diff;
    diff = time_tag - t_a;
    if (&diff[TAG_W-1:BEHIND_W]) return longint'(diff) - (longint'(1) <<< TAG_W);
    return longint'(diff);
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < N_CODES; c++) mwin[c].open = 1'b0;
    model_last_valid = 1'b0;
    expected.delete();
  endfunction

  function automatic void model_close(input int code, input bit aborted);
    expect_t entry;
    job_t job;
    int ref_ch;
    int count;
    logic [SCALE_W-1:0] scale;
    logic signed [127:0] product;
    logic signed [DT_W-1:0] dt;

    job = '0;
    ref_ch = -1;
    count = 0;
    for (int ch = 0; ch < N_CH; ch++) begin
      if (mwin[code].mask[ch]) begin
        count++;
        if (ref_ch < 0 || tag_sub(mwin[code].tags[ch], mwin[code].tags[ref_ch]) < 0) ref_ch = ch;
      end
    end
    scale = geom.scale[mwin[code].bank];
    job.code = CODE_W'(code);
    job.bank = mwin[code].bank;
    job.t_ref = mwin[code].tags[ref_ch];
    job.ref_ch = CH_W'(ref_ch);
    job.mask = mwin[code].mask;
    job.count = 4'(count);
    for (int ch = 0; ch < N_CH; ch++) begin
      if (mwin[code].mask[ch]) begin
        dt = DT_W'(mwin[code].tags[ch] - job.t_ref);
        product = 128'(dt) * $signed({92'b0, scale}) + 128'sd2147483648;
        job.dt[ch] = dt;
        job.range_diff[ch] = RANGE_W'(product >>> 32);
      end
    end
    job.flags.gap = mwin[code].gap;
    job.flags.aborted = aborted;
    job.flags.duplicate = mwin[code].duplicate;
    job.flags.few = count < MIN_ARRIVALS;
    job.flags.overflow = mwin[code].overflow;
    if (PHASE) job.range_diff = '0;
    entry.job = job;
    for (int ch = 0; ch < MAX_CH; ch++) begin
      entry.phase[ch] = (ch < N_CH && mwin[code].mask[ch]) ? mwin[code].phases[ch] : '0;
    end
    expected.push_back(entry);
    mwin[code].open = 1'b0;
  endfunction

  function automatic bit close_pending(input int code);
    foreach (expected[k]) begin
      if (int'(expected[k].job.code) == code) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void model_accept(input det_phase_msg_t msg);
    int code;
    int ch;
    longint offset;
    code = int'(msg.code);
    ch   = int'(msg.ch);
    if (msg.kind == MSG_ARRIVAL) begin
      if (!cfg.run || code >= N_CODES || ch >= N_CH || !cfg.code_en[code] || msg.epoch != cfg.epoch
          || msg.enable_count != enable_counts[code]) begin
        expected_dropped++;
      end else if (!mwin[code].open) begin
        mwin[code].open = 1'b1;
        mwin[code].t_a = msg.time_tag;
        mwin[code].bank = geom.current;
        mwin[code].bank_waits = close_pending(code);
        mwin[code].mask = '0;
        mwin[code].mask[ch] = 1'b1;
        mwin[code].tags[ch] = msg.time_tag;
        mwin[code].phases[ch] = msg.phase;
        mwin[code].duplicate = 1'b0;
        mwin[code].overflow = msg.overflow;
        mwin[code].gap = msg.cut ||
            (model_last_valid && model_overlap(code, model_last_lo, model_last_hi));
      end else begin
        offset = tag_sub(msg.time_tag, mwin[code].t_a);
        if (offset < -guard_of(
                code
            ) * longint'(SAMPLE) || offset > window_of(
                mwin[code].bank
            ) * longint'(SAMPLE)) begin
          expected_dropped++;
        end else if (mwin[code].mask[ch]) begin
          expected_duplicates++;
          mwin[code].duplicate = 1'b1;
        end else begin
          mwin[code].mask[ch]   = 1'b1;
          mwin[code].tags[ch]   = msg.time_tag;
          mwin[code].phases[ch] = msg.phase;
          if (msg.cut) mwin[code].gap = 1'b1;
          if (msg.overflow) mwin[code].overflow = 1'b1;
        end
      end
    end else begin
      for (int c = 0; c < N_CODES; c++) begin
        if (mwin[c].open) begin
          bit due;
          due = marker_offset(msg.time_tag, mwin[c].t_a) >
              close_of(c, mwin[c].bank) * longint'(SAMPLE);
          if (msg.disc && !due && model_overlap(c, msg.gap_lo, msg.gap_hi)) mwin[c].gap = 1'b1;
          if (due) model_close(c, 1'b0);
        end
      end
      if (msg.disc) begin
        model_last_valid = 1'b1;
        model_last_lo = msg.gap_lo;
        model_last_hi = msg.gap_hi;
      end
    end
  endfunction

  // Close the windows that RUN low or a disabled code aborts
  function automatic void model_abort();
    for (int c = 0; c < N_CODES; c++) begin
      if (mwin[c].open && (!cfg.run || !cfg.code_en[c])) model_close(c, 1'b1);
    end
  endfunction

  // Job sink and comparison
  sink_mode_e sink_mode;
  int jobs_seen;
  cycle_t close_cycles[$];
  cycle_t ready_since = '0;
  cycle_t last_leave = '0;
  int dropped_seen;
  int duplicates_seen;

  always @(posedge clk) begin
    if (rst_n && jobs.valid && jobs.ready) check_output(jobs.data);
    if (!jobs.ready) ready_since <= cfg.cycle + 1'b1;
    if (rst_n && cfg.ev_arr_dropped) dropped_seen++;
    if (rst_n && cfg.ev_duplicate) duplicates_seen++;
    case (sink_mode)
      SINK_READY: jobs.ready <= 1'b1;
      SINK_HOLD: jobs.ready <= 1'b0;
      default: jobs.ready <= $urandom_range(1) == 1;
    endcase
  end

  function automatic void compare_field(input string field, input longint unsigned got,
                                        input longint unsigned want);
    if (got != want) begin
      errors++;
      $display("[%0d] %s: ERROR job %0d %s is 0x%0h, expected 0x%0h", cfg.cycle, test_name,
               jobs_seen, field, got, want);
    end
  endfunction

  job_t  last_job;
  turn_t last_phase[MAX_CH];
  bit    match_by_code;
  job_t  left_jobs[$];

  // An arrival that waited on a close of its code opens its window on the bank
  // current when the wait ends. The ports do not show that cycle, so the model
  // takes the bank when the last such close is seen at the sink, and a test
  // must hold geom.current steady between the two.
  function automatic void take_waiting_bank(input int code);
    if (code >= N_CODES || !mwin[code].open || !mwin[code].bank_waits) return;
    if (close_pending(code)) return;
    mwin[code].bank = geom.current;
    mwin[code].bank_waits = 1'b0;
  endfunction

  // Read a job of either build as a range job and its phases
  function automatic void check_output(input job_type raw);
    job_t job;
    job_phase_t phase_job;
    turn_t phase[MAX_CH];

    if (PHASE) begin
      phase_job = job_phase_t'(PHASE_JOB_BITS'(raw));
      job = '0;
      job.code = phase_job.code;
      job.bank = phase_job.bank;
      job.t_ref = phase_job.t_ref;
      job.ref_ch = phase_job.ref_ch;
      job.mask = phase_job.mask;
      job.count = phase_job.count;
      job.dt = phase_job.dt;
      job.flags = phase_job.flags;
      job.close_cycle = phase_job.close_cycle;
      for (int ch = 0; ch < MAX_CH; ch++) phase[ch] = phase_job.phase[ch];
    end else begin
      job = job_t'(RANGE_JOB_BITS'(raw));
      for (int ch = 0; ch < MAX_CH; ch++) phase[ch] = '0;
    end
    check_job(job, phase);
  endfunction

  function automatic void check_job(input job_t job, input turn_t phase[MAX_CH]);
    expect_t entry;
    job_t want;
    jobs_seen++;
    last_job   = job;
    last_phase = phase;
    if (expected.size() == 0) begin
      errors++;
      $display("[%0d] %s: ERROR unexpected job for code %0d", cfg.cycle, test_name, job.code);
      return;
    end
    left_jobs.push_back(job);

    // Take the expected job of the same code when the order is checked apart
    if (match_by_code) begin
      int index;
      index = -1;
      foreach (expected[k]) begin
        if (index < 0 && expected[k].job.code == job.code) index = k;
      end
      if (index < 0) begin
        errors++;
        $display("[%0d] %s: ERROR unexpected job for code %0d", cfg.cycle, test_name, job.code);
        return;
      end
      entry = expected[index];
      expected.delete(index);
    end else begin
      entry = expected.pop_front();
    end
    want = entry.job;
    take_waiting_bank(int'(want.code));
    compare_field("code", longint'(job.code), longint'(want.code));
    compare_field("bank", longint'(job.bank), longint'(want.bank));
    compare_field("t_ref", longint'(job.t_ref), longint'(want.t_ref));
    compare_field("ref_ch", longint'(job.ref_ch), longint'(want.ref_ch));
    compare_field("mask", longint'(job.mask), longint'(want.mask));
    compare_field("count", longint'(job.count), longint'(want.count));
    compare_field("flags", longint'(job.flags), longint'(want.flags));
    for (int ch = 0; ch < MAX_CH; ch++) begin
      compare_field($sformatf("dt[%0d]", ch), longint'(job.dt[ch]), longint'(want.dt[ch]));
      compare_field($sformatf("range_diff[%0d]", ch), longint'(job.range_diff[ch]),
                    longint'(want.range_diff[ch]));
      compare_field($sformatf("phase[%0d]", ch), longint'(phase[ch]), longint'(entry.phase[ch]));
    end
    if (close_cycles.size() != 0 && job.close_cycle - close_cycles[$] < CLOSE_SPACING) begin
      errors++;
      $display("[%0d] %s: ERROR close cycle %0d only %0d after the previous one", cfg.cycle,
               test_name, job.close_cycle, job.close_cycle - close_cycles[$]);
    end
    // A job queued while the queue is empty and the sink ready is offered QUEUE_LATENCY cycles later
    if (job.close_cycle > ready_since && job.close_cycle >= last_leave
        && job.close_cycle + QUEUE_LATENCY != cfg.cycle) begin
      errors++;
      $display("[%0d] %s: ERROR close cycle %0d is not the push cycle", cfg.cycle, test_name,
               job.close_cycle);
    end
    close_cycles.push_back(job.close_cycle);
    last_leave = cfg.cycle;
  endfunction

  // Sequencing helpers
  task automatic clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while (send_queue.size() != 0 || msgs.valid) begin
      @(posedge clk);
      waited++;
      if (waited > 200_000) begin
        error("message source never drained");
        return;
      end
    end
    clocks(DRAIN_CYCLES);
    waited = 0;
    while (sink_mode != SINK_HOLD && expected.size() != 0 && waited < JOB_DEPTH * DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic configure();
    cfg.run <= 1'b1;
    cfg.epoch <= 4'd3;
    cfg.code_en <= '1;
    for (int c = 0; c < N_CODES; c++) begin
      case (c % 3)
        0: cfg.code_len[c] <= 9'd63;
        1: cfg.code_len[c] <= 9'd511;
        default: cfg.code_len[c] <= 9'd15;
      endcase
    end
    cfg.w_det <= W_DET_DEFAULT;
    geom.window[0] <= 20'd128000;
    geom.window[1] <= 20'd5000;
    geom.scale[0] <= SCALE_1500;
    geom.scale[1] <= SCALE_1480;
    geom.current <= 1'b0;
  endtask

  task automatic reset_block(input int cycles_low = 4);
    rst_n <= 1'b0;
    flush_source();
    clocks(cycles_low);
    model_reset();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    test_errors_at_start = errors;
    $display("[%0d] %s: start", cfg.cycle, name);
    send_gap_percent = 0;
    sink_mode = SINK_READY;
    configure();
    reset_block();
    expected_dropped = 0;
    expected_duplicates = 0;
    dropped_seen = 0;
    duplicates_seen = 0;
    stall_cycles = 0;
    jobs_seen = 0;
    match_by_code = 1'b0;
    left_jobs.delete();
    close_cycles.delete();
    last_leave = '0;
  endtask

  task automatic end_test();
    drain();
    if (expected.size() != 0) error($sformatf("%0d expected jobs never left", expected.size()));
    if (dropped_seen != expected_dropped) begin
      error($sformatf("ARR_DROPPED pulses %0d, expected %0d", dropped_seen, expected_dropped));
    end
    if (duplicates_seen != expected_duplicates) begin
      error($sformatf("DUPLICATES pulses %0d, expected %0d", duplicates_seen, expected_duplicates));
    end
    if (errors == test_errors_at_start) begin
      passed++;
      $display("[%0d] %s: pass (%0d jobs)", cfg.cycle, test_name, jobs_seen);
    end else begin
      failed++;
      $display("[%0d] %s: FAIL (%0d errors)", cfg.cycle, test_name, errors - test_errors_at_start);
    end
  endtask

  function automatic tag_t far_marker(input tag_t t_a, input int code, input bit bank);
    return tag_add(t_a, (close_of(code, bank) + 1) * longint'(SAMPLE));
  endfunction

  function automatic void expect_flag(input string name, input bit got, input bit want);
    if (got != want) begin
      errors++;
      $display("[%0d] %s: ERROR %s is %0b, expected %0b", cfg.cycle, test_name, name, got, want);
    end
  endfunction

  // Tests
  localparam tag_t BASE = tag_t'(64'h0000_1234_5600_0000);
  localparam tag_t NEAR_WRAP = tag_t'(60'hFFF_FFFF_FF00_0000);

  task automatic test_window_basic();
    tag_t t_a;
    begin_test("window_basic");
    t_a = BASE;
    send(arrival(0, 0, t_a));
    send(arrival(0, 1, tag_add(t_a, (window_of(0) + 1) * longint'(SAMPLE))));
    send(arrival(0, 1, tag_add(t_a, 1000 * longint'(SAMPLE) + 123)));
    send(arrival(0, 1, tag_add(t_a, 1001 * longint'(SAMPLE))));
    for (int ch = 2; ch < N_CH; ch++) send(arrival(0, ch, tag_add(t_a, ch * 777 * 4096 - 5)));
    send(marker(tag_add(t_a, 200_000 * longint'(SAMPLE))));
    drain();
    if (expected_dropped != 1 || expected_duplicates != 1)
      error("model counts differ from the plan");
    send(marker(far_marker(t_a, 0, 0)));
    end_test();
  endtask

  task automatic test_window_edges();
    tag_t t_a;
    longint edge_values[4];
    bit accepted[4];
    begin_test("window_edges");
    for (int bank = 0; bank < 2; bank++) begin
      geom.current <= bank[0];
      clocks(2);
      edge_values[0] = -guard_of(0) * longint'(SAMPLE);
      edge_values[1] = edge_values[0] - 1;
      edge_values[2] = window_of(bank[0]) * longint'(SAMPLE);
      edge_values[3] = edge_values[2] + 1;
      accepted = '{1'b1, 1'b0, 1'b1, 1'b0};
      for (int k = 0; k < 4; k++) begin
        t_a = (k % 2 == 0) ? BASE : NEAR_WRAP;
        send(arrival(0, N_CH - 1, t_a));
        send(arrival(0, 0, tag_add(t_a, edge_values[k])));
        send(marker(far_marker(t_a, 0, bank[0])));
        drain();
        if (jobs_seen == 0) begin
          error("no job from the edge window");
        end else begin
          expect_flag($sformatf("edge %0d accepted", k), dropped_seen == 0, accepted[k]);
        end
        dropped_seen = 0;
        expected_dropped = 0;
      end
    end
    end_test();
  endtask

  task automatic test_close_bound();
    tag_t t_a;
    begin_test("close_bound");
    for (int code = 0; code < N_CODES; code++) begin
      t_a = tag_add(NEAR_WRAP, code * 1000);
      send(arrival(code, 0, t_a));
      send(marker(tag_add(t_a, close_of(code, 0) * longint'(SAMPLE))));
      drain();
      if (jobs_seen != code) error($sformatf("code %0d closed on the bound itself", code));
      send(marker(tag_add(t_a, close_of(code, 0) * longint'(SAMPLE) + 1)));
      drain();
      if (jobs_seen != code + 1) error($sformatf("code %0d did not close one unit past", code));
    end
    end_test();
  endtask

  task automatic test_gap_marker();
    tag_t   t_a;
    tag_t   lo;
    tag_t   hi;
    longint extent_hi;
    longint extent_lo;
    begin_test("gap_marker");
    for (int k = 0; k < 6; k++) begin
      t_a = tag_add(BASE, k * PING_STEP);
      extent_lo = -guard_of(1) * longint'(SAMPLE);
      extent_hi = extent_of(1, 0) * longint'(SAMPLE);
      case (k)
        0: begin
          lo = tag_add(t_a, extent_lo - 50_000);
          hi = tag_add(t_a, extent_lo);
        end
        1: begin
          lo = tag_add(t_a, extent_lo - 50_000);
          hi = tag_add(t_a, extent_lo - 1);
        end
        2: begin
          lo = tag_add(t_a, extent_hi);
          hi = tag_add(t_a, extent_hi + 8 * 4096);
        end
        3: begin
          lo = tag_add(t_a, extent_hi + 1);
          hi = tag_add(t_a, extent_hi + 8 * 4096);
        end
        4: begin
          lo = tag_add(t_a, extent_lo - 100 * 4096);
          hi = tag_add(t_a, extent_hi + 100 * 4096);
        end
        default: begin
          lo = tag_add(t_a, 4096);
          hi = tag_add(t_a, 2 * 4096);
        end
      endcase
      send(arrival(1, 0, t_a));
      send(marker(tag_add(t_a, 4096), 1'b1, lo, hi));
      send(marker(far_marker(t_a, 1, 0)));
      drain();
      if (jobs_seen != k + 1) begin
        error($sformatf("case %0d gave no job", k));
      end else begin
        expect_flag($sformatf("case %0d GAP", k), last_job.flags.gap, k != 1 && k != 3);
      end
    end
    end_test();
  endtask

  task automatic test_gap_before();
    tag_t   t_a;
    longint extent_lo;
    begin_test("gap_before");
    extent_lo = -guard_of(0) * longint'(SAMPLE);
    for (int k = 0; k < 3; k++) begin
      t_a = tag_add(BASE, k * PING_STEP);
      case (k)
        0:
        send(marker(
             tag_add(t_a, -4096 * 400), 1'b1, tag_add(t_a, -4096 * 420), tag_add(t_a, -4096 * 400)
             ));
        1:
        send(marker(
             tag_add(
                 t_a, -4096 * 9000
             ),
             1'b1,
             tag_add(
                 t_a, extent_lo - 4096 * 9
             ),
             tag_add(
                 t_a, extent_lo - 1)
             ));
        default:
        send(marker(
             tag_add(
                 t_a, -4096 * 9000
             ),
             1'b1,
             tag_add(
                 t_a, extent_lo - 4096 * 9
             ),
             tag_add(
                 t_a, extent_lo)
             ));
      endcase
      send(arrival(0, 0, t_a));
      send(arrival(0, 1 % N_CH, tag_add(t_a, 4096 * 30)));
      send(marker(far_marker(t_a, 0, 0)));
      drain();
      expect_flag($sformatf("case %0d GAP", k), last_job.flags.gap, k != 1);
    end
    end_test();
  endtask

  task automatic test_cut_overflow();
    tag_t t_a;
    begin_test("cut_overflow");
    t_a = BASE;
    send(arrival(0, 0, t_a, 1'b1, 1'b0));
    send(marker(far_marker(t_a, 0, 0)));
    drain();
    expect_flag("opening CUT sets GAP", last_job.flags.gap, 1'b1);
    expect_flag("opening CUT leaves overflow", last_job.flags.overflow, 1'b0);
    t_a = tag_add(BASE, PING_STEP);
    send(arrival(0, 0, t_a));
    send(arrival(0, 1 % N_CH, tag_add(t_a, 4096), 1'b1, 1'b1));
    send(marker(far_marker(t_a, 0, 0)));
    drain();
    expect_flag("added CUT sets GAP", last_job.flags.gap, 1'b1);
    expect_flag("added overflow", last_job.flags.overflow, 1'b1);
    t_a = tag_add(BASE, 2 * PING_STEP);
    send(arrival(0, 0, t_a, 1'b0, 1'b1));
    send(marker(far_marker(t_a, 0, 0)));
    drain();
    expect_flag("opening overflow leaves GAP", last_job.flags.gap, 1'b0);
    expect_flag("opening overflow", last_job.flags.overflow, 1'b1);
    end_test();
  endtask

  task automatic test_abort_run();
    tag_t t_a;
    begin_test("abort_run");
    t_a = BASE;
    for (int code = 0; code < N_CODES; code++) begin
      for (int ch = 0; ch < N_CH; ch++)
      send(arrival(code, ch, tag_add(t_a, ch * 4096 * 11 + code)));
    end
    drain();
    cfg.run <= 1'b0;
    @(posedge clk);
    model_abort();
    clocks(2);
    send(arrival(0, 0, tag_add(t_a, 4096)));
    drain();
    expect_flag("jobs after RUN fell", jobs_seen == N_CODES, 1'b1);
    expect_flag("last abort ABORTED", last_job.flags.aborted, 1'b1);
    expect_flag("last abort in code order", last_job.code == N_CODES - 1, 1'b1);
    cfg.epoch <= 4'd4;
    cfg.run   <= 1'b1;
    clocks(2);
    send(arrival(1 % N_CODES, 0, tag_add(t_a, 4096 * 40)));
    send(marker(far_marker(t_a, 1 % N_CODES, 0)));
    drain();
    begin
      det_phase_msg_t stale;
      stale = arrival(0, 0, tag_add(t_a, 4096 * 50));
      stale.epoch = 4'd3;
      send(stale);
    end
    end_test();
  endtask

  task automatic test_abort_code();
    tag_t t_a;
    begin_test("abort_code");
    t_a = NEAR_WRAP;
    for (int code = 0; code < N_CODES; code++) send(arrival(code, 0, tag_add(t_a, code * 4096)));
    drain();
    cfg.code_en[N_CODES-1] <= 1'b0;
    @(posedge clk);
    model_abort();
    clocks(2);
    drain();
    expect_flag("disabled code ABORTED", jobs_seen == 1 && last_job.flags.aborted, 1'b1);
    send(arrival(N_CODES - 1, 1 % N_CH, tag_add(t_a, 4096 * 3)));
    send(arrival(0, 1 % N_CH, tag_add(t_a, 4096 * 3)));
    send(marker(far_marker(t_a, 1 % N_CODES, 0)));
    drain();
    cfg.code_en[N_CODES-1] <= 1'b1;
    clocks(2);
    send(arrival(N_CODES - 1, 0, tag_add(t_a, 4096 * 5)));
    send(marker(far_marker(t_a, 1 % N_CODES, 0)));
    send(marker(tag_add(far_marker(t_a, N_CODES - 1, 0), 4096 * 6)));
    end_test();
  endtask

  // Open a window on every channel of every code
  task automatic open_every_window(input tag_t t_a);
    for (int code = 0; code < N_CODES; code++) begin
      for (int ch = 0; ch < N_CH; ch++)
      send(arrival(code, ch, tag_add(t_a, (ch * 23 + code) * 4096)));
    end
    drain();
  endtask

  // Send one arrival of every code, the highest code first, and close them
  task automatic send_new_pings(input tag_t t_a);
    tag_t last;
    last = t_a;
    for (int code = N_CODES - 1; code >= 0; code--) begin
      send(arrival(code, code % N_CH, tag_add(t_a, code * 4096)));
      if (tag_sub(far_marker(t_a, code, 0), last) > 0) last = far_marker(t_a, code, 0);
    end
    send(marker(tag_add(last, N_CODES * 4096)));
  endtask

  task automatic test_abort_return();
    tag_t t_a;
    begin_test("abort_return");

    // Drop RUN for one cycle, as short as the unit can see it
    t_a = BASE;
    open_every_window(t_a);
    cfg.run <= 1'b0;
    @(posedge clk);
    model_abort();
    cfg.run   <= 1'b1;
    cfg.epoch <= 4'd4;
    @(posedge clk);
    send_new_pings(tag_add(t_a, 4096 * 300));
    drain();
    expect_flag("one job per code after RUN returned", jobs_seen == 2 * N_CODES, 1'b1);

    // Clear every enable for the two cycles of two register writes
    t_a = tag_add(BASE, PING_STEP);
    open_every_window(t_a);
    cfg.code_en <= '0;
    clocks(2);
    model_abort();
    cfg.code_en <= '1;
    @(posedge clk);
    send_new_pings(tag_add(t_a, 4096 * 300));
    drain();
    expect_flag("one job per code after the enables returned", jobs_seen == 4 * N_CODES, 1'b1);
    end_test();
  endtask

  // Cut a ping with gaps up to the longest that ingest accepts
  task automatic test_long_gap();
    longint gaps[6];
    tag_t t_a;
    tag_t gap_lo;
    tag_t gap_hi;
    int jobs_before;
    begin_test("long_gap");
    gaps = '{
        2,
        64'd1 << 20,
        (64'd1 << 47) - (64'd1 << 20),
        (64'd1 << 47) - 64,
        (64'd1 << 47) - 8,
        (64'd1 << 47) - 1
    };
    for (int k = 0; k < 6; k++) begin
      $display("[%0d] long_gap: gap of %0d samples", cfg.cycle, gaps[k]);
      jobs_before = jobs_seen;

      // Open a window and cut it 150 samples after its start
      t_a = (k % 2 == 0) ? BASE : NEAR_WRAP;
      for (int ch = 0; ch < N_CH; ch++) send(arrival(0, ch, tag_add(t_a, ch * 9 * 4096)));
      send(marker(tag_add(t_a, 100 * 4096)));
      gap_lo = tag_add(t_a, 150 * 4096);
      gap_hi = tag_add(gap_lo, gaps[k] * 4096);
      send(marker(gap_lo, 1'b1, gap_lo, gap_hi));

      // Hold the marker at gap_lo until the run is 8 samples long, then jump
      send(marker(gap_lo));
      send(marker(tag_add(gap_hi, 8 * 4096)));
      send(marker(far_marker(gap_hi, 0, 0)));
      drain();
      if (jobs_seen != jobs_before + 1) begin
        error($sformatf(
              "gap of %0d samples: the cut ping gave %0d jobs", gaps[k], jobs_seen - jobs_before));
      end else begin
        expect_flag("cut ping GAP", last_job.flags.gap, 1'b1);
      end

      // Send two later pings
      for (int ping = 1; ping <= 2; ping++) begin
        tag_t t_ping;
        t_ping = tag_add(gap_hi, ping * PING_STEP);
        for (int ch = 0; ch < N_CH; ch++) send(arrival(0, ch, tag_add(t_ping, ch * 11 * 4096)));
        send(marker(far_marker(t_ping, 0, 0)));
        drain();
        if (jobs_seen != jobs_before + 1 + ping) begin
          error($sformatf("gap of %0d samples: later ping %0d gave no job", gaps[k], ping));
        end else begin
          expect_flag($sformatf("later ping %0d GAP", ping), last_job.flags.gap, 1'b0);
          expect_flag($sformatf("later ping %0d count", ping), last_job.count == 4'(N_CH), 1'b1);
        end
      end
    end
    end_test();
  endtask

  // Open windows on the far side of a gap of 2**47 - 1 samples
  task automatic test_gap_reach();
    localparam int unsigned CASES = 5;
    longint gap;
    longint after_hi[CASES];
    bit carries[CASES];
    tag_t gap_lo;
    tag_t gap_hi;
    tag_t t_a;
    begin_test("gap_reach");
    gap = (64'd1 << 47) - 1;
    after_hi = '{
        300 * longint'(SAMPLE),
        guard_of(0) * longint'(SAMPLE),
        guard_of(0) * longint'(SAMPLE) + 1,
        (64'd1 << 32) * longint'(SAMPLE),
        -100 * longint'(SAMPLE)
    };
    carries = '{1'b1, 1'b1, 1'b0, 1'b0, 1'b1};
    for (int k = 0; k < CASES; k++) begin
      $display("[%0d] gap_reach: window %0d tag units after gap_hi", cfg.cycle, after_hi[k]);

      // Report the gap and let the run grow past 8 samples
      gap_lo = tag_add((k % 2 == 0) ? BASE : NEAR_WRAP, k * PING_STEP);
      gap_hi = tag_add(gap_lo, gap * longint'(SAMPLE));
      send(marker(gap_lo, 1'b1, gap_lo, gap_hi));
      send(marker(gap_lo));
      send(marker(tag_add(gap_hi, 8 * longint'(SAMPLE))));

      // Open the window and close it
      t_a = tag_add(gap_hi, after_hi[k]);
      send(arrival(0, 0, t_a));
      send(arrival(0, 1 % N_CH, tag_add(t_a, 30 * longint'(SAMPLE))));
      send(marker(far_marker(t_a, 0, 0)));
      drain();
      if (jobs_seen != k + 1) begin
        error($sformatf("case %0d gave %0d jobs in all", k, jobs_seen));
      end else begin
        expect_flag($sformatf("case %0d GAP", k), last_job.flags.gap, carries[k]);
      end
    end
    end_test();
  endtask

  // Close a window with the second of two gaps of 2**47 - 1 samples
  task automatic test_closing_gap();
    longint gap;
    tag_t   t_a;
    tag_t   first_lo;
    tag_t   first_hi;
    tag_t   second_lo;
    tag_t   second_hi;
    begin_test("closing_gap");
    gap = (64'd1 << 47) - 1;
    second_hi = BASE;
    for (int k = 0; k < 2; k++) begin
      // The two gaps together wrap the tag, so the second window follows the first run
      t_a = (k == 0) ? NEAR_WRAP : tag_add(second_hi, PING_STEP);
      for (int ch = 0; ch < N_CH; ch++) send(arrival(0, ch, tag_add(t_a, ch * 5 * 4096)));
      send(marker(tag_add(t_a, 100 * 4096)));

      // Start the first gap past the extent and short of the close bound
      first_lo = tag_add(t_a, (extent_of(0, 0) + 10) * longint'(SAMPLE));
      first_hi = tag_add(first_lo, gap * longint'(SAMPLE));
      send(marker(first_lo, 1'b1, first_lo, first_hi));
      send(marker(first_lo));
      send(marker(first_lo));

      // Start the second gap 3 samples into the new run
      second_lo = tag_add(first_hi, 3 * longint'(SAMPLE));
      second_hi = tag_add(second_lo, gap * longint'(SAMPLE));
      send(marker(second_lo, 1'b1, second_lo, second_hi));
      drain();
      if (jobs_seen != k + 1) begin
        error($sformatf("case %0d: the second gap closed %0d windows in all", k, jobs_seen));
      end else begin
        expect_flag($sformatf("case %0d GAP", k), last_job.flags.gap, 1'b0);
      end
      send(marker(second_lo));
      send(marker(tag_add(second_hi, 8 * longint'(SAMPLE))));
      drain();
    end
    end_test();
  endtask

  // Drop arrivals that carry an enable count from before a disable
  task automatic test_enable_count();
    det_phase_msg_t stale;
    tag_t t_a;
    begin_test("enable_count");

    // Pulse the enable of code 0 low for one cycle
    t_a   = BASE;
    stale = arrival(0, 0, t_a);
    cfg.code_en[0] <= 1'b0;
    @(posedge clk);
    cfg.code_en[0] <= 1'b1;
    clocks(3);
    send(stale);
    send(arrival(0, 1 % N_CH, t_a));
    send(arrival(1 % N_CODES, 0, t_a));
    send(marker(far_marker(t_a, 1 % N_CODES, 0)));
    drain();
    expect_flag("stale arrival dropped", dropped_seen == 1, 1'b1);
    expect_flag("fresh arrival opened the window",
                jobs_seen >= 1 && left_jobs[0].code == 0 && left_jobs[0].mask == MAX_CH'(2), 1'b1);

    // Write the enables unchanged
    t_a   = tag_add(BASE, PING_STEP);
    stale = arrival(0, 0, t_a);
    cfg.code_en <= cfg.code_en;
    clocks(3);
    send(stale);
    send(marker(far_marker(t_a, 0, 0)));
    drain();
    expect_flag("arrival after an unchanged write taken", dropped_seen == 1, 1'b1);

    // Pulse it 16 times, so the count wraps to the stale one
    t_a   = tag_add(BASE, 2 * PING_STEP);
    stale = arrival(0, 0, t_a);
    repeat (16) begin
      cfg.code_en[0] <= 1'b0;
      @(posedge clk);
      cfg.code_en[0] <= 1'b1;
      @(posedge clk);
    end
    clocks(2);
    send(stale);
    send(marker(far_marker(t_a, 0, 0)));
    drain();
    expect_flag("arrival 16 disables old taken", dropped_seen == 1, 1'b1);
    end_test();
  endtask

  // Disable every code but the last at each delay after a marker that closes the last
  task automatic test_abort_order();
    tag_t t_last;
    tag_t t_rest;
    logic [N_CODES-1:0] kept;
    begin_test("abort_order");
    match_by_code = 1'b1;
    kept = '0;
    kept[N_CODES-1] = 1'b1;
    for (int delay = 0; delay < 20; delay++) begin
      int close_place;
      int previous;
      t_last = tag_add(BASE, delay * PING_STEP);
      t_rest = tag_add(t_last, close_of(N_CODES - 1, 0) * longint'(SAMPLE));
      for (int code = 0; code < N_CODES; code++) begin
        tag_t t_code;
        t_code = (code == N_CODES - 1) ? t_last : t_rest;
        for (int ch = 0; ch < N_CH; ch++)
        send(arrival(code, ch, tag_add(t_code, ch * 7 * 4096 + code)));
      end
      drain();
      left_jobs.delete();

      // Send the marker, then disable the other codes
      send(marker(far_marker(t_last, N_CODES - 1, 0)));
      clocks(delay);
      cfg.code_en <= kept;
      @(posedge clk);
      model_abort();
      drain();
      cfg.code_en <= '1;
      clocks(2);

      // Check that the aborts left in code order with the close before or after them all
      close_place = -1;
      previous = -1;
      foreach (left_jobs[k]) begin
        if (!left_jobs[k].flags.aborted) begin
          close_place = k;
        end else if (int'(left_jobs[k].code) <= previous) begin
          error($sformatf(
                "delay %0d: code %0d aborted after code %0d", delay, left_jobs[k].code, previous));
        end else begin
          previous = int'(left_jobs[k].code);
        end
      end
      if (left_jobs.size() != N_CODES) begin
        error($sformatf("delay %0d: %0d jobs, expected %0d", delay, left_jobs.size(), N_CODES));
      end else if (close_place != 0 && close_place != N_CODES - 1) begin
        error($sformatf(
              "delay %0d: close of code %0d left at place %0d, between the aborts",
              delay,
              N_CODES - 1,
              close_place
              ));
      end
    end
    end_test();
  endtask

  task automatic test_drops();
    det_phase_msg_t msg;
    tag_t t_a;
    begin_test("drops");
    t_a = BASE;
    msg = arrival(0, 0, t_a);
    msg.epoch = 4'd2;
    send(msg);
    send(arrival(0, 0, tag_add(t_a, 4096)));
    msg = arrival(0, 1 % N_CH, tag_add(t_a, 8192));
    msg.epoch = 4'd7;
    send(msg);
    if (N_CH < MAX_CH) send(arrival(0, N_CH, tag_add(t_a, 4096 * 3)));
    if (N_CODES < MAX_CODES) send(arrival(N_CODES, 0, tag_add(t_a, 4096 * 3)));
    drain();
    cfg.code_en <= '0;
    clocks(2);
    model_abort();
    send(arrival(1 % N_CODES, 0, t_a));
    drain();
    cfg.code_en <= '1;
    cfg.run <= 1'b0;
    clocks(2);
    send(arrival(1 % N_CODES, 0, t_a));
    send(arrival(0, 0, t_a));
    drain();
    cfg.run <= 1'b1;
    clocks(2);
    send(arrival(0, 0, t_a));
    send(marker(far_marker(t_a, 0, 0)));
    end_test();
  endtask

  task automatic test_multi_close();
    tag_t t_a;
    tag_t last;
    begin_test("multi_close");
    t_a  = BASE;
    last = t_a;
    for (int code = N_CODES - 1; code >= 0; code--) begin
      for (int ch = 0; ch < N_CH; ch++) begin
        send(arrival(code, (ch + code) % N_CH, tag_add(t_a, (ch * 97 + code * 13) * 4096 + ch)));
      end
    end
    for (int code = 0; code < N_CODES; code++) begin
      if (tag_sub(far_marker(t_a, code, 0), last) > 0) last = far_marker(t_a, code, 0);
    end
    send(marker(tag_add(last, N_CODES * 13 * 4096)));
    drain();
    if (close_cycles.size() != N_CODES) begin
      error($sformatf("%0d closes, expected %0d", close_cycles.size(), N_CODES));
    end
    for (int k = 1; k < close_cycles.size(); k++) begin
      if (close_cycles[k] - close_cycles[k-1] != CLOSE_SPACING) begin
        error(
            $sformatf(
            "closes %0d and %0d are %0d cycles apart", k - 1, k, close_cycles[k] - close_cycles[k-1]
            ));
      end
    end
    end_test();
  endtask

  task automatic test_reference();
    tag_t t_a;
    begin_test("reference");
    for (int k = 0; k < 4; k++) begin
      t_a = tag_add(BASE, k * PING_STEP);
      case (k)
        0: begin
          send(arrival(0, N_CH - 1, t_a));
          for (int ch = N_CH - 2; ch >= 0; ch--) send(arrival(0, ch, t_a));
        end
        1: begin
          send(arrival(0, N_CH - 1, t_a));
          send(arrival(0, 0, tag_add(t_a, 1)));
          if (N_CH > 2) send(arrival(0, N_CH - 2, tag_add(t_a, -1)));
        end
        2: begin
          send(arrival(0, 0, t_a));
          for (int ch = 1; ch < N_CH; ch++) send(arrival(0, ch, tag_add(t_a, -ch * 4096 * 100)));
        end
        default: begin
          send(arrival(0, 1 % N_CH, t_a));
          send(arrival(0, 0, tag_add(t_a, -guard_of(0) * longint'(SAMPLE))));
          if (N_CH > 2) send(arrival(0, 2, tag_add(t_a, -guard_of(0) * longint'(SAMPLE))));
        end
      endcase
      send(marker(far_marker(t_a, 0, 0)));
      drain();
      case (k)
        0: expect_flag("tie goes to channel 0", last_job.ref_ch == 0, 1'b1);
        1:
        expect_flag("earliest channel is the reference",
                    last_job.ref_ch == ((N_CH > 2) ? N_CH - 2 : N_CH - 1), 1'b1);
        2: expect_flag("earliest channel is the reference", last_job.ref_ch == N_CH - 1, 1'b1);
        default: expect_flag("tie on the low edge goes to channel 0", last_job.ref_ch == 0, 1'b1);
      endcase
      expect_flag("reference dt is 0", last_job.dt[last_job.ref_ch] == 0, 1'b1);
    end
    end_test();
  endtask

  task automatic test_range_scale();
    tag_t t_a;
    logic [SCALE_W-1:0] scales[5];
    begin_test("range_scale");
    scales = '{SCALE_1500, 36'hF_FFFF_FFFF, 36'd1, 36'h8_0000_0000, 36'h3_FFFF_0001};
    for (int s = 0; s < 5; s++) begin
      geom.scale[1] <= scales[s];
      geom.current  <= 1'b1;
      // Use the largest window for the last two scales, so dt passes 2**31 and wraps negative
      if (s >= 3) geom.window[1] <= '1;
      clocks(2);
      for (int r = 0; r < 6; r++) begin
        t_a = tag_add(BASE, longint'($urandom()) * 4096);
        send(arrival(0, 0, t_a));
        for (int ch = 1; ch < N_CH; ch++) begin
          longint offset;
          offset = longint'($urandom_range(window_of(1) + guard_of(0))) - guard_of(0);
          offset = offset * longint'(SAMPLE) + longint'($urandom_range(4095));
          send(arrival(0, ch, tag_add(t_a, offset)));
        end
        send(marker(far_marker(t_a, 0, 1)));
        drain();
      end
    end
    end_test();
  endtask

  task automatic test_few();
    tag_t t_a;
    begin_test("few");
    for (int count = 1; count <= N_CH; count++) begin
      t_a = tag_add(BASE, count * PING_STEP);
      for (int ch = 0; ch < count; ch++) send(arrival(0, N_CH - 1 - ch, tag_add(t_a, ch * 4096)));
      send(marker(far_marker(t_a, 0, 0)));
      drain();
      expect_flag($sformatf("FEW with %0d arrivals", count), last_job.flags.few,
                  count < MIN_ARRIVALS);
      expect_flag($sformatf("count of %0d", count), last_job.count == 4'(count), 1'b1);
    end
    end_test();
  endtask

  task automatic test_backpressure();
    tag_t t_a;
    int   rounds;
    begin_test("backpressure");
    sink_mode = SINK_HOLD;
    rounds = JOB_DEPTH / N_CODES + 3;
    for (int r = 0; r < rounds; r++) begin
      t_a = tag_add(BASE, r * PING_STEP);
      for (int code = 0; code < N_CODES; code++) send(arrival(code, r % N_CH, tag_add(t_a, code)));
      send(marker(tag_add(t_a, FAR_STEP)));
    end
    clocks(3000);
    if (stall_cycles < 1000) error($sformatf("messages stalled only %0d cycles", stall_cycles));
    if (jobs_seen != 0) error("jobs left while the sink held ready low");
    if (send_queue.size() == 0) error("every message was taken with the job queue full");
    if (geom.assoc_busy[0] != 1'b1) error("bank 0 not held by queued jobs");
    sink_mode = SINK_READY;
    drain();
    if (jobs_seen != rounds * N_CODES)
      error($sformatf("%0d jobs, expected %0d", jobs_seen, rounds * N_CODES));
    if (geom.assoc_busy != '0) error("banks still held after every job left");
    end_test();
  endtask

  task automatic test_banks();
    tag_t t_a;
    begin_test("banks");
    t_a = BASE;
    geom.current <= 1'b1;
    clocks(2);
    send(arrival(0, 0, t_a));
    drain();
    geom.current <= 1'b0;
    clocks(2);
    if (geom.assoc_busy != 2'b10)
      error($sformatf("busy %b with one window on bank 1", geom.assoc_busy));
    send(arrival(1 % N_CODES, 0, t_a));
    send(arrival(0, 1 % N_CH, tag_add(t_a, 4096 * 4000)));
    drain();
    if (N_CODES > 1 && geom.assoc_busy != 2'b11) error("both banks should be held");
    sink_mode = SINK_HOLD;
    send(marker(far_marker(t_a, 0, 1)));
    drain();
    if (geom.assoc_busy[1] != 1'b1) error("bank 1 released with its job still queued");
    sink_mode = SINK_READY;
    send(marker(far_marker(t_a, 1 % N_CODES, 0)));
    drain();
    if (geom.assoc_busy != '0) error("banks held after every job left");
    end_test();
  endtask

  // Open a window while the close of its code waits for room, on a bank made current meanwhile
  task automatic test_bank_after_wait();
    int fill_code;
    tag_t t_fill;
    tag_t t_a;
    tag_t t_b;
    int jobs_before;
    string cases[2];
    begin_test("bank_after_wait");
    cases = '{"under the close rule", "by an abort"};
    fill_code = N_CODES - 1;
    for (int k = 0; k < 2; k++) begin
      $display("[%0d] bank_after_wait: close of code 0 %s", cfg.cycle, cases[k]);
      t_fill = tag_add(BASE, k * (JOB_DEPTH + 4) * PING_STEP);
      t_a = tag_add(t_fill, JOB_DEPTH * PING_STEP);
      t_b = tag_add(t_a, PING_STEP);
      jobs_before = jobs_seen;

      // Fill the job queue on bank 0 with the sink held
      sink_mode = SINK_HOLD;
      for (int r = 0; r < JOB_DEPTH; r++) begin
        send(arrival(fill_code, 0, tag_add(t_fill, r * PING_STEP)));
        send(marker(far_marker(tag_add(t_fill, r * PING_STEP), fill_code, 0)));
      end
      drain();

      // Open code 0 on bank 0 and make its close due
      send(arrival(0, 0, t_a));
      send(arrival(0, 1 % N_CH, tag_add(t_a, 40 * longint'(SAMPLE))));
      if (k == 0) begin
        send(marker(far_marker(t_a, 0, 0)));
        drain();
      end else begin
        drain();
        cfg.code_en[0] <= 1'b0;
        @(posedge clk);
        model_abort();
        cfg.code_en[0] <= 1'b1;
        clocks(3);
      end

      // Send the next arrival of code 0, then switch banks while it waits
      send(arrival(0, 0, t_b));
      drain();
      $display("[%0d] bank_after_wait: arrival taken at the input, bank 1 made current", cfg.cycle);
      geom.current <= 1'b1;
      clocks(100);
      if (jobs_seen != jobs_before) error("jobs left while the sink held ready low");
      if (geom.assoc_busy != 2'b01) begin
        error($sformatf("busy %b while the arrival waits, expected 01", geom.assoc_busy));
      end

      // Release the sink and check the new window
      sink_mode = SINK_READY;
      drain();
      if (jobs_seen - jobs_before != JOB_DEPTH + 1) begin
        error($sformatf(
              "%0d jobs after the release, expected %0d", jobs_seen - jobs_before, JOB_DEPTH + 1));
      end
      if (geom.assoc_busy != 2'b10) begin
        error($sformatf("busy %b with the new window open, expected 10", geom.assoc_busy));
      end

      // Close it past the bound of either bank
      send(arrival(0, 1 % N_CH, tag_add(t_b, 30 * longint'(SAMPLE))));
      send(marker(far_marker(t_b, 0, 0)));
      drain();
      if (jobs_seen - jobs_before != JOB_DEPTH + 2) begin
        error($sformatf("the new window gave %0d jobs", jobs_seen - jobs_before - JOB_DEPTH - 1));
      end else begin
        expect_flag("code 0 job", last_job.code == 0, 1'b1);
        expect_flag("job on bank 1", last_job.bank, 1'b1);
      end
      if (geom.assoc_busy != '0) error("banks held after every job left");

      // Return to bank 0 for the next case
      geom.current <= 1'b0;
      clocks(2);
    end
    end_test();
  endtask

  task automatic test_reset();
    tag_t t_a;
    begin_test("reset");
    t_a = BASE;
    for (int code = 0; code < N_CODES; code++) send(arrival(code, 0, tag_add(t_a, code)));
    send(marker(tag_add(t_a, FAR_STEP)));
    clocks(6);
    rst_n <= 1'b0;
    flush_source();
    clocks(2);
    model_reset();
    expected_dropped = dropped_seen;
    expected_duplicates = duplicates_seen;
    send(arrival(0, 1 % N_CH, tag_add(t_a, 4096 * 7)));
    clocks(2);
    if (msgs.ready) error("msgs ready in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (msgs.valid) error("first message after reset not taken in the first cycle");
    clocks(6);
    if (geom.assoc_busy != 2'b01) error("bank 0 not held by the window opened after reset");
    send(marker(far_marker(t_a, 0, 0)));
    end_test();
  endtask

  task automatic test_random(input int messages);
    tag_t now;
    tag_t start;
    begin_test("random");
    send_gap_percent = 30;
    sink_mode = SINK_RANDOM;
    for (int c = 0; c < N_CODES; c++) cfg.code_len[c] <= 9'(1 + c * 5);
    cfg.w_det <= 12'd64;
    geom.window[0] <= 20'd700;
    geom.window[1] <= 20'd300;
    clocks(2);
    now   = NEAR_WRAP;
    start = now;
    for (int k = 0; k < messages; k++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 70) begin
        det_phase_msg_t msg;
        msg = arrival(
            $urandom_range(
                N_CODES - 1
            ),
            $urandom_range(
                N_CH - 1
            ),
            tag_add(
                now, -longint'($urandom_range(2500)) * 4096 + longint'($urandom_range(4095))
            ),
            $urandom_range(
                99
            ) < 3,
            $urandom_range(
                99) < 3
        );
        if ($urandom_range(99) < 2) msg.epoch = 4'd9;
        if ($urandom_range(99) < 1) msg.code = 3'd7;
        send(msg);
      end else if (pick < 97) begin
        now = tag_add(now, longint'($urandom_range(120)) * 4096);
        send(marker(now));
      end else begin
        tag_t hi;
        hi = tag_add(now, longint'($urandom_range(50)) * 4096);
        send(marker(now, 1'b1, tag_add(hi, -longint'($urandom_range(400)) * 4096), hi));
      end
      if ($urandom_range(999) == 0) begin
        drain();
        geom.current <= !geom.current;
        clocks(2);
      end
      if (send_queue.size() > 64) begin
        while (send_queue.size() > 16) @(posedge clk);
      end
    end
    now = tag_add(now, 40_000 * 4096);
    send(marker(now));
    drain();
    $display("[%0d] random: %0d jobs, %0d drops, %0d duplicates, %0d stall cycles", cfg.cycle,
             jobs_seen, expected_dropped, expected_duplicates, stall_cycles);
    end_test();
  endtask

  // Watchdog
  initial begin
    clocks(TIMEOUT_CYCLES);
    $display("timeout after %0d cycles", TIMEOUT_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "testbench timed out");
  end

  // Run every test
  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    source_flush = 1'b0;
    sink_mode = SINK_READY;
    test_name = "setup";
    $display("association testbench, N_CH=%0d N_CODES=%0d PHASE=%0d seed %0d", N_CH, N_CODES,
             PHASE, SEED);
    test_window_basic();
    test_window_edges();
    test_close_bound();
    test_gap_marker();
    test_gap_before();
    test_long_gap();
    test_gap_reach();
    test_closing_gap();
    test_cut_overflow();
    test_abort_run();
    test_abort_code();
    test_abort_return();
    test_abort_order();
    test_enable_count();
    test_drops();
    test_multi_close();
    test_reference();
    test_range_scale();
    test_few();
    test_backpressure();
    test_banks();
    test_bank_after_wait();
    test_reset();
    test_random(4000);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "association testbench failed");
    $finish;
  end

endmodule
