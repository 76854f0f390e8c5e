// ============================================================================
// tb_lineop.f : line operation testbench sources
// ============================================================================
+incdir+rtl/include
+incdir+dv/unit/data
rtl/bhn_fifo.v
rtl/bhn_ram_1r1w.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
rtl/bhn_atomic_alu.v
rtl/bhn_xfer_lineop.v
rtl/bhn_xfer.v
rtl/checkers/bhn_fifo_chk.sv
rtl/checkers/bhn_xfer_chk.sv
rtl/checkers/bhn_xfer_lineop_chk.sv
dv/unit/data/tb_lineop.sv
