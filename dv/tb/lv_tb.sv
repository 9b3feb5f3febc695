// Top-level testbench

`timescale 1ns / 1ps

module lv_tb;

  localparam int unsigned N_CH = 8;
  localparam int unsigned N_CODES = 8;
  localparam int unsigned MAX_TAPS = 2044;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned PIPELINE_CYCLES = 8000;

  logic clk;
  logic rst_n;

  logic [48+24*N_CH-1:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [63:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic irq;

  longint unsigned cycle;
  int unsigned frames_accepted;
  int unsigned frame_limit;
  int unsigned late_frames;
  int unsigned apb_errors;
  int unsigned records;
  int unsigned mismatches;
  logic frames_done;
  logic apb_done;
  logic drained;

  // Case settings
  string case_dir;
  int unsigned frame_count;
  int unsigned record_count;
  int unsigned drain_cycles;
  int unsigned ready_percent;
  int unsigned seed;
  bit real_pacing;
  longint unsigned cycle_limit;

  lv_top #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .MAX_TAPS(MAX_TAPS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq)
  );

  lv_tb_digitizer #(
      .N_CH(N_CH)
  ) u_digitizer (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(s_axis_tdata),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .frame_limit(frame_limit),
      .accepted(frames_accepted),
      .late_frames(late_frames),
      .done(frames_done)
  );

  lv_tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .frames_accepted(frames_accepted),
      .frames_total(frame_count),
      .drained(drained),
      .errors(apb_errors),
      .frame_limit(frame_limit),
      .done(apb_done)
  );

  lv_tb_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(m_axis_tdata),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tlast(m_axis_tlast),
      .cycle(cycle),
      .records(records),
      .mismatches(mismatches)
  );

  lv_tb_monitor u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // Generate clock
  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  always_ff @(posedge clk) cycle <= (rst_n === 1'b1) ? cycle + 1 : 0;

  // Read case settings
  task automatic read_case();
    int fd;
    string key;
    string value;
    string line;
    frame_count = 0;
    record_count = 0;
    drain_cycles = 30000;
    ready_percent = 100;
    seed = 1;
    real_pacing = 0;
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s/case.txt", case_dir);
    while ($fgets(line, fd) > 0) begin
      if ($sscanf(line, "%s %s", key, value) != 2) continue;
      case (key)
        "frames": frame_count = value.atoi();
        "records": record_count = value.atoi();
        "drain_cycles": drain_cycles = value.atoi();
        "sink_ready_pct": ready_percent = value.atoi();
        "seed": seed = value.atoi();
        "pacing": real_pacing = value == "real";
        default: ;
      endcase
    end
    $fclose(fd);
  endtask

  // Run the case
  initial begin
    int fd_sim;
    longint unsigned drain_start;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "tb: +case=DIR is required");
    read_case();
    u_digitizer.load({case_dir, "/frames.hex"}, real_pacing);
    u_apb.load({case_dir, "/apb.txt"});
    u_sink.load({case_dir, "/expected.hex"}, {case_dir, "/records.hex"}, ready_percent, seed);
    u_monitor.open_log({case_dir, "/events.txt"});
    cycle_limit = longint'(frame_count) * (real_pacing ? 2400 : 800) + longint'(drain_cycles) + 200000;
    $display("tb: case %s, %0d frames, %0d records, watchdog at %0d cycles", case_dir, frame_count,
             record_count, cycle_limit);

    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    // Send the stimulus, drain, then run the closing accesses
    drained = 1'b0;
    while (!frames_done) begin
      @(posedge clk);
      if (cycle % 1000000 == 0 && cycle != 0) begin
        $display("tb: cycle %0d, %0d frames, %0d records", cycle, frames_accepted, records);
        $fflush();
      end
      if (cycle > cycle_limit) $fatal(1, "tb: watchdog, %0d frames accepted", frames_accepted);
    end
    drain_start = cycle;
    while (cycle - drain_start < longint'(drain_cycles) && records < record_count) begin
      @(posedge clk);
      if (cycle > cycle_limit) $fatal(1, "tb: watchdog while draining");
    end
    // Let the frames still in the pipeline reach the counters
    repeat (PIPELINE_CYCLES) @(posedge clk);
    drained = 1'b1;
    while (!apb_done) begin
      @(posedge clk);
      if (cycle > cycle_limit) $fatal(1, "tb: watchdog in the closing accesses");
    end
    repeat (20) @(posedge clk);

    fd_sim = $fopen({case_dir, "/sim.txt"}, "w");
    $fdisplay(fd_sim, "cycles %0d", cycle);
    $fdisplay(fd_sim, "frames_sent %0d", frames_accepted);
    $fdisplay(fd_sim, "records %0d", records);
    $fdisplay(fd_sim, "late_frames %0d", late_frames);
    $fdisplay(fd_sim, "apb_errors %0d", apb_errors);
    $fdisplay(fd_sim, "mismatches %0d", mismatches);
    u_sink.finish(fd_sim);
    u_monitor.close_log();
    $fclose(fd_sim);

    $display("tb: %0d cycles, %0d frames, %0d of %0d records, %0d mismatches, %0d apb errors",
             cycle, frames_accepted, records, record_count, mismatches, apb_errors);
    if (mismatches != 0 || apb_errors != 0 || records != record_count
        || (real_pacing && late_frames != 0)) begin
      $fatal(1, "tb: FAIL");
    end
    $display("tb: PASS");
    $finish;
  end

endmodule
