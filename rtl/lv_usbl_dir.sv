// Levee-USBL direction solve

module lv_usbl_dir #(
    parameter int unsigned N_CH = 8
) (
    input logic clk,
    input logic rst_n,
    lv_cfg_if.phase cfg,
    lv_usbl_cfg_if.dir ucfg,
    lv_geom_if.solver geom,
    lv_stream_if.sink ujobs,
    lv_stream_if.source fixes,
    lv_fpe_if.solver fpe
);

  import lv_pkg::*;
  import lv_usbl_pkg::*;

  `include "lv_usbl_dir_rom.svh"

  localparam int unsigned SPEED_FRAC = 16;
  localparam int unsigned EXT_KIND_W = 4;
  localparam int unsigned EXT_INDEX_W = 3;

  // Ext sources, in the assembler's order, with those of the sequencer first
  typedef enum logic [EXT_KIND_W-1:0] {
    EXT_NONE           = 4'd0,
    EXT_CONST          = 4'd1,
    EXT_COUNT          = 4'd2,
    EXT_REL_X          = 4'd3,
    EXT_REL_Y          = 4'd4,
    EXT_REL_Z          = 4'd5,
    EXT_FINE           = 4'd6,
    EXT_SPEED          = 4'd7,
    EXT_NCO            = 4'd8,
    EXT_PLANAR         = 4'd9,
    EXT_SIDE           = 4'd10,
    EXT_RESIDUAL_LIMIT = 4'd11,
    EXT_NORM_LIMIT     = 4'd12
  } ext_kind_e;

  // Reject a ROM that was generated for another layout
  localparam int unsigned LONG_ENTRY_W = $bits(fpe_long_t);

  if (LONG_W != LONG_ENTRY_W || LONG_WORDS > 2 ** LONG_INDEX_W || ROM_WORDS > 2 ** ROM_ADDR_W)
  begin : g_bad_rom
    $error("lv_usbl_dir: long table layout differs from the generated ROM");
  end
  if (T_DIR > T_DIR_MAX) begin : g_bad_timing
    $error("lv_usbl_dir: T_DIR exceeds its limit");
  end
  if (N_CH > MAX_CH || N_CH < 2) begin : g_bad_channels
    $error("lv_usbl_dir: N_CH out of range");
  end

  usbl_job_t job_q;
  logic planar_q;
  logic below_q;
  logic [NCO_W-1:0] nco_q;
  logic [31:0] residual_limit_q;
  logic [31:0] norm_limit_q;
  logic job_accept;
  logic busy;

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

  assign rom_data = rom_word(rom_addr);
  assign long_data = fpe_long_t'(long_word(long_index));
  assign scale = ext_scale(ext_kind);

  lv_fpe_seq #(
      .N_CH          (N_CH),
      .ROM_ADDR_W    (ROM_ADDR_W),
      .ROM_WORD_W    (ROM_WORD_W),
      .NOP_RUN_W     (NOP_RUN_W),
      .LONG_INDEX_W  (LONG_INDEX_W),
      .PROGRAM_CYCLES(PROGRAM_CYCLES),
      .T_RUN         (T_DIR),
      .T_ABORT       (T_ABORT),
      .LOOP_FIRST    (0),
      .LOOP_LAST     (0),
      .LOOP_COUNT    (1),
      .EXT_KIND_W    (EXT_KIND_W),
      .EXT_INDEX_W   (EXT_INDEX_W),
      .CONSTS_N      (CONSTS_N),
      .CONSTS        (CONSTS),
      .REL_SCALE     (ELEM_FRAC),
      .RESULT_REGS   ({RESULT_RHO, RESULT_UZ, RESULT_UY, RESULT_UX})
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (ujobs.valid),
      .job_aborted (ujobs.data.flags.aborted),
      .job_ready   (ujobs.ready),
      .job_accept  (job_accept),
      .busy        (busy),
      // verilator lint_off PINCONNECTEMPTY
      .solving     (),
      .step        (),
      // verilator lint_on PINCONNECTEMPTY
      .ref_ch      (job_q.ref_ch),
      .mask        (job_q.mask),
      .count       (job_q.count),
      .elem_x      (geom.x[job_q.bank]),
      .elem_y      (geom.y[job_q.bank]),
      .elem_z      (geom.z[job_q.bank]),
      .planar      (planar_q),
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

  // Take the job with its bank's mode and the settings read at acceptance
  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_q <= ujobs.data;
      planar_q <= ucfg.planar[ujobs.data.bank];
      below_q <= ucfg.below[ujobs.data.bank];
      nco_q <= cfg.nco_fword;
      residual_limit_q <= ucfg.residual_limit;
      norm_limit_q <= ucfg.norm_limit;
    end
  end

  // Hold the bank of the offered job and of the job in progress
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_busy
    assign geom.solve_busy[bank] = (busy && job_q.bank == bank)
        || (ujobs.valid && ujobs.data.bank == bank);
  end

  // Ext decode
  ext_kind_e held_kind;

  assign ext_kind  = ext_kind_e'(ext_code);
  assign held_kind = ext_kind_e'(held_code);

  function automatic logic [5:0] ext_scale(input ext_kind_e kind);
    unique case (kind)
      EXT_FINE:  return 6'(FINE_FRAC);
      EXT_SPEED: return 6'(SPEED_FRAC);
      EXT_NCO:   return 6'(NCO_W);
      default:   return '0;
    endcase
  endfunction

  // Own ext source select
  always_comb begin
    unique case (ext_kind)
      EXT_FINE: operand = job_q.fine[slot_ch];
      EXT_SPEED: operand = 32'(ucfg.speed[job_q.bank]);
      EXT_NCO: operand = nco_q;
      EXT_PLANAR: operand = 32'(planar_q);
      EXT_SIDE: operand = below_q ? '1 : 32'd1;
      EXT_RESIDUAL_LIMIT: operand = residual_limit_q;
      EXT_NORM_LIMIT: operand = norm_limit_q;
      default: operand = '0;
    endcase
  end

  // Integer forms of the own ext sources
  always_comb begin
    unique case (held_kind)
      EXT_FINE: ext_value = held_present ? held_operand : '0;
      EXT_NONE: ext_value = '0;
      default:  ext_value = held_operand;
    endcase
  end

  // Predicates and results of the program
  logic singular;
  logic clamped;
  logic residual;
  logic nonfinite;
  logic few;
  logic solved;
  logic valid_dir;

  assign singular = preds[PRED_SINGULAR];
  assign clamped = preds[PRED_CLAMPED];
  assign residual = preds[PRED_RESIDUAL];
  assign nonfinite = preds[PRED_NONFINITE];

  // Status rules
  assign solved = !job_q.flags.aborted;
  assign few = job_q.flags.few
      || job_q.count < 4'(planar_q ? MIN_ELEMENTS_PLANAR : MIN_ELEMENTS_3D);
  assign valid_dir = !((solved && (singular || nonfinite)) || few || job_q.flags.gap
      || job_q.flags.aborted);

  // Record builder
  usbl_fix_t record;
  usbl_fix_t fix_q;

  always_comb begin
    record = '0;
    record.status[UST_VALID] = valid_dir;
    record.status[UST_SINGULAR] = solved && singular;
    record.status[UST_CLAMPED] = valid_dir && clamped;
    record.status[UST_FEW] = few;
    record.status[UST_RESIDUAL] = valid_dir && residual;
    record.status[UST_GAP] = job_q.flags.gap;
    record.status[UST_ABORTED] = job_q.flags.aborted;
    record.status[UST_DUPLICATE] = job_q.flags.duplicate;
    record.status[UST_CAND_OVERFLOW] = job_q.flags.overflow;
    record.status[UST_NONFINITE] = solved && nonfinite;
    record.status[UST_MARGIN] = job_q.margin;
    record.code = job_q.code;
    record.bank = job_q.bank;
    record.ref_ch = job_q.ref_ch;
    record.planar = planar_q;
    record.mask = job_q.mask;
    record.count = job_q.count;
    record.t_ref = job_q.t_ref;
    record.ux = valid_dir ? results[0] : QNAN;
    record.uy = valid_dir ? results[1] : QNAN;
    record.uz = valid_dir ? results[2] : QNAN;
    record.rho = valid_dir ? results[3] : QNAN;
    record.fine = job_q.fine;
    record.release_cycle = job_q.close_cycle + CYCLE_W'(T_UFIX);
  end

  always_ff @(posedge clk) begin
    if (build) begin
      fix_q <= record;
    end
  end

  always_comb begin
    fixes.data = fix_q;
    fixes.data.status[UST_LATE] = late_bit;
  end

endmodule
