// Internal link monitor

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

  task automatic note_push(input int unsigned code, input logic aborted);
    if (tb_rst_n && rst_n && fd_timing != 0) begin
      $fdisplay(fd_timing, "push %0d %0d %0d", cycle, code, aborted);
    end
  endtask

  // Write the close and solver-accept cycle of every job
  task automatic finish(input int fd_sim);
    foreach (close_cycle[index]) $fdisplay(fd_sim, "close_cycle %0d", close_cycle[index]);
    foreach (job_cycle[index]) $fdisplay(fd_sim, "job_cycle %0d", job_cycle[index]);
  endtask

  // Log the cycle of every accepted frame and of every register write that takes effect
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
      if (lv_tb.u_dut.msgs.valid && lv_tb.u_dut.msgs.ready) begin
        if (lv_tb.u_dut.msgs.data.kind == MSG_ARRIVAL) begin
          $fdisplay(fd, "%0d arrival code %0d ch %0d tag %015h cut %0d overflow %0d", cycle,
                    lv_tb.u_dut.msgs.data.code, lv_tb.u_dut.msgs.data.ch,
                    lv_tb.u_dut.msgs.data.time_tag, lv_tb.u_dut.msgs.data.cut,
                    lv_tb.u_dut.msgs.data.overflow);
          $fflush(fd);
        end else begin
          markers <= markers + 1;
          if (lv_tb.u_dut.msgs.data.disc) begin
            $fdisplay(fd, "%0d marker disc time %015h gap %015h %015h", cycle,
                      lv_tb.u_dut.msgs.data.time_tag, lv_tb.u_dut.msgs.data.gap_lo,
                      lv_tb.u_dut.msgs.data.gap_hi);
          end
        end
      end
      if (lv_tb.u_dut.jobs.valid && lv_tb.u_dut.jobs.ready) begin
        $fdisplay(fd, "%0d job code %0d mask %02h count %0d t_ref %015h close %0d flags %05b",
                  cycle, lv_tb.u_dut.jobs.data.code, lv_tb.u_dut.jobs.data.mask,
                  lv_tb.u_dut.jobs.data.count, lv_tb.u_dut.jobs.data.t_ref,
                  lv_tb.u_dut.jobs.data.close_cycle, lv_tb.u_dut.jobs.data.flags);
        $fflush(fd);
        close_cycle.push_back(longint'(lv_tb.u_dut.jobs.data.close_cycle));
        job_cycle.push_back(cycle);
      end
      if (lv_tb.u_dut.fixes.valid && lv_tb.u_dut.fixes.ready) begin
        $fdisplay(fd, "%0d fix code %0d status %03h release %0d", cycle,
                  lv_tb.u_dut.fixes.data.code, lv_tb.u_dut.fixes.data.status,
                  lv_tb.u_dut.fixes.data.release_cycle);
        $fflush(fd);
      end
    end
  end

endmodule
