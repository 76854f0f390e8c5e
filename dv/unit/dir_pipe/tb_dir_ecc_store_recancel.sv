// ============================================================================
// tb_dir_ecc_store_recancel.sv : store testbench that needs a recancel
// ============================================================================
module tb_dir_ecc_store_recancel;

  tb_dir_ecc_store #(
      .RECANCEL_REQUIRED(1'b1)
  ) u_bench ();

endmodule
