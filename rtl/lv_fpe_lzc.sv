// Leading-zero counter

module lv_fpe_lzc #(
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value,
    output logic [COUNT_W-1:0] count
);

  // Pad with ones below the value, so a zero value counts WIDTH
  localparam int unsigned PADDED_W = 1 << COUNT_W;
  localparam int unsigned PAD_W = PADDED_W - WIDTH;

  logic [PADDED_W-1:0] padded;
  logic [PADDED_W-1:0] node_zero [COUNT_W+1];
  logic [ COUNT_W-1:0] node_count[COUNT_W+1] [PADDED_W];

  assign padded = {value, {PAD_W{1'b1}}};

  // Merge pairs of nodes, most significant first
  always_comb begin
    for (int level = 0; level <= COUNT_W; level++) begin
      node_zero[level] = '0;
      for (int node = 0; node < PADDED_W; node++) begin
        node_count[level][node] = '0;
      end
    end
    for (int node = 0; node < PADDED_W; node++) begin
      node_zero[0][node] = !padded[PADDED_W-1-node];
    end
    for (int level = 0; level < COUNT_W; level++) begin
      for (int node = 0; node < (PADDED_W >> (level + 1)); node++) begin
        node_zero[level+1][node] = node_zero[level][2*node] && node_zero[level][2*node+1];
        if (node_zero[level][2*node]) begin
          node_count[level+1][node] = node_count[level][2*node+1] | (COUNT_W'(1) << level);
        end else begin
          node_count[level+1][node] = node_count[level][2*node];
        end
      end
    end
  end

  assign count = node_count[COUNT_W][0];

endmodule
