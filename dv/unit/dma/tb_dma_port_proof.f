// ============================================================================
// tb_dma_port_proof.f : DMA port testbench sources, proof build
// ============================================================================
-f dv/unit/dma/tb_dma_port.f
dv/unit/dma/tb_dma_port_proof.sv
