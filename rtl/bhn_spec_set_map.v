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

  localparam SET_W = $clog2(SETS);

  // A mark or clear waits one cycle in the pending registers before it reaches
  // map_reg, so the late mark decision loads a few flops rather than every bit
  // of the map. The map output applies the pending update, so a mark or clear
  // still shows in the cycle after it arrives.
  reg             mark_pending_reg;
  reg [SET_W-1:0] mark_pending_set_reg;
  reg             clear_pending_reg;
  reg [SET_W-1:0] clear_pending_set_reg;

  reg [ SETS-1:0] map_reg;
  reg [ SETS-1:0] map_now;

  // Map with the pending update
  always @(*) begin
    map_now = map_reg;
    if (clear_pending_reg) begin
      map_now[clear_pending_set_reg] = 1'b0;
    end
    if (mark_pending_reg) begin
      map_now[mark_pending_set_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_pending_reg  <= 1'b0;
      clear_pending_reg <= 1'b0;
      map_reg           <= {SETS{1'b0}};
    end else begin
      mark_pending_reg  <= mark_valid;
      clear_pending_reg <= clear_valid;
      map_reg           <= map_now;
    end
  end

  always @(posedge clk) begin
    mark_pending_set_reg  <= mark_set;
    clear_pending_set_reg <= clear_set;
  end

  assign map = map_now;

endmodule
