// ============================================================================
// fakeram7_256x256.v : simulation model of the 256x256 SRAM macro
// ============================================================================
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam DEPTH = 256;

  reg [255:0] mem[0:DEPTH-1];

  // The macro does not hold its output. A write returns the old word and an
  // idle cycle leaves it unknown, so a consumer that reads late shows up in
  // simulation.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
