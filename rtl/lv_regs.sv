// Register block

module lv_regs
  import lv_pkg::*;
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

    // Fix records
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic        m_axis_tlast,

    output logic irq,

    lv_cfg_if.regs    cfg,
    lv_geom_if.regs   geom,
    lv_stream_if.sink fixes
);

  localparam int unsigned COUNT_W = $clog2(FIX_DEPTH + 1);
  localparam int unsigned BEAT_DATA_W = 64;
  localparam int unsigned DT_BEAT = 4;

  typedef logic [FIX_BEATS-1:0][BEAT_DATA_W-1:0] record_t;

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [MAX_CH-1:0] mask;
    logic reserved;
    logic [CH_W-1:0] ref_ch;
    logic bank;
    logic [CODE_W-1:0] code;
    logic [3:0] count;
    logic [STATUS_W-1:0] status;
  } head_beat_t;

  // Lay out a record as its beats, the sequence number left to the queue
  // The release cycle is kept in flops beside the memory and is not part of the record.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic record_t pack_record(input fix_t fix);
    record_t record;
    head_beat_t head;
    head.seq = '0;
    head.mask = fix.mask;
    head.reserved = 1'b0;
    head.ref_ch = fix.ref_ch;
    head.bank = fix.bank;
    head.code = fix.code;
    head.count = fix.count;
    head.status = fix.status;
    record[0] = head;
    record[1] = BEAT_DATA_W'(fix.t_ref);
    record[2] = {fix.y, fix.x};
    record[3] = {fix.range, fix.z};
    for (int pair = 0; pair < MAX_CH / 2; pair++) begin
      record[DT_BEAT+pair] = {fix.dt[2*pair+1], fix.dt[2*pair]};
    end
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Shadowed geometry
  logic [N_CH-1:0][COORD_W-1:0] shadow_x;
  logic [N_CH-1:0][COORD_W-1:0] shadow_y;
  logic [N_CH-1:0][COORD_W-1:0] shadow_z;
  logic [SPEED_W-1:0] shadow_speed;
  logic [APERTURE_W-1:0] shadow_aperture;
  logic commit;
  logic geom_pending;

  // The banks of this block hold the geometry alone, so the load strobe is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic bank_load;
  logic bank_target;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fix queue
  record_t fix_beats;
  logic [COUNT_W-1:0] records;
  logic [COUNT_W-1:0] released;
  logic record_written;
  logic record_late;

  // Every register of this block is in the shared file.
  /* verilator lint_off UNUSEDSIGNAL */
  logic write;
  logic [31:0] merged;
  /* verilator lint_on UNUSEDSIGNAL */

  // Registers, interrupt and counters
  lv_regs_core #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .ID_WORD(BLOCK_ID),
      .MAJOR(RELEASE_MAJOR),
      .MINOR(RELEASE_MINOR)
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
      .ext_hit(1'b0),
      .ext_read_only(1'b0),
      .ext_static(1'b0),
      .ext_read_data('0),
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

  // Geometry banks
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
      .extra_busy('0),
      .pending(geom_pending),
      .load(bank_load),
      .target(bank_target),
      .geom(geom)
  );

  // Fix queue
  assign fix_beats = pack_record(fixes.data);

  lv_regs_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cfg.cycle),
      .in_valid(fixes.valid),
      .in_ready(fixes.ready),
      .in_beats(fix_beats),
      .in_release(fixes.data.release_cycle),
      .in_late(fixes.data.status[ST_LATE]),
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
