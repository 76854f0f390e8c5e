// ============================================================================
// bhn_tb_core.svh : core agent with a private cache
// ============================================================================

// Lint follows class members only inside their own class, so members
// set or read through handles are reported as unused or undriven, and so are
// the flit fields a function leaves alone. Constructor arguments take the
// names of the members they set. Class files are named for the testbench.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off DECLFILENAME */

typedef class bhn_mesh;

// A far atomic ignores kind. With cas_hit the compare value is the golden
// word when the request leaves, and offset makes the address misaligned.
typedef struct {
  op_kind_e  kind;
  line_t     line;
  bit [31:0] ts;
  bit        auto_ts;
  bit        data_read;
  bit        atomic;
  bit [2:0]  aop;
  bit [2:0]  word;
  bit [2:0]  offset;
  bit [63:0] operand;
  bit [63:0] swap;
  bit        cas_hit;
} core_op_t;

typedef struct {
  snp_flit_t f;
  longint    t;
} snp_ent_t;

typedef struct {
  rsp_flit_t f;
  longint    t;
  int        tag;
  line_t     line;
} ack_ent_t;

// ============================================================================
// Core agent
// ============================================================================
class bhn_core;
  int               id;
  bhn_cfg           cfg;
  bhn_sb            sb;
  bhn_rng           rng;
  bhn_mesh          mesh;
  longint           now;

  // cache
  logic       [1:0] st                                              [line_t];
  line_data_t       dat                                             [line_t];
  bit               poison                                          [line_t];

  // write-back buffer: a line leaves the cache when its WriteBack is sent and
  // serves snoops from here until the WriteBack ends
  logic       [1:0] wb_st                                           [line_t];
  line_data_t       wb_dat                                          [line_t];

  // requests
  bhn_req           pend[int];
  int               busy                                            [line_t];
  bhn_req           retry_q                                         [     $];
  int               reads_out;
  int               next_tag;

  // queues
  core_op_t         op_q                                            [     $];
  snp_ent_t         snp_q                                           [     $];
  ack_ent_t         ack_q                                           [     $];

  // test controls
  bit               snp_hold;
  bit               ack_hold;
  bit               lenient;  // answers to unknown tags are dropped

  // records for directed tests
  rsp_flit_t        rsp_log                                         [     $];
  int               snp_seen                                        [     4];
  int               fwd_sent;
  logic       [1:0] last_grant                                      [line_t];
  longint           last_fill_time;
  longint           retry_wait_max;
  longint           retry_start[int];

  // transaction
  bhn_tx_ctx        tx;
  bhn_tx_rec        tx_hist                                         [     $];
  abort_ent_t       abort_log                                       [     $];
  longint           aack_q                                          [     $];
  snp_ent_t         tx_held                                         [     $];
  bit               abort_ack_hold;
  bit               remote_commit_fail;
  longint           remote_abort_at;

  // transactions that sent a far atomic while live, and how it was answered
  bhn_tx_rec        atomic_live                                     [     $];
  bhn_tx_rec        atomic_failed                                   [     $];
  bhn_tx_rec        atomic_done                                     [     $];

  function new(int id, bhn_cfg cfg, bhn_sb sb, bhn_rng rng);
    this.id  = id;
    this.cfg = cfg;
    this.sb  = sb;
    this.rng = rng;
  endfunction

  function void reset();
    st.delete();
    dat.delete();
    poison.delete();
    wb_st.delete();
    wb_dat.delete();
    pend.delete();
    busy.delete();
    retry_q.delete();
    op_q.delete();
    snp_q.delete();
    ack_q.delete();
    rsp_log.delete();
    last_grant.delete();
    retry_start.delete();
    tx = new;
    tx_hist.delete();
    abort_log.delete();
    aack_q.delete();
    tx_held.delete();
    atomic_live.delete();
    atomic_failed.delete();
    atomic_done.delete();
    abort_ack_hold     = 0;
    remote_commit_fail = 0;
    remote_abort_at    = -1;
    reads_out          = 0;
    next_tag           = 0;
    snp_hold           = 0;
    ack_hold           = 0;
    lenient            = 0;
    fwd_sent           = 0;
    retry_wait_max     = 0;
    foreach (snp_seen[i]) snp_seen[i] = 0;
  endfunction

  // Nothing queued or in flight, with any transaction live or ended
  function bit settled();
    return (op_q.size() == 0) && (pend.num() == 0) && (retry_q.size() == 0) &&
        (snp_q.size() == 0) && (ack_q.size() == 0) && (aack_q.size() == 0) &&
        (tx_held.size() == 0) && ((tx.state == TXS_IDLE) || (tx.state == TXS_LIVE));
  endfunction

  function bit idle();
    return settled() && (tx.state == TXS_IDLE);
  endfunction

  // ==========================================================================
  // Cache helpers
  // ==========================================================================
  function logic [1:0] state(line_t l);
    if (st.exists(l)) return st[l];
    return CL_I;
  endfunction

  function void set_st(line_t l, logic [1:0] s);
    sb.trace(l, $sformatf("core %0d state %0d -> %0d", id, state(l), s));
    if (s == CL_I) begin
      st.delete(l);
      poison.delete(l);
    end else begin
      st[l] = s;
    end
    sb.set_state(id, l, s);
  endfunction

  // Lines held in the cache, not counting lines waiting in the write-back
  // buffer, plus fills on their way
  function int used();
    return reads_out + st.num();
  endfunction

  function bit write_back(line_t l);
    if (issue(`BHN_OP_WRITE_BACK, l, 1'b0) == null) return 1'b0;
    wb_dat[l] = dat[l];
    wb_st[l]  = CL_M;
    set_st(l, CL_I);
    dat.delete(l);
    return 1'b1;
  endfunction

  function void do_store(line_t l);
    dat[l] = sb.store(id, l);
    poison.delete(l);
    set_st(l, CL_M);
  endfunction

  function void push_op(op_kind_e kind, line_t l);
    core_op_t o;
    o.kind = kind;
    o.line = l;
    op_q.push_back(o);
  endfunction

  function bit ack_pending(line_t l);
    foreach (ack_q[i]) if (ack_q[i].line == l) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Request issue
  // ==========================================================================
  // Tags from RAW_TAG up are left to requests that a test sends as given
  localparam int RAW_TAG = 240;

  function int alloc_tag();
    for (int n = 0; n < RAW_TAG; n++) begin
      int t;
      t = (next_tag + n) % RAW_TAG;
      if (!pend.exists(t)) begin
        next_tag = (t + 1) % RAW_TAG;
        return t;
      end
    end
    return -1;
  endfunction

  function void send_req(bhn_req r);
    mesh.send_req(id, mk_req(r.op, id, r.tag, r.addr, r.granted));
  endfunction

  function bhn_req issue(logic [4:0] op, line_t l, bit store_after);
    bhn_req r;
    int     tag;
    tag = alloc_tag();
    if (tag < 0) return null;
    r             = new;
    r.op          = op;
    r.tag         = tag;
    r.line        = l;
    r.addr        = {l, 6'b0};
    r.store_after = store_after;
    r.t_issue     = now;
    r.core        = id;
    sb.req_start(r);
    pend[tag] = r;
    busy[l]   = tag;
    sb.trace(l, $sformatf("core %0d sends %s tag %0d", id, op_name(op), tag));
    if ((op == `BHN_OP_READ_SHARED) || (op == `BHN_OP_READ_UNIQUE) || (op == `BHN_OP_UPGRADE) ||
        is_tx_req(
            op
        ))
      reads_out++;

    // conflict model
    if (is_tx_req(op)) begin
      r.txrec = tx.rec;
      r.iv = sb.tx.open_iv(id, l, 1'b1, is_write_req(op), tx.rec);
      r.dec = sb.tx.dec_open(
          id,
          l,
          is_write_req(
              op
          ),
          (op == `BHN_OP_TX_REG_READ) || (op == `BHN_OP_TX_REG_WRITE),
          tx.rec
      );
      sb.tx_line[l] = 1'b1;
      tx.out++;
      if ((op == `BHN_OP_TX_READ_SH) || (op == `BHN_OP_TX_READ_UN)) sb.tx.note_evidence(id, 1'b0);
    end else if ((op == `BHN_OP_READ_SHARED) || is_write_req(op)) begin
      r.iv = sb.tx.open_iv(id, l, 1'b0, is_write_req(op), null);
    end
    if (op == `BHN_OP_EVICT) sb.tx.note_evidence(id, 1'b1);
    send_req(r);
    return r;
  endfunction

  // Requests that a test sends as given, outside the cache model
  function void raw_req(logic [4:0] op, int src, int tag, logic [47:0] addr, bit granted,
                        bit answered = 1'b1);
    bhn_req r;
    if (answered && (src == id) && !pend.exists(tag)) begin
      r         = new;
      r.op      = op;
      r.tag     = tag;
      r.addr    = addr;
      r.line    = addr[47:6];
      r.raw     = 1'b1;
      r.t_issue = now;
      pend[tag] = r;
    end
    mesh.send_req(id, mk_req(op, src, tag, addr, granted));
  endfunction

  // Pick a victim that has no request of its own and send it away
  function bit make_room();
    line_t cand[$];
    line_t own [$];
    line_t v;
    foreach (st[l]) begin
      if (busy.exists(l)) continue;
      if (tx_running() && in_tx_set(l)) own.push_back(l);
      else cand.push_back(l);
    end

    // Only lines of the read or write set are left: the core aborts its
    // transaction with cause EVICT before any of them leaves
    if ((cand.size() == 0) && (own.size() > 0) && (tx.state == TXS_LIVE)) begin
      tx_kill(TXO_SELF, `BHN_CAUSE_EVICT, 1'b1);
      return 1'b0;
    end
    if (cand.size() == 0) return 1'b0;
    v = cand[rng.range(cand.size())];
    if (st[v] == CL_M) begin
      if (!write_back(v)) return 1'b0;
    end else begin
      set_st(v, CL_I);
      if (issue(`BHN_OP_EVICT, v, 1'b0) == null) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit issue_read(logic [4:0] op, line_t l, bit store_after);
    if (reads_out >= cfg.max_reads) return 1'b0;
    if (used() >= cfg.capacity) begin
      void'(make_room());
      return 1'b0;
    end
    return issue(op, l, store_after) != null;
  endfunction

  function bit try_op(core_op_t o);
    logic  [1:0] cur;
    line_t       l;
    l = o.line;
    if (o.atomic) return try_atomic(o);

    // speculative ops of a dead transaction are dropped up to its end, and
    // plain ops run as usual
    if (tx.skip) begin
      case (o.kind)
        OP_TX_BEGIN: tx.skip = 1'b0;
        OP_TX_LOAD, OP_TX_STORE: return 1'b1;
        OP_TX_COMMIT, OP_TX_ABORT: begin
          tx.skip = 1'b0;
          return 1'b1;
        end
        default: ;
      endcase
    end
    case (o.kind)
      OP_TX_BEGIN:  return tx_try_begin(o);
      OP_TX_COMMIT: return tx_try_commit();
      OP_TX_ABORT:  return tx_try_abort();
      OP_TX_LOAD:   return tx_try_access(l, 1'b0, o.data_read);
      OP_TX_STORE:  return tx_try_access(l, 1'b1, o.data_read);
      default:      ;
    endcase

    // plain ops on the lines of the running transaction
    if (tx_running() && in_tx_set(l)) begin
      if (tx.state != TXS_LIVE) return 1'b0;
      case (o.kind)
        OP_LOAD:   return tx_try_access(l, 1'b0, 1'b0);
        OP_STORE:  return tx_try_access(l, 1'b1, 1'b0);
        OP_WCLEAN: if (tx.write_set.exists(l)) return 1'b1;
        default: begin
          if (busy.exists(l)) return 1'b0;
          tx_kill(TXO_SELF, `BHN_CAUSE_EVICT, 1'b1);
        end
      endcase
    end

    if (busy.exists(l)) return 1'b0;
    cur = state(l);
    case (o.kind)
      OP_LOAD: begin
        if (cur != CL_I) begin
          if (!poison.exists(l)) sb.check_value(id, l, dat[l], "load");
          sb.loads++;
          return 1'b1;
        end
        return issue_read(`BHN_OP_READ_SHARED, l, 1'b0);
      end
      OP_STORE: begin
        if ((cur == CL_E) || (cur == CL_M)) begin
          do_store(l);
          return 1'b1;
        end
        if (cur == CL_S) begin
          if (reads_out >= cfg.max_reads) return 1'b0;
          return issue(`BHN_OP_UPGRADE, l, 1'b1) != null;
        end
        return issue_read(`BHN_OP_READ_UNIQUE, l, 1'b1);
      end
      OP_WCLEAN: begin
        if (cur == CL_M) return issue(`BHN_OP_WRITE_CLEAN, l, 1'b0) != null;
        return 1'b1;
      end
      default: begin
        if (cur == CL_M) return write_back(l);
        if (cur != CL_I) begin
          set_st(l, CL_I);
          return issue(`BHN_OP_EVICT, l, 1'b0) != null;
        end
        return 1'b1;
      end
    endcase
  endfunction

  // ==========================================================================
  // Per-cycle work
  // ==========================================================================
  function void tick(longint t);
    now = t;

    // snoops in arrival order
    while ((snp_q.size() > 0) && (snp_q[0].t <= now) && !snp_hold) begin
      if (snp_q[0].f[`BHN_SNP_OP] == `BHN_SNP_ABORT) recv_abort(snp_q[0].f);
      else do_snoop(snp_q[0].f);
      void'(snp_q.pop_front());
    end

    // abort acknowledgements
    while ((aack_q.size() > 0) && (aack_q[0] <= now) && !abort_ack_hold) begin
      mesh.send_rsp(id, mk_rsp(`BHN_RSP_ABORT_ACK, id, 0, `BHN_CS_I, 1'b0, 1'b0, '0));
      void'(aack_q.pop_front());
    end

    tx_step();

    // completion acknowledgements
    while ((ack_q.size() > 0) && (ack_q[0].t <= now) && !ack_hold) begin
      mesh.send_rsp(id, ack_q[0].f);
      sb.trace(ack_q[0].line, $sformatf("core %0d sends CompAck tag %0d", id, ack_q[0].tag));
      if (pend.exists(ack_q[0].tag)) finish(pend[ack_q[0].tag]);
      void'(ack_q.pop_front());
    end

    // program order issue, two operations per cycle at most
    for (int n = 0; n < 2; n++) begin
      if (op_q.size() == 0) break;
      if (!try_op(op_q[0])) break;
      void'(op_q.pop_front());
    end
  endfunction

  // ==========================================================================
  // Inbound RSP
  // ==========================================================================
  function void finish(bhn_req r);
    if (r.ctl) begin
      pend.delete(r.tag);
      return;
    end
    if (is_tx_req(r.op) && !r.raw) tx.out--;
    if ((r.iv != null) && !r.iv.is_tx) r.iv.t1 = now;
    if (!r.raw) sb.req_end(r);
    if ((r.op == `BHN_OP_EVICT) || (r.op == `BHN_OP_WRITE_BACK)) sb.unname(id, r.line);
    pend.delete(r.tag);
    if (busy.exists(r.line) && (busy[r.line] == r.tag)) busy.delete(r.line);
  endfunction

  function void recv_rsp(rsp_flit_t f);
    logic   [3:0] op;
    int           tag;
    bhn_req       r;
    op  = f[`BHN_RSP_OP];
    tag = int'(f[`BHN_RSP_TAG]);
    if (pend.exists(tag))
      sb.trace(pend[tag].line, $sformatf(
               "core %0d gets RSP op %0h status %0d tag %0d", id, op, f[`BHN_RSP_STATUS], tag));
    rsp_log.push_back(f);
    if (rsp_log.size() > 512) void'(rsp_log.pop_front());
    if (f[`BHN_RSP_NODE] != 6'(id))
      sb.error($sformatf("core %0d got RSP for node %0d", id, f[`BHN_RSP_NODE]));

    // credit grant
    if (op == `BHN_RSP_CRD_GRANT) begin
      if ((f[`BHN_RSP_TAG] != 0) || (f[`BHN_RSP_ADDR] != 0))
        sb.error($sformatf(
                 "core %0d: CreditGrant with tag %0d addr %h", id, f[`BHN_RSP_TAG], f[`BHN_RSP_ADDR]
                 ));
      sb.grants++;
      if (retry_q.size() == 0) begin
        sb.error($sformatf("core %0d: CreditGrant with no retried request", id));
        mesh.send_req(id, mk_req(`BHN_OP_CREDIT_RET, id, 0, '0, 1'b1));
        return;
      end
      r = retry_q.pop_front();
      if (retry_start.exists(r.tag)) begin
        if (now - retry_start[r.tag] > retry_wait_max) retry_wait_max = now - retry_start[r.tag];
        retry_start.delete(r.tag);
      end
      if (!r.raw && !r.atomic && (r.op != `BHN_OP_WRITE_BACK) && (r.op != `BHN_OP_WRITE_CLEAN) && (is_tx_req(
              r.op
          ) ? !tx_req_live(
              r
          ) : rng.pct(
              cfg.crd_ret_pct
          ))) begin
        // the request is dropped, so the grant goes back
        sb.trace(r.line, $sformatf("core %0d returns the grant for tag %0d", id, r.tag));
        mesh.send_req(id, mk_req(`BHN_OP_CREDIT_RET, id, 0, '0, 1'b1));
        sb.credit_returns++;
        reads_out--;
        finish(r);
        return;
      end
      r.retried = 1'b0;
      r.granted = 1'b1;
      sb.trace(r.line, $sformatf(
               "core %0d resends %s tag %0d with its grant", id, op_name(r.op), r.tag));
      send_req(r);
      return;
    end

    if (!pend.exists(tag)) begin
      if (!lenient && (tag < RAW_TAG))
        sb.error($sformatf("core %0d: RSP op %0h for unknown tag %0d", id, op, tag));
      return;
    end
    r = pend[tag];

    // the Comp of TxBegin, Commit and Abort carries addr zero (section 7.2)
    if (r.ctl && (f[`BHN_RSP_ADDR] != 0))
      sb.error(
          $sformatf(
          "core %0d: Comp to %s tag %0d carries addr %h", id, op_name(r.op), tag, f[`BHN_RSP_ADDR]
          ));
    if (!r.raw && !r.ctl && (f[`BHN_RSP_ADDR] != r.addr))
      sb.error($sformatf(
               "core %0d: RSP op %0h tag %0d carries addr %h, request had %h",
               id,
               op,
               tag,
               f[`BHN_RSP_ADDR],
               r.addr
               ));

    if (r.ctl) begin
      recv_ctl(r, f);
      return;
    end

    if (op == `BHN_RSP_RETRY_ACK) begin
      if (r.retried) sb.error($sformatf("core %0d: second RetryAck tag %0d", id, tag));
      if (r.op == `BHN_OP_EVICT) sb.error($sformatf("core %0d: Evict answered RetryAck", id));
      r.retried        = 1'b1;
      retry_start[tag] = now;
      retry_q.push_back(r);
      sb.retries++;
      return;
    end

    if (r.raw) begin
      if (op == `BHN_RSP_COMP) begin
        if (f[`BHN_RSP_STATUS] == `BHN_ST_NOTSUP) sb.notsup++;
        finish(r);
      end
      return;
    end

    if (r.retried) sb.error($sformatf("core %0d: answer to tag %0d while retried", id, tag));

    if (r.atomic) recv_atomic_rsp(r, f);
    else if (op == `BHN_RSP_COMP) recv_comp(r, f);
    else if (op == `BHN_RSP_COMP_DBID) recv_dbid(r, f);
    else sb.error($sformatf("core %0d: unexpected RSP op %0h tag %0d", id, op, tag));
  endfunction

  function void recv_comp(bhn_req r, rsp_flit_t f);
    logic   [1:0] status;
    line_t        l;
    bhn_req       n;
    status = f[`BHN_RSP_STATUS];
    l      = r.line;
    case (r.op)
      `BHN_OP_UPGRADE: begin
        reads_out--;
        if (status == `BHN_ST_OK) begin
          if (f[`BHN_RSP_STATE] != `BHN_CS_E)
            sb.error($sformatf("core %0d: Upgrade OK with state %0d", id, f[`BHN_RSP_STATE]));
          if (state(l) != CL_S)
            sb.error($sformatf("core %0d: Upgrade OK for %h but the line was invalidated", id, l));
          dat[l] = dat.exists(l) ? dat[l] : sb.gold(l);
          set_st(l, CL_E);
          last_grant[l] = CL_E;
          sb.decide(r, `BHN_CS_E);
          sb.note_single_owner(l);
          sb.tx.grant(id, l, 1'b1, 1'b0);
          if (r.store_after) do_store(l);
          send_ack(r);
        end else if (status == `BHN_ST_FAIL) begin
          sb.upgrade_fail++;

          // A coarse entry fails every Upgrade, so a core that still holds S
          // keeps it and reads again. The model accepts this while the line
          // may have been coarse at any time during the request.
          if (state(l) != CL_I) begin
            if (r.maybe_coarse) sb.upgrade_fail_held++;
            else
              sb.error($sformatf(
                       "core %0d: Upgrade FAIL for %h while the core still holds it", id, l));
          end
          finish(r);
          n = issue(`BHN_OP_READ_UNIQUE, l, r.store_after);
          if (n != null) n.reread = (state(l) != CL_I);
        end else begin
          sb.error($sformatf("core %0d: Upgrade status %0d", id, status));
          finish(r);
        end
      end
      `BHN_OP_WRITE_BACK: begin
        if (status != `BHN_ST_OK) sb.error($sformatf("core %0d: WriteBack status %0d", id, status));
        if (!r.snooped)
          sb.error($sformatf("core %0d: WriteBack %h answered Comp while still the owner", id, l));
        sb.wb_nodata++;
        wb_st.delete(l);
        wb_dat.delete(l);
        finish(r);
      end
      `BHN_OP_WRITE_CLEAN: begin
        if (status != `BHN_ST_OK)
          sb.error($sformatf("core %0d: WriteClean status %0d", id, status));
        if (!r.snooped)
          sb.error($sformatf("core %0d: WriteClean %h answered Comp while still the owner", id, l));
        sb.wb_nodata++;
        finish(r);
      end
      `BHN_OP_EVICT: begin
        if (status != `BHN_ST_OK) sb.error($sformatf("core %0d: Evict status %0d", id, status));
        finish(r);
      end
      `BHN_OP_TX_READ_SH, `BHN_OP_TX_READ_UN, `BHN_OP_TX_REG_READ, `BHN_OP_TX_REG_WRITE:
      recv_tx_comp(r, f);
      default: begin
        sb.error($sformatf("core %0d: Comp status %0d for %s %h", id, status, op_name(r.op), l));
        if ((r.op == `BHN_OP_READ_SHARED) || (r.op == `BHN_OP_READ_UNIQUE)) reads_out--;
        finish(r);
      end
    endcase
  endfunction

  function void recv_dbid(bhn_req r, rsp_flit_t f);
    int    dbid;
    line_t l;
    l    = r.line;
    dbid = int'(f[`BHN_RSP_DBID]);
    if ((r.op != `BHN_OP_WRITE_BACK) && (r.op != `BHN_OP_WRITE_CLEAN)) begin
      sb.error($sformatf("core %0d: CompDBID for %s", id, op_name(r.op)));
      return;
    end
    if (r.op == `BHN_OP_WRITE_BACK) begin
      if (r.snooped || !wb_st.exists(l) || (wb_st[l] != CL_M))
        sb.error($sformatf("core %0d: CompDBID for %h after the core lost ownership", id, l));
      send_line(`BHN_DAT_WRITE_DATA, id, dbid, `BHN_CS_I, wb_dat.exists(l) ? wb_dat[l] : '0);
      wb_st.delete(l);
      wb_dat.delete(l);
    end else begin
      if (r.snooped || (state(l) != CL_M))
        sb.error($sformatf("core %0d: CompDBID for %h after the core lost ownership", id, l));
      send_line(`BHN_DAT_WRITE_DATA, id, dbid, `BHN_CS_I, dat.exists(l) ? dat[l] : '0);
      set_st(l, CL_E);
    end
    finish(r);
  endfunction

  // Two beats of one line home
  function void send_line(logic [2:0] op, int node, int tag, logic [1:0] grant, line_data_t d);
    mesh.home_lines++;
    for (int b = 0; b < 2; b++)
    mesh.send_dat(id, mk_dat(op, node, tag, b[0], `BHN_ST_OK, grant, d[b*256+:256]));
  endfunction

  function void send_ack(bhn_req r);
    ack_ent_t a;
    a.f    = mk_rsp(`BHN_RSP_COMP_ACK, id, r.tag, `BHN_CS_I, 1'b0, 1'b0, {r.line, 6'b0});
    a.t    = now + longint'(cfg.ack_delay);
    a.tag  = r.tag;
    a.line = r.line;
    ack_q.push_back(a);
  endfunction

  // ==========================================================================
  // Inbound DAT
  // ==========================================================================
  function void recv_dat(dat_flit_t f);
    int     tag;
    int     beat;
    bhn_req r;
    line_t  l;
    tag  = int'(f[`BHN_DAT_TAG]);
    beat = int'(f[`BHN_DAT_BEAT]);
    if (f[`BHN_DAT_OP] != `BHN_DAT_COMP_DATA) begin
      sb.error($sformatf("core %0d: DAT op %0d", id, f[`BHN_DAT_OP]));
      return;
    end
    if (!pend.exists(tag)) begin
      if (!lenient && (tag < RAW_TAG))
        sb.error($sformatf("core %0d: CompData for unknown tag %0d", id, tag));
      return;
    end
    r = pend[tag];
    if (r.raw) begin
      if (beat == 1) finish(r);
      return;
    end
    if (r.atomic) begin
      recv_atomic_dat(r, f);
      return;
    end
    if ((r.op != `BHN_OP_READ_SHARED) && (r.op != `BHN_OP_READ_UNIQUE) &&
        (r.op != `BHN_OP_TX_READ_SH) && (r.op != `BHN_OP_TX_READ_UN) || r.retried ||
        (r.beats >= 2)) begin
      sb.error($sformatf("core %0d: CompData tag %0d for %s", id, tag, op_name(r.op)));
      return;
    end
    if (beat != r.beats) sb.error($sformatf("core %0d: CompData beat %0d out of order", id, beat));
    if (r.beats == 0) begin
      r.dstate  = f[`BHN_DAT_STATE];
      r.dstatus = f[`BHN_DAT_STATUS];
    end else if ((r.dstate != f[`BHN_DAT_STATE]) || (r.dstatus != f[`BHN_DAT_STATUS])) begin
      sb.error($sformatf("core %0d: CompData beats disagree on state or status", id));
    end
    r.data[beat*256+:256] = f[`BHN_DAT_DATA];
    r.beats++;
    if (r.beats < 2) return;

    // whole line in
    l = r.line;
    sb.trace(l, $sformatf(
             "core %0d filled state %0d status %0d data %h..", id, r.dstate, r.dstatus, r.data[63:0]
             ));
    reads_out--;
    sb.fills++;
    sb.fill_latency += now - r.t_issue;
    if (mesh.mem != null && mesh.mem.ar_time.exists(
            l
        ) && mesh.mem.r_time.exists(
            l
        ) && (mesh.mem.ar_time[l] >= r.t_issue)) begin
      sb.to_ar_latency += mesh.mem.ar_time[l] - r.t_issue;
      sb.from_r_latency += now - mesh.mem.r_time[l];
      sb.mem_fills++;
    end
    last_fill_time = now;
    if ((r.dstate != `BHN_CS_S) && (r.dstate != `BHN_CS_E))
      sb.error($sformatf("core %0d: CompData state %0d", id, r.dstate));
    if (((r.op == `BHN_OP_READ_UNIQUE) || (r.op == `BHN_OP_TX_READ_UN)) && (r.dstate != `BHN_CS_E))
      sb.error($sformatf("core %0d: %s granted state %0d", id, op_name(r.op), r.dstate));
    if ((state(l) != CL_I) && !(r.reread && (state(l) == CL_S)))
      sb.error($sformatf("core %0d: fill of %h already held", id, l));

    // a write registration granted after its transaction died is dropped
    // once acknowledged
    if (is_tx_req(r.op)) sb.tx.dec_close(r.dec, 1'b1, r.contended);
    if (r.discard) begin
      if (r.dstatus == `BHN_ST_OK) sb.check_value(id, l, r.data, "late fill");
      sb.trace(l, $sformatf("core %0d drops the late grant of tag %0d", id, r.tag));
      if (state(l) != CL_I) set_st(l, CL_I);
      dat.delete(l);
      send_ack(r);
      return;
    end
    dat[l] = r.data;
    if (r.dstatus == `BHN_ST_OK) begin
      sb.check_value(id, l, r.data, "fill");
    end else begin
      if (r.dstatus != `BHN_ST_ERR)
        sb.error($sformatf("core %0d: CompData status %0d", id, r.dstatus));
      sb.fills_err++;
      poison[l] = 1'b1;
    end
    last_grant[l] = (r.dstate == `BHN_CS_E) ? CL_E : CL_S;
    set_st(l, last_grant[l]);
    sb.decide(r, r.dstate);
    if (r.dstate == `BHN_CS_E) sb.note_single_owner(l);
    if (is_tx_req(r.op)) begin
      tx.touched[l] = 1'b1;
      if (tx_req_live(r)) begin
        tx_register(l, r.op == `BHN_OP_TX_READ_UN);
        if (r.store_after) spec_store(l);
      end
    end else begin
      sb.tx.grant(id, l, r.op == `BHN_OP_READ_UNIQUE, 1'b0);
      if (tx_running()) tx.touched[l] = 1'b1;
      if (r.store_after) do_store(l);
    end
    send_ack(r);
  endfunction

  // ==========================================================================
  // Transactions
  // ==========================================================================
  function bit tx_running();
    return (tx.state == TXS_BEGIN) || (tx.state == TXS_LIVE) || (tx.state == TXS_COMMIT);
  endfunction

  function bit in_tx_set(line_t l);
    return tx.read_set.exists(l) || tx.write_set.exists(l);
  endfunction

  function bit tx_req_live(bhn_req r);
    return (r.txrec != null) && (r.txrec == tx.rec) && (tx.state == TXS_LIVE) &&
        (tx.rec.outcome == TXO_RUNNING);
  endfunction

  function bhn_tx_rec tx_last();
    if (tx_hist.size() == 0) return null;
    return tx_hist[$];
  endfunction

  function void tx_doom(string why);
    if ((tx.rec == null) || tx.rec.doomed) return;
    tx.rec.doomed     = 1'b1;
    tx.rec.doomed_why = why;
  endfunction

  function void tx_register(line_t l, bit write);
    sb.tx.grant(id, l, write, 1'b1);
    sb.tx.add_set(id, l, write);
    if (write) tx.write_set[l] = 1'b1;
    else tx.read_set[l] = 1'b1;
  endfunction

  function void spec_store(line_t l);
    dat[l] = rng.line_data();
    poison.delete(l);
    tx.written[l] = 1'b1;
    sb.trace(l, $sformatf("core %0d stores %h.. speculatively", id, dat[l][63:0]));
    set_st(l, CL_M);
  endfunction

  // TxBegin, Commit and Abort carry no line and need no tracker
  function bhn_req send_ctl(logic [4:0] op, logic [47:0] addr);
    bhn_req r;
    int     tag;
    tag = alloc_tag();
    if (tag < 0) return null;
    r         = new;
    r.op      = op;
    r.tag     = tag;
    r.addr    = addr;
    r.ctl     = 1'b1;
    r.t_issue = now;
    r.core    = id;
    r.txrec   = tx.rec;
    pend[tag] = r;
    tx.here_owed++;
    mesh.send_req(id, mk_req(op, id, tag, addr, 1'b0));
    return r;
  endfunction

  // Lines written or registered for writing leave without a message, and
  // write registrations still in flight are dropped when granted
  function void tx_discard();
    foreach (tx.write_set[l]) begin
      if (state(l) != CL_I) begin
        sb.trace(l, $sformatf("core %0d discards its speculative line", id));
        set_st(l, CL_I);
      end
      dat.delete(l);
    end
    foreach (pend[t])
    if ((pend[t].op == `BHN_OP_TX_READ_UN) || (pend[t].op == `BHN_OP_TX_REG_WRITE))
      pend[t].discard = 1'b1;
    tx.write_set.delete();
    tx.written.delete();
    tx.read_set.delete();
  endfunction

  // The transaction ends here by the core: its own abort (send_here) or an
  // abort decided by this slice or by another slice
  function void tx_kill(tx_outcome_e outcome, logic [3:0] cause, bit send_here);
    tx.rec.outcome = outcome;
    tx.rec.cause   = cause;
    if (tx.rec.t_abort < 0) tx.rec.t_abort = now;
    tx_discard();
    tx.state = TXS_DEAD;
    tx.skip  = 1'b1;
    if (send_here) begin
      tx.rec.core_abort = 1'b1;
      void'(send_ctl(`BHN_OP_ABORT, 48'(cause)));
    end
    if (tx.remote_at < now + longint'(cfg.remote_lat))
      tx.remote_at = now + longint'(cfg.remote_lat);
    sb.note($sformatf(
            "core %0d ts %h epoch %0d ends: outcome %0d cause %0d",
            id,
            tx.rec.ts,
            tx.rec.epoch,
            outcome,
            cause
            ));
  endfunction

  function bit tx_try_begin(core_op_t o);
    bhn_tx_rec rec;
    if ((tx.state != TXS_IDLE) || (tx.out > 0) || atomic_pending()) return 1'b0;
    rec         = new;
    rec.core    = id;
    rec.ts      = o.auto_ts ? 32'(cfg.ts_base) + 32'(now) : o.ts;
    rec.epoch   = tx.next_epoch;
    rec.t_begin = now;
    tx.rec      = rec;
    if (send_ctl(`BHN_OP_TX_BEGIN, {16'h0, rec.ts}) == null) begin
      tx.rec = null;
      return 1'b0;
    end
    tx.epoch      = rec.epoch;
    tx.next_epoch = (tx.next_epoch + 1) % 4;
    tx.read_set.delete();
    tx.write_set.delete();
    tx.written.delete();
    tx.touched.delete();
    foreach (st[l]) tx.touched[l] = 1'b1;
    tx.state            = TXS_BEGIN;
    tx.remote_at        = now + longint'(cfg.remote_lat);
    tx.remote_fail      = 1'b0;
    tx.need_slice_abort = 1'b0;
    tx.remote_abort_t   = -1;
    if (remote_abort_at >= 0) begin
      tx.remote_abort_t = remote_abort_at;
      remote_abort_at   = -1;
    end else if (rng.pct(cfg.tx_remote_abort_pct)) begin
      tx.remote_abort_t = now + 20 + longint'(rng.range(400));
    end
    tx_hist.push_back(rec);
    sb.tx.begin_tx(rec);
    sb.note($sformatf("core %0d TxBegin ts %h epoch %0d", id, rec.ts, rec.epoch));
    return 1'b1;
  endfunction

  function bit tx_try_commit();
    if (tx.state == TXS_BEGIN) return 1'b0;
    if (tx.state != TXS_LIVE) begin
      sb.error($sformatf("core %0d: Commit with no transaction running", id));
      return 1'b1;
    end
    if ((tx.out > 0) || atomic_pending()) return 1'b0;
    if (send_ctl(`BHN_OP_COMMIT, '0) == null) return 1'b0;
    tx.state           = TXS_COMMIT;
    tx.rec.t_commit    = now;
    tx.remote_at       = now + longint'(cfg.remote_lat);
    tx.remote_fail     = remote_commit_fail || rng.pct(cfg.tx_split_pct);
    remote_commit_fail = 1'b0;
    sb.tx.commit_tx(id);
    return 1'b1;
  endfunction

  function bit tx_try_abort();
    if ((tx.state == TXS_BEGIN) || atomic_pending()) return 1'b0;
    if (tx.state != TXS_LIVE) begin
      sb.error($sformatf("core %0d: self-abort with no transaction running", id));
      return 1'b1;
    end
    tx_kill(TXO_SELF, `BHN_CAUSE_SELF, 1'b1);
    tx.skip = 1'b0;
    return 1'b1;
  endfunction

  // Speculative load or store (section 8.4). A registered line lost to a
  // snoop stalls the core until the Abort that the slice owes arrives.
  function bit tx_try_access(line_t l, bit store, bit data_read);
    logic [1:0] cur;
    if (tx.state == TXS_BEGIN) return 1'b0;
    if (tx.state != TXS_LIVE) begin
      sb.error($sformatf("core %0d: speculative access to %h outside a transaction", id, l));
      return 1'b1;
    end
    if (busy.exists(l)) return 1'b0;
    cur = state(l);
    if (!store) begin
      if (in_tx_set(l)) begin
        if (cur == CL_I) return 1'b0;
        if (!tx.written.exists(l) && !poison.exists(l)) sb.check_value(id, l, dat[l], "tx load");
        sb.loads++;
        return 1'b1;
      end
      if ((cur == CL_I) || data_read) return tx_issue_read(`BHN_OP_TX_READ_SH, l, 1'b0, cur);
      if (reads_out >= cfg.max_reads) return 1'b0;
      return issue(`BHN_OP_TX_REG_READ, l, 1'b0) != null;
    end
    if (tx.write_set.exists(l)) begin
      if (cur == CL_I) return 1'b0;
      spec_store(l);
      return 1'b1;
    end
    if (tx.read_set.exists(l) && (cur == CL_I)) return 1'b0;
    if ((cur == CL_I) || data_read) return tx_issue_read(`BHN_OP_TX_READ_UN, l, 1'b1, cur);

    // memory must hold the committed data before the first speculative store
    if (cur == CL_M) begin
      void'(issue(`BHN_OP_WRITE_CLEAN, l, 1'b0));
      return 1'b0;
    end
    if (reads_out >= cfg.max_reads) return 1'b0;
    return issue(`BHN_OP_TX_REG_WRITE, l, 1'b1) != null;
  endfunction

  function bit tx_issue_read(logic [4:0] op, line_t l, bit store_after, logic [1:0] cur);
    bhn_req r;
    if (reads_out >= cfg.max_reads) return 1'b0;
    if ((cur == CL_I) && (used() >= cfg.capacity)) begin
      void'(make_room());
      return 1'b0;
    end
    r = issue(op, l, store_after);
    if (r == null) return 1'b0;
    r.reread = (cur != CL_I);
    return 1'b1;
  endfunction

  function void tx_step();
    case (tx.state)
      TXS_BEGIN: begin
        if ((tx.here_owed == 0) && (now >= tx.remote_at)) begin
          tx.state      = TXS_LIVE;
          tx.rec.t_live = now;
        end
      end
      TXS_LIVE: begin
        if ((tx.remote_abort_t >= 0) && (now >= tx.remote_abort_t)) begin
          tx.remote_abort_t = -1;
          tx_kill(TXO_REMOTE, `BHN_CAUSE_CONFLICT, 1'b1);
        end
      end
      TXS_COMMIT: begin
        if ((tx.here_owed == 0) && (now >= tx.remote_at) && (aack_q.size() == 0)) tx_end_commit();
      end
      TXS_DEAD: begin
        if ((tx.out == 0) && (tx.here_owed == 0) && (now >= tx.remote_at) &&
            (aack_q.size() == 0) && (!tx.need_slice_abort || tx.rec.slice_abort))
          tx_close();
      end
      default: ;
    endcase
  endfunction

  function void tx_end_commit();
    bhn_tx_rec rec;
    rec = tx.rec;
    if (rec.commit_status == int'(`BHN_ST_OK)) begin
      if (rec.slice_abort)
        sb.error($sformatf("core %0d: Commit answered OK after an Abort of its epoch", id));
      if (!tx.remote_fail) begin
        // the written lines become the committed data
        foreach (tx.written[l]) begin
          if (state(l) != CL_M) sb.error($sformatf("core %0d: written line %h lost", id, l));
          else begin
            sb.commit_store(id, l, dat[l]);
          end
        end
        rec.outcome = TXO_COMMITTED;
      end else begin
        rec.outcome = TXO_REMOTE;
        rec.cause   = `BHN_CAUSE_CONFLICT;
        rec.split   = 1'b1;
        tx_discard();
      end
    end else if (rec.commit_status == int'(`BHN_ST_FAIL)) begin
      // the Abort of this epoch may still be on its way
      if (!rec.slice_abort) return;
      if (rec.outcome == TXO_RUNNING) begin
        rec.outcome = TXO_ABORTED;
        rec.cause   = rec.slice_cause;
      end
      tx_discard();
    end else begin
      sb.error($sformatf("core %0d: Commit answered status %0d", id, rec.commit_status));
      rec.outcome = TXO_ABORTED;
      tx_discard();
    end
    tx_close();
  endfunction

  function void tx_close();
    snp_ent_t held[$];
    tx.rec.t_end = now;
    sb.tx.end_tx(tx.rec);
    tx.state = TXS_IDLE;
    tx.read_set.delete();
    tx.write_set.delete();
    tx.written.delete();
    held = tx_held;
    tx_held.delete();
    foreach (held[i]) do_snoop(held[i].f);
  endfunction

  // Comp to TxBegin, Commit or a core Abort
  function void recv_ctl(bhn_req r, rsp_flit_t f);
    logic [3:0] op;
    logic [1:0] status;
    bhn_tx_rec rec;
    op     = f[`BHN_RSP_OP];
    status = f[`BHN_RSP_STATUS];
    rec    = r.txrec;
    finish(r);
    tx.here_owed--;
    if (op != `BHN_RSP_COMP) begin
      sb.error($sformatf("core %0d: %s answered op %0h", id, op_name(r.op), op));
      return;
    end
    case (r.op)
      `BHN_OP_TX_BEGIN: begin
        rec.begin_status = int'(status);
        if (status == `BHN_ST_OK) return;
        if (status == `BHN_ST_NOTSUP) sb.tx.notsup++;
        else sb.error($sformatf("core %0d: TxBegin answered status %0d", id, status));

        // no transaction was recorded, so the epoch stays
        rec.outcome   = TXO_NOTSUP;
        tx.next_epoch = rec.epoch;
        tx.state      = TXS_DEAD;
        tx.skip       = 1'b1;
        tx.remote_at  = now;
      end
      `BHN_OP_COMMIT: begin
        rec.commit_status = int'(status);
        if ((status != `BHN_ST_OK) && (status != `BHN_ST_FAIL))
          sb.error($sformatf("core %0d: Commit answered status %0d", id, status));
      end
      default: begin
        if (status != `BHN_ST_OK)
          sb.error($sformatf("core %0d: Abort answered status %0d", id, status));
      end
    endcase
  endfunction

  // Comp to a transactional request (table of section 8.4)
  function void recv_tx_comp(bhn_req r, rsp_flit_t f);
    logic     [1:0] status;
    line_t          l;
    bit             live;
    core_op_t       again;
    status = f[`BHN_RSP_STATUS];
    l      = r.line;
    live   = tx_req_live(r);
    reads_out--;
    sb.tx.dec_close(r.dec, status == `BHN_ST_OK, r.contended);

    // A request type not built yet ends the transaction by a self-abort, so
    // TxBegin, Commit and Abort keep running. The test fails at its end.
    if (status == `BHN_ST_NOTSUP) begin
      sb.tx.notsup_req++;
      finish(r);
      if (live) tx_kill(TXO_SELF, `BHN_CAUSE_SELF, 1'b1);
      return;
    end
    if ((r.op == `BHN_OP_TX_READ_SH) || (r.op == `BHN_OP_TX_READ_UN)) begin
      if (status != `BHN_ST_FAIL) begin
        sb.error($sformatf("core %0d: %s %h answered Comp status %0d", id, op_name(r.op), l, status
                 ));
        finish(r);
        return;
      end

      // a failed data read means the transaction has aborted here
      finish(r);
      if (live) begin
        tx.rec.fail_seen    = 1'b1;
        tx.need_slice_abort = !tx.rec.slice_abort;
        if (tx.rec.slice_abort) tx_kill(TXO_ABORTED, tx.rec.slice_cause, 1'b0);
        else begin
          tx_discard();
          tx.state = TXS_DEAD;
          tx.skip  = 1'b1;
          if (tx.rec.t_abort < 0) tx.rec.t_abort = now;
        end
      end
      return;
    end

    // TxRegRead, TxRegWrite
    again.kind      = (r.op == `BHN_OP_TX_REG_WRITE) ? OP_TX_STORE : OP_TX_LOAD;
    again.line      = l;
    again.data_read = 1'b1;
    if (status == `BHN_ST_OK) begin
      if ((r.op == `BHN_OP_TX_REG_WRITE) && (f[`BHN_RSP_STATE] != `BHN_CS_E))
        sb.error($sformatf("core %0d: TxRegWrite OK with state %0d", id, f[`BHN_RSP_STATE]));
      if ((r.op == `BHN_OP_TX_REG_READ) && (f[`BHN_RSP_STATE] != `BHN_CS_I))
        sb.error($sformatf("core %0d: TxRegRead OK with state %0d", id, f[`BHN_RSP_STATE]));
      send_ack(r);
      if (r.discard) begin
        if (state(l) != CL_I) set_st(l, CL_I);
        dat.delete(l);
      end else if (state(l) == CL_I) begin
        // copy invalidated meanwhile: the grant counts as failed
        if (live) op_q.push_front(again);
      end else if (live) begin
        if (r.op == `BHN_OP_TX_REG_WRITE) begin
          set_st(l, CL_E);
          last_grant[l] = CL_E;
          sb.note_single_owner(l);
        end
        tx_register(l, r.op == `BHN_OP_TX_REG_WRITE);
        if (r.store_after) spec_store(l);
      end
    end else if (status == `BHN_ST_FAIL) begin
      finish(r);
      if (live) op_q.push_front(again);
    end else begin
      sb.error($sformatf("core %0d: %s %h answered status %0d", id, op_name(r.op), l, status));
      finish(r);
    end
  endfunction

  // Abort from the slice (section 9.6)
  function void recv_abort(snp_flit_t f);
    logic       [3:0] cause;
    int               ep;
    bhn_tx_rec        r;
    bhn_tx_rec        prev;
    abort_ent_t       a;
    line_t            touched[$];
    cause   = f[`BHN_SNP_CAUSE];
    ep      = int'(f[`BHN_SNP_EPOCH]);
    a.t     = now;
    a.cause = cause;
    a.epoch = ep;
    abort_log.push_back(a);
    aack_q.push_back(now + longint'(cfg.abort_ack_delay));
    if ((cause != `BHN_CAUSE_CONFLICT) && (cause != `BHN_CAUSE_CAPACITY) &&
        (cause != `BHN_CAUSE_ATOMIC) && (cause != `BHN_CAUSE_DMA))
      sb.error($sformatf("core %0d: Abort with cause %0d", id, cause));
    if ((cause == `BHN_CAUSE_DMA) && (now > sb.dma_until))
      sb.error($sformatf("core %0d: Abort cause DMA with no DMA access", id));

    // An Abort for the epoch before may still arrive after the core ended
    // that transaction by its own Abort and began the next
    r    = tx_last();
    prev = (tx_hist.size() > 1) ? tx_hist[tx_hist.size()-2] : null;
    if ((r != null) && (r.epoch != ep || r.outcome == TXO_NOTSUP) && (prev != null) &&
        (prev.epoch == ep) && prev.core_abort && !prev.slice_abort)
      r = prev;
    if ((r == null) || (r.outcome == TXO_NOTSUP)) begin
      sb.error($sformatf("core %0d: Abort epoch %0d cause %0d with no transaction", id, ep, cause));
      return;
    end
    if (r.epoch != ep) begin
      sb.error($sformatf(
               "core %0d: Abort epoch %0d, its transaction runs in epoch %0d", id, ep, r.epoch));
      return;
    end
    if ((cause == `BHN_CAUSE_ATOMIC) && !sent_atomic_live(r))
      sb.error($sformatf(
               "core %0d: Abort cause ATOMIC for epoch %0d, which sent no far atomic", id, ep));
    if (r.slice_abort) begin
      sb.error($sformatf("core %0d: second Abort for epoch %0d", id, ep));
      return;
    end
    if (r.outcome == TXO_COMMITTED) begin
      sb.error($sformatf("core %0d: Abort for epoch %0d after it committed", id, ep));
      return;
    end
    if (r.commit_status == int'(`BHN_ST_OK))
      sb.error($sformatf("core %0d: Abort for epoch %0d after Commit was answered OK", id, ep));
    r.slice_abort = 1'b1;
    r.slice_cause = cause;
    if (r.t_abort < 0) r.t_abort = now;
    foreach (tx.touched[l]) touched.push_back(l);
    sb.tx.slice_abort(r, cause, touched);
    sb.note($sformatf("core %0d Abort epoch %0d cause %0d", id, ep, cause));
    if ((r != tx.rec) || (r.outcome != TXO_RUNNING)) return;

    case (tx.state)
      TXS_BEGIN, TXS_LIVE: tx_kill(TXO_ABORTED, cause, 1'b0);
      TXS_COMMIT: begin
        // Commit already sent, so no Abort goes to the other slices
        r.outcome = TXO_ABORTED;
        r.cause   = cause;
        tx_discard();
      end
      TXS_DEAD: begin
        r.outcome = TXO_ABORTED;
        r.cause   = cause;
        if (tx.remote_at < now + longint'(cfg.remote_lat))
          tx.remote_at = now + longint'(cfg.remote_lat);
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Far atomics
  // ==========================================================================
  // The slice fails an atomic whose lookup finds the transaction live. A core
  // holds its atomic back in TxBegin and Commit, and holds TxBegin, Commit and
  // its own Abort back while an atomic is out, so a retried atomic still meets
  // the transaction it left from. Aborts on their way and the remote aborts of
  // other slices are the only races left.
  function bit atomic_pending();
    foreach (pend[t]) if (pend[t].atomic) return 1'b1;
    return 1'b0;
  endfunction

  function bit try_atomic(core_op_t o);
    bhn_req r;
    int     tag;
    line_t  l;
    l = o.line;
    if (busy.exists(l) || (tx.state == TXS_BEGIN) || (tx.state == TXS_COMMIT)) return 1'b0;
    tag = alloc_tag();
    if (tag < 0) return 1'b0;
    r         = new;
    r.op      = `BHN_OP_ATOM_SWAP + 5'(o.aop);
    r.tag     = tag;
    r.line    = l;
    r.addr    = {l, o.word, o.offset};
    r.t_issue = now;
    r.core    = id;
    r.atomic  = 1'b1;
    r.aop     = o.aop;
    r.operand = (o.cas_hit && (o.aop == 3'd1)) ? sb.word_of(sb.gold(l), int'(o.word)) : o.operand;
    r.swap    = o.swap;
    r.tx_live = (tx.state == TXS_LIVE);
    r.txrec   = tx.rec;
    if (r.tx_live) atomic_live.push_back(tx.rec);
    sb.req_start(r);
    pend[tag] = r;
    busy[l]   = tag;
    if (o.offset == 0) r.iv = sb.tx.open_iv(id, l, 1'b0, 1'b1, null);
    sb.trace(l, $sformatf(
             "core %0d sends atomic op %0d tag %0d addr %h operand %h swap %h",
             id,
             o.aop,
             tag,
             r.addr,
             r.operand,
             r.swap
             ));
    send_req(r);
    return 1'b1;
  endfunction

  function bit sent_atomic_live(bhn_tx_rec t);
    foreach (atomic_live[i]) if (atomic_live[i] == t) return 1'b1;
    return 1'b0;
  endfunction

  function void recv_atomic_rsp(bhn_req r, rsp_flit_t f);
    logic [3:0] op;
    logic [1:0] status;
    op     = f[`BHN_RSP_OP];
    status = f[`BHN_RSP_STATUS];
    if ((op == `BHN_RSP_COMP) && (status == `BHN_ST_FAIL)) begin
      if (!r.tx_live || (r.addr[2:0] != 0))
        sb.error($sformatf(
                 "core %0d: atomic %h answered Comp FAIL with no live transaction", id, r.addr));
      else atomic_failed.push_back(r.txrec);
      sb.atomics_fail++;
      finish(r);
    end else if ((op == `BHN_RSP_COMP) && (status == `BHN_ST_ERR)) begin
      if (r.addr[2:0] == 0)
        sb.error($sformatf("core %0d: aligned atomic %h answered Comp ERR", id, r.addr));
      sb.atomics_misaligned++;
      finish(r);
    end else if ((op == `BHN_RSP_COMP_DBID) && (status == `BHN_ST_OK) && !r.dbid_seen &&
                 (r.addr[2:0] == 0)) begin
      bit read_err;
      r.dbid_seen = 1'b1;
      read_err    = (mesh.mem != null) && mesh.mem.rd_err.exists(r.line);
      sb.tx.grant(id, r.line, 1'b1, 1'b0);
      sb.atomic_ready(r, read_err);
      if (!read_err) mesh.home_lines++;
      send_operand(r, int'(f[`BHN_RSP_DBID]));
    end else begin
      sb.error(
          $sformatf(
          "core %0d: atomic %h tag %0d answered op %0h status %0d", id, r.addr, r.tag, op, status));
      if (op == `BHN_RSP_COMP) finish(r);
    end
  endfunction

  // Operand in beat 0 (CAS: compare value in bytes 0 to 7, swap value in bytes
  // 8 to 15). The slice ignores the other bytes, so they carry noise.
  function void send_operand(bhn_req r, int dbid);
    line_data_t d;
    d         = rng.line_data();
    d[63:0]   = r.operand;
    d[127:64] = (r.aop == 3'd1) ? r.swap : d[127:64];
    for (int b = 0; b < 2; b++)
    mesh.send_dat(id, mk_dat(
                  `BHN_DAT_WRITE_DATA, id, dbid, b[0], `BHN_ST_OK, `BHN_CS_I, d[b*256+:256]));
  endfunction

  // CompData: the old word in bytes 0 to 7 of beat 0, zero elsewhere, state I
  function void recv_atomic_dat(bhn_req r, dat_flit_t f);
    int               beat;
    logic       [1:0] want;
    line_data_t       zero;
    beat = int'(f[`BHN_DAT_BEAT]);
    if (r.beats >= 2) begin
      sb.error($sformatf("core %0d: third CompData beat for atomic tag %0d", id, r.tag));
      return;
    end
    if (beat != r.beats) sb.error($sformatf("core %0d: CompData beat %0d out of order", id, beat));
    if (r.beats == 0) begin
      r.dstate  = f[`BHN_DAT_STATE];
      r.dstatus = f[`BHN_DAT_STATUS];
    end else if ((r.dstate != f[`BHN_DAT_STATE]) || (r.dstatus != f[`BHN_DAT_STATUS])) begin
      sb.error($sformatf("core %0d: CompData beats disagree on state or status", id));
    end
    r.data[beat*256+:256] = f[`BHN_DAT_DATA];
    r.beats++;
    if (r.beats < 2) return;

    want = r.exp_err ? `BHN_ST_ERR : `BHN_ST_OK;
    zero = '0;
    if (!r.dbid_seen)
      sb.error($sformatf("core %0d: atomic tag %0d got CompData with no CompDBID", id, r.tag));
    if ((r.dstatus != want) || (r.dstate != `BHN_CS_I))
      sb.error($sformatf(
               "core %0d: atomic %h CompData status %0d state %0d, expected status %0d state I",
               id,
               r.addr,
               r.dstatus,
               r.dstate,
               want
               ));
    if (r.data[511:64] !== zero[511:64])
      sb.error($sformatf("core %0d: atomic %h CompData has data beyond the old value", id, r.addr));
    if (r.exp_err) begin
      if (r.data[63:0] !== 64'h0)
        sb.error($sformatf(
                 "core %0d: atomic %h CompData ERR carries data %h", id, r.addr, r.data[63:0]));
      sb.atomics_err++;
    end else begin
      if (!sb.no_check.exists(r.line) && !sb.atomic_old_ok(r, r.data[63:0]))
        sb.error($sformatf(
                 "core %0d: atomic op %0d %h returned old value %h, expected %h",
                 id,
                 r.aop,
                 r.addr,
                 r.data[63:0],
                 r.exp_old
                 ));
      sb.atomics++;
    end

    // a dead speculative writer is dropped without a snoop and goes to I
    // when its Abort arrives
    if ((state(r.line) != CL_I) && !(r.tx_live && tx.write_set.exists(r.line)))
      sb.error($sformatf(
               "core %0d: line %h still held in %0d after its atomic", id, r.line, state(r.line)));
    if (r.tx_live) atomic_done.push_back(r.txrec);
    finish(r);
  endfunction

  // The transaction of an atomic answered Comp FAIL was aborted with cause
  // ATOMIC, or by the core's own Abort where the slice sent none, and one that
  // was served had been aborted before it. An Abort with cause ATOMIC comes
  // only with Comp FAIL to an atomic of its transaction, and the first such
  // lookup ends the transaction, so a later atomic of it is served.
  function void atomic_checks();
    foreach (atomic_failed[i]) begin
      bhn_tx_rec t;
      t = atomic_failed[i];
      for (int k = 0; k < i; k++)
      if (atomic_failed[k] == t)
        sb.error($sformatf(
                 "core %0d ts %h: a second atomic of the transaction answered Comp FAIL", id, t.ts
                 ));
      if (t.slice_abort ? (t.slice_cause != `BHN_CAUSE_ATOMIC) : !t.core_abort)
        sb.error($sformatf(
                 "core %0d ts %h: atomic answered Comp FAIL, transaction Abort %0d cause %0d",
                 id,
                 t.ts,
                 t.slice_abort,
                 t.slice_cause
                 ));
    end
    foreach (atomic_done[i]) begin
      if (!atomic_done[i].slice_abort && !atomic_done[i].core_abort)
        sb.error($sformatf(
                 "core %0d ts %h: atomic from a live transaction served, and the transaction was not aborted",
                 id,
                 atomic_done[i].ts
                 ));
    end
    foreach (tx_hist[i]) begin
      bit failed;
      if (!tx_hist[i].slice_abort || (tx_hist[i].slice_cause != `BHN_CAUSE_ATOMIC)) continue;
      failed = 1'b0;
      foreach (atomic_failed[k]) if (atomic_failed[k] == tx_hist[i]) failed = 1'b1;
      if (!failed)
        sb.error($sformatf(
                 "core %0d ts %h: Abort cause ATOMIC, and no atomic of the transaction answered Comp FAIL",
                 id,
                 tx_hist[i].ts
                 ));
    end
  endfunction

  // ==========================================================================
  // Snoops
  // ==========================================================================
  function void recv_snp(snp_flit_t f);
    snp_ent_t e;
    int       wait_for;
    e.f      = f;
    wait_for = (cfg.snp_delay > 0) ? rng.range(cfg.snp_delay + 1) : 0;
    e.t      = now + longint'(wait_for);
    if ((snp_q.size() > 0) && (e.t < snp_q[$].t)) e.t = snp_q[$].t;
    snp_q.push_back(e);
  endfunction

  function void send_fwd(int node, int tag, logic [1:0] grant, line_data_t d);
    for (int b = 0; b < 2; b++)
    mesh.send_c2c(id, mk_dat(`BHN_DAT_COMP_DATA, node, tag, b[0], `BHN_ST_OK, grant, d[b*256+:256]
                  ));
    fwd_sent++;
  endfunction

  function void do_snoop(snp_flit_t f);
    logic       [ 2:0] op;
    logic       [47:0] addr;
    line_t             l;
    int                htag;
    logic       [ 1:0] cur;
    logic       [ 1:0] nxt;
    bit                in_wb;
    line_data_t        d;
    bit                dirty;
    bit                fwd;
    op   = f[`BHN_SNP_OP];
    addr = f[`BHN_SNP_ADDR];
    l    = addr[47:6];
    htag = int'(f[`BHN_SNP_TAG]);

    // lines written by a committing transaction answer once every slice has
    // answered the Commit
    if ((tx.state == TXS_COMMIT) && tx.write_set.exists(l)) begin
      snp_ent_t e;
      e.f = f;
      e.t = now;
      tx_held.push_back(e);
      sb.trace(l, $sformatf("core %0d holds snoop op %0d until its Commit is answered", id, op));
      return;
    end
    if (htag >= 128) sb.tx.note_evidence(id, 1'b1);

    // A live speculatively written line never leaves as data. Only a
    // back-invalidation may reach it, because a losing writer is dropped
    // from the entry without a snoop.
    if (tx_running() && (tx.rec != null) && (tx.rec.outcome == TXO_RUNNING) && tx.write_set.exists(
            l
        )) begin
      if (htag < 128)
        sb.error(
            $sformatf(
            "core %0d: snoop op %0d tag %0d for %h, a line of its live write set", id, op, htag, l
            ));
      tx_doom($sformatf("a snoop of its write-set line %h", l));
      if (op < 4) snp_seen[op[1:0]]++;
      sb.snoop_seen(l, int'(op), htag);
      if (state(l) != CL_I) set_st(l, CL_I);
      dat.delete(l);
      tx.write_set.delete(l);
      tx.written.delete(l);
      mesh.send_rsp(id, mk_rsp(`BHN_RSP_SNP_RESP, id, htag, `BHN_CS_I, 1'b0, 1'b0, {l, 6'b0}));
      return;
    end
    in_wb = wb_st.exists(l);
    cur   = in_wb ? wb_st[l] : state(l);
    d     = in_wb ? wb_dat[l] : (dat.exists(l) ? dat[l] : '0);
    nxt   = cur;
    dirty = (cur == CL_M);
    fwd   = 1'b0;
    if (op < 4) snp_seen[op[1:0]]++;
    sb.trace(l, $sformatf("core %0d snoop op %0d htag %0d in state %0d", id, op, htag, cur));
    sb.snoop_seen(l, int'(op), htag);
    if (ack_pending(l))
      sb.error($sformatf("core %0d: snoop for %h before its CompAck left", id, l));

    case (op)
      `BHN_SNP_INV: nxt = CL_I;
      `BHN_SNP_FWD_SHARED: begin
        if ((cur == CL_E) || (cur == CL_M)) begin
          send_fwd(int'(f[`BHN_SNP_RQ_NODE]), int'(f[`BHN_SNP_RQ_TAG]), `BHN_CS_S, d);
          fwd = 1'b1;
          nxt = CL_S;
        end
      end
      `BHN_SNP_FWD_UNIQUE: begin
        if ((cur == CL_E) || (cur == CL_M)) begin
          send_fwd(int'(f[`BHN_SNP_RQ_NODE]), int'(f[`BHN_SNP_RQ_TAG]), `BHN_CS_E, d);
          fwd = 1'b1;
        end
        nxt = CL_I;
      end
      default: begin
        sb.error($sformatf("core %0d: snoop op %0d", id, op));
        return;
      end
    endcase

    // dirty data always goes home
    if (dirty) send_line(`BHN_DAT_SNP_DATA, id, htag, `BHN_CS_I, d);
    mesh.send_rsp(
        id, mk_rsp(
        `BHN_RSP_SNP_RESP, id, htag, (nxt == CL_I) ? `BHN_CS_I : `BHN_CS_S, fwd, dirty, {l, 6'b0}));

    if ((nxt == CL_I) && (cur != CL_I) && tx_running() && tx.read_set.exists(
            l
        ) && (tx.state != TXS_COMMIT))
      tx_doom($sformatf("the invalidation of its read-set line %h", l));
    if (nxt != cur) begin
      if (busy.exists(l) && pend.exists(busy[l])) begin
        pend[busy[l]].snooped = 1'b1;
        if (nxt == CL_I) pend[busy[l]].lost = 1'b1;
      end
      if (in_wb) wb_st[l] = nxt;
      else set_st(l, nxt);
    end
    if (nxt == CL_I) sb.unname(id, l);
  endfunction
endclass
