// ============================================================================
// bhn_scrubber_chk.sv : scrub visit rate, marked sets and pass assertions
// ============================================================================
module bhn_scrubber_chk #(
    parameter SETS = 2048
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       init_active,
    input logic [                                5:0] scrub_period_next,
    input logic                                       tx_held,
    input logic [                           SETS-1:0] spec_set_map,
    input logic                                       scr_valid,
    input logic                                       scr_urgent,
    input logic [((SETS > 1) ? $clog2(SETS) : 1)-1:0] scr_set,
    input logic                                       scr_ready,
    input logic                                       scr_done_valid,
    input logic                                       scr_done_cancel,
    input logic                                       scrub_pass_end,
    input logic                                       scrub_parity
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A pass boundary costs the wait for the last D3 write and a new search,
  // and the set interlock can hold an urgent visit for three more cycles.
  localparam int PASS_GAP = 10;
  localparam int INTERLOCK = 3;
  localparam int VISIT_DONE = 4;

  logic                                       take;
  logic                                       marked;
  int                                         period;
  int                                         limit;
  int                                         since_take;
  int                                         gap;
  int                                         held_gap;
  logic [                                5:0] period_before;
  logic [                                5:0] scrub_period;
  logic                                       gap_restart;
  logic [                           SETS-1:0] due;
  logic                                       flight;
  logic [((SETS > 1) ? $clog2(SETS) : 1)-1:0] flight_set;
  logic                                       passed;

  assign take        = scr_valid && scr_ready;
  assign passed      = scr_done_valid && !scr_done_cancel;
  assign marked      = |spec_set_map;
  assign period      = (scrub_period == 6'd0) ? 64 : int'(scrub_period);
  assign limit       = (period > PASS_GAP + INTERLOCK) ? period : PASS_GAP + INTERLOCK;
  assign gap_restart = take || !marked || init_active || (scrub_period != period_before);

  // ==========================================================================
  // Gaps between visits
  // ==========================================================================
  // The gaps count only while a set is marked and the period is unchanged,
  // and the held gap only while a TxBegin is held.
  always_ff @(posedge clk) begin
    period_before <= scrub_period;
    scrub_period  <= rst_n ? scrub_period_next : 6'd0;

    if (!rst_n) begin
      since_take <= VISIT_DONE;
      gap        <= 0;
      held_gap   <= 0;
    end else begin
      since_take <= take ? 1 : since_take + 1;
      gap        <= gap_restart ? 0 : gap + 1;
      held_gap   <= (gap_restart || !tx_held) ? 0 : held_gap + 1;
    end
  end

  a_visit_rate :
  assert property ($stable(scrub_period) |-> gap <= limit);

  a_visit_rate_held :
  assert property ($stable(scrub_period) |-> held_gap <= ((period < 16) ? limit : 16));

  // ==========================================================================
  // Visits
  // ==========================================================================
  a_no_visit_in_init :
  assert property (init_active |-> !scr_valid);

  // A lookup of the set can clear its mark after the scrubber read the
  // group word, so a visit needs the set to have been marked in this pass.
  logic [SETS-1:0] seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (scrub_pass_end) begin
      seen <= spec_set_map;
    end else begin
      seen <= seen | spec_set_map;
    end
  end

  a_visit_marked :
  assert property (take |-> seen[scr_set] || spec_set_map[scr_set]);

  a_urgent_only_valid :
  assert property (scr_urgent |-> scr_valid);

  a_request_hold :
  assert property (scr_valid && !scr_ready && !$rose(
      init_active
  ) |=> scr_valid && $stable(
      scr_set
  ));

  // ==========================================================================
  // Passes
  // ==========================================================================
  // Every set marked when a pass starts is visited without a cancel before
  // the pass ends, unless a lookup cleared its mark first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due <= '0;
    end else if (scrub_pass_end) begin
      due <= spec_set_map;
    end else begin
      due <= due & spec_set_map;
      if (passed) begin
        due[flight_set] <= 1'b0;
      end
    end
  end

  a_pass_covers_marks :
  assert property (scrub_pass_end |-> due == '0);

  a_pass_after_last_write :
  assert property (scrub_pass_end |-> since_take >= VISIT_DONE);

  a_parity_toggles :
  assert property (scrub_pass_end |=> scrub_parity != $past(scrub_parity));

  a_parity_steady :
  assert property (!scrub_pass_end |=> scrub_parity == $past(scrub_parity));

  c_urgent_visit :
  cover property (take && scr_urgent);

  c_cancelled_visit :
  cover property (scr_done_valid && scr_done_cancel);

  // ==========================================================================
  // Completion of visits
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight <= 1'b0;
    end else if (take) begin
      flight     <= 1'b1;
      flight_set <= scr_set;
    end else if (scr_done_valid) begin
      flight <= 1'b0;
    end
  end

  a_one_visit_in_flight :
  assert property (flight |-> !scr_valid);

  a_done_expected :
  assert property (scr_done_valid |-> flight);

  a_cancel_offered_again :
  assert property (scr_done_valid && scr_done_cancel |=> scr_valid && scr_set == $past(flight_set));

  a_no_pass_end_in_flight :
  assert property (scrub_pass_end |-> !flight);

endmodule

bind bhn_scrubber bhn_scrubber_chk #(
    .SETS(SETS)
) u_bhn_scrubber_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_active      (init_active),
    .scrub_period_next(scrub_period_next),
    .tx_held          (tx_held),
    .spec_set_map     (spec_set_map),
    .scr_valid        (scr_valid),
    .scr_urgent       (scr_urgent),
    .scr_set          (scr_set),
    .scr_ready        (scr_ready),
    .scr_done_valid   (scr_done_valid),
    .scr_done_cancel  (scr_done_cancel),
    .scrub_pass_end   (scrub_pass_end),
    .scrub_parity     (scrub_parity)
);
