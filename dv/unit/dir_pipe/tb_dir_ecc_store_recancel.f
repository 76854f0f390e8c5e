// ============================================================================
// tb_dir_ecc_store_recancel.f : store recancel testbench sources
// ============================================================================
rtl/bhn_popcount.v
rtl/bhn_secded.v
rtl/bhn_dir_ecc.v
rtl/checkers/bhn_dir_ecc_chk.sv
rtl/checkers/bhn_dir_ecc_store_chk.sv
rtl/checkers/bhn_secded_chk.sv
dv/unit/dir_pipe/tb_dir_ecc_store.sv
dv/unit/dir_pipe/tb_dir_ecc_store_recancel.sv
