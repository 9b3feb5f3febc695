// Levee-TDOA shared definitions

package lv_pkg;

  // Array limits
  localparam int unsigned MAX_CH = 8;
  localparam int unsigned MAX_CODES = 8;
  localparam int unsigned CH_W = 3;
  localparam int unsigned CODE_W = 3;
  localparam int unsigned CHIP_BITS = 512;
  localparam int unsigned CODE_LEN_W = 9;

  // Time
  localparam int unsigned INDEX_W = 48;
  localparam int unsigned FRAC_W = 12;
  localparam int unsigned TAG_W = INDEX_W + FRAC_W;
  localparam int unsigned RUN_LEN_W = 16;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned CYCLE_W = 32;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [RUN_LEN_W-1:0] run_len_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  // Sample widths
  localparam int unsigned SAMPLE_W = 24;
  localparam int unsigned BB_W = 24;
  localparam int unsigned ACC_W = 35;
  localparam int unsigned ENERGY_W = 58;
  localparam int unsigned POWER_W = 70;

  // DDC
  localparam int unsigned DDC_TAPS = 63;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned TRIG_W = 16;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned DDC_SHIFT_W = 5;
  // verilator lint_off UNUSEDPARAM
  // The cycle budget is checked by an assertion, not used by the logic.
  localparam int unsigned DDC_CYCLES = 256;
  // verilator lint_on UNUSEDPARAM

  // Correlator
  localparam int unsigned SAMPLES_PER_CHIP = 4;

  // Detector
  localparam int unsigned CFAR_GUARD = 8;
  localparam int unsigned CFAR_REF = 24;
  localparam int unsigned CFAR_CELLS = CFAR_GUARD + CFAR_REF;
  localparam int unsigned CELL_W = 39;
  localparam int unsigned CELL_MANT_W = 33;
  localparam int unsigned CELL_EXP_W = 6;
  localparam int unsigned CFAR_SUM_W = 75;
  localparam int unsigned ALPHA_W = 16;
  localparam int unsigned ALPHA_FRAC = 12;
  localparam int unsigned FLOOR_MANT_W = 16;
  localparam int unsigned GATE_SHIFT_W = 6;
  localparam int unsigned CANDIDATES = 4;
  // verilator lint_off UNUSEDPARAM
  // The detector multiplies by this constant as a sum of shifts.
  localparam int unsigned FIRST_PATH_NUM = 4135;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned FIRST_PATH_SHIFT = 16;
  localparam int unsigned DELTA_W = 13;
  localparam int unsigned W_DET_W = 12;
  localparam int unsigned HOLDOFF_W = 16;
  localparam int unsigned CABLE_W = 20;

  // Association
  localparam int unsigned DT_W = 32;
  localparam int unsigned RANGE_W = 32;
  localparam int unsigned WIN_W = 20;
  localparam int unsigned SCALE_W = 36;
  localparam int unsigned CABLE_RANGE_SAMPLES = 256;
  localparam int unsigned CLOSE_MARGIN = 320;
  localparam int unsigned CLOSE_SPACING = 8;
  localparam int unsigned JOB_DEPTH = 16;

  // Solver and queue
  localparam int unsigned T_FIX = 20000;
  localparam int unsigned T_SOLVE_MAX = 2400;
  localparam int unsigned FIX_DEPTH = 16;
  localparam int unsigned FIX_BEATS = 8;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned COORD_W = 32;
  localparam int unsigned COORD_FRAC = 12;
  localparam int unsigned SPEED_W = 27;
  localparam int unsigned APERTURE_W = 27;

  // Geometry banks
  localparam int unsigned BANKS = 2;

  // Fix record status bits
  localparam int unsigned STATUS_W = 12;
  localparam int unsigned ST_VALID = 0;
  localparam int unsigned ST_SINGULAR = 1;
  localparam int unsigned ST_NEG_RADICAND = 2;
  localparam int unsigned ST_FEW = 3;
  localparam int unsigned ST_DIVERGED = 4;
  localparam int unsigned ST_GAP = 5;
  localparam int unsigned ST_ABORTED = 6;
  localparam int unsigned ST_DUPLICATE = 7;
  localparam int unsigned ST_LATE = 8;
  localparam int unsigned ST_CAND_OVERFLOW = 9;
  localparam int unsigned ST_NONFINITE = 10;
  localparam int unsigned ST_AMBIGUOUS = 11;

  // Canonical quiet NaN
  localparam logic [31:0] QNAN = 32'h7FC0_0000;

  // Time-tag arithmetic, modulo 2**60
  function automatic logic signed [TAG_W-1:0] tag_diff(input tag_t a, input tag_t b);
    return signed'(a - b);
  endfunction

  function automatic logic tag_before(input tag_t a, input tag_t b);
    return tag_diff(a, b) < 0;
  endfunction

  function automatic tag_t index_to_tag(input index_t index);
    return {index, {FRAC_W{1'b0}}};
  endfunction

  // Ingest to DDC, one beat per channel
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic signed [SAMPLE_W-1:0] sample;
    index_t index;
    tag_t tag;
    run_len_t run_len;
    epoch_t epoch;
    index_t gap_lo;
  } sample_beat_t;

  // Frame fields inside the DDC, from the mixer to the filter output
  typedef struct packed {
    logic [CH_W-1:0] ch;
    index_t index;
    tag_t tag;
    run_len_t run_len;
    epoch_t epoch;
    index_t gap_lo;
  } ddc_meta_t;

  // DDC to correlator, one channel-sample per frame
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic signed [BB_W-1:0] i;
    logic signed [BB_W-1:0] q;
    index_t index;
    tag_t tag;
    run_len_t run_len;
    epoch_t epoch;
    index_t gap_lo;
  } bb_beat_t;

  // Correlator to detector, one beat per code
  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic [CH_W-1:0] ch;
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
    logic [ENERGY_W-1:0] energy;
    index_t index;
    tag_t tag;
    run_len_t run_len;
    epoch_t epoch;
    index_t gap_lo;
    logic last;
  } corr_beat_t;

  // Detector to association
  typedef enum logic {
    MSG_ARRIVAL = 1'b0,
    MSG_MARKER  = 1'b1
  } det_kind_e;

  typedef struct packed {
    det_kind_e kind;
    logic [CODE_W-1:0] code;
    logic [CH_W-1:0] ch;
    tag_t time_tag;
    epoch_t epoch;
    epoch_t enable_count;
    logic cut;
    logic overflow;
    logic disc;
    tag_t gap_lo;
    tag_t gap_hi;
  } det_msg_t;

  // Association job
  typedef struct packed {
    logic gap;
    logic aborted;
    logic duplicate;
    logic few;
    logic overflow;
  } job_flags_t;

  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic bank;
    tag_t t_ref;
    logic [CH_W-1:0] ref_ch;
    logic [MAX_CH-1:0] mask;
    logic [3:0] count;
    logic [MAX_CH-1:0][RANGE_W-1:0] range_diff;
    logic [MAX_CH-1:0][DT_W-1:0] dt;
    job_flags_t flags;
    cycle_t close_cycle;
  } job_t;

  // Carrier phase build of the detector and association, in turns of 2**-TURN_W
  localparam int unsigned TURN_W = 16;
  typedef logic [TURN_W-1:0] turn_t;

  typedef struct packed {
    det_kind_e kind;
    logic [CODE_W-1:0] code;
    logic [CH_W-1:0] ch;
    tag_t time_tag;
    epoch_t epoch;
    epoch_t enable_count;
    logic cut;
    logic overflow;
    logic disc;
    tag_t gap_lo;
    tag_t gap_hi;
    turn_t phase;
  } det_phase_msg_t;

  typedef struct packed {
    logic [CODE_W-1:0] code;
    logic bank;
    tag_t t_ref;
    logic [CH_W-1:0] ref_ch;
    logic [MAX_CH-1:0] mask;
    logic [3:0] count;
    turn_t [MAX_CH-1:0] phase;
    logic [MAX_CH-1:0][DT_W-1:0] dt;
    job_flags_t flags;
    cycle_t close_cycle;
  } job_phase_t;

  // Solved record, before the queue adds its sequence number
  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic [CODE_W-1:0] code;
    logic bank;
    logic [CH_W-1:0] ref_ch;
    logic [MAX_CH-1:0] mask;
    logic [3:0] count;
    tag_t t_ref;
    logic [31:0] x;
    logic [31:0] y;
    logic [31:0] z;
    logic [31:0] range;
    logic [MAX_CH-1:0][DT_W-1:0] dt;
    cycle_t release_cycle;
  } fix_t;

  // FPE main-slot operations, every one six cycles from issue to write
  localparam int unsigned FPE_REGS = 128;
  localparam int unsigned FPE_ADDR_W = 7;
  localparam int unsigned FPE_PREDS = 8;
  localparam int unsigned FPE_PRED_W = 3;
  localparam int unsigned FPE_MAIN_LATENCY = 6;
  localparam int unsigned FPE_LONG_LATENCY = 16;

  typedef enum logic [3:0] {
    FOP_NOP  = 4'd0,
    FOP_FMA  = 4'd1,
    FOP_ADD  = 4'd2,
    FOP_MUL  = 4'd3,
    FOP_CVT  = 4'd4,
    FOP_LDX  = 4'd5,
    FOP_CMP  = 4'd6,
    FOP_SEL  = 4'd7,
    FOP_ABS  = 4'd8,
    FOP_NEG  = 4'd9,
    FOP_CPYS = 4'd10,
    FOP_MOV  = 4'd11
  } fpe_op_e;

  typedef enum logic [1:0] {
    FCMP_LT = 2'd0,
    FCMP_LE = 2'd1,
    FCMP_EQ = 2'd2,
    FCMP_NONFINITE = 2'd3
  } fpe_cmp_e;

  typedef enum logic [1:0] {
    FLONG_NOP  = 2'd0,
    FLONG_DIV  = 2'd1,
    FLONG_SQRT = 2'd2
  } fpe_long_e;

  typedef struct packed {
    fpe_op_e op;
    logic neg_a;
    logic neg_c;
    logic [FPE_ADDR_W-1:0] dst;
    logic [FPE_ADDR_W-1:0] src_a;
    logic [FPE_ADDR_W-1:0] src_b;
    logic [FPE_ADDR_W-1:0] src_c;
    fpe_cmp_e cmp;
    logic sticky;
    logic [FPE_PRED_W-1:0] pred;
    logic [5:0] scale;
  } fpe_main_t;

  typedef struct packed {
    fpe_long_e op;
    logic [FPE_ADDR_W-1:0] dst;
    logic [FPE_ADDR_W-1:0] src_a;
    logic [FPE_ADDR_W-1:0] src_b;
  } fpe_long_t;

  // Register map, byte addresses
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [31:0] BLOCK_ID = 32'h4C56_5444;
  localparam int unsigned RELEASE_W = 8;
  localparam logic [RELEASE_W-1:0] RELEASE_MAJOR = 8'd1;
  localparam logic [RELEASE_W-1:0] RELEASE_MINOR = 8'd0;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_CODE_EN = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_IRQ_THRESHOLD = 12'h018;
  localparam logic [11:0] REG_VERSION = 12'h01C;
  localparam logic [11:0] REG_NCO_FWORD = 12'h020;
  localparam logic [11:0] REG_DDC_SHIFT = 12'h024;
  localparam logic [11:0] REG_W_DET = 12'h028;
  localparam logic [11:0] REG_HOLDOFF = 12'h02C;
  localparam logic [11:0] REG_CFAR_ALPHA = 12'h030;
  localparam logic [11:0] REG_CFAR_FLOOR = 12'h034;
  localparam logic [11:0] REG_GATE_SHIFT = 12'h038;
  localparam logic [11:0] REG_CODE_LEN = 12'h040;
  localparam logic [11:0] REG_CABLE_DELAY = 12'h060;
  localparam logic [11:0] REG_GEOM_X = 12'h080;
  localparam logic [11:0] REG_GEOM_Y = 12'h0A0;
  localparam logic [11:0] REG_GEOM_Z = 12'h0C0;
  localparam logic [11:0] REG_SOUND_SPEED = 12'h0E0;
  localparam logic [11:0] REG_APERTURE = 12'h0E4;
  localparam logic [11:0] REG_COUNTERS = 12'h100;
  localparam logic [11:0] REG_CODE_CHIPS = 12'h400;

  // Counter slots, one word each from REG_COUNTERS
  localparam int unsigned CNT_FRAMES = 0;
  localparam int unsigned CNT_STOPPED = 1;
  localparam int unsigned CNT_GAPS = 2;
  localparam int unsigned CNT_STALE = 3;
  localparam int unsigned CNT_WRAPS = 4;
  localparam int unsigned CNT_ARR_DROPPED = 5;
  localparam int unsigned CNT_DUPLICATES = 6;
  localparam int unsigned CNT_RECORDS = 7;
  localparam int unsigned CNT_LATE = 8;
  localparam int unsigned COUNTERS = 9;

  // Interrupt causes
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_QUEUE = 0;
  localparam int unsigned IRQ_STALE = 1;
  localparam int unsigned IRQ_GAP = 2;
  localparam int unsigned IRQ_LATE = 3;
  localparam int unsigned IRQ_DROP = 4;
  localparam int unsigned IRQ_SLVERR = 5;

  // Register defaults
  localparam logic [W_DET_W-1:0] W_DET_DEFAULT = 12'd384;
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_DEFAULT = 16'd2428;
  localparam logic [DDC_SHIFT_W-1:0] DDC_SHIFT_DEFAULT = 5'd17;
  localparam logic [ALPHA_W-1:0] ALPHA_DEFAULT = 16'd2048;
  localparam logic [GATE_SHIFT_W-1:0] GATE_SHIFT_DEFAULT = 6'd4;

endpackage
