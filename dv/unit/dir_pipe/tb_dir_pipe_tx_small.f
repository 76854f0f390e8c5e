// ============================================================================
// tb_dir_pipe_tx_small.f : transactional directory testbench sources, small build
// ============================================================================
-f dv/unit/dir_pipe/tb_dir_pipe_tx.f
dv/unit/dir_pipe/tb_dir_pipe_tx_small.sv
