// ============================================================================
// tb_dir_pipe_tx.f : transactional directory testbench sources
// ============================================================================
+incdir+dv/unit/dir_pipe
-f dv/unit/dir_pipe/dir_pipe_rtl.f
dv/unit/dir_pipe/tb_dir_pipe_tx.sv
