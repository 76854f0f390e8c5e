# ============================================================================
# mem_port_read_after_write.sby : reads wait for writes of the line, bounded
# ============================================================================
[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang --top mem_port_read_after_write -f files.f
prep -top mem_port_read_after_write
flatten
cutpoint c:*u_wb_buffer.u_lines.g_flop.* c:*u_mem_read.r_skid_data_reg c:*u_mem_read.r_data_reg
memory_map
opt -fast

[files]
rtl ../../../rtl
common ../common
files.f
mem_port_read_after_write.sv
