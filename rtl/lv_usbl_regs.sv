// Levee-USBL register block

module lv_usbl_regs
  import lv_pkg::*;
  import lv_usbl_pkg::*;
#(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    // The register map has no protected region, so the protection bits are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Direction records
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic        m_axis_tlast,

    output logic irq,

    lv_cfg_if.regs      cfg,
    lv_geom_if.regs     geom,
    lv_usbl_cfg_if.regs ucfg,
    lv_stream_if.sink   fixes
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned COUNT_W = $clog2(FIX_DEPTH + 1);
  localparam int unsigned BEAT_DATA_W = 64;
  localparam int unsigned FINE_BEAT = 4;
  localparam int unsigned INDEX_SEL_W = 3;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [FIX_BEATS-1:0][BEAT_DATA_W-1:0] record_t;

  typedef enum logic [2:0] {
    EXT_NONE,
    EXT_MARGIN_LIMIT,
    EXT_ARRAY,
    EXT_RESIDUAL_LIMIT,
    EXT_NORM_LIMIT,
    EXT_PHASE_TRIM
  } ext_sel_e;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [MAX_CH-1:0] mask;
    logic planar;
    logic [CH_W-1:0] ref_ch;
    logic bank;
    logic [CODE_W-1:0] code;
    logic [3:0] count;
    logic [STATUS_W-1:0] status;
  } head_beat_t;

  // Lay out a record as its beats, the sequence number left to the queue
  // The release cycle is kept in flops beside the memory and is not part of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t pack_record(input usbl_fix_t fix);
    record_t record;
    head_beat_t head;
    head.seq = '0;
    head.mask = fix.mask;
    head.planar = fix.planar;
    head.ref_ch = fix.ref_ch;
    head.bank = fix.bank;
    head.code = fix.code;
    head.count = fix.count;
    head.status = fix.status;
    record[0] = head;
    record[1] = BEAT_DATA_W'(fix.t_ref);
    record[2] = {fix.uy, fix.ux};
    record[3] = {fix.rho, fix.uz};
    for (int pair = 0; pair < MAX_CH / 2; pair++) begin
      record[FINE_BEAT+pair] = {fix.fine[2*pair+1], fix.fine[2*pair]};
    end
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Shadowed geometry of the shared file
  logic [N_CH-1:0][COORD_W-1:0] shadow_x;
  logic [N_CH-1:0][COORD_W-1:0] shadow_y;
  logic [N_CH-1:0][COORD_W-1:0] shadow_z;
  logic [SPEED_W-1:0] shadow_speed;
  logic [APERTURE_W-1:0] shadow_aperture;
  logic commit;
  logic geom_pending;
  logic bank_load;
  logic bank_target;

  // Array registers of this block
  logic [N_CH-1:0] shadow_mask;
  logic shadow_planar;
  logic shadow_below;
  logic [N_CH-1:0][TURN_W-1:0] shadow_trim;
  logic [MARGIN_W-1:0] margin_limit;
  logic [31:0] residual_limit;
  logic [31:0] norm_limit;

  // Decode of this block's registers
  ext_sel_e ext_sel;
  logic [INDEX_SEL_W-1:0] ext_index;
  logic ext_hit;
  word_t ext_read_data;
  logic write;
  word_t merged;

  // Record queue
  record_t fix_beats;
  logic [COUNT_W-1:0] records;
  logic [COUNT_W-1:0] released;
  logic record_written;
  logic record_late;

  // Stop the build if the element registers leave the shared geometry decode
  if (REG_ELEM_X != REG_GEOM_X || REG_ELEM_Y != REG_GEOM_Y || REG_ELEM_Z != REG_GEOM_Z
      || ELEM_W != COORD_W) begin : g_elem_map
    $error("element registers differ from the shared geometry registers");
  end

  // Decode the registers beyond the shared map
  always_comb begin
    ext_sel   = EXT_NONE;
    ext_index = '0;

    if (paddr[1:0] == 2'b00) begin
      case (paddr)
        REG_MARGIN_LIMIT: ext_sel = EXT_MARGIN_LIMIT;
        REG_ARRAY: ext_sel = EXT_ARRAY;
        REG_RESIDUAL_LIMIT: ext_sel = EXT_RESIDUAL_LIMIT;
        REG_NORM_LIMIT: ext_sel = EXT_NORM_LIMIT;
        default: ext_sel = EXT_NONE;
      endcase

      if (paddr[11:5] == REG_PHASE_TRIM[11:5] && 32'(paddr[4:2]) < N_CH) begin
        ext_sel   = EXT_PHASE_TRIM;
        ext_index = paddr[4:2];
      end
    end
  end

  assign ext_hit = ext_sel != EXT_NONE;

  // Select the read value
  always_comb begin
    ext_read_data = '0;
    case (ext_sel)
      EXT_MARGIN_LIMIT: ext_read_data = WORD_W'(margin_limit);
      EXT_ARRAY: begin
        ext_read_data[N_CH-1:0] = shadow_mask;
        ext_read_data[ARRAY_PLANAR] = shadow_planar;
        ext_read_data[ARRAY_BELOW] = shadow_below;
      end
      EXT_RESIDUAL_LIMIT: ext_read_data = residual_limit;
      EXT_NORM_LIMIT: ext_read_data = norm_limit;
      EXT_PHASE_TRIM: begin
        for (int ch = 0; ch < N_CH; ch++) begin
          if (ext_index == INDEX_SEL_W'(ch)) ext_read_data = WORD_W'(shadow_trim[ch]);
        end
      end
      default: ext_read_data = '0;
    endcase
  end

  // Shared registers, interrupt and counters
  lv_regs_core #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .ID_WORD(USBL_BLOCK_ID),
      .MAJOR(USBL_RELEASE_MAJOR),
      .MINOR(USBL_RELEASE_MINOR)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .ext_hit(ext_hit),
      .ext_read_only(1'b0),
      .ext_static(1'b0),
      .ext_read_data(ext_read_data),
      .write(write),
      .merged(merged),
      .shadow_x(shadow_x),
      .shadow_y(shadow_y),
      .shadow_z(shadow_z),
      .shadow_speed(shadow_speed),
      .shadow_aperture(shadow_aperture),
      .commit(commit),
      .geom_pending(geom_pending),
      .current(geom.current),
      .records(records),
      .released(released),
      .record_written(record_written),
      .record_late(record_late),
      .irq(irq),
      .cfg(cfg)
  );

  // Live limits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      margin_limit <= MARGIN_LIMIT_DEFAULT;
      residual_limit <= RESIDUAL_LIMIT_DEFAULT;
      norm_limit <= NORM_LIMIT_DEFAULT;
    end else if (write) begin
      unique case (ext_sel)
        EXT_MARGIN_LIMIT: margin_limit <= merged[MARGIN_W-1:0];
        EXT_RESIDUAL_LIMIT: residual_limit <= merged;
        EXT_NORM_LIMIT: norm_limit <= merged;
        default: ;
      endcase
    end
  end

  // Shadowed array registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_mask   <= '0;
      shadow_planar <= 1'b0;
      shadow_below  <= 1'b0;
      shadow_trim   <= '0;
    end else if (write) begin
      unique case (ext_sel)
        EXT_ARRAY: begin
          shadow_mask   <= merged[N_CH-1:0];
          shadow_planar <= merged[ARRAY_PLANAR];
          shadow_below  <= merged[ARRAY_BELOW];
        end
        EXT_PHASE_TRIM: begin
          for (int ch = 0; ch < N_CH; ch++) begin
            if (ext_index == INDEX_SEL_W'(ch)) shadow_trim[ch] <= merged[TURN_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // Geometry banks, held also by jobs inside the unwrap
  lv_regs_geom #(
      .N_CH(N_CH)
  ) u_geom (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .shadow_x(shadow_x),
      .shadow_y(shadow_y),
      .shadow_z(shadow_z),
      .shadow_speed(shadow_speed),
      .shadow_aperture(shadow_aperture),
      .extra_busy(ucfg.unwrap_busy),
      .pending(geom_pending),
      .load(bank_load),
      .target(bank_target),
      .geom(geom)
  );

  // Copy the array registers into the bank with the coordinates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ucfg.elem_mask <= '0;
      ucfg.planar <= '0;
      ucfg.below <= '0;
      ucfg.trim <= '0;
      ucfg.speed <= '0;
    end else if (bank_load) begin
      ucfg.elem_mask[bank_target] <= shadow_mask;
      ucfg.planar[bank_target] <= shadow_planar;
      ucfg.below[bank_target] <= shadow_below;
      ucfg.trim[bank_target] <= shadow_trim;
      ucfg.speed[bank_target] <= shadow_speed;
    end
  end

  assign ucfg.margin_limit = margin_limit;
  assign ucfg.residual_limit = residual_limit;
  assign ucfg.norm_limit = norm_limit;

  // Record queue
  assign fix_beats = pack_record(fixes.data);

  lv_regs_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cfg.cycle),
      .in_valid(fixes.valid),
      .in_ready(fixes.ready),
      .in_beats(fix_beats),
      .in_release(fixes.data.release_cycle),
      .in_late(fixes.data.status[UST_LATE]),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .records(records),
      .released(released),
      .record_written(record_written),
      .record_late(record_late)
  );

endmodule
