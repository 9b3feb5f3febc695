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

  localparam int unsigned STEP_W = $clog2(T_SOLVE + 1);
  localparam int unsigned RANGE_FRAC = 20;
  localparam int unsigned D_LO_W = 8;
  localparam int unsigned EXT_KIND_W = 4;
  localparam int unsigned EXT_INDEX_W = $clog2(CONSTS_N);
  localparam int unsigned CH_IDX_W = N_CH > 1 ? $clog2(N_CH) : 1;

  // Ext sources, in the assembler's order, with those of the sequencer first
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

  // Reject a ROM that was generated for another layout
  localparam int unsigned LONG_ENTRY_W = $bits(fpe_long_t);

  if (LONG_W != LONG_ENTRY_W || LONG_WORDS > 2 ** LONG_INDEX_W || LOOP_LAST >= ROM_WORDS)
  begin : g_bad_rom
    $error("lv_solve: long table layout differs from the generated ROM");
  end
  if (T_SOLVE > T_SOLVE_MAX) begin : g_bad_timing
    $error("lv_solve: T_SOLVE exceeds its limit");
  end
  if (N_CH > MAX_CH || N_CH < 2) begin : g_bad_channels
    $error("lv_solve: N_CH out of range");
  end

  job_t job_q;
  logic job_accept;
  logic busy;
  // The latency proof reads solving and step by their hierarchical names.
  /* verilator lint_off UNUSEDSIGNAL */
  logic solving;
  logic [STEP_W-1:0] step;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer
  ext_kind_e ext_kind;
  logic [ROM_ADDR_W-1:0] rom_addr;
  logic [ROM_WORD_W-1:0] rom_data;
  logic [LONG_INDEX_W-1:0] long_index;
  fpe_long_t long_data;
  logic [5:0] scale;
  logic [EXT_KIND_W-1:0] ext_code;
  logic [CH_W-1:0] slot_ch;
  logic [31:0] operand;
  logic [EXT_KIND_W-1:0] held_code;
  logic [31:0] held_operand;
  logic held_present;
  logic [31:0] ext_value;
  logic [3:0][31:0] results;
  logic [FPE_PREDS-1:0] preds;
  logic build;
  logic late_bit;

  lv_fpe_seq #(
      .N_CH          (N_CH),
      .ROM_ADDR_W    (ROM_ADDR_W),
      .ROM_WORD_W    (ROM_WORD_W),
      .NOP_RUN_W     (NOP_RUN_W),
      .LONG_INDEX_W  (LONG_INDEX_W),
      .PROGRAM_CYCLES(PROGRAM_CYCLES),
      .T_RUN         (T_SOLVE),
      .T_ABORT       (T_ABORT),
      .LOOP_FIRST    (LOOP_FIRST),
      .LOOP_LAST     (LOOP_LAST),
      .LOOP_COUNT    (LOOP_COUNT),
      .EXT_KIND_W    (EXT_KIND_W),
      .EXT_INDEX_W   (EXT_INDEX_W),
      .CONSTS_N      (CONSTS_N),
      .CONSTS        (CONSTS),
      .REL_SCALE     (COORD_FRAC),
      .RESULT_REGS   ({RESULT_RANGE, RESULT_Z, RESULT_Y, RESULT_X})
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (jobs.valid),
      .job_aborted (jobs.data.flags.aborted),
      .job_ready   (jobs.ready),
      .job_accept  (job_accept),
      .busy        (busy),
      .solving     (solving),
      .step        (step),
      .ref_ch      (job_q.ref_ch),
      .mask        (job_q.mask),
      .count       (job_q.count),
      .elem_x      (geom.x[job_q.bank]),
      .elem_y      (geom.y[job_q.bank]),
      .elem_z      (geom.z[job_q.bank]),
      .planar      (1'b0),
      .rom_addr    (rom_addr),
      .rom_data    (rom_data),
      .long_index  (long_index),
      .long_data   (long_data),
      .ext_kind    (ext_code),
      .slot_ch     (slot_ch),
      .own_scale   (scale),
      .own_operand (operand),
      .held_kind   (held_code),
      .held_operand(held_operand),
      .held_present(held_present),
      .own_value   (ext_value),
      .fpe         (fpe),
      .results     (results),
      .preds       (preds),
      .build       (build),
      .offer       (fixes.valid),
      .take        (fixes.ready),
      .late        (late_bit)
  );

  assign rom_data = rom_word(rom_addr);
  assign long_data = fpe_long_t'(long_word(long_index));
  assign scale = ext_scale(ext_kind);

  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_q <= jobs.data;
    end
  end

  // Hold the bank of the offered job and of the job in progress
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_busy
    assign geom.solve_busy[bank] = (busy && job_q.bank == bank)
        || (jobs.valid && jobs.data.bank == bank);
  end

  // Ext decode
  logic [CH_IDX_W-1:0] ref_idx;
  ext_kind_e held_kind;

  assign ext_kind  = ext_kind_e'(ext_code);
  assign held_kind = ext_kind_e'(held_code);
  assign ref_idx   = job_q.ref_ch[CH_IDX_W-1:0];

  function automatic logic [5:0] ext_scale(input ext_kind_e kind);
    unique case (kind)
      EXT_REF_X, EXT_REF_Y, EXT_REF_Z: return 6'(COORD_FRAC);
      EXT_D, EXT_D_HI, EXT_D_LO: return 6'(RANGE_FRAC);
      default: return '0;
    endcase
  endfunction

  // Own ext source select
  always_comb begin
    unique case (ext_kind)
      EXT_REF_X: operand = geom.x[job_q.bank][ref_idx];
      EXT_REF_Y: operand = geom.y[job_q.bank][ref_idx];
      EXT_REF_Z: operand = geom.z[job_q.bank][ref_idx];
      EXT_D, EXT_D_HI, EXT_D_LO: operand = job_q.range_diff[slot_ch];
      default: operand = '0;
    endcase
  end

  // Integer forms of the own ext sources
  always_comb begin
    unique case (held_kind)
      EXT_REF_X, EXT_REF_Y, EXT_REF_Z: ext_value = held_operand;
      EXT_D: ext_value = held_present ? held_operand : '0;
      EXT_D_HI: ext_value = held_present ? {held_operand[31:D_LO_W], D_LO_W'(0)} : '0;
      EXT_D_LO: ext_value = held_present ? 32'(held_operand[D_LO_W-1:0]) : '0;
      default: ext_value = '0;
    endcase
  end

  // Predicates and results of the program
  logic singular;
  logic neg_radicand;
  logic diverged;
  logic nonfinite;
  logic ambiguous;
  logic [31:0] result_x;
  logic [31:0] result_y;
  logic [31:0] result_z;
  logic [31:0] result_range;

  assign singular = preds[PRED_SINGULAR];
  assign neg_radicand = preds[PRED_NEG_RADICAND];
  assign diverged = preds[PRED_DIVERGED];
  assign nonfinite = preds[PRED_NONFINITE];
  assign ambiguous = preds[PRED_AMBIGUOUS];
  assign result_x = results[0];
  assign result_y = results[1];
  assign result_z = results[2];
  assign result_range = results[3];

  // Record builder
  fix_t record;
  fix_t fix_q;
  logic solved;
  logic valid_fix;

  assign solved = !job_q.flags.aborted;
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

  always_comb begin
    fixes.data = fix_q;
    fixes.data.status[ST_LATE] = late_bit;
  end

endmodule
