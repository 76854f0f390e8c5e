// ============================================================================
// bhn_dma_check.v : DMA address, burst and size checks
// ============================================================================
`include "bhn_defs.vh"

module bhn_dma_check (
    input  wire [8:0] addr_low,
    input  wire [7:0] len,
    input  wire [2:0] size,
    input  wire [1:0] burst,
    input  wire [2:0] slice_id,
    output wire [1:0] resp
);

  localparam [1:0] BURST_FIXED = 2'b00;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_MAX = 3'd5;
  localparam [14:0] LINE_BYTES = 15'd64;

  `include "bhn_dma_addr.vh"

  // Span from the aligned start to the end of the last beat
  wire [ 5:0] aligned_offset = bhn_dma_aligned(addr_low[5:0], size);
  wire [14:0] span = {6'd0, {1'b0, len} + 9'd1} << size;
  wire [14:0] last_end = {9'd0, aligned_offset} + span;

  wire        wrong_slice = (addr_low[8:6] != slice_id);
  wire        bad_burst = (burst != BURST_INCR) && !((burst == BURST_FIXED) && (len == 8'd0));
  wire        bad_size = (size > SIZE_MAX);
  wire        crosses = (last_end > LINE_BYTES);

  assign resp = wrong_slice ? `BHN_AXI_DECERR :
                (bad_burst || bad_size || crosses) ? `BHN_AXI_SLVERR : `BHN_AXI_OKAY;

endmodule
