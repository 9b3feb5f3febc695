// One-read one-write RAM wrapper

module lv_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // Macro shape
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned FILE_DEPTH = 128;
  localparam int unsigned FILE_WIDTH = 64;
  localparam bit USE_FILE = DEPTH * WIDTH > FLOP_LIMIT && DEPTH == FILE_DEPTH && WIDTH <= FILE_WIDTH;

  logic read_q;
  logic [WIDTH-1:0] array_rdata;
  logic [WIDTH-1:0] rdata_q;

  // Register the array output once per read
  always_ff @(posedge clk) begin
    read_q <= re;
  end

  always_ff @(posedge clk) begin
    if (read_q) rdata_q <= array_rdata;
  end

  assign rdata = rdata_q;

  if (USE_FILE) begin : g_file
    logic [FILE_WIDTH-1:0] wdata_pad;
    // verilator lint_off UNUSEDSIGNAL
    // Pad columns are written with zeros and never read.
    logic [FILE_WIDTH-1:0] rdata_pad;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata;
    end

    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .ren_in(re),
        .raddr_in(raddr),
        .rdata_out(rdata_pad),
        .wclk(clk),
        .wen_in(we),
        .waddr_in(waddr),
        .wdata_in(wdata_pad),
        .wmask_in({FILE_WIDTH{1'b1}})
    );

    assign array_rdata = rdata_pad[WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write the array
    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    // Read the old word when the write hits the same address
    always_ff @(posedge clk) begin
      if (re) array_rdata <= mem[raddr];
    end
  end

endmodule
