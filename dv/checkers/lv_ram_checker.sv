// RAM wrapper checker

module lv_ram_checker #(
    parameter  int unsigned DEPTH  = 2048,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic re,
    input logic we,
    input logic [ADDR_W-1:0] raddr,
    input logic [ADDR_W-1:0] waddr
);

  logic raddr_ok;
  logic waddr_ok;

  assign raddr_ok = !$isunknown(raddr) && (ADDR_W + 1)'(raddr) < (ADDR_W + 1)'(DEPTH);
  assign waddr_ok = !$isunknown(waddr) && (ADDR_W + 1)'(waddr) < (ADDR_W + 1)'(DEPTH);

  // Addresses known and in range when used
  a_read_addr :
  assert property (@(posedge clk) re |-> raddr_ok)
  else $error("RAM read address unknown or out of range");

  a_write_addr :
  assert property (@(posedge clk) we |-> waddr_ok)
  else $error("RAM write address unknown or out of range");

endmodule
