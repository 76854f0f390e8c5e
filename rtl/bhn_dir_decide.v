// ============================================================================
// bhn_dir_decide.v : D2 directory, conflict and victim decision
// ============================================================================
`include "bhn_defs.vh"

module bhn_dir_decide #(
    parameter NUM_CORES  = 64,
    parameter WAYS       = 16,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 28,
    parameter SLOT_W     = 64
) (
    input wire clk,

    // ------------------------------------------------------------------------
    // Older-than vector, D0 and D1
    // ------------------------------------------------------------------------
    input wire [  $clog2(NUM_CORES)-1:0] d0_src,
    input wire [  $clog2(NUM_CORES)-1:0] d1_src,
    input wire [NUM_CORES*`BHN_TS_W-1:0] start_ts,

    // ------------------------------------------------------------------------
    // Row and hit ways in D1
    // ------------------------------------------------------------------------
    input wire [WAYS*SLOT_W-1:0] d1_row,
    input wire [       WAYS-1:0] d1_hit,
    input wire [  NUM_CORES-1:0] d1_active,

    // ------------------------------------------------------------------------
    // Lookup in D2
    // ------------------------------------------------------------------------
    input wire                         evict,
    input wire                         scrub,
    input wire                         flush,
    input wire                         flush_pick,
    input wire [     $clog2(WAYS)-1:0] fl_way,
    input wire [        `BHN_RC_W-1:0] d1_class,
    input wire [$clog2(NUM_CORES)-1:0] src,
    input wire [                  3:0] req_live,
    input wire [        NUM_CORES-1:0] active,
    input wire                         older_wins,
    input wire                         evb_room,

    // ------------------------------------------------------------------------
    // Row and per-way flags from D1
    // ------------------------------------------------------------------------
    input wire [WAYS*SLOT_W-1:0] row,
    input wire [       WAYS-1:0] hit,
    input wire [       WAYS-1:0] way_valid,
    input wire [       WAYS-1:0] locked,
    input wire [       WAYS-1:0] live_spec,
    input wire [       WAYS-1:0] dead_way,
    input wire [       WAYS-1:0] own_live,
    input wire [       WAYS-1:0] own_exact,
    input wire [     WAYS*3-1:0] spec_live,
    input wire [       WAYS-1:0] wr_live,
    input wire [       WAYS-1:0] wr_dead,
    input wire [     WAYS*3-1:0] stale_ptr,
    input wire [       WAYS-1:0] stale_wr,
    input wire [  WAYS*WAYS-1:0] count_gt,
    input wire [       WAYS-2:0] plru,

    // ------------------------------------------------------------------------
    // Decision
    // ------------------------------------------------------------------------
    output reg  [                  2:0] op,
    output reg                          write,
    output reg                          touch,
    output reg                          insert,
    output reg                          replay,
    output reg                          fail,
    output wire                         atomic_fail,
    output reg                          snp_valid,
    output reg  [    `BHN_SNP_OP_W-1:0] snp_op,
    output reg                          snp_all,
    output reg                          snp_other,
    output reg  [        NUM_CORES-1:0] hit_holders,
    output wire [        NUM_CORES-1:0] requester_bit,
    output wire [$clog2(NUM_CORES)-1:0] owner,
    output reg                          need_wbl,
    output reg                          data_mem,
    output reg                          data_none,
    output reg  [     `BHN_STATE_W-1:0] grant,
    output reg  [    `BHN_STATUS_W-1:0] status,
    output reg                          wb_accept,
    output reg                          need_ack,
    output reg                          lock,
    output wire [             WAYS-1:0] target,
    output wire [     $clog2(WAYS)-1:0] way,
    output wire [           SLOT_W-1:0] hit_entry,
    output wire [           SLOT_W-1:0] entry,
    output wire [                  2:0] entry_stale_ptr,
    output wire                         entry_stale_wr,
    output reg                          spec_rd_set,
    output reg                          spec_wr_set,
    output wire [                  1:0] spec_epoch,
    output reg  [        NUM_CORES-1:0] victim_holders,
    output reg  [            TAG_W-1:0] victim_tag,
    output wire                         victim_owner_e,
    output reg                          abort_any,
    output reg                          abort_victim,
    output reg                          abort_holders,
    output reg                          abort_requester,
    output reg                          abort_req_false,
    output reg  [        NUM_CORES-1:0] victim_aborts,
    output reg  [        NUM_CORES-1:0] victim_false,
    output wire [        NUM_CORES-1:0] conflict,
    output wire [        NUM_CORES-1:0] conflict_false,
    output reg  [     `BHN_CAUSE_W-1:0] abort_cause,
    output reg                          fl_retry,
    output reg                          fl_evict
);

  // ==========================================================================
  // Geometry and encoder operations
  // ==========================================================================
  `include "bhn_dir_entry.vh"

  localparam CORE_W = $clog2(NUM_CORES);
  localparam WAY_W = $clog2(WAYS);

  // ==========================================================================
  // Request class
  // ==========================================================================
  // The class is decoded in D1 so the D2 decision starts from flags.
  wire d1_tx_read_shared = (d1_class == `BHN_RC_TX_READ_SH);
  wire d1_tx_read_unique = (d1_class == `BHN_RC_TX_READ_UN);
  wire d1_tx_reg_read = (d1_class == `BHN_RC_TX_REG_READ);
  wire d1_tx_reg_write = (d1_class == `BHN_RC_TX_REG_WRITE);
  wire d1_read_shared = (d1_class == `BHN_RC_READ_SHARED);
  wire d1_read_unique = (d1_class == `BHN_RC_READ_UNIQUE);
  wire d1_upgrade = (d1_class == `BHN_RC_UPGRADE);
  wire d1_dma_read = (d1_class == `BHN_RC_DMA_READ);
  wire d1_dma_write = (d1_class == `BHN_RC_DMA_WRITE);
  wire d1_atomic = (d1_class == `BHN_RC_ATOMIC);

  reg  tx_read_shared;
  reg  tx_read_unique;
  reg  tx_reg_read;
  reg  tx_reg_write;
  reg  transactional;
  reg  dma;
  reg  atomic;
  reg  invalidate;
  reg  dma_read;
  reg  access_read;
  reg  access_write;
  reg  decided;
  reg  read_class;
  reg  upgrade_class;
  reg  write_back;
  reg  write_class;

  always @(posedge clk) begin
    tx_read_shared <= d1_tx_read_shared;
    tx_read_unique <= d1_tx_read_unique;
    tx_reg_read <= d1_tx_reg_read;
    tx_reg_write <= d1_tx_reg_write;
    transactional <= d1_tx_read_shared || d1_tx_read_unique || d1_tx_reg_read || d1_tx_reg_write;
    dma <= d1_dma_read || d1_dma_write;
    atomic <= d1_atomic;
    invalidate <= d1_atomic || d1_dma_write;
    dma_read <= d1_dma_read;
    access_read <= d1_read_shared || d1_tx_read_shared || d1_tx_reg_read || d1_dma_read;
    access_write   <= d1_read_unique || d1_upgrade || d1_tx_read_unique || d1_tx_reg_write
        || d1_atomic || d1_dma_write;
    decided        <= d1_read_shared || d1_read_unique || d1_upgrade
        || (d1_class == `BHN_RC_WRITE_BACK) || (d1_class == `BHN_RC_WRITE_CLEAN)
        || d1_tx_read_shared || d1_tx_read_unique || d1_tx_reg_read || d1_tx_reg_write
        || d1_atomic || d1_dma_read || d1_dma_write;
    read_class <= d1_read_shared || d1_read_unique || d1_tx_read_shared || d1_tx_read_unique;
    upgrade_class <= d1_upgrade || d1_tx_reg_write;
    write_back <= (d1_class == `BHN_RC_WRITE_BACK);
    write_class <= (d1_class == `BHN_RC_WRITE_BACK) || (d1_class == `BHN_RC_WRITE_CLEAN);
  end

  // The requester's core is decoded in D1 as well, so D2 reads a one-hot
  // vector instead of decoding and selecting by the core number.
  reg [NUM_CORES-1:0] src_bit;

  always @(posedge clk) begin
    src_bit <= {{(NUM_CORES - 1) {1'b0}}, 1'b1} << d1_src;
  end

  wire request = !evict && !scrub && !flush;

  // The class register also holds a stale issue class during Evict and
  // maintenance lookups, so the DMA flag is qualified with the request.
  wire dma_request = request && dma;
  assign requester_bit = dma_request ? {NUM_CORES{1'b0}} : src_bit;
  wire req_active = (req_live != 4'b0000);

  assign spec_epoch = {req_live[3] || req_live[2], req_live[3] || req_live[1]};

  // ==========================================================================
  // Hit way fields, selected in D1
  // ==========================================================================
  // The fields that need only the row and the hit are decoded and selected
  // at the end of D1 and registered, so the D2 decision starts from the hit
  // entry's holders and state instead of decoding every way of the row.
  wire [WAYS*ENTRY_STATE_W-1:0] d1_way_state;
  wire [              WAYS-1:0] d1_way_coarse;
  wire [              WAYS-1:0] d1_way_overflow;
  wire [    WAYS*NUM_CORES-1:0] d1_way_holders;
  wire [       WAYS*CORE_W-1:0] d1_way_owner;
  wire [    WAYS*NUM_CORES-1:0] d1_way_ovf_active;

  genvar slot;
  generate
    for (slot = 0; slot < WAYS; slot = slot + 1) begin : g_d1_way
      /* verilator lint_off PINCONNECTEMPTY */
      bhn_dir_vectors #(
          .NUM_CORES (NUM_CORES),
          .SHARER_FMT(SHARER_FMT),
          .TAG_W     (TAG_W),
          .SLOT_W    (SLOT_W)
      ) u_d1_vectors (
          .entry     (d1_row[slot*SLOT_W+:SLOT_W]),
          .spec_live (3'b000),
          .wr_live   (1'b0),
          .active    (d1_active),
          .state     (d1_way_state[slot*ENTRY_STATE_W+:ENTRY_STATE_W]),
          .coarse    (d1_way_coarse[slot]),
          .overflow  (d1_way_overflow[slot]),
          .holders   (d1_way_holders[slot*NUM_CORES+:NUM_CORES]),
          .owner     (d1_way_owner[slot*CORE_W+:CORE_W]),
          .readers   (),
          .writer    (),
          .ovf_active(d1_way_ovf_active[slot*NUM_CORES+:NUM_CORES])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  reg     [       SLOT_W-1:0] d1_hit_entry;
  reg     [        WAY_W-1:0] d1_hit_way;
  reg     [ENTRY_STATE_W-1:0] d1_hit_state;
  reg                         d1_hit_coarse;
  reg                         d1_hit_overflow;
  reg     [    NUM_CORES-1:0] d1_hit_holders;
  reg     [       CORE_W-1:0] d1_hit_owner;
  reg     [    NUM_CORES-1:0] d1_hit_ovf_active;
  reg     [         WAYS-1:0] d1_own_owner;
  reg     [         WAYS-1:0] d1_poisoned;
  reg     [         WAYS-1:0] d1_way_src;
  reg     [         WAYS-1:0] d1_way_other;
  reg     [         WAYS-1:0] d1_way_any;

  integer                     i;

  // Requester among the holders of each way
  wire    [    NUM_CORES-1:0] d1_src_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << d1_src;

  always @(*) begin
    d1_hit_entry      = {SLOT_W{1'b0}};
    d1_hit_way        = {WAY_W{1'b0}};
    d1_hit_state      = {ENTRY_STATE_W{1'b0}};
    d1_hit_coarse     = 1'b0;
    d1_hit_overflow   = 1'b0;
    d1_hit_holders    = {NUM_CORES{1'b0}};
    d1_hit_owner      = {CORE_W{1'b0}};
    d1_hit_ovf_active = {NUM_CORES{1'b0}};

    for (i = 0; i < WAYS; i = i + 1) begin
      if (d1_hit[i]) begin
        d1_hit_entry      = d1_hit_entry | d1_row[i*SLOT_W+:SLOT_W];
        d1_hit_way        = d1_hit_way | i[WAY_W-1:0];
        d1_hit_state      = d1_hit_state | d1_way_state[i*ENTRY_STATE_W+:ENTRY_STATE_W];
        d1_hit_coarse     = d1_hit_coarse | d1_way_coarse[i];
        d1_hit_overflow   = d1_hit_overflow | d1_way_overflow[i];
        d1_hit_holders    = d1_hit_holders | d1_way_holders[i*NUM_CORES+:NUM_CORES];
        d1_hit_owner      = d1_hit_owner | d1_way_owner[i*CORE_W+:CORE_W];
        d1_hit_ovf_active = d1_hit_ovf_active | d1_way_ovf_active[i*NUM_CORES+:NUM_CORES];

      end
      d1_own_owner[i] = d1_hit[i] && (d1_way_owner[i*CORE_W+:CORE_W] == d1_src);
      d1_poisoned[i] = (d1_way_state[i*ENTRY_STATE_W+:ENTRY_STATE_W] == DS_POISON);
      d1_way_src[i] = d1_hit[i]
          && ((d1_way_holders[i*NUM_CORES+:NUM_CORES] & d1_src_bit) != {NUM_CORES{1'b0}});
      d1_way_other[i] = d1_hit[i]
          && ((d1_way_holders[i*NUM_CORES+:NUM_CORES] & ~d1_src_bit) != {NUM_CORES{1'b0}});
      d1_way_any[i] = d1_hit[i] && (d1_way_holders[i*NUM_CORES+:NUM_CORES] != {NUM_CORES{1'b0}});
    end
  end

  reg [   SLOT_W-1:0] hit_entry_reg;
  reg [    WAY_W-1:0] hit_way;
  reg                 hit_coarse;
  reg                 hit_overflow;
  reg [   CORE_W-1:0] hit_owner;
  reg [NUM_CORES-1:0] hit_ovf_active;
  reg                 hit_is_e;
  reg [     WAYS-1:0] own_owner;
  reg [     WAYS-1:0] poisoned;
  reg                 holders_src;
  reg                 holders_other;
  reg                 holders_any;

  always @(posedge clk) begin
    hit_entry_reg  <= d1_hit_entry;
    hit_way        <= d1_hit_way;
    hit_coarse     <= d1_hit_coarse;
    hit_overflow   <= d1_hit_overflow;
    hit_holders    <= d1_hit_holders;
    hit_owner      <= d1_hit_owner;
    hit_ovf_active <= d1_hit_ovf_active;
    hit_is_e       <= (d1_hit_state == DS_E);
    own_owner      <= d1_own_owner;
    poisoned       <= d1_poisoned;
    holders_src    <= (d1_way_src != {WAYS{1'b0}});
    holders_other  <= (d1_way_other != {WAYS{1'b0}});
    holders_any    <= (d1_way_any != {WAYS{1'b0}});
  end

  assign hit_entry = hit_entry_reg;

  // ==========================================================================
  // Holder and speculation vectors of every way
  // ==========================================================================
  // Every way is decoded in parallel, so the hit and the late victim choice
  // only select finished vectors.
  wire [WAYS*ENTRY_STATE_W-1:0] way_state;
  wire [    WAYS*NUM_CORES-1:0] way_holders;
  wire [    WAYS*NUM_CORES-1:0] way_readers;
  wire [    WAYS*NUM_CORES-1:0] way_writer;
  wire [    WAYS*NUM_CORES-1:0] way_ovf_active;

  generate
    for (slot = 0; slot < WAYS; slot = slot + 1) begin : g_way
      /* verilator lint_off PINCONNECTEMPTY */
      bhn_dir_vectors #(
          .NUM_CORES (NUM_CORES),
          .SHARER_FMT(SHARER_FMT),
          .TAG_W     (TAG_W),
          .SLOT_W    (SLOT_W)
      ) u_vectors (
          .entry     (row[slot*SLOT_W+:SLOT_W]),
          .spec_live (spec_live[slot*3+:3]),
          .wr_live   (wr_live[slot]),
          .active    (active),
          .state     (way_state[slot*ENTRY_STATE_W+:ENTRY_STATE_W]),
          .coarse    (),
          .overflow  (),
          .holders   (way_holders[slot*NUM_CORES+:NUM_CORES]),
          .owner     (),
          .readers   (way_readers[slot*NUM_CORES+:NUM_CORES]),
          .writer    (way_writer[slot*NUM_CORES+:NUM_CORES]),
          .ovf_active(way_ovf_active[slot*NUM_CORES+:NUM_CORES])
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // ==========================================================================
  // Hit way
  // ==========================================================================
  // Live speculation comes late in D1, so the readers and the writer of the
  // hit way are still selected here.
  reg [NUM_CORES-1:0] hit_readers;
  reg [NUM_CORES-1:0] hit_writer;
  reg [          2:0] hit_stale_ptr;
  reg                 hit_wr_dead;
  reg                 hit_stale_wr;
  reg                 hit_own_exact;
  reg                 hit_wr_live;
  reg                 hit_own_writer;

  always @(*) begin
    hit_readers   = {NUM_CORES{1'b0}};
    hit_writer    = {NUM_CORES{1'b0}};
    hit_stale_ptr = 3'b000;
    hit_wr_dead   = 1'b0;
    hit_stale_wr  = 1'b0;
    hit_own_exact = 1'b0;
    hit_wr_live   = 1'b0;
    for (i = 0; i < WAYS; i = i + 1) begin
      if (hit[i]) begin
        hit_readers   = hit_readers | way_readers[i*NUM_CORES+:NUM_CORES];
        hit_writer    = hit_writer | way_writer[i*NUM_CORES+:NUM_CORES];
        hit_stale_ptr = hit_stale_ptr | stale_ptr[i*3+:3];
        hit_wr_dead   = hit_wr_dead | wr_dead[i];
        hit_stale_wr  = hit_stale_wr | stale_wr[i];
        hit_own_exact = hit_own_exact | own_exact[i];
        hit_wr_live   = hit_wr_live | wr_live[i];
      end
    end
    hit_own_writer = ((own_owner & wr_live) != {WAYS{1'b0}});
  end

  wire hit_any = (hit != {WAYS{1'b0}});

  // ==========================================================================
  // Poisoned ways
  // ==========================================================================
  // A poisoned way lost its line and holders, so a request that misses in
  // its set cannot know whether a core still holds the line. The way also
  // arrives marked as locked.
  wire poisoned_miss = !hit_any && (poisoned != {WAYS{1'b0}});

  assign owner = hit_owner;

  // ==========================================================================
  // Conflicts
  // ==========================================================================
  wire requester_loses;
  wire requester_false;
  wire [NUM_CORES-1:0] holder_aborts;
  wire [`BHN_CAUSE_W-1:0] holder_cause;

  // An inactive transactional requester fails before any conflict counts
  wire arbitrate = request && decided && hit_any && (!transactional || req_active);

  // So does an atomic from a core with an active transaction
  wire atomic_fails = atomic && req_active;
  wire contest = arbitrate && !atomic_fails;

  assign atomic_fail = request && atomic_fails;

  // The false holder aborts are formed in D3 from the conflict sets, so the
  // masked vector is left to the arbiter's checker.
  /* verilator lint_off PINCONNECTEMPTY */
  bhn_conflict_arb #(
      .NUM_CORES(NUM_CORES)
  ) u_conflict_arb (
      .clk            (clk),
      .d0_src         (d0_src),
      .d1_src         (d1_src),
      .start_ts       (start_ts),
      .enable         (contest),
      .access_read    (access_read),
      .access_write   (access_write),
      .dma            (dma_request),
      .transactional  (transactional),
      .older_wins     (older_wins),
      .src            (src),
      .readers        (hit_readers),
      .writer         (hit_writer),
      .ovf_active     (hit_ovf_active),
      .e_owner        (hit_holders & {NUM_CORES{hit_is_e}}),
      .requester_loses(requester_loses),
      .requester_false(requester_false),
      .holder_aborts  (holder_aborts),
      .holder_false   (),
      .holder_cause   (holder_cause),
      .conflict       (conflict),
      .conflict_false (conflict_false)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire holder_any = (holder_aborts != {NUM_CORES{1'b0}});

  // A writer of an aborted epoch, or one that loses here, leaves the E entry
  // empty and is not snooped. The decision reads the holders from before the
  // drop, and each branch tests the drop itself.
  wire writer_loses = contest && (access_read || access_write) && hit_wr_live
      && !(hit_own_writer && !dma_request) && !requester_loses;
  wire drop = hit_any && (hit_wr_dead || writer_loses);
  wire live_hit = hit_any && !drop;
  wire names_requester = hit_any && holders_src && !dma_request;
  wire any_others = dma_request ? holders_any : holders_other;
  wire hit_e = hit_any && hit_is_e;
  wire coarse = hit_any && hit_coarse;

  // ==========================================================================
  // Victim, or the way a flush names
  // ==========================================================================
  wire victim_found;
  wire [WAYS-1:0] victim_choice;
  wire [WAY_W-1:0] victim_way;
  wire victim_valid;
  wire [WAYS-1:0] victim_first;
  wire [WAYS-2:0] walk_right;

  bhn_dir_victim #(
      .WAYS(WAYS)
  ) u_victim (
      .way_valid   (way_valid),
      .locked      (locked),
      .live_spec   (live_spec),
      .dead_way    (dead_way),
      .own_live    (own_live),
      .count_gt    (count_gt),
      .plru        (plru),
      .found       (victim_found),
      .victim      (victim_choice),
      .victim_way  (victim_way),
      .victim_valid(victim_valid),
      .first       (victim_first),
      .walk_right  (walk_right)
  );

  wire [WAYS-1:0] flush_way = {{(WAYS - 1) {1'b0}}, 1'b1} << fl_way;
  wire            unlocked_any = (locked != {WAYS{1'b1}});
  wire            own_false = ((~locked & own_exact) == {WAYS{1'b0}});

  // Fields of each way that the leaving way takes along. A holder whose only
  // live bits are overflow bits has a false abort.
  localparam REC_W = TAG_W + ENTRY_STATE_W + 3 * NUM_CORES;
  localparam NODES = 2 * WAYS - 1;

  reg     [   WAYS*REC_W-1:0] way_record;
  reg     [  NODES*REC_W-1:0] walk_record;
  reg     [        REC_W-1:0] first_record;
  reg     [        REC_W-1:0] leaving_record;
  reg     [ENTRY_STATE_W-1:0] victim_state;
  wire    [         WAYS-1:0] early_leaving = flush_pick ? flush_way : victim_first;
  wire                        early_pick = flush_pick || !victim_valid;
  integer                     node;

  // The pseudo-LRU walk decides last, so its record is chosen by a tree of
  // selects that follows the walk, each node by its own direction, and the
  // free, dead or flushed way by an AND-OR beside it.
  always @(*) begin
    first_record = {REC_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      way_record[i*REC_W+:REC_W] = {
        row[i*SLOT_W+ENTRY_TAG+:TAG_W],
        way_state[i*ENTRY_STATE_W+:ENTRY_STATE_W],
        way_holders[i*NUM_CORES+:NUM_CORES],
        way_ovf_active[i*NUM_CORES+:NUM_CORES]
            & ~way_readers[i*NUM_CORES+:NUM_CORES] & ~way_writer[i*NUM_CORES+:NUM_CORES],
        way_readers[i*NUM_CORES+:NUM_CORES] | way_writer[i*NUM_CORES+:NUM_CORES]
            | way_ovf_active[i*NUM_CORES+:NUM_CORES]
      };
      walk_record[(WAYS-1+i)*REC_W+:REC_W] = way_record[i*REC_W+:REC_W];
      if (early_leaving[i]) begin
        first_record = first_record | way_record[i*REC_W+:REC_W];
      end
    end
    for (node = WAYS - 2; node >= 0; node = node - 1) begin
      walk_record[node*REC_W+:REC_W] = walk_right[node] ? walk_record[(2*node+2)*REC_W+:REC_W]
          : walk_record[(2*node+1)*REC_W+:REC_W];
    end
    leaving_record = early_pick ? first_record : walk_record[0+:REC_W];
    {victim_tag, victim_state, victim_holders, victim_false, victim_aborts} = leaving_record;
  end

  assign victim_owner_e = (victim_state == DS_E);

  // ==========================================================================
  // Decision
  // ==========================================================================
  reg allocate;
  reg clear_poison;

  // The decision only flags which vectors the aborts and snoops take. The
  // vectors and flags are registered apart and combined in D3, so no late
  // flag here loads a whole core vector.
  always @(*) begin
    op              = ENC_KEEP;
    write           = 1'b0;
    touch           = 1'b0;
    allocate        = 1'b0;
    insert          = 1'b0;
    replay          = 1'b0;
    fail            = 1'b0;
    snp_valid       = 1'b0;
    snp_op          = `BHN_SNP_INV;
    snp_all         = 1'b0;
    snp_other       = 1'b0;
    need_wbl        = 1'b0;
    data_mem        = 1'b0;
    data_none       = 1'b0;
    grant           = `BHN_CS_I;
    status          = `BHN_ST_OK;
    wb_accept       = 1'b0;
    need_ack        = 1'b0;
    lock            = 1'b0;
    spec_rd_set     = 1'b0;
    spec_wr_set     = 1'b0;
    abort_any       = 1'b0;
    abort_victim    = 1'b0;
    abort_holders   = 1'b0;
    abort_requester = 1'b0;
    abort_req_false = 1'b0;
    abort_cause     = `BHN_CAUSE_CAPACITY;
    fl_retry        = 1'b0;
    fl_evict        = 1'b0;
    clear_poison    = 1'b0;

    if (scrub) begin
      // Scrub visit, every way resolved in D3
      write = 1'b1;

    end else if (flush) begin
      // Flush of one way, an I way completes at once. A poisoned way is
      // written I with nothing to evict.
      if ((poisoned & flush_way) != {WAYS{1'b0}}) begin
        op           = ENC_CLEAR;
        write        = 1'b1;
        clear_poison = 1'b1;
      end else if ((locked & flush_way) != {WAYS{1'b0}}) begin
        fl_retry = 1'b1;
      end else if ((way_valid & flush_way) == {WAYS{1'b0}}) begin
        fl_retry = 1'b0;
      end else if ((dead_way & flush_way) != {WAYS{1'b0}}) begin
        write = 1'b1;
      end else if (!evb_room) begin
        fl_retry = 1'b1;
      end else begin
        op           = ENC_CLEAR;
        write        = 1'b1;
        insert       = 1'b1;
        fl_evict     = 1'b1;
        abort_any    = ((flush_way & live_spec) != {WAYS{1'b0}});
        abort_victim = 1'b1;
      end

    end else if (evict) begin
      // Evict removes the requester, hit or miss
      if (drop) begin
        write = 1'b1;
      end else if (names_requester) begin
        op    = ENC_REMOVE;
        write = 1'b1;
      end
      if (hit_any && (hit_own_exact || (hit_overflow && req_active))) begin
        abort_any       = 1'b1;
        abort_requester = 1'b1;
        abort_req_false = !hit_own_exact;
      end

    end else if (!decided) begin
      // Class not decided here
      fail      = 1'b1;
      status    = `BHN_ST_FAIL;
      data_none = 1'b1;

    end else if (transactional && !req_active) begin
      // Transaction no longer active
      status    = `BHN_ST_FAIL;
      data_none = 1'b1;

    end else if (atomic_fails) begin
      // Atomic inside the requester's own transaction
      status          = `BHN_ST_FAIL;
      data_none       = 1'b1;
      abort_any       = 1'b1;
      abort_requester = 1'b1;
      abort_cause     = `BHN_CAUSE_ATOMIC;

    end else if (requester_loses) begin
      // Losing transactional requester
      status          = `BHN_ST_FAIL;
      data_none       = 1'b1;
      abort_any       = 1'b1;
      abort_requester = 1'b1;
      abort_req_false = requester_false;
      abort_cause     = `BHN_CAUSE_CONFLICT;

    end else if (poisoned_miss) begin
      // Miss beside a poisoned way, answered with an error and no change.
      // Written-back data still goes to memory.
      data_none = 1'b1;
      if (write_class) begin
        wb_accept = 1'b1;
      end else begin
        status = `BHN_ST_ERR;
      end

    end else begin
      // Requester wins, losing holders are aborted
      abort_any     = holder_any;
      abort_holders = 1'b1;
      abort_cause   = holder_cause;
      write         = drop;
      if (read_class) begin
        // Reads
        write       = 1'b1;
        touch       = 1'b1;
        need_ack    = 1'b1;
        lock        = 1'b1;
        spec_rd_set = tx_read_shared;
        spec_wr_set = tx_read_unique;
        if (!hit_any) begin
          allocate = 1'b1;
          op       = ENC_OWNER;
          data_mem = 1'b1;
          grant    = `BHN_CS_E;
          if (!unlocked_any) begin
            replay = 1'b1;
          end else if (!victim_found) begin
            // Every unlocked way holds the requester's own live bits
            abort_any       = 1'b1;
            abort_holders   = 1'b0;
            abort_requester = 1'b1;
            abort_req_false = own_false;
            abort_cause     = `BHN_CAUSE_CAPACITY;
            if (transactional) begin
              write     = 1'b0;
              touch     = 1'b0;
              need_ack  = 1'b0;
              lock      = 1'b0;
              allocate  = 1'b0;
              data_mem  = 1'b0;
              data_none = 1'b1;
              grant     = `BHN_CS_I;
              status    = `BHN_ST_FAIL;
            end else begin
              replay = 1'b1;
            end
          end else if (victim_valid && !evb_room) begin
            replay = 1'b1;
          end else begin
            insert        = victim_valid;
            abort_any     = ((victim_choice & live_spec) != {WAYS{1'b0}});
            abort_holders = 1'b0;
            abort_victim  = 1'b1;
            abort_cause   = `BHN_CAUSE_CAPACITY;
          end
        end else if (drop) begin
          // Entry left empty by the writer's removal
          op       = ENC_OWNER;
          data_mem = 1'b1;
          grant    = `BHN_CS_E;
        end else if (hit_e && !names_requester) begin
          snp_valid = 1'b1;
          snp_all   = 1'b1;
          need_wbl  = 1'b1;
          if (access_read) begin
            snp_op = `BHN_SNP_FWD_SHARED;
            op     = ENC_ADD;
            grant  = `BHN_CS_S;
          end else begin
            snp_op = `BHN_SNP_FWD_UNIQUE;
            op     = ENC_OWNER;
            grant  = `BHN_CS_E;
          end
        end else if (!any_others) begin
          op       = ENC_OWNER;
          data_mem = 1'b1;
          grant    = `BHN_CS_E;
        end else if (access_read) begin
          op       = ENC_ADD;
          data_mem = 1'b1;
          grant    = `BHN_CS_S;
        end else begin
          op        = ENC_OWNER;
          data_mem  = 1'b1;
          grant     = `BHN_CS_E;
          snp_valid = 1'b1;
          snp_other = 1'b1;
        end
      end else if (upgrade_class) begin
        // Upgrade and speculative write registration
        data_none = 1'b1;
        if (names_requester && !coarse && !drop) begin
          op          = ENC_OWNER;
          write       = 1'b1;
          touch       = 1'b1;
          grant       = `BHN_CS_E;
          need_ack    = 1'b1;
          lock        = 1'b1;
          snp_valid   = any_others;
          snp_other   = 1'b1;
          spec_wr_set = tx_reg_write;
        end else begin
          status = `BHN_ST_FAIL;
        end
      end else if (tx_reg_read) begin
        // Speculative read registration
        data_none = 1'b1;
        if (names_requester && !drop) begin
          op          = ENC_MARK;
          write       = 1'b1;
          touch       = 1'b1;
          need_ack    = 1'b1;
          lock        = 1'b1;
          spec_rd_set = 1'b1;
        end else begin
          status = `BHN_ST_FAIL;
        end
      end else if (invalidate) begin
        // Atomic and DMA write, every holder invalidated
        data_mem = 1'b1;
        if (live_hit) begin
          op        = ENC_CLEAR;
          write     = 1'b1;
          snp_valid = 1'b1;
          snp_all   = 1'b1;
          need_wbl  = hit_e;
        end
      end else if (dma_read) begin
        // DMA read, only an owner is invalidated
        data_mem = 1'b1;
        if (live_hit && hit_e) begin
          op        = ENC_CLEAR;
          write     = 1'b1;
          snp_valid = 1'b1;
          snp_all   = 1'b1;
          need_wbl  = 1'b1;
        end
      end else if (write_back) begin
        // Write-back
        data_none = 1'b1;
        if (hit_e && names_requester && !drop) begin
          op        = ENC_CLEAR;
          write     = 1'b1;
          wb_accept = 1'b1;
        end else if (names_requester && !drop) begin
          op    = ENC_REMOVE;
          write = 1'b1;
        end
      end else begin
        // Write-clean, the last class decided here
        data_none = 1'b1;
        if (hit_e && names_requester && !drop) begin
          wb_accept = 1'b1;
          lock      = 1'b1;
        end
      end

      // Overflow counted a holder as a reader, so a holder keeps the bit
      if ((op == ENC_OWNER) && names_requester && live_hit && hit_overflow && req_active) begin
        spec_rd_set = 1'b1;
      end
    end

    if (replay) begin
      write  = 1'b0;
      touch  = 1'b0;
      lock   = 1'b0;
      insert = 1'b0;
    end
  end

  // ==========================================================================
  // Written way and its entry
  // ==========================================================================
  assign target = allocate ? victim_choice : (fl_evict || clear_poison) ? flush_way
      : (scrub || flush) ? {WAYS{1'b0}} : hit;
  assign way = allocate ? victim_way : flush ? fl_way : hit_way;
  assign entry = drop ? {SLOT_W{1'b0}} : hit_entry;
  assign entry_stale_ptr = hit_stale_ptr;
  assign entry_stale_wr = hit_stale_wr;

endmodule
