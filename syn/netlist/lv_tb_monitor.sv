// Internal link monitor for the gate netlist

module lv_tb_monitor (
    input logic clk,
    input logic tb_rst_n,
    input logic rst_n,
    input longint unsigned cycle
);

  import lv_pkg::*;

  int fd;
  int fd_timing;
  int unsigned markers;
  longint unsigned close_cycle[$];
  longint unsigned job_cycle[$];

  // Open the event log
  task automatic open_log(input string path);
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "monitor: cannot write %s", path);
  endtask

  task automatic open_timing(input string path);
    fd_timing = $fopen(path, "w");
    if (fd_timing == 0) $fatal(1, "monitor: cannot write %s", path);
  endtask

  task automatic close_log();
    $fdisplay(fd, "markers %0d", markers);
    $fclose(fd);
    $fclose(fd_timing);
  endtask

  task automatic note_reset(input longint unsigned tb_cycle);
    if (fd != 0) $fdisplay(fd, "%0d reset at testbench cycle %0d", cycle, tb_cycle);
    if (fd_timing != 0) $fdisplay(fd_timing, "reset %0d", tb_cycle);
  endtask

  // Write the close and solver-accept cycle of every job
  task automatic finish(input int fd_sim);
    foreach (close_cycle[index]) $fdisplay(fd_sim, "close_cycle %0d", close_cycle[index]);
    foreach (job_cycle[index]) $fdisplay(fd_sim, "job_cycle %0d", job_cycle[index]);
  endtask

  // Take the links from the ports of the kept units
  det_msg_t msg_data;
  job_t job_data;
  fix_t fix_data;
  logic msg_valid;
  logic msg_ready;
  logic job_valid;
  logic job_ready;
  logic fix_valid;
  logic fix_ready;

  assign msg_valid = lv_tb.u_dut.u_gates.u_assoc.\msgs.valid ;
  assign msg_ready = lv_tb.u_dut.u_gates.u_assoc.\msgs.ready ;
  assign msg_data  = det_msg_t'(lv_tb.u_dut.u_gates.u_assoc.\msgs.data );
  assign job_valid = lv_tb.u_dut.u_gates.u_solve.\jobs.valid ;
  assign job_ready = lv_tb.u_dut.u_gates.u_solve.\jobs.ready ;
  assign job_data  = job_t'(lv_tb.u_dut.u_gates.u_solve.\jobs.data );
  assign fix_valid = lv_tb.u_dut.u_gates.u_regs.\fixes.valid ;
  assign fix_ready = lv_tb.u_dut.u_gates.u_regs.\fixes.ready ;
  assign fix_data  = fix_t'(lv_tb.u_dut.u_gates.u_regs.\fixes.data );

  // Report progress, as the netlist runs slowly
  always_ff @(posedge clk) begin
    if (cycle % 100000 == 0 && cycle != 0) begin
      $display("netlist: cycle %0d, %0d markers, %0d jobs", cycle, markers, job_cycle.size());
    end
  end

  // Log the cycle of every accepted frame, register write and last record beat
  always_ff @(posedge clk) begin
    if (tb_rst_n && rst_n && fd_timing != 0) begin
      if (lv_tb.s_axis_tvalid && lv_tb.s_axis_tready) $fdisplay(fd_timing, "frame %0d", cycle);
      if (lv_tb.psel && lv_tb.penable && lv_tb.pready && lv_tb.pwrite && !lv_tb.pslverr) begin
        $fdisplay(fd_timing, "write %0d %03h %08h %1h", cycle, lv_tb.paddr, lv_tb.pwdata,
                  lv_tb.pstrb);
      end
      if (lv_tb.m_axis_tvalid && lv_tb.m_axis_tready && lv_tb.m_axis_tlast) begin
        $fdisplay(fd_timing, "record %0d", cycle);
      end
    end
  end

  // Log arrivals, jobs and fixes
  always_ff @(posedge clk) begin
    if (!tb_rst_n) begin
      markers <= 0;
    end else if (rst_n && fd != 0) begin
      if (msg_valid && msg_ready) begin
        if (msg_data.kind == MSG_ARRIVAL) begin
          $fdisplay(fd, "%0d arrival code %0d ch %0d tag %015h cut %0d overflow %0d", cycle,
                    msg_data.code, msg_data.ch, msg_data.time_tag, msg_data.cut, msg_data.overflow);
          $fflush(fd);
        end else begin
          markers <= markers + 1;
          if (msg_data.disc) begin
            $fdisplay(fd, "%0d marker disc time %015h gap %015h %015h", cycle, msg_data.time_tag,
                      msg_data.gap_lo, msg_data.gap_hi);
          end
        end
      end
      if (job_valid && job_ready) begin
        $fdisplay(fd, "%0d job code %0d mask %02h count %0d t_ref %015h close %0d flags %05b",
                  cycle, job_data.code, job_data.mask, job_data.count, job_data.t_ref,
                  job_data.close_cycle, job_data.flags);
        $fflush(fd);
        close_cycle.push_back(longint'(job_data.close_cycle));
        job_cycle.push_back(cycle);

        // The job queue lies inside association, so the push is taken from the job's close stamp
        if (fd_timing != 0) begin
          $fdisplay(fd_timing, "push %0d %0d %0d", job_data.close_cycle, job_data.code,
                    job_data.flags.aborted);
        end
      end
      if (fix_valid && fix_ready) begin
        $fdisplay(fd, "%0d fix code %0d status %03h release %0d", cycle, fix_data.code,
                  fix_data.status, fix_data.release_cycle);
        $fflush(fd);
      end
    end
  end

endmodule
