// ============================================================================
// tb_dir_pipe_tx.sv : transactional directory decisions against a reference
// ============================================================================
`include "bhn_defs.vh"

module tb_dir_pipe_tx #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter ACK_ENTRIES = 16,
    parameter EVQ_ENTRIES = 4,
    parameter DIR_BANKS   = 8,
    parameter LOOKUPS     = 6000
);

  `include "dir_pipe_dut.svh"
  `include "bhn_dir_entry.vh"

  // Responses always taken, no ack locks
  assign rsp_evq_ready = 1'b1;
  assign alock_valid   = '0;
  assign alock_set     = '0;
  assign alock_way     = '0;

  localparam SP_W = CORE_W + 3;
  localparam [2:0] SLICE = 3'd3;

  // Speculative readers of one line that leave no free record and set overflow
  localparam OVERFLOW_READERS = (SHARER_FMT == 0) ? ENTRY_PTRS + 1 : ENTRY_SPTRS + 1;

  // Testbench request kinds
  localparam K_EVICT = 16;
  localparam K_SCRUB = 17;
  localparam K_FLUSH = 18;

  // ==========================================================================
  // Transaction records
  // ==========================================================================
  bit        tx_active    [NUM_CORES];
  bit [ 1:0] tx_epoch     [NUM_CORES];
  bit [31:0] tx_ts        [NUM_CORES];
  bit [ 3:0] tx_aborted   [NUM_CORES];
  bit        older_wins_q;

  function automatic bit [NUM_CORES*4-1:0] make_live_map();
    bit [NUM_CORES*4-1:0] m = '0;
    for (int c = 0; c < NUM_CORES; c++) if (tx_active[c]) m[c*4+tx_epoch[c]] = 1'b1;
    return m;
  endfunction

  function automatic bit [NUM_CORES*4-1:0] make_dead_map();
    bit [NUM_CORES*4-1:0] m = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int e = 0; e < 4; e++) begin
        if (tx_aborted[c][e] && !(tx_active[c] && tx_epoch[c] == e)) m[c*4+e] = 1'b1;
      end
    end
    return m;
  endfunction

  function automatic bit [NUM_CORES*32-1:0] make_ts();
    bit [NUM_CORES*32-1:0] t;
    for (int c = 0; c < NUM_CORES; c++) t[c*32+:32] = tx_ts[c];
    return t;
  endfunction

  // End of a transaction
  function automatic void end_tx(int c, bit aborted);
    tx_aborted[c][tx_epoch[c]] = aborted;
    tx_active[c]               = 0;
    tx_epoch[c]                = tx_epoch[c] + 2'd1;
  endfunction

  function automatic void begin_tx(int c, bit [31:0] ts);
    tx_active[c] = 1;
    tx_ts[c]     = ts;
  endfunction

  // ==========================================================================
  // Directory model: holders, speculative records, writer, overflow
  // ==========================================================================
  // The spec_readers field holds the speculative pointer records, which are
  // reader bits in format 0 and every speculative pointer, the writer's
  // included, in format 1.
  typedef struct {
    bit [1:0]           dir_state;
    bit [TAG_W-1:0]     tag;
    bit                 coarse;
    bit [15:0]          groups;
    bit [NUM_CORES-1:0] holder_set;
    bit [NUM_CORES-1:0] spec_readers;
    bit [1:0]           reader_epoch[NUM_CORES];
    bit                 spec_writer;
    int                 writer_core;
    bit [1:0]           writer_epoch;
    bit                 overflow_bit;
  } entry_t;

  entry_t            model_dir [SETS] [WAYS];
  bit     [WAYS-2:0] model_plru[SETS];

  function automatic entry_t empty_entry();
    entry_t e;
    e.dir_state    = 0;
    e.tag          = 0;
    e.coarse       = 0;
    e.groups       = 0;
    e.holder_set   = 0;
    e.spec_readers = 0;
    e.spec_writer  = 0;
    e.writer_core  = 0;
    e.writer_epoch = 0;
    e.overflow_bit = 0;
    for (int c = 0; c < NUM_CORES; c++) e.reader_epoch[c] = 0;
    return e;
  endfunction

  function automatic bit [NUM_CORES-1:0] holders_of(entry_t e);
    bit [NUM_CORES-1:0] h = '0;
    if (e.dir_state == DS_I) return h;
    if (e.coarse) begin
      for (int c = 0; c < NUM_CORES; c++) h[c] = e.groups[c/GROUP_SIZE];
      return h;
    end
    return e.holder_set;
  endfunction

  // Snapshot of one lookup: live and dead epochs, timestamps, policy
  typedef struct {
    bit [NUM_CORES*4-1:0] live;
    bit [NUM_CORES*4-1:0] dead;
    bit [31:0]            ts[NUM_CORES];
    bit [31:0]            req_ts;
    bit                   older_wins;
    bit [NUM_CORES*4-1:0] dead_d2;
  } snapshot_t;

  function automatic bit is_live(snapshot_t s, int c, bit [1:0] ep);
    return s.live[c*4+ep];
  endfunction

  function automatic bit is_active(snapshot_t s, int c);
    return s.live[c*4+:4] != 0;
  endfunction

  function automatic bit [1:0] current_epoch(snapshot_t s, int c);
    for (int e = 0; e < 4; e++) if (s.live[c*4+e]) return 2'(e);
    return 0;
  endfunction

  // Stale readers are cleared, a committed writer stays owner and a dead
  // writer holds nothing (Interface Specification section 9.3).
  function automatic entry_t resolve(entry_t e, snapshot_t s);
    entry_t n = e;
    if (e.dir_state == DS_I) return empty_entry();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (n.spec_readers[c] && !is_live(s, c, n.reader_epoch[c])) begin
        n.spec_readers[c] = 0;
        n.reader_epoch[c] = 0;
      end
    end
    if (e.spec_writer && !is_live(s, e.writer_core, e.writer_epoch)) begin
      if (s.dead[e.writer_core*4+e.writer_epoch]) return empty_entry();
      n.spec_writer = 0;
    end
    return n;
  endfunction

  function automatic bit [NUM_CORES-1:0] live_readers(entry_t e, snapshot_t s);
    bit [NUM_CORES-1:0] v = '0;
    if (e.dir_state == DS_I) return v;
    for (int c = 0; c < NUM_CORES; c++)
    v[c] = e.spec_readers[c] && is_live(s, c, e.reader_epoch[c]);
    return v;
  endfunction

  function automatic bit [NUM_CORES-1:0] live_writer(entry_t e, snapshot_t s);
    bit [NUM_CORES-1:0] v = '0;
    if (e.dir_state != DS_I && e.spec_writer && is_live(s, e.writer_core, e.writer_epoch))
      v[e.writer_core] = 1'b1;
    return v;
  endfunction

  function automatic bit [NUM_CORES-1:0] overflow_readers(entry_t e, snapshot_t s);
    bit [NUM_CORES-1:0] v = '0;
    if (e.dir_state == DS_I || !e.overflow_bit) return v;
    v = holders_of(e);
    for (int c = 0; c < NUM_CORES; c++) v[c] = v[c] && is_active(s, c);
    return v;
  endfunction

  function automatic bit dead_only(entry_t e, snapshot_t s);
    return e.dir_state == DS_E && e.spec_writer &&
        !is_live(s, e.writer_core, e.writer_epoch) && s.dead[e.writer_core*4+e.writer_epoch];
  endfunction

  // Speculative read registration
  function automatic entry_t add_record(entry_t e, int c, bit [1:0] ep);
    entry_t n = e;
    if (SHARER_FMT == 0) begin
      if (n.coarse) n.overflow_bit = 1;
      else begin
        n.spec_readers[c] = 1;
        n.reader_epoch[c] = ep;
      end
    end else if (n.spec_readers[c] || $countones(n.spec_readers) < 2) begin
      n.spec_readers[c] = 1;
      n.reader_epoch[c] = ep;
    end else begin
      n.overflow_bit = 1;
    end
    return n;
  endfunction

  function automatic entry_t add_holder(entry_t e, int c, bit set_reader, bit [1:0] ep);
    entry_t n = e;
    n.dir_state = DS_S;
    if (n.coarse) begin
      n.groups[c/GROUP_SIZE] = 1'b1;
    end else if (SHARER_FMT == 0 && !n.holder_set[c] && $countones(n.holder_set) == 3) begin
      // The fourth distinct holder switches to the coarse vector.
      n.coarse = 1;
      n.groups = '0;
      for (int k = 0; k < NUM_CORES; k++) if (n.holder_set[k]) n.groups[k/GROUP_SIZE] = 1'b1;
      n.groups[c/GROUP_SIZE] = 1'b1;
      n.holder_set           = '0;
      n.overflow_bit         = n.overflow_bit || (n.spec_readers != 0) || n.spec_writer;
      n.spec_readers         = '0;
      for (int k = 0; k < NUM_CORES; k++) n.reader_epoch[k] = 0;
      n.spec_writer = 0;
    end else begin
      n.holder_set[c] = 1'b1;
    end
    if (set_reader) n = add_record(n, c, ep);
    return n;
  endfunction

  // Single owner keeps own records
  function automatic entry_t make_owner(entry_t e, int c, bit [TAG_W-1:0] tag, bit set_reader,
                                        bit set_writer, bit [1:0] ep);
    entry_t n = empty_entry();
    bit keep_reader = set_reader || (e.dir_state != DS_I && e.spec_readers[c]);
    bit keep_writer = set_writer || (e.dir_state == DS_E && e.spec_writer && e.writer_core == c);
    n.dir_state     = DS_E;
    n.tag           = tag;
    n.holder_set[c] = 1'b1;
    if (SHARER_FMT == 0) begin
      n.spec_readers[c] = keep_reader;
      n.reader_epoch[c] = keep_reader ? ep : 2'b00;
    end else begin
      n.spec_readers[c] = keep_reader || keep_writer;
      n.reader_epoch[c] = (keep_reader || keep_writer) ? ep : 2'b00;
    end
    n.spec_writer  = keep_writer;
    n.writer_core  = keep_writer ? c : 0;
    n.writer_epoch = keep_writer ? ep : 2'b00;
    return n;
  endfunction

  function automatic entry_t remove_holder(entry_t e, int c);
    entry_t n = e;
    if (e.coarse) return n;
    n.holder_set[c]   = 1'b0;
    n.spec_readers[c] = 0;
    n.reader_epoch[c] = 0;
    if (n.spec_writer && n.writer_core == c) n.spec_writer = 0;
    if (n.holder_set == 0) n = empty_entry();
    return n;
  endfunction

  // ==========================================================================
  // Victim choice and pseudo-LRU
  // ==========================================================================
  `include "dir_pipe_victim.svh"

  function automatic bit own_live_in(entry_t e, snapshot_t s, int c);
    bit [NUM_CORES-1:0] own = live_readers(e, s) | live_writer(e, s) | overflow_readers(e, s);
    return own[c];
  endfunction

  function automatic bit own_exact_in(entry_t e, snapshot_t s, int c);
    bit [NUM_CORES-1:0] own = live_readers(e, s) | live_writer(e, s);
    return own[c];
  endfunction

  // Set kinds: 0 all locked, 1 every way the requester's own, 2 free or dead way,
  // 3 valid victim
  function automatic int pick_victim(int set, bit [WAYS-1:0] locked, snapshot_t s, int r,
                                     output int kind);
    bit [WAYS-1:0] allowed = '0, pool = '0, fewest = '0;
    int least = NUM_CORES + 1;
    for (int w = 0; w < WAYS; w++) begin
      allowed[w] = !locked[w] && !own_live_in(model_dir[set][w], s, r);
    end
    kind = (locked == '1) ? 0 : 1;
    if (allowed == 0) return 0;
    kind = 2;
    for (int w = 0; w < WAYS; w++)
    if (allowed[w] && model_dir[set][w].dir_state == DS_I) return w;
    for (int w = 0; w < WAYS; w++) if (allowed[w] && dead_only(model_dir[set][w], s)) return w;
    kind = 3;
    for (int w = 0; w < WAYS; w++) begin
      entry_t e = model_dir[set][w];
      pool[w] = allowed[w] &&
          ((live_readers(e, s) | live_writer(e, s) | overflow_readers(e, s)) == 0);
    end
    if (pool == 0) pool = allowed;
    for (int w = 0; w < WAYS; w++) begin
      if (pool[w] && holder_count(model_dir[set][w]) < least)
        least = holder_count(model_dir[set][w]);
    end
    for (int w = 0; w < WAYS; w++)
    fewest[w] = pool[w] && (holder_count(model_dir[set][w]) == least);
    return plru_pick(model_plru[set], fewest);
  endfunction

  // ==========================================================================
  // Written slot decode
  // ==========================================================================
  function automatic entry_t decode_slot(bit [SLOT_W-1:0] s, output string problem);
    entry_t e = empty_entry();
    problem = "";
    e.dir_state    = s[1:0];
    e.tag   = s[2+:TAG_W];
    if (e.dir_state == 2'd3) problem = "state 3";
    if (SHARER_FMT == 0) begin
      bit [2:0] pvalid = s[21+TAG_W+:3];
      e.coarse       = s[2+TAG_W];
      e.overflow_bit = s[34+TAG_W];
      e.spec_writer  = s[33+TAG_W];
      if (e.coarse) begin
        e.groups = s[3+TAG_W+:16];
        if (pvalid != 0 || s[24+TAG_W+:3] != 0 || e.spec_writer)
          problem = "pointer bits in coarse mode";
      end else begin
        for (int k = 0; k < 3; k++) begin
          int p = s[3+TAG_W+6*k+:6];
          if (pvalid[k]) begin
            if (p >= NUM_CORES) problem = "pointer out of range";
            else if (e.holder_set[p]) problem = "duplicate pointer";
            else begin
              e.holder_set[p] = 1'b1;
              if (s[24+TAG_W+k]) begin
                e.spec_readers[p] = 1;
                e.reader_epoch[p] = s[27+TAG_W+2*k+:2];
              end
              if (k == 0) begin
                e.writer_core  = p;
                e.writer_epoch = s[27+TAG_W+:2];
              end
            end
          end else if (s[24+TAG_W+k]) begin
            problem = "reader bit on an invalid pointer";
          end
        end
        if (e.overflow_bit) problem = "overflow outside coarse mode";
      end
      if (!e.spec_writer) begin
        e.writer_core  = 0;
        e.writer_epoch = 0;
      end
      for (int b = 35 + TAG_W; b < SLOT_W; b++) if (s[b]) problem = "spare bit set";
    end else begin
      e.holder_set = s[2+TAG_W+:NUM_CORES];
      for (int k = 0; k < 2; k++) begin
        bit [SP_W-1:0] sp = s[F1_SPTR+k*SP_W+:SP_W];
        if (sp[CORE_W]) begin
          int c = sp[CORE_W-1:0];
          if (e.spec_readers[c]) problem = "two speculative pointers for one core";
          e.spec_readers[c] = 1;
          e.reader_epoch[c] = sp[CORE_W+1+:2];
          if (k == 0) begin
            e.writer_core  = c;
            e.writer_epoch = sp[CORE_W+1+:2];
          end
        end else if (sp != 0) begin
          problem = "invalid speculative pointer not zero";
        end
      end
      e.spec_writer  = s[F1_SPTR+2*SP_W];
      e.overflow_bit = s[F1_SPTR+2*SP_W+1];
      if (!e.spec_writer) begin
        e.writer_core  = 0;
        e.writer_epoch = 0;
      end
      for (int b = F1_SPTR + 2 * SP_W + 2; b < SLOT_W; b++) if (s[b]) problem = "spare bit set";
    end
    if (e.dir_state == DS_E && $countones(e.holder_set) != 1)
      problem = "E without a single owner";
    if (e.dir_state == DS_S && holders_of(e) == 0) problem = "S entry without sharer";
    if (e.spec_writer && e.dir_state != DS_E) problem = "writer flag outside E";
    if ((e.spec_readers & ~e.holder_set) != 0)
      problem = "speculative record of a core that is not a holder";
    if (e.dir_state == DS_I) begin
      if (s != 0) problem = "I entry not zero";
      e = empty_entry();
    end
    return e;
  endfunction

  function automatic string show(entry_t e);
    string t = $sformatf("st %0d", e.dir_state);
    if (e.dir_state == 0) return t;
    t = {t, $sformatf(" tag %h", e.tag)};
    if (e.coarse) t = {t, $sformatf(" groups %h", e.groups)};
    else t = {t, $sformatf(" holders %h", e.holder_set)};
    for (int c = 0; c < NUM_CORES; c++)
    if (e.spec_readers[c]) t = {t, $sformatf(" rd%0d.%0d", c, e.reader_epoch[c])};
    if (e.spec_writer) t = {t, $sformatf(" wr%0d.%0d", e.writer_core, e.writer_epoch)};
    if (e.overflow_bit) t = {t, " ovf"};
    return t;
  endfunction

  function automatic bit same_entry(entry_t a, entry_t b);
    if (a.dir_state != b.dir_state) return 0;
    if (a.dir_state == DS_I) return 1;
    if (a.tag != b.tag || a.coarse != b.coarse || a.overflow_bit != b.overflow_bit || a.spec_writer != b.spec_writer)
      return 0;
    if (a.coarse ? (a.groups != b.groups) : (a.holder_set != b.holder_set)) return 0;
    if (a.spec_readers != b.spec_readers) return 0;
    for (int c = 0; c < NUM_CORES; c++)
    if (a.spec_readers[c] && a.reader_epoch[c] != b.reader_epoch[c]) return 0;
    if (a.spec_writer && (a.writer_core != b.writer_core || a.writer_epoch != b.writer_epoch))
      return 0;
    return 1;
  endfunction

  // ==========================================================================
  // Checking helpers
  // ==========================================================================
  int    errors;
  int    cycle;
  int    row_hits     [string];
  string last_row;
  string last_context;

  task automatic fail_check(string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, what);
  endtask

  // Inputs change only at the rising edge, so each sample is taken at the
  // falling edge of the cycle it describes.
  task automatic tick();
    @(posedge clk);
    drive_maps();
  endtask

  // Transaction maps for the next cycle, then the falling edge sample point
  task automatic drive_maps();
    live_map   <= make_live_map();
    dead_map   <= make_dead_map();
    start_ts   <= make_ts();
    older_wins <= older_wins_q;
    @(negedge clk);
    cycle++;
  endtask

  function automatic snapshot_t take_snapshot();
    snapshot_t s;
    s.live       = live_map;
    s.dead       = dead_map;
    s.older_wins = older_wins;
    for (int c = 0; c < NUM_CORES; c++) s.ts[c] = start_ts[c*32+:32];
    return s;
  endfunction

  // Age order, a older than b
  function automatic bit older(snapshot_t s, int a, bit [31:0] ts_a, int b);
    bit [31:0] diff = s.ts[b] - ts_a;
    if (diff == 0) return a < b;
    return !diff[31];
  endfunction

  function automatic bit [47:0] make_addr(int set, bit [TAG_W-1:0] tag);
    return {tag, set[SET_W-1:0], SLICE, 6'(8 * (set % 8))};
  endfunction

  // ==========================================================================
  // One lookup: drive, take the D1 snapshot, predict, compare
  // ==========================================================================
  typedef struct {
    int        kind;
    int        src;
    bit [47:0] addr;
    int        way;
  } req_t;

  // Expected result
  typedef struct {
    bit                 replay;
    bit                 fail;
    bit [1:0]           status;
    bit                 data_mem;
    bit                 data_none;
    bit                 snoop_sent;
    bit [2:0]           snp_op;
    bit [NUM_CORES-1:0] snp_tgt;
    int                 owner;
    bit                 wbl;
    bit [1:0]           grant;
    bit                 ack;
    bit                 lock;
    bit                 accept;
    int                 way;
    bit                 insert;
    bit [NUM_CORES-1:0] insert_targets;
    bit [TAG_W-1:0]     insert_tag;
    bit                 insert_owner_e;
    bit [NUM_CORES-1:0] abort;
    bit [NUM_CORES-1:0] abort_false;
    bit [3:0]           cause;
    bit                 write;
    bit                 overflow_new;
    bit                 fl_retry;
    bit                 fl_evict;
  } expect_t;

  bit [       WAYS-1:0] tb_locked       [SETS];

  // Abort requests seen in D3
  bit                   seen_abr_valid;
  bit [  NUM_CORES-1:0] seen_abr_cores;
  bit [NUM_CORES*2-1:0] seen_abr_epochs;
  int                   evb_room_q;

  function automatic expect_t no_result();
    expect_t x;
    x.replay         = 0;
    x.fail           = 0;
    x.status         = `BHN_ST_OK;
    x.data_mem       = 0;
    x.data_none      = 0;
    x.snoop_sent     = 0;
    x.snp_op         = `BHN_SNP_INV;
    x.snp_tgt        = 0;
    x.owner          = 0;
    x.wbl            = 0;
    x.grant          = `BHN_CS_I;
    x.ack            = 0;
    x.lock           = 0;
    x.accept         = 0;
    x.way            = 0;
    x.insert         = 0;
    x.insert_targets = 0;
    x.insert_tag     = 0;
    x.insert_owner_e = 0;
    x.abort          = 0;
    x.abort_false    = 0;
    x.cause          = `BHN_CAUSE_NONE;
    x.write          = 0;
    x.overflow_new   = 0;
    x.fl_retry       = 0;
    x.fl_evict       = 0;
    return x;
  endfunction

  // The reference decision, written from sections 8.3, 8.5, 9.2 to 9.6
  task automatic predict(req_t lookup_request, snapshot_t s, bit evb_room, output expect_t x);
    int             set = lookup_request.addr[9+:SET_W];
    bit [TAG_W-1:0] tag = lookup_request.addr[9+SET_W+:TAG_W];
    int             r = lookup_request.src;
    int             hit_way = -1;
    bit
        tx,
        read_access,
        write_access,
        set_reader,
        set_writer,
        kept_reader,
        atomic,
        dma,
        dma_rd,
        atomic_fails;
    bit [1:0] ep;
    bit [NUM_CORES-1:0]
        requester_bit,
        h,
        others,
        live_read,
        live_write,
        overflow_read,
        exact,
        conflicting,
        exclusive_owner;
    entry_t e, n;
    string row;
    bit names, is_exclusive, is_coarse;

    x = no_result();
    atomic = (lookup_request.kind == `BHN_RC_ATOMIC);
    dma_rd = (lookup_request.kind == `BHN_RC_DMA_READ);
    dma = dma_rd || (lookup_request.kind == `BHN_RC_DMA_WRITE);
    // A DMA request names no core, so every holder is another core.
    requester_bit = '0;
    if (!dma) requester_bit[r] = 1'b1;
    ep = current_epoch(s, r);
    tx   = lookup_request.kind inside {`BHN_RC_TX_READ_SH, `BHN_RC_TX_READ_UN, `BHN_RC_TX_REG_READ,
                          `BHN_RC_TX_REG_WRITE};
    atomic_fails = atomic && is_active(s, r);
    read_access = lookup_request.kind inside {`BHN_RC_READ_SHARED, `BHN_RC_TX_READ_SH, `BHN_RC_TX_REG_READ,
                            `BHN_RC_DMA_READ};
    write_access = lookup_request.kind inside {`BHN_RC_READ_UNIQUE, `BHN_RC_UPGRADE, `BHN_RC_TX_READ_UN,
                            `BHN_RC_TX_REG_WRITE, `BHN_RC_ATOMIC, `BHN_RC_DMA_WRITE};
    set_reader = lookup_request.kind inside {`BHN_RC_TX_READ_SH, `BHN_RC_TX_REG_READ};
    set_writer = lookup_request.kind inside {`BHN_RC_TX_READ_UN, `BHN_RC_TX_REG_WRITE};

    for (int w = 0; w < WAYS; w++) begin
      if (lookup_request.kind < K_SCRUB && model_dir[set][w].dir_state != DS_I && model_dir[set][w].tag == tag)
        hit_way = w;
    end
    e = (hit_way >= 0) ? model_dir[set][hit_way] : empty_entry();
    x.way = (hit_way >= 0) ? hit_way : 0;
    last_context = $sformatf(
        "kind %0d core %0d way %0d before %s, live map %h dead map %h",
        lookup_request.kind,
        r,
        hit_way,
        show(
            e
        ),
        s.live,
        s.dead
    );

    // Steps 1 and 2, stale state and then conflicts on the hit entry
    live_read = live_readers(e, s);
    live_write = live_writer(e, s);
    overflow_read = overflow_readers(e, s);
    exact = '0;
    conflicting = '0;
    // A DMA read also invalidates an E owner, so a live reader that owns the
    // line conflicts with it.
    exclusive_owner = (e.dir_state == DS_E) ? holders_of(e) : '0;
    if (hit_way >= 0 && lookup_request.kind < K_EVICT && !(tx && !is_active(
            s, r
        )) && !atomic_fails) begin
      exact = (write_access ? (live_read | live_write) : '0) | (read_access ? live_write : '0) | (dma_rd ? (live_read & exclusive_owner) : '0);
      exact &= ~requester_bit;
      conflicting = exact | (((write_access ? overflow_read : '0) | (dma_rd ? (overflow_read & exclusive_owner) : '0)) & ~requester_bit);
    end
    e = resolve(e, s);

    if (lookup_request.kind == K_SCRUB) begin
      row     = "scrub";
      x.write = 1;
    end else if (lookup_request.kind == K_FLUSH) begin
      entry_t v = model_dir[set][lookup_request.way];
      x.way = lookup_request.way;
      if (tb_locked[set][lookup_request.way]) begin
        row        = "flush_locked";
        x.fl_retry = 1;
      end else if (v.dir_state == DS_I) begin
        row = "flush_invalid";
      end else if (dead_only(v, s)) begin
        row     = "flush_dead_writer";
        x.write = 1;
      end else if (!evb_room) begin
        row        = "flush_no_room";
        x.fl_retry = 1;
      end else begin
        row = "flush_evict";
        x.write = 1;
        x.fl_evict = 1;
        x.insert = 1;
        x.insert_targets = holders_of(v);
        x.insert_tag = v.tag;
        x.insert_owner_e = (v.dir_state == DS_E);
        x.abort = live_readers(v, s) | live_writer(v, s) | overflow_readers(v, s);
        x.abort_false = x.abort & ~(live_readers(v, s) | live_writer(v, s));
        x.cause = `BHN_CAUSE_CAPACITY;
        model_dir[set][lookup_request.way] = empty_entry();
      end
    end else if (lookup_request.kind == K_EVICT) begin
      h = holders_of(e);
      if (h[r]) begin
        n       = remove_holder(e, r);
        x.write = 1;
        row     = "evict_hit";
      end else begin
        n = e;
        x.write = (hit_way >= 0) && (model_dir[set][hit_way].dir_state != DS_I) && (e.dir_state == DS_I);
        row = (hit_way >= 0) ? "evict_not_named" : "evict_miss";
      end
      if (hit_way >= 0 && (own_exact_in(
              model_dir[set][hit_way], s, r
          ) || (model_dir[set][hit_way].overflow_bit && is_active(
              s, r
          )))) begin
        x.abort       = requester_bit;
        x.abort_false = own_exact_in(model_dir[set][hit_way], s, r) ? '0 : requester_bit;
        x.cause       = `BHN_CAUSE_CAPACITY;
        row           = "evict_capacity_abort";
      end
      if (hit_way >= 0 && x.write) model_dir[set][hit_way] = n;
    end else if (tx && !is_active(s, r)) begin
      row         = "tx_not_active";
      x.status    = `BHN_ST_FAIL;
      x.data_none = 1;
    end else if (atomic_fails && s.dead_d2[r*4+ep]) begin
      // The transaction ended in an abort after the snapshot, so the atomic
      // looks up again and is performed (Interface Specification section 7.6).
      row      = "atomic_behind_abort";
      x.replay = 1;
    end else if (atomic_fails) begin
      row         = "atomic_active_fails";
      x.status    = `BHN_ST_FAIL;
      x.data_none = 1;
      x.abort     = requester_bit;
      x.cause     = `BHN_CAUSE_ATOMIC;
    end else if (conflicting != 0 && tx && s.older_wins && (conflicting & ~older_vector(
            s, r
        )) != 0) begin
      bit [NUM_CORES-1:0] beats = conflicting & ~older_vector(s, r);
      row           = "tx_loses";
      x.status      = `BHN_ST_FAIL;
      x.data_none   = 1;
      x.abort       = requester_bit;
      x.abort_false = ((beats & exact) == 0) ? requester_bit : '0;
      x.cause       = `BHN_CAUSE_CONFLICT;
    end else begin
      // The requester wins every conflict
      x.abort       = conflicting;
      x.abort_false = conflicting & ~exact;
      x.cause       = dma ? `BHN_CAUSE_DMA : `BHN_CAUSE_CONFLICT;
      if ((conflicting & live_write) != 0) e = empty_entry();
      x.write = (hit_way >= 0) && (e.dir_state == DS_I) && (model_dir[set][hit_way].dir_state != DS_I);
      h = holders_of(e);
      names = h[r];
      others = h & ~requester_bit;
      is_exclusive = (e.dir_state == DS_E);
      is_coarse = e.coarse;
      kept_reader = e.overflow_bit && names && is_active(s, r);
      n = e;
      case (lookup_request.kind)
        `BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE, `BHN_RC_TX_READ_SH, `BHN_RC_TX_READ_UN: begin
          x.write = 1;
          x.ack   = 1;
          x.lock  = 1;
          if (hit_way < 0) begin
            int kind;
            int v = pick_victim(set, tb_locked[set], s, r, kind);
            x.way      = v;
            x.data_mem = 1;
            x.grant    = `BHN_CS_E;
            if (kind == 0) begin
              row      = "replay_all_locked";
              x.replay = 1;
            end else if (kind == 1) begin
              x.abort       = requester_bit;
              x.abort_false = requester_bit;
              for (int w = 0; w < WAYS; w++)
              if (!tb_locked[set][w] && own_exact_in(model_dir[set][w], s, r)) x.abort_false = '0;
              x.cause = `BHN_CAUSE_CAPACITY;
              if (tx) begin
                row = "tx_own_capacity";
                x   = fail_fields(x);
              end else begin
                row      = "own_capacity_replay";
                x.replay = 1;
              end
            end else if (kind == 3 && !evb_room) begin
              row      = "replay_evb_full";
              x.replay = 1;
            end else begin
              entry_t victim_entry = model_dir[set][v];
              row = (kind == 2) ? (victim_entry.dir_state == DS_I ? "miss_free" : "miss_dead_way") : "miss_evict";
              if (kind == 3) begin
                x.insert = 1;
                x.insert_targets = holders_of(victim_entry);
                x.insert_tag = victim_entry.tag;
                x.insert_owner_e = (victim_entry.dir_state == DS_E);
                x.abort = live_readers(victim_entry, s) | live_writer(victim_entry, s) |
                    overflow_readers(victim_entry, s);
                x.abort_false =
                    x.abort & ~(live_readers(victim_entry, s) | live_writer(victim_entry, s));
                x.cause = `BHN_CAUSE_CAPACITY;
                if (x.abort != 0) row = "miss_evict_capacity";
              end
              model_dir[set][v] = make_owner(empty_entry(), r, tag, set_reader, set_writer, ep);
              model_plru[set]   = plru_touch(model_plru[set], v);
            end
          end else if (is_exclusive && !names) begin
            x.snoop_sent = 1;
            x.wbl        = 1;
            x.snp_tgt    = h;
            for (int c = 0; c < NUM_CORES; c++) if (h[c]) x.owner = c;
            if (read_access) begin
              x.snp_op = `BHN_SNP_FWD_SHARED;
              x.grant  = `BHN_CS_S;
              n        = add_holder(e, r, set_reader, ep);
              row      = "read_fwd_shared";
            end else begin
              x.snp_op = `BHN_SNP_FWD_UNIQUE;
              x.grant  = `BHN_CS_E;
              n        = make_owner(e, r, tag, kept_reader || set_reader, set_writer, ep);
              row      = "read_fwd_unique";
            end
          end else if (others == 0) begin
            x.data_mem = 1;
            x.grant    = `BHN_CS_E;
            n          = make_owner(e, r, tag, kept_reader || set_reader, set_writer, ep);
            row        = (e.dir_state == DS_I) ? "read_entry_emptied" : "read_alone";
          end else if (read_access) begin
            x.data_mem = 1;
            x.grant    = `BHN_CS_S;
            n          = add_holder(e, r, set_reader, ep);
            row        = "read_shared";
          end else begin
            x.data_mem   = 1;
            x.grant      = `BHN_CS_E;
            x.snoop_sent = 1;
            x.snp_tgt    = others;
            n            = make_owner(e, r, tag, kept_reader, set_writer, ep);
            row          = "read_unique_inv";
          end
        end
        `BHN_RC_UPGRADE, `BHN_RC_TX_REG_WRITE: begin
          x.data_none = 1;
          if (names && !is_coarse) begin
            x.write      = 1;
            x.grant      = `BHN_CS_E;
            x.ack        = 1;
            x.lock       = 1;
            x.snoop_sent = (others != 0);
            x.snp_tgt    = others;
            n            = make_owner(e, r, tag, kept_reader, set_writer, ep);
            row          = "upgrade_granted";
          end else begin
            x.status = `BHN_ST_FAIL;
            row      = "upgrade_fail";
          end
        end
        `BHN_RC_TX_REG_READ: begin
          x.data_none = 1;
          if (names) begin
            x.write = 1;
            x.ack   = 1;
            x.lock  = 1;
            n       = add_record(e, r, ep);
            row     = "reg_read_granted";
          end else begin
            x.status = `BHN_ST_FAIL;
            row      = "reg_read_fail";
          end
        end
        `BHN_RC_WRITE_BACK: begin
          x.data_none = 1;
          if (is_exclusive && names) begin
            x.write  = 1;
            x.accept = 1;
            n        = empty_entry();
            row      = "wb_accept";
          end else if (names) begin
            x.write = 1;
            n       = remove_holder(e, r);
            row     = "wb_remove";
          end else begin
            row = "wb_other";
          end
        end
        `BHN_RC_WRITE_CLEAN: begin
          x.data_none = 1;
          if (is_exclusive && names) begin
            x.accept = 1;
            x.lock   = 1;
            row      = "wc_accept";
          end else begin
            row = "wc_other";
          end
        end
        // Far atomics and DMA writes invalidate every holder, the atomic's
        // own requester included, and leave the line I
        `BHN_RC_ATOMIC, `BHN_RC_DMA_WRITE: begin
          string prefix = atomic ? "atomic" : "dma_write";
          x.data_mem = 1;
          if (e.dir_state != DS_I) begin
            x.snoop_sent = 1;
            x.snp_tgt    = h;
            x.wbl        = is_exclusive;
            for (int c = 0; c < NUM_CORES; c++) if (h[c]) x.owner = c;
            x.write = 1;
            n       = empty_entry();
            row     = {prefix, is_coarse ? "_inv_coarse" : is_exclusive ? "_inv_owner" : "_inv"};
          end else begin
            row = {prefix, (hit_way >= 0) ? "_emptied" : "_miss"};
          end
        end
        `BHN_RC_DMA_READ: begin
          x.data_mem = 1;
          if (is_exclusive) begin
            x.snoop_sent = 1;
            x.snp_tgt    = h;
            x.wbl        = 1;
            for (int c = 0; c < NUM_CORES; c++) if (h[c]) x.owner = c;
            x.write = 1;
            n       = empty_entry();
            row     = "dma_read_owner";
          end else begin
            row = (e.dir_state != DS_I) ? "dma_read_keep" : (hit_way >= 0) ? "dma_read_emptied"
                : "dma_read_miss";
          end
        end
        default: begin
          x.fail      = 1;
          x.status    = `BHN_ST_FAIL;
          x.data_none = 1;
          x.abort     = '0;
          row         = "unsupported_class";
        end
      endcase
      if (x.replay) begin
        x.write  = 0;
        x.lock   = 0;
        x.insert = 0;
        if (row != "own_capacity_replay") x.abort = '0;
      end
      if (hit_way >= 0 && x.write) begin
        x.overflow_new = n.overflow_bit && !model_dir[set][hit_way].overflow_bit;
        model_dir[set][hit_way] = n;
        if (x.ack) model_plru[set] = plru_touch(model_plru[set], hit_way);
      end
      if (x.ack && hit_way >= 0) x.way = hit_way;
    end

    // A written row has every way resolved.
    if (x.write) begin
      for (int w = 0; w < WAYS; w++) model_dir[set][w] = resolve(model_dir[set][w], s);
    end
    if (x.abort != 0)
      row = {
        row, (x.abort == requester_bit && lookup_request.kind <= K_EVICT) ? "+self" : "+holders"
      };
    last_row = row;
    row_hits[row]++;
  endtask

  function automatic expect_t fail_fields(expect_t x);
    x.status    = `BHN_ST_FAIL;
    x.data_none = 1;
    x.data_mem  = 0;
    x.grant     = `BHN_CS_I;
    x.ack       = 0;
    x.lock      = 0;
    x.write     = 0;
    return x;
  endfunction

  function automatic bit [NUM_CORES-1:0] older_vector(snapshot_t s, int r);
    bit [NUM_CORES-1:0] v;
    for (int c = 0; c < NUM_CORES; c++) v[c] = older(s, r, s.req_ts, c);
    return v;
  endfunction

  // One request, checked at D3
  task automatic lookup(req_t lookup_request);
    snapshot_t        s;
    expect_t          x;
    int               set = lookup_request.addr[9+:SET_W];
    bit               taken = 0;
    bit               room;
    bit        [31:0] req_ts;
    bit               got_write;
    int               waited = 0;

    // Offer, then D1 to D3
    @(posedge clk);
    case (lookup_request.kind)
      K_EVICT: begin
        evq_in_valid <= 1;
        evq_in_src   <= CORE_W'(lookup_request.src);
        evq_in_tag   <= 8'(cycle);
        evq_in_addr  <= lookup_request.addr;
      end
      K_SCRUB: begin
        scr_valid  <= 1;
        scr_urgent <= ($urandom_range(1, 0) == 0);
        scr_set    <= SET_W'(set);
      end
      K_FLUSH: begin
        fl_valid <= 1;
        fl_set   <= SET_W'(set);
        fl_way   <= WAY_W'(lookup_request.way);
      end
      default: begin
        iss_valid <= 1;
        iss_id    <= TRK_W'(cycle);
        iss_class <= 4'(lookup_request.kind);
        iss_src   <= CORE_W'(lookup_request.src);
        iss_addr  <= lookup_request.addr;
      end
    endcase
    drive_maps();

    // The Evict queue takes the request, and its head issues later.
    if (lookup_request.kind == K_EVICT) begin
      if (!evq_in_ready) fail_check("Evict queue refused a request");
      @(posedge clk);
      evq_in_valid <= 0;
      @(negedge clk);
      cycle++;
    end
    while (!taken) begin
      case (lookup_request.kind)
        K_SCRUB: taken = scr_ready;
        K_FLUSH: taken = fl_ready;
        K_EVICT: taken = dut.take_evict;
        default: taken = iss_ready;
      endcase
      req_ts = start_ts[lookup_request.src*32+:32];
      if (!taken) begin
        if (++waited > 50) begin
          fail_check("request never taken");
          break;
        end
        tick();
      end
    end
    @(posedge clk);
    iss_valid    <= 0;
    evq_in_valid <= 0;
    scr_valid    <= 0;
    fl_valid     <= 0;
    random_map_step();
    drive_maps();

    // D1 snapshot
    s        = take_snapshot();
    s.req_ts = req_ts;
    random_map_step();
    tick();

    // D2 decision inputs
    s.older_wins = older_wins;
    s.dead_d2    = dead_map;
    room = evb_free_count > 0;
    random_map_step();
    tick();

    // D3
    predict(lookup_request, s, room, x);
    seen_abr_valid  = abr_valid;
    seen_abr_cores  = abr_cores;
    seen_abr_epochs = abr_epochs;
    check_result(lookup_request, x, set, s);
    apply_aborts();
  endtask

  // Transaction churn between lookups
  bit map_churn;
  function automatic void random_map_step();
    if (!map_churn) return;
    for (int c = 0; c < NUM_CORES && c < 8; c++) begin
      int roll = $urandom_range(99, 0);
      if (tx_active[c] && roll < 3) end_tx(c, roll < 1);
      else if (!tx_active[c] && roll < 6) begin_tx(c, tx_ts[c] + 32'($urandom_range(40, 1)));
      else if (!tx_active[c] && roll < 8) begin_tx(c, $urandom());
    end
  endfunction

  // The engine takes an abort for a live core in the epoch the lookup saw.


  task automatic apply_aborts();
    if (!seen_abr_valid) return;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (seen_abr_cores[c] && tx_active[c] && tx_epoch[c] == seen_abr_epochs[c*2+:2]) end_tx(c, 1);
    end
  endtask

  task automatic check_result(req_t lookup_request, expect_t x, int set, snapshot_t s);
    string row = last_row;
    bit    tracker = (lookup_request.kind < K_EVICT);
    int    writes = 0;

    if (!cnt_lookup) fail_check($sformatf("%s: no lookup in D3", row));
    if (tracker && !d3_valid) fail_check($sformatf("%s: no D3 result", row));
    if (!tracker && d3_valid) fail_check($sformatf("%s: tracker result for another source", row));
    if (tracker && d3_valid) begin
      if (d3_replay !== x.replay)
        fail_check($sformatf("%s: replay %b expected %b", row, d3_replay, x.replay));
      if (d3_fail !== x.fail)
        fail_check($sformatf("%s: fail %b expected %b", row, d3_fail, x.fail));
      if (!x.replay) begin
        if (d3_status !== x.status)
          fail_check($sformatf("%s: status %0d expected %0d", row, d3_status, x.status));
        if (d3_data_mem !== x.data_mem) fail_check($sformatf("%s: data_mem %b", row, d3_data_mem));
        if (d3_data_none !== x.data_none)
          fail_check($sformatf("%s: data_none %b", row, d3_data_none));
        if (d3_snp_valid !== x.snoop_sent)
          fail_check($sformatf("%s: snp_valid %b", row, d3_snp_valid));
        if (x.snoop_sent && d3_snp_op !== x.snp_op)
          fail_check($sformatf("%s: snp_op %0d", row, d3_snp_op));
        if (x.snoop_sent && d3_snp_tgt !== x.snp_tgt)
          fail_check($sformatf("%s: snp_tgt %h expected %h", row, d3_snp_tgt, x.snp_tgt));
        if (d3_need_wbl !== x.wbl) fail_check($sformatf("%s: need_wbl %b", row, d3_need_wbl));
        if (x.wbl && d3_owner !== CORE_W'(x.owner))
          fail_check($sformatf("%s: owner %0d", row, d3_owner));
        if ((x.status == `BHN_ST_OK) && (x.data_mem || x.snoop_sent || x.ack) && d3_grant !== x.grant)
          fail_check($sformatf("%s: grant %0d expected %0d", row, d3_grant, x.grant));
        if (d3_need_ack !== x.ack) fail_check($sformatf("%s: need_ack %b", row, d3_need_ack));
        if (d3_lock !== x.lock) fail_check($sformatf("%s: lock %b", row, d3_lock));
        if (d3_wb_accept !== x.accept) fail_check($sformatf("%s: wb_accept %b", row, d3_wb_accept));
        if ((x.lock || x.accept) && d3_way !== WAY_W'(x.way))
          fail_check($sformatf("%s: way %0d expected %0d", row, d3_way, x.way));
      end
    end
    if (lookup_request.kind == K_FLUSH) begin
      if (!fl_done_valid) fail_check($sformatf("%s: no flush result", row));
      if (fl_done_retry !== x.fl_retry)
        fail_check($sformatf("%s: flush retry %b", row, fl_done_retry));
      if (fl_done_evict !== x.fl_evict)
        fail_check($sformatf("%s: flush evict %b", row, fl_done_evict));
    end else if (fl_done_valid) begin
      fail_check($sformatf("%s: flush result without a flush", row));
    end

    // Eviction
    if (evb_ins_valid !== x.insert) begin
      fail_check($sformatf("%s: evb_ins_valid %b expected %b", row, evb_ins_valid, x.insert));
    end else if (x.insert) begin
      if (evb_ins_line !== {x.insert_tag, SET_W'(set), SLICE})
        fail_check(
            $sformatf(
            "%s: evb line %h expected %h", row, evb_ins_line, {x.insert_tag, SET_W'(set), SLICE}));
      if (evb_ins_tgt !== x.insert_targets)
        fail_check($sformatf("%s: evb tgt %h expected %h", row, evb_ins_tgt, x.insert_targets));
      if (evb_ins_owner_e !== x.insert_owner_e) fail_check($sformatf("%s: evb owner_e", row));
    end
    if (cnt_evict !== x.insert) fail_check($sformatf("%s: eviction count", row));

    // Abort request
    if (abr_valid !== (x.abort != 0)) begin
      fail_check($sformatf("%s: abr_valid %b expected cores %h", row, abr_valid, x.abort));
    end else if (abr_valid) begin
      if (abr_cores !== x.abort)
        fail_check($sformatf("%s: abr_cores %h expected %h", row, abr_cores, x.abort));
      if (abr_false !== x.abort_false)
        fail_check($sformatf("%s: abr_false %h expected %h", row, abr_false, x.abort_false));
      if (abr_cause !== x.cause)
        fail_check($sformatf("%s: abr_cause %0d expected %0d", row, abr_cause, x.cause));
      for (int c = 0; c < NUM_CORES; c++) begin
        if (x.abort[c] && abr_epochs[c*2+:2] !== current_epoch(s, c))
          fail_check($sformatf("%s: abort epoch of core %0d", row, c));
      end
    end

    if (cnt_overflow !== x.overflow_new)
      fail_check($sformatf("%s: overflow count %b expected %b", row, cnt_overflow, x.overflow_new));

    // Row write
    for (int b = 0; b < DIR_BANKS; b++) begin
      if (bank_write[b]) begin
        int written_set = (int'(bank_addr[b]) << BANK_SH) | b;
        bit any_spec = 0;
        writes++;
        if (written_set != set) fail_check($sformatf("%s: row write to set %0d", row, written_set));
        for (int w = 0; w < WAYS; w++) begin
          string  problem;
          entry_t got = decode_slot(bank_wdata[b][w*SLOT_W+:SLOT_W], problem);
          if (problem != "")
            fail_check($sformatf("%s: set %0d way %0d: %s", row, written_set, w, problem));
          if (!same_entry(got, model_dir[set][w]))
            fail_check($sformatf(
                       "%s: set %0d way %0d written %s, model %s (%s)",
                       row,
                       written_set,
                       w,
                       show(
                           got
                       ),
                       show(
                           model_dir[set][w]
                       ),
                       last_context
                       ));
          any_spec |= (got.spec_readers != 0) || got.spec_writer;
        end
        @(posedge clk);
        #1;
        if (spec_set_map[set] !== any_spec)
          fail_check($sformatf(
                     "%s: set map bit %b with speculation %b", row, spec_set_map[set], any_spec));
        @(negedge clk);
        cycle++;
      end
    end
    if ((writes != 0) !== x.write)
      fail_check($sformatf("%s: row written %0d expected %b", row, writes, x.write));
  endtask

  // ==========================================================================
  // Directed scenarios
  // ==========================================================================
  int             hot_set;
  bit [TAG_W-1:0] tags    [$];

  function automatic req_t make_req(int kind, int src, int tag_index);
    req_t lookup_request;
    lookup_request.kind = kind;
    lookup_request.src  = src % NUM_CORES;
    lookup_request.addr = make_addr(hot_set, tags[tag_index]);
    lookup_request.way  = 0;
    return lookup_request;
  endfunction

  task automatic step(int kind, int src, int tag_index, string expected);
    lookup(make_req(kind, src, tag_index));
    if (expected != "" && last_row != expected)
      fail_check($sformatf("directed step reached %s, expected %s", last_row, expected));
  endtask

  task automatic flush_step(int way, string expected);
    req_t lookup_request = make_req(K_FLUSH, 0, 0);
    lookup_request.way = way;
    lookup(lookup_request);
    if (last_row != expected)
      fail_check($sformatf("directed flush reached %s, expected %s", last_row, expected));
  endtask

  task automatic scrub_step(string expected);
    lookup(make_req(K_SCRUB, 0, 0));
    if (last_row != expected)
      fail_check($sformatf("directed scrub reached %s, expected %s", last_row, expected));
  endtask

  function automatic void reset_cores();
    for (int c = 0; c < NUM_CORES; c++) begin
      tx_active[c]  = 0;
      tx_epoch[c]   = 0;
      tx_ts[c]      = 0;
      tx_aborted[c] = 0;
    end
  endfunction

  // Empty the hot set
  task automatic clear_hot_set();
    for (int w = 0; w < WAYS; w++) begin
      req_t lookup_request = make_req(K_FLUSH, 0, 0);
      lookup_request.way = w;
      lookup(lookup_request);
    end
  endtask

  task automatic fresh();
    clear_hot_set();
    reset_cores();
  endtask

  // Rows of section 8.3 in transactional form, under both policies
  task automatic directed_rows();
    int c0 = 0, c1 = 1, c2 = 2 % NUM_CORES, c3 = 3 % NUM_CORES;
    reset_cores();
    begin_tx(c0, 100);
    begin_tx(c1, 200);

    // Two transactional readers
    step(`BHN_RC_TX_READ_SH, c0, 0, "miss_free");
    step(`BHN_RC_TX_READ_SH, c1, 0, "read_fwd_shared");

    // Requester-wins writer aborts reader
    older_wins_q = 0;
    step(`BHN_RC_TX_REG_WRITE, c1, 0, "upgrade_granted+holders");

    // Aborted core's request fails
    step(`BHN_RC_TX_READ_SH, c0, 0, "tx_not_active");
    begin_tx(c0, 300);

    // Older live writer beats reader
    older_wins_q = 1;
    step(`BHN_RC_TX_READ_SH, c0, 0, "tx_loses+self");

    // Plain read beats live writer
    begin_tx(c0, 300);
    step(`BHN_RC_READ_SHARED, c2, 0, "read_entry_emptied+holders");

    // Committed writer stays owner
    begin_tx(c1, 400);
    step(`BHN_RC_TX_READ_UN, c1, 1, "miss_free");
    end_tx(c1, 0);
    fresh_keep(1);
    begin_tx(c0, 300);
    step(`BHN_RC_READ_SHARED, c0, 1, "read_fwd_shared");

    // TxRegRead granted and refused
    step(`BHN_RC_TX_REG_READ, c0, 1, "reg_read_granted");
    begin_tx(c3, 350);
    if (NUM_CORES > 3) step(`BHN_RC_TX_REG_READ, c3, 1, "reg_read_fail");

    // Older requester beats younger reader
    step(`BHN_RC_TX_READ_SH, c3, 1, "read_shared");
    step(`BHN_RC_TX_REG_WRITE, c0, 1, "upgrade_granted+holders");
    step(`BHN_RC_TX_READ_UN, c3, 1, "tx_not_active");

    // Aborted writer holds nothing
    fresh();
    begin_tx(c3, 500);
    step(`BHN_RC_TX_READ_UN, c3, 2, "miss_free");
    end_tx(c3, 1);
    step(`BHN_RC_READ_UNIQUE, c2, 2, "read_entry_emptied");

    // Evict of a live read
    fresh();
    begin_tx(c0, 600);
    step(`BHN_RC_TX_READ_SH, c0, 3, "miss_free");
    step(K_EVICT, c0, 3, "evict_capacity_abort+self");

    // Plain Upgrade aborts live reader
    fresh();
    begin_tx(c0, 700);
    step(`BHN_RC_READ_SHARED, c2, 4, "miss_free");
    step(`BHN_RC_TX_READ_SH, c0, 4, "read_fwd_shared");
    step(`BHN_RC_UPGRADE, c2, 4, "upgrade_granted+holders");

    // WriteBack and WriteClean never conflict
    step(`BHN_RC_WRITE_CLEAN, c2, 4, "wc_accept");
    step(`BHN_RC_WRITE_BACK, c2, 4, "wb_accept");
    fresh();
    older_wins_q = 0;
  endtask

  // Hot set down to one line
  task automatic fresh_keep(int tag_index);
    for (int w = 0; w < WAYS; w++) begin
      if (!(model_dir[hot_set][w].dir_state != DS_I && model_dir[hot_set][w].tag == tags[tag_index]))
      begin
        req_t lookup_request = make_req(K_FLUSH, 0, 0);
        lookup_request.way = w;
        lookup(lookup_request);
      end
    end
  endtask

  // Both cores read the line and then ask for it unique, b first
  task automatic contend(int a, int b, bit [31:0] start_a, bit [31:0] start_b,
                         string b_result, string a_result);
    begin_tx(a, start_a);
    begin_tx(b, start_b);
    step(`BHN_RC_TX_READ_SH, a, 0, "miss_free");
    step(`BHN_RC_TX_READ_UN, b, 0, b_result);
    begin_tx(b, start_b);
    step(`BHN_RC_TX_READ_SH, b, 1, "miss_free");
    step(`BHN_RC_TX_READ_UN, a, 1, a_result);
  endtask

  // Timestamps across the 2^32 wrap, at the 2^31 window, and ties
  task automatic directed_timestamps();
    int a = 0, b = 1;
    older_wins_q = 1;

    // Older start across the wrap wins
    reset_cores();
    begin_tx(a, 32'hFFFF_FFF0);
    begin_tx(b, 32'h0000_0010);
    step(`BHN_RC_TX_READ_SH, b, 0, "miss_free");
    step(`BHN_RC_TX_READ_UN, a, 0, "read_fwd_unique+holders");
    fresh();

    // Younger side of the wrap loses
    begin_tx(a, 32'hFFFF_FFF0);
    begin_tx(b, 32'h0000_0010);
    step(`BHN_RC_TX_READ_SH, a, 0, "miss_free");
    step(`BHN_RC_TX_READ_SH, b, 0, "read_fwd_shared");
    step(`BHN_RC_TX_REG_WRITE, b, 0, "tx_loses+self");
    fresh();

    // Later start at 2^31 - 1 loses
    contend(a, b, 32'h1000_0000, 32'h1000_0000 + 32'h7FFF_FFFF, "tx_loses+self",
            "read_fwd_unique+holders");
    fresh();

    // At exactly 2^31 apart neither is older, and a requester loses both ways.
    contend(a, b, 32'h1000_0000, 32'h9000_0000, "tx_loses+self", "tx_loses+self");
    fresh();

    // Tie goes to lower core
    contend(a, b, 32'd77, 32'd77, "tx_loses+self", "read_fwd_unique+holders");

    // Same conflict under requester-wins
    fresh();
    older_wins_q = 0;
    begin_tx(a, 32'd77);
    begin_tx(b, 32'd77);
    step(`BHN_RC_TX_READ_SH, a, 0, "miss_free");
    step(`BHN_RC_TX_READ_UN, b, 0, "read_fwd_unique+holders");
    fresh();
  endtask

  // Overflow entry and exit
  task automatic directed_overflow();
    int n = OVERFLOW_READERS;
    int late = n % NUM_CORES;
    int outsider = NUM_CORES - 1;
    older_wins_q = 0;

    // Reader without record sets overflow
    for (int c = 0; c < n; c++) begin_tx(c, 32'(10 + c));
    step(`BHN_RC_TX_READ_SH, 0, 0, "miss_free");
    for (int c = 1; c < n; c++)
      step(`BHN_RC_TX_READ_SH, c, 0, (c == 1) ? "read_fwd_shared" : "read_shared");
    if (!model_dir[hot_set][0].overflow_bit)
      fail_check("overflow not set by the reader that found no record");
    row_hits["overflow_entered"]++;

    // A non-transactional write aborts every active holder, overflow clears
    // and the new owner keeps a reader bit while its transaction is active.
    step(`BHN_RC_READ_UNIQUE, 1, 0, "read_unique_inv+holders");
    if (!model_dir[hot_set][0].spec_readers[1])
      fail_check("new owner lost its reader bit when overflow cleared");
    row_hits["overflow_cleared_reader_kept"]++;

    // Active core outside the entry takes the line, no reader bit
    if (NUM_CORES > n) begin
      bit [NUM_CORES-1:0] named;
      fresh();
      for (int c = 0; c < n; c++) begin_tx(c, 32'(20 + c));
      begin_tx(outsider, 32'd25);
      step(`BHN_RC_TX_READ_SH, 0, 3, "miss_free");
      for (int c = 1; c < n; c++)
        step(`BHN_RC_TX_READ_SH, c, 3, (c == 1) ? "read_fwd_shared" : "read_shared");
      named = holders_of(model_dir[hot_set][0]);
      if (!model_dir[hot_set][0].overflow_bit || named[outsider])
        fail_check("outsider case did not build an overflow entry without the outsider");
      step(`BHN_RC_READ_UNIQUE, outsider, 3, "read_unique_inv+holders");
      if (model_dir[hot_set][0].spec_readers[outsider])
        fail_check("owner the overflow entry did not name was given a reader bit");
      else row_hits["overflow_cleared_outsider_no_reader"]++;
    end

    // Evict under overflow by an active core is a false capacity abort
    fresh();
    for (int c = 0; c < n; c++) begin_tx(c, 32'(30 + c));
    step(`BHN_RC_TX_READ_SH, 0, 1, "miss_free");
    for (int c = 1; c < n; c++)
      step(`BHN_RC_TX_READ_SH, c, 1, (c == 1) ? "read_fwd_shared" : "read_shared");
    if (late != 0) begin
      begin_tx(late, 32'd5);
      step(`BHN_RC_READ_SHARED, late, 1, "read_shared");
    end
    step(K_EVICT, late, 1, "evict_capacity_abort+self");

    // TxRegRead named through overflow
    fresh();
    for (int c = 0; c < n; c++) begin_tx(c, 32'(50 + c));
    step(`BHN_RC_READ_SHARED, 0, 2, "miss_free");
    for (int c = 1; c < n; c++)
      step(`BHN_RC_TX_READ_SH, c, 2, (c == 1) ? "read_fwd_shared" : "read_shared");
    step(`BHN_RC_TX_REG_READ, 0, 2, "reg_read_granted");
    fresh();
  endtask

  // Victim preferences and capacity aborts
  task automatic directed_victims();
    int r = 0, other = 1;
    older_wins_q = 0;

    // Every way carries r's own reader bit. A transactional miss fails and a
    // non-transactional one is replayed, both aborting r.
    begin_tx(r, 32'd1);
    for (int w = 0; w < WAYS; w++) step(`BHN_RC_TX_READ_SH, r, w, "miss_free");
    step(`BHN_RC_TX_READ_SH, r, WAYS, "tx_own_capacity+self");
    begin_tx(r, 32'd2);
    for (int w = 0; w < WAYS; w++) step(`BHN_RC_TX_REG_READ, r, w, "reg_read_granted");
    step(`BHN_RC_READ_SHARED, r, WAYS, "own_capacity_replay+self");

    // Stale own bits, no abort
    step(`BHN_RC_READ_SHARED, other, WAYS, "miss_evict");

    // Live holder of victim aborted
    fresh();
    begin_tx(other, 32'd3);
    for (int w = 0; w < WAYS; w++) step(`BHN_RC_TX_READ_SH, other, w, "miss_free");
    begin_tx(r, 32'd4);
    step(`BHN_RC_TX_READ_SH, r, WAYS, "miss_evict_capacity+holders");

    // Ways without live bits first
    fresh();
    begin_tx(other, 32'd5);
    for (int w = 0; w < WAYS; w++) step(`BHN_RC_READ_SHARED, r, w, "miss_free");
    begin_tx(r, 32'd6);
    step(`BHN_RC_TX_REG_READ, r, 0, "reg_read_granted");
    step(`BHN_RC_TX_READ_SH, other, WAYS, "miss_evict");
    if (model_dir[hot_set][0].tag != tags[0])
      fail_check("way with live bits chosen before a quiet way");

    // Aborted writer's way first
    fresh();
    for (int w = 0; w < WAYS; w++) step(`BHN_RC_READ_SHARED, r, w, "miss_free");
    step(`BHN_RC_WRITE_BACK, r, WAYS - 1, "wb_accept");
    begin_tx(other, 32'd9);
    step(`BHN_RC_TX_READ_UN, other, WAYS, "miss_free");
    end_tx(other, 1);
    step(`BHN_RC_READ_SHARED, r, WAYS + 1, "miss_dead_way");

    // Full eviction buffer replays miss
    evb_free_count <= 0;
    step(`BHN_RC_READ_SHARED, other, WAYS + 2, "replay_evb_full");
    evb_free_count <= EVB_CNT_W'(EVB_ENTRIES);
    fresh();
  endtask

  // Scrub visits and flushes
  task automatic directed_scrub_flush();
    begin_tx(0, 32'd1);
    step(`BHN_RC_TX_READ_SH, 0, 0, "miss_free");
    @(posedge clk);
    @(negedge clk);
    if (!spec_set_map[hot_set]) fail_check("set not marked after a speculative read");
    scrub_step("scrub");
    if (!spec_set_map[hot_set]) fail_check("scrub cleared the mark of a live reader");
    end_tx(0, 0);
    scrub_step("scrub");
    if (spec_set_map[hot_set]) fail_check("scrub left the mark with no speculative bit");
    else row_hits["scrub_cleared_mark"]++;

    // Flushes: invalid way, locked way, no eviction room, live reader
    fresh();
    begin_tx(0, 32'd2);
    step(`BHN_RC_TX_READ_SH, 0, 1, "miss_free");
    flush_step(WAYS - 1, "flush_invalid");
    tb_locked[hot_set][0] = 1;
    lock_valid[0]      <= 1'b1;
    lock_set[0+:SET_W] <= SET_W'(hot_set);
    lock_way[0+:WAY_W] <= WAY_W'(0);
    flush_step(0, "flush_locked");
    tb_locked[hot_set][0] = 0;
    lock_valid[0]  <= 1'b0;
    evb_free_count <= 0;
    flush_step(0, "flush_no_room");
    evb_free_count <= EVB_CNT_W'(EVB_ENTRIES);
    flush_step(0, "flush_evict+holders");

    // Flush of an aborted writer's way
    begin_tx(0, 32'd3);
    step(`BHN_RC_TX_READ_UN, 0, 2, "miss_free");
    end_tx(0, 1);
    flush_step(0, "flush_dead_writer");
    fresh();
  endtask

  // Far atomics and DMA: conflicts, the requester's own transaction, the
  // DMA port's lack of a core, and overflow
  task automatic directed_atomic_dma();
    int c0 = 0, c1 = 1, c2 = 2 % NUM_CORES, c3 = 3 % NUM_CORES;
    int n = OVERFLOW_READERS;
    reset_cores();

    // Atomic inside own transaction fails
    begin_tx(c0, 10);
    step(`BHN_RC_ATOMIC, c0, 0, "atomic_active_fails+self");
    begin_tx(c0, 11);
    step(`BHN_RC_TX_READ_SH, c0, 0, "miss_free");
    step(`BHN_RC_ATOMIC, c0, 0, "atomic_active_fails+self");
    if (model_dir[hot_set][0].dir_state != DS_E) fail_check("failed atomic changed the entry");

    // Atomic beats live readers
    fresh();
    older_wins_q = 1;
    begin_tx(c1, 20);
    begin_tx(c2, 21);
    step(`BHN_RC_TX_READ_SH, c1, 0, "miss_free");
    step(`BHN_RC_TX_READ_SH, c2, 0, (c2 == c1) ? "" : "read_fwd_shared");
    step(`BHN_RC_ATOMIC, c3, 0, "");
    if (last_row != "atomic_inv+holders" && last_row != "atomic_inv_owner+holders")
      fail_check($sformatf("atomic against live readers reached %s", last_row));

    // Live writer dropped unsnooped
    begin_tx(c1, 22);
    step(`BHN_RC_TX_READ_UN, c1, 1, "miss_free");
    step(`BHN_RC_ATOMIC, c0, 1, "atomic_emptied+holders");
    older_wins_q = 0;

    // Requester's own E copy snooped
    step(`BHN_RC_READ_UNIQUE, c0, 2, "miss_free");
    step(`BHN_RC_ATOMIC, c0, 2, "atomic_inv_owner");
    step(`BHN_RC_ATOMIC, c0, 2, "atomic_miss");

    // Dead writer leaves entry empty
    begin_tx(c3, 30);
    step(`BHN_RC_TX_READ_UN, c3, 3, "miss_free");
    end_tx(c3, 1);
    step(`BHN_RC_ATOMIC, c1, 3, "atomic_emptied");
    begin_tx(c3, 31);
    step(`BHN_RC_TX_READ_UN, c3, 3, "miss_free");
    end_tx(c3, 1);
    step(`BHN_RC_DMA_READ, 0, 3, "dma_read_emptied");

    // DMA against live core 0
    fresh();
    begin_tx(c0, 40);
    step(`BHN_RC_TX_READ_SH, c0, 0, "miss_free");
    step(`BHN_RC_DMA_WRITE, 0, 0, "dma_write_inv_owner+holders");
    begin_tx(c0, 41);
    step(`BHN_RC_TX_READ_UN, c0, 1, "miss_free");
    step(`BHN_RC_DMA_WRITE, 0, 1, "dma_write_emptied+holders");
    begin_tx(c0, 42);
    step(`BHN_RC_TX_READ_SH, c0, 2, "miss_free");
    step(`BHN_RC_DMA_READ, 0, 2, "dma_read_owner+holders");
    begin_tx(c0, 43);
    step(`BHN_RC_TX_READ_UN, c0, 3, "miss_free");
    step(`BHN_RC_DMA_READ, 0, 3, "dma_read_emptied+holders");

    // DMA read and write against readers
    fresh();
    older_wins_q = 1;
    begin_tx(c0, 50);
    begin_tx(c1, 51);
    step(`BHN_RC_TX_READ_SH, c0, 0, "miss_free");
    step(`BHN_RC_TX_READ_SH, c1, 0, "read_fwd_shared");
    step(`BHN_RC_DMA_READ, 0, 0, "dma_read_keep");
    step(`BHN_RC_DMA_WRITE, 0, 0, "dma_write_inv+holders");
    step(`BHN_RC_DMA_WRITE, 0, 0, "dma_write_miss");
    step(`BHN_RC_DMA_READ, 0, 0, "dma_read_miss");
    older_wins_q = 0;

    // Active holders under overflow
    fresh();
    for (int c = 0; c < n; c++) begin_tx(c, 32'(60 + c));
    step(`BHN_RC_TX_READ_SH, 0, 4, "miss_free");
    for (int c = 1; c < n; c++)
      step(`BHN_RC_TX_READ_SH, c, 4, (c == 1) ? "read_fwd_shared" : "read_shared");
    if (NUM_CORES >= 4 && !model_dir[hot_set][0].overflow_bit) fail_check("overflow not set");
    step(`BHN_RC_DMA_READ, 0, 4, "dma_read_keep");
    step(`BHN_RC_DMA_WRITE, 0, 4,
         (SHARER_FMT == 0) ? "dma_write_inv_coarse+holders" : "dma_write_inv+holders");
    for (int c = 0; c < n; c++) begin_tx(c, 32'(70 + c));
    step(`BHN_RC_READ_SHARED, 0, 5, "miss_free");
    for (int c = 1; c < n; c++)
      step(`BHN_RC_TX_READ_SH, c, 5, (c == 1) ? "read_fwd_shared" : "read_shared");
    end_tx(0, 0);
    step(`BHN_RC_ATOMIC, 0, 5,
         (SHARER_FMT == 0) ? "atomic_inv_coarse+holders" : "atomic_inv+holders");
    fresh();
  endtask

  // ==========================================================================
  // Random traffic on few sets
  // ==========================================================================
  task automatic random_traffic(int count);
    int cores = (NUM_CORES < 8) ? NUM_CORES : 8;
    map_churn = 1;
    for (int i = 0; i < count; i++) begin
      req_t lookup_request;
      int roll = $urandom_range(99, 0);
      int kinds[$] = '{
          `BHN_RC_READ_SHARED,
          `BHN_RC_READ_UNIQUE,
          `BHN_RC_UPGRADE,
          `BHN_RC_WRITE_BACK,
          `BHN_RC_WRITE_CLEAN,
          `BHN_RC_TX_READ_SH,
          `BHN_RC_TX_READ_SH,
          `BHN_RC_TX_READ_UN,
          `BHN_RC_TX_REG_READ,
          `BHN_RC_TX_REG_READ,
          `BHN_RC_TX_REG_WRITE,
          `BHN_RC_ATOMIC,
          `BHN_RC_DMA_READ,
          `BHN_RC_DMA_WRITE,
          K_EVICT
      };
      hot_set = (i % 3 == 0) ? 1 : 0;
      if (roll < 3) lookup_request = make_req(K_SCRUB, 0, 0);
      else if (roll < 5) begin
        lookup_request     = make_req(K_FLUSH, 0, 0);
        lookup_request.way = $urandom_range(WAYS - 1, 0);
      end else begin
        lookup_request = make_req(
            kinds[$urandom_range(
                kinds.size()-1, 0
            )],
            $urandom_range(
                cores - 1, 0
            ),
            $urandom_range(
                WAYS + 1, 0)
        );
      end
      if ($urandom_range(49, 0) == 0) older_wins_q = !older_wins_q;
      evb_free_count <= ($urandom_range(9, 0) == 0) ? 0 : EVB_CNT_W'(EVB_ENTRIES);
      lookup(lookup_request);
    end
    map_churn = 0;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  initial begin
    errors         = 0;
    cycle          = 0;
    map_churn      = 0;
    older_wins_q   = 0;
    init_active    = 1;
    init_row       = 0;
    evq_in_valid   = 0;
    evq_in_src     = 0;
    evq_in_tag     = 0;
    evq_in_addr    = 0;
    iss_valid      = 0;
    iss_id         = 0;
    iss_class      = 0;
    iss_src        = 0;
    iss_addr       = 0;
    scr_valid      = 0;
    scr_urgent     = 0;
    scr_set        = 0;
    fl_valid       = 0;
    fl_set         = 0;
    fl_way         = 0;
    lock_valid     = 0;
    lock_set       = 0;
    lock_way       = 0;
    evb_free_count = EVB_CNT_W'(EVB_ENTRIES);
    reset_cores();
    live_map   = make_live_map();
    dead_map   = make_dead_map();
    start_ts   = make_ts();
    older_wins = 0;
    for (int s = 0; s < SETS; s++) begin
      tb_locked[s]  = 0;
      model_plru[s] = 0;
      for (int w = 0; w < WAYS; w++) model_dir[s][w] = empty_entry();
    end
    for (int k = 0; k < WAYS + 3; k++) tags.push_back(TAG_W'($urandom()) ^ TAG_W'(k));
    hot_set = 0;

    // Reset and initialization
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int r = 0; r < SETS; r++) begin
      @(posedge clk);
      init_row <= 16'(r);
    end
    @(posedge clk);
    init_active <= 1'b0;
    @(negedge clk);

    directed_rows();
    directed_timestamps();
    directed_overflow();
    directed_victims();
    directed_scrub_flush();
    directed_atomic_dma();
    random_traffic(LOOKUPS);

    begin
      automatic
      string
      need[$] = '{
          "miss_free",
          "read_fwd_shared",
          "upgrade_granted+holders",
          "tx_not_active",
          "tx_loses+self",
          "read_entry_emptied+holders",
          "reg_read_granted",
          "evict_capacity_abort+self",
          "tx_own_capacity+self",
          "own_capacity_replay+self",
          "miss_evict",
          "miss_dead_way",
          "scrub",
          "scrub_cleared_mark",
          "flush_invalid",
          "flush_locked",
          "flush_no_room",
          "flush_evict+holders",
          "flush_dead_writer",
          "read_fwd_unique+holders",
          "read_unique_inv+holders",
          "wb_accept",
          "wc_accept",
          "miss_evict_capacity+holders",
          "replay_evb_full",
          "atomic_active_fails+self",
          "atomic_emptied+holders",
          "atomic_emptied",
          "atomic_inv_owner",
          "atomic_miss",
          "dma_write_inv_owner+holders",
          "dma_write_emptied+holders",
          "dma_write_inv+holders",
          "dma_write_miss",
          "dma_read_owner+holders",
          "dma_read_emptied+holders",
          "dma_read_emptied",
          "dma_read_keep",
          "dma_read_miss"
      };
      if (NUM_CORES >= 4) begin
        need.push_back("overflow_entered");
        need.push_back("overflow_cleared_reader_kept");
      end
      if (NUM_CORES > OVERFLOW_READERS)
        need.push_back("overflow_cleared_outsider_no_reader");
      foreach (row_hits[k]) $display("coverage %s %0d", k, row_hits[k]);
      foreach (need[i]) begin
        if (!row_hits.exists(need[i])) fail_check($sformatf("case never reached: %s", need[i]));
      end
    end

    if (errors == 0)
      $display(
          "PASS tb_dir_pipe_tx cores %0d sets %0d ways %0d format %0d cycles %0d",
          NUM_CORES,
          SETS,
          WAYS,
          SHARER_FMT,
          cycle
      );
    else $error("FAIL tb_dir_pipe_tx with %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * (LOOKUPS * 40 + 4 * SETS + 100000));
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
