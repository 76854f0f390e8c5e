# ============================================================================
# build.ys : flattened gold and mutant pipelines with exposed state
# ============================================================================
read_verilog -I. gold/bhn_dir_vectors.v
read_verilog -I. bhn_dir_pipe.v dir_ecc_clean.v bhn_dir_ways.v bhn_sharer_dec.v bhn_popcount.v bhn_dir_resolve.v bhn_conflict_arb.v bhn_dir_decide.v bhn_dir_victim.v bhn_evict_queue.v bhn_fifo.v bhn_plru.v bhn_ram_1r1w.v bhn_ram_sp.v bhn_sharer_enc.v bhn_secded.v bhn_spec_set_map.v fakeram7_256x256.v fakeram7_256x32.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v
chparam -set NUM_CORES 16 -set SETS 8 -set WAYS 8 -set SHARER_FMT 1 -set TRACKERS 24 -set EVB_ENTRIES 4 -set ACK_ENTRIES 8 -set EVQ_ENTRIES 4 -set DIR_BANKS 2 bhn_dir_pipe
hierarchy -check -top bhn_dir_pipe
proc
flatten
memory -nordff
opt_clean
rename -top gold_pipe
expose -dff
design -stash gold

read_verilog -I. mutant/bhn_dir_vectors.v
read_verilog -I. bhn_dir_pipe.v dir_ecc_clean.v bhn_dir_ways.v bhn_sharer_dec.v bhn_popcount.v bhn_dir_resolve.v bhn_conflict_arb.v bhn_dir_decide.v bhn_dir_victim.v bhn_evict_queue.v bhn_fifo.v bhn_plru.v bhn_ram_1r1w.v bhn_ram_sp.v bhn_sharer_enc.v bhn_secded.v bhn_spec_set_map.v fakeram7_256x256.v fakeram7_256x32.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v
chparam -set NUM_CORES 16 -set SETS 8 -set WAYS 8 -set SHARER_FMT 1 -set TRACKERS 24 -set EVB_ENTRIES 4 -set ACK_ENTRIES 8 -set EVQ_ENTRIES 4 -set DIR_BANKS 2 bhn_dir_pipe
hierarchy -check -top bhn_dir_pipe
proc
flatten
memory -nordff
opt_clean
rename -top mutant_pipe
write_json ports.json
expose -dff

design -copy-from gold -as gold_pipe gold_pipe
write_rtlil pipes.il
write_json pipes.json
