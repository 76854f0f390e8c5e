// ============================================================================
// tb_dir_pipe_small.f : directory pipeline testbench sources, small build
// ============================================================================
-f dv/unit/dir_pipe/tb_dir_pipe.f
dv/unit/dir_pipe/tb_dir_pipe_small.sv
