// Fix queue proof

`define QUEUE_FACT assert

module lv_queue_proof
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 2,
    parameter int unsigned N_CODES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,

    input logic m_axis_tready,
    input logic fixes_valid,
    input fix_t fixes_data
);

  localparam int unsigned COUNT_W = SEQ_W;
  localparam int unsigned BEAT_W = $clog2(FIX_BEATS);
  localparam int unsigned SLOT_W = $clog2(FIX_DEPTH);
  localparam int unsigned PTR_W = SLOT_W + 1;
  localparam int unsigned POS_W = PTR_W + BEAT_W;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned BUFFER_W = $clog2(PREFETCH);
  localparam int unsigned WRITE_CYCLES = FIX_BEATS - 1;
  localparam int unsigned SINCE_W = $clog2(FIX_BEATS + 1);

  typedef logic [FIX_BEATS-1:0][63:0] beats_t;



  // Start from reset
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) first_cycle <= 1'b0;

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  // Register block
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [63:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tlast;
  logic irq;

  lv_cfg_if #(
      .N_CH(N_CH),
      .N_CODES(N_CODES)
  ) cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_geom_if #(
      .N_CH(N_CH)
  ) geom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(fix_t)
  ) fixes (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign cfg.ev_frame = 1'b0;
  assign cfg.ev_stopped = 1'b0;
  assign cfg.ev_gap = 1'b0;
  assign cfg.ev_stale = 1'b0;
  assign cfg.ev_wrap = 1'b0;
  assign cfg.ev_arr_dropped = 1'b0;
  assign cfg.ev_duplicate = 1'b0;
  assign geom.assoc_busy = '0;
  assign geom.solve_busy = '0;
  assign fixes.valid = fixes_valid;
  assign fixes.data = fixes_data;

  lv_regs #(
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
      .fixes(fixes)
  );

  // Record layout on m_axis
  function automatic beats_t record_beats(input fix_t fix, input logic [SEQ_W-1:0] seq);
    beats_t beats;
    beats[0] = {seq, fix.mask, 1'b0, fix.ref_ch, fix.bank, fix.code, fix.count, fix.status};
    beats[1] = 64'(fix.t_ref);
    beats[2] = {fix.y, fix.x};
    beats[3] = {fix.range, fix.z};
    for (int pair = 0; pair < MAX_CH / 2; pair++) begin
      beats[4+pair] = {fix.dt[2*pair+1], fix.dt[2*pair]};
    end
    return beats;
  endfunction

  // Pick one record and one of its beats
  logic [COUNT_W-1:0] watch_record;
  logic [ BEAT_W-1:0] watch_beat;

  always_ff @(posedge clk) begin
    watch_record <= watch_record;
    watch_beat   <= watch_beat;
  end

  // Count records in and beats out
  logic fix_accept;
  logic beat_leaves;
  logic [COUNT_W-1:0] accepted;
  logic [COUNT_W+BEAT_W-1:0] beats_out;
  logic [COUNT_W-1:0] out_record;
  logic [BEAT_W-1:0] out_beat;
  logic [COUNT_W-1:0] held;
  logic [SINCE_W-1:0] since_accept;
  logic [63:0] watch_data;
  beats_t incoming;

  assign fix_accept = fixes.valid && fixes.ready;
  assign beat_leaves = m_axis_tvalid && m_axis_tready;
  assign out_record = beats_out[COUNT_W+BEAT_W-1:BEAT_W];
  assign out_beat = beats_out[BEAT_W-1:0];
  assign held = accepted - out_record;
  assign incoming = record_beats(fixes.data, accepted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      beats_out <= '0;
      since_accept <= SINCE_W'(FIX_BEATS);
    end else begin
      if (fix_accept) accepted <= accepted + 1'b1;
      if (beat_leaves) beats_out <= beats_out + 1'b1;
      if (fix_accept) since_accept <= '0;
      else if (since_accept != SINCE_W'(FIX_BEATS)) since_accept <= since_accept + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fix_accept && accepted == watch_record) watch_data <= incoming[watch_beat];
  end

  // Check every beat that leaves
  logic watch_leaves;

  assign watch_leaves = beat_leaves && out_record == watch_record && out_beat == watch_beat;

  always @(posedge clk) begin
    if (rst_n && beat_leaves) begin
      assert (held != '0);
      assert (m_axis_tlast == (out_beat == BEAT_W'(FIX_BEATS - 1)));
    end
    if (rst_n && watch_leaves) begin
      assert (m_axis_tdata == watch_data);
    end
  end

  // Refuse records only when full or while the last one is written
  always @(posedge clk) begin
    if (rst_n) begin
      assert (held <= COUNT_W'(FIX_DEPTH));
      assert (fixes.ready || held == COUNT_W'(FIX_DEPTH) || since_accept < SINCE_W'(WRITE_CYCLES));
    end
  end

  `include "lv_queue_state.svh"

  // Reach a stalled port with records waiting behind it
  always @(posedge clk) begin
    if (rst_n) begin
      cover (m_axis_tvalid && !m_axis_tready && held == COUNT_W'(3) && fixes.valid);
      cover (beat_leaves && m_axis_tlast && held == COUNT_W'(2));
    end
  end

endmodule
