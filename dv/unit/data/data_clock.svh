// ============================================================================
// data_clock.svh : clock, reset and error count
// ============================================================================
  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask
