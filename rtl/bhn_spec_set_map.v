// ============================================================================
// bhn_spec_set_map.v : one marker bit per set holding speculation
// ============================================================================
module bhn_spec_set_map #(
    parameter SETS = 2048
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    mark_valid,
    input  wire [$clog2(SETS)-1:0] mark_set,
    input  wire                    clear_valid,
    input  wire [$clog2(SETS)-1:0] clear_set,
    output wire [        SETS-1:0] map
);

  reg [SETS-1:0] map_reg;
  reg [SETS-1:0] map_next;

  always @(*) begin
    map_next = map_reg;
    if (clear_valid) begin
      map_next[clear_set] = 1'b0;
    end
    if (mark_valid) begin
      map_next[mark_set] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      map_reg <= {SETS{1'b0}};
    end else begin
      map_reg <= map_next;
    end
  end

  assign map = map_reg;

endmodule
