// Detector window property

module lv_prop_window
  import lv_pkg::*;
  import lv_detect_pkg::*;
#(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    localparam int unsigned N_DET = N_CH * N_CODES,
    localparam int unsigned DET_W = $clog2(N_DET)
) (
    input logic clk,
    input logic rst_n,

    input logic                                       state_write,
    input logic                                       push_arrival,
    input logic       [    DET_W-1:0]                 write_det,
    input det_state_t                                 written_state,
    input logic       [   CODE_W-1:0]                 arrival_code,
    input logic       [     CH_W-1:0]                 arrival_ch,
    input logic       [    N_DET-1:0]                 det_valid,
    input logic       [MAX_CODES-1:0][CODE_LEN_W-1:0] code_len,
    input logic       [  W_DET_W-1:0]                 w_det
);

  // Window length N_w = 4L + W_DET of the written detector, at least one update
  logic [CODE_W-1:0] write_code;
  logic [HOLDOFF_W-1:0] window_len;
  logic [HOLDOFF_W-1:0] window_bound;

  assign write_code   = CODE_W'(int'(write_det) / N_CH);
  assign window_len   = (HOLDOFF_W'(code_len[write_code]) << 2) + HOLDOFF_W'(w_det);
  assign window_bound = (window_len == '0) ? HOLDOFF_W'(1) : window_len;

  // Follow every detector through its written states
  logic opens;
  logic continues;
  logic [N_DET-1:0] window_open;
  logic [N_DET-1:0] emitted;
  logic [N_DET-1:0] push_pending;
  logic [HOLDOFF_W-1:0] updates[N_DET];

  assign opens = state_write && written_state.mode == MODE_WINDOW
      && written_state.count == HOLDOFF_W'(1);
  assign continues = state_write && written_state.mode == MODE_WINDOW && !opens;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= '0;
      emitted <= '0;
      push_pending <= '0;
      for (int det = 0; det < N_DET; det++) updates[det] <= '0;
    end else begin
      for (int det = 0; det < N_DET; det++) begin
        if (!det_valid[det] && !(state_write && int'(write_det) == det)) begin
          window_open[det]  <= 1'b0;
          push_pending[det] <= 1'b0;
        end
      end
      if (push_arrival) begin
        emitted[write_det] <= 1'b1;
        push_pending[write_det] <= 1'b1;
      end
      if (state_write) begin
        push_pending[write_det] <= 1'b0;
        window_open[write_det]  <= written_state.mode == MODE_WINDOW;
        if (opens) begin
          emitted[write_det] <= 1'b0;
          updates[write_det] <= HOLDOFF_W'(1);
        end else if (continues) begin
          updates[write_det] <= updates[write_det] + 1'b1;
        end
      end
    end
  end

  // One arrival per window, sent by the update that closes it
  a_window_arrival_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_arrival |-> window_open[write_det] && !emitted[write_det])
  else $error("arrival outside a window or a second one in it");

  a_window_arrival_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_arrival |-> int'(arrival_code) * N_CH + int'(arrival_ch) == int'(write_det))
  else $error("arrival names another code or channel than its detector");

  a_window_arrival_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_write && push_pending[write_det] |-> written_state.mode != MODE_WINDOW)
  else $error("window stayed open after its arrival");

  // Every window closes within N_w updates
  a_window_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      continues |-> window_open[write_det] && written_state.count == updates[write_det] + 1'b1)
  else $error("window skipped or repeated an update");

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      continues |-> written_state.count <= window_bound)
  else $error("window open past 4L + W_DET updates");

  c_window_arrival :
  cover property (@(posedge clk) disable iff (!rst_n) push_arrival);

endmodule
