// ============================================================================
// bhn_tx_record_chk.sv : transaction record state and answer assertions
// ============================================================================
module bhn_tx_record_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state_reg,
    input logic [1:0] epoch_reg,
    input logic       owed_reg,
    input logic [1:0] window_reg,
    input logic       imm_valid_reg,
    input logic       def_valid_reg,
    input logic       def_ready_reg,
    input logic [1:0] def_status_reg,
    input logic       req_valid,
    input logic       req_begin,
    input logic       req_commit,
    input logic [2:0] after_ack,
    input logic       ack_valid,
    input logic       ack_taken,
    input logic       abr_valid,
    input logic [1:0] abr_epoch,
    input logic       abort_pending,
    input logic       abort_hit,
    input logic       ans_take,
    input logic       ans_valid,
    input logic       busy,
    input logic       unexp_ack
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [2:0] ST_ACTIVE = 3'd1;
  localparam logic [2:0] ST_COMMITTING = 3'd2;
  localparam logic [2:0] ST_ABORTING = 3'd3;
  localparam logic [2:0] ST_HELD = 3'd4;
  localparam logic [1:0] STATUS_OK = 2'd0;
  localparam logic [1:0] STATUS_FAIL = 2'd1;

  logic live;
  logic commit_take;
  logic abort_in_window;

  assign live            = (state_reg == ST_ACTIVE) || (state_reg == ST_COMMITTING);
  assign commit_take     = req_valid && req_commit && !req_begin && (after_ack == ST_ACTIVE);
  assign abort_in_window = abr_valid && live && (abr_epoch == epoch_reg);

  // ==========================================================================
  // One state per record
  // ==========================================================================
  a_state_legal :
  assert property (state_reg <= ST_HELD);

  a_owed_only_aborting_or_held :
  assert property (owed_reg |-> (state_reg == ST_ABORTING) || (state_reg == ST_HELD));

  a_aborting_owes :
  assert property ((state_reg == ST_ABORTING) |-> owed_reg);

  a_deferred_waits_in_held_or_committing :
  assert property (
      ((state_reg == ST_HELD) || (state_reg == ST_COMMITTING)) |-> def_valid_reg && !def_ready_reg);

  a_window_range :
  assert property ((state_reg == ST_COMMITTING) |-> (window_reg == 2'd1) || (window_reg == 2'd2));

  // ==========================================================================
  // Commit window
  // ==========================================================================
  // A Commit stays open to aborts for the cycle it is taken and the two after.
  a_commit_held_open :
  assert property (
      commit_take && !abort_in_window |=> (state_reg == ST_COMMITTING) ##1
      ((state_reg == ST_COMMITTING) || (state_reg == ST_ABORTING)));

  a_commit_abort_wins :
  assert property (
      (commit_take || (state_reg == ST_COMMITTING)) && abort_in_window |=>
      (state_reg == ST_ABORTING) && def_ready_reg && (def_status_reg == STATUS_FAIL));

  a_commit_ok_after_window :
  assert property ($rose(
      def_ready_reg
  ) && (def_status_reg == STATUS_OK) && $past(
      state_reg == ST_COMMITTING
  ) |-> $past(
      window_reg == 2'd1
  ));

  // ==========================================================================
  // Aborts and AbortAck
  // ==========================================================================
  a_abort_advances_once :
  assert property (abort_hit |=> (state_reg == ST_ABORTING) && (epoch_reg == $past(
      epoch_reg
  ) + 2'd1));

  a_abort_only_live :
  assert property (abort_hit |-> abort_in_window);

  a_owed_only_from_abort :
  assert property ($rose(owed_reg) |-> $past(abort_hit));

  a_ack_needs_sent_abort :
  assert property (ack_taken |-> owed_reg && !abort_pending);

  a_ack_not_owed_logged :
  assert property (ack_valid && !ack_taken |-> unexp_ack);

  // ==========================================================================
  // Answers
  // ==========================================================================
  a_request_only_when_free :
  assert property (req_valid |-> !busy);

  a_answer_from_request :
  assert property ($rose(imm_valid_reg) || $rose(def_valid_reg) |-> $past(req_valid));

  a_take_only_offered :
  assert property (ans_take |-> ans_valid);

  a_offer_register_matches :
  assert property (ans_valid == (imm_valid_reg || (def_valid_reg && def_ready_reg)));

  c_commit_aborted :
  cover property ((state_reg == ST_COMMITTING) && abort_in_window);

  c_held_owed :
  cover property ((state_reg == ST_HELD) && owed_reg);

endmodule

bind bhn_tx_record bhn_tx_record_chk u_bhn_tx_record_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_reg     (state_reg),
    .epoch_reg     (epoch_reg),
    .owed_reg      (owed_reg),
    .window_reg    (window_reg),
    .imm_valid_reg (imm_valid_reg),
    .def_valid_reg (def_valid_reg),
    .def_ready_reg (def_ready_reg),
    .def_status_reg(def_status_reg),
    .req_valid     (req_valid),
    .req_begin     (req_begin),
    .req_commit    (req_commit),
    .after_ack     (after_ack),
    .ack_valid     (ack_valid),
    .ack_taken     (ack_taken),
    .abr_valid     (abr_valid),
    .abr_epoch     (abr_epoch),
    .abort_pending (abort_pending),
    .abort_hit     (abort_hit),
    .ans_take      (ans_take),
    .ans_valid     (ans_valid),
    .busy          (busy),
    .unexp_ack     (unexp_ack)
);
