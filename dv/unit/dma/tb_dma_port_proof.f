// ============================================================================
// tb_dma_port_proof.f : DMA port testbench sources, proof build
// ============================================================================
+incdir+rtl/include
rtl/bhn_fifo.v
rtl/bhn_dma_check.v
rtl/bhn_dma_table.v
rtl/bhn_dma_resp.v
rtl/bhn_dma_port.v
rtl/checkers/bhn_fifo_chk.sv
rtl/checkers/bhn_dma_port_chk.sv
dv/unit/dma/tb_dma_port.sv
dv/unit/dma/tb_dma_port_proof.sv
