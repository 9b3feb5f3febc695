// Engine operation trace

module lv_tb_trace (
    input logic clk,
    input logic rst_n,

    input lv_pkg::fpe_main_t                         main_op,
    input lv_pkg::fpe_long_t                         long_op,
    input logic              [                 31:0] ext_data,
    input logic              [lv_pkg::FPE_PREDS-1:0] preds,

    input logic                          main_we,
    input logic [lv_pkg::FPE_ADDR_W-1:0] main_waddr,
    input logic [                  31:0] main_wdata,
    input logic                          long_we,
    input logic [lv_pkg::FPE_ADDR_W-1:0] long_waddr,
    input logic [                  31:0] long_wdata
);

  import lv_pkg::*;

  int fd;
  logic [31:0] shadow[FPE_REGS];
  logic [FPE_PREDS-1:0] last_preds;
  logic preds_logged;

  // Open the trace beside the other outputs of the case
  initial begin
    string case_dir;
    fd = 0;
    if ($value$plusargs("case=%s", case_dir)) begin
      fd = $fopen({case_dir, "/trace.txt"}, "w");
      if (fd == 0) $fatal(1, "trace: cannot write %s/trace.txt", case_dir);
    end
  end

  final if (fd != 0) $fclose(fd);

  // Log issues with the operands read from the shadow registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preds_logged <= 1'b0;
    end else if (fd != 0) begin
      // Mark the first cycle after each reset, where a segment of the trace starts
      if (!preds_logged) $fdisplay(fd, "R %0d", lv_tb.cycle);
      if (lv_tb.u_dut.jobs.valid && lv_tb.u_dut.jobs.ready) begin
        $fdisplay(fd, "J %0d %0d %0d", lv_tb.cycle, lv_tb.u_dut.jobs.data.code,
                  lv_tb.u_dut.jobs.data.flags.aborted);
      end
      if (main_op.op != FOP_NOP) begin
        $fdisplay(fd, "M %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %08h %08h %08h %08h %02h",
                  lv_tb.cycle, main_op.op, main_op.neg_a, main_op.neg_c, main_op.dst,
                  main_op.src_a, main_op.src_b, main_op.src_c, main_op.cmp, main_op.sticky,
                  main_op.pred, main_op.scale, shadow[main_op.src_a], shadow[main_op.src_b],
                  shadow[main_op.src_c], ext_data, preds);
      end
      if (long_op.op != FLONG_NOP) begin
        $fdisplay(fd, "L %0d %0d %0d %0d %0d %08h %08h", lv_tb.cycle, long_op.op, long_op.dst,
                  long_op.src_a, long_op.src_b, shadow[long_op.src_a], shadow[long_op.src_b]);
      end
      if (main_we) $fdisplay(fd, "W %0d %0d %08h", lv_tb.cycle, main_waddr, main_wdata);
      if (long_we) $fdisplay(fd, "V %0d %0d %08h", lv_tb.cycle, long_waddr, long_wdata);
      if (!preds_logged || preds != last_preds) $fdisplay(fd, "P %0d %02h", lv_tb.cycle, preds);
      preds_logged <= 1'b1;
      last_preds   <= preds;
    end
  end

  // Keep the shadow registers from the write-backs, visible from the next cycle
  always_ff @(posedge clk) begin
    if (main_we) shadow[main_waddr] <= main_wdata;
    if (long_we) shadow[long_waddr] <= long_wdata;
  end

endmodule

bind lv_fpe lv_tb_trace u_tb_trace (
    .clk       (clk),
    .rst_n     (rst_n),
    .main_op   (port.main_op),
    .long_op   (port.long_op),
    .ext_data  (port.ext_data),
    .preds     (port.preds),
    .main_we   (main_we),
    .main_waddr(main_waddr),
    .main_wdata(main_wdata),
    .long_we   (long_we),
    .long_waddr(long_waddr),
    .long_wdata(long_wdata)
);
