// ============================================================================
// fakeram7_256x32.v : simulation model of the 256x32 SRAM macro
// ============================================================================
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam DEPTH = 256;

  reg [31:0] mem[0:DEPTH-1];

  // As the 256x256 model, the output is unknown after an idle cycle and a
  // write returns the old word.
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
