// ============================================================================
// tb_sharer.f : sharer encoding testbench sources
// ============================================================================
+incdir+rtl/include
rtl/bhn_sharer_dec.v
rtl/bhn_sharer_enc.v
dv/unit/dir_pipe/tb_sharer.sv
