// Internal link monitor

module lv_tb_monitor (
    input logic clk,
    input logic tb_rst_n,
    input logic rst_n,
    input longint unsigned cycle
);

  import lv_pkg::*;
`ifdef LV_USBL_TB
  import lv_usbl_pkg::*;

  typedef det_phase_msg_t link_msg_t;
  typedef job_phase_t link_job_t;
  typedef usbl_fix_t link_fix_t;
`else
  typedef det_msg_t link_msg_t;
  typedef job_t link_job_t;
  typedef fix_t link_fix_t;
`endif

  int fd;
  int fd_timing;
  int unsigned markers;
  longint unsigned close_cycle[$];
  longint unsigned job_cycle[$];
`ifdef LV_USBL_TB
  longint unsigned solve_cycle[$];
  longint unsigned release_cycle[$];
`endif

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

  // Called by the queue monitor when association pushes a job
  task automatic note_push(input int unsigned code, input logic aborted);
    if (tb_rst_n && rst_n && fd_timing != 0) begin
      $fdisplay(fd_timing, "push %0d %0d %0d", cycle, code, aborted);
    end
  endtask

  // Write the close and solver-accept cycle of every job
  task automatic finish(input int fd_sim);
    foreach (close_cycle[index]) $fdisplay(fd_sim, "close_cycle %0d", close_cycle[index]);
    foreach (job_cycle[index]) $fdisplay(fd_sim, "job_cycle %0d", job_cycle[index]);
`ifdef LV_USBL_TB
    foreach (solve_cycle[index]) $fdisplay(fd_sim, "solve_cycle %0d", solve_cycle[index]);
    foreach (release_cycle[index]) $fdisplay(fd_sim, "release_cycle %0d", release_cycle[index]);
`endif
  endtask

  // Links
  logic msg_valid;
  logic msg_ready;
  link_msg_t msg_data;
  logic job_valid;
  logic job_ready;
  link_job_t job_data;
  logic fix_valid;
  logic fix_ready;
  link_fix_t fix_data;
`ifdef LV_USBL_TB
  logic ujob_valid;
  logic ujob_ready;
  usbl_job_t ujob_data;
`endif

`ifdef LV_TB_NETLIST
  // Take each link at the port of the gate netlist's kept unit that receives it
`ifndef LV_TB_GATES
`define LV_TB_GATES lv_tb.u_dut.u_gates
`endif
  assign msg_valid = `LV_TB_GATES.u_assoc.\msgs.valid ;
  assign msg_ready = `LV_TB_GATES.u_assoc.\msgs.ready ;
  assign msg_data  = link_msg_t'(`LV_TB_GATES.u_assoc.\msgs.data );
`ifdef LV_USBL_TB
  assign job_valid = `LV_TB_GATES.u_unwrap.\jobs.valid ;
  assign job_ready = `LV_TB_GATES.u_unwrap.\jobs.ready ;
  assign job_data  = link_job_t'(`LV_TB_GATES.u_unwrap.\jobs.data );
  assign ujob_valid = `LV_TB_GATES.u_dir.\ujobs.valid ;
  assign ujob_ready = `LV_TB_GATES.u_dir.\ujobs.ready ;
  assign ujob_data  = usbl_job_t'(`LV_TB_GATES.u_dir.\ujobs.data );
`else
  assign job_valid = `LV_TB_GATES.u_solve.\jobs.valid ;
  assign job_ready = `LV_TB_GATES.u_solve.\jobs.ready ;
  assign job_data  = link_job_t'(`LV_TB_GATES.u_solve.\jobs.data );
`endif
  assign fix_valid = `LV_TB_GATES.u_regs.\fixes.valid ;
  assign fix_ready = `LV_TB_GATES.u_regs.\fixes.ready ;
  assign fix_data  = link_fix_t'(`LV_TB_GATES.u_regs.\fixes.data );

  // Report progress, as the netlist runs slowly
  always_ff @(posedge clk) begin
    if (cycle % 100000 == 0 && cycle != 0) begin
      $display("netlist: cycle %0d, %0d markers, %0d jobs", cycle, markers, job_cycle.size());
    end
  end
`else
  assign msg_valid = lv_tb.u_dut.msgs.valid;
  assign msg_ready = lv_tb.u_dut.msgs.ready;
  assign msg_data  = lv_tb.u_dut.msgs.data;
  assign job_valid = lv_tb.u_dut.jobs.valid;
  assign job_ready = lv_tb.u_dut.jobs.ready;
  assign job_data  = lv_tb.u_dut.jobs.data;
`ifdef LV_USBL_TB
  assign ujob_valid = lv_tb.u_dut.ujobs.valid;
  assign ujob_ready = lv_tb.u_dut.ujobs.ready;
  assign ujob_data  = lv_tb.u_dut.ujobs.data;
