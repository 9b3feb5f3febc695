// Flop FIFO with valid/ready ports

module lv_fifo #(
    parameter type payload_t = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic     in_valid,
    output logic     in_ready,
    input  payload_t in_data,

    output logic     out_valid,
    input  logic     out_ready,
    output payload_t out_data,

    output logic [LEVEL_W-1:0] level
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  payload_t entries[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic push;
  logic pop;

  assign in_ready = level < LEVEL_W'(DEPTH);
  assign out_valid = level != '0;
  assign out_data = entries[read_ptr];
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Advance pointers
  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      level <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      level <= level + LEVEL_W'(push) - LEVEL_W'(pop);
    end
  end

  // Store entries
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= in_data;
  end

endmodule
