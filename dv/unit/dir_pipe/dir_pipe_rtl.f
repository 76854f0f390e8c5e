// ============================================================================
// dir_pipe_rtl.f : directory pipeline and its checkers
// ============================================================================
+incdir+rtl/include
rtl/bhn_fifo.v
rtl/bhn_ram_sp.v
rtl/bhn_ram_1r1w.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_32x46.v
rtl/bhn_sharer_dec.v
rtl/bhn_sharer_enc.v
rtl/bhn_plru.v
rtl/bhn_dir_victim.v
rtl/bhn_dir_ways.v
rtl/bhn_dir_vectors.v
rtl/bhn_dir_resolve.v
rtl/bhn_conflict_arb.v
rtl/bhn_dir_decide.v
rtl/bhn_evict_queue.v
rtl/bhn_spec_set_map.v
rtl/bhn_popcount.v
rtl/bhn_secded.v
rtl/bhn_dir_ecc.v
rtl/bhn_dir_pipe.v
rtl/checkers/bhn_fifo_chk.sv
rtl/checkers/bhn_dir_pipe_chk.sv
rtl/checkers/bhn_dir_ecc_chk.sv
rtl/checkers/bhn_sharer_chk.sv
rtl/checkers/bhn_conflict_arb_chk.sv
