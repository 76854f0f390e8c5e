// ============================================================================
// tb_lineop_proof.f : line operation testbench sources, proof build
// ============================================================================
-f dv/unit/data/tb_lineop.f
dv/unit/data/tb_lineop_proof.sv
