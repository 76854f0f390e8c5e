// ============================================================================
// tb_scrubber_small.sv : scrubber checks at the small build's set count
// ============================================================================
module tb_scrubber_small;

  tb_scrubber #(.SETS(1024)) u_bench ();

endmodule
