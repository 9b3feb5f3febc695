// Direction record queue proof

// The release task takes the queue facts that the prove task proves as given
`ifdef RECORD_RELEASE
`define QUEUE_FACT assume
`else
`define QUEUE_FACT assert
`endif

module lv_record_proof
  import lv_pkg::*;
  import lv_usbl_pkg::*;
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
    input logic [BANKS-1:0] solve_busy,
    input logic [BANKS-1:0] unwrap_busy,

    input logic      offer,
    input usbl_fix_t offer_data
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

  // Least lead of an on-time record over its release cycle when it is taken
  localparam int unsigned LEAD_MIN = 12;
  // Widest spread of release cycles, far inside the half range of the cycle count
  localparam logic signed [CYCLE_W-1:0] SPREAD = CYCLE_W'(1) << 29;

  typedef logic [FIX_BEATS-1:0][63:0] beats_t;
  typedef logic signed [CYCLE_W-1:0] lag_t;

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

  lv_usbl_cfg_if #(
      .N_CH(N_CH)
  ) ucfg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  lv_stream_if #(
      .payload_t(usbl_fix_t)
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
  assign geom.solve_busy = solve_busy;
  assign ucfg.unwrap_busy = unwrap_busy;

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

  // Stand in for the unwrap and the direction solve
  // A record is held with its contents until the queue takes it, and carries
  // LATE when the queue refused its first offer, as the direction solve does.
  logic offer_held;
  logic refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
      refused <= 1'b0;
    end else begin
      offer_held <= fixes.valid && !fixes.ready;
      if (fixes.valid && !offer_held) refused <= !fixes.ready;
    end
  end

  always_comb begin
    fixes.data = offer_data;
    fixes.data.status[UST_LATE] = offer_held ? refused : !fixes.ready;
  end

  assign fixes.valid = offer;

  usbl_fix_t last_offer;

  always_ff @(posedge clk) last_offer <= offer_data;

  always_comb begin
    if (offer_held) assume (offer && offer_data == last_offer);
  end

  // Record layout on m_axis
  function automatic beats_t record_beats(input usbl_fix_t fix, input logic [SEQ_W-1:0] seq);
    beats_t beats;
    beats[0] = {seq, fix.mask, fix.planar, fix.ref_ch, fix.bank, fix.code, fix.count, fix.status};
    beats[1] = 64'(fix.t_ref);
    beats[2] = {fix.uy, fix.ux};
    beats[3] = {fix.rho, fix.uz};
    for (int pair = 0; pair < MAX_CH / 2; pair++) begin
      beats[4+pair] = {fix.fine[2*pair+1], fix.fine[2*pair]};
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
  cycle_t cycle;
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

  assign cycle = cfg.cycle;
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

  // Release cycles follow the close order
  // Closes leave association in order, so release cycles never fall from one
  // record to the next while records wait for release. Every record reaches
  // the queue within 2**29 cycles of its release cycle, early or late. The
  // prove task leaves release cycles free.
  cycle_t last_release;
  logic any_release;
  lag_t offer_lead;

  assign offer_lead = lag_t'(fixes.data.release_cycle - cycle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_release <= 1'b0;
    end else if (fix_accept) begin
      any_release <= 1'b1;
      last_release <= fixes.data.release_cycle;
    end
  end

`ifdef RECORD_RELEASE
  always_comb begin
    if (rst_n && fixes.valid) begin
      assume (offer_lead <= SPREAD && offer_lead >= -SPREAD);
      if (u_regs.u_queue.release_ptr != u_regs.u_queue.tail_ptr) begin
        assume (lag_t'(fixes.data.release_cycle - last_release) >= 0);
        assume (lag_t'(fixes.data.release_cycle - last_release) <= SPREAD);
      end
    end
  end
`endif

  // Follow the release of the watched record
  // The due flag is kept once the release cycle has passed, so a record that
  // waits on a stalled port for longer than the spread stays due.
  cycle_t watch_release;
  logic watch_on_time;
  logic watch_passed;
  logic watch_due;
  logic watch_in;
  logic watch_head;

  assign watch_due = watch_passed || cycle == watch_release;

  always_ff @(posedge clk) begin
    if (fix_accept && accepted == watch_record) begin
      watch_release <= fixes.data.release_cycle;
      watch_on_time <= offer_lead >= lag_t'(LEAD_MIN);
      watch_passed <= offer_lead <= 0;
    end else begin
      if (cycle == watch_release) watch_passed <= 1'b1;
    end
  end

  assign watch_in = (watch_record - out_record) < held;
  assign watch_head = rst_n && watch_in && out_record == watch_record && out_beat == '0;

  // Check every beat that leaves and the first beat of the watched record
  logic watch_leaves;

  assign watch_leaves = beat_leaves && out_record == watch_record && out_beat == watch_beat;

  always @(posedge clk) begin
    if (rst_n && beat_leaves) begin
      `QUEUE_FACT (held != '0);
      `QUEUE_FACT (m_axis_tlast == (out_beat == BEAT_W'(FIX_BEATS - 1)));
    end
`ifndef RECORD_RELEASE
    if (rst_n && watch_leaves) begin
      assert (m_axis_tdata == watch_data);
    end
`else
    if (watch_head && m_axis_tvalid) begin
      assert (watch_due);
    end
    if (watch_head && watch_on_time && watch_due) begin
      assert (m_axis_tvalid);
    end
`endif
  end

  // Refuse records only when full or while the last one is written
  always @(posedge clk) begin
    if (rst_n) begin
      `QUEUE_FACT (held <= COUNT_W'(FIX_DEPTH));
      `QUEUE_FACT (fixes.ready || held == COUNT_W'(FIX_DEPTH) || since_accept < SINCE_W'(WRITE_CYCLES));
    end
  end

`ifdef RECORD_RELEASE
`define QUEUE_STATE_NO_DATA
`endif
  `include "lv_queue_state.svh"

  // Reach a stalled port with records waiting and a record held to its release
  always @(posedge clk) begin
    if (rst_n) begin
      cover (m_axis_tvalid && !m_axis_tready && held == COUNT_W'(3) && fixes.valid);
      cover (watch_head && watch_on_time && !m_axis_tvalid && buffer_level != '0);
      cover (fix_accept && fixes.data.status[UST_LATE]);
    end
  end

endmodule
