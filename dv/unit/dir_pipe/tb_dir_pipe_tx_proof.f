// ============================================================================
// tb_dir_pipe_tx_proof.f : transactional directory testbench sources, proof build
// ============================================================================
-f dv/unit/dir_pipe/tb_dir_pipe_tx.f
dv/unit/dir_pipe/tb_dir_pipe_tx_proof.sv
