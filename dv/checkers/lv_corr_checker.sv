// Correlator checker

module lv_corr_checker
  import lv_pkg::*;
#(
    parameter int unsigned N_CODES = 8,
    parameter int unsigned TAP_W   = 11
) (
    input logic clk,
    input logic rst_n,

    input logic bb_valid,
    input logic bb_ready,
    input bb_beat_t bb_data,
    input logic out_valid,
    input logic out_ready,
    input corr_beat_t out_data,

    input logic [1:0] fifo_level,
    input logic load,
    input logic writing,
    input logic reading,
    input logic last_read,
    input logic [TAP_W-1:0] last_tap_q,
    input logic [1:0] inflight,
    input logic room,
    input logic fifo_valid,
    input logic done,
    input logic capture
);

  localparam int unsigned COUNT_W = TAP_W + 2;

  logic [CODE_W-1:0] beat_code;
  logic [CH_W-1:0] group_ch;
  index_t group_index;
  logic [COUNT_W-1:0] read_count;
  logic [COUNT_W-1:0] load_age;
  bb_beat_t bb_data_prev;
  corr_beat_t out_data_prev;
  logic in_stable;
  logic out_stable;

  // Compare each offer with the one a cycle earlier
  // A reset in the following cycle may withdraw an offer, so the hold properties allow it.
  always_ff @(posedge clk) begin
    bb_data_prev  <= bb_data;
    out_data_prev <= out_data;
  end

  assign in_stable  = bb_data == bb_data_prev;
  assign out_stable = out_data == out_data_prev;

  // Track the beat within a channel-sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_code <= '0;
    end else if (out_valid && out_ready) begin
      beat_code <= out_data.last ? '0 : beat_code + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && out_ready && beat_code == '0) begin
      group_ch <= out_data.ch;
      group_index <= out_data.index;
    end
  end

  // Count reads and cycles of the channel-sample being read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_count <= '0;
      load_age   <= '0;
    end else begin
      if (writing) read_count <= '0;
      else if (reading) read_count <= read_count + 1'b1;
      if (load) load_age <= '0;
      else if (load_age != '1) load_age <= load_age + 1'b1;
    end
  end

  // Links
  a_in_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) bb_valid && !bb_ready |=> bb_valid || !rst_n)
  else $error("baseband offer withdrawn before it was taken");

  a_in_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) bb_valid && !bb_ready |=> in_stable || !rst_n)
  else $error("baseband offer changed before it was taken");

  a_out_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid || !rst_n)
  else $error("correlator beat withdrawn before it was taken");

  a_out_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_stable || !rst_n)
  else $error("correlator beat changed before it was taken");

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !out_valid && !bb_ready)
  else $error("correlator link active in reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({bb_ready, out_valid}))
  else $error("correlator handshake unknown");

  a_out_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("correlator beat carries unknown bits");

  // Beats of one channel-sample
  a_code_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data.code == beat_code)
  else $error("correlator beat out of code order");

  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_data.last == (beat_code == CODE_W'(N_CODES - 1)))
  else $error("correlator last flag misplaced");

  a_same_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && beat_code != '0 |-> out_data.ch == group_ch && out_data.index == group_index)
  else $error("correlator beats of one channel-sample differ in channel or index");

  // Schedule
  a_one_sample :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !reading || last_read)
  else $error("correlator started a channel-sample while reading another");

  a_write_then_read :
  assert property (@(posedge clk) disable iff (!rst_n) writing |=> reading || !rst_n)
  else $error("correlator write not followed by reads");

  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_read |-> read_count == COUNT_W'(last_tap_q))
  else $error("correlator read count differs from T");

  a_sample_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_read |-> load_age <= COUNT_W'(last_tap_q) + COUNT_W'(4))
  else $error("correlator channel-sample took more than T + 4 cycles");

  a_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!reading && !writing || last_read) && fifo_valid && room |-> load)
  else $error("correlator idle with work and room");

  // Buffers
  a_fifo_level :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= 2'd2)
  else $error("correlator input buffer overfilled");

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 2'd2)
  else $error("more than two channel-samples in flight");

  a_capture_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) done && inflight == 2'd2 |-> capture)
  else $error("correlator results held while the next channel-sample reaches the lanes");

  a_capture_empty :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> !out_valid)
  else $error("correlator overwrote the output buffer");

endmodule
