// ============================================================================
// bhn_dir_ways.v : D1 per-way decode, locks and live-map snapshot
// ============================================================================
`include "bhn_defs.vh"

module bhn_dir_ways #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 64,
    parameter ACK_ENTRIES = 16,
    parameter TAG_W       = 28,
    parameter SLOT_W      = 64
) (
    // ------------------------------------------------------------------------
    // Lookup in D1
    // ------------------------------------------------------------------------
    input wire [      WAYS*SLOT_W-1:0] row,
    input wire [            TAG_W-1:0] tag,
    input wire [     $clog2(SETS)-1:0] set,
    input wire                         maint,
    input wire [$clog2(NUM_CORES)-1:0] src,
    input wire [      NUM_CORES*4-1:0] live_map,
    input wire [      NUM_CORES*4-1:0] dead_map,

    // ------------------------------------------------------------------------
    // Locked ways
    // ------------------------------------------------------------------------
    input wire [                TRACKERS-1:0] lock_valid,
    input wire [   TRACKERS*$clog2(SETS)-1:0] lock_set,
    input wire [   TRACKERS*$clog2(WAYS)-1:0] lock_way,
    input wire [             ACK_ENTRIES-1:0] alock_valid,
    input wire [ACK_ENTRIES*$clog2(SETS)-1:0] alock_set,
    input wire [ACK_ENTRIES*$clog2(WAYS)-1:0] alock_way,

    // ------------------------------------------------------------------------
    // Per-way flags and snapshot for D2
    // ------------------------------------------------------------------------
    output wire [       WAYS-1:0] hit,
    output wire [       WAYS-1:0] way_valid,
    output reg  [       WAYS-1:0] locked,
    output wire [       WAYS-1:0] live_spec,
    output wire [       WAYS-1:0] dead_way,
    output wire [       WAYS-1:0] own_live,
    output wire [       WAYS-1:0] own_exact,
    output wire [     WAYS*3-1:0] spec_live,
    output wire [       WAYS-1:0] wr_live,
    output wire [       WAYS-1:0] wr_dead,
    output reg  [  WAYS*WAYS-1:0] count_gt,
    output wire [     WAYS*3-1:0] stale_ptr,
    output wire [       WAYS-1:0] stale_wr,
    output wire [            3:0] req_live,
    output reg  [  NUM_CORES-1:0] active,
    output reg  [NUM_CORES*2-1:0] epoch
);

  `include "bhn_dir_entry.vh"

  localparam CORE_W = $clog2(NUM_CORES);
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam CNT_W = $clog2(NUM_CORES + 1);

  assign req_live = live_map[src*4+:4];

  // ==========================================================================
  // Per-way decode against the live and dead maps
  // ==========================================================================
  wire [WAYS*CNT_W-1:0] count;
  wire [      WAYS-1:0] poisoned;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire [ENTRY_STATE_W-1:0] state;
      wire [        TAG_W-1:0] way_tag;
      // Holder vector and owner are decoded again in D2 for the selected way.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [    NUM_CORES-1:0] holders;
      wire [       CORE_W-1:0] owner;
      wire                     has_spec;
      /* verilator lint_on UNUSEDSIGNAL */

      bhn_sharer_dec #(
          .NUM_CORES (NUM_CORES),
          .SHARER_FMT(SHARER_FMT),
          .TAG_W     (TAG_W),
          .SLOT_W    (SLOT_W)
      ) u_dec (
          .entry    (row[way*SLOT_W+:SLOT_W]),
          .live_map (live_map),
          .dead_map (dead_map),
          .req_core (src),
          .req_live (req_live),
          .state    (state),
          .tag      (way_tag),
          .holders  (holders),
          .owner    (owner),
          .count    (count[way*CNT_W+:CNT_W]),
          .has_spec (has_spec),
          .live_spec(live_spec[way]),
          .stale_ptr(stale_ptr[way*3+:3]),
          .stale_wr (stale_wr[way]),
          .spec_live(spec_live[way*3+:3]),
          .wr_live  (wr_live[way]),
          .wr_dead  (wr_dead[way]),
          .own_exact(own_exact[way]),
          .own_live (own_live[way])
      );

      // Scrub and flush name no line, so they never hit
      assign way_valid[way] = (state == DS_S) || (state == DS_E);
      assign hit[way]       = way_valid[way] && (way_tag == tag) && !maint;
      assign dead_way[way]  = (state == DS_E) && wr_dead[way];
      assign poisoned[way]  = (state == DS_POISON);
    end
  endgenerate

  // ==========================================================================
  // Sharer count compare matrix
  // ==========================================================================
  // The victim choice needs every pairwise compare, so it is made here and
  // D2 only masks it with the candidate pool.
  integer more_way;
  integer less_way;
  always @(*) begin
    count_gt = {(WAYS * WAYS) {1'b0}};
    for (more_way = 0; more_way < WAYS; more_way = more_way + 1) begin
      for (less_way = 0; less_way < WAYS; less_way = less_way + 1) begin
        count_gt[more_way*WAYS+less_way] = (more_way != less_way)
            && (count[more_way*CNT_W+:CNT_W] > count[less_way*CNT_W+:CNT_W]);
      end
    end
  end

  // ==========================================================================
  // Locked ways
  // ==========================================================================
  // A poisoned way counts as locked, so no victim search takes it.
  integer entry;
  always @(*) begin
    locked = {WAYS{1'b0}};
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if (lock_valid[entry] && (lock_set[entry*SET_W+:SET_W] == set)) begin
        locked[lock_way[entry*WAY_W+:WAY_W]] = 1'b1;
      end
    end
    for (entry = 0; entry < ACK_ENTRIES; entry = entry + 1) begin
      if (alock_valid[entry] && (alock_set[entry*SET_W+:SET_W] == set)) begin
        locked[alock_way[entry*WAY_W+:WAY_W]] = 1'b1;
      end
    end
    locked = locked | poisoned;
  end

  // ==========================================================================
  // Live map snapshot
  // ==========================================================================
  // Cores with a live transaction and their current epochs. D2 and D3 use
  // only this copy.
  integer core;
  always @(*) begin
    for (core = 0; core < NUM_CORES; core = core + 1) begin
      active[core] = |live_map[core*4+:4];
      epoch[core*2+:2] = {
        live_map[core*4+3] || live_map[core*4+2], live_map[core*4+3] || live_map[core*4+1]
      };
    end
  end

endmodule
