// ============================================================================
// miter.sv : scrubber against its M42 mutant, set read only when valid
// ============================================================================
module miter #(
    parameter SETS = 1024
) (
    input wire            clk,
    input wire            rst_n,
    input wire            init_active,
    input wire [     5:0] scrub_period,
    input wire            tx_held,
    input wire [SETS-1:0] spec_set_map,
    input wire            scr_ready,
    input wire            scr_done_valid,
    input wire            scr_done_cancel
);

  localparam SET_W = $clog2(SETS);
  localparam GROUPS = SETS / 32;
  localparam GROUP_W = $clog2(GROUPS);

  // ==========================================================================
  // Two copies on the same inputs
  // ==========================================================================
  wire             gold_valid, mutant_valid;
  wire             gold_urgent, mutant_urgent;
  wire [SET_W-1:0] gold_set, mutant_set;
  wire             gold_pass_end, mutant_pass_end;
  wire             gold_parity, mutant_parity;

  wire [GROUPS-1:0] gold_summary, mutant_summary;
  wire [GROUPS-1:0] gold_group_mask, mutant_group_mask;
  wire gold_search_done, mutant_search_done;
  wire [31:0] gold_word, mutant_word;
  wire [GROUP_W-1:0] gold_word_group, mutant_word_group;
  wire gold_cand_valid, mutant_cand_valid;
  wire [SET_W-1:0] gold_cand_set, mutant_cand_set;
  wire gold_spare_valid, mutant_spare_valid;
  wire [SET_W-1:0] gold_spare_set, mutant_spare_set;
  wire gold_init_hold, mutant_init_hold;
  wire [6:0] gold_gap, mutant_gap;
  wire gold_parity_state, mutant_parity_state;
  wire gold_flight, mutant_flight;
  wire gold_word_any, mutant_word_any;
  wire gold_word_single, mutant_word_single;
  wire gold_urgent_free, mutant_urgent_free;
  wire gold_urgent_held, mutant_urgent_held;

  gold_scrubber gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .scrub_period_next(scrub_period),
      .tx_held        (tx_held),
      .spec_set_map   (spec_set_map),
      .scr_valid      (gold_valid),
      .scr_urgent     (gold_urgent),
      .scr_set        (gold_set),
      .scr_ready      (scr_ready),
      .scr_done_valid (scr_done_valid),
      .scr_done_cancel(scr_done_cancel),
      .scrub_pass_end (gold_pass_end),
      .scrub_parity   (gold_parity),
      .summary_reg    (gold_summary),
      .group_mask_reg (gold_group_mask),
      .search_done_reg(gold_search_done),
      .word_reg       (gold_word),
      .word_group_reg (gold_word_group),
      .cand_valid_reg (gold_cand_valid),
      .cand_set_reg   (gold_cand_set),
      .spare_valid_reg(gold_spare_valid),
      .spare_set_reg  (gold_spare_set),
      .init_hold_reg  (gold_init_hold),
      .gap_reg        (gold_gap),
      .flight_reg     (gold_flight),
      .parity_reg     (gold_parity_state),
      .word_any_reg   (gold_word_any),
      .word_single_reg(gold_word_single),
      .urgent_free_reg(gold_urgent_free),
      .urgent_held_reg(gold_urgent_held)
  );

  mutant_scrubber mutant (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .scrub_period_next(scrub_period),
      .tx_held        (tx_held),
      .spec_set_map   (spec_set_map),
      .scr_valid      (mutant_valid),
      .scr_urgent     (mutant_urgent),
      .scr_set        (mutant_set),
      .scr_ready      (scr_ready),
      .scr_done_valid (scr_done_valid),
      .scr_done_cancel(scr_done_cancel),
      .scrub_pass_end (mutant_pass_end),
      .scrub_parity   (mutant_parity),
      .summary_reg    (mutant_summary),
      .group_mask_reg (mutant_group_mask),
      .search_done_reg(mutant_search_done),
      .word_reg       (mutant_word),
      .word_group_reg (mutant_word_group),
      .cand_valid_reg (mutant_cand_valid),
      .cand_set_reg   (mutant_cand_set),
      .spare_valid_reg(mutant_spare_valid),
      .spare_set_reg  (mutant_spare_set),
      .init_hold_reg  (mutant_init_hold),
      .gap_reg        (mutant_gap),
      .flight_reg     (mutant_flight),
      .parity_reg     (mutant_parity_state),
      .word_any_reg   (mutant_word_any),
      .word_single_reg(mutant_word_single),
      .urgent_free_reg(mutant_urgent_free),
      .urgent_held_reg(mutant_urgent_held)
  );

  // ==========================================================================
  // Start from reset
  // ==========================================================================
  reg reset_seen = 1'b0;
  initial assume (!rst_n);
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // ==========================================================================
  // Equal state and outputs
  // ==========================================================================
  // The register under the fault is compared only while its valid bit is set.
  always @(*) begin
    if (reset_seen) begin
      assert (gold_summary == mutant_summary);
      assert (gold_group_mask == mutant_group_mask);
      assert (gold_search_done == mutant_search_done);
      assert (gold_word == mutant_word);
      assert (gold_word_group == mutant_word_group);
      assert (gold_cand_valid == mutant_cand_valid);
      assert (!gold_cand_valid || gold_cand_set == mutant_cand_set);
      assert (gold_spare_valid == mutant_spare_valid);
      assert (!gold_spare_valid || gold_spare_set == mutant_spare_set);
      assert (gold_init_hold == mutant_init_hold);
      assert (gold_gap == mutant_gap);
      assert (gold_parity_state == mutant_parity_state);
      assert (gold_flight == mutant_flight);
      assert (gold_word_any == mutant_word_any);
      assert (gold_word_single == mutant_word_single);
      assert (gold_urgent_free == mutant_urgent_free);
      assert (gold_urgent_held == mutant_urgent_held);

      assert (gold_valid == mutant_valid);
      assert (gold_urgent == mutant_urgent);
      assert (!gold_valid || gold_set == mutant_set);
      assert (gold_pass_end == mutant_pass_end);
      assert (gold_parity == mutant_parity);
    end
  end

endmodule
