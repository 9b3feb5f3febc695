// Valid/ready link checker

module lv_stream_checker #(
    parameter type payload_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input payload_t data
);

  // Hold an offer until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid || !rst_n)
  else $error("link dropped valid before ready");

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data) || !rst_n)
  else $error("link changed data before ready");

  // Leave reset idle
  a_idle_after_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> !valid)
  else $error("link valid in the first cycle after reset");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid) && !$isunknown(ready))
  else $error("link handshake unknown");

endmodule
