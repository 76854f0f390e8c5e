# ============================================================================
# top_one_active_line.sby : one active holder per line, bounded
# ============================================================================
[options]
mode bmc
depth 21

[engines]
smtbmc yices

[script]
read_slang --top bhn_top_formal -f files.f
prep -top bhn_top_formal
flatten
cutpoint c:*u_line_buffer.g_flop.* c:*u_wb_buffer.u_lines.g_flop.* c:*u_mem_read.r_skid_data_reg c:*u_mem_read.r_data_reg
cutpoint c:*u_lineop.line_beat_reg c:*u_lineop.beat0_reg c:*u_lineop.beat1_reg c:*u_lineop.u_operand.g_flop.*
cutpoint c:*u_dma_port.u_table.g_entry*.data_reg
memory_map
opt -fast

[files]
rtl ../../../rtl
common ../common
files.f
top_one_active_line.sv
