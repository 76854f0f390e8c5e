// ============================================================================
// bhn_patrol_chk.sv : patrol period, urgency and set order assertions
// ============================================================================
module bhn_patrol_chk #(
    parameter SETS  = 2048,
    parameter SET_W = 11
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_active,
    input logic [     15:0] patrol_period,
    input logic             pat_valid,
    input logic             pat_urgent,
    input logic [SET_W-1:0] pat_set,
    input logic             pat_ready,
    input logic             pat_done_valid,
    input logic             pat_done_cancel
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Model of the period
  // ==========================================================================
  logic active;
  logic take;
  int period;
  int since;
  logic flight;
  logic [SET_W-1:0] next_set;

  assign active = (patrol_period != 16'd0) && !init_active;
  assign take = pat_valid && pat_ready;
  assign period = (patrol_period < 16'd64) ? 64 : int'(patrol_period);
  assign next_set = (pat_set == SET_W'(SETS - 1)) ? '0 : pat_set + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since  <= 0;
      flight <= 1'b0;
    end else begin
      since <= !active ? 0 : (take ? 1 : since + 1);
      if (take) begin
        flight <= 1'b1;
      end else if (pat_done_valid) begin
        flight <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Offers
  // ==========================================================================
  a_no_offer_in_init :
  assert property (init_active |-> !pat_valid);

  a_no_offer_when_off :
  assert property (patrol_period == 16'd0 && $past(patrol_period == 16'd0) |-> !pat_valid);

  a_offer_after_period :
  assert property ($stable(patrol_period) && pat_valid |-> since >= period);

  a_offer_on_time :
  assert property ($stable(
      patrol_period
  ) && active && $past(
      active
  ) && !flight && since >= period |-> pat_valid);

  a_urgent_after_two_periods :
  assert property ($stable(patrol_period) && pat_valid |-> pat_urgent == (since >= 2 * period));

  a_urgent_only_valid :
  assert property (pat_urgent |-> pat_valid);

  a_offer_held :
  assert property (pat_valid && !pat_ready ##1 $stable(
      patrol_period
  ) && patrol_period != 16'd0 |-> pat_valid && $stable(
      pat_set
  ));

  // ==========================================================================
  // One visit at a time, sets in order
  // ==========================================================================
  a_no_offer_in_flight :
  assert property (flight |-> !pat_valid);

  a_done_expected :
  assert property (pat_done_valid |-> flight);

  a_next_set :
  assert property (pat_done_valid && !pat_done_cancel |=> pat_set == $past(next_set));

  a_set_kept :
  assert property (!(pat_done_valid && !pat_done_cancel) |=> $stable(pat_set));

  c_urgent_visit :
  cover property (take && pat_urgent);

  c_cancelled_visit :
  cover property (pat_done_valid && pat_done_cancel);

endmodule

bind bhn_patrol bhn_patrol_chk #(
    .SETS (SETS),
    .SET_W(SET_W)
) u_bhn_patrol_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .init_active    (init_active),
    .patrol_period  (patrol_period),
    .pat_valid      (pat_valid),
    .pat_urgent     (pat_urgent),
    .pat_set        (pat_set),
    .pat_ready      (pat_ready),
    .pat_done_valid (pat_done_valid),
    .pat_done_cancel(pat_done_cancel)
);
