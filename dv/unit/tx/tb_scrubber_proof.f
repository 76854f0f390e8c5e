// ============================================================================
// tb_scrubber_proof.f : scrubber testbench sources, proof build
// ============================================================================
-f dv/unit/tx/tb_scrubber.f
dv/unit/tx/tb_scrubber_proof.sv
