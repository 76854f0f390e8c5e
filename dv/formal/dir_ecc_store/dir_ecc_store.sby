# ============================================================================
# dir_ecc_store.sby : corrected-row store, 2 and 4 sets of 2 ways, pdr
# ============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top dir_ecc_store_formal bhn_secded.v bhn_popcount.v bhn_dir_ecc.v dir_ecc_store_formal.sv
prep -top dir_ecc_store_formal
flatten
memory_map
opt -full

[files]
../../../rtl/bhn_secded.v
../../../rtl/bhn_popcount.v
../../../rtl/bhn_dir_ecc.v
dir_ecc_store_formal.sv
