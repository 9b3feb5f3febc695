// Fix queue property

module lv_prop_queue
  import lv_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic fixes_valid,
    input logic fixes_ready,
    input fix_t fixes_data,

    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned BEAT_W = $clog2(FIX_BEATS);
  localparam int unsigned WRITE_CYCLES = FIX_BEATS - 1;
  localparam int unsigned SINCE_W = $clog2(FIX_BEATS + 1);

  typedef logic [FIX_BEATS-1:0][63:0] beats_t;

  // Lay out a record as the interface specification gives it
  function automatic beats_t record_beats(input fix_t fix, input logic [SEQ_W-1:0] seq);
    beats_t beats;
    beats[0] = {seq, fix.mask, 1'b0, fix.ref_ch, fix.bank, fix.code, fix.count, fix.status};
    beats[1] = 64'(fix.t_ref);
    beats[2] = {fix.y, fix.x};
    beats[3] = {fix.range, fix.z};
    for (int pair = 0; pair < MAX_CH / 2; pair++) begin
      beats[4+pair] = {fix.dt[2*pair+1], fix.dt[2*pair]};
    end
    return beats;
  endfunction

  // Keep every accepted record until its last beat leaves
  beats_t expected[DEPTH];
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [SLOT_W:0] held;
  logic [SEQ_W-1:0] sequence_number;
  logic [BEAT_W-1:0] beat;
  logic [SINCE_W-1:0] since_accept;
  logic fix_accept;
  logic beat_leaves;
  logic record_done;

  assign fix_accept  = fixes_valid && fixes_ready;
  assign beat_leaves = m_axis_tvalid && m_axis_tready;
  assign record_done = beat_leaves && beat == BEAT_W'(FIX_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      held <= '0;
      sequence_number <= '0;
      beat <= '0;
      since_accept <= SINCE_W'(FIX_BEATS);
    end else begin
      if (fix_accept) begin
        tail <= tail + 1'b1;
        sequence_number <= sequence_number + 1'b1;
      end
      if (record_done) head <= head + 1'b1;
      held <= held + (SLOT_W + 1)'(fix_accept) - (SLOT_W + 1)'(record_done);
      if (beat_leaves) beat <= beat + 1'b1;
      if (fix_accept) since_accept <= '0;
      else if (since_accept != SINCE_W'(FIX_BEATS)) since_accept <= since_accept + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fix_accept) expected[tail] <= record_beats(fixes_data, sequence_number);
  end

  // Records leave whole, in order, once each
  a_queue_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) held <= (SLOT_W + 1)'(FIX_DEPTH))
  else $error("fix queue holds more than %0d records", FIX_DEPTH);

  a_queue_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n) beat_leaves |-> held != '0)
  else $error("record beat with no accepted record behind it");

  a_queue_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves && held != '0 |-> m_axis_tdata == expected[head][beat])
  else $error("record beat differs from the accepted record");

  a_queue_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves |-> m_axis_tlast == (beat == BEAT_W'(FIX_BEATS - 1)))
  else $error("tlast on the wrong beat");

  // Refuse a record only when full or while the previous one is written
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fixes_ready |-> held == (SLOT_W + 1)'(FIX_DEPTH) || since_accept < SINCE_W'(WRITE_CYCLES))
  else $error("fix queue refused a record with room for it");

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      held == (SLOT_W + 1)'(FIX_DEPTH) && fixes_valid && !m_axis_tready);

endmodule
