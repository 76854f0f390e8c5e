// ============================================================================
// tb_sharer_small.f : sharer encoding testbench sources, small build
// ============================================================================
+incdir+rtl/include
rtl/bhn_sharer_dec.v
rtl/bhn_sharer_enc.v
dv/unit/dir_pipe/tb_sharer.sv
dv/unit/dir_pipe/tb_sharer_small.sv
