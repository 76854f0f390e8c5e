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

  // the core was, or may have been, a holder of some line while live
  bit                 held_any;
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
// on a line while both were live. The slice must not commit both.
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

  // live sets, by core and line, with the write flag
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

  // Holders the directory may name, for CONFLICT aborts with no true
  // conflict. A core named on a line only through its own plain ReadUnique
  // sent while no holder named it (write_only) becomes the single owner with
  // no reader bit, until a read of the line may set overflow again.
  bit [63:0] write_only        [line_t];
  bit [15:0] groups_named      [line_t];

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
    write_only.delete();
    groups_named.delete();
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

  function void policy(bit older);
    older_wins   = older;
    policy_since = now;
  endfunction

  // ==========================================================================
  // Hooks from the core agents
  // ==========================================================================
  function void begin_tx(bhn_tx_rec record);
    cur[record.core] = record;
    set_write[record.core].delete();
    commit_sent[record.core] = 1'b0;
    recs.push_back(record);
    foreach (sb.named[line]) note_holders(line);
    foreach (groups_named[line]) if (!sb.named.exists(line)) note_holders(line);
  endfunction

  // ==========================================================================
  // Holders of a line
  // ==========================================================================
  // A coarse group covers 4 cores in the large build and one core in the
  // proof build
  function int group_of(int core);
    return (cfg.num_cores >= 64) ? core / (cfg.num_cores / 16) : core;
  endfunction

  // A coarse entry may name the core through its group bit
  function bit group_names(line_t line, int core);
    return (cfg.sharer_fmt == 0) && coarse_seen.exists(line) && groups_named.exists(line) &&
           groups_named[line][group_of(core)];
  endfunction

  // Called before a request adds its core to the named set
  function void req_named(int core, line_t line, logic [4:0] op);
    bit [63:0] named;
    named = sb.named.exists(line) ? sb.named[line] : '0;
    if ((op == `BHN_OP_READ_SHARED) || (op == `BHN_OP_TX_READ_SH) ||
        (op == `BHN_OP_TX_REG_READ)) begin
      write_only.delete(line);
      return;
    end
    if (op != `BHN_OP_READ_UNIQUE) return;
    if (!named[core] && !group_names(line, core)) begin
      if (!write_only.exists(line)) write_only[line] = '0;
      write_only[line][core] = 1'b1;
    end
  endfunction

  function void unnamed(int core, line_t line);
    if (!write_only.exists(line)) return;
    write_only[line][core] = 1'b0;
    if (write_only[line] == 0) write_only.delete(line);
  endfunction

  // Every live core that the entry of the line may name is marked. Group
  // bits are never cleared here, because a coarse entry keeps the group bit
  // of a core that has left.
  function void note_holders(line_t line);
    bit [63:0] named;
    named = sb.named.exists(line) ? sb.named[line] : '0;
    if (write_only.exists(line)) named &= ~write_only[line];
    for (int c = 0; c < cfg.num_cores; c++) begin
      if (!named[c]) continue;
      if (!groups_named.exists(line)) groups_named[line] = '0;
      groups_named[line][group_of(c)] = 1'b1;
    end
    foreach (cur[c]) begin
      if ((cur[c] == null) || (cur[c].outcome != TXO_RUNNING)) continue;
      if (named[c] || group_names(line, c)) cur[c].held_any = 1'b1;
    end
  endfunction

  function void commit_tx(int core);
    commit_sent[core] = 1'b1;
  endfunction

  // Misses only explain the CAPACITY abort of the requester itself
  function void note_evidence(int core, bit eviction);
    evidence[core].push_back(now);
    if (eviction) evictions[core].push_back(now);
  endfunction

  function bhn_tx_iv open_iv(int core, line_t line, bit is_tx, bit write, bhn_tx_rec record);
    bhn_tx_iv interval;
    interval       = new;
    interval.core  = core;
    interval.is_tx = is_tx;
    interval.write = write;
    interval.t0    = now;
    interval.rec   = record;
    iv[line].push_back(interval);
    return interval;
  endfunction

  function bit live_uncommitted(int core);
    return cur.exists(core) && (cur[core] != null) && (cur[core].outcome == TXO_RUNNING) &&
        !commit_sent[core];
  endfunction

  // Lines written or registered for writing stay with their core until every
  // slice has answered its Commit, so they count while the Commit is out too
  function bit spec_owned(int core, line_t line);
    return set_write.exists(core) && set_write[core].exists(line) && set_write[core][line] &&
        cur.exists(core) && (cur[core] != null) && (cur[core].outcome == TXO_RUNNING);
  endfunction

  // After a grant of line l to a core, no other live transaction that holds
  // l in a conflicting set may commit too
  function void grant(int core, line_t line, bit write, bit is_tx);
    foreach (set_write[holder]) begin
      tx_pair_t pair;
      if ((holder == core) || !set_write[holder].exists(line)) continue;
      if (!live_uncommitted(holder) && !spec_owned(holder, line)) continue;
      if (!write && !set_write[holder][line]) continue;
      pair.a    = cur[holder];
      pair.b    = is_tx ? cur[core] : null;
      pair.line = line;
      pair.t    = now;
      conflicts.push_back(pair);
    end
  endfunction

  function void add_set(int core, line_t line, bit write);
    set_time[line].push_back(now);
    set_core[line].push_back(core);
    if (set_write[core].exists(line) && set_write[core][line]) return;
    set_write[core][line] = write;
  endfunction

  // ==========================================================================
  // Decisions of single requests
  // ==========================================================================
  function bhn_tx_dec dec_open(int core, line_t line, bit write, bit is_reg, bhn_tx_rec record);
    bhn_tx_dec decision;
    decision        = new;
    decision.req    = record;
    decision.line   = line;
    decision.is_reg = is_reg;
    decision.t0     = now;
    foreach (set_write[holder]) begin
      if ((holder == core) || !set_write[holder].exists(line) || !live_uncommitted(holder))
        continue;
      if (!write && !set_write[holder][line]) continue;
      decision.holders.push_back(cur[holder]);
    end
    decs.push_back(decision);
    return decision;
  endfunction

  function void dec_close(bhn_tx_dec decision, bit granted, bit contended);
    if ((decision == null) || (decision.t1 >= 0)) return;
    decision.t1           = now;
    decision.granted      = granted;
    decision.contended    = contended;
    decision.policy_since = policy_since;
    decision.older_wins   = older_wins;
  endfunction

  // Another core registered the line while the request was on its way
  function bit dec_new_sets(bhn_tx_dec decision);
    longint times[$];
    int     who  [$];
    if (!set_time.exists(decision.line)) return 1'b0;
    times = set_time[decision.line];
    who   = set_core[decision.line];
    foreach (times[k])
      if ((who[k] != decision.req.core) && (times[k] > decision.t0) && (times[k] <= decision.t1))
        return 1'b1;
    return 1'b0;
  endfunction

  // No access of a core other than keep_core (and the transactional ones of
  // tx_core) touches any line in the window, so no third party aborted anyone
  function bit quiet(int keep_core, int tx_core, longint from, longint to, line_t only_line,
                     bit one_line, longint registered_before);
    foreach (iv[l]) begin
      bhn_tx_iv accesses[$];
      accesses = iv[l];
      foreach (accesses[k]) begin
        if (accesses[k].core == keep_core) continue;
        if ((accesses[k].t0 > to) || ((accesses[k].t1 >= 0) && (accesses[k].t1 < from))) continue;
        if ((accesses[k].core == tx_core) && accesses[k].is_tx) continue;
        if (one_line && (l == only_line) && accesses[k].is_tx &&
            (accesses[k].t0 < registered_before))
          continue;
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Conflict policy of Bayburt-HN Interface Specification, section 9.2,
  // checked on requests that met exactly the holders seen at issue, under one
  // policy for the life of the requester
  function void dec_checks();
    foreach (decs[i]) begin
      bhn_tx_dec decision;
      bhn_tx_rec requester;
      decision  = decs[i];
      requester = decision.req;
      if ((decision.t1 < 0) || decision.contended || (decision.policy_since >= requester.t_begin) ||
          dec_new_sets(decision))
        continue;

      // a granted request beat every holder still live at its lookup, which
      // under older-wins must all be younger
      if (decision.granted && decision.older_wins) begin
        foreach (decision.holders[h]) begin
          bhn_tx_rec holder;
          bit        evicted;
          holder = decision.holders[h];
          if ((holder.t_commit >= 0) && (holder.t_commit <= decision.t1)) continue;
          if (holder.core_abort && (holder.t_abort >= 0) && (holder.t_abort <= decision.t1))
            continue;
          evicted = 1'b0;
          if (evictions.exists(holder.core)) begin
            longint times[$];
            times = evictions[holder.core];
            foreach (times[k])
              if ((times[k] >= holder.t_begin - CAPACITY_SLACK) && (times[k] <= decision.t1))
                evicted = 1'b1;
          end
          if (evicted ||
              !quiet(holder.core, requester.core, holder.t_begin, decision.t1, decision.line, 1'b0,
                     0))
            continue;
          decisions_checked++;
          if (tx_older(holder.ts, holder.core, requester.ts, requester.core)) begin
            policy_errors++;
            sb.error($sformatf(
                "older-wins: core %0d (ts %h) was granted line %h @%0d over the older live holder core %0d (ts %h)",
                requester.core, requester.ts, decision.line, decision.t1, holder.core, holder.ts));
          end
        end
      end

      // under requester-wins a transactional data read never loses to the holders
      if (!decision.older_wins && !decision.is_reg && (decision.holders.size() > 0)) begin
        if (decision.granted) decisions_checked++;
        else if (requester.slice_abort && (requester.slice_cause == `BHN_CAUSE_CONFLICT) &&
                 !(requester.core_abort && (requester.t_abort <= decision.t1)) &&
                 quiet(requester.core, -1, requester.t_begin, decision.t1, decision.line, 1'b1,
                       decision.t0)) begin
          decisions_checked++;
          policy_errors++;
          sb.error($sformatf(
              "requester-wins: core %0d (ts %h) lost its data read of %h @%0d with no other access in its transaction",
              requester.core, requester.ts, decision.line, decision.t1));
        end
      end
    end
  endfunction

  function bit in_set(int core, line_t line);
    return set_write.exists(core) && set_write[core].exists(line);
  endfunction

  function void end_tx(bhn_tx_rec record);
    foreach (iv[l, k]) if ((iv[l][k].rec == record) && (iv[l][k].t1 < 0)) iv[l][k].t1 = now;
    if (cur.exists(record.core) && (cur[record.core] == record)) begin
      cur.delete(record.core);
      set_write[record.core].delete();
    end
    if (record.outcome == TXO_COMMITTED) commits++;
    if (record.split) splits++;
  endfunction

  // ==========================================================================
  // Abort received by a core
  // ==========================================================================
  function void slice_abort(bhn_tx_rec record, logic [3:0] cause, ref line_t touched[$]);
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
      if (explain(record)) explained++;
      else begin
        unexplained++;
        sb.note($sformatf("core %0d epoch %0d: CONFLICT abort with no true conflict in the model",
                          record.core, record.epoch));

        // Overflow or a group bit can only abort a holder
        if (!record.held_any)
          sb.error($sformatf(
              "core %0d ts %h epoch %0d: CONFLICT abort with no true conflict, and the core held no line that the directory could count as read",
              record.core, record.ts, record.epoch));
      end
      check_older(record, touched);
    end
  endfunction

  // A true conflict is a line of this transaction that another core also
  // accessed in the same time, with a write on either side
  function bit explain(bhn_tx_rec record);
    foreach (iv[l]) begin
      bhn_tx_iv accesses[$];
      accesses = iv[l];
      foreach (accesses[i]) begin
        if ((accesses[i].rec != record) || !accesses[i].is_tx) continue;
        foreach (accesses[k]) begin
          if (accesses[k].core == record.core) continue;
          if (!(accesses[i].write || accesses[k].write)) continue;
          if ((accesses[k].t1 >= 0) && (accesses[k].t1 < accesses[i].t0)) continue;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Under older-wins a transaction loses a conflict only to an older live
  // transaction or to a plain access. Checked when the policy was older-wins
  // for the whole life of the transaction.
  function void check_older(bhn_tx_rec record, ref line_t touched[$]);
    bit plain_seen;
    bit held       [line_t];
    if (!older_wins || (policy_since >= record.t_begin)) return;
    older_checked++;
    foreach (recs[i]) begin
      bhn_tx_rec other;
      other = recs[i];
      if ((other == record) || (other.core == record.core) || (other.t_begin < 0) ||
          (other.outcome == TXO_NOTSUP))
        continue;
      if ((other.t_end >= 0) && (other.t_end < record.t_begin)) continue;
      if (tx_older(other.ts, other.core, record.ts, record.core)) return;
    end

    // Plain accesses always win, also against a holder that only overflow
    // counts as a reader, so one on a line the core held clears the loss.
    // A coarse group bit names cores that never held the line, so any line
    // that has been coarse counts too.
    plain_seen = 1'b0;
    foreach (touched[i]) held[touched[i]] = 1'b1;
    foreach (iv[l, k])
      if ((held.exists(l) || coarse_seen.exists(l)) && !iv[l][k].is_tx &&
          (iv[l][k].core != record.core) && ((iv[l][k].t1 < 0) || (iv[l][k].t1 >= record.t_begin)))
        plain_seen = 1'b1;
    if (plain_seen) return;
    older_losses++;
    sb.error($sformatf(
        "older-wins: core %0d ts %h epoch %0d aborted by CONFLICT with no older transaction live",
        record.core, record.ts, record.epoch));
  endfunction

  // ==========================================================================
  // End of test
  // ==========================================================================
  function void final_checks(int cnt_conflict, int cnt_capacity, int cnt_other, int cnt_false,
                             bit have_counters);
    int other;
    other = exp_other;
    foreach (conflicts[i]) begin
      tx_pair_t pair;
      bit       a_ok;
      pair = conflicts[i];
      a_ok = (pair.a.commit_status == int'(`BHN_ST_OK));

      // the later grant shows that the holder lost, whatever became of the
      // requester
      if (a_ok)
        sb.error($sformatf(
            "line %h @%0d: core %0d (ts %h) committed, although %s was granted the line in conflict while it was live",
            pair.line, pair.t, pair.a.core, pair.a.ts,
            (pair.b == null) ? "a plain access" :
                               $sformatf("core %0d (ts %h)", pair.b.core, pair.b.ts)));
    end
    foreach (recs[i]) begin
      bhn_tx_rec record;
      record = recs[i];
      if (record.outcome == TXO_RUNNING)
        sb.error($sformatf("core %0d transaction ts %h never ended", record.core, record.ts));
      if (record.doomed && (record.commit_status == int'(`BHN_ST_OK)))
        sb.error($sformatf("core %0d ts %h committed after %s", record.core, record.ts,
                           record.doomed_why));
      if (record.slice_abort && (record.slice_cause == `BHN_CAUSE_CAPACITY)) begin
        bit seen;
        seen = 1'b0;
        if (evidence.exists(record.core)) begin
          longint times[$];
          times = evidence[record.core];
          foreach (times[k])
            if ((times[k] >= record.t_begin - CAPACITY_SLACK) &&
                (times[k] <= record.t_end + CAPACITY_SLACK))
              seen = 1'b1;
        end
        if (!seen)
          sb.error($sformatf("core %0d ts %h aborted CAPACITY with no eviction snoop, Evict or miss",
                             record.core, record.ts));
      end
      if (record.core_abort && !record.slice_abort) other++;
    end
    dec_checks();

    // counters against the model
    if (notsup > 0)
      sb.error($sformatf("%0d TxBegin answered NOTSUP: transactions are not built", notsup));
    if (notsup_req > 0)
      sb.error($sformatf("%0d transactional requests answered NOTSUP: not built", notsup_req));
    if (!have_counters) return;
    if (cnt_conflict != exp_conflict)
      sb.error($sformatf("CNT_ABORT_CONFLICT %0d, the cores received %0d", cnt_conflict,
                         exp_conflict));
    if (cnt_capacity != exp_capacity)
      sb.error($sformatf("CNT_ABORT_CAPACITY %0d, the cores received %0d", cnt_capacity,
                         exp_capacity));
    if (cnt_other != other)
      sb.error($sformatf("CNT_ABORT_OTHER %0d, the model expects %0d", cnt_other, other));

    // A DMA write under overflow aborts with cause DMA, and such an abort
    // counts as false too.
    if ((cnt_false < unexplained) || (cnt_false > cnt_conflict + cnt_capacity + exp_dma))
      sb.error($sformatf(
          "CNT_FALSE_CONFLICT %0d outside [%0d, %0d]: %0d CONFLICT aborts had no true conflict",
          cnt_false, unexplained, cnt_conflict + cnt_capacity + exp_dma, unexplained));
  endfunction
endclass
