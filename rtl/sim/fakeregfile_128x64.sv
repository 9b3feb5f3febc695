// ASAP7 fakeregfile_128x64 simulation model

module fakeregfile_128x64 #(
    localparam int unsigned WORDS  = 128,
    localparam int unsigned ADDR_W = 7,
    localparam int unsigned DATA_W = 64
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [DATA_W-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [DATA_W-1:0] wdata_in,
    input  logic [DATA_W-1:0] wmask_in
);

  logic [DATA_W-1:0] mem[WORDS];

  // Write the bits selected by the mask
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // Read into the output register, which holds between reads
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
