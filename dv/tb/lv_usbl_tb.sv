// Levee-USBL testbench top

`timescale 1ns / 1ps

module lv_usbl_tb;

  // The shared digitizer, APB host, sink, queue and trace monitors reach the clock count, the
  // interrupt, the monitor and the block through the scope lv_tb, so the bench takes that name.
  lv_usbl_tb_bench lv_tb ();

endmodule
