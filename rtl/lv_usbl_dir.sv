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
  localparam int unsigned CONST_W = $clog2(CONSTS_N);
  localparam int unsigned CH_IDX_W = N_CH > 1 ? $clog2(N_CH) : 1;

  // Ext sources, in the assembler's order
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

  if (LONG_W != LONG_ENTRY_W || LONG_WORDS > 2 ** LONG_INDEX_W || CONST_W > EXT_INDEX_W
      || ROM_WORDS > 2 ** ROM_ADDR_W)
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
  logic job_accept;
  logic busy;

  // Sequencer
  ext_kind_e ext_kind;
  logic [ROM_ADDR_W-1:0] rom_addr;
  logic [ROM_WORD_W-1:0] rom_data;
  logic [LONG_INDEX_W-1:0] long_index;
  fpe_long_t long_data;
  logic [5:0] scale;
  logic issue_a;
  logic [EXT_KIND_W-1:0] ext_code;
  logic [EXT_INDEX_W-1:0] ext_index;
  logic [CH_W-1:0] slot_ch;
  logic slot_present;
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
      .rom_addr    (rom_addr),
      .rom_data    (rom_data),
      .long_index  (long_index),
      .long_data   (long_data),
      .ext_issue   (issue_a),
      .ext_kind    (ext_code),
      .ext_index   (ext_index),
      .slot_ch     (slot_ch),
      .slot_present(slot_present),
      .ext_scale   (scale),
      .ext_value   (ext_value),
      .fpe         (fpe),
      .results     (results),
      .preds       (preds),
      .build       (build),
      .offer       (fixes.valid),
      .take        (fixes.ready),
      .late        (late_bit)
  );

  // Take the job with its bank's mode and the settings read at acceptance
  logic planar_q;
  logic below_q;
  logic [NCO_W-1:0] nco_q;
  logic [31:0] residual_limit_q;
  logic [31:0] norm_limit_q;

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
  logic [CH_IDX_W-1:0] slot_idx;
  logic [CH_IDX_W-1:0] ref_idx;
  ext_kind_e kind_a;
  logic [31:0] operand_a;
  logic [31:0] ref_a;
  logic present_a;

  assign ext_kind = ext_kind_e'(ext_code);
  assign slot_idx = slot_ch[CH_IDX_W-1:0];
  assign ref_idx  = job_q.ref_ch[CH_IDX_W-1:0];

  function automatic logic [5:0] ext_scale(input ext_kind_e kind);
    unique case (kind)
      EXT_REL_X, EXT_REL_Y, EXT_REL_Z: return 6'(ELEM_FRAC);
      EXT_FINE: return 6'(FINE_FRAC);
      EXT_SPEED: return 6'(SPEED_FRAC);
      EXT_NCO: return 6'(NCO_W);
      default: return '0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_a <= EXT_NONE;
    end else begin
      kind_a <= issue_a ? ext_kind : EXT_NONE;
    end
  end

  // Ext source select. Planar mode loads every z as 0, so the program never
  // reads the z coordinates there.
  always_ff @(posedge clk) begin
    if (issue_a) begin
      present_a <= slot_present;
      ref_a <= '0;
      unique case (ext_kind)
        EXT_CONST: begin
          operand_a <= '0;
          if ({1'b0, ext_index} < (EXT_INDEX_W + 1)'(CONSTS_N)) begin
            operand_a <= CONSTS[ext_index[CONST_W-1:0]];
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
          present_a <= slot_present && !planar_q;
          operand_a <= geom.z[job_q.bank][slot_idx];
          ref_a <= geom.z[job_q.bank][ref_idx];
        end
        EXT_FINE: operand_a <= job_q.fine[slot_ch];
        EXT_SPEED: operand_a <= 32'(ucfg.speed[job_q.bank]);
        EXT_NCO: operand_a <= nco_q;
        EXT_PLANAR: operand_a <= 32'(planar_q);
        EXT_SIDE: operand_a <= below_q ? '1 : 32'd1;
        EXT_RESIDUAL_LIMIT: operand_a <= residual_limit_q;
        EXT_NORM_LIMIT: operand_a <= norm_limit_q;
        default: operand_a <= '0;
      endcase
    end
  end

  // Integer forms of the ext sources
  always_comb begin
    unique case (kind_a)
      EXT_REL_X, EXT_REL_Y, EXT_REL_Z: ext_value = present_a ? operand_a - ref_a : '0;
      EXT_FINE: ext_value = present_a ? operand_a : '0;
      EXT_NONE: ext_value = '0;
      default: ext_value = operand_a;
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
