// ============================================================================
// bhn_tx_credit_env.sv : mesh receiver of a credit-based transmit channel
// ============================================================================
module bhn_tx_credit_env #(
    parameter LIMIT   = 4,
    parameter COUNT_W = 5
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               credit,
    input  wire               valid,
    output reg  [COUNT_W-1:0] given
);

  always @(posedge clk) begin
    if (!rst_n) given <= {COUNT_W{1'b0}};
    else given <= given + credit - valid;
  end

  // The mesh keeps at most LIMIT credits at the slice.
  always @(*) begin
    if (!rst_n || given >= LIMIT) assume (!credit);
  end

endmodule
