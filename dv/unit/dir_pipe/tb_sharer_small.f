// ============================================================================
// tb_sharer_small.f : sharer encoding testbench sources, small build
// ============================================================================
-f dv/unit/dir_pipe/tb_sharer.f
dv/unit/dir_pipe/tb_sharer_small.sv
