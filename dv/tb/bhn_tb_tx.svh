// ============================================================================
// bhn_tb_tx.svh : transaction records and conflict reference model
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

typedef class bhn_sb;

// Core view of its transaction
typedef enum int {
  TXS_IDLE,
  TXS_BEGIN,
  TXS_LIVE,
  TXS_COMMIT,
  TXS_DEAD
} tx_state_e;

typedef enum int {
  TXO_RUNNING,
  TXO_COMMITTED,
  TXO_ABORTED,
  TXO_SELF,
  TXO_REMOTE,
  TXO_NOTSUP
} tx_outcome_e;

// ============================================================================
// One transaction of one core
// ============================================================================
class bhn_tx_rec;
  int                 core;
  bit          [31:0] ts;
  int                 epoch;
  longint             t_begin       = -1;
  longint             t_commit      = -1;
  longint             t_abort       = -1;
  longint             t_end         = -1;
  tx_outcome_e        outcome       = TXO_RUNNING;
  logic        [ 3:0] cause;
  int                 begin_status  = -1;
  int                 commit_status = -1;
  bit                 split;

  // slice Abort of this epoch, and the core Abort sent for it
  bit                 slice_abort;
  logic        [ 3:0] slice_cause;
  bit                 core_abort;
  bit                 doomed;
  string              doomed_why;
  bit                 policy_older;
endclass

typedef struct {
  longint     t;
  logic [3:0] cause;
  int         epoch;
} abort_ent_t;

// Transaction context of one core agent
class bhn_tx_ctx;
  tx_state_e state                      = TXS_IDLE;
  int        epoch;
  int        next_epoch;
  bhn_tx_rec rec;
  bit        read_set         [line_t];
  bit        write_set        [line_t];
  bit        written          [line_t];
  bit        touched          [line_t];
  int        here_owed;
  int        out;
  longint    remote_at                  = -1;
  bit        remote_fail;
  longint    remote_abort_t             = -1;
  bit        need_slice_abort;
  bit        skip;
endclass

// Access of one core to one line, for explaining aborts
class bhn_tx_iv;
  int        core;
  bit        is_tx;
  bit        write;
  longint    t0;
  longint    t1     = -1;
  bhn_tx_rec rec;
endclass

// A transactional request and the live holders its line had when it left
class bhn_tx_dec;
  bhn_tx_rec req;
  line_t     line;
  bit        is_reg;
  longint    t0;
  longint    t1                = -1;
  bit        granted;
  bit        contended;
  longint    policy_since;
  bit        older_wins;
  bhn_tx_rec holders      [$];
endclass

// Two transactions, or a transaction and a plain access (b null), that met
// on a line while both were live: the slice must not commit both
typedef struct {
  bhn_tx_rec a;
  bhn_tx_rec b;
  line_t     line;
  longint    t;
} tx_pair_t;

