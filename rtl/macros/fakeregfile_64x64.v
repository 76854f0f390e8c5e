// ============================================================================
// fakeregfile_64x64.v : simulation model of the 64x64 register file macro
// ============================================================================
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 5:0] raddr_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  localparam DEPTH = 64;

  reg [63:0] mem[0:DEPTH-1];

  // A read of the row written on the same edge returns the old word. The
  // macro does not hold its output, so it goes unknown after any cycle
  // without a read and a late consumer shows up in simulation.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Bit-masked write, mask bit 1 writes
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
