// ============================================================================
// bhn_conflict_arb.v : transactional conflict sets and winner choice
// ============================================================================
`include "bhn_defs.vh"

module bhn_conflict_arb #(
    parameter NUM_CORES = 64
) (
    input wire clk,

    // ------------------------------------------------------------------------
    // D0 and D1 older-than inputs
    // ------------------------------------------------------------------------
    input wire [  $clog2(NUM_CORES)-1:0] d0_src,
    input wire [  $clog2(NUM_CORES)-1:0] d1_src,
    input wire [NUM_CORES*`BHN_TS_W-1:0] start_ts,

    // ------------------------------------------------------------------------
    // D2 access and entry
    // ------------------------------------------------------------------------
    input wire                         enable,
    input wire                         access_read,
    input wire                         access_write,
    input wire                         dma,
    input wire                         transactional,
    input wire                         older_wins,
    input wire [$clog2(NUM_CORES)-1:0] src,
    input wire [        NUM_CORES-1:0] readers,
    input wire [        NUM_CORES-1:0] writer,
    input wire [        NUM_CORES-1:0] ovf_active,
    input wire [        NUM_CORES-1:0] e_owner,

    // ------------------------------------------------------------------------
    // D2 decision
    // ------------------------------------------------------------------------
    output wire                    requester_loses,
    output wire                    requester_false,
    output wire [   NUM_CORES-1:0] holder_aborts,
    output wire [   NUM_CORES-1:0] holder_false,
    output wire [`BHN_CAUSE_W-1:0] holder_cause,
    output wire [   NUM_CORES-1:0] conflict,
    output wire [   NUM_CORES-1:0] conflict_false
);

  localparam CORE_W = $clog2(NUM_CORES);
  localparam TS_W = `BHN_TS_W;

  // ==========================================================================
  // Older-than vector
  // ==========================================================================
  // D0 selects the requester's start timestamp, D1 compares it with every
  // core, and D2 only combines the registered vector with the conflict set.
  reg     [     TS_W-1:0] d1_ts_reg;
  reg     [NUM_CORES-1:0] d2_older_reg;
  reg     [NUM_CORES-1:0] d1_older;
  reg                     negative;
  integer                 core;

  always @(posedge clk) begin
    d1_ts_reg <= start_ts[d0_src*TS_W+:TS_W];
  end

  // The low 31 bits are compared nibble by nibble, which gives the borrow
  // into the sign bit of the difference without a 31-cell ripple.
  function low_below;
    input [TS_W-2:0] minuend;
    input [TS_W-2:0] subtrahend;
    reg     [TS_W-1:0] left;
    reg     [TS_W-1:0] right;
    integer            nibble;
    begin
      left      = {1'b0, minuend};
      right     = {1'b0, subtrahend};
      low_below = 1'b0;
      for (nibble = 0; nibble < TS_W / 4; nibble = nibble + 1) begin
        low_below = (left[nibble*4+:4] < right[nibble*4+:4])
            || ((left[nibble*4+:4] == right[nibble*4+:4]) && low_below);
      end
    end
  endfunction

  // Transaction a is older than b when ts_b - ts_a is positive as a signed
  // 32-bit number, and equal timestamps go to the lower core number.
  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      negative = start_ts[core*TS_W+TS_W-1] ^ d1_ts_reg[TS_W-1] ^
          low_below(start_ts[core*TS_W+:TS_W-1], d1_ts_reg[TS_W-2:0]);
      d1_older[core] = (start_ts[core*TS_W+:TS_W] == d1_ts_reg) ? (d1_src < core[CORE_W-1:0])
          : !negative;
    end
  end

  always @(posedge clk) begin
    d2_older_reg <= d1_older;
  end

  // ==========================================================================
  // Conflict sets
  // ==========================================================================
  // A DMA requester has no core, so every holder counts as another core.
  wire [NUM_CORES-1:0] requester_bit = dma ? {NUM_CORES{1'b0}}
      : {{(NUM_CORES - 1) {1'b0}}, 1'b1} << src;
  wire [NUM_CORES-1:0] others = ~requester_bit & {NUM_CORES{enable}};

  // A DMA read of an E line invalidates the owner, so a live reader that owns
  // the line conflicts as well.
  wire [NUM_CORES-1:0] exact_read = writer | (dma ? (readers & e_owner) : {NUM_CORES{1'b0}});
  wire [NUM_CORES-1:0] exact_write = readers | writer;
  wire [NUM_CORES-1:0] exact = others & ((access_write ? exact_write : {NUM_CORES{1'b0}})
      | (access_read ? exact_read : {NUM_CORES{1'b0}}));
  wire [NUM_CORES-1:0] through_overflow = others & ((access_write ? ovf_active : {NUM_CORES{1'b0}})
      | ((access_read && dma) ? (ovf_active & e_owner) : {NUM_CORES{1'b0}}));

  assign conflict       = exact | through_overflow;
  assign conflict_false = conflict & ~exact;

  // ==========================================================================
  // Winner
  // ==========================================================================
  // Non-transactional and DMA requesters always win, and under older-wins a
  // transaction wins only against younger ones.
  wire [NUM_CORES-1:0] not_younger = conflict & ~d2_older_reg;
  wire requester_wins = !transactional || !older_wins || (not_younger == {NUM_CORES{1'b0}});

  assign requester_loses = !requester_wins;
  assign requester_false = (not_younger & exact) == {NUM_CORES{1'b0}};
  assign holder_aborts   = requester_wins ? conflict : {NUM_CORES{1'b0}};
  assign holder_false    = holder_aborts & ~exact;
  assign holder_cause    = dma ? `BHN_CAUSE_DMA : `BHN_CAUSE_CONFLICT;

endmodule
