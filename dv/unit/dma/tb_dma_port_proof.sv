// ============================================================================
// tb_dma_port_proof.sv : DMA port checks with the proof build's two entries
// ============================================================================
module tb_dma_port_proof;

  tb_dma_port #(.DMA_ENTRIES(2)) u_bench ();

endmodule
