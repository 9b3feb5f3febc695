// Engine microcode sequencer

module lv_fpe_seq #(
    parameter int unsigned N_CH = 8,
    parameter int unsigned ROM_ADDR_W = 1,
    parameter int unsigned ROM_WORD_W = 44,
    parameter int unsigned NOP_RUN_W = 4,
    parameter int unsigned LONG_INDEX_W = 6,
    parameter int unsigned PROGRAM_CYCLES = 1,
    parameter int unsigned T_RUN = 16,
    parameter int unsigned T_ABORT = 16,
    parameter int unsigned LOOP_FIRST = 0,
    parameter int unsigned LOOP_LAST = 0,
    parameter int unsigned LOOP_COUNT = 1,
    parameter int unsigned EXT_KIND_W = 4,
    parameter int unsigned EXT_INDEX_W = 3,
    parameter int unsigned CONSTS_N = 1,
    parameter logic [CONSTS_N-1:0][31:0] CONSTS = '0,
    parameter int unsigned REL_SCALE = 0,
    parameter int unsigned RESULTS = 4,
    parameter logic [RESULTS-1:0][lv_pkg::FPE_ADDR_W-1:0] RESULT_REGS = '0
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic                         job_valid,
    input  logic                         job_aborted,
    output logic                         job_ready,
    output logic                         job_accept,
    output logic                         busy,
    output logic                         solving,
    output logic [$clog2(T_RUN + 1)-1:0] step,

    // Job in progress and the geometry of its bank
    input logic [  lv_pkg::CH_W-1:0]                      ref_ch,
    input logic [lv_pkg::MAX_CH-1:0]                      mask,
    input logic [               3:0]                      count,
    input logic [          N_CH-1:0][lv_pkg::COORD_W-1:0] elem_x,
    input logic [          N_CH-1:0][lv_pkg::COORD_W-1:0] elem_y,
    input logic [          N_CH-1:0][lv_pkg::COORD_W-1:0] elem_z,
    input logic                                           planar,

    // Microcode
    output logic              [  ROM_ADDR_W-1:0] rom_addr,
    input  logic              [  ROM_WORD_W-1:0] rom_data,
    output logic              [LONG_INDEX_W-1:0] long_index,
    input  lv_pkg::fpe_long_t                    long_data,

    // Ext sources of the parent's own kinds, selected from ext_kind and
    // converted from the held operand a cycle later
    output logic [  EXT_KIND_W-1:0] ext_kind,
    output logic [lv_pkg::CH_W-1:0] slot_ch,
    input  logic [             5:0] own_scale,
    input  logic [            31:0] own_operand,
    output logic [  EXT_KIND_W-1:0] held_kind,
    output logic [            31:0] held_operand,
    output logic                    held_present,
    input  logic [            31:0] own_value,

    lv_fpe_if.solver fpe,

    // Results and the record handshake
    output logic [RESULTS-1:0][31:0] results,
    output logic [lv_pkg::FPE_PREDS-1:0] preds,
    output logic build,
    output logic offer,
    input logic take,
    output logic late
);

  import lv_pkg::*;

  // Sequencer timing
  localparam int unsigned ISSUE_OFFSET = 3;
  localparam int unsigned READ_STEP = ISSUE_OFFSET + PROGRAM_CYCLES;
  localparam int unsigned BUILD_STEP = READ_STEP + RESULTS + 1;
  localparam int unsigned STEP_W = $clog2(T_RUN + 1);
  localparam int unsigned PROGRAM_W = $clog2(PROGRAM_CYCLES + 1);
  localparam int unsigned LOOP_W = LOOP_COUNT > 1 ? $clog2(LOOP_COUNT) : 1;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned CONST_W = CONSTS_N > 1 ? $clog2(CONSTS_N) : 1;
  localparam int unsigned CH_IDX_W = N_CH > 1 ? $clog2(N_CH) : 1;

  // Ext kinds that every program reads, in the assemblers' order
  localparam logic [EXT_KIND_W-1:0] EXT_NONE = EXT_KIND_W'(0);
  localparam logic [EXT_KIND_W-1:0] EXT_CONST = EXT_KIND_W'(1);
  localparam logic [EXT_KIND_W-1:0] EXT_COUNT = EXT_KIND_W'(2);
  localparam logic [EXT_KIND_W-1:0] EXT_REL_X = EXT_KIND_W'(3);
  localparam logic [EXT_KIND_W-1:0] EXT_REL_Y = EXT_KIND_W'(4);
  localparam logic [EXT_KIND_W-1:0] EXT_REL_Z = EXT_KIND_W'(5);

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
  if (ROM_WORD_W != $bits(uword_t) || LOOP_LAST >= 2 ** ROM_ADDR_W) begin : g_bad_rom
    $error("lv_fpe_seq: microword layout differs from the generated ROM");
  end
  if (T_RUN != BUILD_STEP + 1 || RESULTS != 4 || EXT_INDEX_W < SLOT_W || EXT_INDEX_W > FPE_ADDR_W)
  begin : g_bad_timing
    $error("lv_fpe_seq: run length does not match the sequencer timing");
  end
  if (CONST_W > EXT_INDEX_W) begin : g_bad_consts
    $error("lv_fpe_seq: constant table is larger than the ext index reaches");
  end

  state_e state;

  // Job intake and phases
  assign job_ready = state == ST_IDLE;
  assign job_accept = job_valid && job_ready;
  assign solving = state == ST_SOLVE;
  assign busy = state != ST_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step  <= '0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          step <= STEP_W'(1);
          if (job_accept) begin
            state <= job_aborted ? ST_ABORT : ST_SOLVE;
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
          if (take) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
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

  assign fetch = (state == ST_IDLE && job_accept && !job_aborted)
      || (solving && (word_live ? word_q.nop_run == '0 : hold <= NOP_RUN_W'(1)));
  assign loop_back = pc == ROM_ADDR_W'(LOOP_LAST) && loop_left != '0;
  assign rom_addr = pc;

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
      word_q <= rom_data;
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
  function automatic logic [CH_W-1:0] slot_channel(input logic [CH_W-1:0] reference,
                                                   input logic [SLOT_W-1:0] slot);
    logic [CH_W:0] sum;
    sum = {1'b0, reference} + {1'b0, slot};
    if (sum >= (CH_W + 1)'(N_CH)) begin
      sum = sum - (CH_W + 1)'(N_CH);
    end
    return sum[CH_W-1:0];
  endfunction

  // Decode stage
  logic ext_issue;
  logic [EXT_INDEX_W-1:0] ext_index;
  logic is_ext;
  cmp_field_t cmp_field;
  logic [SLOT_W-1:0] slot;
  logic slot_present;
  logic rel_kind;
  logic [5:0] ext_scale;
  fpe_main_t main_a;
  fpe_long_t long_a;

  assign ext_issue = solving && word_live && program_left != '0;
  assign is_ext = word_q.op == FOP_CVT || word_q.op == FOP_LDX;
  assign cmp_field = cmp_field_t'(word_q.src_c[$bits(cmp_field_t)-1:0]);
  assign ext_kind = is_ext ? word_q.src_a[EXT_KIND_W-1:0] : '0;
  assign ext_index = word_q.src_b[EXT_INDEX_W-1:0];
  assign long_index = word_q.long_index;
  assign slot = word_q.src_b[SLOT_W-1:0];
  assign slot_ch = {1'b0, slot} < (SLOT_W + 1)'(N_CH) ? slot_channel(ref_ch, slot) : '0;
  assign slot_present = {1'b0, slot} < (SLOT_W + 1)'(N_CH) && mask[slot_ch];
  assign rel_kind = ext_kind == EXT_REL_X || ext_kind == EXT_REL_Y || ext_kind == EXT_REL_Z;
  assign ext_scale = rel_kind ? 6'(REL_SCALE) : own_scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_a <= '0;
      long_a <= '0;
    end else if (ext_issue) begin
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
      main_a.scale <= word_q.op == FOP_CVT ? ext_scale : '0;
      long_a <= long_data;
    end else begin
      main_a <= '0;
      long_a <= '0;
    end
  end

  // Shared ext sources
  logic [CH_IDX_W-1:0] slot_idx;
  logic [CH_IDX_W-1:0] ref_idx;
  logic [31:0] ref_a;
  logic [31:0] ext_value;

  assign slot_idx = slot_ch[CH_IDX_W-1:0];
  assign ref_idx  = ref_ch[CH_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_kind <= EXT_NONE;
    end else begin
      held_kind <= ext_issue ? ext_kind : EXT_NONE;
    end
  end

  // Select the operand, with the reference element's coordinate for REL.
  // A planar array takes every REL_Z operand as absent, so its z offsets are 0.
  always_ff @(posedge clk) begin
    if (ext_issue) begin
      held_present <= slot_present && !(planar && ext_kind == EXT_REL_Z);
      ref_a <= '0;
      unique case (ext_kind)
        EXT_CONST: begin
          held_operand <= '0;
          if ({1'b0, ext_index} < (EXT_INDEX_W + 1)'(CONSTS_N)) begin
            held_operand <= CONSTS[ext_index[CONST_W-1:0]];
          end
        end
        EXT_COUNT: held_operand <= 32'(count);
        EXT_REL_X: begin
          held_operand <= elem_x[slot_idx];
          ref_a <= elem_x[ref_idx];
        end
        EXT_REL_Y: begin
          held_operand <= elem_y[slot_idx];
          ref_a <= elem_y[ref_idx];
        end
        EXT_REL_Z: begin
          held_operand <= elem_z[slot_idx];
          ref_a <= elem_z[ref_idx];
        end
        default:   held_operand <= own_operand;
      endcase
    end
  end

  // Integer forms, the parent's own kinds from the parent
  always_comb begin
    unique case (held_kind)
      EXT_CONST, EXT_COUNT: ext_value = held_operand;
      EXT_REL_X, EXT_REL_Y, EXT_REL_Z: ext_value = held_present ? held_operand - ref_a : '0;
      default: ext_value = own_value;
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fpe.rd_addr <= '0;
    end else if (solving) begin
      unique case (step)
        STEP_W'(READ_STEP - 1): fpe.rd_addr <= RESULT_REGS[0];
        STEP_W'(READ_STEP): fpe.rd_addr <= RESULT_REGS[1];
        STEP_W'(READ_STEP + 1): fpe.rd_addr <= RESULT_REGS[2];
        STEP_W'(READ_STEP + 2): fpe.rd_addr <= RESULT_REGS[3];
        default: fpe.rd_addr <= '0;
      endcase
    end else begin
      fpe.rd_addr <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (solving) begin
      unique case (step)
        STEP_W'(READ_STEP): preds <= fpe.preds;
        STEP_W'(READ_STEP + 1): results[0] <= fpe.rd_data;
        STEP_W'(READ_STEP + 2): results[1] <= fpe.rd_data;
        STEP_W'(READ_STEP + 3): results[2] <= fpe.rd_data;
        STEP_W'(READ_STEP + 4): results[3] <= fpe.rd_data;
        default: ;
      endcase
    end
  end

  // Record strobe
  assign build = (solving && step == STEP_W'(BUILD_STEP))
      || (state == ST_ABORT && step == STEP_W'(T_ABORT - 1));

  // Mark LATE when the queue refuses the first offer, and keep the mark
  logic offered;
  logic late_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered <= 1'b0;
      late_q  <= 1'b0;
    end else if (state == ST_OFFER) begin
      offered <= 1'b1;
      if (!offered) begin
        late_q <= !take;
      end
    end else begin
      offered <= 1'b0;
      late_q  <= 1'b0;
    end
  end

  assign late  = offered ? late_q : !take;
  assign offer = state == ST_OFFER;

endmodule
