// Top-level port checker

module lv_top_checker
  import lv_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axis_tvalid,
    input logic s_axis_tready,

    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [          31:0] prdata,
    input logic                  pready,
    input logic                  pslverr,

    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,

    input logic irq
);

  localparam int unsigned BEAT_W = $clog2(FIX_BEATS);

  logic setup;
  logic access;
  logic [BEAT_W-1:0] beat;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  // Count beats within a record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      beat <= m_axis_tlast ? '0 : beat + 1'b1;
    end
  end

  // Stay quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !m_axis_tvalid && !pready && !pslverr
      && !irq)
  else $error("port active in reset");

  // Follow an APB setup phase with its access phase
  a_apb_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("apb setup not followed by access");

  a_apb_enable :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(setup))
  else $error("apb access without setup");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("apb request changed between setup and access");

  // Answer in the access phase only, without wait states
  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pready == access)
  else $error("pready outside the access phase");

  a_apb_error :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access)
  else $error("pslverr outside the access phase");

  // Skip the first cycle after reset, where prdata has taken its reset value. A reset can last a
  // single edge, and $past then gives the value from before the reset.
  a_apb_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      setup
  ) |-> $stable(
      prdata
  ))
  else $error("prdata changed outside a setup phase");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pwrite |-> !$isunknown(prdata))
  else $error("prdata unknown in a read");

  // Hold an offered beat until it is taken
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("m_axis dropped tvalid before tready");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("m_axis changed a stalled beat");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_axis_tvalid
  ) && (!m_axis_tvalid || !$isunknown(
      {m_axis_tdata, m_axis_tlast}
  )))
  else $error("m_axis unknown");

  // Close every record on its eighth beat
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat == BEAT_W'(FIX_BEATS - 1)))
  else $error("tlast on beat %0d", beat);

  // Offer nothing in the first cycle after reset
  a_first_cycle :
  assert property (@(posedge clk) $rose(rst_n) |-> !m_axis_tvalid && !irq)
  else $error("output active in the first cycle after reset");

  a_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("s_axis dropped tvalid before tready");

  a_in_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      s_axis_tready
  ) && !$isunknown(
      irq
  ))
  else $error("s_axis_tready or irq unknown");

  // Cover
  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  // Reset while a record is leaving. The flag starts at 0 so that the fall of rst_n at power-up,
  // with the ports still unknown, is not counted.
  logic released;

  initial released = 1'b0;

  always @(posedge clk) begin
    if (rst_n) released <= 1'b1;
  end

  c_reset_mid_record :
  cover property (@(posedge clk) released && $fell(rst_n) && $past(m_axis_tvalid || beat != '0));

  c_input_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready);

endmodule
