// ============================================================================
// bhn_tracker_arb.v : round-robin arbiter with one-hot grant
// ============================================================================
module bhn_tracker_arb #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant,
    output wire         any
);

  reg  [N-1:0] mask_reg;
  wire [N-1:0] masked_req;
  wire [N-1:0] masked_grant;
  wire [N-1:0] plain_grant;

  // ==========================================================================
  // Lowest request at or above the pointer, else lowest overall
  // ==========================================================================
  assign masked_req   = req & mask_reg;
  assign masked_grant = masked_req & (~masked_req + {{(N - 1) {1'b0}}, 1'b1});
  assign plain_grant  = req & (~req + {{(N - 1) {1'b0}}, 1'b1});
  assign grant        = (|masked_req) ? masked_grant : plain_grant;
  assign any          = |req;

  // ==========================================================================
  // Pointer moves past the winner when its grant is taken
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance && any) begin
      mask_reg <= ~(grant | (grant -{{(N - 1) {1'b0}}, 1'b1}));
    end
  end

endmodule
