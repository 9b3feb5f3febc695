// Detector state and pipeline records

package lv_detect_pkg;

  import lv_pkg::*;

  // Update slot
  localparam int unsigned PHASES = 16;
  localparam int unsigned PHASE_W = $clog2(PHASES);

  // History and window widths
  localparam int unsigned SLOT_W = $clog2(CFAR_CELLS);
  localparam int unsigned AGE_W = $clog2(CFAR_CELLS + 1);
  localparam int unsigned OFFSET_W = 13;
  localparam int unsigned WINDOW_W = 14;
  localparam int unsigned CAND_COUNT_W = $clog2(CANDIDATES + 1);
  localparam int unsigned CAND_POS_W = $clog2(CANDIDATES);
  localparam int unsigned QUOTIENT_W = FRAC_W;
  localparam int unsigned DIV_W = POWER_W + 2;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [POWER_W-1:0] power_t;
  typedef logic [CFAR_SUM_W-1:0] ref_sum_t;
  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic [OFFSET_W-1:0] offset_t;

  typedef enum logic [1:0] {
    MODE_IDLE = 2'd0,
    MODE_WINDOW = 2'd1,
    MODE_HOLDOFF = 2'd2
  } det_mode_e;

  // One local peak, timed from the sample that opened the window
  typedef struct packed {
    cell_t   level;
    offset_t offset;
    delta_t  delta;
  } cand_t;

  // Detector state word, one per code and channel
  typedef struct packed {
    epoch_t epoch;
    det_mode_e mode;
    logic [HOLDOFF_W-1:0] count;
    logic [AGE_W-1:0] age;
    logic [SLOT_W-1:0] head;
    ref_sum_t ref_sum;
    tag_t open_tag;
    logic [CAND_COUNT_W-1:0] n_cands;
    logic overflow;
    cand_t [CANDIDATES-1:0] cands;
  } det_state_t;

  // Carrier phases of the phase build, the newest sample's and one per candidate
  typedef struct packed {
    turn_t newest;
    turn_t [CANDIDATES-1:0] cands;
  } det_turns_t;

  // Arrival decided by an update, its delta still pending when it is the new peak
  typedef struct packed {
    logic valid;
    logic cut;
    logic overflow;
    logic pending;
    tag_t open_tag;
    offset_t offset;
    delta_t delta;
  } det_arrival_t;

  // Divider operands
  typedef struct packed {
    logic [DIV_W-2:0] remainder;
    logic [DIV_W-1:0] divisor;
    logic [QUOTIENT_W-1:0] low_bits;
    logic negative;
  } div_operands_t;

  // Add the carrier phase to a message
  function automatic det_phase_msg_t with_phase(input det_msg_t msg, input turn_t phase);
    det_phase_msg_t result;
    result.kind = msg.kind;
    result.code = msg.code;
    result.ch = msg.ch;
    result.time_tag = msg.time_tag;
    result.epoch = msg.epoch;
    result.enable_count = msg.enable_count;
    result.cut = msg.cut;
    result.overflow = msg.overflow;
    result.disc = msg.disc;
    result.gap_lo = msg.gap_lo;
    result.gap_hi = msg.gap_hi;
    result.phase = phase;
    return result;
  endfunction

  // Expand a cell to its value
  function automatic power_t cell_value(input cell_t level);
    return power_t'(level[CELL_MANT_W-1:0]) << level[CELL_W-1-:CELL_EXP_W];
  endfunction

endpackage
