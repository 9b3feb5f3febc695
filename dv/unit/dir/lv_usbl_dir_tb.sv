// Direction solve unit testbench

module lv_usbl_dir_tb;

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  `include "lv_usbl_dir_rom.svh"

  localparam int unsigned N_CH = 8;
  localparam int unsigned N_CODES = 8;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam int unsigned JOB_TIMEOUT = 2000;
  localparam int unsigned MAX_JOBS = 1024;

  `include "lv_solver_bench.svh"

  typedef struct {
    usbl_job_t job;
    int unsigned group;
    logic [NCO_W-1:0] nco;
    logic [31:0] residual_limit;
    logic [31:0] norm_limit;
    logic [BANKS-1:0] planar;
    logic [BANKS-1:0] below;
    logic [BANKS-1:0][SPEED_W-1:0] speed;
    logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] x;
    logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] y;
    logic [BANKS-1:0][N_CH-1:0][COORD_W-1:0] z;
    logic [STATUS_W-1:0] status;
    logic [31:0] ux;
    logic [31:0] uy;
    logic [31:0] uz;
    logic [31:0] rho;
    int unsigned ready_delay;
    int unsigned idle;
    string name;
  } case_t;

  logic clk;
  logic rst_n;

  lv_cfg_if #(
      .N_CH   (N_CH),
      .N_CODES(N_CODES)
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

  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_job_t)
  ) ujobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_fpe_if fpe_port (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_usbl_dir #(
      .N_CH(N_CH)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .geom (geom),
      .ujobs(ujobs),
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
  write_t seen[MAX_JOBS][$];
  longint unsigned accept_cycles[$];
  longint unsigned cycle;
  int unsigned accepted;
  int unsigned taken;
  int unsigned errors;
  int unsigned write_count;
  int unsigned passed;
  int unsigned failed;
  int unsigned late_count;
  logic driving_done;

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Note every accepted job, and give each engine write to the job that was
  // accepted last
  always @(posedge clk) begin
    if (rst_n && ujobs.valid && ujobs.ready) begin
      accept_cycles.push_back(cycle);
      accepted <= accepted + 1;
    end
    if (rst_n && accepted != 0 && u_fpe.main_we) begin
      seen[accepted-1].push_back('{0, int'(cycle - accept_cycles[accepted-1]),
                                 int'(u_fpe.main_waddr), u_fpe.main_wdata});
    end
    if (rst_n && accepted != 0 && u_fpe.long_we) begin
      seen[accepted-1].push_back('{1, int'(cycle - accept_cycles[accepted-1]),
                                 int'(u_fpe.long_waddr), u_fpe.long_wdata});
    end
  end

  // Read the cases written by the generator. Verilator scans only into plain
  // variables, so every field passes through a temporary.
  task automatic load();
    int fd;
    int fe;
    int got;
    int unsigned delay;
    int unsigned idle;
    int unsigned group;
    int unsigned margin;
    string name;
    case_t item;
    write_t list[$];
    logic [63:0] field[9];
    logic [63:0] words[5];
    logic [63:0] value;
    logic [63:0] other;
    logic [63:0] third;
    open_case_files("dir", fd, fe);
    while (!$feof(
        fd
    )) begin
      got = $fscanf(
          fd,
          "%s %d %h %h %h %h %h %h %d %h %h %d %d\n",
          name,
          group,
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          margin,
          field[6],
          field[7],
          delay,
          idle
      );
      if (got != 13) break;
      item = '{default: '0, name: ""};
      item.name = name;
      item.group = group;
      item.ready_delay = delay;
      item.idle = idle;
      `LV_SOLVER_BENCH_HEADER(item.job, field)
      item.job.margin = margin != 0;
      for (int ch = 0; ch < MAX_CH; ch++) begin
        got = $fscanf(fd, "%h", value);
        item.job.fine[ch] = FINE_W'(value);
      end
      got = $fscanf(fd, "%h %h %h\n", value, other, third);
      item.nco = NCO_W'(value);
      item.residual_limit = other[31:0];
      item.norm_limit = third[31:0];
      for (int bank = 0; bank < BANKS; bank++) begin
        got = $fscanf(fd, "%h %h %h\n", value, other, third);
        item.planar[bank] = value[0];
        item.below[bank] = other[0];
        item.speed[bank] = SPEED_W'(third);
        read_coords(fd, item.x[bank], item.y[bank], item.z[bank]);
      end
      read_expected(fe, "dir", item.name, words, list);
      item.status = STATUS_W'(words[0]);
      item.ux = words[1][31:0];
      item.uy = words[2][31:0];
      item.uz = words[3][31:0];
      item.rho = words[4][31:0];
      cases.push_back(item);
      expected_writes.push_back(list);
    end
    $fclose(fd);
    $fclose(fe);
  endtask

  // Compare one record with the model
  function automatic int unsigned check_record(input case_t item, input usbl_fix_t got,
                                               input logic late);
    logic [STATUS_W-1:0] want_status;
    want_status = item.status;
    want_status[UST_LATE] = late;
    if (got.status != want_status || got.ux != item.ux || got.uy != item.uy
        || got.uz != item.uz || got.rho != item.rho || got.code != item.job.code
        || got.bank != item.job.bank || got.ref_ch != item.job.ref_ch
        || got.planar != item.planar[item.job.bank] || got.mask != item.job.mask
        || got.count != item.job.count || got.t_ref != item.job.t_ref
        || got.fine != item.job.fine
        || got.release_cycle != item.job.close_cycle + CYCLE_W'(T_UFIX)) begin
      if (errors <= REPORT_LIMIT) begin
        $display("  %s: record differs", item.name);
        $display("    status %h ux %h uy %h uz %h rho %h", got.status, got.ux, got.uy, got.uz,
                 got.rho);
        $display("    want   %h ux %h uy %h uz %h rho %h", want_status, item.ux, item.uy, item.uz,
                 item.rho);
      end
      return 1;
    end
    return 0;
  endfunction

  // Compare the engine writes of one job with the operation list
  function automatic int unsigned check_writes(input case_t item, input int unsigned index);
    write_count += seen[index].size();
    return compare_writes(item.name, seen[index], expected_writes[index], errors, 1'b0);
  endfunction

  // Load the banks and settings of a group while the unit is idle
  task automatic configure(input case_t item);
    cfg.nco_fword = item.nco;
    cfg.cable_delay = '0;
    ucfg.residual_limit = item.residual_limit;
    ucfg.norm_limit = item.norm_limit;
    ucfg.planar = item.planar;
    ucfg.below = item.below;
    ucfg.speed = item.speed;
    ucfg.elem_mask = '1;
    ucfg.trim = '0;
    ucfg.margin_limit = '0;
    geom.x = item.x;
    geom.y = item.y;
    geom.z = item.z;
  endtask

  // Offer the jobs back to back, and change the banks only between groups.
  // Every drive happens on the falling edge, away from the flops.
  task automatic drive();
    for (int k = 0; k < cases.size(); k++) begin
      if (k == 0 || cases[k].group != cases[k-1].group) begin
        ujobs.valid = 1'b0;
        while (taken != k) @(negedge clk);
        configure(cases[k]);
        @(negedge clk);
      end
      ujobs.valid = 1'b0;
      repeat (cases[k].idle) @(negedge clk);
      ujobs.valid = 1'b1;
      ujobs.data  = cases[k].job;
      while (!ujobs.ready) @(negedge clk);
      @(negedge clk);
    end
    ujobs.valid  = 1'b0;
    driving_done = 1'b1;
  endtask

  // Take the records in job order, refusing the first offer where asked
  task automatic sink();
    int unsigned waited;
    int unsigned wrong;
    usbl_fix_t   first;
    usbl_fix_t   got;
    for (int k = 0; k < cases.size(); k++) begin
      wrong = 0;
      waited = 0;
      fixes.ready = cases[k].ready_delay == 0;
      while (!fixes.valid && waited < JOB_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      if (!fixes.valid) begin
        $display("  %s: no record within %0d cycles", cases[k].name, JOB_TIMEOUT);
        $fatal(1, "dir: record missing");
      end
      if (accept_cycles.size() <= k) begin
        $display("  %s: record offered before its job was taken", cases[k].name);
        wrong++;
      end else if (cycle - accept_cycles[k]
          != longint'(cases[k].job.flags.aborted ? T_ABORT : T_DIR)) begin
        $display("  %s: record offered %0d cycles after the job", cases[k].name,
                 cycle - accept_cycles[k]);
        wrong++;
      end
      first = fixes.data;
      repeat (cases[k].ready_delay) @(negedge clk);
      fixes.ready = 1'b1;
      got = fixes.data;
      if (cases[k].ready_delay != 0 && got != first) begin
        $display("  %s: record changed while it waited", cases[k].name);
        wrong++;
      end
      late_count += cases[k].ready_delay != 0;
      wrong += check_record(cases[k], got, cases[k].ready_delay != 0);
      @(negedge clk);
      fixes.ready = 1'b0;
      taken++;
      wrong += check_writes(cases[k], k);
      if (wrong == 0) begin
        passed++;
      end else begin
        failed++;
        errors += wrong;
      end
      if ((k + 1) % 10 == 0 || k + 1 == cases.size()) begin
        $display("dir: %0d of %0d jobs done, %0d failed", k + 1, cases.size(), failed);
      end
    end
  endtask

  initial begin
    load();
    if (cases.size() == 0 || cases.size() > MAX_JOBS) begin
      $fatal(1, "dir: %0d jobs loaded, expected 1 to %0d", cases.size(), MAX_JOBS);
    end
    $display("dir: %0d jobs loaded, T_DIR %0d, T_ABORT %0d", cases.size(), T_DIR, T_ABORT);
    cycle = 0;
    accepted = 0;
    taken = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    late_count = 0;
    write_count = 0;
    driving_done = 1'b0;
    rst_n = 1'b0;
    ujobs.valid = 1'b0;
    ujobs.data = '0;
    fixes.ready = 1'b0;
    configure(cases[0]);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    fork
      drive();
      sink();
    join
    if (!driving_done || accepted != cases.size()) begin
      $display("dir: %0d jobs accepted of %0d", accepted, cases.size());
      failed++;
    end
    repeat (20) @(negedge clk);
    $display("dir: %0d engine writes compared, %0d records refused at first offer", write_count,
             late_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dir: %0d jobs differ from the model", failed);
    $finish;
  end

endmodule
