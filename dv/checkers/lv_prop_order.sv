// Frame order property

module lv_prop_order
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic   s_axis_tvalid,
    input logic   s_axis_tready,
    input index_t frame_index,
    input logic   run,

    input logic       corr_valid,
    input logic       corr_ready,
    input corr_beat_t corr_data
);

  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned CODE_IDX_W = (N_CODES > 1) ? $clog2(N_CODES) : 1;

  // Judge frames against the last kept index
  logic   frame_accept;
  index_t index_step;
  logic   has_last;
  index_t last_index;
  logic   stale;
  logic   kept;
  logic   produces;

  assign frame_accept = s_axis_tvalid && s_axis_tready;
  assign index_step = frame_index - last_index;
  assign stale = has_last && (index_step[INDEX_W-1] || index_step == '0);
  assign kept = frame_accept && run && !stale;
  assign produces = {1'b0, frame_index[CH_W-1:0]} < (CH_W + 1)'(N_CH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_last   <= 1'b0;
      last_index <= '0;
    end else if (kept) begin
      has_last   <= 1'b1;
      last_index <= frame_index;
    end
  end

  // Queue the channel-samples due at the correlator output
  index_t expected[DEPTH];
  logic [SLOT_W-1:0] head;
  logic [SLOT_W-1:0] tail;
  logic [SLOT_W:0] pending;
  logic [CODE_IDX_W-1:0] next_code;
  logic beat_leaves;
  logic sample_done;
  logic sample_due;

  assign beat_leaves = corr_valid && corr_ready;
  assign sample_done = beat_leaves && int'(next_code) == N_CODES - 1;
  assign sample_due  = kept && produces;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      pending <= '0;
      next_code <= '0;
    end else begin
      if (sample_due) tail <= tail + 1'b1;
      if (sample_done) head <= head + 1'b1;
      pending <= pending + (SLOT_W + 1)'(sample_due) - (SLOT_W + 1)'(sample_done);
      if (beat_leaves) next_code <= sample_done ? '0 : next_code + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_due) expected[tail] <= frame_index;
  end

  // Every beat belongs to the oldest channel-sample, codes in order
  a_order_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= (SLOT_W + 1)'(DEPTH))
  else $error("more channel-samples in flight than the property tracks");

  a_order_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat_leaves |-> pending != '0)
  else $error("correlator beat with no accepted frame behind it");

  a_order_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves && pending != '0 |-> corr_data.index == expected[head])
  else $error("correlator beat out of frame order");

  a_order_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves && pending != '0 |-> corr_data.ch == expected[head][CH_W-1:0])
  else $error("correlator beat on the wrong channel for its frame");

  a_order_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_leaves |-> corr_data.code == CODE_W'(next_code)
      && corr_data.last == (int'(next_code) == N_CODES - 1))
  else $error("correlator beat out of code order");

  c_order_sample :
  cover property (@(posedge clk) disable iff (!rst_n) sample_done && pending > (SLOT_W + 1)'(1));

endmodule