`endif
  assign fix_valid = lv_tb.u_dut.fixes.valid;
  assign fix_ready = lv_tb.u_dut.fixes.ready;
  assign fix_data  = lv_tb.u_dut.fixes.data;
`endif

  // Log frames, register writes that take effect, closes, solves and last record beats
  always_ff @(posedge clk) begin
    if (tb_rst_n && rst_n && fd_timing != 0) begin
      if (lv_tb.s_axis_tvalid && lv_tb.s_axis_tready) $fdisplay(fd_timing, "frame %0d", cycle);
      if (lv_tb.psel && lv_tb.penable && lv_tb.pready && lv_tb.pwrite && !lv_tb.pslverr) begin
        $fdisplay(fd_timing, "write %0d %03h %08h %1h", cycle, lv_tb.paddr, lv_tb.pwdata,
                  lv_tb.pstrb);
      end
`ifdef LV_USBL_TB
      if (job_valid && job_ready) begin
        $fdisplay(fd_timing, "close %0d %0d %0d", cycle, job_data.code, job_data.flags.aborted);
      end
      if (ujob_valid && ujob_ready) begin
        $fdisplay(fd_timing, "solve %0d %0d %0d", cycle, ujob_data.code, ujob_data.flags.aborted);
      end
`endif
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
`ifdef LV_USBL_TB
          $fdisplay(fd, "%0d arrival code %0d ch %0d tag %015h phase %04h cut %0d overflow %0d",
                    cycle, msg_data.code, msg_data.ch, msg_data.time_tag, msg_data.phase,
                    msg_data.cut, msg_data.overflow);
`else
          $fdisplay(fd, "%0d arrival code %0d ch %0d tag %015h cut %0d overflow %0d", cycle,
                    msg_data.code, msg_data.ch, msg_data.time_tag, msg_data.cut, msg_data.overflow);
`endif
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
`ifdef LV_USBL_TB
        $fwrite(fd, "%0d job code %0d bank %0d ref %0d mask %02h count %0d t_ref %015h close %0d",
                cycle, job_data.code, job_data.bank, job_data.ref_ch, job_data.mask,
                job_data.count, job_data.t_ref, job_data.close_cycle);
        $fwrite(fd, " flags %05b phase", job_data.flags);
        for (int ch = 0; ch < int'(MAX_CH); ch++) $fwrite(fd, " %04h", job_data.phase[ch]);
        $fwrite(fd, " dt");
        for (int ch = 0; ch < int'(MAX_CH); ch++) $fwrite(fd, " %08h", job_data.dt[ch]);
        $fdisplay(fd, "");
`else
        $fdisplay(fd, "%0d job code %0d mask %02h count %0d t_ref %015h close %0d flags %05b",
                  cycle, job_data.code, job_data.mask, job_data.count, job_data.t_ref,
                  job_data.close_cycle, job_data.flags);
`endif
        $fflush(fd);
        close_cycle.push_back(longint'(job_data.close_cycle));
        job_cycle.push_back(cycle);
`ifdef LV_TB_NETLIST
        // The job queue lies inside association, so the push is taken from the job's close stamp
        if (fd_timing != 0) begin
          $fdisplay(fd_timing, "push %0d %0d %0d", job_data.close_cycle, job_data.code,
                    job_data.flags.aborted);
        end
`endif
      end

`ifdef LV_USBL_TB
      if (ujob_valid && ujob_ready) begin
        $fwrite(fd, "%0d ujob code %0d bank %0d ref %0d mask %02h count %0d t_ref %015h close %0d",
                cycle, ujob_data.code, ujob_data.bank, ujob_data.ref_ch, ujob_data.mask,
                ujob_data.count, ujob_data.t_ref, ujob_data.close_cycle);
        $fwrite(fd, " flags %05b margin %0d fine", ujob_data.flags, ujob_data.margin);
        for (int ch = 0; ch < int'(MAX_CH); ch++) $fwrite(fd, " %08h", ujob_data.fine[ch]);
        $fdisplay(fd, "");
        $fflush(fd);
        solve_cycle.push_back(cycle);
      end
`endif

      if (fix_valid && fix_ready) begin
`ifdef LV_USBL_TB
        $fdisplay(fd, "%0d fix code %0d status %03h u %08h %08h %08h rho %08h release %0d",
                  cycle, fix_data.code, fix_data.status, fix_data.ux, fix_data.uy, fix_data.uz,
                  fix_data.rho, fix_data.release_cycle);
        $fflush(fd);
        release_cycle.push_back(longint'(fix_data.release_cycle));
`else
        $fdisplay(fd, "%0d fix code %0d status %03h release %0d", cycle, fix_data.code,
                  fix_data.status, fix_data.release_cycle);
        $fflush(fd);
`endif
      end
    end
  end

endmodule
