// Frame order proof

module lv_order_proof
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 2,
    parameter int unsigned N_CODES = 2,
    parameter int unsigned MAX_TAPS = 8,
    parameter int unsigned MIN_READS = 64,
    localparam int unsigned FRAME_W = INDEX_W + SAMPLE_W * N_CH
) (
    input logic clk,
    input logic rst_n,

    input logic [FRAME_W-1:0] s_axis_tdata,
    input logic               s_axis_tvalid,
    input logic               corr_ready,

    input logic                                     run,
    input epoch_t                                   epoch,
    input logic   [       N_CH-1:0][   CABLE_W-1:0] cable_delay,
    input logic   [      NCO_W-1:0]                 nco_fword,
    input logic   [DDC_SHIFT_W-1:0]                 ddc_shift,
    input logic   [    N_CODES-1:0][CODE_LEN_W-1:0] code_len,
    input logic   [    N_CODES-1:0][ CHIP_BITS-1:0] code_chips
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned CODE_IDX_W = (N_CODES > 1) ? $clog2(N_CODES) : 1;
  localparam int unsigned CH_IDX_W = (N_CH > 1) ? $clog2(N_CH) : 1;

  // Start from reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Front end
  logic s_axis_tready;

  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(sample_beat_t)
  ) samples (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(bb_beat_t)
  ) baseband (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(corr_beat_t)
  ) corr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign cfg.run = run;
  assign cfg.epoch = epoch;
  assign cfg.cable_delay = cable_delay;
  assign cfg.nco_fword = nco_fword;
  assign cfg.ddc_shift = ddc_shift;
  assign cfg.code_len = code_len;
  assign cfg.code_chips = code_chips;
  assign corr.ready = corr_ready;

  lv_ingest #(
      .N_CH(N_CH)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .cfg(cfg),
      .samples(samples)
  );

  lv_ddc #(
      .N_CH(N_CH)
  ) u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .samples(samples),
      .baseband(baseband)
  );

  lv_corr #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .MAX_TAPS(MAX_TAPS),
      .MIN_READS(MIN_READS)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .baseband(baseband),
      .corr(corr)
  );

  // Judge frames as the interface specification does
  logic   frame_accept;
  index_t frame_index;
  index_t index_step;
  logic   has_last;
  index_t last_index;
  logic   stale;
  logic   kept;

  assign frame_accept = s_axis_tvalid && s_axis_tready;
  assign frame_index = s_axis_tdata[INDEX_W-1:0];
  assign index_step = frame_index - last_index;
  assign stale = has_last && (index_step[INDEX_W-1] || index_step == '0);
  assign kept = frame_accept && run && !stale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_last   <= 1'b0;
      last_index <= '0;
    end else if (kept) begin
      has_last   <= 1'b1;
      last_index <= frame_index;
    end
  end

  function automatic logic produces(input index_t index);
    return {1'b0, index[CH_W-1:0]} < (CH_W + 1)'(N_CH);
  endfunction

  // Pick one item at each link
  // Each stage is checked against its own input, so the three checks compose
  // into frames in, beats out. A stage can be proved alone with its input cut.
  logic [COUNT_W-1:0] watch_frame;
  logic [CH_IDX_W-1:0] watch_ch;
  logic [COUNT_W-1:0] watch_sample;
  logic [COUNT_W-1:0] watch_bb;
  logic [CODE_IDX_W-1:0] watch_code;

  always_ff @(posedge clk) begin
    watch_frame <= watch_frame;
    watch_ch <= watch_ch;
    watch_sample <= watch_sample;
    watch_bb <= watch_bb;
    watch_code <= watch_code;
  end

  always_comb begin
    assume (int'(watch_ch) < N_CH);
    assume (int'(watch_code) < N_CODES);
  end

  // Ingest: every kept frame leaves as N_CH beats, channel 0 first
  logic sample_leaves;
  logic [COUNT_W-1:0] frames_kept;
  logic [COUNT_W+CH_IDX_W-1:0] samples_out;
  index_t frame_watched;

  assign sample_leaves = samples.valid && samples.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_kept <= '0;
      samples_out <= '0;
    end else begin
      if (kept) frames_kept <= frames_kept + 1'b1;
      if (sample_leaves) samples_out <= samples_out + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (kept && frames_kept == watch_frame) frame_watched <= frame_index;
  end

`ifdef ORDER_CHECK_INGEST
  always @(posedge clk) begin
    if (rst_n && sample_leaves && samples_out == {watch_frame, watch_ch}) begin
      assert (samples.data.index == frame_watched);
      assert (samples.data.ch == CH_W'(watch_ch));
    end
  end

  // Place every kept frame in ingest
  // These invariants make the check above provable by induction. A frame waits
  // for its decision, then sits in the serializer until its last beat leaves.
  // The decision states are numbered from zero (empty, difference, decide).
  logic frame_pending;
  index_t pending_step;
  logic pending_kept;
  logic [COUNT_W-1:0] frames_decided;
  logic [COUNT_W+CH_IDX_W-1:0] beats_due;
  logic [COUNT_W-1:0] out_frame;

  assign frame_pending = u_ingest.in_state != 2'd0;
  assign pending_step = u_ingest.in_index - u_ingest.last_index;
  assign pending_kept = frame_pending && u_ingest.in_run
      && !(u_ingest.has_last && (pending_step[INDEX_W-1] || pending_step == '0));
  assign frames_decided = frames_kept - COUNT_W'(pending_kept);
  assign beats_due = samples_out + (COUNT_W + CH_IDX_W)'(u_ingest.out_valid)
      + (u_ingest.send_busy ? (COUNT_W + CH_IDX_W)'(N_CH - int'(u_ingest.send_pos)) : '0);
  assign out_frame = samples_out[COUNT_W+CH_IDX_W-1:CH_IDX_W];

  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_ingest.in_state <= 2'd2);
      assert (u_ingest.in_state != 2'd2 || u_ingest.diff == pending_step);
      if (pending_kept) begin
        assert (has_last && last_index == u_ingest.in_index);
      end else begin
        assert (has_last == u_ingest.has_last);
        assert (!has_last || last_index == u_ingest.last_index);
      end
      assert (beats_due == {frames_decided, CH_IDX_W'(0)});
      assert (int'(u_ingest.send_pos) < N_CH);
      assert (!u_ingest.send_busy
          || CH_IDX_W'(samples_out + (COUNT_W + CH_IDX_W)'(u_ingest.out_valid))
          == CH_IDX_W'(u_ingest.send_pos));
      assert (!u_ingest.out_valid || u_ingest.out_beat.ch == CH_W'(samples_out[CH_IDX_W-1:0]));
      assert (!u_ingest.out_valid || out_frame != watch_frame
          || u_ingest.out_beat.index == frame_watched);
      assert (!u_ingest.send_busy || frames_decided - 1'b1 != watch_frame
          || u_ingest.last_index == frame_watched);
      assert (!pending_kept || frames_kept - 1'b1 != watch_frame
          || u_ingest.in_index == frame_watched);
    end
  end
`endif

  // DDC: every group of N_CH beats whose index falls on a channel leaves as one beat
  logic bb_leaves;
  logic [CH_IDX_W-1:0] group_pos;
  logic [COUNT_W-1:0] groups_due;
  logic [COUNT_W-1:0] bb_out;
  index_t sample_watched;
  logic group_start;

  assign bb_leaves   = baseband.valid && baseband.ready;
  assign group_start = sample_leaves && group_pos == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_pos <= '0;
      groups_due <= '0;
      bb_out <= '0;
    end else begin
      if (sample_leaves) group_pos <= (int'(group_pos) == N_CH - 1) ? '0 : group_pos + 1'b1;
      if (group_start && produces(samples.data.index)) groups_due <= groups_due + 1'b1;
      if (bb_leaves) bb_out <= bb_out + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_start && groups_due == watch_sample) sample_watched <= samples.data.index;
  end

`ifdef ORDER_CHECK_DDC
  // Mark the watched group in its index
  // The DDC carries index bits above the channel without reading them, so the
  // watched group carries 1 there and every other group 0, and any beat out of
  // place shows in those bits.
  localparam int unsigned MARK_W = INDEX_W - CH_W;

  function automatic logic [MARK_W-1:0] ddc_mark(input logic [COUNT_W-1:0] number);
    return MARK_W'(number == watch_sample);
  endfunction

  function automatic logic ddc_entry_ok(input index_t index, input logic [CH_W-1:0] ch,
                                        input logic [COUNT_W-1:0] number);
    return index[INDEX_W-1:CH_W] == ddc_mark(number) && ch == index[CH_W-1:0] &&
        (number != watch_sample || index == sample_watched);
  endfunction

  always_comb begin
    if (group_start) begin
      assume (samples.data.index[INDEX_W-1:CH_W] ==
              MARK_W'(produces(samples.data.index) && groups_due == watch_sample));
    end
  end

  always @(posedge clk) begin
    if (rst_n && bb_leaves) begin
      assert (baseband.data.index[INDEX_W-1:CH_W] == ddc_mark(bb_out));
    end
    if (rst_n && bb_leaves && bb_out == watch_sample) begin
      assert (baseband.data.index == sample_watched);
      assert (baseband.data.ch == sample_watched[CH_W-1:0]);
    end
  end

  // Place every group in the DDC
  // These invariants make the checks above provable by induction. A group sits
  // in the frame being collected or filtered, then in the frame-field buffer
  // until its result leaves.
  logic [1:0] meta_level;
  logic meta_read;
  logic job_pending;
  logic last_accept;
  logic last_mixed;
  logic last_in_mixer;
  logic [3:0] last_stages;
  logic [3:0] filter_jobs;
  logic frame_open;
  logic [CH_IDX_W-1:0] beat_pos;
  ddc_meta_t open_meta;
  logic job_ready;
  logic filter_busy;

  // Read the mixer and filter state
  assign frame_open  = u_ddc.u_mixer.frame_open;
  assign beat_pos    = u_ddc.u_mixer.beat_pos;
  assign open_meta   = u_ddc.u_mixer.job_meta;
  assign job_ready   = u_ddc.u_filter.job_ready;
  assign filter_busy = u_ddc.u_filter.busy;
  assign meta_level  = u_ddc.u_filter.u_meta_fifo.level;
  assign meta_read   = u_ddc.u_filter.u_meta_fifo.read_ptr;
  assign job_pending = frame_open && u_ddc.u_mixer.job_has_out;
  assign last_accept = sample_leaves && int'(group_pos) == N_CH - 1;
  assign last_mixed  = u_ddc.u_mixer.mix_valid && int'(u_ddc.u_mixer.mix_pos) == N_CH - 1;

  // Count last beats in the mixer stages
  always_comb begin
    last_stages = '0;
    last_stages += 4'(u_ddc.u_mixer.in_valid && int'(u_ddc.u_mixer.in_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.nco_valid && int'(u_ddc.u_mixer.nco_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.fold_valid && int'(u_ddc.u_mixer.fold_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.phase_valid && int'(u_ddc.u_mixer.phase_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.table_valid && int'(u_ddc.u_mixer.table_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.trig_valid && int'(u_ddc.u_mixer.trig_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.pair_valid && int'(u_ddc.u_mixer.pair_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.prod_valid && int'(u_ddc.u_mixer.prod_pos) == N_CH - 1);
    last_stages += 4'(u_ddc.u_mixer.mix_valid && int'(u_ddc.u_mixer.mix_pos) == N_CH - 1);
  end

  // Count jobs past their last tap read, by the end marker each stage carries
  always_comb begin
    filter_jobs = 4'(u_ddc.u_filter.rd_last[0]) + 4'(u_ddc.u_filter.rd_last[1]);
    filter_jobs += 4'(u_ddc.u_filter.tap_last) + 4'(u_ddc.u_filter.piece_last);
    filter_jobs += 4'(u_ddc.u_filter.mac_last);
    filter_jobs += 4'(u_ddc.u_filter.high_valid && u_ddc.u_filter.high_last);
    filter_jobs += 4'(u_ddc.u_filter.acc_done) + 4'(u_ddc.u_filter.join_valid);
    filter_jobs += 4'(u_ddc.u_filter.sum_valid) + 4'(u_ddc.u_filter.scaled_valid);
  end

  // Follow the last beat of a group through the mixer
  always_ff @(posedge clk) begin
    if (!rst_n) last_in_mixer <= 1'b0;
    else if (last_accept) last_in_mixer <= 1'b1;
    else if (last_mixed) last_in_mixer <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (group_pos == beat_pos);
      assert (frame_open || beat_pos == '0);
      assert (!job_ready || (frame_open && beat_pos == '0));
      assert (!last_in_mixer || (frame_open && beat_pos == '0 && !job_ready));
      assert (last_stages == 4'(last_in_mixer));
      assert (!frame_open || u_ddc.u_mixer.job_has_out == produces(open_meta.index));
      assert (meta_level <= 2'd2);
      assert (u_ddc.u_filter.u_meta_fifo.write_ptr == meta_read + 1'(meta_level));
      assert (4'(u_ddc.u_filter.u_iq_fifo.level) + 4'(filter_busy) + filter_jobs <= 4'(meta_level));
      assert (!filter_busy || int'(u_ddc.u_filter.tap) < DDC_TAPS);
      assert (groups_due - bb_out == COUNT_W'(meta_level) + COUNT_W'(job_pending));
      if (job_pending) begin
        assert (ddc_entry_ok(open_meta.index, open_meta.ch, groups_due - 1'b1));
      end
      for (int k = 0; k < 2; k++) begin
        if (k < int'(meta_level)) begin
          assert (ddc_entry_ok(
              u_ddc.u_filter.u_meta_fifo.entries[meta_read+1'(k)].index,
              u_ddc.u_filter.u_meta_fifo.entries[meta_read+1'(k)].ch,
              bb_out + COUNT_W'(k)
          ));
        end
      end
    end
  end
`endif

  // Correlator: every channel-sample leaves as N_CODES beats, code 0 first
  logic beat_leaves;
  logic [COUNT_W-1:0] bb_in;
  logic [COUNT_W-1:0] out_sample;
  logic [CODE_IDX_W-1:0] out_code;
  logic [CH_W-1:0] bb_ch;

  assign beat_leaves = corr.valid && corr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bb_in <= '0;
      out_sample <= '0;
      out_code <= '0;
    end else begin
      if (bb_leaves) bb_in <= bb_in + 1'b1;
      if (beat_leaves && int'(out_code) == N_CODES - 1) begin
        out_sample <= out_sample + 1'b1;
        out_code   <= '0;
      end else if (beat_leaves) begin
        out_code <= out_code + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bb_leaves && bb_in == watch_bb) bb_ch <= baseband.data.ch;
  end

`ifdef ORDER_CHECK_CORR
  // Mark the watched channel-sample in its index
  // The correlator carries the index without reading it, so the watched
  // channel-sample carries 1 and every other one 0.
  function automatic index_t corr_mark(input logic [COUNT_W-1:0] number);
    return INDEX_W'(number == watch_bb);
  endfunction

  always_comb begin
    if (bb_leaves) assume (baseband.data.index == corr_mark(bb_in));
  end

  always @(posedge clk) begin
    if (rst_n && beat_leaves) begin
      assert (corr.data.index == corr_mark(out_sample));
    end
    if (rst_n && beat_leaves && out_sample == watch_bb && out_code == watch_code) begin
      assert (corr.data.ch == bb_ch);
      assert (corr.data.code == CODE_W'(watch_code));
      assert (corr.data.last == (int'(watch_code) == N_CODES - 1));
    end
  end

  // Place every channel-sample in the correlator
  // These invariants make the checks above provable by induction. Samples sit,
  // oldest first, in the output buffer, behind their last read, in the read
  // schedule and in the input buffer.
  logic [1:0] fifo_level;
  logic fifo_read;
  logic [1:0] inflight;
  logic reading_sample;
  logic [1:0] done_sample;
  logic [COUNT_W-1:0] tail_number;
  logic [COUNT_W-1:0] issue_number;
  logic [COUNT_W-1:0] fifo_number;
  localparam int unsigned MARK_STAGES = u_corr.ST_DONE;

  logic [MARK_STAGES:1] last_reads;
  logic [3:0] waiting_done;

  assign fifo_level = u_corr.u_in_fifo.level;
  assign fifo_read = u_corr.u_in_fifo.read_ptr;
  assign inflight = u_corr.inflight;
  assign reading_sample = u_corr.reading || u_corr.writing;
  assign done_sample = inflight - 2'(reading_sample);
  assign tail_number = out_sample + COUNT_W'(u_corr.out_valid);
  assign issue_number = tail_number + COUNT_W'(done_sample);
  assign fifo_number = tail_number + COUNT_W'(inflight);

  // Follow last reads to the capture, as the tap markers do
  always_ff @(posedge clk) begin
    if (!rst_n) last_reads <= '0;
    else last_reads <= {last_reads[MARK_STAGES-1:1], u_corr.last_read};
  end

  always_comb begin
    waiting_done = 4'(u_corr.capture_wait);
    for (int stage = 1; stage <= MARK_STAGES; stage++) begin
      waiting_done = waiting_done + 4'(last_reads[stage]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (fifo_level <= 2'd2);
      assert (u_corr.u_in_fifo.write_ptr == fifo_read + 1'(fifo_level));
      assert (inflight <= 2'd2);
      assert (!reading_sample || inflight != '0);
      assert (inflight != 2'd2 || reading_sample);
      assert (int'(u_corr.last_tap_q) == MIN_READS - 1);
      assert (!u_corr.reading || int'(u_corr.tap) < MIN_READS);
      assert (u_corr.done == last_reads[MARK_STAGES]);
      assert (waiting_done == 4'(done_sample));
      assert (inflight != 2'd2 || !u_corr.out_valid);
      assert (bb_in - out_sample == COUNT_W'(fifo_level) + COUNT_W'(inflight)
          + COUNT_W'(u_corr.out_valid));
      assert (u_corr.out_valid || out_code == '0);
      assert (!u_corr.out_valid || u_corr.out_code == out_code);
      if (u_corr.out_valid) begin
        assert (u_corr.out_meta.index == corr_mark(out_sample));
        assert (out_sample != watch_bb || u_corr.out_meta.ch == bb_ch);
      end
      if (done_sample != '0) begin
        assert (u_corr.tail_meta.index == corr_mark(tail_number));
        assert (tail_number != watch_bb || u_corr.tail_meta.ch == bb_ch);
      end
      if (reading_sample) begin
        assert (u_corr.issue_meta.index == corr_mark(issue_number));
        assert (issue_number != watch_bb || u_corr.issue_meta.ch == bb_ch);
      end
      for (int k = 0; k < 2; k++) begin
        if (k < int'(fifo_level)) begin
          assert (u_corr.u_in_fifo.entries[fifo_read+1'(k)].index == corr_mark(
              fifo_number + COUNT_W'(k)
          ));
          assert (fifo_number + COUNT_W'(k) != watch_bb
              || u_corr.u_in_fifo.entries[fifo_read+1'(k)].ch == bb_ch);
        end
      end
    end
  end
`endif

  // Reach the second kept frame at the ingest output
  always @(posedge clk) begin
    if (rst_n) begin
      cover (sample_leaves && samples_out == (COUNT_W + CH_IDX_W)'(2 * N_CH - 1));
    end
  end

endmodule
