// ============================================================================
// tb_dir_ecc.f : directory row error testbench sources
// ============================================================================
+incdir+dv/unit/dir_pipe
-f dv/unit/dir_pipe/dir_pipe_rtl.f
dv/unit/dir_pipe/tb_dir_ecc.sv
