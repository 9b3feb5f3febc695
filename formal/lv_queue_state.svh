// Fix queue state

  // Queue state seen from the counters
  // These invariants make the checks above provable by induction.
  logic [PTR_W-1:0] tail_ptr;
  logic [PTR_W-1:0] filled_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] release_ptr;
  logic [PTR_W-1:0] head_ptr;
  logic [BEAT_W-1:0] write_beat;
  logic [BEAT_W-1:0] read_beat;
  logic writing;
  logic [1:0] read_valid;
  logic [1:0] read_first;
  logic [1:0] read_last;
  logic [BUFFER_W-1:0] buffer_read;
  logic [BUFFER_W-1:0] buffer_write;
  logic [BUFFER_W:0] buffer_level;
  logic [BUFFER_W:0] in_flight;
  logic [POS_W-1:0] read_pos;
  logic [POS_W-1:0] out_pos;
  logic [POS_W-1:0] watch_pos;
  logic [POS_W-1:0] watch_ahead;
  logic [COUNT_W-1:0] watch_queued;
  logic watch_waiting;
  logic watch_staged;

  assign tail_ptr = u_regs.u_queue.tail_ptr;
  assign filled_ptr = u_regs.u_queue.filled_ptr;
  assign read_ptr = u_regs.u_queue.read_ptr;
  assign release_ptr = u_regs.u_queue.release_ptr;
  assign head_ptr = u_regs.u_queue.head_ptr;
  assign write_beat = u_regs.u_queue.write_beat;
  assign read_beat = u_regs.u_queue.read_beat;
  assign writing = u_regs.u_queue.writing;
  assign read_valid = u_regs.u_queue.read_valid;
  assign read_first = u_regs.u_queue.read_first;
  assign read_last = u_regs.u_queue.read_last;
  assign buffer_read = u_regs.u_queue.u_buffer.read_ptr;
  assign buffer_write = u_regs.u_queue.u_buffer.write_ptr;
  assign buffer_level = u_regs.u_queue.u_buffer.level;
  assign in_flight = (BUFFER_W + 1)'(read_valid[0]) + (BUFFER_W + 1)'(read_valid[1]);
  assign read_pos = {read_ptr, read_beat};
  assign out_pos = beats_out[POS_W-1:0];
  assign watch_pos = {watch_record[PTR_W-1:0], watch_beat};
  assign watch_ahead = watch_pos - out_pos;
  assign watch_queued = watch_record - out_record;
  assign watch_waiting = watch_queued < held && (watch_queued != '0 || watch_beat >= out_beat);
  assign watch_staged = writing && watch_record[PTR_W-1:0] == filled_ptr
      && watch_beat >= write_beat;

  always @(posedge clk) begin
    if (rst_n) begin
      `QUEUE_FACT (u_regs.u_queue.seq_number == accepted);
      `QUEUE_FACT (tail_ptr == accepted[PTR_W-1:0]);
      `QUEUE_FACT (head_ptr == out_record[PTR_W-1:0]);
      `QUEUE_FACT (filled_ptr + PTR_W'(writing) == tail_ptr);
      `QUEUE_FACT (writing || write_beat == '0);
      `QUEUE_FACT (!writing || since_accept == SINCE_W'(write_beat));
      `QUEUE_FACT (PTR_W'(release_ptr - head_ptr) <= PTR_W'(tail_ptr - head_ptr));
      `QUEUE_FACT (out_beat == '0 || release_ptr != head_ptr);
      `QUEUE_FACT (PTR_W'(read_ptr - head_ptr) <= PTR_W'(filled_ptr - head_ptr));
      `QUEUE_FACT (PTR_W'(filled_ptr - head_ptr) <= PTR_W'(tail_ptr - head_ptr));
      `QUEUE_FACT (read_ptr != filled_ptr || read_beat == '0);
      `QUEUE_FACT (buffer_level + in_flight <= (BUFFER_W + 1)'(PREFETCH));
      `QUEUE_FACT (buffer_write == buffer_read + BUFFER_W'(buffer_level));
      `QUEUE_FACT (read_pos - out_pos == POS_W'(buffer_level + in_flight));
    end
  end

  // Beat flags in the buffer and the read pipeline
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < PREFETCH; k++) begin
        if (k < int'(buffer_level)) begin
          `QUEUE_FACT (u_regs.u_queue.u_buffer.entries[buffer_read+BUFFER_W'(k)].first
              == (BEAT_W'(out_pos + POS_W'(k)) == '0));
          `QUEUE_FACT (u_regs.u_queue.u_buffer.entries[buffer_read+BUFFER_W'(k)].last
              == (BEAT_W'(out_pos + POS_W'(k)) == BEAT_W'(FIX_BEATS - 1)));
        end
      end
      if (read_valid[1]) begin
        `QUEUE_FACT (read_first[1] == (BEAT_W'(out_pos + POS_W'(buffer_level)) == '0));
        `QUEUE_FACT (read_last[1] == (BEAT_W'(out_pos + POS_W'(buffer_level)) == BEAT_W'(FIX_BEATS - 1)));
      end
      if (read_valid[0]) begin
        `QUEUE_FACT (read_first[0] == (BEAT_W'(read_pos - 1'b1) == '0));
        `QUEUE_FACT (read_last[0] == (BEAT_W'(read_pos - 1'b1) == BEAT_W'(FIX_BEATS - 1)));
      end
    end
  end

`ifndef QUEUE_STATE_NO_DATA
  // The watched beat, wherever it waits
  always @(posedge clk) begin
    if (rst_n && watch_waiting) begin
      if (watch_ahead < POS_W'(buffer_level)) begin
        assert (u_regs.u_queue.u_buffer.entries[buffer_read+BUFFER_W'(watch_ahead)].data
            == watch_data);
      end else if (read_valid[1] && watch_ahead == POS_W'(buffer_level)) begin
        assert (u_regs.u_queue.u_ram.rdata_q == watch_data);
      end else if (read_valid[0] && watch_ahead == POS_W'(buffer_level + in_flight - 1'b1)) begin
        assert (u_regs.u_queue.u_ram.g_file.u_macro.rdata_out == watch_data);
      end else if (watch_staged) begin
        assert (u_regs.u_queue.staged[watch_beat] == watch_data);
      end else begin
        assert (u_regs.u_queue.u_ram.g_file.u_macro.mem[{watch_record[SLOT_W-1:0], watch_beat}]
            == watch_data);
      end
    end
  end
`endif
