// ============================================================================
// tb_dir_poison_fmt1.f : poisoned way testbench sources, format 1
// ============================================================================
-f dv/unit/dir_pipe/tb_dir_poison.f
dv/unit/dir_pipe/tb_dir_poison_fmt1.sv
