// ============================================================================
// bhn_tb_sb.svh : reference model and scoreboard
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

// ============================================================================
// Outstanding request
// ============================================================================
class bhn_req;
  logic       [ 4:0] op;
  int                tag;
  line_t             line;
  logic       [47:0] addr;
  bit                granted;
  bit                retried;
  bit                snooped;
  bit                store_after;
  bit                raw;
  bit                reread;
  int                beats;
  line_data_t        data;
  logic       [ 1:0] dstate;
  logic       [ 1:0] dstatus;
  longint            t_issue;

  // transactions
  bit                ctl;
  bit                discard;
  bit                lost;
  bhn_tx_rec         txrec;
  bhn_tx_iv          iv;
  bhn_tx_dec         dec;

  // far atomics
  bit                atomic;
  logic       [ 2:0] aop;
  logic       [63:0] operand;
  logic       [63:0] swap;
  bit                tx_live;
  bit                dbid_seen;
  bit                exp_err;
  logic       [63:0] exp_old;
  int                uid;
  line_data_t        exp_base;
  line_data_t        exp_line;
  line_data_t        exp_lines[$];

  // reference model view at issue
  int                core;
  bit                contended;
  bit                coarse;
  bit                maybe_coarse;
  bit         [63:0] exp_holders;
  bit         [63:0] exp_owner;
  int                n_inv;
  int                n_fwd_shared;
  int                n_fwd_unique;
endclass

// ============================================================================
// One candidate value of a line
// ============================================================================
// A DMA write takes effect at some instant between its last W beat and its B
// response, so a line can hold one of several values. Each candidate carries
// the number of DMA writes of the line it has taken, and the old word each
// atomic in flight read from it.
class bhn_world;
  line_data_t        val;
  int                applied;
  logic       [63:0] olds   [int];

  function bhn_world copy();
    bhn_world world;
    world         = new;
    world.val     = val;
    world.applied = applied;
    foreach (olds[k]) world.olds[k] = olds[k];
    return world;
  endfunction

  function bit same(bhn_world other);
    if ((other.val !== val) || (other.applied != applied) || (other.olds.size() != olds.size()))
      return 1'b0;
    foreach (olds[k]) if (!other.olds.exists(k) || (other.olds[k] !== olds[k])) return 1'b0;
    return 1'b1;
  endfunction
endclass

// Interval in which a candidate value was held, open while t_to is negative
typedef struct {
  line_data_t val;
  int         applied;
  longint     t_from;
  longint     t_to;
} line_rec_t;

// DMA write as it merges into a line
typedef struct {
  line_data_t data;
  logic [63:0] mask;
} dma_merge_t;

