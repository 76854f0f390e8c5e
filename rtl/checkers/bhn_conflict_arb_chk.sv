// ============================================================================
// bhn_conflict_arb_chk.sv : conflict arbiter winner and loser assertions
// ============================================================================
module bhn_conflict_arb_chk #(
    parameter NUM_CORES = 64
) (
    input wire                         clk,
    input wire                         enable,
    input wire                         transactional,
    input wire                         older_wins,
    input wire [$clog2(NUM_CORES)-1:0] src,
    input wire [        NUM_CORES-1:0] older,
    input wire [        NUM_CORES-1:0] conflict,
    input wire [        NUM_CORES-1:0] exact,
    input wire                         requester_loses,
    input wire [        NUM_CORES-1:0] holder_aborts,
    input wire [        NUM_CORES-1:0] holder_false
);

  default clocking cb @(posedge clk);
  endclocking

  wire [NUM_CORES-1:0] requester_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << src;

  // ==========================================================================
  // Conflict sets
  // ==========================================================================
  own_bits_never_conflict :
  assert property (enable |-> (conflict & requester_bit) == '0)
  else $error("requester conflicts with itself");

  no_conflict_when_idle :
  assert property (enable === 1'b0 |-> conflict == '0 && !requester_loses && holder_aborts == '0)
  else $error("conflict decided without an enabled lookup");

  exact_within_conflict :
  assert property (enable |-> (exact & ~conflict) == '0)
  else $error("exact conflict outside the conflict set");

  // ==========================================================================
  // Winner
  // ==========================================================================
  losers_are_conflicts :
  assert property (enable |-> (holder_aborts & ~conflict) == '0)
  else $error("holder aborted without a conflict");

  one_side_loses :
  assert property (enable |-> !(requester_loses && holder_aborts != '0))
  else $error("requester and holders both lose");

  every_conflict_decided :
  assert property (enable && conflict != '0 |-> requester_loses || holder_aborts == conflict)
  else $error("conflicting holder neither aborted nor beaten");

  plain_requester_wins :
  assert property (enable && !transactional |-> !requester_loses)
  else $error("non-transactional requester lost a conflict");

  requester_wins_policy :
  assert property (enable && transactional && !older_wins |-> !requester_loses)
  else $error("transactional requester lost under requester-wins");

  oldest_never_loses :
  assert property (enable && older_wins && requester_loses |-> (conflict & ~older) != '0)
  else $error("requester older than every conflicting core lost");

  younger_never_wins :
  assert property (enable && older_wins && transactional && holder_aborts != '0 |-> (holder_aborts & ~older) == '0)
  else $error("requester beat an older transaction under older-wins");

  false_within_aborts :
  assert property (enable |-> (holder_false & ~holder_aborts) == '0)
  else $error("false conflict outside the aborted holders");

endmodule

bind bhn_conflict_arb bhn_conflict_arb_chk #(
    .NUM_CORES(NUM_CORES)
) u_conflict_arb_chk (
    .clk            (clk),
    .enable         (enable),
    .transactional  (transactional),
    .older_wins     (older_wins),
    .src            (src),
    .older          (d2_older_reg),
    .conflict       (conflict),
    .exact          (exact),
    .requester_loses(requester_loses),
    .holder_aborts  (holder_aborts),
    .holder_false   (holder_false)
);
