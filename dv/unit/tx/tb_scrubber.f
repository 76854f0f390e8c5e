// ============================================================================
// tb_scrubber.f : scrubber testbench sources
// ============================================================================
+incdir+dv/unit/tx
rtl/bhn_scrubber.v
rtl/checkers/bhn_scrubber_chk.sv
dv/unit/tx/tb_scrubber.sv
