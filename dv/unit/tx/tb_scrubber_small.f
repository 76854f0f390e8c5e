// ============================================================================
// tb_scrubber_small.f : scrubber testbench sources, small build
// ============================================================================
rtl/bhn_scrubber.v
rtl/checkers/bhn_scrubber_chk.sv
dv/unit/tx/tb_scrubber.sv
dv/unit/tx/tb_scrubber_small.sv
