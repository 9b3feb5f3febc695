// Record queue and record stream

module lv_regs_queue
  import lv_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(FIX_DEPTH + 1),
    localparam int unsigned BEAT_DATA_W = 64
) (
    input logic   clk,
    input logic   rst_n,
    input cycle_t cycle,

    // Records laid out as beats
    input  logic                                    in_valid,
    output logic                                    in_ready,
    // The queue writes the sequence number into the first beat, over the bits given there.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [FIX_BEATS-1:0][BEAT_DATA_W-1:0] in_beats,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cycle_t                                  in_release,
    input  logic                                    in_late,

    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic        m_axis_tlast,

    output logic [COUNT_W-1:0] records,
    output logic [COUNT_W-1:0] released,
    output logic               record_written,
    output logic               record_late
);

  localparam int unsigned BEAT_W = $clog2(FIX_BEATS);
  localparam int unsigned SLOT_W = $clog2(FIX_DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned LEVEL_W = $clog2(PREFETCH + 1);
  localparam int unsigned SEQ_LSB = 32;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [BEAT_DATA_W-1:0] beat_t;
  typedef logic [FIX_BEATS-1:0][BEAT_DATA_W-1:0] record_t;

  typedef struct packed {
    logic  first;
    logic  last;
    beat_t data;
  } out_beat_t;

  // Number a record in its first beat
  function automatic record_t number_record(input record_t record, input logic [SEQ_W-1:0] seq);
    record_t numbered;
    numbered = record;
    numbered[0][SEQ_LSB+:SEQ_W] = seq;
    return numbered;
  endfunction

  // Pointers, one wrap bit above the slot
  ptr_t tail_ptr;
  ptr_t filled_ptr;
  ptr_t read_ptr;
  ptr_t release_ptr;
  ptr_t head_ptr;

  logic accept;
  logic queue_full;
  logic writing;
  logic write_last;
  logic [BEAT_W-1:0] write_beat;
  logic [SEQ_W-1:0] seq_number;
  record_t staged;
  cycle_t release_due[FIX_DEPTH];

  logic release_pending;
  cycle_t release_lag;
  logic release_step;

  logic read_issue;
  logic read_pending;
  logic [BEAT_W-1:0] read_beat;
  logic [READ_LATENCY-1:0] read_valid;
  logic [READ_LATENCY-1:0] read_first;
  logic [READ_LATENCY-1:0] read_last;
  logic [LEVEL_W-1:0] in_flight;
  beat_t ram_rdata;

  out_beat_t out_beat;
  logic out_valid;
  // Read by the bound checker only, because the read credits keep the buffer from overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic buffer_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_ready;
  logic [LEVEL_W-1:0] out_level;
  logic head_released;
  logic beat_leaves;

  // Accept a record when a slot is free and the writer can take it
  assign queue_full = (tail_ptr - head_ptr) == PTR_W'(FIX_DEPTH);
  assign write_last = write_beat == BEAT_W'(FIX_BEATS - 1);
  assign in_ready = !queue_full && (!writing || write_last);
  assign accept = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_ptr <= '0;
      filled_ptr <= '0;
      writing <= 1'b0;
      write_beat <= '0;
      seq_number <= '0;
    end else begin
      if (accept) begin
        tail_ptr   <= tail_ptr + 1'b1;
        seq_number <= seq_number + 1'b1;
      end

      if (writing) begin
        write_beat <= write_beat + 1'b1;
      end

      if (writing && write_last) begin
        filled_ptr <= filled_ptr + 1'b1;
      end

      if (accept) begin
        writing <= 1'b1;
      end else if (write_last) begin
        writing <= 1'b0;
      end
    end
  end

  // Stage the record and its release time
  // The stored time is one cycle early, so the release flag is a flop by the release cycle.
  always_ff @(posedge clk) begin
    if (accept) begin
      staged <= number_record(in_beats, seq_number);
      release_due[tail_ptr[SLOT_W-1:0]] <= in_release - 1'b1;
    end
  end

  assign record_written = accept;
  assign record_late = accept && in_late;

  // Release records in order as their time comes
  assign release_pending = release_ptr != tail_ptr;
  assign release_lag = cycle - release_due[release_ptr[SLOT_W-1:0]];
  assign release_step = release_pending && !release_lag[CYCLE_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_ptr <= '0;
    end else if (release_step) begin
      release_ptr <= release_ptr + 1'b1;
    end
  end

  // Queue memory
  lv_ram_1r1w #(
      .DEPTH(FIX_DEPTH * FIX_BEATS),
      .WIDTH(BEAT_DATA_W)
  ) u_ram (
      .clk(clk),
      .re(read_issue),
      .raddr({read_ptr[SLOT_W-1:0], read_beat}),
      .rdata(ram_rdata),
      .we(writing),
      .waddr({filled_ptr[SLOT_W-1:0], write_beat}),
      .wdata(staged[write_beat])
  );

  // Prefetch written beats while the buffer has room for them
  assign read_pending = read_ptr != filled_ptr;
  assign in_flight = LEVEL_W'(read_valid[0]) + LEVEL_W'(read_valid[1]);
  assign read_issue = read_pending && (out_level + in_flight) < LEVEL_W'(PREFETCH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr   <= '0;
      read_beat  <= '0;
      read_valid <= '0;
    end else begin
      if (read_issue) begin
        read_beat <= read_beat + 1'b1;
      end

      if (read_issue && read_beat == BEAT_W'(FIX_BEATS - 1)) begin
        read_ptr <= read_ptr + 1'b1;
      end

      read_valid <= {read_valid[0], read_issue};
    end
  end

  always_ff @(posedge clk) begin
    read_first <= {read_first[0], read_beat == '0};
    read_last  <= {read_last[0], read_beat == BEAT_W'(FIX_BEATS - 1)};
  end

  // Beat buffer in front of the port
  lv_fifo #(
      .payload_t(out_beat_t),
      .DEPTH(PREFETCH)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_valid[1]),
      .in_ready(buffer_room),
      .in_data({read_first[1], read_last[1], ram_rdata}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_beat),
      .level(out_level)
  );

  // Hold the first beat of a record until its release
  assign head_released = release_ptr != head_ptr;
  assign out_ready = m_axis_tready && (!out_beat.first || head_released);
  assign beat_leaves = out_valid && out_ready;

  assign m_axis_tvalid = rst_n && out_valid && (!out_beat.first || head_released);
  assign m_axis_tdata = out_beat.data;
  assign m_axis_tlast = out_valid && out_beat.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
    end else if (beat_leaves && out_beat.last) begin
      head_ptr <= head_ptr + 1'b1;
    end
  end

  // Occupancy
  assign records  = COUNT_W'(tail_ptr - head_ptr);
  assign released = COUNT_W'(release_ptr - head_ptr);

endmodule
