// ============================================================================
// bhn_rx_credit_env.sv : mesh sender of a credit-based receive channel
// ============================================================================
module bhn_rx_credit_env #(
    parameter COUNT_W = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               credit,
    input  wire               valid,
    output reg  [COUNT_W-1:0] held
);

  always @(posedge clk) begin
    if (!rst_n) held <= {COUNT_W{1'b0}};
    else held <= held + credit - valid;
  end

  // A flit goes only with a credit returned in an earlier cycle.
  always @(*) begin
    if (!rst_n || held == {COUNT_W{1'b0}}) assume (!valid);
  end

endmodule
