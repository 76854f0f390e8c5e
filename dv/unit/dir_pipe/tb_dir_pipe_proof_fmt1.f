// ============================================================================
// tb_dir_pipe_proof_fmt1.f : directory pipeline testbench sources, proof build, format 1
// ============================================================================
-f dv/unit/dir_pipe/tb_dir_pipe.f
dv/unit/dir_pipe/tb_dir_pipe_proof_fmt1.sv
