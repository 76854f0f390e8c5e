// ============================================================================
// tb_secded.f : SECDED code testbench sources
// ============================================================================
rtl/bhn_secded.v
rtl/checkers/bhn_secded_chk.sv
dv/unit/dir_pipe/tb_secded.sv
