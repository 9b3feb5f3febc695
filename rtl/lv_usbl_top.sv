// Levee-USBL top level

module lv_usbl_top
  import lv_pkg::*;
  import lv_usbl_pkg::*;
#(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter int unsigned MAX_TAPS = 2044,
    localparam int unsigned FRAME_W = INDEX_W + SAMPLE_W * N_CH
) (
    input logic clk,
    input logic rst_n,

    // Sample frames
    input  logic [FRAME_W-1:0] s_axis_tdata,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,

    // Registers
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Direction records
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic        m_axis_tlast,

    output logic irq
);

  localparam int unsigned MIN_READS = 32 * N_CODES;

  // Configuration, array and geometry
  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_usbl_cfg_if #(
      .N_CH(N_CH)
  ) ucfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_fpe_if fpe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Links between units
  lv_stream_if #(
      .payload_t(sample_beat_t)
  ) samples (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(bb_beat_t)
  ) baseband (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(corr_beat_t)
  ) corr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(det_phase_msg_t)
  ) msgs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(job_phase_t)
  ) jobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_job_t)
  ) ujobs (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Front end
  lv_ingest #(
      .N_CH(N_CH)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .cfg(cfg),
      .samples(samples)
  );

  lv_ddc #(
      .N_CH(N_CH)
  ) u_ddc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .samples(samples),
      .baseband(baseband)
  );

  lv_corr #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .MAX_TAPS(MAX_TAPS),
      .MIN_READS(MIN_READS)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .baseband(baseband),
      .corr(corr)
  );

  lv_detect #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .PHASE(1'b1),
      .msg_type(det_phase_msg_t)
  ) u_detect (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .corr (corr),
      .msgs (msgs)
  );

  // Association, unwrap and direction solve
  lv_assoc #(
      .N_CH(N_CH),
      .N_CODES(N_CODES),
      .PHASE(1'b1),
      .MIN_ARRIVALS(USBL_MIN_ARRIVALS),
      .msg_type(det_phase_msg_t),
      .job_type(job_phase_t)
  ) u_assoc (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .geom (geom),
      .msgs (msgs),
      .jobs (jobs)
  );

  lv_usbl_unwrap #(
      .N_CH(N_CH)
  ) u_unwrap (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .jobs (jobs),
      .ujobs(ujobs)
  );

  lv_fpe u_fpe (
      .clk  (clk),
      .rst_n(rst_n),
      .port (fpe)
  );

  lv_usbl_dir #(
      .N_CH(N_CH)
  ) u_dir (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .ucfg (ucfg),
      .geom (geom),
      .ujobs(ujobs),
      .fixes(fixes),
      .fpe  (fpe)
  );

  // Registers, record queue and interrupt
  lv_usbl_regs #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .irq(irq),
      .cfg(cfg),
      .geom(geom),
      .ucfg(ucfg),
      .fixes(fixes)
  );

endmodule
