// ============================================================================
// bhn_dma_addr.vh : DMA beat address within a line
// ============================================================================
// Included inside a module body.

// Start address aligned down to the transfer size
function [5:0] bhn_dma_aligned;
  input [5:0] byte_start;
  input [2:0] byte_size;
  begin
    bhn_dma_aligned = byte_start & ~((6'd1 << byte_size) - 6'd1);
  end
endfunction

// Beat k holds Aligned(start) + k * 2^size
function [5:0] bhn_dma_beat_offset;
  input [5:0] byte_start;
  input [2:0] byte_size;
  input [5:0] beat_index;
  begin
    bhn_dma_beat_offset = bhn_dma_aligned(byte_start, byte_size) + (beat_index << byte_size);
  end
endfunction
