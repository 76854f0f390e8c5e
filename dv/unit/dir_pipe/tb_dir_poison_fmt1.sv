// ============================================================================
// tb_dir_poison_fmt1.sv : poisoned directory ways, format 1
// ============================================================================
module tb_dir_poison_fmt1;

  tb_dir_poison #(.SHARER_FMT(1)) u_bench ();

endmodule
