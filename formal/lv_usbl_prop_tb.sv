// Levee-USBL property testbench

module lv_usbl_prop_tb;

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  localparam int unsigned N_CH = 2;
  localparam int unsigned N_CODES = 2;
  localparam int unsigned CYCLES_DEFAULT = 200000;
  localparam int unsigned PHASE_CYCLES = 8000;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycles;
  int unsigned seed;

  always #5 clk = !clk;

  // Record path from the unwrap to m_axis
  lv_cfg_if #(
      .N_CH(N_CH),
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

  lv_fpe_if fpe (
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

  lv_stream_if #(
      .payload_t(usbl_fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [63:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic irq;

  assign cfg.ev_frame = 1'b0;
  assign cfg.ev_stopped = 1'b0;
  assign cfg.ev_gap = 1'b0;
  assign cfg.ev_stale = 1'b0;
  assign cfg.ev_wrap = 1'b0;
  assign cfg.ev_arr_dropped = 1'b0;
  assign cfg.ev_duplicate = 1'b0;
  assign geom.assoc_busy = '0;

  lv_usbl_unwrap #(
      .N_CH(N_CH)
  ) u_unwrap (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .jobs (jobs),
      .ujobs(ujobs)
  );

  lv_fpe u_fpe (
      .clk  (clk),
      .rst_n(rst_n),
      .port (fpe)
  );

  lv_usbl_dir #(
      .N_CH(N_CH)
  ) u_dir (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .geom (geom),
      .ujobs(ujobs),
      .fixes(fixes),
      .fpe  (fpe)
  );

  lv_usbl_regs #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr('0),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .pwdata('0),
      .pstrb('0),
      .pprot('0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq),
      .cfg(cfg),
      .geom(geom),
      .ucfg(ucfg),
      .fixes(fixes)
  );

  // Detector of the phase build
  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) det_cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(corr_beat_t)
  ) corr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(det_phase_msg_t)
  ) msgs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_detect #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .PHASE(1'b1),
      .msg_type(det_phase_msg_t)
  ) u_detect (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (det_cfg),
      .corr (corr),
      .msgs (msgs)
  );

  // Offer jobs with the current cycle as their close
  int unsigned jobs_taken;
  int unsigned aborted_taken;
  int unsigned job_gap;

  function automatic job_phase_t random_job();
    job_phase_t job;
    job = '0;
    job.code = CODE_W'($urandom_range(N_CODES - 1));
    job.bank = 1'($urandom);
    job.t_ref = {$urandom, $urandom};
    job.ref_ch = CH_W'($urandom_range(N_CH - 1));
    job.mask = MAX_CH'($urandom);
    job.count = 4'($urandom_range(N_CH));
    for (int ch = 0; ch < MAX_CH; ch++) begin
      job.phase[ch] = TURN_W'($urandom);
      job.dt[ch] = DT_W'($urandom);
    end
    job.flags = 5'($urandom);
    job.flags.aborted = $urandom_range(3) == 0;
    return job;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs.valid <= 1'b0;
      job_gap <= 0;
    end else if (jobs.valid && jobs.ready) begin
      jobs.valid <= 1'b0;
      job_gap <= $urandom_range(job_gap_limit());
      jobs_taken <= jobs_taken + 1;
      if (jobs.data.flags.aborted) aborted_taken <= aborted_taken + 1;
    end else if (!jobs.valid && job_gap != 0) begin
      job_gap <= job_gap - 1;
    end else if (!jobs.valid) begin
      jobs.valid <= 1'b1;
      jobs.data <= random_job();
      jobs.data.close_cycle <= cfg.cycle + 1'b1;
    end
  end

  // Alternate busy and quiet stretches of jobs
  function automatic int unsigned job_gap_limit();
    return ((cycles_run / PHASE_CYCLES) % 3 == 0) ? 4 : 600;
  endfunction

  // Drain m_axis fast, slowly or not at all, by stretch
  int unsigned cycles_run;
  int unsigned stretch;

  always_ff @(posedge clk) begin
    cycles_run <= cycles_run + 1;
    stretch <= (cycles_run / PHASE_CYCLES) % 4;
    unique case (stretch)
      0: m_axis_tready <= $urandom_range(9) != 0;
      1: m_axis_tready <= $urandom_range(15) == 0;
      2: m_axis_tready <= 1'b0;
      default: m_axis_tready <= $urandom_range(1) == 0;
    endcase
  end

  // Count what leaves
  int unsigned ujobs_given;
  int unsigned records_offered;
  int unsigned late_records;
  int unsigned beats_out;
  int unsigned records_out;
  int unsigned full_cycles;
  int unsigned on_release;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (ujobs.valid && ujobs.ready) ujobs_given <= ujobs_given + 1;
      if (fixes.valid && fixes.ready) begin
        records_offered <= records_offered + 1;
        if (fixes.data.status[UST_LATE]) late_records <= late_records + 1;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        beats_out <= beats_out + 1;
        if (m_axis_tlast) records_out <= records_out + 1;
      end
      if (u_regs.records == 5'(FIX_DEPTH)) full_cycles <= full_cycles + 1;
      if (u_regs.u_prop_record.head_first && m_axis_tvalid
          && cfg.cycle == u_regs.u_prop_record.release_at[u_regs.u_prop_record.head]) begin
        on_release <= on_release + 1;
      end
    end
  end

  // Feed the detector random correlation beats with rare strong peaks
  int unsigned det_index;
  int unsigned arrivals;
  int unsigned markers;
  logic [N_CODES-1:0][N_CH-1:0] det_last;

  assign det_cfg.code_en = '1;
  assign det_cfg.code_len = {9'd3, 9'd2};
  assign det_cfg.w_det = 12'd6;
  assign det_cfg.holdoff = 16'd40;
  assign det_cfg.cfar_alpha = 16'd8192;
  assign det_cfg.cfar_floor_mant = '0;
  assign det_cfg.cfar_floor_exp = '0;
  assign det_cfg.gate_shift = 6'd4;
  assign msgs.ready = $urandom_range(7) != 0;

  function automatic corr_beat_t random_beat(input int unsigned index, input int unsigned code,
                                             input int unsigned ch);
    corr_beat_t beat;
    int unsigned size;
    beat = '0;
    size = ($urandom_range(199) == 0) ? 30 : 12;
    beat.code = CODE_W'(code);
    beat.ch = CH_W'(ch);
    beat.i = ACC_W'($signed($urandom_range(2 ** size)) - $signed(2 ** (size - 1)));
    beat.q = ACC_W'($signed($urandom_range(2 ** size)) - $signed(2 ** (size - 1)));
    beat.energy = ENERGY_W'($urandom_range(2 ** 8));
    beat.index = INDEX_W'(index);
    beat.tag = TAG_W'(index) << 12;
    beat.run_len = index < 60000 ? RUN_LEN_W'(index) : '1;
    beat.epoch = det_cfg.epoch;
    beat.last = code == N_CODES - 1;
    return beat;
  endfunction

  int unsigned det_step;
  int unsigned next_step;
  int unsigned next_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr.valid <= 1'b0;
      det_step <= 0;
      det_index <= 0;
      det_cfg.run <= 1'b1;
      det_cfg.epoch <= '0;
    end else begin
      if ($urandom_range(39999) == 0) begin
        det_cfg.run <= !det_cfg.run;
        if (!det_cfg.run) det_cfg.epoch <= det_cfg.epoch + 1'b1;
      end
      next_step = det_step;
      next_index = det_index;
      if (corr.valid && corr.ready) begin
        next_step = (det_step + 1) % (N_CH * N_CODES);
        if (next_step == 0) next_index = det_index + 1;
      end
      det_step <= next_step;
      det_index <= next_index;
      if (!corr.valid || corr.ready) begin
        corr.valid <= $urandom_range(3) != 0;
        corr.data <= random_beat(next_index, next_step % N_CODES, next_step / N_CODES);
      end
      if (msgs.valid && msgs.ready) begin
        if (msgs.data.kind == MSG_ARRIVAL) arrivals <= arrivals + 1;
        else markers <= markers + 1;
      end
    end
  end

  // Reset, run and report
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = CYCLES_DEFAULT;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned done = 0; done < cycles; done += PHASE_CYCLES) begin
      repeat (PHASE_CYCLES) @(posedge clk);
      $display("prop-tb: %0d cycles, %0d jobs in, %0d records offered, %0d out", done + PHASE_CYCLES,
               jobs_taken, records_offered, records_out);
    end
    $display("prop-tb: unwrap took %0d jobs (%0d ABORTED) and gave %0d", jobs_taken, aborted_taken,
             ujobs_given);
    $display("prop-tb: direction solve offered %0d records, %0d LATE", records_offered, late_records);
    $display("prop-tb: m_axis took %0d beats, %0d records, %0d offered at their release cycle",
             beats_out, records_out, on_release);
    $display("prop-tb: record queue full for %0d cycles", full_cycles);
    $display("prop-tb: detector sent %0d arrivals and %0d markers", arrivals, markers);
    $finish;
  end

endmodule
