// Levee-USBL internal link monitor

module lv_usbl_tb_monitor (
    input logic clk,
    input logic tb_rst_n,
    input logic rst_n,
    input longint unsigned cycle
);

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  int fd;
  int fd_timing;
  int unsigned markers;
  longint unsigned close_cycle[$];
  longint unsigned job_cycle[$];
  longint unsigned solve_cycle[$];
  longint unsigned release_cycle[$];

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

  // Called by the queue monitor when association pushes a job
  task automatic note_push(input int unsigned code, input logic aborted);
    if (tb_rst_n && rst_n && fd_timing != 0) begin
      $fdisplay(fd_timing, "push %0d %0d %0d", cycle, code, aborted);
    end
  endtask

  task automatic finish(input int fd_sim);
    foreach (close_cycle[index]) $fdisplay(fd_sim, "close_cycle %0d", close_cycle[index]);
    foreach (job_cycle[index]) $fdisplay(fd_sim, "job_cycle %0d", job_cycle[index]);
    foreach (solve_cycle[index]) $fdisplay(fd_sim, "solve_cycle %0d", solve_cycle[index]);
    foreach (release_cycle[index]) $fdisplay(fd_sim, "release_cycle %0d", release_cycle[index]);
  endtask

  // Log frames, register writes, closes, solves and last record beats
  always_ff @(posedge clk) begin
    if (tb_rst_n && rst_n && fd_timing != 0) begin
      if (lv_tb.s_axis_tvalid && lv_tb.s_axis_tready) $fdisplay(fd_timing, "frame %0d", cycle);
      if (lv_tb.psel && lv_tb.penable && lv_tb.pready && lv_tb.pwrite && !lv_tb.pslverr) begin
        $fdisplay(fd_timing, "write %0d %03h %08h %1h", cycle, lv_tb.paddr, lv_tb.pwdata,
                  lv_tb.pstrb);
      end
      if (lv_tb.u_dut.jobs.valid && lv_tb.u_dut.jobs.ready) begin
        $fdisplay(fd_timing, "close %0d %0d %0d", cycle, lv_tb.u_dut.jobs.data.code,
                  lv_tb.u_dut.jobs.data.flags.aborted);
      end
      if (lv_tb.u_dut.ujobs.valid && lv_tb.u_dut.ujobs.ready) begin
        $fdisplay(fd_timing, "solve %0d %0d %0d", cycle, lv_tb.u_dut.ujobs.data.code,
                  lv_tb.u_dut.ujobs.data.flags.aborted);
      end
      if (lv_tb.m_axis_tvalid && lv_tb.m_axis_tready && lv_tb.m_axis_tlast) begin
        $fdisplay(fd_timing, "record %0d", cycle);
      end
    end
  end

  // Log arrivals, jobs, unwrapped jobs and solved records
  always_ff @(posedge clk) begin
    if (!tb_rst_n) begin
      markers <= 0;
    end else if (rst_n && fd != 0) begin
      if (lv_tb.u_dut.msgs.valid && lv_tb.u_dut.msgs.ready) begin
        if (lv_tb.u_dut.msgs.data.kind == MSG_ARRIVAL) begin
          $fdisplay(fd, "%0d arrival code %0d ch %0d tag %015h phase %04h cut %0d overflow %0d",
                    cycle, lv_tb.u_dut.msgs.data.code, lv_tb.u_dut.msgs.data.ch,
                    lv_tb.u_dut.msgs.data.time_tag, lv_tb.u_dut.msgs.data.phase,
                    lv_tb.u_dut.msgs.data.cut, lv_tb.u_dut.msgs.data.overflow);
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
        $fwrite(fd, "%0d job code %0d bank %0d ref %0d mask %02h count %0d t_ref %015h close %0d",
                cycle, lv_tb.u_dut.jobs.data.code, lv_tb.u_dut.jobs.data.bank,
                lv_tb.u_dut.jobs.data.ref_ch, lv_tb.u_dut.jobs.data.mask,
                lv_tb.u_dut.jobs.data.count, lv_tb.u_dut.jobs.data.t_ref,
                lv_tb.u_dut.jobs.data.close_cycle);
        $fwrite(fd, " flags %05b phase", lv_tb.u_dut.jobs.data.flags);
        for (int ch = 0; ch < int'(MAX_CH); ch++) $fwrite(fd, " %04h", lv_tb.u_dut.jobs.data.phase[ch]);
        $fwrite(fd, " dt");
        for (int ch = 0; ch < int'(MAX_CH); ch++) $fwrite(fd, " %08h", lv_tb.u_dut.jobs.data.dt[ch]);
        $fdisplay(fd, "");
        $fflush(fd);
        close_cycle.push_back(longint'(lv_tb.u_dut.jobs.data.close_cycle));
        job_cycle.push_back(cycle);
      end
      if (lv_tb.u_dut.ujobs.valid && lv_tb.u_dut.ujobs.ready) begin
        $fwrite(fd, "%0d ujob code %0d bank %0d ref %0d mask %02h count %0d t_ref %015h close %0d",
                cycle, lv_tb.u_dut.ujobs.data.code, lv_tb.u_dut.ujobs.data.bank,
                lv_tb.u_dut.ujobs.data.ref_ch, lv_tb.u_dut.ujobs.data.mask,
                lv_tb.u_dut.ujobs.data.count, lv_tb.u_dut.ujobs.data.t_ref,
                lv_tb.u_dut.ujobs.data.close_cycle);
        $fwrite(fd, " flags %05b margin %0d fine", lv_tb.u_dut.ujobs.data.flags,
                lv_tb.u_dut.ujobs.data.margin);
        for (int ch = 0; ch < int'(MAX_CH); ch++) $fwrite(fd, " %08h", lv_tb.u_dut.ujobs.data.fine[ch]);
        $fdisplay(fd, "");
        $fflush(fd);
        solve_cycle.push_back(cycle);
      end
      if (lv_tb.u_dut.fixes.valid && lv_tb.u_dut.fixes.ready) begin
        $fdisplay(fd,
                  "%0d fix code %0d status %03h u %08h %08h %08h rho %08h release %0d",
                  cycle, lv_tb.u_dut.fixes.data.code, lv_tb.u_dut.fixes.data.status,
                  lv_tb.u_dut.fixes.data.ux, lv_tb.u_dut.fixes.data.uy, lv_tb.u_dut.fixes.data.uz,
                  lv_tb.u_dut.fixes.data.rho, lv_tb.u_dut.fixes.data.release_cycle);
        $fflush(fd);
        release_cycle.push_back(longint'(lv_tb.u_dut.fixes.data.release_cycle));
      end
    end
  end

endmodule
