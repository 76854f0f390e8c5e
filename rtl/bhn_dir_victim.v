// ============================================================================
// bhn_dir_victim.v : directory victim way choice
// ============================================================================
module bhn_dir_victim #(
    parameter WAYS = 16
) (
    input  wire [        WAYS-1:0] way_valid,
    input  wire [        WAYS-1:0] locked,
    input  wire [        WAYS-1:0] live_spec,
    input  wire [        WAYS-1:0] dead_way,
    input  wire [        WAYS-1:0] own_live,
    input  wire [   WAYS*WAYS-1:0] count_gt,
    input  wire [        WAYS-2:0] plru,
    output wire                    found,
    output reg  [        WAYS-1:0] victim,
    output reg  [$clog2(WAYS)-1:0] victim_way,
    output wire                    victim_valid,
    output wire [        WAYS-1:0] first,
    output wire [        WAYS-2:0] walk_right
);

  localparam WAY_W = $clog2(WAYS);
  localparam NODES = 2 * WAYS - 1;

  // ==========================================================================
  // Candidate pools
  // ==========================================================================
  // A way with the requester's own live bits is never evicted by it
  wire [WAYS-1:0] allowed = ~locked & ~own_live;
  wire [WAYS-1:0] free_ways = allowed & ~way_valid;
  wire [WAYS-1:0] dead_ways = allowed & way_valid & dead_way;
  wire [WAYS-1:0] quiet = allowed & ~live_spec;
  wire [WAYS-1:0] pool = (quiet != {WAYS{1'b0}}) ? quiet : allowed;

  assign found = (allowed != {WAYS{1'b0}});

  // Fewest sharers from the compare matrix made in D1. Bit i*WAYS+j is set
  // when way i has more sharers than way j.
  reg     [WAYS-1:0] fewest;
  integer            i;
  always @(*) begin
    for (i = 0; i < WAYS; i = i + 1) begin
      fewest[i] = pool[i] && ((count_gt[i*WAYS+:WAYS] & pool) == {WAYS{1'b0}});
    end
  end

  // ==========================================================================
  // Tree walk restricted to the pool
  // ==========================================================================
  // Every node's direction is found at once, and a way is reached when each
  // node above it points its way. This keeps the walk a few gates deep
  // instead of one multiplexer level per tree level.
  reg     [NODES-1:0] any;
  reg     [NODES-1:0] reach;
  reg     [ WAYS-2:0] go_right;
  reg     [ WAYS-1:0] walk;
  integer             node;
  always @(*) begin
    for (node = 0; node < WAYS; node = node + 1) begin
      any[WAYS-1+node] = fewest[node];
    end
    for (node = WAYS - 2; node >= 0; node = node - 1) begin
      any[node] = any[2*node+1] || any[2*node+2];
    end
    for (node = 0; node < WAYS - 1; node = node + 1) begin
      go_right[node] = plru[node] ? any[2*node+2] : !any[2*node+1];
    end
    reach[0] = 1'b1;
    for (node = 0; node < WAYS - 1; node = node + 1) begin
      reach[2*node+1] = reach[node] && !go_right[node];
      reach[2*node+2] = reach[node] && go_right[node];
    end
    for (node = 0; node < WAYS; node = node + 1) begin
      walk[node] = reach[WAYS-1+node];
    end
  end

  // ==========================================================================
  // Invalid way first, then a dead writer's way, lowest index
  // ==========================================================================
  // The lowest way of each pool is found by log-depth prefix ORs rather than
  // by a subtraction, whose borrow would run across every way.
  localparam PREFIX_STEPS = (WAYS > 1) ? $clog2(WAYS) : 1;

  reg [WAYS-1:0] free_below;
  reg [WAYS-1:0] dead_below;
  reg [WAYS-1:0] free_first;
  reg [WAYS-1:0] dead_first;
  always @(*) begin
    free_below = free_ways << 1;
    dead_below = dead_ways << 1;
    for (i = 0; i < PREFIX_STEPS; i = i + 1) begin
      free_below = free_below | (free_below << (1 << i));
      dead_below = dead_below | (dead_below << (1 << i));
    end
    free_first = free_ways & ~free_below;
    dead_first = dead_ways & ~dead_below;
    if (free_ways != {WAYS{1'b0}}) begin
      victim = free_first;
    end else if (dead_ways != {WAYS{1'b0}}) begin
      victim = dead_first;
    end else begin
      victim = walk;
    end
    victim_way = {WAY_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      if (victim[i]) begin
        victim_way = victim_way | i[WAY_W-1:0];
      end
    end
  end

  // A dead writer's way needs no back-invalidation
  assign victim_valid = (free_ways == {WAYS{1'b0}}) && (dead_ways == {WAYS{1'b0}});
  assign first        = (free_ways != {WAYS{1'b0}}) ? free_first : dead_first;
  assign walk_right   = go_right;

endmodule
