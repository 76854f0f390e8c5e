// ============================================================================
// tb_dir_pipe_tx_proof_fmt1.f : transactional directory testbench sources, proof build, format 1
// ============================================================================
-f dv/unit/dir_pipe/tb_dir_pipe_tx.f
dv/unit/dir_pipe/tb_dir_pipe_tx_proof_fmt1.sv