// ============================================================================
// Reference model and scoreboard
// ============================================================================
class bhn_sb;
  bhn_cfg      cfg;
  bhn_rng      rng;
  longint      now;

  // ==========================================================================
  // Golden line image
  // ==========================================================================
  // The golden value of a line is the last value stored by any core, or the
  // memory image where no core has stored since the last reset.
  line_data_t  golden             [line_t];
  bit          no_check           [line_t];

  // ==========================================================================
  // Result counters
  // ==========================================================================
  int          errors;
  int          max_errors                   = 20;
  int          fills;
  int          fills_err;
  int          loads;
  int          stores;
  int          retries;
  int          grants;
  int          credit_returns;
  int          evict_snoops;
  int          snoops;
  int          notsup;
  int          tx_aborts;
  int          upgrade_fail;
  int          upgrade_fail_held;
  int          wb_nodata;
  longint      fill_latency;
  longint      to_ar_latency;
  longint      from_r_latency;
  int          mem_fills;
  int          atomics;
  int          atomics_err;
  int          atomics_fail;
  int          atomics_misaligned;

  // The DMA model keeps this ahead of now while a DMA access may still abort
  // a transaction
  longint      dma_until                    = -1;

  bhn_tx_model tx;

  // Lines that a transaction has touched since reset. Speculative writers
  // leave the holder set without a snoop, so the decision table of plain requests is
  // not predicted on them.
  bit          tx_line            [line_t];

  function new(bhn_cfg cfg, bhn_rng rng);
    this.cfg = cfg;
    this.rng = rng;
    tx       = new(this, cfg);
  endfunction

  function void clear_counts();
    grant_order_errors = 0;
    rr_order_errors    = 0;
    fills              = 0;
    fills_err          = 0;
    loads              = 0;
    stores             = 0;
    retries            = 0;
    grants             = 0;
    credit_returns     = 0;
    evict_snoops       = 0;
    snoops             = 0;
    notsup             = 0;
    tx_aborts          = 0;
    upgrade_fail       = 0;
    upgrade_fail_held  = 0;
    wb_nodata          = 0;
    fill_latency       = 0;
    to_ar_latency      = 0;
    from_r_latency     = 0;
    mem_fills          = 0;
    atomics            = 0;
    atomics_err        = 0;
    atomics_fail       = 0;
    atomics_misaligned = 0;
    ecc_clear_counts();
    tx.clear_counts();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= max_errors) $display("ERROR @%0d: %s", now, msg);
  endfunction

  // One line may be traced with +TRACE_LINE=<hex line address>
  bit    trace_on;
  line_t trace_line;

  int    trace_set   = -1;

  function void trace(line_t line, string msg);
    if ((trace_on && (line == trace_line)) || ((trace_set >= 0) && (cfg.set_of(line) == trace_set)))
      $display("TRACE @%0d: line %h %s", now, line, msg);
  endfunction

  function void note(string msg);
    $display("INFO  @%0d: %s", now, msg);
  endfunction

  // ==========================================================================
  // Values
  // ==========================================================================
  function line_data_t gold(line_t line);
    if (golden.exists(line)) return golden[line];
    return init_pattern(line);
  endfunction

  function line_data_t store(int core, line_t line);
    line_data_t data;
    data = rng.line_data();
    replace(line, data);
    stores++;
    trace(line, $sformatf("core %0d stores %h..", core, data[63:0]));
    return data;
  endfunction

  // Data committed by a transaction. Atomics not yet written to memory were
  // served after the commit, so they are taken again on the committed line.
  function void commit_store(int core, line_t line, line_data_t data);
    bhn_world candidates    [$];
    bhn_world updated    [$];
    bhn_req   later[$];
    stores++;
    trace(line, $sformatf("core %0d commits %h..", core, data[63:0]));
    note_version(line, data);
    if (atom_unwritten.exists(line)) later = atom_unwritten[line];

    // a line that looks like the first atomic's own line was written by it
    if ((later.size() > 0) && (data === later[0].exp_line)) begin
      void'(atom_unwritten[line].pop_front());
      later.delete();
    end

    worlds_of(line, candidates);
    foreach (candidates[i]) begin
      bhn_world   world;
      line_data_t base;
      world = candidates[i].copy();
      base  = data;
      foreach (later[k]) begin
        int          word;
        logic [63:0] old;
        word = int'(later[k].addr[5:3]);
        old  = word_of(base, word);
        base = with_word(base, word,
                         atomic_value(later[k].aop, old, later[k].operand, later[k].swap));
        world.olds[later[k].uid] = old;
        note_version(line, base);
        if (i == 0) begin
          later[k].exp_old  = old;
          later[k].exp_line = base;
          trace(line, $sformatf("core %0d atomic taken again: old %h", later[k].core, old));
        end
      end
      world.val = base;
      updated.push_back(world);
    end
    set_worlds(line, updated);
  endfunction

  // Every value a line has held since the last reset, so a memory write of
  // data that was never committed (a speculative store) is caught when it
  // happens, even if a later write hides it
  line_data_t history[line_t] [$];
  bit         imaged [line_t];

  function void check_written(line_t line, line_data_t data);
    line_data_t versions[$];
    if (no_check.exists(line)) return;

    // An atomic taken while the line had several candidate values (a DMA
    // write still without its B) is written when memory receives the result
    // of any of them, not only of the first.
    if (atom_unwritten.exists(line) && (atom_unwritten[line].size() > 0)) begin
      bit written;
      written = (data === atom_unwritten[line][0].exp_line);
      foreach (atom_unwritten[line][0].exp_lines[i]) begin
        if (data === atom_unwritten[line][0].exp_lines[i]) written = 1'b1;
      end
      if (written) void'(atom_unwritten[line].pop_front());
    end
    if (!imaged.exists(line) && (data === init_pattern(line))) return;
    if (history.exists(line)) begin
      versions = history[line];
      foreach (versions[i]) if (versions[i] === data) return;
    end
    if (dma_reachable(line, data)) begin
      note_version(line, data);
      return;
    end
    error($sformatf("memory write of line %h carries data %h.. that no core committed", line,
                    data[63:0]));
  endfunction

  function void check_value(int core, line_t line, line_data_t data, string what);
    line_data_t expected;
    if (no_check.exists(line)) return;
    if (observe(line, data)) return;
    expected = gold(line);
    error($sformatf("core %0d %s line %h: data %h.. expected %h.. (%0d candidates)", core, what,
                    line, data[63:0], expected[63:0], worlds[line].size()));
  endfunction

  // Memory image becomes the golden image after a reset of the whole system
  function void reload(ref line_data_t image[line_t]);
    golden.delete();
    history.delete();
    imaged.delete();
    worlds.delete();
    held.delete();
    dma_w.delete();
    foreach (image[line]) begin
      golden[line] = image[line];
      imaged[line] = 1'b1;
      history[line].push_back(image[line]);
    end
  endfunction

  // ==========================================================================
  // Candidate values
  // ==========================================================================
  // A line joins on first use with one candidate, its golden value. Each
  // observation of the line keeps the candidates that agree with it, and the
  // golden value is the first candidate left.
  localparam int MAX_WORLDS = 64;

  bhn_world   worlds    [line_t] [$];
  line_rec_t  held      [line_t] [$];
  dma_merge_t dma_w     [line_t] [$];
  int         next_uid                  = 1;
  int         worlds_most               = 1;

  // Closed intervals that end before this cycle are dropped. The DMA model
  // keeps it at the address handshake of its oldest open read.
  longint     held_floor                = -1;

  function int dma_count(line_t line);
    return dma_w.exists(line) ? dma_w[line].size() : 0;
  endfunction

  function line_data_t dma_apply(line_t line, line_data_t value, int k);
    return merge_bytes(value, dma_w[line][k].data, dma_w[line][k].mask);
  endfunction

  function void worlds_of(line_t line, ref bhn_world candidates[$]);
    if (!worlds.exists(line)) begin
      bhn_world  world;
      line_rec_t interval;
      world         = new;
      world.val     = gold(line);
      world.applied = dma_count(line);
      worlds[line].push_back(world);
      interval.val     = world.val;
      interval.applied = world.applied;
      interval.t_from  = -1;
      interval.t_to    = -1;
      held[line].push_back(interval);
    end
    candidates = worlds[line];
  endfunction

  // Each candidate may also have taken the DMA writes it has not taken yet,
  // in the order they became ready
  function void expand(line_t line, ref bhn_world candidates[$]);
    bhn_world expanded[$];
    foreach (candidates[i]) begin
      bhn_world world;
      world = candidates[i];
      expanded.push_back(world);
      for (int k = world.applied; k < dma_count(line); k++) begin
        world         = world.copy();
        world.val     = dma_apply(line, world.val, k);
        world.applied = k + 1;
        expanded.push_back(world);
      end
    end
    candidates = expanded;
  endfunction

  function void set_worlds(line_t line, bhn_world candidates[$]);
    bhn_world  distinct[$];
    line_rec_t intervals[$];
    foreach (candidates[i]) begin
      bit duplicate;
      duplicate = 1'b0;
      foreach (distinct[j]) if (distinct[j].same(candidates[i])) duplicate = 1'b1;
      if (!duplicate) distinct.push_back(candidates[i]);
    end
    if (distinct.size() > MAX_WORLDS) begin
      error($sformatf("line %h: %0d candidate values, the reference model keeps %0d", line,
                      distinct.size(), MAX_WORLDS));
      while (distinct.size() > MAX_WORLDS) void'(distinct.pop_back());
    end
    worlds[line] = distinct;
    golden[line] = distinct[0].val;
    if (distinct.size() > worlds_most) worlds_most = distinct.size();

    // close the intervals of values no candidate holds, open the new ones
    if (held.exists(line)) intervals = held[line];
    foreach (intervals[i]) begin
      bit kept;
      if (intervals[i].t_to >= 0) continue;
      kept = 1'b0;
      foreach (distinct[j])
        if ((distinct[j].val === intervals[i].val) &&
            (distinct[j].applied == intervals[i].applied))
          kept = 1'b1;
      if (!kept) intervals[i].t_to = now;
    end
    foreach (distinct[j]) begin
      bit        found;
      line_rec_t interval;
      found = 1'b0;
      foreach (intervals[i])
        if ((intervals[i].t_to < 0) && (distinct[j].val === intervals[i].val) &&
            (distinct[j].applied == intervals[i].applied))
          found = 1'b1;
      if (found) continue;
      interval.val     = distinct[j].val;
      interval.applied = distinct[j].applied;
      interval.t_from  = now;
      interval.t_to    = -1;
      intervals.push_back(interval);
      note_version(line, interval.val);
    end
    while ((intervals.size() > 0) && (intervals[0].t_to >= 0) &&
           (intervals[0].t_to < held_floor))
      void'(intervals.pop_front());
    held[line] = intervals;
  endfunction

  // Keep the candidates that hold d
  function bit observe(line_t line, line_data_t data);
    bhn_world candidates   [$];
    bhn_world keep[$];
    int       count;
    worlds_of(line, candidates);
    count = candidates.size();
    expand(line, candidates);
    foreach (candidates[i]) if (candidates[i].val === data) keep.push_back(candidates[i]);
    if (keep.size() == 0) return 1'b0;
    if ((keep.size() != count) || (candidates.size() != count)) set_worlds(line, keep);
    return 1'b1;
  endfunction

  // A store replaces the whole line in every candidate
  function void replace(line_t line, line_data_t data);
    bhn_world candidates[$];
    bhn_world updated[$];
    worlds_of(line, candidates);
    foreach (candidates[i]) begin
      bhn_world world;
      world     = candidates[i].copy();
      world.val = data;
      updated.push_back(world);
    end
    set_worlds(line, updated);
  endfunction

  // ==========================================================================
  // DMA writes
  // ==========================================================================
  // A DMA write becomes ready at its last W beat and takes effect before its
  // B response. Writes of one line take effect in the order they became
  // ready. The number returned orders the write among them.
  function int dma_write_ready(line_t line, line_data_t data, logic [63:0] mask);
    bhn_world   candidates[$];
    dma_merge_t merge;
    worlds_of(line, candidates);
    merge.data = data;
    merge.mask = mask;
    dma_w[line].push_back(merge);
    return dma_w[line].size() - 1;
  endfunction

  // At B the write has taken effect in every candidate
  function bit dma_write_done(line_t line, int k);
    bhn_world candidates   [$];
    bhn_world keep[$];
    worlds_of(line, candidates);
    expand(line, candidates);
    foreach (candidates[i]) if (candidates[i].applied > k) keep.push_back(candidates[i]);
    if (keep.size() == 0) return 1'b0;
    set_worlds(line, keep);
    return 1'b1;
  endfunction

  // A DMA write reaches memory before its B, so a candidate with pending
  // writes taken is a value memory may receive
  function bit dma_reachable(line_t line, line_data_t data);
    line_rec_t intervals[$];
    if (!held.exists(line)) return 1'b0;
    intervals = held[line];
    foreach (intervals[i]) begin
      line_data_t value;
      value = intervals[i].val;
      for (int k = intervals[i].applied; k < dma_count(line); k++) begin
        value = dma_apply(line, value, k);
        if (value === data) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A DMA read ordered after the first n writes of its line must return a
  // value the line held at some instant from t_from to t_to, with exactly
  // those writes taken
  function bit dma_read_ok(line_t line, int n_lo, int n_hi, longint t_from, longint t_to,
                           input logic [255:0] beats[$], input int halves[$]);
    line_rec_t intervals[$];
    if (!held.exists(line)) return 1'b0;
    intervals = held[line];
    foreach (intervals[i]) begin
      if ((intervals[i].t_from > t_to) ||
          ((intervals[i].t_to >= 0) && (intervals[i].t_to < t_from)))
        continue;
      for (int n = n_lo; n <= n_hi; n++) begin
        line_data_t value;
        bit         same;
        if (intervals[i].applied > n) continue;
        value = intervals[i].val;
        for (int k = intervals[i].applied; k < n; k++) value = dma_apply(line, value, k);
        same = 1'b1;
        foreach (beats[b]) if (beats[b] !== value[halves[b]*256+:256]) same = 1'b0;
        if (same) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Single writer, many readers
  // ==========================================================================
  // Every core reports each state change of a line, and the check runs at the
  // change, so a grant that overlaps another valid copy is caught at once.
  bit [63:0] valid_mask[line_t];
  bit [63:0] own_mask  [line_t];

  function void set_state(int core, line_t line, logic [1:0] st);
    bit [63:0] valid;
    bit [63:0] owned;
    valid       = valid_mask.exists(line) ? valid_mask[line] : '0;
    owned       = own_mask.exists(line) ? own_mask[line] : '0;
    valid[core] = (st != CL_I);
    owned[core] = (st == CL_E) || (st == CL_M);
    if (valid == 0) begin
      valid_mask.delete(line);
      own_mask.delete(line);
    end else begin
      valid_mask[line] = valid;
      own_mask[line]   = owned;
    end
    note_sharers(line);

    // A speculatively owned copy may overlap a grant to another core when
    // the slice has already aborted its transaction, and the Abort is still
    // on its way. The conflict model then requires that transaction not to
    // commit, so such copies are left out here.
    for (int c = 0; c < cfg.num_cores; c++) begin
      if (valid[c] && tx.spec_owned(c, line)) begin
        valid[c] = 1'b0;
        owned[c] = 1'b0;
      end
    end
    if ((owned != 0) && ($countones(valid) > 1))
      error($sformatf("line %h: owner %h while valid in %h (core %0d went to %0d)", line, owned,
                      valid, core, st));
  endfunction

  // ==========================================================================
  // Grant order
  // ==========================================================================
  // Every core with owed grants sits once in a first-in first-out queue with
  // a count. The reference gives each grant to the head, which goes to the
  // back while it is still owed grants (rr_*). A second model keeps the head
  // until its count is spent (grant_*) and is only reported.
  int grant_core         [$];
  int grant_owed         [$];
  int grant_order_errors;
  int rr_core            [$];
  int rr_owed            [$];
  int rr_order_errors;

  function void saw_retry(int core);
    bit found;
    found = 1'b0;
    foreach (rr_core[i]) begin
      if (rr_core[i] == core) begin
        rr_owed[i]++;
        found = 1'b1;
      end
    end
    if (!found) begin
      rr_core.push_back(core);
      rr_owed.push_back(1);
    end
    foreach (grant_core[i]) begin
      if (grant_core[i] == core) begin
        grant_owed[i]++;
        return;
      end
    end
    grant_core.push_back(core);
    grant_owed.push_back(1);
  endfunction

  function void saw_grant(int core);
    int at;
    int rr_at;
    rr_at = -1;
    foreach (rr_core[i]) if ((rr_at < 0) && (rr_core[i] == core)) rr_at = i;
    if (rr_at > 0) rr_order_errors++;
    if (rr_at >= 0) begin
      int head;
      int owed;
      head = rr_core[rr_at];
      owed = rr_owed[rr_at] - 1;
      rr_core.delete(rr_at);
      rr_owed.delete(rr_at);
      if (owed > 0) begin
        rr_core.push_back(head);
        rr_owed.push_back(owed);
      end
    end
    at = -1;
    foreach (grant_core[i]) if ((at < 0) && (grant_core[i] == core)) at = i;
    if (at < 0) begin
      error($sformatf("CreditGrant to core %0d, which is owed none", core));
      return;
    end
    if (at != 0) grant_order_errors++;
    grant_owed[at]--;
    if (grant_owed[at] == 0) begin
      grant_core.delete(at);
      grant_owed.delete(at);
    end
  endfunction

  function void reset_holders();
    grant_core.delete();
    grant_owed.delete();
    rr_core.delete();
    rr_owed.delete();
    valid_mask.delete();
    own_mask.delete();
    active.delete();
    coarse.delete();
    named.delete();
    tx_line.delete();
    tx.reset();
    atom_order.delete();
    atom_unwritten.delete();
    dma_until = -1;
    ecc_reset();
  endfunction

  // ==========================================================================
  // Directory decisions
  // ==========================================================================
  // A request that meets no other request, snoop or eviction on its line
  // during its life is decided on the holder set seen at issue, so its grant
  // and the snoops it causes are predicted exactly. The pointer format loses
  // exactness once a line has had four sharers (coarse mode) until a single
  // owner replaces the set.
  bhn_req active    [line_t] [$];
  bit     coarse    [line_t];
  int     predicted;

  function void req_start(bhn_req req);
    bit [63:0] self;
    self             = 64'd1 << req.core;
    req.exp_holders  = (valid_mask.exists(req.line) ? valid_mask[req.line] : '0) & ~self;
    req.exp_owner    = (own_mask.exists(req.line) ? own_mask[req.line] : '0) & ~self;
    req.coarse       = coarse.exists(req.line);
    req.maybe_coarse = req.coarse;
    req.contended    = 1'b0;
    if (active.exists(req.line)) begin
      bhn_req others[$];
      others = active[req.line];
      if (others.size() > 0) req.contended = 1'b1;
      foreach (others[i]) others[i].contended = 1'b1;
    end
    active[req.line].push_back(req);
    tx.req_named(req.core, req.line, req.op);

    // a read may be decided at any time from now on
    if ((req.op == `BHN_OP_READ_SHARED) || (req.op == `BHN_OP_READ_UNIQUE) ||
        (req.op == `BHN_OP_TX_READ_SH) || (req.op == `BHN_OP_TX_READ_UN)) begin
      named[req.line] = (named.exists(req.line) ? named[req.line] : '0) | self;
      note_sharers(req.line);
    end
  endfunction

  function void req_end(bhn_req req);
    remove_request(active, req);
  endfunction

  // Take a request off the list of its line
  function void remove_request(ref bhn_req lists[line_t][$], input bhn_req req);
    bhn_req same_line[$];
    if (!lists.exists(req.line)) return;
    same_line = lists[req.line];
    foreach (same_line[i]) begin
      if (same_line[i] == req) begin
        same_line.delete(i);
        break;
      end
    end
    if (same_line.size() == 0) lists.delete(req.line);
    else lists[req.line] = same_line;
  endfunction

  function void snoop_seen(line_t line, int op, int home_tag);
    bhn_req requests[$];
    if (home_tag >= 128) coarse.delete(line);
    if (!active.exists(line)) return;
    requests = active[line];
    foreach (requests[i]) begin
      if (home_tag >= 128) requests[i].contended = 1'b1;
      else if (op == int'(`BHN_SNP_INV)) requests[i].n_inv++;
      else if (op == int'(`BHN_SNP_FWD_SHARED)) requests[i].n_fwd_shared++;
      else if (op == int'(`BHN_SNP_FWD_UNIQUE)) requests[i].n_fwd_unique++;
    end
  endfunction

  // Coarse mode of the pointer format is tracked here. A core is named from
  // the moment it sends a read until its Evict or WriteBack completes or a
  // snoop invalidates it, so the named set is a superset of the directory's
  // holders in any decision order.
  bit [63:0] named[line_t];

  // A request that overlaps any moment of possible coarse mode may be decided
  // on a coarse entry, so it keeps the mark until it ends.
  function void note_sharers(line_t line);
    bit [63:0] sharers;
    sharers     = (named.exists(line) ? named[line] : '0) |
                  (valid_mask.exists(line) ? valid_mask[line] : '0);
    named[line] = sharers;
    if ((cfg.sharer_fmt == 0) && ($countones(sharers) >= 4)) begin
      coarse[line]         = 1'b1;
      tx.coarse_seen[line] = 1'b1;
      if (active.exists(line)) begin
        bhn_req requests[$];
        requests = active[line];
        foreach (requests[i]) requests[i].maybe_coarse = 1'b1;
      end
    end
    tx.note_holders(line);
  endfunction

  function void unname(int core, line_t line);
    tx.unnamed(core, line);
    if (!named.exists(line)) return;
    named[line][core] = 1'b0;
    if (named[line] == 0) named.delete(line);
  endfunction

  function void note_single_owner(line_t line);
    coarse.delete(line);
  endfunction

  // Check a granted request against the directory decision table
  function void decide(bhn_req req, logic [1:0] grant);
    int    inv;
    string what;
    string seen;
    if (req.contended || req.raw || tx_line.exists(req.line)) return;
    what = $sformatf("core %0d %s %h (holders %h owner %h)", req.core, op_name(req.op), req.line,
                     req.exp_holders, req.exp_owner);
    seen = $sformatf("saw inv %0d fs %0d fu %0d", req.n_inv, req.n_fwd_shared, req.n_fwd_unique);
    predicted++;
    inv = $countones(req.exp_holders);
    case (req.op)
      `BHN_OP_READ_SHARED: begin
        if (req.exp_owner != 0) begin
          if ((req.n_fwd_shared != 1) || (req.n_inv + req.n_fwd_unique != 0) ||
              (grant != `BHN_CS_S))
            error($sformatf("%s: expected one SnpFwdShared and grant S, %s grant %0d", what, seen,
                            grant));
        end else if (req.exp_holders != 0) begin
          if ((req.n_inv + req.n_fwd_shared + req.n_fwd_unique != 0) || (grant != `BHN_CS_S))
            error($sformatf("%s: expected grant S without snoops, %s grant %0d", what, seen,
                            grant));
        end else if (!req.coarse) begin
          if ((req.n_inv + req.n_fwd_shared + req.n_fwd_unique != 0) || (grant != `BHN_CS_E))
            error($sformatf("%s: expected grant E without snoops, %s grant %0d", what, seen,
                            grant));
        end
      end
      `BHN_OP_READ_UNIQUE, `BHN_OP_UPGRADE: begin
        if (req.exp_owner != 0) begin
          if ((req.op != `BHN_OP_READ_UNIQUE) || (req.n_fwd_unique != 1) ||
              (req.n_inv + req.n_fwd_shared != 0))
            error($sformatf("%s: expected one SnpFwdUnique, %s", what, seen));
        end else if (req.coarse) begin
          if ((req.n_inv < inv) || (req.n_fwd_shared + req.n_fwd_unique != 0))
            error($sformatf("%s: expected at least %0d SnpInv, %s", what, inv, seen));
        end else begin
          if ((req.n_inv != inv) || (req.n_fwd_shared + req.n_fwd_unique != 0))
            error($sformatf("%s: expected %0d SnpInv, %s", what, inv, seen));
        end
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Line updates by far atomics and DMA writes
  // ==========================================================================
  function logic [63:0] word_of(line_data_t data, int word);
    return data[word*64+:64];
  endfunction

  function line_data_t with_word(line_data_t data, int word, logic [63:0] value);
    line_data_t updated;
    updated              = data;
    updated[word*64+:64] = value;
    return updated;
  endfunction

  // Bytes whose strobe is set come from d, the others from base
  function line_data_t merge_bytes(line_data_t base, line_data_t data, logic [63:0] strb);
    line_data_t merged;
    for (int k = 0; k < 64; k++) merged[k*8+:8] = strb[k] ? data[k*8+:8] : base[k*8+:8];
    return merged;
  endfunction

  // A value that memory may receive from now on
  function void note_version(line_t line, line_data_t data);
    history[line].push_back(data);
  endfunction

  function logic [63:0] atomic_value(logic [2:0] aop, logic [63:0] old, logic [63:0] operand,
                                     logic [63:0] swap);
    case (aop)
      3'd0:    return operand;
      3'd1:    return (old == operand) ? swap : old;
      3'd2:    return old + operand;
      3'd3:    return old & operand;
      3'd4:    return old | operand;
      3'd5:    return old ^ operand;
      default: return old;
    endcase
  endfunction

  // ==========================================================================
  // Far atomics
  // ==========================================================================
  // CompDBID leaves only after every holder has answered its SnpInv, and a
  // read taken before the atomic has sent its CompAck by then. No core can
  // read or store the line until the atomic ends, so the golden line here is
  // the line the slice operates on, and the new line becomes golden at once.
  // A later atomic of the line gets its CompDBID only after this one has
  // taken its operand, even while this CompData still waits for a DAT credit.
  function void atomic_ready(bhn_req req, bit read_err);
    int       word;
    bhn_world candidates[$];
    bhn_world updated[$];
    word         = int'(req.addr[5:3]);
    req.uid      = next_uid++;
    req.exp_err  = read_err;
    req.exp_base = gold(req.line);
    req.exp_old  = word_of(req.exp_base, word);
    req.exp_line = with_word(req.exp_base, word,
                             atomic_value(req.aop, req.exp_old, req.operand, req.swap));
    if (!read_err && !no_check.exists(req.line)) begin
      worlds_of(req.line, candidates);
      expand(req.line, candidates);
      foreach (candidates[i]) begin
        bhn_world    world;
        logic [63:0] old;
        world               = candidates[i].copy();
        old                 = word_of(world.val, word);
        world.olds[req.uid] = old;
        world.val           = with_word(world.val, word,
                                        atomic_value(req.aop, old, req.operand, req.swap));
        updated.push_back(world);
      end
      set_worlds(req.line, updated);
      req.exp_old  = worlds[req.line][0].olds[req.uid];
      req.exp_line = worlds[req.line][0].val;
      foreach (updated[i]) req.exp_lines.push_back(updated[i].val);
      atom_unwritten[req.line].push_back(req);
    end
    trace(req.line, $sformatf("core %0d atomic op %0d word %0d: old %h new %h (%0d candidates)",
                            req.core, req.aop, word, req.exp_old, word_of(req.exp_line, word),
                            updated.size()));
  endfunction

  // The old word returned by an atomic keeps the candidates that gave it
  function bit atomic_old_ok(bhn_req req, logic [63:0] seen);
    bhn_world candidates   [$];
    bhn_world keep[$];
    bit       known;
    if (!worlds.exists(req.line)) return seen === req.exp_old;
    candidates = worlds[req.line];
    known      = 1'b0;
    foreach (candidates[i]) begin
      bhn_world world;
      if (!candidates[i].olds.exists(req.uid)) begin
        keep.push_back(candidates[i]);
        continue;
      end
      known = 1'b1;
      if (candidates[i].olds[req.uid] !== seen) continue;
      world = candidates[i].copy();
      world.olds.delete(req.uid);
      keep.push_back(world);
    end
    if (!known) return seen === req.exp_old;
    if (keep.size() == 0) return 1'b0;
    set_worlds(req.line, keep);
    return 1'b1;
  endfunction

  // Atomics whose new line memory has not received yet
  bhn_req atom_unwritten[line_t][$];

  // Atomics of one line are served in the order REQ took them. A request
  // answered RetryAck was not taken and joins again when it is resent.
  bhn_req atom_order[line_t][$];

  function void atomic_taken(bhn_req req);
    atom_order[req.line].push_back(req);
  endfunction

  function void atomic_dropped(bhn_req req);
    remove_request(atom_order, req);
  endfunction

  // CompData of an atomic leaves the slice. An earlier atomic sent from a
  // live transaction may still be answered Comp FAIL, so only it may stay
  // ahead.
  function void atomic_served(bhn_req req);
    bhn_req earlier     [$];
    bit     found;
    found = 1'b0;
    if (atom_order.exists(req.line)) earlier = atom_order[req.line];
    foreach (earlier[i]) begin
      if (earlier[i] == req) begin
        found = 1'b1;
        break;
      end
      if (!earlier[i].tx_live)
        error($sformatf(
            "line %h: atomic of core %0d tag %0d served before the earlier atomic of core %0d tag %0d",
            req.line, req.core, req.tag, earlier[i].core, earlier[i].tag));
    end
    if (!found)
      error($sformatf("atomic of core %0d tag %0d served, but REQ never took it", req.core,
                      req.tag));
    atomic_dropped(req);
    if (!req.dbid_seen) begin
      error($sformatf("atomic of core %0d tag %0d: CompData before CompDBID", req.core, req.tag));
      return;
    end
  endfunction

  // ==========================================================================
  // Directory ECC
  // ==========================================================================
  // The model never sees the arrays. A test reports each flip it made through
  // ECC_INJECT, and the model learns a poisoned way from the test that planted
  // it or from a DIR_UNCORR entry of the error log. A request that misses in a
  // set holding a poisoned way changes nothing and is answered with an error,
  // while a hit in another way is served (a line some core holds is in the
  // directory, unless its own way was poisoned).
  typedef enum int {
    ECC_SERVED,
    ECC_COMP_ERR,
    ECC_COMPDATA_ERR,
    ECC_SLVERR,
    ECC_TO_MEMORY
  } ecc_answer_e;

  int ecc_injected;
  int ecc_ce_expected;
  int ecc_ue_expected;
  int poison_way  [int] [int];
  bit poison_line [line_t];

  function void ecc_reset();
    poison_way.delete();
    poison_line.delete();
  endfunction

  function void ecc_clear_counts();
    ecc_injected    = 0;
    ecc_ce_expected = 0;
    ecc_ue_expected = 0;
  endfunction

  function bit ecc_set_poisoned(int set);
    return poison_way.exists(set) && (poison_way[set].num() > 0);
  endfunction

  // A way found poisoned (-1 when the log did not name it), and the line
  // whose entry it held when known
  function void ecc_poisoned(int set, int way, line_t line = '0, bit line_known = 1'b0);
    poison_way[set][way] = 1;
    if (line_known) begin
      poison_line[line] = 1'b1;
      trace(line, $sformatf("entry lost: set %0d way %0d poisoned", set, way));
    end
  endfunction

  // ERR_INFO and ERR_ADDR_LO as read over APB
  function bit ecc_learn_log(logic [31:0] info, logic [31:0] addr_low);
    if (!info[0] || (info[5:2] != ERR_DIR_UNCORR) || (info[14:12] != ERR_CHAN_DIR)) return 1'b0;
    ecc_poisoned(int'(addr_low[15:0]), int'(addr_low[19:16]));
    return 1'b1;
  endfunction

  // A flush of the way writes I, and lines that lost their entry to it have
  // been written back by then
  function void ecc_way_flushed(int set, int way);
    line_t lost[$];
    if (!poison_way.exists(set)) return;
    poison_way[set].delete(way);
    if (poison_way[set].num() > 0) return;
    poison_way.delete(set);
    foreach (poison_line[line]) if (cfg.set_of(line) == set) lost.push_back(line);
    foreach (lost[i]) poison_line.delete(lost[i]);
  endfunction

  // Every way of the set flushed, as software does when the log overflowed
  function void ecc_set_flushed(int set);
    int ways[int];
    if (!poison_way.exists(set)) return;
    ways = poison_way[set];
    foreach (ways[way]) ecc_way_flushed(set, way);
  endfunction

  function bit ecc_hits(line_t line);
    return valid_mask.exists(line) && !poison_line.exists(line);
  endfunction

  // Answer of a request from a core
  function ecc_answer_e ecc_answer(logic [4:0] op, line_t line);
    if (!ecc_set_poisoned(cfg.set_of(line)) || ecc_hits(line)) return ECC_SERVED;
    case (op)
      `BHN_OP_WRITE_BACK, `BHN_OP_WRITE_CLEAN: return ECC_TO_MEMORY;
      `BHN_OP_EVICT: return ECC_SERVED;
      `BHN_OP_ATOM_SWAP, `BHN_OP_ATOM_CAS, `BHN_OP_ATOM_ADD, `BHN_OP_ATOM_AND, `BHN_OP_ATOM_OR,
          `BHN_OP_ATOM_XOR:
      return ECC_COMPDATA_ERR;
      default: return ECC_COMP_ERR;
    endcase
  endfunction

  // Response of a DMA access to one line
  function logic [1:0] ecc_dma_resp(line_t line);
    if (!ecc_set_poisoned(cfg.set_of(line)) || ecc_hits(line)) return `BHN_AXI_OKAY;
    return `BHN_AXI_SLVERR;
  endfunction
endclass
