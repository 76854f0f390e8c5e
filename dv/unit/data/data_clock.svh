// ============================================================================
// data_clock.svh : clock, reset, cycle count and watchdog
// ============================================================================
  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  // A WATCHDOG of 0 leaves the cycle count without a limit.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (WATCHDOG != 0 && cycle > WATCHDOG) begin
      $error("watchdog: no completion after %0d cycles", WATCHDOG);
      $finish;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask
