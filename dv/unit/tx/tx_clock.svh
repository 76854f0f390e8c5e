// ============================================================================
// tx_clock.svh : clock, reset, cycle count and error reporting
// ============================================================================
  // ==========================================================================
  // Clock, reset and reporting
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string message);
    errors++;
    if (errors < 40) $display("ERROR [%0d] %s", cycle, message);
  endtask
