// ============================================================================
// tb_dir_victim.f : victim choice testbench sources
// ============================================================================
+incdir+rtl/include
rtl/bhn_dir_victim.v
dv/unit/dir_pipe/tb_dir_victim.sv
