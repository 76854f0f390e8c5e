// ============================================================================
// conflict_arb_formal.sv : conflict arbiter decisions for every input
// ============================================================================
`include "bhn_defs.vh"

module conflict_arb_formal #(
    parameter NUM_CORES = 4
) (
    input wire                         clk,
    input wire [$clog2(NUM_CORES)-1:0] d0_src,
    input wire                         enable,
    input wire                         access_read,
    input wire                         access_write,
    input wire                         dma,
    input wire                         transactional,
    input wire                         older_wins,
    input wire [        NUM_CORES-1:0] readers,
    input wire [        NUM_CORES-1:0] writer,
    input wire [        NUM_CORES-1:0] ovf_active,
    input wire [        NUM_CORES-1:0] e_owner,
    input wire [        NUM_CORES-1:0] live
);

  localparam CORE_W          = $clog2(NUM_CORES);
  localparam TS_W            = `BHN_TS_W;
  localparam [TS_W-1:0] HALF = {1'b1, {(TS_W - 1) {1'b0}}};

  // ==========================================================================
  // Timestamps and requester through D2
  // ==========================================================================
  // The start timestamps are held for the whole trace. Every live transaction
  // started within 2^31 ticks after base, which may sit anywhere on the
  // 32-bit circle, so the live window can span the wrap.
  (* anyconst *)reg [NUM_CORES*TS_W-1:0] start_ts;
  (* anyconst *)reg [          TS_W-1:0] base;

  reg [        CORE_W-1:0] d1_src_reg;
  reg [        CORE_W-1:0] d2_src_reg;
  reg [               1:0] cycles = 2'd0;

  always @(posedge clk) begin
    d1_src_reg <= d0_src;
    d2_src_reg <= d1_src_reg;
    if (cycles != 2'd2) cycles <= cycles + 2'd1;
  end

  wire                    requester_loses;
  wire                    requester_false;
  wire [   NUM_CORES-1:0] holder_aborts;
  wire [   NUM_CORES-1:0] holder_false;
  wire [`BHN_CAUSE_W-1:0] holder_cause;
  wire [   NUM_CORES-1:0] arb_conflict;
  wire [   NUM_CORES-1:0] arb_conflict_false;

  bhn_conflict_arb #(
      .NUM_CORES(NUM_CORES)
  ) u_arb (
      .clk            (clk),
      .d0_src         (d0_src),
      .d1_src         (d1_src_reg),
      .start_ts       (start_ts),
      .enable         (enable),
      .access_read    (access_read),
      .access_write   (access_write),
      .dma            (dma),
      .transactional  (transactional),
      .older_wins     (older_wins),
      .src            (d2_src_reg),
      .readers        (readers),
      .writer         (writer),
      .ovf_active     (ovf_active),
      .e_owner        (e_owner),
      .requester_loses(requester_loses),
      .requester_false(requester_false),
      .holder_aborts  (holder_aborts),
      .holder_false   (holder_false),
      .holder_cause   (holder_cause),
      .conflict       (arb_conflict),
      .conflict_false (arb_conflict_false)
  );

  // ==========================================================================
  // Assumptions
  // ==========================================================================
  // Speculative bits reach the arbiter only for live transactions, a
  // transactional requester is live, and a DMA access is never
  // transactional.
  integer c;

  always @(*) begin
    assume (((readers | writer | ovf_active) & ~live) == {NUM_CORES{1'b0}});
    assume (!transactional || live[d2_src_reg]);
    assume (!(dma && transactional));
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      if (live[c]) assume ((start_ts[c*TS_W+:TS_W] - base) < HALF);
    end
  end

  // ==========================================================================
  // Reference conflict set and oldest live transaction
  // ==========================================================================
  reg [NUM_CORES-1:0] others;
  reg [NUM_CORES-1:0] conflict;
  reg [   CORE_W-1:0] oldest;
  reg [     TS_W-1:0] oldest_age;
  reg [     TS_W-1:0] age;
  reg                 any_live;

  always @(*) begin
    others = {NUM_CORES{1'b1}};
    if (!dma) others[d2_src_reg] = 1'b0;
    conflict = {NUM_CORES{1'b0}};
    if (enable && access_write) conflict = conflict | readers | writer | ovf_active;
    if (enable && access_read) conflict = conflict | writer;
    if (enable && access_read && dma) conflict = conflict | ((readers | ovf_active) & e_owner);
    conflict   = conflict & others;

    oldest     = {CORE_W{1'b0}};
    oldest_age = {TS_W{1'b1}};
    any_live   = 1'b0;
    for (c = 0; c < NUM_CORES; c = c + 1) begin
      age = start_ts[c*TS_W+:TS_W] - base;
      if (live[c] && (!any_live || age < oldest_age)) begin
        oldest     = c[CORE_W-1:0];
        oldest_age = age;
        any_live   = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties at D2
  // ==========================================================================
  wire decide  = (cycles == 2'd2) && enable;
  wire contest = decide && transactional && older_wins;

  always @(*) begin
    if (decide) begin
      // every conflict aborts one side
      for (c = 0; c < NUM_CORES; c = c + 1) begin
        if (conflict[c]) assert (requester_loses || holder_aborts[c]);
      end
      assert ((holder_aborts & ~conflict) == {NUM_CORES{1'b0}});
      assert (!(requester_loses && (holder_aborts != {NUM_CORES{1'b0}})));

      // a winning requester aborts the whole conflict set
      assert (arb_conflict == conflict);
      if (!requester_loses) begin
        assert ((holder_aborts == arb_conflict) && (holder_false == arb_conflict_false));
      end

      // plain and DMA requesters win
      if (!transactional || dma) assert (!requester_loses && (holder_aborts == conflict));
      if (!older_wins) assert (!requester_loses && (holder_aborts == conflict));
      if (holder_aborts != {NUM_CORES{1'b0}}) begin
        assert (holder_cause == (dma ? `BHN_CAUSE_DMA : `BHN_CAUSE_CONFLICT));
      end
    end

    // oldest live transaction wins
    if (contest && any_live) begin
      if (oldest == d2_src_reg) begin
        assert (!requester_loses);
      end else begin
        assert (!holder_aborts[oldest]);
      end
    end
  end

endmodule
