// ============================================================================
// tb_dir_pipe.sv : directory pipeline unit testbench with directory model
// ============================================================================
`include "bhn_defs.vh"

module tb_dir_pipe #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter ACK_ENTRIES = 16,
    parameter EVQ_ENTRIES = 4,
    parameter DIR_BANKS   = 8,
    parameter CYCLES      = 20000
);

  `include "dir_pipe_dut.svh"
  `include "bhn_dir_entry.vh"

  // Transaction inputs held idle
  assign live_map   = '0;
  assign dead_map   = '0;
  assign start_ts   = '0;
  assign older_wins = 1'b0;

  localparam [2:0] SLICE = 3'd5;

  // ==========================================================================
  // Directory model
  // ==========================================================================
  typedef struct packed {
    logic [1:0]           dir_state;
    logic [TAG_W-1:0]     tag;
    logic                 coarse;
    logic [15:0]          groups;
    logic [NUM_CORES-1:0] holder_set;
  } entry_t;

  entry_t            model_dir [SETS] [WAYS];
  bit     [WAYS-2:0] model_plru[SETS];

  function automatic bit [NUM_CORES-1:0] holders_of(entry_t e);
    bit [NUM_CORES-1:0] h;
    h = '0;
    if (e.dir_state != DS_I) begin
      if (e.coarse) begin
        for (int c = 0; c < NUM_CORES; c++) h[c] = e.groups[c/GROUP_SIZE];
      end else begin
        h = e.holder_set;
      end
    end
    return h;
  endfunction

  function automatic entry_t make_owner(int core, bit [TAG_W-1:0] tag);
    entry_t e;
    e                  = '0;
    e.dir_state        = DS_E;
    e.tag              = tag;
    e.holder_set       = '0;
    e.holder_set[core] = 1'b1;
    return e;
  endfunction

  int coarse_events;

  function automatic entry_t add_sharer(entry_t e, int core);
    entry_t n;
    n    = e;
    n.dir_state = DS_S;
    if (e.coarse) begin
      n.groups[core/GROUP_SIZE] = 1'b1;
    end else if (!e.holder_set[core] && (SHARER_FMT == 0) && ($countones(e.holder_set) == 3)) begin
      n.coarse = 1'b1;
      n.groups = '0;
      for (int c = 0; c < NUM_CORES; c++) if (e.holder_set[c]) n.groups[c/GROUP_SIZE] = 1'b1;
      n.groups[core/GROUP_SIZE] = 1'b1;
      n.holder_set              = '0;
      coarse_events++;
    end else begin
      n.holder_set[core] = 1'b1;
    end
    return n;
  endfunction

  function automatic entry_t remove_sharer(entry_t e, int core);
    entry_t n;
    n = e;
    if (!e.coarse) begin
      n.holder_set[core] = 1'b0;
      if (n.holder_set == '0) n = '0;
    end
    return n;
  endfunction

  `include "dir_pipe_victim.svh"

  // Victim is an invalid unlocked way first, then fewest sharers under PLRU
  function automatic int pick_victim(int set, bit [WAYS-1:0] locked, output bit found,
                                     output bit holds_line);
    bit [WAYS-1:0] pool, fewest;
    int least;
    found      = 0;
    holds_line = 0;
    for (int w = 0; w < WAYS; w++) begin
      if (!locked[w]) begin
        found = 1;
        if (model_dir[set][w].dir_state == DS_I) return w;
      end
    end
    if (!found) return 0;
    holds_line = 1;
    pool       = ~locked;
    least      = NUM_CORES + 1;
    for (int w = 0; w < WAYS; w++) begin
      if (pool[w] && (holder_count(model_dir[set][w]) < least)) begin
        least = holder_count(model_dir[set][w]);
      end
    end
    for (int w = 0; w < WAYS; w++) begin
      fewest[w] = pool[w] && (holder_count(model_dir[set][w]) == least);
    end
    return plru_pick(model_plru[set], fewest);
  endfunction

  // ==========================================================================
  // Written slot decode
  // ==========================================================================
  function automatic entry_t decode_slot(bit [SLOT_W-1:0] s, output string problem);
    entry_t e;
    e           = '0;
    problem     = "";
    e.dir_state = s[1:0];
    e.tag       = s[2+:TAG_W];
    if (e.dir_state == 2'd3) problem = "state 3";
    if (SHARER_FMT == 0) begin
      bit [2:0] pvalid = s[21+TAG_W+:3];
      e.coarse = s[2+TAG_W];
      if (s[24+TAG_W+:3] != 0 || s[33+TAG_W] || s[34+TAG_W]) problem = "speculative bits set";
      if (e.coarse) begin
        e.groups = s[3+TAG_W+:16];
        if (pvalid != 0) problem = "pointers valid in coarse mode";
        if (e.dir_state != DS_S) problem = "coarse entry not in S";
      end else begin
        for (int k = 0; k < 3; k++) begin
          if (pvalid[k]) begin
            int p = s[3+TAG_W+6*k+:6];
            if (p >= NUM_CORES) problem = "pointer out of range";
            else if (e.holder_set[p]) problem = "duplicate pointer";
            else e.holder_set[p] = 1'b1;
          end
        end
        if (e.dir_state == DS_E && pvalid != 3'b001) problem = "E owner not pointer 0 alone";
        if (e.dir_state == DS_S && pvalid == 3'b000) problem = "S entry without sharer";
      end
      for (int b = 35 + TAG_W; b < SLOT_W; b++) if (s[b]) problem = "spare bit set";
    end else begin
      e.holder_set = s[2+TAG_W+:NUM_CORES];
      for (int b = 2 + TAG_W + NUM_CORES; b < SLOT_W; b++)
      if (s[b]) problem = "speculative or spare bit set";
      if (e.dir_state == DS_E && $countones(e.holder_set) != 1)
        problem = "E without a single owner";
      if (e.dir_state == DS_S && e.holder_set == 0) problem = "S entry without sharer";
    end
    if (e.dir_state == DS_I) e = '0;
    return e;
  endfunction

  function automatic bit same_entry(entry_t a, entry_t b);
    if (a.dir_state != b.dir_state) return 0;
    if (a.dir_state == DS_I) return 1;
    return (a.tag == b.tag) && (a.coarse == b.coarse) && (a.coarse ? (a.groups == b.groups) : (a.holder_set == b.holder_set));
  endfunction

  // ==========================================================================
  // Requester side: tracker slots, Evicts, locks, eviction buffer
  // ==========================================================================
  typedef enum int {
    SLOT_FREE,
    SLOT_PEND,
    SLOT_PIPE,
    SLOT_HOLD
  } slot_state_t;

  typedef struct {
    slot_state_t   state;
    int            request_class;
    int            src;
    bit [47:0]     addr;
    int            issue_cycle;
    bit [WAYS-1:0] locked_d1;
    int            evb_free_d2;
    int            evb_flight_d2;
    int            hold;
  } slot_t;

  typedef struct {
    int        src;
    bit [7:0]  tag;
    bit [47:0] addr;
  } evict_t;

  // Maintenance lookup in flight
  typedef struct {
    bit            flush;
    int            set;
    int            way;
    int            issue_cycle;
    bit [WAYS-1:0] locked_d1;
    int            evb_free_d2;
    int            evb_flight_d2;
  } maint_t;

  maint_t                         maint_sent        [          $];
  bit                             scrub_pending;
  bit                             flush_pending;
  int                             flush_wait;
  bit                             maint_on;

  slot_t                          slot              [   TRACKERS];
  int                             ack_hold          [ACK_ENTRIES];
  evict_t                         evict_sent        [          $];
  evict_t                         comp_expected     [          $];
  evict_t                         evict_next;
  int                             cycle;
  int                             evb_used;
  int                             evb_insert_history[          4];
  int                             errors;
  int                             phase;
  bit                             generating;

  // Traffic pools
  int                             set_pool          [          6];
  bit     [            TAG_W-1:0] tag_pool          [       SETS] [$];

  // Decision row coverage
  int                             row_hits          [string];

  // Stimulus state
  int                             pending_list      [          $];
  int                             offer_id;
  bit                             offer_valid;
  bit                             offer_blocked;
  bit                             evict_have;
  string                          last_row;
  int                             evb_free_rate;
  int                             rsp_ready_rate;
  int                             directed_hold;
  bit     [            SET_W-1:0] d3_set_known;
  reg     [         TRACKERS-1:0] lock_valid_n;
  reg     [   TRACKERS*SET_W-1:0] lock_set_n;
  reg     [   TRACKERS*WAY_W-1:0] lock_way_n;
  reg     [      ACK_ENTRIES-1:0] alock_valid_n;
  reg     [ACK_ENTRIES*SET_W-1:0] alock_set_n;
  reg     [ACK_ENTRIES*WAY_W-1:0] alock_way_n;

  task automatic fail_check(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic int rand_range(int n);
    return $urandom_range(n - 1, 0);
  endfunction

  function automatic bit [47:0] make_addr(int set, bit [TAG_W-1:0] tag);
    bit [47:0] a;
    a      = {tag, set[SET_W-1:0], SLICE, 6'b0};
    a[5:0] = $urandom_range(63, 0);
    return a;
  endfunction

  function automatic bit [47:0] random_line();
    int set = set_pool[rand_range(phase==2?1 : 6)];
    // Wide sharing needs a few hot lines per set.
    int tags = (phase == 3) ? 2 : tag_pool[set].size();
    return make_addr(set, tag_pool[set][rand_range(tags)]);
  endfunction

  function automatic int random_core();
    // A few cores do most of the sharing so sets reach four sharers
    if (phase != 3 && $urandom_range(3, 0) != 0) return rand_range(NUM_CORES < 6 ? NUM_CORES : 6);
    return rand_range(NUM_CORES);
  endfunction

  function automatic int random_class();
    int r = $urandom_range(99, 0);
    if (phase == 3) return (r < 90) ? `BHN_RC_READ_SHARED : `BHN_RC_READ_UNIQUE;
    if (r < 32) return `BHN_RC_READ_SHARED;
    if (r < 52) return `BHN_RC_READ_UNIQUE;
    if (r < 68) return `BHN_RC_UPGRADE;
    if (r < 82) return `BHN_RC_WRITE_BACK;
    if (r < 90) return `BHN_RC_WRITE_CLEAN;
    if (r < 94) return `BHN_RC_ATOMIC;
    if (r < 97) return `BHN_RC_DMA_WRITE;
    return `BHN_RC_DMA_READ;
  endfunction

  function automatic bit set_blocked(bit [SET_W-1:0] set);
    for (int s = 0; s < 3; s++) begin
      if (blk_set_valid[s] && blk_set[s*SET_W+:SET_W] == set) return 1;
    end
    if (blk_bank_valid && (DIR_BANKS > 1) && (set[BANK_W-1:0] == blk_bank)) return 1;
    if (blk_bank_valid && (DIR_BANKS == 1)) return 1;
    return 0;
  endfunction

  function automatic bit set_in_flight(bit [SET_W-1:0] set);
    for (int s = 0; s < 3; s++) begin
      if (blk_set_valid[s] && blk_set[s*SET_W+:SET_W] == set) return 1;
    end
    return 0;
  endfunction

  function automatic bit [WAYS-1:0] locked_ways(bit [SET_W-1:0] set);
    bit [WAYS-1:0] m = '0;
    for (int t = 0; t < TRACKERS; t++) begin
      if (lock_valid[t] && lock_set[t*SET_W+:SET_W] == set) m[lock_way[t*WAY_W+:WAY_W]] = 1'b1;
    end
    for (int a = 0; a < ACK_ENTRIES; a++) begin
      if (alock_valid[a] && alock_set[a*SET_W+:SET_W] == set) m[alock_way[a*WAY_W+:WAY_W]] = 1'b1;
    end
    return m;
  endfunction

  // ==========================================================================
  // Expected lookup result
  // ==========================================================================
  task automatic check_lookup(int id);
    slot_t             r = slot[id];
    bit    [SET_W-1:0] set = r.addr[9+:SET_W];
    bit    [TAG_W-1:0] tag = r.addr[9+SET_W+:TAG_W];
    int                hit_way = -1;
    entry_t e, n;
    bit [NUM_CORES-1:0] h, others, requester_bit;
    bit names, is_exclusive;
    bit
        expected_replay = 0,
        expected_fail = 0,
        expected_snp = 0,
        expected_wbl = 0,
        expected_mem = 0,
        expected_none = 0;
    bit
        expected_accept = 0,
        expected_ack = 0,
        expected_lock = 0,
        expected_touch = 0,
        expected_alloc = 0,
        expected_insert = 0;
    bit [          2:0] expected_op = `BHN_SNP_INV;
    bit [NUM_CORES-1:0] expected_tgt = '0;
    bit [1:0] expected_grant = `BHN_CS_I, expected_status = `BHN_ST_OK;
    int expected_way = 0, expected_owner = 0;
    bit found, holds_line;
    string row;

    d3_set_known = set;

    for (int w = 0; w < WAYS; w++) begin
      if (model_dir[set][w].dir_state != DS_I && model_dir[set][w].tag == tag) hit_way = w;
    end
    e                    = (hit_way >= 0) ? model_dir[set][hit_way] : '0;
    n                    = e;
    h                    = holders_of(e);
    requester_bit        = '0;
    requester_bit[r.src] = 1'b1;
    names                = h[r.src];
    others               = h & ~requester_bit;
    is_exclusive         = (e.dir_state == DS_E);
    expected_way         = (hit_way >= 0) ? hit_way : 0;

    case (r.request_class)
      `BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE: begin
        expected_ack   = 1;
        expected_lock  = 1;
        expected_touch = 1;
        if (hit_way < 0) begin
          expected_way   = pick_victim(set, r.locked_d1, found, holds_line);
          expected_alloc = 1;
          expected_mem   = 1;
          expected_grant = `BHN_CS_E;
          if (!found) begin
            expected_replay = 1;
            row             = "replay_no_victim";
          end else if (holds_line && !(r.evb_free_d2 > r.evb_flight_d2)) begin
            expected_replay = 1;
            row             = "replay_evb_full";
          end else begin
            expected_insert = holds_line;
            row             = holds_line ? "read_miss_evict" : "read_miss";
            e               = model_dir[set][expected_way];
            n               = make_owner(r.src, tag);
          end
        end else if (is_exclusive && !names) begin
          expected_snp = 1;
          expected_wbl = 1;
          expected_tgt = h;
          for (int c = 0; c < NUM_CORES; c++) if (h[c]) expected_owner = c;
          if (r.request_class == `BHN_RC_READ_SHARED) begin
            expected_op    = `BHN_SNP_FWD_SHARED;
            expected_grant = `BHN_CS_S;
            n              = add_sharer(e, r.src);
            row            = "rs_fwd_shared";
          end else begin
            expected_op    = `BHN_SNP_FWD_UNIQUE;
            expected_grant = `BHN_CS_E;
            n              = make_owner(r.src, tag);
            row            = "ru_fwd_unique";
          end
        end else if (others == 0) begin
          expected_mem   = 1;
          expected_grant = `BHN_CS_E;
          n              = make_owner(r.src, tag);
          row            = "read_only_requester";
        end else if (r.request_class == `BHN_RC_READ_SHARED) begin
          expected_mem   = 1;
          expected_grant = `BHN_CS_S;
          n              = add_sharer(e, r.src);
          row            = "rs_shared";
        end else begin
          expected_mem   = 1;
          expected_grant = `BHN_CS_E;
          expected_snp   = 1;
          expected_tgt   = others;
          n              = make_owner(r.src, tag);
          row            = e.coarse ? "ru_inv_coarse" : "ru_inv";
        end
      end
      `BHN_RC_UPGRADE: begin
        expected_none = 1;
        // A coarse entry cannot show that the requester still holds its copy.
        if (names && !(hit_way >= 0 && e.coarse)) begin
          expected_grant = `BHN_CS_E;
          expected_ack   = 1;
          expected_lock  = 1;
          expected_touch = 1;
          expected_snp   = (others != 0);
          expected_tgt   = others;
          n              = make_owner(r.src, tag);
          row            = expected_snp ? "upgrade_inv" : "upgrade_alone";
        end else begin
          expected_status = `BHN_ST_FAIL;
          row      = (hit_way < 0) ? "upgrade_fail_miss" :
                     (names ? "upgrade_fail_coarse" : "upgrade_fail_hit");
        end
      end
      `BHN_RC_WRITE_BACK: begin
        expected_none = 1;
        if (is_exclusive && names) begin
          expected_accept = 1;
          n               = '0;
          row             = "wb_accept";
        end else if (names) begin
          n   = remove_sharer(e, r.src);
          row = "wb_remove";
        end else begin
          row = (hit_way < 0) ? "wb_miss" : "wb_other";
        end
      end
      `BHN_RC_WRITE_CLEAN: begin
        expected_none = 1;
        if (is_exclusive && names) begin
          expected_accept = 1;
          expected_lock   = 1;
          row             = "wc_accept";
        end else begin
          row = (hit_way < 0) ? "wc_miss" : "wc_other";
        end
      end
      // Far atomics and DMA writes invalidate every holder, the atomic's own
      // requester included. A DMA request names no core, so its src is noise.
      `BHN_RC_ATOMIC, `BHN_RC_DMA_WRITE: begin
        expected_mem = 1;
        if (hit_way >= 0) begin
          expected_snp = 1;
          expected_tgt = h;
          expected_wbl = is_exclusive;
          for (int c = 0; c < NUM_CORES; c++) if (h[c]) expected_owner = c;
          n   = '0;
          row = (r.request_class == `BHN_RC_ATOMIC) ? "atomic_inv" : "dma_write_inv";
          if (e.coarse) row = {row, "_coarse"};
          else if (is_exclusive) row = {row, "_owner"};
        end else begin
          row = (r.request_class == `BHN_RC_ATOMIC) ? "atomic_miss" : "dma_write_miss";
        end
      end
      `BHN_RC_DMA_READ: begin
        expected_mem = 1;
        if (hit_way >= 0 && is_exclusive) begin
          expected_snp = 1;
          expected_tgt = h;
          expected_wbl = 1;
          for (int c = 0; c < NUM_CORES; c++) if (h[c]) expected_owner = c;
          n   = '0;
          row = "dma_read_owner";
        end else begin
          row = (hit_way >= 0) ? "dma_read_shared" : "dma_read_miss";
        end
      end
      default: begin
        expected_fail   = 1;
        expected_status = `BHN_ST_FAIL;
        expected_none   = 1;
        row             = "unsupported_class";
      end
    endcase
    row_hits[row]++;
    last_row = row;
    if (expected_replay) begin
      expected_lock  = 0;
      expected_touch = 0;
    end

    // Result fields
    if (d3_replay !== expected_replay)
      fail_check($sformatf("%s id %0d: replay %b expected %b", row, id, d3_replay, expected_replay
                 ));
    if (d3_fail !== expected_fail)
      fail_check($sformatf("%s id %0d: fail %b expected %b", row, id, d3_fail, expected_fail));
    if (!expected_replay) begin
      if (d3_status !== expected_status)
        fail_check($sformatf("%s: status %0d expected %0d", row, d3_status, expected_status));
      if (d3_snp_valid !== expected_snp)
        fail_check($sformatf("%s: snp_valid %b expected %b", row, d3_snp_valid, expected_snp));
      if (expected_snp && d3_snp_op !== expected_op)
        fail_check($sformatf("%s: snp_op %0d expected %0d", row, d3_snp_op, expected_op));
      if (expected_snp && d3_snp_tgt !== expected_tgt)
        fail_check($sformatf("%s: snp_tgt %h expected %h", row, d3_snp_tgt, expected_tgt));
      if (expected_wbl && d3_owner !== expected_owner[CORE_W-1:0])
        fail_check($sformatf("%s: owner %0d expected %0d", row, d3_owner, expected_owner));
      if (d3_need_wbl !== expected_wbl)
        fail_check($sformatf("%s: need_wbl %b expected %b", row, d3_need_wbl, expected_wbl));
      if (d3_data_mem !== expected_mem)
        fail_check($sformatf("%s: data_mem %b expected %b", row, d3_data_mem, expected_mem));
      if (d3_data_none !== expected_none)
        fail_check($sformatf("%s: data_none %b expected %b", row, d3_data_none, expected_none));
      if ((expected_mem || expected_snp || (expected_ack && expected_none)) && d3_grant !== expected_grant)
        fail_check($sformatf("%s: grant %0d expected %0d", row, d3_grant, expected_grant));
      if (d3_wb_accept !== expected_accept)
        fail_check($sformatf("%s: wb_accept %b expected %b", row, d3_wb_accept, expected_accept));
      if (d3_need_ack !== expected_ack)
        fail_check($sformatf("%s: need_ack %b expected %b", row, d3_need_ack, expected_ack));
      if (d3_lock !== expected_lock)
        fail_check($sformatf("%s: lock %b expected %b", row, d3_lock, expected_lock));
      if ((expected_lock || expected_accept) && d3_way !== expected_way[WAY_W-1:0])
        fail_check($sformatf("%s: way %0d expected %0d", row, d3_way, expected_way));
    end

    // Eviction insertion
    if (evb_ins_valid !== expected_insert) begin
      fail_check($sformatf("%s: evb_ins_valid %b expected %b", row, evb_ins_valid, expected_insert
                 ));
    end else if (expected_insert) begin
      entry_t v = model_dir[set][expected_way];
      if (r.locked_d1[expected_way]) fail_check("victim is a locked way");
      if (evb_ins_line !== {v.tag, set, SLICE})
        fail_check($sformatf("evb line %h expected %h", evb_ins_line, {v.tag, set, SLICE}));
      if (evb_ins_tgt !== holders_of(v))
        fail_check($sformatf("evb tgt %h expected %h", evb_ins_tgt, holders_of(v)));
      if (evb_ins_owner_e !== (v.dir_state == DS_E)) fail_check("evb owner_e");
    end

    // Model update
    if (!expected_replay) begin
      if (expected_alloc || hit_way >= 0) model_dir[set][expected_way] = n;
      if (expected_touch) model_plru[set] = plru_touch(model_plru[set], expected_way);
      if (expected_lock) begin
        slot[id].state = SLOT_HOLD;
        slot[id].hold = (directed_hold > 0) ?
            directed_hold : (phase == 2) ? 100 + rand_range(300) : 1 + rand_range(40);
        lock_valid_n[id] = 1'b1;
        lock_set_n[id*SET_W+:SET_W] = set;
        lock_way_n[id*WAY_W+:WAY_W] = expected_way[WAY_W-1:0];
      end else begin
        slot[id].state = SLOT_FREE;
      end
    end else begin
      slot[id].state = SLOT_PEND;
    end
  endtask

  task automatic check_evict();
    evict_t                 evicted;
    bit     [    SET_W-1:0] set;
    bit     [    TAG_W-1:0] tag;
    int                     hit_way = -1;
    bit     [NUM_CORES-1:0] h;
    if (evict_sent.size() == 0) begin
      fail_check("lookup result with no request in flight");
      return;
    end
    evicted      = evict_sent.pop_front();
    set          = evicted.addr[9+:SET_W];
    d3_set_known = set;
    tag          = evicted.addr[9+SET_W+:TAG_W];
    for (int w = 0; w < WAYS; w++) begin
      if (model_dir[set][w].dir_state != DS_I && model_dir[set][w].tag == tag) hit_way = w;
    end
    if (hit_way >= 0) h = holders_of(model_dir[set][hit_way]);
    if (hit_way >= 0 && h[evicted.src]) begin
      last_row                = model_dir[set][hit_way].coarse ? "evict_hit_coarse" : "evict_hit";
      model_dir[set][hit_way] = remove_sharer(model_dir[set][hit_way], evicted.src);
    end else begin
      last_row = (hit_way >= 0) ? "evict_not_named" : "evict_miss";
    end
    row_hits[last_row]++;
    if (evb_ins_valid) fail_check("eviction insertion on an Evict lookup");
    comp_expected.push_back(evicted);
  endtask

  // A scrub rewrites the row unchanged when no transaction runs, and a flush
  // evicts its way unless the way is locked or the eviction buffer is full.
  task automatic check_maint();
    maint_t m = maint_sent.pop_front();
    bit expected_retry = 0, expected_evict = 0;
    d3_set_known = m.set;
    if (!m.flush) begin
      last_row = "scrub_visit";
      if (fl_done_valid) fail_check("flush result for a scrub visit");
      if (evb_ins_valid) fail_check("eviction insertion on a scrub visit");
    end else begin
      entry_t v = model_dir[m.set][m.way];
      if (m.locked_d1[m.way]) begin
        expected_retry = 1;
        last_row = "flush_locked";
      end else if (v.dir_state == DS_I) begin
        last_row = "flush_invalid";
      end else if (!(m.evb_free_d2 > m.evb_flight_d2)) begin
        expected_retry = 1;
        last_row = "flush_evb_full";
      end else begin
        expected_evict = 1;
        last_row = "flush_evict";
        if (evb_ins_line !== {v.tag, SET_W'(m.set), SLICE})
          fail_check($sformatf(
                     "flush evb line %h expected %h", evb_ins_line, {v.tag, SET_W'(m.set), SLICE}));
        if (evb_ins_tgt !== holders_of(v))
          fail_check($sformatf("flush evb tgt %h expected %h", evb_ins_tgt, holders_of(v)));
        if (evb_ins_owner_e !== (v.dir_state == DS_E)) fail_check("flush evb owner_e");
        model_dir[m.set][m.way] = '0;
      end
      if (!fl_done_valid) fail_check("flush lookup without its result");
      if (fl_done_retry !== expected_retry)
        fail_check($sformatf("%s: flush retry %b", last_row, fl_done_retry));
      if (fl_done_evict !== expected_evict)
        fail_check($sformatf("%s: flush evict %b", last_row, fl_done_evict));
      if (evb_ins_valid !== expected_evict)
        fail_check($sformatf("%s: evb insertion %b", last_row, evb_ins_valid));
    end
    row_hits[last_row]++;
  endtask

  // Every row written must match the model after this cycle's update
  task automatic check_writes(bit lookup_in_d3, bit [SET_W-1:0] d3_set);
    int writes = 0;
    for (int b = 0; b < DIR_BANKS; b++) begin
      if (bank_write[b]) begin
        int set = (int'(bank_addr[b]) << BANK_SH) | b;
        writes++;
        if (!lookup_in_d3 || set != d3_set)
          fail_check($sformatf("row write to set %0d outside its lookup", set));
        for (int w = 0; w < WAYS; w++) begin
          string  problem;
          entry_t got = decode_slot(bank_wdata[b][w*SLOT_W+:SLOT_W], problem);
          if (problem != "") fail_check($sformatf("set %0d way %0d: %s", set, w, problem));
          if (!same_entry(got, model_dir[set][w])) begin
            fail_check($sformatf(
                       "set %0d way %0d: written st %0d tag %h coarse %b groups %h sharers %h, model st %0d tag %h coarse %b groups %h sharers %h",
                       set,
                       w,
                       got.dir_state,
                       got.tag,
                       got.coarse,
                       got.groups,
                       got.holder_set,
                       model_dir[set][w].dir_state,
                       model_dir[set][w].tag,
                       model_dir[set][w].coarse,
                       model_dir[set][w].groups,
                       model_dir[set][w].holder_set
                       ));
          end
        end
      end
    end
    if (writes > 1) fail_check("two directory rows written in one cycle");
    if (blk_bank_valid !== (writes != 0)) fail_check("bank write view does not match the arrays");
    for (int b = 0; b < DIR_BANKS; b++) begin
      if (bank_write[b] && DIR_BANKS > 1 && int'(blk_bank) != b)
        fail_check("bank write view names another bank");
    end
  endtask

  // ==========================================================================
  // Stimulus and checking, sampled at the falling edge
  // ==========================================================================

  task automatic step();
    int id_in_d3 = -1;
    bit any_lookup;

    // Lookups in flight by age
    for (int t = 0; t < TRACKERS; t++) begin
      if (slot[t].state == SLOT_PIPE) begin
        if (slot[t].issue_cycle == cycle - 1)
          slot[t].locked_d1 = locked_ways(slot[t].addr[9+:SET_W]);
        if (slot[t].issue_cycle == cycle - 2) begin
          slot[t].evb_free_d2   = evb_free_count;
          slot[t].evb_flight_d2 = int'(evb_ins_valid) + evb_insert_history[0];
        end
        if (slot[t].issue_cycle == cycle - 3) id_in_d3 = t;
        for (int k = 0; k < 3; k++) begin
          if (slot[t].issue_cycle == cycle - 1 - k
              && (!blk_set_valid[k] || blk_set[k*SET_W+:SET_W] != slot[t].addr[9+:SET_W])) begin
            fail_check($sformatf("interlock view misses id %0d in D%0d", t, k + 1));
          end
        end
      end
    end

    foreach (maint_sent[i]) begin
      if (maint_sent[i].issue_cycle == cycle - 1)
        maint_sent[i].locked_d1 = locked_ways(SET_W'(maint_sent[i].set));
      if (maint_sent[i].issue_cycle == cycle - 2) begin
        maint_sent[i].evb_free_d2   = evb_free_count;
        maint_sent[i].evb_flight_d2 = int'(evb_ins_valid) + evb_insert_history[0];
      end
    end

    // D3 results
    any_lookup = cnt_lookup;
    if (d3_valid) begin
      if (id_in_d3 < 0 || d3_id != id_in_d3)
        fail_check($sformatf("unexpected D3 result for id %0d", d3_id));
      else check_lookup(id_in_d3);
    end else if (id_in_d3 >= 0) begin
      fail_check($sformatf("no D3 result for id %0d", id_in_d3));
      slot[id_in_d3].state = SLOT_PEND;
    end else if (cnt_lookup && maint_sent.size() != 0 && maint_sent[0].issue_cycle == cycle - 3) begin
      check_maint();
    end else if (cnt_lookup) begin
      check_evict();
    end else if (evb_ins_valid) begin
      fail_check("eviction insertion without a lookup");
    end
    if (!cnt_lookup && d3_valid) fail_check("D3 result without a lookup count");
    if (cnt_evict !== evb_ins_valid) fail_check("eviction counter pulse");
    check_writes(any_lookup, d3_set_known);
    if (spec_set_map != 0) fail_check("speculative set marked with no live speculation");
    if (abr_valid || cnt_overflow) fail_check("abort or overflow with no transaction");

    // Eviction buffer stand-in
    evb_insert_history[1] = evb_insert_history[0];
    evb_insert_history[0] = evb_ins_valid;
    if (evb_ins_valid) begin
      evb_used++;
      if (evb_used > EVB_ENTRIES) fail_check("eviction buffer overfilled");
    end
    if (evb_used > 0 && rand_range(100) < evb_free_rate) evb_used--;

    // Evict completions
    if (rsp_evq_valid && rsp_evq_ready) begin
      if (comp_expected.size() == 0) begin
        fail_check("Evict completion with no Evict done");
      end else begin
        evict_t evicted = comp_expected.pop_front();
        if (rsp_evq_flit[`BHN_RSP_OP] !== `BHN_RSP_COMP || rsp_evq_flit[`BHN_RSP_STATUS] !==
            `BHN_ST_OK
            || rsp_evq_flit[`BHN_RSP_NODE] !== 6'(evicted.src) || rsp_evq_flit[`BHN_RSP_TAG] !==
                evicted.tag || rsp_evq_flit[`BHN_RSP_ADDR] !== evicted.addr) begin
          fail_check($sformatf(
                     "Evict completion %h does not match src %0d tag %h addr %h",
                     rsp_evq_flit,
                     evicted.src,
                     evicted.tag,
                     evicted.addr
                     ));
        end
      end
    end

    // Evict request handshake
    if (evq_in_valid && !evq_in_ready) row_hits["evict_queue_full"]++;
    if (evq_in_valid && evq_in_ready) begin
      evict_sent.push_back(evict_next);
      evict_have = 0;
    end

    // Scrub and flush slots
    if (scr_valid && scr_urgent && !set_blocked(scr_set) && !scr_ready)
      fail_check("urgent scrub visit not taken in a slot its set allows");
    if (scr_ready && !scr_urgent && ((iss_valid && !set_blocked(
            iss_addr[9+:SET_W]
        )) || dut.take_evict))
      fail_check("scrub visit took a slot that a request wanted");
    if (fl_valid && !fl_ready && !set_blocked(fl_set) && !(scr_valid && scr_urgent)) flush_wait++;
    if (fl_ready || !fl_valid) flush_wait = 0;
    if (flush_wait > 8) fail_check("flush lookup waited past its patience");
    if (scr_ready) begin
      maint_sent.push_back('{flush: 0, set: scr_set, way: 0, issue_cycle: cycle, locked_d1: 0,
                           evb_free_d2: 0, evb_flight_d2: 0});
      row_hits[scr_urgent?"scrub_urgent_taken" : "scrub_free_slot"]++;
      if (iss_valid && !iss_ready && !set_blocked(iss_addr[9+:SET_W]))
        row_hits["scrub_ahead_of_request"]++;
      scrub_pending = 0;
    end
    if (fl_ready) begin
      maint_sent.push_back('{flush: 1, set: fl_set, way: fl_way, issue_cycle: cycle,
                           locked_d1: 0, evb_free_d2: 0, evb_flight_d2: 0});
      if (iss_valid && !iss_ready && !set_blocked(iss_addr[9+:SET_W]))
        row_hits["flush_ahead_of_request"]++;
      flush_pending = 0;
    end

    // Tracker issue handshake
    offer_blocked = set_blocked(iss_addr[9+:SET_W]);
    if (iss_valid) begin
      if (iss_ready && offer_blocked) fail_check("blocked set or bank accepted");
      if (!iss_ready && !offer_blocked && evict_sent.size() == 0 && !evq_in_valid && !scr_ready
          && !fl_ready)
        fail_check("free slot refused with no Evict, scrub or flush waiting");
      if (iss_ready) begin
        slot[offer_id].state       = SLOT_PIPE;
        slot[offer_id].issue_cycle = cycle;
        row_hits["issued"]++;
      end else if (offer_blocked) begin
        row_hits["blocked_offer_held"]++;
        if (!set_in_flight(iss_addr[9+:SET_W])) row_hits["bank_blocked"]++;
      end else begin
        row_hits["slot_given_to_evict"]++;
      end
    end
  endtask

  // Next cycle's inputs
  task automatic plan();

    // New requests
    for (int t = 0; t < TRACKERS; t++) begin
      if (slot[t].state == SLOT_FREE && generating && rand_range(100) < 30) begin
        slot[t].state = SLOT_PEND;
        slot[t].request_class = random_class();
        slot[t].src = random_core();
        slot[t].addr = random_line();
      end
      if (slot[t].state == SLOT_HOLD) begin
        slot[t].hold--;
        if (slot[t].hold <= 0) begin
          // Some locks move to the ack table.
          int a = rand_range(ACK_ENTRIES);
          if (!alock_valid_n[a] && rand_range(2) == 0) begin
            alock_valid_n[a]            = 1'b1;
            alock_set_n[a*SET_W+:SET_W] = lock_set_n[t*SET_W+:SET_W];
            alock_way_n[a*WAY_W+:WAY_W] = lock_way_n[t*WAY_W+:WAY_W];
            ack_hold[a]                 = (phase == 2) ? 50 + rand_range(200) : 1 + rand_range(30);
          end
          lock_valid_n[t] = 1'b0;
          slot[t].state   = SLOT_FREE;
        end
      end
    end
    for (int a = 0; a < ACK_ENTRIES; a++) begin
      if (alock_valid_n[a]) begin
        ack_hold[a]--;
        if (ack_hold[a] <= 0) alock_valid_n[a] = 1'b0;
      end
    end

    // Offer mostly an unblocked pending slot, sometimes a blocked one.
    pending_list.delete();
    for (int t = 0; t < TRACKERS; t++) if (slot[t].state == SLOT_PEND) pending_list.push_back(t);
    offer_valid = 0;
    if (pending_list.size() > 0) begin
      int pick = -1;
      pending_list.shuffle();
      foreach (pending_list[i]) begin
        if (pick < 0 && !set_blocked(slot[pending_list[i]].addr[9+:SET_W])) pick = pending_list[i];
      end
      if (pick < 0 || rand_range(10) == 0) pick = pending_list[0];
      offer_valid = (rand_range(10) != 0);
      offer_id    = pick;
    end

    // Scrub visits and flushes hold until taken.
    if (!scrub_pending && !scr_valid && maint_on && rand_range(100) < 4) begin
      scrub_pending = 1;
      scr_set    <= SET_W'(set_pool[rand_range(6)]);
      scr_urgent <= (rand_range(3) == 0);
    end
    if (!flush_pending && !fl_valid && maint_on && rand_range(100) < 2) begin
      flush_pending = 1;
      fl_set <= SET_W'(set_pool[rand_range(phase==2?1 : 6)]);
      fl_way <= WAY_W'(rand_range(WAYS));
    end

    // Evict requests hold until taken
    if (!evict_have && generating && rand_range(100) < 12) begin
      evict_have      = 1;
      evict_next.src  = random_core();
      evict_next.tag  = $urandom_range(255, 0);
      evict_next.addr = random_line();
    end
  endtask

  task automatic drive();
    iss_valid <= offer_valid;
    if (offer_valid) begin
      iss_id    <= TRK_W'(offer_id);
      iss_class <= 4'(slot[offer_id].request_class);
      iss_src   <= CORE_W'(slot[offer_id].src);
      iss_addr  <= slot[offer_id].addr;
    end
    if (!evq_in_valid || evq_in_ready) begin
      bit start = evict_have && (rand_range(100) < 40);
      evq_in_valid <= start;
      evq_in_src   <= CORE_W'(evict_next.src);
      evq_in_tag   <= evict_next.tag;
      evq_in_addr  <= evict_next.addr;
    end
    rsp_evq_ready  <= (rand_range(100) < rsp_ready_rate);
    scr_valid      <= scrub_pending;
    fl_valid       <= flush_pending;
    lock_valid     <= lock_valid_n;
    lock_set       <= lock_set_n;
    lock_way       <= lock_way_n;
    alock_valid    <= alock_valid_n;
    alock_set      <= alock_set_n;
    alock_way      <= alock_way_n;
    evb_free_count <= EVB_CNT_W'(EVB_ENTRIES - evb_used);
  endtask

  // ==========================================================================
  // Directed sequence on one set
  // ==========================================================================
  task automatic tick();
    @(negedge clk);
    step();
    plan();
    @(posedge clk);
    drive();
    cycle++;
  endtask

  task automatic directed_request(int request_class, int core, int tag_index, string expected);
    int id = 0;
    int set = set_pool[0];
    while (slot[id].state != SLOT_FREE) tick();
    slot[id].state = SLOT_PEND;
    slot[id].request_class = request_class;
    slot[id].src = core % NUM_CORES;
    slot[id].addr = make_addr(set, tag_pool[set][tag_index]);
    while (slot[id].state == SLOT_PEND || slot[id].state == SLOT_PIPE) tick();
    if (last_row != expected)
      fail_check($sformatf("directed step reached %s, expected %s", last_row, expected));
    while (slot[id].state != SLOT_FREE) tick();
  endtask

  task automatic directed_evict(int core, int tag_index, string expected);
    int set = set_pool[0];
    evict_next.src  = core % NUM_CORES;
    evict_next.tag  = 8'(tag_index);
    evict_next.addr = make_addr(set, tag_pool[set][tag_index]);
    evict_have      = 1;
    while (evict_have || evict_sent.size() != 0) tick();
    if (last_row != expected)
      fail_check($sformatf("directed Evict reached %s, expected %s", last_row, expected));
  endtask

  task automatic directed_sequence();
    bit coarse = (SHARER_FMT == 0);
    directed_request(`BHN_RC_READ_SHARED, 0, 0, "read_miss");
    directed_request(`BHN_RC_READ_SHARED, 1, 0, "rs_fwd_shared");
    directed_request(`BHN_RC_READ_SHARED, 2, 0, "rs_shared");
    directed_request(`BHN_RC_READ_SHARED, 0, 0, "rs_shared");
    directed_request(`BHN_RC_READ_SHARED, 3, 0, "rs_shared");
    directed_evict(1, 0, coarse ? "evict_hit_coarse" : "evict_hit");
    if (coarse) begin
      directed_request(`BHN_RC_UPGRADE, 2, 0, "upgrade_fail_coarse");
      directed_request(`BHN_RC_READ_UNIQUE, 2, 0, "ru_inv_coarse");
    end else begin
      directed_request(`BHN_RC_UPGRADE, 2, 0, "upgrade_inv");
    end
    directed_request(`BHN_RC_WRITE_BACK, 2, 0, "wb_accept");
    directed_request(`BHN_RC_WRITE_BACK, 2, 0, "wb_miss");
    directed_request(`BHN_RC_READ_UNIQUE, 0, 0, "read_miss");
    directed_request(`BHN_RC_READ_UNIQUE, 1, 0, "ru_fwd_unique");
    directed_request(`BHN_RC_WRITE_CLEAN, 1, 0, "wc_accept");
    directed_request(`BHN_RC_WRITE_CLEAN, 0, 0, "wc_other");
    directed_request(`BHN_RC_UPGRADE, 0, 0, "upgrade_fail_hit");
    directed_request(`BHN_RC_READ_SHARED, 1, 0, "read_only_requester");
    directed_request(`BHN_RC_READ_SHARED, 2, 0, "rs_fwd_shared");
    directed_request(`BHN_RC_READ_UNIQUE, 2, 0, "ru_inv");
    directed_evict(2, 0, "evict_hit");
    directed_evict(2, 0, "evict_miss");
    directed_request(`BHN_RC_UPGRADE, 3, 0, "upgrade_fail_miss");
    directed_request(4'hC, 3, 0, "unsupported_class");

    // Far atomics and DMA on the now empty line. A DMA request whose src
    // names the holder must still treat it as another core.
    directed_request(`BHN_RC_ATOMIC, 3, 0, "atomic_miss");
    directed_request(`BHN_RC_READ_SHARED, 0, 0, "read_miss");
    directed_request(`BHN_RC_READ_SHARED, 1, 0, "rs_fwd_shared");
    directed_request(`BHN_RC_ATOMIC, 1, 0, "atomic_inv");
    directed_request(`BHN_RC_READ_UNIQUE, 2, 0, "read_miss");
    directed_request(`BHN_RC_DMA_READ, 2, 0, "dma_read_owner");
    directed_request(`BHN_RC_DMA_READ, 2, 0, "dma_read_miss");
    directed_request(`BHN_RC_READ_SHARED, 0, 0, "read_miss");
    directed_request(`BHN_RC_READ_SHARED, 1, 0, "rs_fwd_shared");
    directed_request(`BHN_RC_DMA_READ, 0, 0, "dma_read_shared");
    directed_request(`BHN_RC_DMA_WRITE, 0, 0, "dma_write_inv");
    directed_request(`BHN_RC_DMA_WRITE, 0, 0, "dma_write_miss");
    directed_request(`BHN_RC_READ_UNIQUE, 3, 0, "read_miss");
    directed_request(`BHN_RC_ATOMIC, 3, 0, "atomic_inv_owner");
    directed_request(`BHN_RC_READ_UNIQUE, 0, 0, "read_miss");
    directed_request(`BHN_RC_DMA_WRITE, 0, 0, "dma_write_inv_owner");
    if (coarse) begin
      directed_request(`BHN_RC_READ_SHARED, 0, 0, "read_miss");
      directed_request(`BHN_RC_READ_SHARED, 1, 0, "rs_fwd_shared");
      directed_request(`BHN_RC_READ_SHARED, 2, 0, "rs_shared");
      directed_request(`BHN_RC_READ_SHARED, 3, 0, "rs_shared");
      directed_request(`BHN_RC_ATOMIC, 2, 0, "atomic_inv_coarse");
    end
    for (int k = 1; k <= WAYS; k++) directed_request(`BHN_RC_READ_SHARED, k, k, "read_miss");
    directed_request(`BHN_RC_READ_SHARED, 0, WAYS + 1, "read_miss_evict");
  endtask

  // All ways locked, then a miss
  task automatic directed_all_locked();
    int set = set_pool[0];
    int replays_before = row_hits["replay_no_victim"];
    bit busy;
    directed_hold = 300;
    for (int k = 0; k < WAYS; k++) begin
      slot[k].state = SLOT_PEND;
      slot[k].request_class = `BHN_RC_READ_SHARED;
      slot[k].src = k % NUM_CORES;
      slot[k].addr = make_addr(set, tag_pool[set][k]);
    end
    do begin
      tick();
      busy = 0;
      for (int k = 0; k < WAYS; k++)
      busy |= (slot[k].state == SLOT_PEND || slot[k].state == SLOT_PIPE);
    end while (busy);
    slot[WAYS].state = SLOT_PEND;
    slot[WAYS].request_class = `BHN_RC_READ_UNIQUE;
    slot[WAYS].src = 0;
    slot[WAYS].addr = make_addr(set, tag_pool[set][WAYS+2]);
    while (slot[WAYS].state == SLOT_PEND || slot[WAYS].state == SLOT_PIPE) tick();
    directed_hold = 0;
    if (row_hits["replay_no_victim"] == replays_before)
      fail_check("miss with every way locked was not replayed");
    for (int k = 0; k <= WAYS; k++) while (slot[k].state != SLOT_FREE) tick();
  endtask

  // Reset in mid-traffic drops every request in flight, and the directory is
  // initialized again, so the model restarts empty.
  task automatic reset_and_init();
    @(posedge clk);
    rst_n          <= 1'b0;
    init_active    <= 1'b1;
    init_row       <= 16'd0;
    iss_valid      <= 1'b0;
    evq_in_valid   <= 1'b0;
    rsp_evq_ready  <= 1'b0;
    lock_valid     <= '0;
    alock_valid    <= '0;
    evb_free_count <= EVB_CNT_W'(EVB_ENTRIES);
    repeat (3) @(posedge clk);
    for (int t = 0; t < TRACKERS; t++) slot[t].state = SLOT_FREE;
    for (int a = 0; a < ACK_ENTRIES; a++) ack_hold[a] = 0;
    lock_valid_n  = '0;
    alock_valid_n = '0;
    evict_sent.delete();
    comp_expected.delete();
    maint_sent.delete();
    scrub_pending = 0;
    flush_pending = 0;
    flush_wait = 0;
    scr_valid <= 1'b0;
    fl_valid  <= 1'b0;
    evict_have            = 0;
    offer_valid           = 0;
    evb_used              = 0;
    evb_insert_history[0] = 0;
    evb_insert_history[1] = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) model_dir[s][w] = '0;
      model_plru[s] = '0;
    end
    rst_n <= 1'b1;

    // Initialization walk
    for (int r = 0; r < SETS; r++) begin
      @(posedge clk);
      init_row <= 16'(r);
    end
    @(posedge clk);
    init_active <= 1'b0;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    errors                = 0;
    cycle                 = 0;
    evb_used              = 0;
    evb_free_rate         = 30;
    rsp_ready_rate        = 70;
    evict_have            = 0;
    coarse_events         = 0;
    lock_valid_n          = '0;
    lock_set_n            = '0;
    lock_way_n            = '0;
    alock_valid_n         = '0;
    alock_set_n           = '0;
    alock_way_n           = '0;
    evb_insert_history[0] = 0;
    evb_insert_history[1] = 0;
    generating            = 0;
    phase                 = 0;
    maint_on              = 0;
    scrub_pending         = 0;
    flush_pending         = 0;
    flush_wait            = 0;
    scr_valid             = 1'b0;
    scr_urgent            = 1'b0;
    scr_set               = '0;
    fl_valid              = 1'b0;
    fl_set                = '0;
    fl_way                = '0;
    for (int t = 0; t < TRACKERS; t++) slot[t].state = SLOT_FREE;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) model_dir[s][w] = '0;
      model_plru[s] = '0;
    end

    // Two sets share a bank, one is its neighbour and the rest spread.
    set_pool[0] = rand_range(SETS);
    set_pool[1] = (set_pool[0] + DIR_BANKS) % SETS;
    set_pool[2] = (set_pool[0] + 1) % SETS;
    for (int i = 3; i < 6; i++) set_pool[i] = rand_range(SETS);
    foreach (set_pool[i]) begin
      automatic int s = set_pool[i];
      if (tag_pool[s].size() == 0) begin
        for (int k = 0; k < WAYS + 3; k++) tag_pool[s].push_back(TAG_W'($urandom()) ^ TAG_W'(k));
      end
    end

    init_active    = 1'b1;
    init_row       = 16'd0;
    evq_in_valid   = 1'b0;
    evq_in_src     = '0;
    evq_in_tag     = '0;
    evq_in_addr    = '0;
    rsp_evq_ready  = 1'b0;
    iss_valid      = 1'b0;
    iss_id         = '0;
    iss_class      = '0;
    iss_src        = '0;
    iss_addr       = '0;
    lock_valid     = '0;
    lock_set       = '0;
    lock_way       = '0;
    alock_valid    = '0;
    alock_set      = '0;
    alock_way      = '0;
    evb_free_count = EVB_CNT_W'(EVB_ENTRIES);
    evict_next     = '{src: 0, tag: 0, addr: 0};

    reset_and_init();

    // Directed decisions
    directed_sequence();
    directed_all_locked();

    // Phases are mixed traffic, wide sharing, full eviction buffer, one hot set
    // with long locks, mixed traffic again
    generating = 1;
    maint_on   = 1;
    while (cycle < CYCLES) begin
      if (cycle == 2 * CYCLES / 5) begin
        phase = 3;
      end
      if (cycle == CYCLES / 2) begin
        phase          = 1;
        evb_free_rate  = 0;
        rsp_ready_rate = 5;
      end
      if (cycle == CYCLES / 2 + CYCLES / 8) begin
        phase          = 2;
        evb_free_rate  = 30;
        rsp_ready_rate = 70;
        directed_hold  = 0;
      end
      if (cycle == CYCLES / 2 + CYCLES / 4) begin
        phase = 0;
      end
      if (cycle == CYCLES - CYCLES / 8) begin
        reset_and_init();
        row_hits["reset_in_traffic"]++;
      end
      tick();
    end

    // Drain
    generating    = 0;
    maint_on      = 0;
    evb_free_rate = 50;
    for (int d = 0; d < 5000; d++) begin
      automatic
      bit
      busy = (evict_sent.size() != 0) || (comp_expected.size() != 0) || evq_in_valid
          || (maint_sent.size() != 0) || scrub_pending || flush_pending;
      for (int t = 0; t < TRACKERS; t++)
      if (slot[t].state == SLOT_PEND || slot[t].state == SLOT_PIPE) busy = 1;
      if (!busy) break;
      tick();
    end
    for (int t = 0; t < TRACKERS; t++) begin
      if (slot[t].state == SLOT_PEND || slot[t].state == SLOT_PIPE)
        fail_check($sformatf("id %0d never completed", t));
    end
    if (evict_sent.size() != 0 || comp_expected.size() != 0)
      fail_check("Evicts left without completion");

    // Decision row coverage
    begin
      automatic
      string
      need[$] = '{
          "read_miss",
          "read_miss_evict",
          "read_only_requester",
          "rs_shared",
          "rs_fwd_shared",
          "ru_inv",
          "ru_fwd_unique",
          "upgrade_inv",
          "upgrade_alone",
          "upgrade_fail_miss",
          "upgrade_fail_hit",
          "wb_accept",
          "wb_remove",
          "wb_miss",
          "wb_other",
          "wc_accept",
          "wc_other",
          "wc_miss",
          "unsupported_class",
          "atomic_inv",
          "atomic_inv_owner",
          "atomic_miss",
          "dma_write_inv",
          "dma_write_inv_owner",
          "dma_write_miss",
          "dma_read_owner",
          "dma_read_shared",
          "dma_read_miss",
          "evict_hit",
          "evict_miss",
          "replay_evb_full",
          "replay_no_victim",
          "blocked_offer_held",
          "slot_given_to_evict"
      };
      need.push_back("reset_in_traffic");
      need.push_back("scrub_visit");
      need.push_back("scrub_urgent_taken");
      need.push_back("scrub_free_slot");
      need.push_back("scrub_ahead_of_request");
      need.push_back("flush_evict");
      need.push_back("flush_invalid");
      need.push_back("flush_locked");
      need.push_back("flush_evb_full");
      need.push_back("bank_blocked");
      need.push_back("evict_queue_full");
      if (SHARER_FMT == 0) begin
        need.push_back("coarse_conversion");
        need.push_back("evict_hit_coarse");
        need.push_back("ru_inv_coarse");
        need.push_back("atomic_inv_coarse");
      end
      row_hits["coarse_conversion"] = coarse_events;
      foreach (row_hits[k]) $display("coverage %s %0d", k, row_hits[k]);
      foreach (need[i]) begin
        if (!row_hits.exists(need[i]) || row_hits[need[i]] == 0)
          fail_check($sformatf("case never reached: %s", need[i]));
      end
    end

    if (errors == 0)
      $display(
          "PASS tb_dir_pipe cores %0d sets %0d ways %0d format %0d cycles %0d",
          NUM_CORES,
          SETS,
          WAYS,
          SHARER_FMT,
          cycle
      );
    else $error("FAIL tb_dir_pipe with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * (CYCLES + 4 * SETS + 20000));
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
