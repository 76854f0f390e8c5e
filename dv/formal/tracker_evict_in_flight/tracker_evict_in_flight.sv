// ============================================================================
// tracker_evict_in_flight.sv : an eviction never meets a lookup in flight
// ============================================================================
`include "bhn_defs.vh"

module tracker_evict_in_flight_props #(
    parameter SETS     = 2,
    parameter TRACKERS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            iss_valid,
    input wire                            iss_ready,
    input wire [    $clog2(TRACKERS)-1:0] iss_id,
    input wire [         `BHN_ADDR_W-1:0] iss_addr,
    input wire                            d3_valid,
    input wire [    $clog2(TRACKERS)-1:0] d3_id,
    input wire                            evb_new_valid,
    input wire [         `BHN_LINE_W-1:0] evb_new_line,
    input wire [            TRACKERS-1:0] ent_valid,
    input wire [            TRACKERS-1:0] ent_in_pipe,
    input wire [`BHN_LINE_W*TRACKERS-1:0] ent_line,
    input wire [   TRACKERS*TRACKERS-1:0] older,
    input wire [            TRACKERS-1:0] offer_pick,
    input wire                            offer_valid,
    input wire [        $clog2(SETS)-1:0] offer_set,
    input wire [         TRACKERS*18-1:0] ent_state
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
  // Pipeline behaviour, issue order and lookups in flight
  // ==========================================================================
  wire                order_broken;
  wire                state_broken;
  wire                offer_stale;
  wire [TRACKERS-1:0] in_history;
  wire [TRACKERS-1:0] line_kept;
  wire [TRACKERS-1:0] victim_in_flight;

  bhn_tracker_pipe_env #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .iss_valid       (iss_valid),
      .iss_ready       (iss_ready),
      .iss_id          (iss_id),
      .iss_addr        (iss_addr),
      .d3_valid        (d3_valid),
      .d3_id           (d3_id),
      .evb_new_valid   (evb_new_valid),
      .evb_new_line    (evb_new_line),
      .ent_valid       (ent_valid),
      .ent_in_pipe     (ent_in_pipe),
      .ent_line        (ent_line),
      .older           (older),
      .offer_pick      (offer_pick),
      .offer_valid     (offer_valid),
      .offer_set       (offer_set),
      .ent_state       (ent_state),
      .issued_twice    (),
      .order_broken    (order_broken),
      .state_broken    (state_broken),
      .offer_stale     (offer_stale),
      .in_history      (in_history),
      .line_kept       (line_kept),
      .victim_in_flight(victim_in_flight)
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
    end
  end

endmodule

bind bhn_tracker tracker_evict_in_flight_props #(
    .SETS    (SETS),
    .TRACKERS(TRACKERS)
) u_evict_props (
    .clk(clk),
    .rst_n(rst_n),
    .iss_valid(iss_valid),
    .iss_ready(iss_ready),
    .iss_id(iss_id),
    .iss_addr(iss_addr),
    .d3_valid(d3_valid),
    .d3_id(d3_id),
    .evb_new_valid(evb_new_valid),
    .evb_new_line(evb_new_line),
    .ent_valid(ent_valid),
    .ent_in_pipe(ent_in_pipe),
    .ent_line(ent_line),
    .older(u_issue.u_age.older_reg),
    .offer_pick(u_issue.offer_pick_reg),
    .offer_valid(u_issue.offer_valid_reg),
    .offer_set(u_issue.offer_set_reg),
    .ent_state({
      g_entry[3].u_entry.state_reg,
      g_entry[2].u_entry.state_reg,
      g_entry[1].u_entry.state_reg,
      g_entry[0].u_entry.state_reg
    })
);
