// ============================================================================
// data.f : snoop, transfer and memory port testbench sources
// ============================================================================
+incdir+rtl/include
+incdir+dv/unit/data
rtl/bhn_fifo.v
rtl/bhn_ram_1r1w.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
rtl/bhn_wb_buffer.v
rtl/bhn_write_order.v
rtl/bhn_tracker_arb.v
rtl/bhn_mem_read.v
rtl/bhn_mem_write.v
rtl/bhn_mem_port.v
rtl/bhn_atomic_alu.v
rtl/bhn_xfer_lineop.v
rtl/bhn_xfer.v
rtl/bhn_evict_buffer.v
rtl/bhn_popcount.v
rtl/bhn_snoop.v
rtl/checkers/bhn_fifo_chk.sv
rtl/checkers/bhn_mem_port_chk.sv
rtl/checkers/bhn_xfer_chk.sv
rtl/checkers/bhn_xfer_lineop_chk.sv
rtl/checkers/bhn_snoop_chk.sv
dv/unit/data/tb_data.sv
