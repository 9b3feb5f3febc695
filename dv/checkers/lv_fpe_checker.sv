// Floating-point engine assertions

module lv_fpe_checker (
    input logic clk,
    input logic rst_n,

    input lv_pkg::fpe_main_t                         main_op,
    input lv_pkg::fpe_long_t                         long_op,
    input logic              [lv_pkg::FPE_PREDS-1:0] preds,

    input logic                          main_we,
    input logic [lv_pkg::FPE_ADDR_W-1:0] main_waddr,
    input logic                          long_we,
    input logic [lv_pkg::FPE_ADDR_W-1:0] long_waddr,

    input logic div_busy,
    input logic div_done,
    input logic sqrt_busy,
    input logic sqrt_done
);

  import lv_pkg::*;

  localparam int unsigned MAIN_WRITE = FPE_MAIN_LATENCY - 1;
  localparam int unsigned LONG_WRITE = FPE_LONG_LATENCY - 1;

  logic main_writes;
  logic div_issue;
  logic sqrt_issue;

  always_comb begin
    unique case (main_op.op)
      FOP_FMA, FOP_ADD, FOP_MUL, FOP_CVT, FOP_LDX, FOP_SEL, FOP_ABS, FOP_NEG, FOP_CPYS, FOP_MOV:
      main_writes = 1'b1;
      default: main_writes = 1'b0;
    endcase
  end

  assign div_issue  = long_op.op == FLONG_DIV;
  assign sqrt_issue = long_op.op == FLONG_SQRT;

  // Issue words are known out of reset
  issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({main_op, long_op}));

  // Write ports
  one_write_per_register :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_we && long_we |-> main_waddr != long_waddr);

  one_long_result :
  assert property (@(posedge clk) disable iff (!rst_n) !(div_done && sqrt_done));

  // Long units accept work only when idle
  div_idle_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) div_issue |-> !div_busy);

  sqrt_idle_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) sqrt_issue |-> !sqrt_busy);

  // Fixed latencies
  main_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      main_writes |-> ##MAIN_WRITE main_we && main_waddr == $past(
      main_op.dst, MAIN_WRITE
  ));

  main_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) main_we |-> $past(main_writes, MAIN_WRITE));

  div_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      div_issue && !div_busy |-> ##LONG_WRITE div_done && long_we
      && long_waddr == $past(
      long_op.dst, LONG_WRITE
  ));

  sqrt_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrt_issue && !sqrt_busy |-> ##LONG_WRITE sqrt_done && long_we
      && long_waddr == $past(
      long_op.dst, LONG_WRITE
  ));

  long_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) long_we |-> $past(
      (div_issue && !div_busy) || (sqrt_issue && !sqrt_busy), LONG_WRITE
  ));

  // Predicates change only at the write stage of a compare
  pred_write_source :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      preds
  ) |-> $past(
      main_op.op == FOP_CMP, FPE_MAIN_LATENCY
  ));

endmodule
