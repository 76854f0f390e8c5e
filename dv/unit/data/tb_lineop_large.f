// ============================================================================
// tb_lineop_large.f : line operation testbench sources, large build
// ============================================================================
-f dv/unit/data/tb_lineop.f
dv/unit/data/tb_lineop_large.sv
