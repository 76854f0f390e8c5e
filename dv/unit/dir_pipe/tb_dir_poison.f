// ============================================================================
// tb_dir_poison.f : poisoned way testbench sources
// ============================================================================
+incdir+dv/unit/dir_pipe
-f dv/unit/dir_pipe/dir_pipe_rtl.f
dv/unit/dir_pipe/tb_dir_poison.sv
