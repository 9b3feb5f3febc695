// CORDIC checker

module lv_cordic_checker #(
    parameter int unsigned LATENCY = 21
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic out_valid,
    input lv_pkg::turn_t out_phase
);

  // Results leave exactly one pipeline latency after their inputs
  a_result_follows :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid)
  else $error("input gave no result %0d cycles later", LATENCY);

  a_result_owned :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY))
  else $error("result with no input %0d cycles earlier", LATENCY);

  // Known outputs
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("CORDIC valid unknown");

  a_phase_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_phase))
  else $error("CORDIC phase unknown while valid");

  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid)
  else $error("CORDIC result right after reset");

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid ##1 out_valid);

  // Cover a result in every quadrant
  c_quadrant_first :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_phase[$bits(out_phase)-1-:2] == 2'd0);

  c_quadrant_second :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_phase[$bits(out_phase)-1-:2] == 2'd1);

  c_quadrant_third :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_phase[$bits(out_phase)-1-:2] == 2'd2);

  c_quadrant_fourth :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && out_phase[$bits(out_phase)-1-:2] == 2'd3);

endmodule
