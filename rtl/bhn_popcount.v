// ============================================================================
// bhn_popcount.v : balanced adder tree population count
// ============================================================================
module bhn_popcount #(
    parameter WIDTH = 64
) (
    input  wire [          WIDTH-1:0] in_vec,
    output wire [$clog2(WIDTH+1)-1:0] count
);

  localparam CNT_W = $clog2(WIDTH + 1);
  localparam LEAVES = 1 << $clog2(WIDTH);

  // ==========================================================================
  // Adder tree
  // ==========================================================================
  // Leaves are padded to a power of two, and node k sums nodes 2k and 2k+1.
  wire [CNT_W-1:0] node[1:2*LEAVES-1];

  genvar g;
  generate
    for (g = 0; g < LEAVES; g = g + 1) begin : g_leaf
      if (g < WIDTH) begin : g_bit
        assign node[LEAVES+g] = {{(CNT_W - 1) {1'b0}}, in_vec[g]};
      end else begin : g_pad
        assign node[LEAVES+g] = {CNT_W{1'b0}};
      end
    end
    for (g = 1; g < LEAVES; g = g + 1) begin : g_sum
      assign node[g] = node[2*g] + node[2*g+1];
    end
  endgenerate

  assign count = node[1];

endmodule
