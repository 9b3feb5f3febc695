// Single-port RAM wrapper

module lv_ram_sp #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 39,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Macro shapes
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned WIDE_DEPTH = 2048;
  localparam int unsigned WIDE_WIDTH = 39;
  localparam int unsigned SHALLOW_DEPTH = 64;
  localparam int unsigned SHALLOW_WIDTH = 256;
  localparam bit ON_MACRO = DEPTH * WIDTH > FLOP_LIMIT;
  localparam bit USE_WIDE = ON_MACRO && DEPTH == WIDE_DEPTH;
  localparam bit USE_SHALLOW = ON_MACRO && DEPTH == SHALLOW_DEPTH;

  logic read_q;
  logic [WIDTH-1:0] array_rdata;
  logic [WIDTH-1:0] rdata_q;

  // Register the array output once per read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= ce && !we;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) rdata_q <= array_rdata;
  end

  assign rdata = rdata_q;

  if (USE_WIDE) begin : g_wide
    localparam int unsigned MACROS = (WIDTH + WIDE_WIDTH - 1) / WIDE_WIDTH;

    logic [MACROS*WIDE_WIDTH-1:0] wd_pad;
    // verilator lint_off UNUSEDSIGNAL
    // Pad columns of the last macro are written with zeros and never read.
    logic [MACROS*WIDE_WIDTH-1:0] rd_pad;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      wd_pad = '0;
      wd_pad[WIDTH-1:0] = wdata;
    end

    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      fakeram7_2048x39 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wd_pad[m*WIDE_WIDTH+:WIDE_WIDTH]),
          .rd_out(rd_pad[m*WIDE_WIDTH+:WIDE_WIDTH])
      );
    end

    assign array_rdata = rd_pad[WIDTH-1:0];
  end else if (USE_SHALLOW) begin : g_shallow
    localparam int unsigned MACROS = (WIDTH + SHALLOW_WIDTH - 1) / SHALLOW_WIDTH;

    logic [MACROS*SHALLOW_WIDTH-1:0] wd_pad;
    // verilator lint_off UNUSEDSIGNAL
    // Pad columns of the last macro are written with zeros and never read.
    logic [MACROS*SHALLOW_WIDTH-1:0] rd_pad;
    // verilator lint_on UNUSEDSIGNAL

    always_comb begin
      wd_pad = '0;
      wd_pad[WIDTH-1:0] = wdata;
    end

    for (genvar m = 0; m < MACROS; m++) begin : g_macro
      fakeram7_64x256 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wd_pad[m*SHALLOW_WIDTH+:SHALLOW_WIDTH]),
          .rd_out(rd_pad[m*SHALLOW_WIDTH+:SHALLOW_WIDTH])
      );
    end

    assign array_rdata = rd_pad[WIDTH-1:0];
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    // Write, or read into the array register like the macro
    always_ff @(posedge clk) begin
      if (ce) begin
        if (we) mem[addr] <= wdata;
        else array_rdata <= mem[addr];
      end
    end
  end

endmodule
