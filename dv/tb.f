// ============================================================================
// tb.f : top-level testbench sources
// ============================================================================
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/tests
dv/tb/bhn_tb_pkg.sv
dv/tb/tb_top.sv
