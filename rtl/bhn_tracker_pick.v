// ============================================================================
// bhn_tracker_pick.v : round-robin choice held in a register
// ============================================================================
module bhn_tracker_pick #(
    parameter N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         ready,
    output wire         valid,
    output wire [N-1:0] pick,
    output wire [N-1:0] grant
);

  reg          valid_reg;
  reg  [N-1:0] pick_reg;
  wire         load;
  wire [N-1:0] arb_grant;
  wire         arb_any;

  // ==========================================================================
  // Next choice
  // ==========================================================================
  // A held requester keeps asking until it is granted, so it is kept out of
  // the search while it waits and the choice is never made twice.
  assign load = !valid_reg || ready;

  bhn_tracker_arb2 #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req & ~pick_reg),
      .advance(load),
      .grant  (arb_grant),
      .any    (arb_any)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      pick_reg  <= {N{1'b0}};
    end else if (load) begin
      valid_reg <= arb_any;
      pick_reg  <= arb_grant;
    end
  end

  assign valid = valid_reg;
  assign pick  = pick_reg;
  assign grant = pick_reg & {N{valid_reg && ready}};

endmodule
