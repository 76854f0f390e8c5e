// ============================================================================
// bhn_static_env.sv : input held from the first cycle
// ============================================================================
module bhn_static_env #(
    parameter WIDTH = 1
) (
    input wire             clk,
    input wire             first_cycle,
    input wire [WIDTH-1:0] value
);

  reg [WIDTH-1:0] value_first;

  always @(posedge clk) value_first <= value;

  always @(*) begin
    if (!first_cycle) assume (value == value_first);
  end

endmodule
