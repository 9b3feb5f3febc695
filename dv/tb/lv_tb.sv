// Top-level testbench

`timescale 1ns / 1ps

// Build the Levee-USBL testbench with LV_USBL_TB defined. Both tops have the same ports, so
// only the block and the links that the monitor logs change.
`ifdef LV_USBL_TB
`define LV_TB_BLOCK lv_usbl_top
`else
`define LV_TB_BLOCK lv_top
`endif

module lv_tb;

  localparam int unsigned N_CH = 8;
  localparam int unsigned N_CODES = 8;
  localparam int unsigned MAX_TAPS = 2044;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned PIPELINE_CYCLES = 8000;

  logic clk;
  logic power_up_n;
  logic hold_reset;
  logic hold_reset_seen;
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
  longint unsigned tb_cycle;
  int unsigned frames_accepted;
  int unsigned frame_limit;
  int unsigned late_frames;
  int unsigned apb_errors;
  int unsigned records;
  int unsigned beats_taken;
  int unsigned beat_limit;
  int unsigned record_cuts;
  int unsigned mismatches;
  int unsigned longest_input_stall;
  int unsigned resets;
  int unsigned reset_cycles;
  int unsigned reset_violations;
  logic frames_done;
  logic apb_done;
  logic drained;

  // Case settings
  string case_dir;
  int unsigned frame_count;
  int unsigned record_count;
  int unsigned cut_count;
  int unsigned drain_cycles;
  int unsigned ready_percent;
  int unsigned seed;
  bit real_pacing;
  longint unsigned cycle_limit;
  longint unsigned stall_cycles;

  `LV_TB_BLOCK #(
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
      .tb_rst_n(power_up_n),
      .rst_n(rst_n),
      .tdata(s_axis_tdata),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .frame_limit(frame_limit),
      .accepted(frames_accepted),
      .late_frames(late_frames),
      .longest_stall(longest_input_stall),
      .done(frames_done)
  );

  lv_tb_apb u_apb (
      .clk(clk),
      .tb_rst_n(power_up_n),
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
      .records(records),
      .beats(beats_taken),
      .drained(drained),
      .errors(apb_errors),
      .frame_limit(frame_limit),
      .beat_limit(beat_limit),
      .hold_reset(hold_reset),
      .resets(resets),
      .done(apb_done)
  );

  lv_tb_sink u_sink (
      .clk(clk),
      .tb_rst_n(power_up_n),
      .rst_n(rst_n),
      .tdata(m_axis_tdata),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tlast(m_axis_tlast),
      .cycle(cycle),
      .tb_cycle(tb_cycle),
      .beat_limit(beat_limit),
      .records(records),
      .taken(beats_taken),
      .cuts(record_cuts),
      .mismatches(mismatches)
  );

  lv_tb_monitor u_monitor (
      .clk(clk),
      .tb_rst_n(power_up_n),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // Generate clock
  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  // Drive the block reset from power-up and from reset commands in the script
  assign rst_n = power_up_n && !hold_reset;

  // Count cycles since the last block reset, and since power-up
  always_ff @(posedge clk) cycle <= (rst_n === 1'b1) ? cycle + 1 : 0;
  always_ff @(posedge clk) tb_cycle <= (power_up_n === 1'b1) ? tb_cycle + 1 : 0;

  // Check that no port offers or accepts a transfer in reset
  always_ff @(posedge clk) begin
    if (!power_up_n) begin
      reset_cycles <= 0;
      reset_violations <= 0;
    end else if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || pready !== 1'b0
          || pslverr !== 1'b0 || irq !== 1'b0) begin
        if (reset_violations < 10) begin
          $display(
              "tb: ERROR in reset at cycle %0d: tready %b tvalid %b pready %b pslverr %b irq %b",
              tb_cycle, s_axis_tready, m_axis_tvalid, pready, pslverr, irq);
        end
        reset_violations <= reset_violations + 1;
      end
    end
  end

  // Log every reset command as it starts
  always_ff @(posedge clk) begin
    hold_reset_seen <= hold_reset;
    if (power_up_n && hold_reset && !hold_reset_seen) u_monitor.note_reset(tb_cycle);
  end

  // Read one sink stall, given as its first cycle and its length
  task automatic read_stall(input string line);
    string key;
    longint unsigned start;
    longint unsigned length;
    if ($sscanf(line, "%s %d %d", key, start, length) != 3) $fatal(1, "tb: malformed '%s'", line);
    u_sink.add_stall(start, length);
    stall_cycles += length;
  endtask

  // Read one point at which a reset cuts a record, as the beats taken in all
  task automatic read_cut(input string line);
    string key;
    int unsigned beats;
    if ($sscanf(line, "%s %d", key, beats) != 2) $fatal(1, "tb: malformed '%s'", line);
    u_sink.add_cut(beats);
    cut_count++;
  endtask

  // Read case settings
  task automatic read_case();
    int fd;
    string key;
    string value;
    string line;
    frame_count = 0;
    record_count = 0;
    cut_count = 0;
    drain_cycles = 30000;
    ready_percent = 100;
    seed = 1;
    real_pacing = 0;
    stall_cycles = 0;
    fd = $fopen({case_dir, "/case.txt"}, "r");
    if (fd == 0) $fatal(1, "tb: cannot open %s/case.txt", case_dir);
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s %s", key, value) != 2) continue;
      case (key)
        "frames": frame_count = value.atoi();
        "records": record_count = value.atoi();
        "drain_cycles": drain_cycles = value.atoi();
        "sink_ready_pct": ready_percent = value.atoi();
        "seed": seed = value.atoi();
        "pacing": real_pacing = value == "real";
        "sink_stall": read_stall(line);
        "reset_cut": read_cut(line);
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
    u_monitor.open_timing({case_dir, "/timing.txt"});
    // Stalls, idle waits and resets that the case asks for add their own length to the watchdog
    cycle_limit = longint'(frame_count) * (real_pacing ? 2400 : 800) + longint'(drain_cycles) + 200000
        + stall_cycles + u_apb.waiting_cycles;
    $display("tb: case %s, %0d frames, %0d records, watchdog at %0d cycles", case_dir, frame_count,
             record_count, cycle_limit);

    power_up_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    power_up_n <= 1'b1;

    // Send the stimulus, drain, then run the closing accesses
    drained = 1'b0;
    while (!frames_done) begin
      @(posedge clk);
      if (tb_cycle % 1000000 == 0 && tb_cycle != 0) begin
        $display("tb: cycle %0d, %0d frames, %0d records", tb_cycle, frames_accepted, records);
        $fflush();
      end
      if (tb_cycle > cycle_limit) $fatal(1, "tb: watchdog, %0d frames accepted", frames_accepted);
    end
    drain_start = tb_cycle;
    while (tb_cycle - drain_start < longint'(drain_cycles) && records < record_count) begin
      @(posedge clk);
      if (tb_cycle > cycle_limit) $fatal(1, "tb: watchdog while draining");
    end
    // Let the frames still in the pipeline reach the counters
    repeat (PIPELINE_CYCLES) @(posedge clk);
    drained = 1'b1;
    while (!apb_done) begin
      @(posedge clk);
      if (tb_cycle > cycle_limit) $fatal(1, "tb: watchdog in the closing accesses");
    end
    repeat (20) @(posedge clk);

    fd_sim = $fopen({case_dir, "/sim.txt"}, "w");
    $fdisplay(fd_sim, "cycles %0d", tb_cycle);
    $fdisplay(fd_sim, "frames_sent %0d", frames_accepted);
    $fdisplay(fd_sim, "records %0d", records);
    $fdisplay(fd_sim, "record_cuts %0d", record_cuts);
    $fdisplay(fd_sim, "late_frames %0d", late_frames);
    $fdisplay(fd_sim, "apb_errors %0d", apb_errors);
    $fdisplay(fd_sim, "mismatches %0d", mismatches);
    $fdisplay(fd_sim, "resets %0d", resets);
    $fdisplay(fd_sim, "reset_cycles %0d", reset_cycles);
    $fdisplay(fd_sim, "reset_violations %0d", reset_violations);
    $fdisplay(fd_sim, "longest_input_stall %0d", longest_input_stall);
    u_sink.finish(fd_sim);
    u_monitor.finish(fd_sim);
    u_monitor.close_log();
    $fclose(fd_sim);

    $display(
        "tb: %0d cycles, %0d frames, %0d of %0d records, %0d of %0d cut, %0d mismatches, %0d apb errors",
        tb_cycle, frames_accepted, records, record_count, record_cuts, cut_count, mismatches,
        apb_errors);
    if (mismatches != 0 || apb_errors != 0 || records != record_count || record_cuts != cut_count
        || reset_violations != 0
        || (real_pacing && late_frames != 0)) begin
      $fatal(1, "tb: FAIL");
    end
    $display("tb: PASS");
    $finish;
  end

endmodule
