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
    // Lookup in D2
    // ------------------------------------------------------------------------
    input wire                         evict,
    input wire                         scrub,
    input wire                         flush,
    input wire [     $clog2(WAYS)-1:0] fl_way,
    input wire [        `BHN_RC_W-1:0] req_class,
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
    output reg                          snp_valid,
    output reg  [    `BHN_SNP_OP_W-1:0] snp_op,
    output reg  [        NUM_CORES-1:0] snp_tgt,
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
    output wire [           SLOT_W-1:0] entry,
    output wire [                  2:0] entry_stale_ptr,
    output wire                         entry_stale_wr,
    output reg                          spec_rd_set,
    output reg                          spec_wr_set,
    output wire [                  1:0] spec_epoch,
    output wire [        NUM_CORES-1:0] victim_holders,
    output wire [            TAG_W-1:0] victim_tag,
    output wire                         victim_owner_e,
    output reg  [        NUM_CORES-1:0] abort_cores,
    output reg  [        NUM_CORES-1:0] abort_false,
    output reg  [     `BHN_CAUSE_W-1:0] abort_cause,
    output reg                          fl_retry,
    output reg                          fl_evict
);

  // ==========================================================================
  // Geometry and encoder operations
  // ==========================================================================
  localparam CORE_W = $clog2(NUM_CORES);
  localparam WAY_W = $clog2(WAYS);

  localparam [2:0] ENC_KEEP = 3'd0;
  localparam [2:0] ENC_OWNER = 3'd1;
  localparam [2:0] ENC_ADD = 3'd2;
  localparam [2:0] ENC_REMOVE = 3'd3;
  localparam [2:0] ENC_CLEAR = 3'd4;
  localparam [2:0] ENC_MARK = 3'd5;

  // ==========================================================================
  // Request class
  // ==========================================================================
  wire request = !evict && !scrub && !flush;
  wire tx_read_shared = (req_class == `BHN_RC_TX_READ_SH);
  wire tx_read_unique = (req_class == `BHN_RC_TX_READ_UN);
  wire tx_reg_read = (req_class == `BHN_RC_TX_REG_READ);
  wire tx_reg_write = (req_class == `BHN_RC_TX_REG_WRITE);
  wire transactional = tx_read_shared || tx_read_unique || tx_reg_read || tx_reg_write;
  wire dma = (req_class == `BHN_RC_DMA_READ) || (req_class == `BHN_RC_DMA_WRITE);
  wire access_read = (req_class == `BHN_RC_READ_SHARED) || tx_read_shared || tx_reg_read
      || (req_class == `BHN_RC_DMA_READ);
  wire access_write = (req_class == `BHN_RC_READ_UNIQUE) || (req_class == `BHN_RC_UPGRADE)
      || tx_read_unique || tx_reg_write || (req_class == `BHN_RC_ATOMIC)
      || (req_class == `BHN_RC_DMA_WRITE);
  wire decided = transactional || (req_class == `BHN_RC_READ_SHARED)
      || (req_class == `BHN_RC_READ_UNIQUE) || (req_class == `BHN_RC_UPGRADE)
      || (req_class == `BHN_RC_WRITE_BACK) || (req_class == `BHN_RC_WRITE_CLEAN);

  wire [NUM_CORES-1:0] requester_bit = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << src;
  wire req_active = (req_live != 4'b0000);

  assign spec_epoch = {req_live[3] || req_live[2], req_live[3] || req_live[1]};

  // ==========================================================================
  // Hit way
  // ==========================================================================
  reg     [SLOT_W-1:0] hit_entry;
  reg     [ WAY_W-1:0] hit_way;
  reg     [       2:0] hit_spec_live;
  reg     [       2:0] hit_stale_ptr;
  reg                  hit_wr_live;
  reg                  hit_wr_dead;
  reg                  hit_stale_wr;
  reg                  hit_own_exact;
  integer              i;

  always @(*) begin
    hit_entry     = {SLOT_W{1'b0}};
    hit_way       = {WAY_W{1'b0}};
    hit_spec_live = 3'b000;
    hit_stale_ptr = 3'b000;
    hit_wr_live   = 1'b0;
    hit_wr_dead   = 1'b0;
    hit_stale_wr  = 1'b0;
    hit_own_exact = 1'b0;
    for (i = 0; i < WAYS; i = i + 1) begin
      if (hit[i]) begin
        hit_entry     = hit_entry | row[i*SLOT_W+:SLOT_W];
        hit_way       = hit_way | i[WAY_W-1:0];
        hit_spec_live = hit_spec_live | spec_live[i*3+:3];
        hit_stale_ptr = hit_stale_ptr | stale_ptr[i*3+:3];
        hit_wr_live   = hit_wr_live | wr_live[i];
        hit_wr_dead   = hit_wr_dead | wr_dead[i];
        hit_stale_wr  = hit_stale_wr | stale_wr[i];
        hit_own_exact = hit_own_exact | own_exact[i];
      end
    end
  end

  wire                    hit_any = (hit != {WAYS{1'b0}});
  wire [`BHN_STATE_W-1:0] hit_state;
  wire                    hit_coarse;
  wire                    hit_overflow;
  wire [   NUM_CORES-1:0] hit_holders;
  wire [   NUM_CORES-1:0] hit_readers;
  wire [   NUM_CORES-1:0] hit_writer;
  wire [   NUM_CORES-1:0] hit_ovf_active;

  bhn_dir_vectors #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_hit_vectors (
      .entry     (hit_entry),
      .spec_live (hit_spec_live),
      .wr_live   (hit_wr_live),
      .active    (active),
      .state     (hit_state),
      .coarse    (hit_coarse),
      .overflow  (hit_overflow),
      .holders   (hit_holders),
      .owner     (owner),
      .readers   (hit_readers),
      .writer    (hit_writer),
      .ovf_active(hit_ovf_active)
  );

  // ==========================================================================
  // Conflicts
  // ==========================================================================
  wire requester_loses;
  wire requester_false;
  wire [NUM_CORES-1:0] holder_aborts;
  wire [NUM_CORES-1:0] holder_false;
  wire [`BHN_CAUSE_W-1:0] holder_cause;

  // An inactive transactional requester fails before any conflict counts
  wire arbitrate = request && decided && hit_any && (!transactional || req_active);

  bhn_conflict_arb #(
      .NUM_CORES(NUM_CORES)
  ) u_conflict_arb (
      .clk            (clk),
      .d0_src         (d0_src),
      .d1_src         (d1_src),
      .start_ts       (start_ts),
      .enable         (arbitrate),
      .access_read    (access_read),
      .access_write   (access_write),
      .dma            (dma),
      .transactional  (transactional),
      .older_wins     (older_wins),
      .src            (src),
      .readers        (hit_readers),
      .writer         (hit_writer),
      .ovf_active     (hit_ovf_active),
      .e_owner        ((hit_state == `BHN_DS_E) ? hit_holders : {NUM_CORES{1'b0}}),
      .requester_loses(requester_loses),
      .requester_false(requester_false),
      .holder_aborts  (holder_aborts),
      .holder_false   (holder_false),
      .holder_cause   (holder_cause)
  );

  // A writer of an aborted epoch, or one that loses here, leaves the E entry
  // empty and is not snooped.
  wire drop = hit_any && (hit_wr_dead || ((holder_aborts & hit_writer) != {NUM_CORES{1'b0}}));
  wire live_hit = hit_any && !drop;
  wire [NUM_CORES-1:0] holders = live_hit ? hit_holders : {NUM_CORES{1'b0}};
  wire names_requester = holders[src];
  wire [NUM_CORES-1:0] others = holders & ~requester_bit;
  wire any_others = (others != {NUM_CORES{1'b0}});
  wire hit_e = live_hit && (hit_state == `BHN_DS_E);
  wire coarse = live_hit && hit_coarse;

  // ==========================================================================
  // Victim, or the way a flush names
  // ==========================================================================
  wire victim_found;
  wire [WAYS-1:0] victim_choice;
  wire [WAY_W-1:0] victim_way;
  wire victim_valid;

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
      .victim_valid(victim_valid)
  );

  wire [  WAYS-1:0] flush_way = {{(WAYS - 1) {1'b0}}, 1'b1} << fl_way;
  wire [  WAYS-1:0] leaving = flush ? flush_way : victim_choice;
  wire              unlocked_any = (locked != {WAYS{1'b1}});
  wire              own_false = ((~locked & own_exact) == {WAYS{1'b0}});

  reg  [SLOT_W-1:0] victim_entry;
  reg  [       2:0] victim_spec_live;
  reg               victim_wr_live;
  always @(*) begin
    victim_entry     = {SLOT_W{1'b0}};
    victim_spec_live = 3'b000;
    victim_wr_live   = 1'b0;
    for (i = 0; i < WAYS; i = i + 1) begin
      if (leaving[i]) begin
        victim_entry     = victim_entry | row[i*SLOT_W+:SLOT_W];
        victim_spec_live = victim_spec_live | spec_live[i*3+:3];
        victim_wr_live   = victim_wr_live | wr_live[i];
      end
    end
  end

  wire [`BHN_STATE_W-1:0] victim_state;
  wire [   NUM_CORES-1:0] victim_readers;
  wire [   NUM_CORES-1:0] victim_writer;
  wire [   NUM_CORES-1:0] victim_ovf_active;

  // Only the holder and speculation vectors of the victim are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    victim_coarse;
  wire                    victim_overflow;
  wire [      CORE_W-1:0] victim_owner;
  /* verilator lint_on UNUSEDSIGNAL */

  bhn_dir_vectors #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_victim_vectors (
      .entry     (victim_entry),
      .spec_live (victim_spec_live),
      .wr_live   (victim_wr_live),
      .active    (active),
      .state     (victim_state),
      .coarse    (victim_coarse),
      .overflow  (victim_overflow),
      .holders   (victim_holders),
      .owner     (victim_owner),
      .readers   (victim_readers),
      .writer    (victim_writer),
      .ovf_active(victim_ovf_active)
  );

  wire [NUM_CORES-1:0] victim_exact = victim_readers | victim_writer;
  wire [NUM_CORES-1:0] victim_aborts = victim_exact | victim_ovf_active;

  assign victim_tag     = victim_entry[2+:TAG_W];
  assign victim_owner_e = (victim_state == `BHN_DS_E);

  // ==========================================================================
  // Decision
  // ==========================================================================
  reg allocate;

  always @(*) begin
    op          = ENC_KEEP;
    write       = 1'b0;
    touch       = 1'b0;
    allocate    = 1'b0;
    insert      = 1'b0;
    replay      = 1'b0;
    fail        = 1'b0;
    snp_valid   = 1'b0;
    snp_op      = `BHN_SNP_INV;
    snp_tgt     = {NUM_CORES{1'b0}};
    need_wbl    = 1'b0;
    data_mem    = 1'b0;
    data_none   = 1'b0;
    grant       = `BHN_CS_I;
    status      = `BHN_ST_OK;
    wb_accept   = 1'b0;
    need_ack    = 1'b0;
    lock        = 1'b0;
    spec_rd_set = 1'b0;
    spec_wr_set = 1'b0;
    abort_cores = {NUM_CORES{1'b0}};
    abort_false = {NUM_CORES{1'b0}};
    abort_cause = `BHN_CAUSE_CAPACITY;
    fl_retry    = 1'b0;
    fl_evict    = 1'b0;

    if (scrub) begin
      // Scrub visit, every way resolved in D3
      write = 1'b1;

    end else if (flush) begin
      // Flush of one way, an I way completes at once
      if ((locked & flush_way) != {WAYS{1'b0}}) begin
        fl_retry = 1'b1;
      end else if ((way_valid & flush_way) == {WAYS{1'b0}}) begin
        fl_retry = 1'b0;
      end else if ((dead_way & flush_way) != {WAYS{1'b0}}) begin
        write = 1'b1;
      end else if (!evb_room) begin
        fl_retry = 1'b1;
      end else begin
        op          = ENC_CLEAR;
        write       = 1'b1;
        insert      = 1'b1;
        fl_evict    = 1'b1;
        abort_cores = victim_aborts;
        abort_false = victim_aborts & ~victim_exact;
      end

    end else if (evict) begin
      // Evict removes the requester, hit or miss
      if (names_requester) begin
        op    = ENC_REMOVE;
        write = 1'b1;
      end else if (drop) begin
        write = 1'b1;
      end
      if (hit_any && (hit_own_exact || (hit_overflow && req_active))) begin
        abort_cores = requester_bit;
        abort_false = hit_own_exact ? {NUM_CORES{1'b0}} : requester_bit;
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

    end else if (requester_loses) begin
      // Losing transactional requester
      status      = `BHN_ST_FAIL;
      data_none   = 1'b1;
      abort_cores = requester_bit;
      abort_false = requester_false ? requester_bit : {NUM_CORES{1'b0}};
      abort_cause = `BHN_CAUSE_CONFLICT;

    end else begin
      // Requester wins, losing holders are aborted
      abort_cores = holder_aborts;
      abort_false = holder_false;
      abort_cause = holder_cause;
      write       = drop;
      case (req_class)

        // --------------------------------------------------------------------
        // Reads
        // --------------------------------------------------------------------
        `BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE, `BHN_RC_TX_READ_SH, `BHN_RC_TX_READ_UN: begin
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
              abort_cores = requester_bit;
              abort_false = own_false ? requester_bit : {NUM_CORES{1'b0}};
              abort_cause = `BHN_CAUSE_CAPACITY;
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
              insert      = victim_valid;
              abort_cores = victim_aborts;
              abort_false = victim_aborts & ~victim_exact;
              abort_cause = `BHN_CAUSE_CAPACITY;
            end
          end else if (hit_e && !names_requester) begin
            snp_valid = 1'b1;
            snp_tgt   = holders;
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
            snp_tgt   = others;
          end
        end

        // --------------------------------------------------------------------
        // Upgrade and speculative write registration
        // --------------------------------------------------------------------
        `BHN_RC_UPGRADE, `BHN_RC_TX_REG_WRITE: begin
          data_none = 1'b1;
          if (names_requester && !coarse) begin
            op          = ENC_OWNER;
            write       = 1'b1;
            touch       = 1'b1;
            grant       = `BHN_CS_E;
            need_ack    = 1'b1;
            lock        = 1'b1;
            snp_valid   = any_others;
            snp_tgt     = others;
            spec_wr_set = tx_reg_write;
          end else begin
            status = `BHN_ST_FAIL;
          end
        end

        // --------------------------------------------------------------------
        // Speculative read registration
        // --------------------------------------------------------------------
        `BHN_RC_TX_REG_READ: begin
          data_none = 1'b1;
          if (names_requester) begin
            op          = ENC_MARK;
            write       = 1'b1;
            touch       = 1'b1;
            need_ack    = 1'b1;
            lock        = 1'b1;
            spec_rd_set = 1'b1;
          end else begin
            status = `BHN_ST_FAIL;
          end
        end

        // --------------------------------------------------------------------
        // Write-backs
        // --------------------------------------------------------------------
        `BHN_RC_WRITE_BACK: begin
          data_none = 1'b1;
          if (hit_e && names_requester) begin
            op        = ENC_CLEAR;
            write     = 1'b1;
            wb_accept = 1'b1;
          end else if (names_requester) begin
            op    = ENC_REMOVE;
            write = 1'b1;
          end
        end

        // Write-clean, the last class decided here
        default: begin
          data_none = 1'b1;
          if (hit_e && names_requester) begin
            wb_accept = 1'b1;
            lock      = 1'b1;
          end
        end
      endcase

      // Overflow counted the new owner as a reader, so it keeps the bit
      if ((op == ENC_OWNER) && live_hit && hit_overflow && req_active) begin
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
  assign target = allocate ? victim_choice : fl_evict ? flush_way
      : (scrub || flush) ? {WAYS{1'b0}} : hit;
  assign way = allocate ? victim_way : flush ? fl_way : hit_way;
  assign entry = drop ? {SLOT_W{1'b0}} : hit_entry;
  assign entry_stale_ptr = hit_stale_ptr;
  assign entry_stale_wr = hit_stale_wr;

endmodule
