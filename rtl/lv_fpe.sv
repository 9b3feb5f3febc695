// Binary32 floating-point engine

module lv_fpe (
    input logic clk,
    input logic rst_n,

    lv_fpe_if.fpe port
);

  import lv_pkg::*;

  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam logic [31:0] NEG_ZERO = 32'h8000_0000;
  localparam int unsigned MAIN_STAGES = FPE_MAIN_LATENCY - 1;

  fpe_main_t main_op;
  fpe_long_t long_op;

  assign main_op = port.main_op;
  assign long_op = port.long_op;

  // Register file
  logic [31:0] regs[FPE_REGS];
  logic main_we;
  logic [FPE_ADDR_W-1:0] main_waddr;
  logic [31:0] main_wdata;
  logic long_we;
  logic [FPE_ADDR_W-1:0] long_waddr;
  logic [31:0] long_wdata;

  // The long port is written last, so it wins a collision that the checker
  // reports as a schedule error.
  always_ff @(posedge clk) begin
    if (main_we) regs[main_waddr] <= main_wdata;
    if (long_we) regs[long_waddr] <= long_wdata;
  end

  always_ff @(posedge clk) begin
    port.rd_data <= regs[port.rd_addr];
  end

  // Read operands at issue
  logic [31:0] main_a;
  logic [31:0] main_b;
  logic [31:0] main_c;
  logic [31:0] long_a;
  logic [31:0] long_b;

  assign main_a = regs[main_op.src_a];
  assign main_b = regs[main_op.src_b];
  assign main_c = regs[main_op.src_c];
  assign long_a = regs[long_op.src_a];
  assign long_b = regs[long_op.src_b];

  // Choose FMA operands
  logic [31:0] a_prime;
  logic [31:0] b_prime;
  logic [31:0] c_prime;
  logic [31:0] fma_a;
  logic [31:0] fma_b;
  logic [31:0] fma_c;

  assign a_prime = {main_a[31] ^ main_op.neg_a, main_a[30:0]};
  assign b_prime = {main_b[31] ^ main_op.neg_c, main_b[30:0]};
  assign c_prime = {main_c[31] ^ main_op.neg_c, main_c[30:0]};
  assign fma_a   = a_prime;

  always_comb begin
    unique case (main_op.op)
      FOP_ADD: begin
        fma_b = ONE;
        fma_c = b_prime;
      end
      FOP_MUL: begin
        fma_b = main_b;
        fma_c = NEG_ZERO;
      end
      default: begin
        fma_b = main_b;
        fma_c = c_prime;
      end
    endcase
  end

  // Predicates
  logic [FPE_PREDS-1:0] preds;
  logic pred_set;

  assign pred_set   = preds[main_op.pred];
  assign port.preds = preds;

  // Main pipeline
  logic [31:0] fma_result;
  logic [31:0] misc_result;
  logic cmp_result;

  lv_fpe_fma u_fma (
      .clk   (clk),
      .a     (fma_a),
      .b     (fma_b),
      .c     (fma_c),
      .result(fma_result)
  );

  lv_fpe_misc u_misc (
      .clk       (clk),
      .op        (main_op.op),
      .cmp       (main_op.cmp),
      .scale     (main_op.scale),
      .pred_set  (pred_set),
      .a         (main_a),
      .b         (main_b),
      .ext       (port.ext_data),
      .result    (misc_result),
      .cmp_result(cmp_result)
  );

  typedef struct packed {
    logic write_reg;
    logic write_pred;
    logic use_fma;
    logic sticky;
    logic [FPE_ADDR_W-1:0] dst;
    logic [FPE_PRED_W-1:0] pred;
  } main_ctrl_t;

  main_ctrl_t issue_ctrl;
  main_ctrl_t ctrl_pipe  [MAIN_STAGES];

  always_comb begin
    issue_ctrl = '0;
    issue_ctrl.dst = main_op.dst;
    issue_ctrl.pred = main_op.pred;
    issue_ctrl.sticky = main_op.sticky;
    unique case (main_op.op)
      FOP_FMA, FOP_ADD, FOP_MUL: begin
        issue_ctrl.write_reg = 1'b1;
        issue_ctrl.use_fma   = 1'b1;
      end
      FOP_CVT, FOP_LDX, FOP_SEL, FOP_ABS, FOP_NEG, FOP_CPYS, FOP_MOV: begin
        issue_ctrl.write_reg = 1'b1;
      end
      FOP_CMP: begin
        issue_ctrl.write_pred = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < MAIN_STAGES; stage++) begin
        ctrl_pipe[stage] <= '0;
      end
    end else begin
      ctrl_pipe[0] <= issue_ctrl;
      for (int stage = 1; stage < MAIN_STAGES; stage++) begin
        ctrl_pipe[stage] <= ctrl_pipe[stage-1];
      end
    end
  end

  main_ctrl_t write_ctrl;

  assign write_ctrl = ctrl_pipe[MAIN_STAGES-1];
  assign main_we = write_ctrl.write_reg;
  assign main_waddr = write_ctrl.dst;
  assign main_wdata = write_ctrl.use_fma ? fma_result : misc_result;

  // Write a predicate, ORed into its current value when sticky
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preds <= '0;
    end else if (write_ctrl.write_pred) begin
      preds[write_ctrl.pred] <= cmp_result || (write_ctrl.sticky && preds[write_ctrl.pred]);
    end
  end

  // Divide and square root units
  logic div_start;
  logic div_busy;
  logic div_done;
  logic [31:0] div_result;
  logic sqrt_start;
  logic sqrt_busy;
  logic sqrt_done;
  logic [31:0] sqrt_result;
  logic [FPE_ADDR_W-1:0] div_dst;
  logic [FPE_ADDR_W-1:0] sqrt_dst;

  // A long operation issued to a busy unit is dropped
  assign div_start  = long_op.op == FLONG_DIV && !div_busy;
  assign sqrt_start = long_op.op == FLONG_SQRT && !sqrt_busy;

  lv_fpe_div u_div (
      .clk   (clk),
      .rst_n (rst_n),
      .start (div_start),
      .a     (long_a),
      .b     (long_b),
      .busy  (div_busy),
      .done  (div_done),
      .result(div_result)
  );

  lv_fpe_sqrt u_sqrt (
      .clk   (clk),
      .rst_n (rst_n),
      .start (sqrt_start),
      .a     (long_a),
      .busy  (sqrt_busy),
      .done  (sqrt_done),
      .result(sqrt_result)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_dst  <= '0;
      sqrt_dst <= '0;
    end else begin
      if (div_start) div_dst <= long_op.dst;
      if (sqrt_start) sqrt_dst <= long_op.dst;
    end
  end

  // Both units have the same latency and issue on one port, so they never
  // finish in the same cycle.
  assign long_we = div_done || sqrt_done;
  assign long_waddr = div_done ? div_dst : sqrt_dst;
  assign long_wdata = div_done ? div_result : sqrt_result;

endmodule
