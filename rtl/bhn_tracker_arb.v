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

  localparam STEPS = $clog2(2 * N);

  reg     [  N-1:0] mask_reg;
  wire    [2*N-1:0] both_req;
  reg     [2*N-1:0] both_below;
  wire    [2*N-1:0] both_grant;
  wire              masked_any;
  wire    [  N-1:0] above_grant;

  integer           s;

  // ==========================================================================
  // Priority search
  // ==========================================================================
  // The lowest request at or above the pointer wins, else the lowest overall.
  // The masked requests sit below a full copy, so one search over both finds
  // the winner without a late select. The search is a log-depth prefix OR,
  // because x & -x becomes a carry chain across every entry.
  assign both_req = {req, req & mask_reg};

  always @(*) begin
    both_below = both_req << 1;
    for (s = 0; s < STEPS; s = s + 1) begin
      both_below = both_below | (both_below << (1 << s));
    end
  end

  assign both_grant  = both_req & ~both_below;
  assign grant       = both_grant[N-1:0] | both_grant[2*N-1:N];
  assign any         = |req;

  // ==========================================================================
  // Pointer update
  // ==========================================================================
  // The pointer moves past the winner when its grant is taken. A cycle
  // without requests clears the mask, which no waiting requester can notice,
  // so the wide request OR stays off the pointer enable.
  assign masked_any  = both_below[N];
  assign above_grant = masked_any ? both_below[N-1:0] : both_below[2*N-1:N];

  always @(posedge clk) begin
    if (!rst_n) begin
      mask_reg <= {N{1'b1}};
    end else if (advance) begin
      mask_reg <= above_grant;
    end
  end

endmodule