// ============================================================================
// Conflict reference model
// ============================================================================
class bhn_tx_model;
  bhn_sb     sb;
  bhn_cfg    cfg;
  longint    now;

  // live sets: per core, line to write flag
  bit        set_write[int]             [line_t];
  bhn_tx_rec cur[int];
  bit        commit_sent[int];
  bhn_tx_rec recs              [     $];

  bhn_tx_iv  iv                [line_t] [     $];
  bhn_tx_dec decs              [     $];
  bit        coarse_seen       [line_t];
  longint    set_time          [line_t] [     $];
  int        set_core          [line_t] [     $];
  int        policy_errors;
  int        decisions_checked;
  tx_pair_t  conflicts         [     $];

  // policy as last written, and the cycle of the write
  bit        older_wins;
  longint    policy_since;

  // counters the model expects
  int        exp_conflict;
  int        exp_capacity;
  int        exp_other;
  int        exp_dma;
  int        unexplained;
  int        explained;
  int        older_losses;
  int        older_checked;
  int        notsup;
  int        notsup_req;
  int        commits;
  int        aborts_rcvd;
  int        splits;

  // Evictions, Evicts and transactional misses of each core, which a
  // CAPACITY abort needs near its transaction. The slack covers an Evict
  // sent just before TxBegin and an eviction snoop queued behind the Abort.
  localparam longint CAPACITY_SLACK = 2000;
  longint evidence[int] [$];
  longint evictions[int][$];

  function new(bhn_sb sb, bhn_cfg cfg);
    this.sb  = sb;
    this.cfg = cfg;
  endfunction

  function void reset();
    set_write.delete();
    cur.delete();
    commit_sent.delete();
    recs.delete();
    iv.delete();
    conflicts.delete();
    evidence.delete();
    evictions.delete();
    decs.delete();
    coarse_seen.delete();
    set_time.delete();
    set_core.delete();
    older_wins   = 1'b0;
    policy_since = 0;
  endfunction

  function void clear_counts();
    exp_conflict  = 0;
    exp_capacity  = 0;
    exp_other     = 0;
    exp_dma       = 0;
    unexplained   = 0;
    explained     = 0;
    older_losses  = 0;
    older_checked = 0;
    notsup        = 0;
    notsup_req    = 0;
    commits       = 0;
    aborts_rcvd   = 0;
    splits        = 0;
  endfunction

  function void policy(bit v);
    older_wins   = v;
    policy_since = now;
  endfunction

  // ==========================================================================
  // Hooks from the core agents
  // ==========================================================================
  function void begin_tx(bhn_tx_rec r);
    cur[r.core] = r;
    set_write[r.core].delete();
    commit_sent[r.core] = 1'b0;
    r.policy_older = older_wins;
    recs.push_back(r);
  endfunction

  function void commit_tx(int core);
    commit_sent[core] = 1'b1;
  endfunction

  // Misses only explain the CAPACITY abort of the requester itself
  function void note_evidence(int core, bit eviction);
    evidence[core].push_back(now);
    if (eviction) evictions[core].push_back(now);
  endfunction

  function bhn_tx_iv open_iv(int core, line_t l, bit is_tx, bit write, bhn_tx_rec r);
    bhn_tx_iv v;
    v       = new;
    v.core  = core;
    v.is_tx = is_tx;
    v.write = write;
    v.t0    = now;
    v.rec   = r;
    iv[l].push_back(v);
    return v;
  endfunction

  function bit live_uncommitted(int core);
    return cur.exists(core) && (cur[core] != null) && (cur[core].outcome == TXO_RUNNING) &&
        !commit_sent[core];
  endfunction

  // A grant that places line l with class write at core c: every other live
  // transaction holding l in a set it conflicts with must not commit too
  // Lines written or registered for writing stay with their core until every
  // slice has answered its Commit, so they count while the Commit is out too
  function bit spec_owned(int core, line_t l);
    return set_write.exists(core) && set_write[core].exists(l) && set_write[core][l] &&
        cur.exists(core) && (cur[core] != null) && (cur[core].outcome == TXO_RUNNING);
  endfunction

  function void grant(int core, line_t l, bit write, bit is_tx);
    foreach (set_write[a]) begin
      tx_pair_t p;
      if ((a == core) || !set_write[a].exists(l)) continue;
      if (!live_uncommitted(a) && !spec_owned(a, l)) continue;
      if (!write && !set_write[a][l]) continue;
      p.a    = cur[a];
      p.b    = is_tx ? cur[core] : null;
      p.line = l;
      p.t    = now;
      conflicts.push_back(p);
    end
  endfunction

  function void add_set(int core, line_t l, bit write);
    set_time[l].push_back(now);
    set_core[l].push_back(core);
    if (set_write[core].exists(l) && set_write[core][l]) return;
    set_write[core][l] = write;
  endfunction

  // ==========================================================================
  // Decisions of single requests
  // ==========================================================================
  function bhn_tx_dec dec_open(int core, line_t l, bit write, bit is_reg, bhn_tx_rec r);
    bhn_tx_dec d;
    d        = new;
    d.req    = r;
    d.line   = l;
    d.is_reg = is_reg;
    d.t0     = now;
    foreach (set_write[a]) begin
      if ((a == core) || !set_write[a].exists(l) || !live_uncommitted(a)) continue;
      if (!write && !set_write[a][l]) continue;
      d.holders.push_back(cur[a]);
    end
    decs.push_back(d);
    return d;
  endfunction

  function void dec_close(bhn_tx_dec d, bit granted, bit contended);
    if ((d == null) || (d.t1 >= 0)) return;
    d.t1           = now;
    d.granted      = granted;
    d.contended    = contended;
    d.policy_since = policy_since;
    d.older_wins   = older_wins;
  endfunction

  // Another core registered the line while the request was on its way
  function bit dec_new_sets(bhn_tx_dec d);
    longint times[$];
    int     who  [$];
    if (!set_time.exists(d.line)) return 1'b0;
    times = set_time[d.line];
    who   = set_core[d.line];
    foreach (times[k])
    if ((who[k] != d.req.core) && (times[k] > d.t0) && (times[k] <= d.t1)) return 1'b1;
    return 1'b0;
  endfunction

  // No access of a core other than keep_core (and the transactional ones of
  // tx_core) touches any line in the window, so no third party aborted anyone
  function bit quiet(int keep_core, int tx_core, longint from, longint to, line_t only_line,
                     bit one_line, longint registered_before);
    foreach (iv[l]) begin
      bhn_tx_iv q[$];
      q = iv[l];
      foreach (q[k]) begin
        if (q[k].core == keep_core) continue;
        if ((q[k].t0 > to) || ((q[k].t1 >= 0) && (q[k].t1 < from))) continue;
        if ((q[k].core == tx_core) && q[k].is_tx) continue;
        if (one_line && (l == only_line) && q[k].is_tx && (q[k].t0 < registered_before)) continue;
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Section 9.2 applied to requests that met exactly the holders seen at
  // issue, under one policy for the life of the requester
  function void dec_checks();
    foreach (decs[i]) begin
      bhn_tx_dec d;
      bhn_tx_rec b;
      d = decs[i];
      b = d.req;
      if ((d.t1 < 0) || d.contended || (d.policy_since >= b.t_begin) || dec_new_sets(d)) continue;

      // a granted request beat every holder still live at its lookup, which
      // under older-wins must all be younger
      if (d.granted && d.older_wins) begin
        foreach (d.holders[h]) begin
          bhn_tx_rec a;
          bit        evicted;
          a = d.holders[h];
          if ((a.t_commit >= 0) && (a.t_commit <= d.t1)) continue;
          if (a.core_abort && (a.t_abort >= 0) && (a.t_abort <= d.t1)) continue;
          evicted = 1'b0;
          if (evictions.exists(a.core)) begin
            longint times[$];
            times = evictions[a.core];
            foreach (times[k])
            if ((times[k] >= a.t_begin - CAPACITY_SLACK) && (times[k] <= d.t1)) evicted = 1'b1;
          end
          if (evicted || !quiet(a.core, b.core, a.t_begin, d.t1, d.line, 1'b0, 0)) continue;
          decisions_checked++;
          if (tx_older(a.ts, a.core, b.ts, b.core)) begin
            policy_errors++;
            sb.error($sformatf(
                     "older-wins: core %0d (ts %h) was granted line %h @%0d over the older live holder core %0d (ts %h)",
                     b.core,
                     b.ts,
                     d.line,
                     d.t1,
                     a.core,
                     a.ts
                     ));
          end
        end
      end

      // requester-wins: a transactional data read never loses to the holders
      if (!d.older_wins && !d.is_reg && (d.holders.size() > 0)) begin
        if (d.granted) decisions_checked++;
        else if (b.slice_abort && (b.slice_cause == `BHN_CAUSE_CONFLICT) &&
                 !(b.core_abort && (b.t_abort <= d.t1)) &&
                 quiet(
                b.core, -1, b.t_begin, d.t1, d.line, 1'b1, d.t0
            )) begin
          decisions_checked++;
          policy_errors++;
          sb.error($sformatf(
                   "requester-wins: core %0d (ts %h) lost its data read of %h @%0d with no other access in its transaction",
                   b.core,
                   b.ts,
                   d.line,
                   d.t1
                   ));
        end
      end
    end
  endfunction

  function bit in_set(int core, line_t l);
    return set_write.exists(core) && set_write[core].exists(l);
  endfunction

  function void end_tx(bhn_tx_rec r);
    foreach (iv[l, k]) if ((iv[l][k].rec == r) && (iv[l][k].t1 < 0)) iv[l][k].t1 = now;
    if (cur.exists(r.core) && (cur[r.core] == r)) begin
      cur.delete(r.core);
      set_write[r.core].delete();
    end
    if (r.outcome == TXO_COMMITTED) commits++;
    if (r.split) splits++;
  endfunction

  // ==========================================================================
  // Abort received by a core
  // ==========================================================================
  function void slice_abort(bhn_tx_rec r, logic [3:0] cause, ref line_t touched[$]);
    aborts_rcvd++;
    case (cause)
      `BHN_CAUSE_CONFLICT: exp_conflict++;
      `BHN_CAUSE_CAPACITY: exp_capacity++;
      `BHN_CAUSE_DMA: begin
        exp_other++;
        exp_dma++;
      end
      default:             exp_other++;
    endcase
    if (cause == `BHN_CAUSE_CONFLICT) begin
      if (explain(r)) explained++;
      else begin
        unexplained++;
        sb.note(
            $sformatf(
            "core %0d epoch %0d: CONFLICT abort with no true conflict in the model", r.core, r.epoch
            ));
      end
      check_older(r, touched);
    end
  endfunction

  // A true conflict: a line of this transaction was also accessed by another
  // core in the same time, and one of the two accesses writes
  function bit explain(bhn_tx_rec r);
    foreach (iv[l]) begin
      bhn_tx_iv q[$];
      q = iv[l];
      foreach (q[i]) begin
        if ((q[i].rec != r) || !q[i].is_tx) continue;
        foreach (q[k]) begin
          if (q[k].core == r.core) continue;
          if (!(q[i].write || q[k].write)) continue;
          if ((q[k].t1 >= 0) && (q[k].t1 < q[i].t0)) continue;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Under older-wins a transaction loses a conflict only to an older live
  // transaction or to a plain access. Checked when the policy was older-wins
  // for the whole life of the transaction.
  function void check_older(bhn_tx_rec r, ref line_t touched[$]);
    bit plain_seen;
    bit held       [line_t];
    if (!older_wins || (policy_since >= r.t_begin)) return;
    older_checked++;
    foreach (recs[i]) begin
      bhn_tx_rec o;
      o = recs[i];
      if ((o == r) || (o.core == r.core) || (o.t_begin < 0) || (o.outcome == TXO_NOTSUP)) continue;
      if ((o.t_end >= 0) && (o.t_end < r.t_begin)) continue;
      if (tx_older(o.ts, o.core, r.ts, r.core)) return;
    end
    // Plain accesses always win, also against a holder that only overflow
    // counts as a reader, so one on a line the core held clears the loss.
    // A coarse group bit names cores that never held the line, so any line
    // that has been coarse counts too.
    plain_seen = 1'b0;
    foreach (touched[i]) held[touched[i]] = 1'b1;
    foreach (iv[l, k])
    if ((held.exists(
            l
        ) || coarse_seen.exists(
            l
        )) && !iv[l][k].is_tx && (iv[l][k].core != r.core) &&
            ((iv[l][k].t1 < 0) || (iv[l][k].t1 >= r.t_begin)))
      plain_seen = 1'b1;
    if (plain_seen) return;
    older_losses++;
    sb.error($sformatf(
             "older-wins: core %0d ts %h epoch %0d aborted by CONFLICT with no older transaction live",
             r.core,
             r.ts,
             r.epoch
             ));
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  function void final_checks(int cnt_conflict, int cnt_capacity, int cnt_other, int cnt_false,
                             bit have_counters);
    int other;
    other = exp_other;
    foreach (conflicts[i]) begin
      tx_pair_t p;
      bit       a_ok;
      p    = conflicts[i];
      a_ok = (p.a.commit_status == int'(`BHN_ST_OK));

      // the later grant shows that the holder lost, whatever became of the
      // requester
      if (a_ok)
        sb.error($sformatf(
                 "line %h @%0d: core %0d (ts %h) committed, although %s was granted the line in conflict while it was live",
                 p.line,
                 p.t,
                 p.a.core,
                 p.a.ts,
                 (p.b == null) ? "a plain access" : $sformatf(
                     "core %0d (ts %h)", p.b.core, p.b.ts
                 )
                 ));
    end
    foreach (recs[i]) begin
      bhn_tx_rec r;
      r = recs[i];
      if (r.outcome == TXO_RUNNING)
        sb.error($sformatf("core %0d transaction ts %h never ended", r.core, r.ts));
      if (r.doomed && (r.commit_status == int'(`BHN_ST_OK)))
        sb.error($sformatf("core %0d ts %h committed after %s", r.core, r.ts, r.doomed_why));
      if (r.slice_abort && (r.slice_cause == `BHN_CAUSE_CAPACITY)) begin
        bit seen;
        seen = 1'b0;
        if (evidence.exists(r.core)) begin
          longint times[$];
          times = evidence[r.core];
          foreach (times[k])
          if ((times[k] >= r.t_begin - CAPACITY_SLACK) && (times[k] <= r.t_end + CAPACITY_SLACK))
            seen = 1'b1;
        end
        if (!seen)
          sb.error(
              $sformatf(
              "core %0d ts %h aborted CAPACITY with no eviction snoop, Evict or miss", r.core, r.ts
              ));
      end
      if (r.core_abort && !r.slice_abort) other++;
    end
    dec_checks();
    if (notsup > 0)
      sb.error($sformatf("%0d TxBegin answered NOTSUP: transactions are not built", notsup));
    if (notsup_req > 0)
      sb.error($sformatf("%0d transactional requests answered NOTSUP: not built", notsup_req));
    if (!have_counters) return;
    if (cnt_conflict != exp_conflict)
      sb.error($sformatf(
               "CNT_ABORT_CONFLICT %0d, the cores received %0d", cnt_conflict, exp_conflict));
    if (cnt_capacity != exp_capacity)
      sb.error($sformatf(
               "CNT_ABORT_CAPACITY %0d, the cores received %0d", cnt_capacity, exp_capacity));
    if (cnt_other != other)
      sb.error($sformatf("CNT_ABORT_OTHER %0d, the model expects %0d", cnt_other, other));
    // A DMA write under overflow aborts with cause DMA, and such an abort
    // counts as false too
    if ((cnt_false < unexplained) || (cnt_false > cnt_conflict + cnt_capacity + exp_dma))
      sb.error($sformatf(
               "CNT_FALSE_CONFLICT %0d outside [%0d, %0d]: %0d CONFLICT aborts had no true conflict",
               cnt_false,
               unexplained,
               cnt_conflict + cnt_capacity + exp_dma,
               unexplained
               ));
  endfunction
endclass
