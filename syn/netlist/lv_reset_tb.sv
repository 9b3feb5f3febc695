// Gate netlist reset from unknown state

`timescale 1ns / 1ps

// Take the Levee-USBL netlist when LV_USBL_TB is defined, as the testbench does
`ifdef LV_USBL_TB
`define LV_RESET_BLOCK lv_usbl_top
`else
`define LV_RESET_BLOCK lv_top
`endif

module lv_reset_tb;

  import lv_pkg::*;

  localparam int unsigned N_CH = 8;
  localparam int unsigned FRAME_W = INDEX_W + SAMPLE_W * N_CH;
  localparam int unsigned RESET_CYCLES = 16;
  parameter int unsigned RUN_CYCLES = 200;
  localparam int unsigned SETTLE_CYCLES = 2;

  logic clk;
  logic rst_n;
  logic [FRAME_W-1:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [63:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic irq;

  `LV_RESET_BLOCK u_dut (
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

  // Run the clock at 450 MHz
  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  logic [5:0] controls;
  assign controls = {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};

  string names[6] = '{"s_axis_tready", "m_axis_tvalid", "m_axis_tlast", "pready", "pslverr", "irq"};
  int unsigned errors;
  int unsigned first_known;
  int unsigned unknown_cycles[6];

  // Report each unknown control output by name
  task automatic check_known(input string phase, input int unsigned cycle);
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      if ($isunknown(controls[5-bit_index])) begin
        errors++;
        unknown_cycles[bit_index]++;
        if (unknown_cycles[bit_index] <= 2)
          $display(
              "reset: %s cycle %0d: %s is %b", phase, cycle, names[bit_index], controls[5-bit_index]
          );
      end
    end
  endtask

  initial begin
    errors = 0;
    first_known = 0;
    foreach (unknown_cycles[index]) unknown_cycles[index] = 0;

    // Hold every handshake idle and leave the data unknown
    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = 'x;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 'x;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
    m_axis_tready = 1'b1;
    $display("reset: netlist starts from unknown state, rst_n low for %0d cycles", RESET_CYCLES);

    // Find the first cycle in reset with every control output known
    for (int unsigned cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      if (first_known == 0 && !$isunknown(controls)) first_known = cycle;
      if (cycle > SETTLE_CYCLES) check_known("in reset", cycle);
    end
    $display("reset: control outputs known %0d cycles into reset", first_known);
    if (first_known == 0) errors++;
    if ({s_axis_tready, m_axis_tvalid, pready, pslverr, irq} !== 5'b00000) begin
      errors++;
      $display("reset: a port offers or accepts a transfer in reset");
    end

    // Release reset and watch the idle block
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #0.5;
      check_known("after reset", cycle);
    end

    // Sum up each output
    foreach (names[index]) begin
      if (unknown_cycles[index] != 0) begin
        $display("reset: %s unknown in %0d of %0d checked cycles", names[index],
                 unknown_cycles[index], RESET_CYCLES - SETTLE_CYCLES + RUN_CYCLES);
      end
    end

    if (errors == 0) begin
      $display("reset: passed, every control output known for %0d cycles after reset", RUN_CYCLES);
    end else begin
      $error("reset: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
