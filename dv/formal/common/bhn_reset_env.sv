// ============================================================================
// bhn_reset_env.sv : reset for two cycles at the start
// ============================================================================
module bhn_reset_env (
    input  wire clk,
    input  wire rst_n,
    output wire first_cycle
);

  reg [1:0] reset_cycles = 2'd0;

  always @(posedge clk) begin
    if (reset_cycles != 2'd3) reset_cycles <= reset_cycles + 2'd1;
  end

  always @(*) begin
    assume (rst_n == (reset_cycles >= 2'd2));
  end

  assign first_cycle = (reset_cycles == 2'd0);

endmodule
