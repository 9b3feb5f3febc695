// Levee-TDOA solver sequencer

module lv_solve #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,
    lv_geom_if.solver geom,
    lv_stream_if.sink jobs,
    lv_stream_if.source fixes,
    lv_fpe_if.solver fpe
);

  import lv_pkg::*;

  `include "lv_solve_rom.svh"

  // Sequencer timing
  localparam int unsigned ISSUE_OFFSET = 3;
  localparam int unsigned READ_STEP = ISSUE_OFFSET + PROGRAM_CYCLES;
  localparam int unsigned BUILD_STEP = READ_STEP + 5;
  localparam int unsigned STEP_W = $clog2(T_SOLVE + 1);
  localparam int unsigned PROGRAM_W = $clog2(PROGRAM_CYCLES + 1);
  localparam int unsigned LOOP_W = $clog2(LOOP_COUNT);
  localparam int unsigned RANGE_FRAC = 20;
  localparam int unsigned D_LO_W = 8;
  localparam int unsigned EXT_KIND_W = 4;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned CONST_W = $clog2(CONSTS_N);
  localparam int unsigned CH_IDX_W = N_CH > 1 ? $clog2(N_CH) : 1;

  // Ext sources, in the assembler's order
  typedef enum logic [EXT_KIND_W-1:0] {
    EXT_NONE  = 4'd0,
    EXT_CONST = 4'd1,
    EXT_COUNT = 4'd2,
    EXT_REL_X = 4'd3,
    EXT_REL_Y = 4'd4,
    EXT_REL_Z = 4'd5,
    EXT_REF_X = 4'd6,
    EXT_REF_Y = 4'd7,
    EXT_REF_Z = 4'd8,
    EXT_D     = 4'd9,
    EXT_D_HI  = 4'd10,
    EXT_D_LO  = 4'd11
  } ext_kind_e;

  // Microword. CVT and LDX carry the ext source in src_a and src_b, CMP and SEL
  // carry {cmp, sticky, pred} in src_c.
  typedef struct packed {
    logic [NOP_RUN_W-1:0]    nop_run;
    logic [LONG_INDEX_W-1:0] long_index;
    fpe_op_e                 op;
    logic                    neg_a;
    logic                    neg_c;
    logic [FPE_ADDR_W-1:0]   dst;
    logic [FPE_ADDR_W-1:0]   src_a;
    logic [FPE_ADDR_W-1:0]   src_b;
    logic [FPE_ADDR_W-1:0]   src_c;
  } uword_t;

  typedef struct packed {
    logic [1:0] cmp;
    logic sticky;
    logic [FPE_PRED_W-1:0] pred;
  } cmp_field_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SOLVE,
    ST_ABORT,
    ST_OFFER
  } state_e;

  // Reject a ROM that was generated for another layout
  localparam int unsigned UWORD_W = $bits(uword_t);
  localparam int unsigned LONG_ENTRY_W = $bits(fpe_long_t);
  localparam bit ROM_MATCHES = ROM_WORD_W == UWORD_W && LONG_W == LONG_ENTRY_W
      && LOOP_LAST < ROM_WORDS && LONG_WORDS <= 2 ** LONG_INDEX_W;

  if (!ROM_MATCHES) begin : g_bad_rom
    $error("lv_solve: microword layout differs from the generated ROM");
  end
  if (T_SOLVE != BUILD_STEP + 1 || T_SOLVE > T_SOLVE_MAX) begin : g_bad_timing
    $error("lv_solve: T_SOLVE does not match the sequencer timing");
  end
  if (N_CH > MAX_CH || N_CH < 2) begin : g_bad_channels
    $error("lv_solve: N_CH out of range");
  end

  state_e state;
  logic [STEP_W-1:0] step;
  job_t job_q;
  logic job_accept;
  logic solving;

  // Job intake and phases
  assign jobs.ready = state == ST_IDLE;
  assign job_accept = jobs.valid && jobs.ready;
  assign solving = state == ST_SOLVE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step  <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          step <= STEP_W'(1);
          if (job_accept) begin
            state <= jobs.data.flags.aborted ? ST_ABORT : ST_SOLVE;
          end
        end
        ST_SOLVE: begin
          step <= step + 1'b1;
          if (step == STEP_W'(BUILD_STEP)) begin
            state <= ST_OFFER;
          end
        end
        ST_ABORT: begin
          step <= step + 1'b1;
          if (step == STEP_W'(T_ABORT - 1)) begin
            state <= ST_OFFER;
          end
        end
        ST_OFFER: begin
          if (fixes.ready) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_q <= jobs.data;
    end
  end

  // Hold the bank of the offered job and of the job in progress
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_busy
    assign geom.solve_busy[bank] = (state != ST_IDLE && job_q.bank == bank)
        || (jobs.valid && jobs.data.bank == bank);
  end

  // Microcode fetch
  logic [ROM_ADDR_W-1:0] pc;
  uword_t word_q;
  logic word_live;
  logic [NOP_RUN_W-1:0] hold;
  logic [LOOP_W-1:0] loop_left;
  logic [PROGRAM_W-1:0] program_left;
  logic fetch;
  logic loop_back;

  assign fetch = (state == ST_IDLE && job_accept && !jobs.data.flags.aborted)
      || (solving && (word_live ? word_q.nop_run == '0 : hold <= NOP_RUN_W'(1)));
  assign loop_back = pc == ROM_ADDR_W'(LOOP_LAST) && loop_left != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pc <= '0;
      word_live <= 1'b0;
      hold <= '0;
      loop_left <= LOOP_W'(LOOP_COUNT - 1);
    end else if (fetch) begin
      pc <= loop_back ? ROM_ADDR_W'(LOOP_FIRST) : pc + 1'b1;
      word_live <= 1'b1;
      if (loop_back) begin
        loop_left <= loop_left - 1'b1;
      end
    end else if (solving && word_live) begin
      hold <= word_q.nop_run;
      word_live <= 1'b0;
    end else if (solving) begin
      hold <= hold - 1'b1;
    end else begin
      pc <= '0;
      word_live <= 1'b0;
      loop_left <= LOOP_W'(LOOP_COUNT - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      word_q <= rom_word(pc);
    end
  end

  // Count the program cycles that may issue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      program_left <= '0;
    end else if (state == ST_IDLE) begin
      program_left <= job_accept ? PROGRAM_W'(PROGRAM_CYCLES) : '0;
    end else if (program_left != '0) begin
      program_left <= program_left - 1'b1;
    end
  end

  // Slot to channel, reference channel first
  function automatic logic [CH_W-1:0] slot_channel(input logic [CH_W-1:0] ref_ch,
                                                   input logic [SLOT_W-1:0] slot);
    logic [CH_W:0] sum;
    sum = {1'b0, ref_ch} + {1'b0, slot};
    if (sum >= (CH_W + 1)'(N_CH)) begin
      sum = sum - (CH_W + 1)'(N_CH);
    end
    return sum[CH_W-1:0];
  endfunction

  // Decode stage
  logic issue_a;
  logic is_ext;
  cmp_field_t cmp_field;
  ext_kind_e ext_kind;
  logic [SLOT_W-1:0] slot;
  logic [CONST_W-1:0] const_index;
  logic [CH_W-1:0] slot_ch;
  logic slot_present;
  logic [CH_IDX_W-1:0] slot_idx;
  logic [CH_IDX_W-1:0] ref_idx;

  fpe_main_t main_a;
  fpe_long_t long_a;
  ext_kind_e kind_a;
  logic [31:0] operand_a;
  logic [31:0] ref_a;
  logic present_a;

  assign issue_a = solving && word_live && program_left != '0;
  assign is_ext = word_q.op == FOP_CVT || word_q.op == FOP_LDX;
  assign cmp_field = cmp_field_t'(word_q.src_c[$bits(cmp_field_t)-1:0]);
  assign ext_kind = is_ext ? ext_kind_e'(word_q.src_a[EXT_KIND_W-1:0]) : EXT_NONE;
  assign slot = word_q.src_b[SLOT_W-1:0];
  assign const_index = word_q.src_b[CONST_W-1:0];
  assign slot_ch = {1'b0, slot} < (SLOT_W + 1)'(N_CH) ? slot_channel(job_q.ref_ch, slot) : '0;
  assign slot_present = {1'b0, slot} < (SLOT_W + 1)'(N_CH) && job_q.mask[slot_ch];
  assign slot_idx = slot_ch[CH_IDX_W-1:0];
  assign ref_idx = job_q.ref_ch[CH_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_a <= '0;
      long_a <= '0;
      kind_a <= EXT_NONE;
    end else if (issue_a) begin
      main_a.op <= word_q.op;
      main_a.neg_a <= word_q.neg_a;
      main_a.neg_c <= word_q.neg_c;
      main_a.dst <= word_q.dst;
      main_a.src_a <= is_ext ? '0 : word_q.src_a;
      main_a.src_b <= is_ext ? '0 : word_q.src_b;
      main_a.src_c <= word_q.op == FOP_FMA ? word_q.src_c : '0;
      main_a.cmp <= word_q.op == FOP_CMP ? fpe_cmp_e'(cmp_field.cmp) : FCMP_LT;
      main_a.sticky <= word_q.op == FOP_CMP && cmp_field.sticky;
      main_a.pred <= word_q.op == FOP_CMP || word_q.op == FOP_SEL ? cmp_field.pred : '0;
      main_a.scale <= word_q.op == FOP_CVT ? ext_scale(ext_kind) : '0;
      long_a <= long_word(word_q.long_index);
      kind_a <= ext_kind;
    end else begin
      main_a <= '0;
      long_a <= '0;
      kind_a <= EXT_NONE;
    end
  end

  function automatic logic [5:0] ext_scale(input ext_kind_e kind);
    unique case (kind)
      EXT_REL_X, EXT_REL_Y, EXT_REL_Z, EXT_REF_X, EXT_REF_Y, EXT_REF_Z: return 6'(COORD_FRAC);
      EXT_D, EXT_D_HI, EXT_D_LO: return 6'(RANGE_FRAC);
      default: return '0;
    endcase
  endfunction

  // Ext source select
  always_ff @(posedge clk) begin
    if (issue_a) begin
      present_a <= slot_present;
      ref_a <= '0;
      unique case (ext_kind)
        EXT_CONST: begin
          operand_a <= '0;
          if ({1'b0, const_index} < (CONST_W + 1)'(CONSTS_N)) begin
            operand_a <= CONSTS[const_index];
          end
        end
        EXT_COUNT: operand_a <= 32'(job_q.count);
        EXT_REL_X: begin
          operand_a <= geom.x[job_q.bank][slot_idx];
          ref_a <= geom.x[job_q.bank][ref_idx];
        end
        EXT_REL_Y: begin
          operand_a <= geom.y[job_q.bank][slot_idx];
          ref_a <= geom.y[job_q.bank][ref_idx];
        end
        EXT_REL_Z: begin
          operand_a <= geom.z[job_q.bank][slot_idx];
          ref_a <= geom.z[job_q.bank][ref_idx];
        end
        EXT_REF_X: operand_a <= geom.x[job_q.bank][ref_idx];
        EXT_REF_Y: operand_a <= geom.y[job_q.bank][ref_idx];
        EXT_REF_Z: operand_a <= geom.z[job_q.bank][ref_idx];
        EXT_D, EXT_D_HI, EXT_D_LO: operand_a <= job_q.range_diff[slot_ch];
        default: operand_a <= '0;
      endcase
    end
  end

  // Integer forms of the ext sources
  logic [31:0] ext_value;

  always_comb begin
    unique case (kind_a)
      EXT_CONST, EXT_COUNT, EXT_REF_X, EXT_REF_Y, EXT_REF_Z: ext_value = operand_a;
      EXT_REL_X, EXT_REL_Y, EXT_REL_Z: ext_value = present_a ? operand_a - ref_a : '0;
      EXT_D: ext_value = present_a ? operand_a : '0;
      EXT_D_HI: ext_value = present_a ? {operand_a[31:D_LO_W], D_LO_W'(0)} : '0;
      EXT_D_LO: ext_value = present_a ? 32'(operand_a[D_LO_W-1:0]) : '0;
      default: ext_value = '0;
    endcase
  end

  // Issue stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fpe.main_op  <= '0;
      fpe.long_op  <= '0;
      fpe.ext_data <= '0;
    end else begin
      fpe.main_op  <= main_a;
      fpe.long_op  <= long_a;
      fpe.ext_data <= ext_value;
    end
  end

  // Read the results back
  logic [31:0] result_x;
  logic [31:0] result_y;
  logic [31:0] result_z;
  logic [31:0] result_range;
  logic singular;
  logic neg_radicand;
  logic diverged;
  logic nonfinite;
  logic ambiguous;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fpe.rd_addr <= '0;
    end else if (solving) begin
      unique case (step)
        STEP_W'(READ_STEP - 1): fpe.rd_addr <= RESULT_X;
        STEP_W'(READ_STEP): fpe.rd_addr <= RESULT_Y;
        STEP_W'(READ_STEP + 1): fpe.rd_addr <= RESULT_Z;
        STEP_W'(READ_STEP + 2): fpe.rd_addr <= RESULT_RANGE;
        default: fpe.rd_addr <= '0;
      endcase
    end else begin
      fpe.rd_addr <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (solving) begin
      unique case (step)
        STEP_W'(READ_STEP): begin
          singular <= fpe.preds[PRED_SINGULAR];
          neg_radicand <= fpe.preds[PRED_NEG_RADICAND];
          diverged <= fpe.preds[PRED_DIVERGED];
          nonfinite <= fpe.preds[PRED_NONFINITE];
          ambiguous <= fpe.preds[PRED_AMBIGUOUS];
        end
        STEP_W'(READ_STEP + 1): result_x <= fpe.rd_data;
        STEP_W'(READ_STEP + 2): result_y <= fpe.rd_data;
        STEP_W'(READ_STEP + 3): result_z <= fpe.rd_data;
        STEP_W'(READ_STEP + 4): result_range <= fpe.rd_data;
        default: ;
      endcase
    end
  end

  // Record builder
  fix_t record;
  fix_t fix_q;
  logic build;
  logic offered;
  logic late;
  logic solved;
  logic valid_fix;

  assign solved = !job_q.flags.aborted;
  assign build = (solving && step == STEP_W'(BUILD_STEP))
      || (state == ST_ABORT && step == STEP_W'(T_ABORT - 1));
  assign valid_fix = !((solved && (singular || nonfinite)) || job_q.flags.few
      || job_q.flags.gap || job_q.flags.aborted);

  always_comb begin
    record = '0;
    record.status[ST_VALID] = valid_fix;
    record.status[ST_SINGULAR] = solved && singular;
    record.status[ST_NEG_RADICAND] = solved && neg_radicand;
    record.status[ST_FEW] = job_q.flags.few;
    record.status[ST_DIVERGED] = solved && diverged;
    record.status[ST_GAP] = job_q.flags.gap;
    record.status[ST_ABORTED] = job_q.flags.aborted;
    record.status[ST_DUPLICATE] = job_q.flags.duplicate;
    record.status[ST_CAND_OVERFLOW] = job_q.flags.overflow;
    record.status[ST_NONFINITE] = solved && nonfinite;
    record.status[ST_AMBIGUOUS] = valid_fix && ambiguous;
    record.code = job_q.code;
    record.bank = job_q.bank;
    record.ref_ch = job_q.ref_ch;
    record.mask = job_q.mask;
    record.count = job_q.count;
    record.t_ref = job_q.t_ref;
    record.x = valid_fix ? result_x : QNAN;
    record.y = valid_fix ? result_y : QNAN;
    record.z = valid_fix ? result_z : QNAN;
    record.range = valid_fix ? result_range : QNAN;
    record.dt = job_q.dt;
    record.release_cycle = job_q.close_cycle + CYCLE_W'(T_FIX);
  end

  always_ff @(posedge clk) begin
    if (build) begin
      fix_q <= record;
    end
  end

  // Mark LATE when the queue refuses the first offer, and keep the mark
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
      late <= 1'b0;
    end else if (state == ST_OFFER) begin
      offered <= 1'b1;
      if (!offered) begin
        late <= !fixes.ready;
      end
    end else begin
      offered <= 1'b0;
      late <= 1'b0;
    end
  end

  always_comb begin
    fixes.data = fix_q;
    fixes.data.status[ST_LATE] = offered ? late : !fixes.ready;
  end

  assign fixes.valid = state == ST_OFFER;

endmodule
