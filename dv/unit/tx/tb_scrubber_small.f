// ============================================================================
// tb_scrubber_small.f : scrubber testbench sources, small build
// ============================================================================
-f dv/unit/tx/tb_scrubber.f
dv/unit/tx/tb_scrubber_small.sv
