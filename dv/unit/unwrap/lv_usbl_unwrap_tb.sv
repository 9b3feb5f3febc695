// Unwrap unit testbench

module lv_usbl_unwrap_tb #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned SEED = 1
);

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  localparam int unsigned TIMEOUT_CYCLES = 2_000_000;
  localparam int unsigned DRAIN_CYCLES = 2000;
  localparam int unsigned DRAIN_PER_JOB = 200;
  localparam int unsigned LATENCY = N_CH + 11;

  typedef struct {
    string name;
    logic [NCO_W-1:0] fword;
    logic [MAX_CH-1:0][CABLE_W-1:0] cable;
    logic [MARGIN_W-1:0] limit;
    logic [BANKS-1:0][MAX_CH-1:0] elem_mask;
    logic [BANKS-1:0][MAX_CH-1:0][TURN_W-1:0] trim;
    int gap_percent;
    int stall_percent;
    bit scramble;
    int jobs;
  } group_t;

  typedef struct {
    logic [MAX_CH-1:0] mask;
    logic [3:0] count;
    fine_t [MAX_CH-1:0] fine;
    logic margin;
  } result_t;

  logic clk;
  logic rst_n;

  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(MAX_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_usbl_cfg_if #(
      .N_CH(N_CH)
  ) ucfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(job_phase_t)
  ) jobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_job_t)
  ) ujobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_usbl_unwrap #(
      .N_CH(N_CH)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .jobs (jobs),
      .ujobs(ujobs)
  );

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  cycle_t cycle_count = '0;

  always @(posedge clk) cycle_count <= cycle_count + 1'b1;

  assign cfg.cycle = cycle_count;

  // Bookkeeping
  string group_name;
  int errors;
  int group_errors;
  int passed;
  int failed;
  int taken;
  int given;
  int last_take;
  int min_take_spacing;
  int min_latency;
  int take_cycles[$];

  // Expected outputs and the jobs they belong to, in order
  job_phase_t sent_queue[$];
  result_t expect_queue[$];

  // Settings the driver restores before each offer
  group_t current;

  task automatic apply_group(input group_t g);
    cfg.nco_fword <= g.fword;
    for (int ch = 0; ch < N_CH; ch++) cfg.cable_delay[ch] <= g.cable[ch];
    ucfg.margin_limit <= g.limit;
    for (int b = 0; b < BANKS; b++) begin
      ucfg.elem_mask[b] <= g.elem_mask[b][N_CH-1:0];
      for (int ch = 0; ch < N_CH; ch++) ucfg.trim[b][ch] <= g.trim[b][ch];
    end
  endtask

  // Change the settings read at the take, and only those
  task automatic scramble_static();
    cfg.nco_fword <= $urandom();
    for (int ch = 0; ch < N_CH; ch++) cfg.cable_delay[ch] <= CABLE_W'($urandom());
    ucfg.margin_limit <= MARGIN_W'($urandom());
  endtask

  // Output sink
  int stall_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      ujobs.ready <= 1'b0;
    end else begin
      ujobs.ready <= $urandom_range(99) >= stall_percent;
    end
  end

  // Check every output against the model
  always @(posedge clk) begin
    if (rst_n && jobs.valid && jobs.ready) begin
      if (taken != 0 && int'(cycle_count) - last_take < min_take_spacing) begin
        min_take_spacing = int'(cycle_count) - last_take;
      end
      last_take = int'(cycle_count);
      take_cycles.push_back(int'(cycle_count));
      taken++;
    end

    if (rst_n && ujobs.valid && ujobs.ready) begin
      if (take_cycles.size() != 0) begin
        int latency;
        latency = int'(cycle_count) - take_cycles.pop_front();
        if (latency < min_latency) min_latency = latency;
      end
      check_output(ujobs.data);
    end
  end

  function automatic void report(input string text);
    errors++;
    group_errors++;
    if (group_errors <= 10)
      $display("[%0d] %s: ERROR job %0d %s", cycle_count, group_name, given, text);
  endfunction

  function automatic void check_output(input usbl_job_t got);
    job_phase_t sent;
    result_t want;

    if (expect_queue.size() == 0) begin
      report("output with no job outstanding");
      return;
    end
    sent = sent_queue.pop_front();
    want = expect_queue.pop_front();

    if (got.code != sent.code || got.bank != sent.bank || got.t_ref != sent.t_ref
        || got.ref_ch != sent.ref_ch || got.flags != sent.flags
        || got.close_cycle != sent.close_cycle) begin
      report("header fields do not pass through");
    end
    if (got.mask != want.mask) report($sformatf("mask 0x%0h, expected 0x%0h", got.mask, want.mask));
    if (got.count != want.count)
      report($sformatf("count %0d, expected %0d", got.count, want.count));
    for (int ch = 0; ch < MAX_CH; ch++) begin
      if (got.fine[ch] != want.fine[ch]) begin
        report($sformatf("F[%0d] 0x%08h, expected 0x%08h", ch, got.fine[ch], want.fine[ch]));
      end
    end
    if (got.margin != want.margin)
      report($sformatf("MARGIN %0b, expected %0b", got.margin, want.margin));
    given++;
  endfunction

  // Read the cases, one value at a time
  int stim_fd;
  int expect_fd;

  function automatic logic [63:0] next_value(input int fd, inout int got);
    logic [63:0] value;
    got += $fscanf(fd, "%h", value);
    return value;
  endfunction

  function automatic bit read_group(output group_t g);
    string tag;
    int got;
    int count;

    got = $fscanf(stim_fd, "%s", tag);
    if (got != 1) return 1'b0;
    if (tag != "G") $fatal(1, "stimulus: expected a group, read %s", tag);
    got = $fscanf(stim_fd, "%s", g.name);
    g.fword = NCO_W'(next_value(stim_fd, got));
    for (int ch = 0; ch < MAX_CH; ch++) g.cable[ch] = CABLE_W'(next_value(stim_fd, got));
    g.limit = MARGIN_W'(next_value(stim_fd, got));
    for (int b = 0; b < BANKS; b++) g.elem_mask[b] = MAX_CH'(next_value(stim_fd, got));
    for (int b = 0; b < BANKS; b++) begin
      for (int ch = 0; ch < MAX_CH; ch++) g.trim[b][ch] = TURN_W'(next_value(stim_fd, got));
    end
    count = $fscanf(stim_fd, "%d %d %d %d", g.gap_percent, g.stall_percent, g.scramble, g.jobs);
    if (got != 3 + MAX_CH + BANKS + BANKS * MAX_CH || count != 4)
      $fatal(1, "stimulus: short group line");
    return 1'b1;
  endfunction

  function automatic job_phase_t read_job();
    job_phase_t job;
    string tag;
    int got;

    job = '0;
    got = $fscanf(stim_fd, "%s", tag);
    if (got != 1 || tag != "J") $fatal(1, "stimulus: expected a job");
    got = 0;
    job.code = CODE_W'(next_value(stim_fd, got));
    job.bank = 1'(next_value(stim_fd, got));
    job.t_ref = TAG_W'(next_value(stim_fd, got));
    job.ref_ch = CH_W'(next_value(stim_fd, got));
    job.mask = MAX_CH'(next_value(stim_fd, got));
    job.count = 4'(next_value(stim_fd, got));
    job.flags = job_flags_t'(next_value(stim_fd, got));
    job.close_cycle = CYCLE_W'(next_value(stim_fd, got));
    for (int ch = 0; ch < MAX_CH; ch++) job.dt[ch] = DT_W'(next_value(stim_fd, got));
    for (int ch = 0; ch < MAX_CH; ch++) job.phase[ch] = TURN_W'(next_value(stim_fd, got));
    if (got != 8 + 2 * MAX_CH) $fatal(1, "stimulus: short job line");
    return job;
  endfunction

  function automatic result_t read_expect();
    result_t want;
    int got;

    got = 0;
    want.mask = MAX_CH'(next_value(expect_fd, got));
    want.count = 4'(next_value(expect_fd, got));
    for (int ch = 0; ch < MAX_CH; ch++) want.fine[ch] = FINE_W'(next_value(expect_fd, got));
    want.margin = 1'(next_value(expect_fd, got));
    if (got != 3 + MAX_CH) $fatal(1, "expected values: short line");
    return want;
  endfunction

  // Job source, with the group's settings in place for every take
  job_phase_t send_queue[$];
  int gap_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs.valid <= 1'b0;
    end else begin
      if (jobs.valid && jobs.ready && current.scramble) scramble_static();
      if (!jobs.valid || jobs.ready) begin
        if (send_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
          apply_group(current);
          jobs.valid <= 1'b1;
          jobs.data  <= send_queue.pop_front();
        end else begin
          jobs.valid <= 1'b0;
        end
      end
    end
  end

  task automatic drain(input int count);
    int waited;
    waited = 0;
    while ((send_queue.size() != 0 || expect_queue.size() != 0)
        && waited < DRAIN_CYCLES + DRAIN_PER_JOB * count) begin
      @(posedge clk);
      waited++;
    end
    if (expect_queue.size() != 0) begin
      errors++;
      group_errors++;
      $display("[%0d] %s: ERROR %0d jobs never left", cycle_count, group_name, expect_queue.size());
      send_queue.delete();
      expect_queue.delete();
      sent_queue.delete();
    end
  endtask

  task automatic run_group(input group_t g);
    job_phase_t job;
    int first_given;

    group_name = g.name;
    group_errors = 0;
    first_given = given;
    current = g;
    stall_percent = g.stall_percent;
    gap_percent = g.gap_percent;
    min_take_spacing = 1 << 30;
    min_latency = 1 << 30;
    $display("[%0d] %s: start, %0d jobs", cycle_count, g.name, g.jobs);
    apply_group(g);
    @(posedge clk);

    for (int k = 0; k < g.jobs; k++) begin
      job = read_job();
      sent_queue.push_back(job);
      send_queue.push_back(job);
      expect_queue.push_back(read_expect());
    end
    drain(g.jobs);
    apply_group(g);

    if (g.stall_percent == 0) begin
      $display("[%0d] %s: shortest latency %0d cycles", cycle_count, g.name, min_latency);
      if (min_latency != LATENCY) begin
        errors++;
        group_errors++;
        $display("[%0d] %s: ERROR shortest latency %0d cycles, expected %0d", cycle_count, g.name,
                 min_latency, LATENCY);
      end
    end

    if (g.gap_percent == 0 && g.stall_percent == 0 && g.jobs > 1) begin
      $display("[%0d] %s: closest takes %0d cycles apart", cycle_count, g.name, min_take_spacing);
      if (min_take_spacing > N_CH + 2) begin
        errors++;
        group_errors++;
        $display("[%0d] %s: ERROR takes %0d cycles apart with the output free, limit %0d",
                 cycle_count, g.name, min_take_spacing, N_CH + 2);
      end
    end

    if (group_errors == 0) begin
      passed++;
      $display("[%0d] %s: pass (%0d jobs)", cycle_count, g.name, given - first_given);
    end else begin
      failed++;
      $display("[%0d] %s: FAIL (%0d errors)", cycle_count, g.name, group_errors);
    end
  endtask

  // Watchdog
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "testbench timed out");
  end

  // Run every group
  initial begin
    string  stim_path;
    string  expect_path;
    group_t g;

    void'($urandom(SEED));
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("expect=%s", expect_path)) expect_path = "expect.txt";
    stim_fd   = $fopen(stim_path, "r");
    expect_fd = $fopen(expect_path, "r");
    if (stim_fd == 0 || expect_fd == 0) $fatal(1, "cannot open %s or %s", stim_path, expect_path);

    $display("unwrap testbench, N_CH=%0d seed %0d", N_CH, SEED);
    rst_n = 1'b0;
    stall_percent = 0;
    gap_percent = 0;
    group_name = "reset";
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    while (read_group(g)) run_group(g);

    $display("%0d jobs taken, %0d checked", taken, given);
    if (given == 0) begin
      failed++;
      $display("ERROR no job was checked");
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unwrap testbench failed");
    $finish;
  end

endmodule
