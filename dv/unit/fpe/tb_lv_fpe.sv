// Floating-point engine testbench

// Vector records and check records are read field by field, so many of their
// bits are unused in any one task.
/* verilator lint_off UNUSEDSIGNAL */

module tb_lv_fpe;

  import lv_pkg::*;

  localparam int unsigned MAX_MAIN = 1 << 18;
  localparam int unsigned MAX_LONG = 1 << 16;
  localparam int unsigned MAIN_W = 192;
  localparam int unsigned LONG_W = 128;
  localparam logic [31:0] END_MARK = '1;

  // Frame of 16 cycles: three main vectors, one divide and one square root
  localparam int unsigned FRAME = 16;
  localparam int unsigned MAIN_PER_FRAME = 3;
  localparam int unsigned SET_REGS = 32;
  localparam int unsigned SETS = 4;
  localparam int unsigned SET_ROTATE = 17;
  localparam int unsigned EVENT_SLOTS = 32;
  localparam int unsigned PROGRESS_EVERY = 4096;

  // Result classes for the tallies
  localparam int unsigned CLASS_DIV = 16;
  localparam int unsigned CLASS_SQRT = 17;
  localparam int unsigned CLASS_RESET = 18;
  localparam int unsigned CLASS_LATENCY = 19;
  localparam int unsigned CLASSES = 20;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  lv_fpe_if fpe_bus (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_fpe u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .port (fpe_bus.fpe)
  );

  // Vectors
  logic [MAIN_W-1:0] main_vectors[MAX_MAIN];
  logic [LONG_W-1:0] div_vectors[MAX_LONG];
  logic [LONG_W-1:0] sqrt_vectors[MAX_LONG];
  int main_count;
  int div_count;
  int sqrt_count;

  typedef struct packed {
    logic [13:0] unused;
    logic [5:0] scale;
    logic [2:0] pred;
    logic sticky;
    logic [1:0] cmp;
    logic neg_c;
    logic neg_a;
    logic [3:0] op;
  } control_t;

  typedef struct packed {
    control_t control;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] ext;
    logic [31:0] expected;
  } main_vector_t;

  typedef struct packed {
    logic [31:0] op;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
  } long_vector_t;

  // Checks waiting for their cycle
  typedef struct packed {
    logic valid;
    logic [31:0] expected;
    int vector;
    logic [4:0] result_class;
    logic [FPE_ADDR_W-1:0] addr;
  } read_check_t;

  typedef struct packed {
    logic valid;
    logic [FPE_PRED_W-1:0] pred;
    logic sticky;
    logic value;
    int vector;
  } pred_check_t;

  read_check_t read_pending;
  pred_check_t pred_events[EVENT_SLOTS];
  logic [31:0] sel_expected[EVENT_SLOTS];
  logic [FPE_PREDS-1:0] pred_model;

  int passed[CLASSES];
  int failed[CLASSES];
  int pred_cycle_errors;
  int reported;
  longint cycle;

  // Map a logical register to a spread of physical ones
  function automatic logic [FPE_ADDR_W-1:0] phys(input int logical);
    return FPE_ADDR_W'(logical * 37 + 11);
  endfunction

  // Rotate the registers inside each set from one round of sets to the next,
  // so the whole register file is used
  function automatic logic [FPE_ADDR_W-1:0] set_reg(input int frame, input int offset);
    return phys((frame % SETS) * SET_REGS + (offset + SET_ROTATE * (frame / SETS)) % SET_REGS);
  endfunction

  function automatic main_vector_t main_vector(input int index);
    main_vector_t vector;
    if (index >= 0 && index < main_count) begin
      vector = main_vectors[index];
    end else begin
      vector = '0;
    end
    return vector;
  endfunction

  function automatic long_vector_t div_vector(input int index);
    return (index >= 0 && index < div_count) ? div_vectors[index] : '0;
  endfunction

  function automatic long_vector_t sqrt_vector(input int index);
    return (index >= 0 && index < sqrt_count) ? sqrt_vectors[index] : '0;
  endfunction

  function automatic string class_name(input int result_class);
    case (result_class)
      int'(FOP_FMA): return "fma";
      int'(FOP_ADD): return "add";
      int'(FOP_MUL): return "mul";
      int'(FOP_CVT): return "cvt";
      int'(FOP_LDX): return "ldx";
      int'(FOP_CMP): return "cmp";
      int'(FOP_SEL): return "sel";
      int'(FOP_ABS): return "abs";
      int'(FOP_NEG): return "neg";
      int'(FOP_CPYS): return "cpys";
      int'(FOP_MOV): return "mov";
      CLASS_DIV: return "div";
      CLASS_SQRT: return "sqrt";
      CLASS_RESET: return "reset";
      CLASS_LATENCY: return "timing";
      default: return "other";
    endcase
  endfunction

  // Registers of main vector slot k in the frame that issues it
  function automatic logic [FPE_ADDR_W-1:0] main_reg(input int frame, input int slot,
                                                     input int operand);
    return set_reg(frame, 4 * slot + operand);
  endfunction

  function automatic logic [FPE_ADDR_W-1:0] main_dst(input int frame, input int slot);
    int index;
    index = frame * MAIN_PER_FRAME + slot;
    // Every eighth vector writes over its own first operand
    return (index % 8 == 5) ? main_reg(frame, slot, 0) : main_reg(frame, slot, 3);
  endfunction

  function automatic fpe_main_t ldx(input logic [FPE_ADDR_W-1:0] dst);
    fpe_main_t word;
    word = '0;
    word.op = FOP_LDX;
    word.dst = dst;
    return word;
  endfunction

  task automatic record(input int result_class, input logic ok, input int vector,
                        input logic [31:0] got, input logic [31:0] expected);
    if (ok) begin
      passed[result_class]++;
    end else begin
      failed[result_class]++;
      if (reported < 40) begin
        reported++;
        $display("MISMATCH %s vector %0d: got %08x expected %08x", class_name(result_class),
                 vector, got, expected);
      end
    end
  endtask

  task automatic report_vector(input int result_class, input int vector);
    main_vector_t mv;
    long_vector_t lv;
    if (reported > 40) return;
    if (result_class == CLASS_DIV) begin
      lv = div_vector(vector);
      $display("  div a %08x b %08x", lv.a, lv.b);
    end else if (result_class == CLASS_SQRT) begin
      lv = sqrt_vector(vector);
      $display("  sqrt a %08x", lv.a);
    end else if (result_class < CLASS_DIV) begin
      mv = main_vector(vector);
      $display("  op %0d neg_a %0d neg_c %0d a %08x b %08x c %08x ext %08x scale %0d",
               mv.control.op, mv.control.neg_a, mv.control.neg_c, mv.a, mv.b, mv.c, mv.ext,
               mv.control.scale);
    end
  endtask

  // Compare results that became visible this cycle
  task automatic check_cycle();
    int slot;
    slot = int'(cycle % longint'(EVENT_SLOTS));

    if (read_pending.valid) begin
      record(int'(read_pending.result_class), fpe_bus.rd_data === read_pending.expected,
             read_pending.vector, fpe_bus.rd_data, read_pending.expected);
      if (fpe_bus.rd_data !== read_pending.expected) begin
        report_vector(int'(read_pending.result_class), read_pending.vector);
      end
      read_pending.valid = 1'b0;
    end

    if (pred_events[slot].valid) begin
      if (pred_events[slot].sticky) begin
        pred_model[pred_events[slot].pred] = pred_model[pred_events[slot].pred] | pred_events[slot].value;
      end else begin
        pred_model[pred_events[slot].pred] = pred_events[slot].value;
      end
      record(int'(FOP_CMP), fpe_bus.preds === pred_model, pred_events[slot].vector,
             32'(fpe_bus.preds), 32'(pred_model));
      if (fpe_bus.preds !== pred_model) report_vector(int'(FOP_CMP), pred_events[slot].vector);
      pred_events[slot].valid = 1'b0;
    end

    if (fpe_bus.preds !== pred_model) pred_cycle_errors++;
  endtask

  task automatic expect_read(input logic [FPE_ADDR_W-1:0] addr, input logic [31:0] expected,
                             input int vector, input int result_class);
    fpe_bus.rd_addr = addr;
    read_pending.valid = 1'b1;
    read_pending.addr = addr;
    read_pending.expected = expected;
    read_pending.vector = vector;
    read_pending.result_class = 5'(result_class);
  endtask

  // Issue main vector k of this frame
  task automatic issue_main(input int frame, input int slot);
    main_vector_t vector;
    fpe_main_t word;
    int index;
    index  = frame * MAIN_PER_FRAME + slot;
    vector = main_vector(index);
    word   = '0;
    if (frame >= 0 && index < main_count) begin
      word.op = fpe_op_e'(vector.control.op);
      word.neg_a = vector.control.neg_a;
      word.neg_c = vector.control.neg_c;
      word.cmp = fpe_cmp_e'(vector.control.cmp);
      word.sticky = vector.control.sticky;
      word.pred = vector.control.pred;
      word.scale = vector.control.scale;
      word.src_a = main_reg(frame, slot, 0);
      word.src_b = main_reg(frame, slot, 1);
      word.src_c = main_reg(frame, slot, 2);
      word.dst = main_dst(frame, slot);
      fpe_bus.ext_data = vector.ext;
      if (word.op == FOP_SEL) begin
        sel_expected[index%EVENT_SLOTS] = pred_model[word.pred] ? vector.a : vector.b;
      end
      if (word.op == FOP_CMP) begin
        pred_events[int'((cycle+longint'(FPE_MAIN_LATENCY))%longint'(EVENT_SLOTS))] = '{
            valid: 1'b1,
            pred: word.pred,
            sticky: word.sticky,
            value: vector.expected[0],
            vector: index
        };
      end
    end
    fpe_bus.main_op = word;
  endtask

  task automatic read_main(input int frame, input int slot);
    main_vector_t vector;
    int index;
    logic [31:0] expected;
    index  = frame * MAIN_PER_FRAME + slot;
    vector = main_vector(index);
    if (frame < 0 || index >= main_count || vector.control.op == 4'(FOP_CMP)) return;
    expected = (vector.control.op == 4'(FOP_SEL)) ? sel_expected[index%EVENT_SLOTS] : vector.expected;
    expect_read(main_dst(frame, slot), expected, index, int'(vector.control.op));
  endtask

  task automatic load_main(input int frame, input int slot, input int operand);
    main_vector_t vector;
    int index;
    index = frame * MAIN_PER_FRAME + slot;
    if (index >= main_count) return;
    vector = main_vector(index);
    fpe_bus.main_op = ldx(main_reg(frame, slot, operand));
    case (operand)
      0: fpe_bus.ext_data = vector.a;
      1: fpe_bus.ext_data = vector.b;
      default: fpe_bus.ext_data = vector.c;
    endcase
  endtask

  // Registers of the long vectors in the frame that issues them
  localparam int unsigned DIV_A = 12;
  localparam int unsigned DIV_B = 13;
  localparam int unsigned DIV_DST = 14;
  localparam int unsigned SQRT_A = 15;
  localparam int unsigned SQRT_DST = 16;

  task automatic load_long(input int frame, input int operand);
    int index;
    index = frame;
    case (operand)
      DIV_A:   if (index < div_count) fpe_bus.ext_data = div_vector(index).a;
      DIV_B:   if (index < div_count) fpe_bus.ext_data = div_vector(index).b;
      default: if (index < sqrt_count) fpe_bus.ext_data = sqrt_vector(index).a;
    endcase
    if ((operand == SQRT_A && index < sqrt_count) || (operand != SQRT_A && index < div_count)) begin
      fpe_bus.main_op = ldx(set_reg(frame, operand));
    end
  endtask

  // Drive one cycle of the frame schedule
  task automatic drive_frame_slot(input int frame, input int slot);
    fpe_long_t long_word;
    fpe_bus.main_op = '0;
    fpe_bus.long_op = '0;
    fpe_bus.ext_data = '0;
    fpe_bus.rd_addr = '0;
    long_word = '0;

    case (slot)
      0: issue_main(frame, 0);
      1: load_main(frame + 1, 0, 0);
      2: issue_main(frame, 1);
      3: load_main(frame + 1, 0, 1);
      4: issue_main(frame, 2);
      5: load_main(frame + 1, 1, 0);
      6: load_main(frame + 1, 1, 1);
      7: load_main(frame + 1, 2, 0);
      8: load_main(frame + 1, 2, 1);
      9: load_long(frame + 1, DIV_A);
      10: load_main(frame + 1, 0, 2);
      11: load_long(frame + 1, DIV_B);
      12: load_main(frame + 1, 1, 2);
      13: load_long(frame + 1, SQRT_A);
      14: load_main(frame + 1, 2, 2);
      default: ;
    endcase

    // Long issues, exactly six cycles after their last operand load
    if (slot == 1 && frame >= 0 && frame < div_count) begin
      long_word.op = FLONG_DIV;
      long_word.src_a = set_reg(frame, DIV_A);
      long_word.src_b = set_reg(frame, DIV_B);
      long_word.dst = set_reg(frame, DIV_DST);
    end
    if (slot == 3 && frame >= 0 && frame < sqrt_count) begin
      long_word.op = FLONG_SQRT;
      long_word.src_a = set_reg(frame, SQRT_A);
      long_word.dst = set_reg(frame, SQRT_DST);
    end
    fpe_bus.long_op = long_word;

    // Read-outs, each in the first cycle the result may be used
    case (slot)
      1: begin
        if (frame >= 1 && frame - 1 < div_count) begin
          expect_read(set_reg(frame - 1, DIV_DST), div_vector(frame - 1).expected, frame - 1,
                      CLASS_DIV);
        end
      end
      3: begin
        if (frame >= 1 && frame - 1 < sqrt_count) begin
          expect_read(set_reg(frame - 1, SQRT_DST), sqrt_vector(frame - 1).expected, frame - 1,
                      CLASS_SQRT);
        end
      end
      6: read_main(frame, 0);
      8: read_main(frame, 1);
      10: read_main(frame, 2);
      default: ;
    endcase
  endtask

  task automatic idle_inputs();
    fpe_bus.main_op  = '0;
    fpe_bus.long_op  = '0;
    fpe_bus.ext_data = '0;
    fpe_bus.rd_addr  = '0;
  endtask

  task automatic step_cycle();
    @(negedge clk);
    cycle++;
    check_cycle();
  endtask

  // Reset in mid-traffic, then use every unit in the first cycle after it
  localparam logic [31:0] MARK0 = 32'h1234_5678;
  localparam logic [31:0] MARK1 = 32'h0BAD_F00D;
  localparam logic [31:0] MARK2 = 32'h7654_3210;
  localparam logic [31:0] SIX = 32'h40C0_0000;
  localparam logic [31:0] THREE = 32'h4040_0000;
  localparam logic [31:0] TWO = 32'h4000_0000;
  localparam logic [31:0] SQRT_SIX = 32'h401C_C471;
  localparam logic [31:0] LOADED = 32'h4242_4242;

  task automatic reset_test();
    fpe_main_t word;
    fpe_long_t long_word;
    logic [31:0] marks[3];
    marks = '{MARK0, MARK1, MARK2};
    $display("reset test: reset with main, divide, square root and compare in flight");

    // Markers in r0..r2, operands in r5 and r6
    for (int index = 0; index < 3; index++) begin
      idle_inputs();
      fpe_bus.main_op  = ldx(FPE_ADDR_W'(index));
      fpe_bus.ext_data = marks[index];
      step_cycle();
    end
    idle_inputs();
    fpe_bus.main_op  = ldx(FPE_ADDR_W'(5));
    fpe_bus.ext_data = SIX;
    step_cycle();
    idle_inputs();
    fpe_bus.main_op  = ldx(FPE_ADDR_W'(6));
    fpe_bus.ext_data = THREE;
    step_cycle();
    repeat (FPE_MAIN_LATENCY) begin
      idle_inputs();
      step_cycle();
    end

    // Work that the reset must cancel
    word = '0;
    word.op = FOP_MUL;
    word.src_a = FPE_ADDR_W'(5);
    word.src_b = FPE_ADDR_W'(6);
    word.dst = FPE_ADDR_W'(0);
    long_word = '0;
    long_word.op = FLONG_DIV;
    long_word.src_a = FPE_ADDR_W'(5);
    long_word.src_b = FPE_ADDR_W'(6);
    long_word.dst = FPE_ADDR_W'(1);
    idle_inputs();
    fpe_bus.main_op = word;
    fpe_bus.long_op = long_word;
    step_cycle();
    word.op = FOP_CMP;
    word.cmp = FCMP_EQ;
    word.src_b = FPE_ADDR_W'(5);
    word.pred = 3'd5;
    long_word.op = FLONG_SQRT;
    long_word.dst = FPE_ADDR_W'(2);
    idle_inputs();
    fpe_bus.main_op = word;
    fpe_bus.long_op = long_word;
    step_cycle();
    idle_inputs();
    step_cycle();
    rst_n = 1'b0;
    pred_model = '0;
    repeat (2) begin
      idle_inputs();
      step_cycle();
    end
    rst_n = 1'b1;

    // First cycle after reset: load, divide and read at once
    idle_inputs();
    fpe_bus.main_op = ldx(FPE_ADDR_W'(3));
    fpe_bus.ext_data = LOADED;
    long_word = '0;
    long_word.op = FLONG_DIV;
    long_word.src_a = FPE_ADDR_W'(5);
    long_word.src_b = FPE_ADDR_W'(6);
    long_word.dst = FPE_ADDR_W'(4);
    fpe_bus.long_op = long_word;
    record(CLASS_RESET, fpe_bus.preds === '0, 0, 32'(fpe_bus.preds), 32'h0);
    step_cycle();
    idle_inputs();
    long_word.op = FLONG_SQRT;
    long_word.dst = FPE_ADDR_W'(7);
    fpe_bus.long_op = long_word;
    step_cycle();

    // Wait for both long results, then read everything back
    repeat (FPE_LONG_LATENCY) begin
      idle_inputs();
      step_cycle();
    end
    for (int index = 0; index < 3; index++) begin
      idle_inputs();
      expect_read(FPE_ADDR_W'(index), marks[index], index, CLASS_RESET);
      step_cycle();
    end
    idle_inputs();
    expect_read(FPE_ADDR_W'(3), LOADED, 3, CLASS_RESET);
    step_cycle();
    idle_inputs();
    expect_read(FPE_ADDR_W'(4), TWO, 4, CLASS_RESET);
    step_cycle();
    idle_inputs();
    expect_read(FPE_ADDR_W'(7), SQRT_SIX, 7, CLASS_RESET);
    step_cycle();
    idle_inputs();
    step_cycle();
    record(CLASS_RESET, fpe_bus.preds === '0, 0, 32'(fpe_bus.preds), 32'h0);
  endtask

  // Read a result one cycle before and in the first cycle it may be used
  localparam logic [31:0] OLD_A = 32'h1111_1111;
  localparam logic [31:0] OLD_B = 32'h2222_2222;
  localparam logic [31:0] OLD_REG = 32'h3333_3333;
  localparam logic [31:0] NEW_REG = 32'h4444_4444;
  localparam logic [31:0] OLD_QUOTIENT = 32'h5555_5555;

  function automatic fpe_main_t move(input int src, input int dst);
    fpe_main_t word;
    word = '0;
    word.op = FOP_MOV;
    word.src_a = FPE_ADDR_W'(src);
    word.dst = FPE_ADDR_W'(dst);
    return word;
  endfunction

  function automatic fpe_main_t select(input int dst);
    fpe_main_t word;
    word = '0;
    word.op = FOP_SEL;
    word.src_a = FPE_ADDR_W'(10);
    word.src_b = FPE_ADDR_W'(11);
    word.pred = 3'd2;
    word.dst = FPE_ADDR_W'(dst);
    return word;
  endfunction

  task automatic latency_test();
    logic [31:0] loads[4];
    int targets[4];
    logic [31:0] read_values[6];
    int reads[6];
    fpe_main_t word;
    fpe_long_t long_word;
    loads   = '{OLD_A, OLD_B, OLD_REG, OLD_QUOTIENT};
    targets = '{10, 11, 12, 17};
    read_values = '{OLD_B, OLD_A, OLD_REG, NEW_REG, OLD_QUOTIENT, TWO};
    reads = '{13, 14, 15, 16, 18, 19};
    $display("timing test: results and predicates at exactly their latency");

    for (int index = 0; index < $size(loads); index++) begin
      idle_inputs();
      fpe_bus.main_op  = ldx(FPE_ADDR_W'(targets[index]));
      fpe_bus.ext_data = loads[index];
      step_cycle();
    end
    repeat (FPE_MAIN_LATENCY) begin
      idle_inputs();
      step_cycle();
    end

    // Offsets from the compare: 0 compare, 1 divide, 2 load, then the readers
    for (int offset = 0; offset <= FPE_LONG_LATENCY + 1; offset++) begin
      idle_inputs();
      case (offset)
        0: begin
          word = '0;
          word.op = FOP_CMP;
          word.cmp = FCMP_EQ;
          word.src_a = FPE_ADDR_W'(5);
          word.src_b = FPE_ADDR_W'(5);
          word.pred = 3'd2;
          fpe_bus.main_op = word;
          pred_events[int'((cycle+longint'(FPE_MAIN_LATENCY))%longint'(EVENT_SLOTS))] = '{
              valid: 1'b1,
              pred: 3'd2,
              sticky: 1'b0,
              value: 1'b1,
              vector: 0
          };
        end
        1: begin
          long_word = '0;
          long_word.op = FLONG_DIV;
          long_word.src_a = FPE_ADDR_W'(5);
          long_word.src_b = FPE_ADDR_W'(6);
          long_word.dst = FPE_ADDR_W'(17);
          fpe_bus.long_op = long_word;
        end
        2: begin
          fpe_bus.main_op  = ldx(FPE_ADDR_W'(12));
          fpe_bus.ext_data = NEW_REG;
        end
        FPE_MAIN_LATENCY - 1: fpe_bus.main_op = select(13);
        FPE_MAIN_LATENCY: fpe_bus.main_op = select(14);
        FPE_MAIN_LATENCY + 1: fpe_bus.main_op = move(12, 15);
        FPE_MAIN_LATENCY + 2: fpe_bus.main_op = move(12, 16);
        FPE_LONG_LATENCY: fpe_bus.main_op = move(17, 18);
        FPE_LONG_LATENCY + 1: fpe_bus.main_op = move(17, 19);
        default: ;
      endcase
      step_cycle();
    end
    repeat (FPE_MAIN_LATENCY) begin
      idle_inputs();
      step_cycle();
    end

    // Read each reader's register back, one a cycle
    foreach (reads[index]) begin
      idle_inputs();
      expect_read(FPE_ADDR_W'(reads[index]), read_values[index], reads[index], CLASS_LATENCY);
      step_cycle();
    end
    idle_inputs();
    step_cycle();
  endtask

  initial begin
    string main_file;
    string div_file;
    string sqrt_file;
    int frames;
    int total_passed;
    int total_failed;
    longint start_cycle;

    if (!$value$plusargs("main=%s", main_file)) main_file = "main.hex";
    if (!$value$plusargs("div=%s", div_file)) div_file = "div.hex";
    if (!$value$plusargs("sqrt=%s", sqrt_file)) sqrt_file = "sqrt.hex";

    // Load vectors up to an end mark
    for (int index = 0; index < MAX_MAIN; index++)
    main_vectors[index] = {END_MARK, {(MAIN_W - 32) {1'b0}}};
    for (int index = 0; index < MAX_LONG; index++) begin
      div_vectors[index]  = {END_MARK, {(LONG_W - 32) {1'b0}}};
      sqrt_vectors[index] = {END_MARK, {(LONG_W - 32) {1'b0}}};
    end
    $readmemh(main_file, main_vectors);
    $readmemh(div_file, div_vectors);
    $readmemh(sqrt_file, sqrt_vectors);
    main_count = 0;
    while (main_count < MAX_MAIN && main_vectors[main_count][MAIN_W-1-:32] != END_MARK)
    main_count++;
    div_count = 0;
    while (div_count < MAX_LONG && div_vectors[div_count][LONG_W-1-:32] != END_MARK) div_count++;
    sqrt_count = 0;
    while (sqrt_count < MAX_LONG && sqrt_vectors[sqrt_count][LONG_W-1-:32] != END_MARK)
    sqrt_count++;
    $display("loaded %0d main, %0d divide and %0d square root vectors", main_count, div_count,
             sqrt_count);
    if (main_count == 0 || div_count == 0 || sqrt_count == 0) begin
      $display("0 passed, 1 failed");
      $fatal(1, "vector files missing or empty");
    end

    for (int index = 0; index < CLASSES; index++) begin
      passed[index] = 0;
      failed[index] = 0;
    end
    for (int index = 0; index < EVENT_SLOTS; index++) pred_events[index] = '0;
    read_pending = '0;
    pred_model = '0;
    pred_cycle_errors = 0;
    reported = 0;
    cycle = 0;

    // Reset from a random state
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) step_cycle();
    rst_n  = 1'b1;

    // Run the frame schedule until every vector is read back
    frames = (main_count + MAIN_PER_FRAME - 1) / MAIN_PER_FRAME;
    if (div_count > frames) frames = div_count;
    if (sqrt_count > frames) frames = sqrt_count;
    frames += 2;
    start_cycle = cycle;
    for (int frame = -1; frame < frames; frame++) begin
      for (int slot = 0; slot < FRAME; slot++) begin
        drive_frame_slot(frame, slot);
        step_cycle();
      end
      if ((frame + 1) % PROGRESS_EVERY == 0) begin
        total_passed = 0;
        total_failed = 0;
        for (int index = 0; index < CLASSES; index++) begin
          total_passed += passed[index];
          total_failed += failed[index];
        end
        $display("frame %0d of %0d: %0d passed, %0d failed so far", frame + 1, frames,
                 total_passed, total_failed);
      end
    end
    idle_inputs();
    repeat (FPE_LONG_LATENCY) step_cycle();
    $display("schedule ran %0d cycles", cycle - start_cycle);

    reset_test();
    latency_test();

    total_passed = 0;
    total_failed = 0;
    for (int index = 0; index < CLASSES; index++) begin
      if (passed[index] + failed[index] > 0) begin
        $display("%-6s %7d passed %7d failed", class_name(index), passed[index], failed[index]);
      end
      total_passed += passed[index];
      total_failed += failed[index];
    end
    if (pred_cycle_errors != 0) begin
      $display("predicates differed from the model in %0d cycles", pred_cycle_errors);
      total_failed += 1;
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "mismatches found");
    $finish;
  end

endmodule

/* verilator lint_on UNUSEDSIGNAL */
