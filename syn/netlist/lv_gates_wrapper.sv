// Gate netlist in the place of its top

// Wrap the Levee-USBL netlist when LV_USBL_TB is defined, as the testbench does
`ifdef LV_USBL_TB
`define LV_GATES_BLOCK lv_usbl_top
`define LV_GATES_NETLIST lv_usbl_top_gates
`else
`define LV_GATES_BLOCK lv_top
`define LV_GATES_NETLIST lv_top_gates
`endif

module `LV_GATES_BLOCK
  import lv_pkg::*;
#(
    parameter int unsigned N_CH = 8,
    parameter int unsigned N_CODES = 8,
    parameter int unsigned MAX_TAPS = 2044,
    localparam int unsigned FRAME_W = INDEX_W + SAMPLE_W * N_CH
) (
    input logic clk,
    input logic rst_n,

    input  logic [FRAME_W-1:0] s_axis_tdata,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,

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

    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic        m_axis_tlast,

    output logic irq
);

  // Refuse parameters other than those synthesized
  if (N_CH != 8 || N_CODES != 8 || MAX_TAPS != 2044) begin : g_size
    $fatal(1, "the gate netlist is synthesized at N_CH 8, N_CODES 8, MAX_TAPS 2044 only");
  end

  `LV_GATES_NETLIST u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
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
      .irq(irq)
  );

endmodule
