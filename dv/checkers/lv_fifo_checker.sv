// FIFO checker

module lv_fifo_checker #(
    parameter int unsigned DEPTH = 2,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [LEVEL_W-1:0] level
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Bound the level
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH))
  else $error("fifo level %0d past depth %0d", level, DEPTH);

  // Count every push and pop
  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> level == $past(level) + LEVEL_W'($past(push)) - LEVEL_W'($past(pop)))
  else $error("fifo level lost a push or pop");

  // Refuse when full, offer when not empty
  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (level < LEVEL_W'(DEPTH)))
  else $error("fifo ready disagrees with level");

  a_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level != '0))
  else $error("fifo valid disagrees with level");

endmodule
