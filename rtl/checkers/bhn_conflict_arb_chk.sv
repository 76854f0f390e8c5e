// ============================================================================
// bhn_conflict_arb_chk.sv : conflict arbiter winner and loser assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_conflict_arb_chk #(
    parameter NUM_CORES = 64
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         d2_valid,
    input wire                         arb_enable,
    input wire                         enable,
    input wire                         transactional,
    input wire                         dma,
    input wire [     `BHN_CAUSE_W-1:0] holder_cause,
    input wire                         older_wins,
    input wire [$clog2(NUM_CORES)-1:0] src,
    input wire [        NUM_CORES-1:0] older,
    input wire [        NUM_CORES-1:0] conflict,
    input wire [        NUM_CORES-1:0] exact,
    input wire                         requester_loses,
    input wire [        NUM_CORES-1:0] holder_aborts,
    input wire [        NUM_CORES-1:0] holder_false,
    input wire [     NUM_CORES*32-1:0] start_ts,
    input wire [                 31:0] d1_ts,
    input wire [$clog2(NUM_CORES)-1:0] d1_src
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam [`BHN_CAUSE_W-1:0] CAUSE_CONFLICT = `BHN_CAUSE_CONFLICT;
  localparam [`BHN_CAUSE_W-1:0] CAUSE_DMA = `BHN_CAUSE_DMA;

  wire [NUM_CORES-1:0] requester_bit = dma ? '0 : {{(NUM_CORES - 1) {1'b0}}, 1'b1} << src;

  function automatic logic older_than(logic [31:0] ts_a, int core_a, logic [31:0] ts_b, int core_b);
    logic signed [31:0] difference;
    difference = ts_b - ts_a;
    return (difference > 0) || ((difference == 0) && (core_a < core_b));
  endfunction

  // ==========================================================================
  // Older-than vector
  // ==========================================================================
  logic [NUM_CORES-1:0] reference;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      reference[c] = older_than(d1_ts, int'(d1_src), start_ts[c*32+:32], c);
    end
  end

  older_matches_difference :
  assert property (d2_valid && $past(rst_n) |-> older == $past(reference))
  else $error("older-than vector differs from the signed timestamp difference");

  // ==========================================================================
  // Conflict sets
  // ==========================================================================
  own_bits_never_conflict :
  assert property (enable |-> (conflict & requester_bit) == '0)
  else $error("requester conflicts with itself");

  no_conflict_when_idle :
  assert property (!arb_enable |-> conflict == '0 && !requester_loses && holder_aborts == '0)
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

  // Oldest of the contest
  // The contest is ordered by the timestamps that D1 compared. While live
  // transactions start less than 2^31 ticks apart, its oldest member is the
  // oldest live transaction.
  logic [NUM_CORES*32-1:0] d2_start_ts;
  logic [            31:0] d2_requester_ts;
  logic                    requester_oldest;
  logic [   NUM_CORES-1:0] holder_oldest;

  always_ff @(posedge clk) begin
    d2_start_ts     <= start_ts;
    d2_requester_ts <= d1_ts;
  end

  always_comb begin
    requester_oldest = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (conflict[c] && !older_than(d2_requester_ts, int'(src), d2_start_ts[c*32+:32], c)) begin
        requester_oldest = 1'b0;
      end
      holder_oldest[c] = conflict[c] &&
          older_than(d2_start_ts[c*32+:32], c, d2_requester_ts, int'(src));
      for (int d = 0; d < NUM_CORES; d++) begin
        if (d != c && conflict[d] && !older_than(
                d2_start_ts[c*32+:32], c, d2_start_ts[d*32+:32], d
            )) begin
          holder_oldest[c] = 1'b0;
        end
      end
    end
  end

  oldest_live_never_loses :
  assert property (enable && older_wins && transactional && !dma && $past(
      rst_n
  ) |-> !(requester_oldest && requester_loses) && (holder_aborts & holder_oldest) == '0)
  else $error("the oldest transaction of a contest lost under older-wins");

  dma_requester_wins :
  assert property (enable && dma |-> !requester_loses && holder_aborts == conflict)
  else $error("DMA requester lost or spared a conflicting holder");

  dma_cause :
  assert property (enable && holder_aborts != '0 |-> holder_cause == (dma ? CAUSE_DMA : CAUSE_CONFLICT))
  else $error("holder abort cause does not match the requester kind");

  false_within_aborts :
  assert property (enable |-> (holder_false & ~holder_aborts) == '0)
  else $error("false conflict outside the aborted holders");

endmodule

// The checker is bound in the pipeline because the arbiter sees neither the
// reset nor the D2 valid.
bind bhn_dir_pipe bhn_conflict_arb_chk #(
    .NUM_CORES(NUM_CORES)
) u_conflict_arb_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .d2_valid       (d2_valid_reg),
    .arb_enable     (u_decide.u_conflict_arb.enable),
    .enable         (u_decide.u_conflict_arb.enable && d2_valid_reg),
    .transactional  (u_decide.u_conflict_arb.transactional),
    .dma            (u_decide.u_conflict_arb.dma),
    .holder_cause   (u_decide.u_conflict_arb.holder_cause),
    .older_wins     (u_decide.u_conflict_arb.older_wins),
    .src            (u_decide.u_conflict_arb.src),
    .older          (u_decide.u_conflict_arb.d2_older_reg),
    .conflict       (u_decide.u_conflict_arb.conflict),
    .exact          (u_decide.u_conflict_arb.exact),
    .requester_loses(u_decide.u_conflict_arb.requester_loses),
    .holder_aborts  (u_decide.u_conflict_arb.holder_aborts),
    .holder_false   (u_decide.u_conflict_arb.holder_false),
    .start_ts       (start_ts),
    .d1_ts          (u_decide.u_conflict_arb.d1_ts_reg),
    .d1_src         (d1_src_reg)
);
