// Solver unit testbench

module lv_solve_tb;

  import lv_pkg::*;

  `include "lv_solve_rom.svh"

  localparam int unsigned N_CH = 8;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam int unsigned JOB_TIMEOUT = 4000;

  `include "lv_solver_bench.svh"

  typedef struct {
    job_t job;
    logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] x;
    logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] y;
    logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] z;
    logic [STATUS_W-1:0] status;
    logic [31:0] fix_x;
    logic [31:0] fix_y;
    logic [31:0] fix_z;
    logic [31:0] fix_range;
    int unsigned ready_delay;
    string name;
  } case_t;

  logic clk;
  logic rst_n;

  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(job_t)
  ) jobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_fpe_if fpe_port (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_solve #(
      .N_CH(N_CH)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .geom (geom),
      .jobs (jobs),
      .fixes(fixes),
      .fpe  (fpe_port)
  );

  lv_fpe u_fpe (
      .clk  (clk),
      .rst_n(rst_n),
      .port (fpe_port)
  );

  // Test state
  case_t cases[$];
  write_t expected_writes[$][$];
  write_t seen[$];
  longint unsigned cycle;
  longint unsigned accept_cycle;
  logic solving;
  int unsigned errors;
  int unsigned case_errors;
  int unsigned write_count;
  int unsigned passed;
  int unsigned failed;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Record every register write of the engine while a job is solved
  always @(posedge clk) begin
    if (solving && u_fpe.main_we) begin
      seen.push_back('{0, int'(cycle - accept_cycle), int'(u_fpe.main_waddr), u_fpe.main_wdata});
    end
    if (solving && u_fpe.long_we) begin
      seen.push_back('{1, int'(cycle - accept_cycle), int'(u_fpe.long_waddr), u_fpe.long_wdata});
    end
  end

  // Read the cases written by the generator. Verilator scans only into plain
  // variables, so every field passes through a temporary.
  task automatic load();
    int fd;
    int fe;
    int got;
    int unsigned delay;
    string name;
    case_t item;
    write_t list[$];
    logic [63:0] field[9];
    logic [63:0] words[5];
    logic [63:0] value;
    logic [63:0] other;
    open_case_files("solve", fd, fe);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(
          fd,
          "%s %h %h %h %h %h %h %h %h %d\n",
          name,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          delay
      );
      if (got != 10) break;
      item = '{default: '0, name: ""};
      item.name = name;
      item.ready_delay = delay;
      `LV_SOLVER_BENCH_HEADER(item.job, field)
      for (int ch = 0; ch < MAX_CH; ch++) begin
        got = $fscanf(fd, "%h %h\n", value, other);
        item.job.range_diff[ch] = RANGE_W'(value);
        item.job.dt[ch] = DT_W'(other);
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        read_coords(fd, item.x[bank], item.y[bank], item.z[bank]);
      end
      read_expected(fe, "solve", item.name, words, list);
      item.status = STATUS_W'(words[0]);
      item.fix_x = words[1][31:0];
      item.fix_y = words[2][31:0];
      item.fix_z = words[3][31:0];
      item.fix_range = words[4][31:0];
      cases.push_back(item);
      expected_writes.push_back(list);
    end
    $fclose(fd);
    $fclose(fe);
  endtask

  // Compare one record with the model
  function automatic void check_record(input case_t item, input fix_t got, input logic late);
    logic [STATUS_W-1:0] want_status;
    want_status = item.status;
    want_status[ST_LATE] = late;
    if (got.status != want_status || got.x != item.fix_x || got.y != item.fix_y
        || got.z != item.fix_z || got.range != item.fix_range || got.code != item.job.code
        || got.bank != item.job.bank || got.ref_ch != item.job.ref_ch
        || got.mask != item.job.mask || got.count != item.job.count
        || got.t_ref != item.job.t_ref || got.dt != item.job.dt
        || got.release_cycle != item.job.close_cycle + CYCLE_W'(T_FIX)) begin
      case_errors++;
      if (errors + case_errors <= REPORT_LIMIT) begin
        $display("  %s: record differs", item.name);
        $display("    status %h x %h y %h z %h range %h", got.status, got.x, got.y, got.z,
                 got.range);
        $display("    want   %h x %h y %h z %h range %h", want_status, item.fix_x, item.fix_y,
                 item.fix_z, item.fix_range);
      end
    end
  endfunction

  // Compare the engine writes with the operation trace
  function automatic void check_writes(input case_t item, input write_t want[$]);
    case_errors += compare_writes(item.name, seen, want, errors + case_errors, 1'b1);
    write_count += seen.size();
  endfunction

  // Run one job from the offer to the record being taken. Every drive and
  // sample happens on the falling edge, away from the flops.
  task automatic run_case(input case_t item, input write_t want[$]);
    int unsigned waited;
    fix_t first;
    fix_t got;
    case_errors = 0;
    @(negedge clk);
    geom.x = item.x;
    geom.y = item.y;
    geom.z = item.z;
    fixes.ready = item.ready_delay == 0;
    jobs.valid = 1'b1;
    jobs.data = item.job;
    while (!jobs.ready) @(negedge clk);
    accept_cycle = cycle;
    seen.delete();
    solving = 1'b1;
    @(negedge clk);
    jobs.valid = 1'b0;
    waited = 0;
    while (!fixes.valid && waited < JOB_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    if (!fixes.valid) begin
      $display("  %s: no record within %0d cycles", item.name, JOB_TIMEOUT);
      case_errors++;
    end else begin
      if (cycle - accept_cycle != longint'(item.job.flags.aborted ? T_ABORT : T_SOLVE)) begin
        $display("  %s: record offered %0d cycles after the job", item.name, cycle - accept_cycle);
        case_errors++;
      end
      first = fixes.data;
      repeat (item.ready_delay) @(negedge clk);
      fixes.ready = 1'b1;
      got = fixes.data;
      if (item.ready_delay != 0 && got != first) begin
        $display("  %s: record changed while it waited", item.name);
        case_errors++;
      end
      check_record(item, got, item.ready_delay != 0);
      @(negedge clk);
      fixes.ready = 1'b0;
      if (fixes.valid) begin
        $display("  %s: record still offered after it was taken", item.name);
        case_errors++;
      end
    end
    solving = 1'b0;
    repeat (20) @(negedge clk);
    check_writes(item, want);
    if (case_errors == 0) begin
      passed++;
    end else begin
      failed++;
      errors += case_errors;
    end
  endtask

  initial begin
    load();
    $display("solve: %0d jobs loaded, T_SOLVE %0d", cases.size(), T_SOLVE);
    cycle = 0;
    solving = 1'b0;
    errors = 0;
    passed = 0;
    failed = 0;
    write_count = 0;
    rst_n = 1'b0;
    jobs.valid = 1'b0;
    jobs.data = '0;
    fixes.ready = 1'b0;
    geom.x = '0;
    geom.y = '0;
    geom.z = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    foreach (cases[k]) begin
      run_case(cases[k], expected_writes[k]);
      if ((k + 1) % 10 == 0 || k + 1 == cases.size()) begin
        $display("solve: %0d of %0d jobs done, %0d failed", k + 1, cases.size(), failed);
      end
    end
    $display("solve: %0d engine writes compared", write_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "solve: %0d jobs differ from the model", failed);
    $finish;
  end

endmodule
