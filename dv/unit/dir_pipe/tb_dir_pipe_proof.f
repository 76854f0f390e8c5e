// ============================================================================
// tb_dir_pipe_proof.f : directory pipeline testbench sources, proof build
// ============================================================================
-f dv/unit/dir_pipe/tb_dir_pipe.f
dv/unit/dir_pipe/tb_dir_pipe_proof.sv
