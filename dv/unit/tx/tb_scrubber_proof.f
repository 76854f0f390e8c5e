// ============================================================================
// tb_scrubber_proof.f : scrubber testbench sources, proof build
// ============================================================================
rtl/bhn_scrubber.v
rtl/checkers/bhn_scrubber_chk.sv
dv/unit/tx/tb_scrubber.sv
dv/unit/tx/tb_scrubber_proof.sv
