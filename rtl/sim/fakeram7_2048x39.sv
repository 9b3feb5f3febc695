// ASAP7 fakeram7_2048x39 simulation model

module fakeram7_2048x39 #(
    localparam int unsigned WORDS  = 2048,
    localparam int unsigned ADDR_W = 11,
    localparam int unsigned DATA_W = 39
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [DATA_W-1:0] wd_in,
    output logic [DATA_W-1:0] rd_out
);

  logic [DATA_W-1:0] mem[WORDS];

  // Write, or read into the output register
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
