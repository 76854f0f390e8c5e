// ============================================================================
// tracker_evict_in_flight.sv : an eviction never meets a lookup in flight
// ============================================================================
module tracker_evict_in_flight_props #(
    parameter TRACKERS = 4
) (
    input wire                clk,
    input wire                rst_n,
    input wire [TRACKERS-1:0] ent_in_pipe,
    input wire [TRACKERS-1:0] offer_pick,
    input wire                order_broken,
    input wire                state_broken,
    input wire                offer_stale,
    input wire [TRACKERS-1:0] in_history,
    input wire [TRACKERS-1:0] line_kept,
    input wire [TRACKERS-1:0] victim_in_flight,
    input wire                alloc_broken
);

  // ==========================================================================
  // Reset for two cycles at the start
  // ==========================================================================
  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle()
  );

  // ==========================================================================
  // No eviction meets a lookup in flight
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      a_age_order : assert (!order_broken);
      a_one_state : assert (!state_broken);
      a_one_offer : assert ((offer_pick & (offer_pick - 1'b1)) == {TRACKERS{1'b0}});
      a_offer_set : assert (!offer_stale);
      a_in_pipe_is_issued : assert (ent_in_pipe == in_history);
      a_line_kept : assert (line_kept == {TRACKERS{1'b1}});
      a_victim_not_in_flight : assert (victim_in_flight == {TRACKERS{1'b0}});
      h_alloc : assert (!alloc_broken);
    end
  end

endmodule

// The issue-order flags come from the pipeline model u_pipe, which the
// common environment binds to the tracker.
bind bhn_tracker tracker_evict_in_flight_props #(
    .TRACKERS(TRACKERS)
) u_evict_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .ent_in_pipe     (ent_in_pipe),
    .offer_pick      (u_issue.offer_pick_reg),
    .order_broken    (u_pipe.order_broken),
    .state_broken    (u_pipe.state_broken),
    .offer_stale     (u_pipe.offer_stale),
    .in_history      (u_pipe.in_history),
    .line_kept       (u_pipe.line_kept),
    .victim_in_flight(u_pipe.victim_in_flight),
    .alloc_broken    (u_pipe.alloc_broken)
);
