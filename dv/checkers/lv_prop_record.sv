// Direction record queue property

module lv_prop_record
  import lv_pkg::*;
  import lv_usbl_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned LEAD_MIN = 12
) (
    input logic   clk,
    input logic   rst_n,
    input cycle_t cycle,

    input logic      fixes_valid,
    input logic      fixes_ready,
    input usbl_fix_t fixes_data,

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
  typedef logic signed [CYCLE_W-1:0] lag_t;

  // Lay out a record as the interface specification gives it
  function automatic beats_t direction_beats(input usbl_fix_t fix, input logic [SEQ_W-1:0] seq);
    beats_t beats;
    beats[0] = {seq, fix.mask, fix.planar, fix.ref_ch, fix.bank, fix.code, fix.count, fix.status};
    beats[1] = 64'(fix.t_ref);
    beats[2] = {fix.uy, fix.ux};
    beats[3] = {fix.rho, fix.uz};
    for (int pair = 0; pair < MAX_CH / 2; pair++) begin
      beats[4+pair] = {fix.fine[2*pair+1], fix.fine[2*pair]};
    end
    return beats;
  endfunction

  // Keep every record taken, its release cycle and its lead, until it leaves
  beats_t expected[DEPTH];
  cycle_t release_at[DEPTH];
  logic on_time[DEPTH];
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [SLOT_W:0] held;
  logic [SEQ_W-1:0] sequence_number;
  logic [BEAT_W-1:0] beat;
  logic [SINCE_W-1:0] since_accept;
  logic fix_accept;
  logic beat_leaves;
  logic record_done;
  logic head_first;
  logic head_due;

  assign fix_accept = fixes_valid && fixes_ready;
  assign beat_leaves = m_axis_tvalid && m_axis_tready;
  assign record_done = beat_leaves && beat == BEAT_W'(FIX_BEATS - 1);
  assign head_first = held != '0 && beat == '0;
  assign head_due = lag_t'(cycle - release_at[head]) >= 0;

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
    if (fix_accept) begin
      expected[tail] <= direction_beats(fixes_data, sequence_number);
      release_at[tail] <= fixes_data.release_cycle;
      on_time[tail] <= lag_t'(fixes_data.release_cycle - cycle) >= lag_t'(LEAD_MIN);
    end
  end

  // Records leave whole, in order, once each
  a_record_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) held <= (SLOT_W + 1)'(FIX_DEPTH))
  else $error("record queue holds more than %0d records", FIX_DEPTH);

  a_record_owned :
  assert property (@(posedge clk) disable iff (!rst_n) beat_leaves |-> held != '0)
  else $error("direction record beat with no record behind it");

  a_record_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves && held != '0 |-> m_axis_tdata == expected[head][beat])
  else $error("direction record beat differs from the record taken");

  a_record_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves |-> m_axis_tlast == (beat == BEAT_W'(FIX_BEATS - 1)))
  else $error("tlast on the wrong beat");

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fixes_ready |-> held == (SLOT_W + 1)'(FIX_DEPTH) || since_accept < SINCE_W'(WRITE_CYCLES))
  else $error("record queue refused a record with room for it");

  // The first beat leaves at its release cycle, or once the one before has left
  a_record_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && head_first |-> head_due)
  else $error("direction record offered before its release cycle");

  a_record_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_first && on_time[head] && head_due |-> m_axis_tvalid)
  else $error("direction record not offered at its release cycle");

  c_record_at_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && head_first && cycle == release_at[head]);

  c_record_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      held == (SLOT_W + 1)'(FIX_DEPTH) && fixes_valid && !m_axis_tready);

  c_record_late :
  cover property (@(posedge clk) disable iff (!rst_n) fix_accept && fixes_data.status[UST_LATE]);

endmodule
