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
    bhn_world w;
    w         = new;
    w.val     = val;
    w.applied = applied;
    foreach (olds[k]) w.olds[k] = olds[k];
    return w;
  endfunction

  function bit same(bhn_world w);
    if ((w.val !== val) || (w.applied != applied) || (w.olds.size() != olds.size())) return 1'b0;
    foreach (olds[k]) if (!w.olds.exists(k) || (w.olds[k] !== olds[k])) return 1'b0;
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

  // Lines that a transaction has touched since reset. Spec writers leave the
  // holder set without a snoop, so the decision table of plain requests is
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

  function void trace(line_t l, string msg);
    if ((trace_on && (l == trace_line)) || ((trace_set >= 0) && (cfg.set_of(l) == trace_set)))
      $display("TRACE @%0d: line %h %s", now, l, msg);
  endfunction

  function void note(string msg);
    $display("INFO  @%0d: %s", now, msg);
  endfunction

  // ==========================================================================
  // Values
  // ==========================================================================
  function line_data_t gold(line_t l);
    if (golden.exists(l)) return golden[l];
    return init_pattern(l);
  endfunction

  function line_data_t store(int core, line_t l);
    line_data_t d;
    d = rng.line_data();
    replace(l, d);
    stores++;
    trace(l, $sformatf("core %0d stores %h..", core, d[63:0]));
    return d;
  endfunction

  // Data committed by a transaction. Atomics not yet written to memory were
  // served after the commit, so they are taken again on the committed line.
  function void commit_store(int core, line_t l, line_data_t d);
    bhn_world q    [$];
    bhn_world n    [$];
    bhn_req   later[$];
    stores++;
    trace(l, $sformatf("core %0d commits %h..", core, d[63:0]));
    note_version(l, d);
    if (atom_unwritten.exists(l)) later = atom_unwritten[l];

    // a line that looks like the first atomic's own line was written by it
    if ((later.size() > 0) && (d === later[0].exp_line)) begin
      void'(atom_unwritten[l].pop_front());
      later.delete();
    end

    worlds_of(l, q);
    foreach (q[i]) begin
      bhn_world   w;
      line_data_t base;
      w    = q[i].copy();
      base = d;
      foreach (later[k]) begin
        int         word;
        logic [63:0] old;
        word = int'(later[k].addr[5:3]);
        old  = word_of(base, word);
        w.olds[later[k].uid] = old;
        base = with_word(base, word, atomic_value(later[k].aop, old, later[k].operand, later[k].swap));
        note_version(l, base);
        if (i == 0) begin
          later[k].exp_old  = old;
          later[k].exp_line = base;
          trace(l, $sformatf("core %0d atomic taken again: old %h", later[k].core, old));
        end
      end
      w.val = base;
      n.push_back(w);
    end
    set_worlds(l, n);
  endfunction

  // Every value a line has held since the last reset, so a memory write of
  // data that was never committed (a speculative store) is caught when it
  // happens, even if a later write hides it
  line_data_t history[line_t] [$];
  bit         imaged [line_t];

  function void check_written(line_t l, line_data_t d);
    line_data_t q[$];
    if (no_check.exists(l)) return;
    // An atomic taken while the line had several candidate values (a DMA
    // write still without its B) is written when memory receives the result
    // of any of them, not only of the first.
    if (atom_unwritten.exists(l) && (atom_unwritten[l].size() > 0)) begin
      bit written;
      written = (d === atom_unwritten[l][0].exp_line);
      foreach (atom_unwritten[l][0].exp_lines[i]) begin
        if (d === atom_unwritten[l][0].exp_lines[i]) written = 1'b1;
      end
      if (written) void'(atom_unwritten[l].pop_front());
    end
    if (!imaged.exists(l) && (d === init_pattern(l))) return;
    if (history.exists(l)) begin
      q = history[l];
      foreach (q[i]) if (q[i] === d) return;
    end
    if (dma_reachable(l, d)) begin
      note_version(l, d);
      return;
    end
    error($sformatf("memory write of line %h carries data %h.. that no core committed", l, d[63:0]
          ));
  endfunction

  function void check_value(int core, line_t l, line_data_t d, string what);
    line_data_t g;
    if (no_check.exists(l)) return;
    if (observe(l, d)) return;
    g = gold(l);
    error($sformatf(
          "core %0d %s line %h: data %h.. expected %h.. (%0d candidates)",
          core,
          what,
          l,
          d[63:0],
          g[63:0],
          worlds[l].size()
          ));
  endfunction

  // Memory image becomes the golden image after a reset of the whole system
  function void reload(ref line_data_t image[line_t]);
    golden.delete();
    history.delete();
    imaged.delete();
    worlds.delete();
    held.delete();
    dma_w.delete();
    foreach (image[l]) begin
      golden[l] = image[l];
      imaged[l] = 1'b1;
      history[l].push_back(image[l]);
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

  function int dma_count(line_t l);
    return dma_w.exists(l) ? dma_w[l].size() : 0;
  endfunction

  function line_data_t dma_apply(line_t l, line_data_t v, int k);
    return merge_bytes(v, dma_w[l][k].data, dma_w[l][k].mask);
  endfunction

  function void worlds_of(line_t l, ref bhn_world q[$]);
    if (!worlds.exists(l)) begin
      bhn_world  w;
      line_rec_t r;
      w         = new;
      w.val     = gold(l);
      w.applied = dma_count(l);
      worlds[l].push_back(w);
      r.val     = w.val;
      r.applied = w.applied;
      r.t_from  = -1;
      r.t_to    = -1;
      held[l].push_back(r);
    end
    q = worlds[l];
  endfunction

  // Each candidate may also have taken the DMA writes it has not taken yet,
  // in the order they became ready
  function void expand(line_t l, ref bhn_world q[$]);
    bhn_world x[$];
    foreach (q[i]) begin
      bhn_world w;
      w = q[i];
      x.push_back(w);
      for (int k = w.applied; k < dma_count(l); k++) begin
        w         = w.copy();
        w.val     = dma_apply(l, w.val, k);
        w.applied = k + 1;
        x.push_back(w);
      end
    end
    q = x;
  endfunction

  function void set_worlds(line_t l, bhn_world q[$]);
    bhn_world  u[$];
    line_rec_t h[$];
    foreach (q[i]) begin
      bit dup;
      dup = 1'b0;
      foreach (u[j]) if (u[j].same(q[i])) dup = 1'b1;
      if (!dup) u.push_back(q[i]);
    end
    if (u.size() > MAX_WORLDS) begin
      error($sformatf(
            "line %h: %0d candidate values, the reference model keeps %0d", l, u.size(), MAX_WORLDS
            ));
      while (u.size() > MAX_WORLDS) void'(u.pop_back());
    end
    worlds[l] = u;
    golden[l] = u[0].val;
    if (u.size() > worlds_most) worlds_most = u.size();

    // close the intervals of values no candidate holds, open the new ones
    if (held.exists(l)) h = held[l];
    foreach (h[i]) begin
      bit kept;
      if (h[i].t_to >= 0) continue;
      kept = 1'b0;
      foreach (u[j]) if ((u[j].val === h[i].val) && (u[j].applied == h[i].applied)) kept = 1'b1;
      if (!kept) h[i].t_to = now;
    end
    foreach (u[j]) begin
      bit        found;
      line_rec_t r;
      found = 1'b0;
      foreach (h[i])
      if ((h[i].t_to < 0) && (u[j].val === h[i].val) && (u[j].applied == h[i].applied))
        found = 1'b1;
      if (found) continue;
      r.val     = u[j].val;
      r.applied = u[j].applied;
      r.t_from  = now;
      r.t_to    = -1;
      h.push_back(r);
      note_version(l, r.val);
    end
    while ((h.size() > 0) && (h[0].t_to >= 0) && (h[0].t_to < held_floor)) void'(h.pop_front());
    held[l] = h;
  endfunction

  // Keep the candidates that hold d
  function bit observe(line_t l, line_data_t d);
    bhn_world q   [$];
    bhn_world keep[$];
    int       n;
    worlds_of(l, q);
    n = q.size();
    expand(l, q);
    foreach (q[i]) if (q[i].val === d) keep.push_back(q[i]);
    if (keep.size() == 0) return 1'b0;
    if ((keep.size() != n) || (q.size() != n)) set_worlds(l, keep);
    return 1'b1;
  endfunction

  // A store replaces the whole line in every candidate
  function void replace(line_t l, line_data_t d);
    bhn_world q[$];
    bhn_world n[$];
    worlds_of(l, q);
    foreach (q[i]) begin
      bhn_world w;
      w     = q[i].copy();
      w.val = d;
      n.push_back(w);
    end
    set_worlds(l, n);
  endfunction

  // ==========================================================================
  // DMA writes
  // ==========================================================================
  // A DMA write becomes ready at its last W beat and takes effect before its
  // B response. Writes of one line take effect in the order they became
  // ready. The number returned orders the write among them.
  function int dma_write_ready(line_t l, line_data_t d, logic [63:0] mask);
    bhn_world   q[$];
    dma_merge_t m;
    worlds_of(l, q);
    m.data = d;
    m.mask = mask;
    dma_w[l].push_back(m);
    return dma_w[l].size() - 1;
  endfunction

  // At B the write has taken effect in every candidate
  function bit dma_write_done(line_t l, int k);
    bhn_world q   [$];
    bhn_world keep[$];
    worlds_of(l, q);
    expand(l, q);
    foreach (q[i]) if (q[i].applied > k) keep.push_back(q[i]);
    if (keep.size() == 0) return 1'b0;
    set_worlds(l, keep);
    return 1'b1;
  endfunction

  // A DMA write reaches memory before its B, so a candidate with pending
  // writes taken is a value memory may receive
  function bit dma_reachable(line_t l, line_data_t d);
    line_rec_t h[$];
    if (!held.exists(l)) return 1'b0;
    h = held[l];
    foreach (h[i]) begin
      line_data_t v;
      v = h[i].val;
      for (int k = h[i].applied; k < dma_count(l); k++) begin
        v = dma_apply(l, v, k);
        if (v === d) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A DMA read ordered after the first n writes of its line: one line value
  // held at some instant from t_from to t_to, with exactly those writes taken
  function bit dma_read_ok(line_t l, int n_lo, int n_hi, longint t_from, longint t_to,
                           input logic [255:0] beats[$], input int halves[$]);
    line_rec_t h[$];
    if (!held.exists(l)) return 1'b0;
    h = held[l];
    foreach (h[i]) begin
      if ((h[i].t_from > t_to) || ((h[i].t_to >= 0) && (h[i].t_to < t_from))) continue;
      for (int n = n_lo; n <= n_hi; n++) begin
        line_data_t v;
        bit         same;
        if (h[i].applied > n) continue;
        v = h[i].val;
        for (int k = h[i].applied; k < n; k++) v = dma_apply(l, v, k);
        same = 1'b1;
        foreach (beats[b]) if (beats[b] !== v[halves[b]*256+:256]) same = 1'b0;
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

  function void set_state(int core, line_t l, logic [1:0] st);
    bit [63:0] v;
    bit [63:0] o;
    v       = valid_mask.exists(l) ? valid_mask[l] : '0;
    o       = own_mask.exists(l) ? own_mask[l] : '0;
    v[core] = (st != CL_I);
    o[core] = (st == CL_E) || (st == CL_M);
    if (v == 0) begin
      valid_mask.delete(l);
      own_mask.delete(l);
    end else begin
      valid_mask[l] = v;
      own_mask[l]   = o;
    end
    note_sharers(l);

    // A speculatively owned copy may overlap a grant to another core when
    // the slice has already aborted its transaction, and the Abort is still
    // on its way. The conflict model then requires that transaction not to
    // commit, so such copies are left out here.
    for (int c = 0; c < cfg.num_cores; c++) begin
      if (v[c] && tx.spec_owned(c, l)) begin
        v[c] = 1'b0;
        o[c] = 1'b0;
      end
    end
    if ((o != 0) && ($countones(v) > 1))
      error($sformatf(
            "line %h: owner %h while valid in %h (core %0d went to %0d)", l, o, v, core, st));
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
      int c;
      int n;
      c = rr_core[rr_at];
      n = rr_owed[rr_at] - 1;
      rr_core.delete(rr_at);
      rr_owed.delete(rr_at);
      if (n > 0) begin
        rr_core.push_back(c);
        rr_owed.push_back(n);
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

  function void req_start(bhn_req r);
    bit [63:0] self;
    self           = 64'd1 << r.core;
    r.exp_holders  = (valid_mask.exists(r.line) ? valid_mask[r.line] : '0) & ~self;
    r.exp_owner    = (own_mask.exists(r.line) ? own_mask[r.line] : '0) & ~self;
    r.coarse       = coarse.exists(r.line);
    r.maybe_coarse = r.coarse;
    r.contended    = 1'b0;
    if (active.exists(r.line)) begin
      bhn_req others[$];
      others = active[r.line];
      if (others.size() > 0) r.contended = 1'b1;
      foreach (others[i]) others[i].contended = 1'b1;
    end
    active[r.line].push_back(r);

    // a read may be decided at any time from now on
    if ((r.op == `BHN_OP_READ_SHARED) || (r.op == `BHN_OP_READ_UNIQUE) ||
        (r.op == `BHN_OP_TX_READ_SH) || (r.op == `BHN_OP_TX_READ_UN)) begin
      named[r.line] = (named.exists(r.line) ? named[r.line] : '0) | self;
      note_sharers(r.line);
    end
  endfunction

  function void req_end(bhn_req r);
    bhn_req q[$];
    if (!active.exists(r.line)) return;
    q = active[r.line];
    foreach (q[i]) begin
      if (q[i] == r) begin
        q.delete(i);
        break;
      end
    end
    if (q.size() == 0) active.delete(r.line);
    else active[r.line] = q;
  endfunction

  function void snoop_seen(line_t l, int op, int htag);
    bhn_req q[$];
    if (htag >= 128) coarse.delete(l);
    if (!active.exists(l)) return;
    q = active[l];
    foreach (q[i]) begin
      if (htag >= 128) q[i].contended = 1'b1;
      else if (op == int'(`BHN_SNP_INV)) q[i].n_inv++;
      else if (op == int'(`BHN_SNP_FWD_SHARED)) q[i].n_fwd_shared++;
      else if (op == int'(`BHN_SNP_FWD_UNIQUE)) q[i].n_fwd_unique++;
    end
  endfunction

  // Track coarse mode of the pointer format. A core is named from the moment it
  // sends a read until its Evict or WriteBack completes or a snoop
  // invalidates it, so the named set is a superset of the directory's holders
  // in any decision order.
  bit [63:0] named[line_t];

  // A request that overlaps any moment of possible coarse mode may be decided
  // on a coarse entry, so it keeps the mark until it ends.
  function void note_sharers(line_t l);
    bit [63:0] n;
    n = (named.exists(l) ? named[l] : '0) | (valid_mask.exists(l) ? valid_mask[l] : '0);
    named[l] = n;
    if ((cfg.sharer_fmt == 0) && ($countones(n) >= 4)) begin
      coarse[l] = 1'b1;
      tx.coarse_seen[l] = 1'b1;
      if (active.exists(l)) begin
        bhn_req q[$];
        q = active[l];
        foreach (q[i]) q[i].maybe_coarse = 1'b1;
      end
    end
  endfunction

  function void unname(int core, line_t l);
    if (!named.exists(l)) return;
    named[l][core] = 1'b0;
    if (named[l] == 0) named.delete(l);
  endfunction

  function void note_single_owner(line_t l);
    coarse.delete(l);
  endfunction

  // Check a granted request against the directory decision table
  function void decide(bhn_req r, logic [1:0] grant);
    int    inv;
    string what;
    if (r.contended || r.raw || tx_line.exists(r.line)) return;
    what = $sformatf(
        "core %0d %s %h (holders %h owner %h)",
        r.core,
        op_name(
            r.op
        ),
        r.line,
        r.exp_holders,
        r.exp_owner
    );
    predicted++;
    inv = $countones(r.exp_holders);
    case (r.op)
      `BHN_OP_READ_SHARED: begin
        if (r.exp_owner != 0) begin
          if ((r.n_fwd_shared != 1) || (r.n_inv + r.n_fwd_unique != 0) || (grant != `BHN_CS_S))
            error($sformatf(
                  "%s: expected one SnpFwdShared and grant S, saw inv %0d fs %0d fu %0d grant %0d",
                  what,
                  r.n_inv,
                  r.n_fwd_shared,
                  r.n_fwd_unique,
                  grant
                  ));
        end else if (r.exp_holders != 0) begin
          if ((r.n_inv + r.n_fwd_shared + r.n_fwd_unique != 0) || (grant != `BHN_CS_S))
            error($sformatf(
                  "%s: expected grant S without snoops, saw inv %0d fs %0d fu %0d grant %0d",
                  what,
                  r.n_inv,
                  r.n_fwd_shared,
                  r.n_fwd_unique,
                  grant
                  ));
        end else if (!r.coarse) begin
          if ((r.n_inv + r.n_fwd_shared + r.n_fwd_unique != 0) || (grant != `BHN_CS_E))
            error($sformatf(
                  "%s: expected grant E without snoops, saw inv %0d fs %0d fu %0d grant %0d",
                  what,
                  r.n_inv,
                  r.n_fwd_shared,
                  r.n_fwd_unique,
                  grant
                  ));
        end
      end
      `BHN_OP_READ_UNIQUE, `BHN_OP_UPGRADE: begin
        if (r.exp_owner != 0) begin
          if ((r.op != `BHN_OP_READ_UNIQUE) || (r.n_fwd_unique != 1) ||
              (r.n_inv + r.n_fwd_shared != 0))
            error($sformatf(
                  "%s: expected one SnpFwdUnique, saw inv %0d fs %0d fu %0d",
                  what,
                  r.n_inv,
                  r.n_fwd_shared,
                  r.n_fwd_unique
                  ));
        end else if (r.coarse) begin
          if ((r.n_inv < inv) || (r.n_fwd_shared + r.n_fwd_unique != 0))
            error($sformatf(
                  "%s: expected at least %0d SnpInv, saw inv %0d fs %0d fu %0d",
                  what,
                  inv,
                  r.n_inv,
                  r.n_fwd_shared,
                  r.n_fwd_unique
                  ));
        end else begin
          if ((r.n_inv != inv) || (r.n_fwd_shared + r.n_fwd_unique != 0))
            error($sformatf(
                  "%s: expected %0d SnpInv, saw inv %0d fs %0d fu %0d",
                  what,
                  inv,
                  r.n_inv,
                  r.n_fwd_shared,
                  r.n_fwd_unique
                  ));
        end
      end
      default: ;
    endcase
  endfunction
  // ==========================================================================
  // Line updates by far atomics and DMA writes
  // ==========================================================================
  function logic [63:0] word_of(line_data_t d, int w);
    return d[w*64+:64];
  endfunction

  function line_data_t with_word(line_data_t d, int w, logic [63:0] v);
    line_data_t n;
    n           = d;
    n[w*64+:64] = v;
    return n;
  endfunction

  // Bytes whose strobe is set come from d, the others from base
  function line_data_t merge_bytes(line_data_t base, line_data_t d, logic [63:0] strb);
    line_data_t n;
    for (int k = 0; k < 64; k++) n[k*8+:8] = strb[k] ? d[k*8+:8] : base[k*8+:8];
    return n;
  endfunction

  // A value that memory may receive from now on
  function void note_version(line_t l, line_data_t d);
    history[l].push_back(d);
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
  function void atomic_ready(bhn_req r, bit read_err);
    int       w;
    bhn_world q[$];
    bhn_world n[$];
    w         = int'(r.addr[5:3]);
    r.uid     = next_uid++;
    r.exp_err = read_err;
    r.exp_base = gold(r.line);
    r.exp_old  = word_of(r.exp_base, w);
    r.exp_line = with_word(r.exp_base, w, atomic_value(r.aop, r.exp_old, r.operand, r.swap));
    if (!read_err && !no_check.exists(r.line)) begin
      worlds_of(r.line, q);
      expand(r.line, q);
      foreach (q[i]) begin
        bhn_world   x;
        logic [63:0] old;
        x          = q[i].copy();
        old        = word_of(x.val, w);
        x.olds[r.uid] = old;
        x.val      = with_word(x.val, w, atomic_value(r.aop, old, r.operand, r.swap));
        n.push_back(x);
      end
      set_worlds(r.line, n);
      r.exp_old  = worlds[r.line][0].olds[r.uid];
      r.exp_line = worlds[r.line][0].val;
      foreach (n[i]) r.exp_lines.push_back(n[i].val);
      atom_unwritten[r.line].push_back(r);
    end
    trace(r.line, $sformatf(
          "core %0d atomic op %0d word %0d: old %h new %h (%0d candidates)",
          r.core,
          r.aop,
          w,
          r.exp_old,
          word_of(
              r.exp_line, w
          ),
          n.size()
          ));
  endfunction

  // The old word returned by an atomic keeps the candidates that gave it
  function bit atomic_old_ok(bhn_req r, logic [63:0] seen);
    bhn_world q   [$];
    bhn_world keep[$];
    bit       known;
    if (!worlds.exists(r.line)) return seen === r.exp_old;
    q     = worlds[r.line];
    known = 1'b0;
    foreach (q[i]) begin
      bhn_world x;
      if (!q[i].olds.exists(r.uid)) begin
        keep.push_back(q[i]);
        continue;
      end
      known = 1'b1;
      if (q[i].olds[r.uid] !== seen) continue;
      x = q[i].copy();
      x.olds.delete(r.uid);
      keep.push_back(x);
    end
    if (!known) return seen === r.exp_old;
    if (keep.size() == 0) return 1'b0;
    set_worlds(r.line, keep);
    return 1'b1;
  endfunction

  // Atomics whose new line memory has not received yet
  bhn_req atom_unwritten[line_t][$];

  // Atomics of one line are served in the order REQ took them. A request
  // answered RetryAck was not taken and joins again when it is resent.
  bhn_req atom_order[line_t][$];

  function void atomic_taken(bhn_req r);
    atom_order[r.line].push_back(r);
  endfunction

  function void atomic_dropped(bhn_req r);
    bhn_req q[$];
    if (!atom_order.exists(r.line)) return;
    q = atom_order[r.line];
    foreach (q[i]) begin
      if (q[i] == r) begin
        q.delete(i);
        break;
      end
    end
    if (q.size() == 0) atom_order.delete(r.line);
    else atom_order[r.line] = q;
  endfunction

  // CompData of an atomic leaves the slice. An earlier atomic sent from a
  // live transaction may still be answered Comp FAIL, so only it may stay
  // ahead.
  function void atomic_served(bhn_req r);
    bhn_req q     [$];
    bit     found;
    found = 1'b0;
    if (atom_order.exists(r.line)) q = atom_order[r.line];
    foreach (q[i]) begin
      if (q[i] == r) begin
        found = 1'b1;
        break;
      end
      if (!q[i].tx_live)
        error($sformatf(
              "line %h: atomic of core %0d tag %0d served before the earlier atomic of core %0d tag %0d",
              r.line,
              r.core,
              r.tag,
              q[i].core,
              q[i].tag
              ));
    end
    if (!found)
      error($sformatf("atomic of core %0d tag %0d served, but REQ never took it", r.core, r.tag));
    atomic_dropped(r);
    if (!r.dbid_seen) begin
      error($sformatf("atomic of core %0d tag %0d: CompData before CompDBID", r.core, r.tag));
      return;
    end
  endfunction
endclass
