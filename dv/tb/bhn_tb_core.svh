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
  logic       [1:0] st            [line_t];
  line_data_t       dat           [line_t];
  bit               poison        [line_t];

  // write-back buffer
  // A line leaves the cache when its WriteBack is sent, and it serves snoops
  // from here until the WriteBack ends.
  logic       [1:0] wb_st         [line_t];
  line_data_t       wb_dat        [line_t];

  // requests
  bhn_req           pend          [   int];
  int               busy          [line_t];
  bhn_req           retry_q       [     $];
  int               reads_out;
  int               next_tag;

  // queues
  core_op_t         op_q          [     $];
  snp_ent_t         snp_q         [     $];
  ack_ent_t         ack_q         [     $];

  // test controls
  bit               snp_hold;
  bit               ack_hold;
  bit               lenient;  // answers to unknown tags are dropped

  // records for directed tests
  rsp_flit_t        rsp_log       [     $];
  int               snp_seen      [     4];
  int               fwd_sent;
  logic       [1:0] last_grant    [line_t];
  longint           last_fill_time;
  longint           retry_wait_max;
  longint           retry_start   [   int];

  // transaction
  bhn_tx_ctx        tx;
  bhn_tx_rec        tx_hist       [     $];
  abort_ent_t       abort_log     [     $];
  longint           aack_q        [     $];
  snp_ent_t         tx_held       [     $];
  bit               abort_ack_hold;
  bit               remote_commit_fail;
  longint           remote_abort_at;

  // transactions that sent a far atomic while live, and how it was answered
  bhn_tx_rec        atomic_live   [     $];
  bhn_tx_rec        atomic_failed [     $];
  bhn_tx_rec        atomic_done   [     $];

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
  function logic [1:0] state(line_t line);
    if (st.exists(line)) return st[line];
    return CL_I;
  endfunction

  function void set_st(line_t line, logic [1:0] new_state);
    sb.trace(line, $sformatf("core %0d state %0d -> %0d", id, state(line), new_state));
    if (new_state == CL_I) begin
      st.delete(line);
      poison.delete(line);
    end else begin
      st[line] = new_state;
    end
    sb.set_state(id, line, new_state);
  endfunction

  // Lines held in the cache, not counting lines waiting in the write-back
  // buffer, plus fills on their way
  function int used();
    return reads_out + st.num();
  endfunction

  function bit write_back(line_t line);
    if (issue(`BHN_OP_WRITE_BACK, line, 1'b0) == null) return 1'b0;
    wb_dat[line] = dat[line];
    wb_st[line]  = CL_M;
    set_st(line, CL_I);
    dat.delete(line);
    return 1'b1;
  endfunction

  function void do_store(line_t line);
    dat[line] = sb.store(id, line);
    poison.delete(line);
    set_st(line, CL_M);
  endfunction

  function void push_op(op_kind_e kind, line_t line);
    core_op_t operation;
    operation.kind = kind;
    operation.line = line;
    op_q.push_back(operation);
  endfunction

  function bit ack_pending(line_t line);
    foreach (ack_q[i]) if (ack_q[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Request issue
  // ==========================================================================
  // Tags from RAW_TAG up are left to requests that a test sends as given
  localparam int RAW_TAG = 240;

  function int alloc_tag();
    for (int n = 0; n < RAW_TAG; n++) begin
      int tag;
      tag = (next_tag + n) % RAW_TAG;
      if (!pend.exists(tag)) begin
        next_tag = (tag + 1) % RAW_TAG;
        return tag;
      end
    end
    return -1;
  endfunction

  function void send_req(bhn_req req);
    mesh.send_req(id, mk_req(req.op, id, req.tag, req.addr, req.granted));
  endfunction

  // A request of this core on a free tag, or null when every tag is in use
  function bhn_req new_req(logic [4:0] op, logic [47:0] addr);
    bhn_req req;
    int     tag;
    tag = alloc_tag();
    if (tag < 0) return null;
    req         = new;
    req.op      = op;
    req.tag     = tag;
    req.addr    = addr;
    req.t_issue = now;
    req.core    = id;
    return req;
  endfunction

  function bhn_req issue(logic [4:0] op, line_t line, bit store_after);
    bhn_req req;
    int     tag;
    req = new_req(op, {line, 6'b0});
    if (req == null) return null;
    tag             = req.tag;
    req.line        = line;
    req.store_after = store_after;
    sb.req_start(req);
    pend[tag]  = req;
    busy[line] = tag;
    sb.trace(line, $sformatf("core %0d sends %s tag %0d", id, op_name(op), tag));
    if ((op == `BHN_OP_READ_SHARED) || (op == `BHN_OP_READ_UNIQUE) || (op == `BHN_OP_UPGRADE) ||
        is_tx_req(op))
      reads_out++;

    // conflict model
    if (is_tx_req(op)) begin
      req.txrec = tx.rec;
      req.iv    = sb.tx.open_iv(id, line, 1'b1, is_write_req(op), tx.rec);
      req.dec   = sb.tx.dec_open(id, line, is_write_req(op),
                               (op == `BHN_OP_TX_REG_READ) || (op == `BHN_OP_TX_REG_WRITE), tx.rec);
      sb.tx_line[line] = 1'b1;
      tx.out++;
      if ((op == `BHN_OP_TX_READ_SH) || (op == `BHN_OP_TX_READ_UN)) sb.tx.note_evidence(id, 1'b0);
    end else if ((op == `BHN_OP_READ_SHARED) || is_write_req(op)) begin
      req.iv = sb.tx.open_iv(id, line, 1'b0, is_write_req(op), null);
    end
    if (op == `BHN_OP_EVICT) sb.tx.note_evidence(id, 1'b1);
    send_req(req);
    return req;
  endfunction

  // Requests that a test sends as given, outside the cache model
  function void raw_req(logic [4:0] op, int src, int tag, logic [47:0] addr, bit granted,
                        bit answered = 1'b1);
    bhn_req req;
    if (answered && (src == id) && !pend.exists(tag)) begin
      req         = new;
      req.op      = op;
      req.tag     = tag;
      req.addr    = addr;
      req.line    = addr[47:6];
      req.raw     = 1'b1;
      req.t_issue = now;
      pend[tag]   = req;
    end
    mesh.send_req(id, mk_req(op, src, tag, addr, granted));
  endfunction

  // Pick a victim that has no request of its own and send it away
  function bit make_room();
    line_t candidates[$];
    line_t own [$];
    line_t victim;
    foreach (st[line]) begin
      if (busy.exists(line)) continue;
      if (tx_running() && in_tx_set(line)) own.push_back(line);
      else candidates.push_back(line);
    end

    // When only lines of the read or write set are left, the core aborts its
    // transaction with cause EVICT before any of them leaves.
    if ((candidates.size() == 0) && (own.size() > 0) && (tx.state == TXS_LIVE)) begin
      tx_kill(TXO_SELF, `BHN_CAUSE_EVICT, 1'b1);
      return 1'b0;
    end
    if (candidates.size() == 0) return 1'b0;
    victim = candidates[rng.range(candidates.size())];
    if (st[victim] == CL_M) begin
      if (!write_back(victim)) return 1'b0;
    end else begin
      set_st(victim, CL_I);
      if (issue(`BHN_OP_EVICT, victim, 1'b0) == null) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit issue_read(logic [4:0] op, line_t line, bit store_after);
    if (reads_out >= cfg.max_reads) return 1'b0;
    if (used() >= cfg.capacity) begin
      void'(make_room());
      return 1'b0;
    end
    return issue(op, line, store_after) != null;
  endfunction

  function bit try_op(core_op_t operation);
    logic  [1:0] cur;
    line_t       line;
    line = operation.line;
    if (operation.atomic) return try_atomic(operation);

    // speculative ops of a dead transaction dropped up to its end
    if (tx.skip) begin
      case (operation.kind)
        OP_TX_BEGIN: tx.skip = 1'b0;
        OP_TX_LOAD, OP_TX_STORE: return 1'b1;
        OP_TX_COMMIT, OP_TX_ABORT: begin
          tx.skip = 1'b0;
          return 1'b1;
        end
        default: ;
      endcase
    end
    case (operation.kind)
      OP_TX_BEGIN:  return tx_try_begin(operation);
      OP_TX_COMMIT: return tx_try_commit();
      OP_TX_ABORT:  return tx_try_abort();
      OP_TX_LOAD:   return tx_try_access(line, 1'b0, operation.data_read);
      OP_TX_STORE:  return tx_try_access(line, 1'b1, operation.data_read);
      default:      ;
    endcase

    // plain ops on the lines of the running transaction
    if (tx_running() && in_tx_set(line)) begin
      if (tx.state != TXS_LIVE) return 1'b0;
      case (operation.kind)
        OP_LOAD:   return tx_try_access(line, 1'b0, 1'b0);
        OP_STORE:  return tx_try_access(line, 1'b1, 1'b0);
        OP_WCLEAN: if (tx.write_set.exists(line)) return 1'b1;
        default: begin
          if (busy.exists(line)) return 1'b0;
          tx_kill(TXO_SELF, `BHN_CAUSE_EVICT, 1'b1);
        end
      endcase
    end

    if (busy.exists(line)) return 1'b0;
    cur = state(line);
    case (operation.kind)
      OP_LOAD: begin
        if (cur != CL_I) begin
          if (!poison.exists(line)) sb.check_value(id, line, dat[line], "load");
          sb.loads++;
          return 1'b1;
        end
        return issue_read(`BHN_OP_READ_SHARED, line, 1'b0);
      end
      OP_STORE: begin
        if ((cur == CL_E) || (cur == CL_M)) begin
          do_store(line);
          return 1'b1;
        end
        if (cur == CL_S) begin
          if (reads_out >= cfg.max_reads) return 1'b0;
          return issue(`BHN_OP_UPGRADE, line, 1'b1) != null;
        end
        return issue_read(`BHN_OP_READ_UNIQUE, line, 1'b1);
      end
      OP_WCLEAN: begin
        if (cur == CL_M) return issue(`BHN_OP_WRITE_CLEAN, line, 1'b0) != null;
        return 1'b1;
      end
      default: begin
        if (cur == CL_M) return write_back(line);
        if (cur != CL_I) begin
          set_st(line, CL_I);
          return issue(`BHN_OP_EVICT, line, 1'b0) != null;
        end
        return 1'b1;
      end
    endcase
  endfunction

  // ==========================================================================
  // Per-cycle work
  // ==========================================================================
  function void tick(longint cycle);
    now = cycle;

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

    // program order issue, at most two per cycle
    for (int n = 0; n < 2; n++) begin
      if (op_q.size() == 0) break;
      if (!try_op(op_q[0])) break;
      void'(op_q.pop_front());
    end
  endfunction

  // ==========================================================================
  // Inbound RSP
  // ==========================================================================
  function void finish(bhn_req req);
    if (req.ctl) begin
      pend.delete(req.tag);
      return;
    end
    if (is_tx_req(req.op) && !req.raw) tx.out--;
    if ((req.iv != null) && !req.iv.is_tx) req.iv.t1 = now;
    if (!req.raw) sb.req_end(req);
    if ((req.op == `BHN_OP_EVICT) || (req.op == `BHN_OP_WRITE_BACK)) sb.unname(id, req.line);
    pend.delete(req.tag);
    if (busy.exists(req.line) && (busy[req.line] == req.tag)) busy.delete(req.line);
  endfunction

  function void recv_rsp(rsp_flit_t flit);
    logic   [3:0] op;
    int           tag;
    bhn_req       req;
    op  = flit[`BHN_RSP_OP];
    tag = int'(flit[`BHN_RSP_TAG]);
    if (pend.exists(tag))
      sb.trace(pend[tag].line, $sformatf(
               "core %0d gets RSP op %0h status %0d tag %0d", id, op, flit[`BHN_RSP_STATUS], tag));
    rsp_log.push_back(flit);
    if (rsp_log.size() > 512) void'(rsp_log.pop_front());
    if (flit[`BHN_RSP_NODE] != 6'(id))
      sb.error($sformatf("core %0d got RSP for node %0d", id, flit[`BHN_RSP_NODE]));

    // credit grant
    if (op == `BHN_RSP_CRD_GRANT) begin
      if ((flit[`BHN_RSP_TAG] != 0) || (flit[`BHN_RSP_ADDR] != 0))
        sb.error($sformatf("core %0d: CreditGrant with tag %0d addr %h", id, flit[`BHN_RSP_TAG],
                           flit[`BHN_RSP_ADDR]));
      sb.grants++;
      if (retry_q.size() == 0) begin
        sb.error($sformatf("core %0d: CreditGrant with no retried request", id));
        mesh.send_req(id, mk_req(`BHN_OP_CREDIT_RET, id, 0, '0, 1'b1));
        return;
      end
      req = retry_q.pop_front();
      if (retry_start.exists(req.tag)) begin
        if (now - retry_start[req.tag] > retry_wait_max)
          retry_wait_max = now - retry_start[req.tag];
        retry_start.delete(req.tag);
      end

      // grant returned for a dropped request
      if (!req.raw && !req.atomic && (req.op != `BHN_OP_WRITE_BACK) &&
          (req.op != `BHN_OP_WRITE_CLEAN) &&
          (is_tx_req(req.op) ? !tx_req_live(req) : rng.pct(cfg.crd_ret_pct))) begin
        sb.trace(req.line, $sformatf("core %0d returns the grant for tag %0d", id, req.tag));
        mesh.send_req(id, mk_req(`BHN_OP_CREDIT_RET, id, 0, '0, 1'b1));
        sb.credit_returns++;
        reads_out--;
        finish(req);
        return;
      end

      req.retried = 1'b0;
      req.granted = 1'b1;
      sb.trace(req.line, $sformatf("core %0d resends %s tag %0d with its grant", id, op_name(req.op),
                                 req.tag));
      send_req(req);
      return;
    end

    if (!pend.exists(tag)) begin
      if (!lenient && (tag < RAW_TAG))
        sb.error($sformatf("core %0d: RSP op %0h for unknown tag %0d", id, op, tag));
      return;
    end
    req = pend[tag];

    // The Comp of TxBegin, Commit and Abort carries address zero (Bayburt-HN
    // Interface Specification, section 7.2).
    if (req.ctl && (flit[`BHN_RSP_ADDR] != 0))
      sb.error($sformatf("core %0d: Comp to %s tag %0d carries addr %h", id, op_name(req.op), tag,
                         flit[`BHN_RSP_ADDR]));
    if (!req.raw && !req.ctl && (flit[`BHN_RSP_ADDR] != req.addr))
      sb.error($sformatf("core %0d: RSP op %0h tag %0d carries addr %h, request had %h", id, op,
                         tag, flit[`BHN_RSP_ADDR], req.addr));

    if (req.ctl) begin
      recv_ctl(req, flit);
      return;
    end

    if (op == `BHN_RSP_RETRY_ACK) begin
      if (req.retried) sb.error($sformatf("core %0d: second RetryAck tag %0d", id, tag));
      if (req.op == `BHN_OP_EVICT) sb.error($sformatf("core %0d: Evict answered RetryAck", id));
      req.retried      = 1'b1;
      retry_start[tag] = now;
      retry_q.push_back(req);
      sb.retries++;
      return;
    end

    if (req.raw) begin
      if (op == `BHN_RSP_COMP) begin
        if (flit[`BHN_RSP_STATUS] == `BHN_ST_NOTSUP) sb.notsup++;
        finish(req);
      end
      return;
    end

    if (req.retried) sb.error($sformatf("core %0d: answer to tag %0d while retried", id, tag));

    if (req.atomic) recv_atomic_rsp(req, flit);
    else if (op == `BHN_RSP_COMP) recv_comp(req, flit);
    else if (op == `BHN_RSP_COMP_DBID) recv_dbid(req, flit);
    else sb.error($sformatf("core %0d: unexpected RSP op %0h tag %0d", id, op, tag));
  endfunction

  function void recv_comp(bhn_req req, rsp_flit_t flit);
    logic   [1:0] status;
    line_t        line;
    bhn_req       again;
    status = flit[`BHN_RSP_STATUS];
    line   = req.line;
    case (req.op)
      `BHN_OP_UPGRADE: begin
        reads_out--;
        if (status == `BHN_ST_OK) begin
          if (flit[`BHN_RSP_STATE] != `BHN_CS_E)
            sb.error($sformatf("core %0d: Upgrade OK with state %0d", id, flit[`BHN_RSP_STATE]));
          if (state(line) != CL_S)
            sb.error($sformatf("core %0d: Upgrade OK for %h but the line was invalidated", id,
                               line));
          dat[line] = dat.exists(line) ? dat[line] : sb.gold(line);
          set_st(line, CL_E);
          last_grant[line] = CL_E;
          sb.decide(req, `BHN_CS_E);
          sb.note_single_owner(line);
          sb.tx.grant(id, line, 1'b1, 1'b0);
          if (req.store_after) do_store(line);
          send_ack(req);
        end else if (status == `BHN_ST_FAIL) begin
          sb.upgrade_fail++;

          // A coarse entry fails every Upgrade, so a core that still holds S
          // keeps it and reads again. The model accepts this while the line
          // may have been coarse at any time during the request.
          if (state(line) != CL_I) begin
            if (req.maybe_coarse) sb.upgrade_fail_held++;
            else
              sb.error($sformatf("core %0d: Upgrade FAIL for %h while the core still holds it",
                                 id, line));
          end
          finish(req);
          again = issue(`BHN_OP_READ_UNIQUE, line, req.store_after);
          if (again != null) again.reread = (state(line) != CL_I);
        end else begin
          sb.error($sformatf("core %0d: Upgrade status %0d", id, status));
          finish(req);
        end
      end
      `BHN_OP_WRITE_BACK: begin
        if (status != `BHN_ST_OK) sb.error($sformatf("core %0d: WriteBack status %0d", id, status));
        if (!req.snooped)
          sb.error($sformatf("core %0d: WriteBack %h answered Comp while still the owner", id,
                             line));
        sb.wb_nodata++;
        wb_st.delete(line);
        wb_dat.delete(line);
        finish(req);
      end
      `BHN_OP_WRITE_CLEAN: begin
        if (status != `BHN_ST_OK)
          sb.error($sformatf("core %0d: WriteClean status %0d", id, status));
        if (!req.snooped)
          sb.error($sformatf("core %0d: WriteClean %h answered Comp while still the owner", id,
                             line));
        sb.wb_nodata++;
        finish(req);
      end
      `BHN_OP_EVICT: begin
        if (status != `BHN_ST_OK) sb.error($sformatf("core %0d: Evict status %0d", id, status));
        finish(req);
      end
      `BHN_OP_TX_READ_SH, `BHN_OP_TX_READ_UN, `BHN_OP_TX_REG_READ, `BHN_OP_TX_REG_WRITE:
        recv_tx_comp(req, flit);
      default: begin
        sb.error($sformatf("core %0d: Comp status %0d for %s %h", id, status, op_name(req.op),
                           line));
        if ((req.op == `BHN_OP_READ_SHARED) || (req.op == `BHN_OP_READ_UNIQUE)) reads_out--;
        finish(req);
      end
    endcase
  endfunction

  function void recv_dbid(bhn_req req, rsp_flit_t flit);
    int    dbid;
    line_t line;
    line = req.line;
    dbid = int'(flit[`BHN_RSP_DBID]);
    if ((req.op != `BHN_OP_WRITE_BACK) && (req.op != `BHN_OP_WRITE_CLEAN)) begin
      sb.error($sformatf("core %0d: CompDBID for %s", id, op_name(req.op)));
      return;
    end
    if (req.op == `BHN_OP_WRITE_BACK) begin
      if (req.snooped || !wb_st.exists(line) || (wb_st[line] != CL_M))
        sb.error($sformatf("core %0d: CompDBID for %h after the core lost ownership", id, line));
      send_line(`BHN_DAT_WRITE_DATA, id, dbid, `BHN_CS_I, wb_dat.exists(line) ? wb_dat[line] : '0);
      wb_st.delete(line);
      wb_dat.delete(line);
    end else begin
      if (req.snooped || (state(line) != CL_M))
        sb.error($sformatf("core %0d: CompDBID for %h after the core lost ownership", id, line));
      send_line(`BHN_DAT_WRITE_DATA, id, dbid, `BHN_CS_I, dat.exists(line) ? dat[line] : '0);
      set_st(line, CL_E);
    end
    finish(req);
  endfunction

  // Two beats of one line home
  function void send_line(logic [2:0] op, int node, int tag, logic [1:0] grant, line_data_t data);
    mesh.home_lines++;
    send_beats(op, node, tag, grant, data);
  endfunction

  function void send_beats(logic [2:0] op, int node, int tag, logic [1:0] grant, line_data_t data);
    for (int b = 0; b < 2; b++)
      mesh.send_dat(id, mk_dat(op, node, tag, b[0], `BHN_ST_OK, grant, data[b*256+:256]));
  endfunction

  function void send_ack(bhn_req req);
    ack_ent_t entry;
    entry.f    = mk_rsp(`BHN_RSP_COMP_ACK, id, req.tag, `BHN_CS_I, 1'b0, 1'b0, {req.line, 6'b0});
    entry.t    = now + longint'(cfg.ack_delay);
    entry.tag  = req.tag;
    entry.line = req.line;
    ack_q.push_back(entry);
  endfunction

  // ==========================================================================
  // Inbound DAT
  // ==========================================================================
  function void recv_dat(dat_flit_t flit);
    int     tag;
    bhn_req req;
    line_t  line;
    tag = int'(flit[`BHN_DAT_TAG]);
    if (flit[`BHN_DAT_OP] != `BHN_DAT_COMP_DATA) begin
      sb.error($sformatf("core %0d: DAT op %0d", id, flit[`BHN_DAT_OP]));
      return;
    end
    if (!pend.exists(tag)) begin
      if (!lenient && (tag < RAW_TAG))
        sb.error($sformatf("core %0d: CompData for unknown tag %0d", id, tag));
      return;
    end
    req = pend[tag];
    if (req.raw) begin
      if (flit[`BHN_DAT_BEAT]) finish(req);
      return;
    end
    if (req.atomic) begin
      recv_atomic_dat(req, flit);
      return;
    end
    if ((req.op != `BHN_OP_READ_SHARED) && (req.op != `BHN_OP_READ_UNIQUE) &&
        (req.op != `BHN_OP_TX_READ_SH) && (req.op != `BHN_OP_TX_READ_UN) || req.retried ||
        (req.beats >= 2)) begin
      sb.error($sformatf("core %0d: CompData tag %0d for %s", id, tag, op_name(req.op)));
      return;
    end
    if (!take_beat(req, flit)) return;

    // whole line in
    line = req.line;
    sb.trace(line, $sformatf("core %0d filled state %0d status %0d data %h..", id, req.dstate,
                          req.dstatus, req.data[63:0]));
    reads_out--;
    sb.fills++;
    sb.fill_latency += now - req.t_issue;
    if ((mesh.mem != null) && mesh.mem.ar_time.exists(line) && mesh.mem.r_time.exists(line) &&
        (mesh.mem.ar_time[line] >= req.t_issue)) begin
      sb.to_ar_latency += mesh.mem.ar_time[line] - req.t_issue;
      sb.from_r_latency += now - mesh.mem.r_time[line];
      sb.mem_fills++;
    end
    last_fill_time = now;
    if ((req.dstate != `BHN_CS_S) && (req.dstate != `BHN_CS_E))
      sb.error($sformatf("core %0d: CompData state %0d", id, req.dstate));
    if (((req.op == `BHN_OP_READ_UNIQUE) || (req.op == `BHN_OP_TX_READ_UN)) &&
        (req.dstate != `BHN_CS_E))
      sb.error($sformatf("core %0d: %s granted state %0d", id, op_name(req.op), req.dstate));
    if ((state(line) != CL_I) && !(req.reread && (state(line) == CL_S)))
      sb.error($sformatf("core %0d: fill of %h already held", id, line));

    // a write registration granted after its transaction died is dropped
    // once acknowledged
    if (is_tx_req(req.op)) sb.tx.dec_close(req.dec, 1'b1, req.contended);
    if (req.discard) begin
      if (req.dstatus == `BHN_ST_OK) sb.check_value(id, line, req.data, "late fill");
      sb.trace(line, $sformatf("core %0d drops the late grant of tag %0d", id, req.tag));
      if (state(line) != CL_I) set_st(line, CL_I);
      dat.delete(line);
      send_ack(req);
      return;
    end
    dat[line] = req.data;
    if (req.dstatus == `BHN_ST_OK) begin
      sb.check_value(id, line, req.data, "fill");
    end else begin
      if (req.dstatus != `BHN_ST_ERR)
        sb.error($sformatf("core %0d: CompData status %0d", id, req.dstatus));
      sb.fills_err++;
      poison[line] = 1'b1;
    end
    last_grant[line] = (req.dstate == `BHN_CS_E) ? CL_E : CL_S;
    set_st(line, last_grant[line]);
    sb.decide(req, req.dstate);
    if (req.dstate == `BHN_CS_E) sb.note_single_owner(line);
    if (is_tx_req(req.op)) begin
      tx.touched[line] = 1'b1;
      if (tx_req_live(req)) begin
        tx_register(line, req.op == `BHN_OP_TX_READ_UN);
        if (req.store_after) spec_store(line);
      end
    end else begin
      sb.tx.grant(id, line, req.op == `BHN_OP_READ_UNIQUE, 1'b0);
      if (tx_running()) tx.touched[line] = 1'b1;
      if (req.store_after) do_store(line);
    end
    send_ack(req);
  endfunction

  // Collect one CompData beat, and return 1 once the whole line is in
  function bit take_beat(bhn_req req, dat_flit_t flit);
    int beat;
    beat = int'(flit[`BHN_DAT_BEAT]);
    if (beat != req.beats)
      sb.error($sformatf("core %0d: CompData beat %0d out of order", id, beat));
    if (req.beats == 0) begin
      req.dstate  = flit[`BHN_DAT_STATE];
      req.dstatus = flit[`BHN_DAT_STATUS];
    end else if ((req.dstate != flit[`BHN_DAT_STATE]) ||
                 (req.dstatus != flit[`BHN_DAT_STATUS])) begin
      sb.error($sformatf("core %0d: CompData beats disagree on state or status", id));
    end
    req.data[beat*256+:256] = flit[`BHN_DAT_DATA];
    req.beats++;
    return req.beats >= 2;
  endfunction

  // ==========================================================================
  // Transactions
  // ==========================================================================
  function bit tx_running();
    return (tx.state == TXS_BEGIN) || (tx.state == TXS_LIVE) || (tx.state == TXS_COMMIT);
  endfunction

  function bit in_tx_set(line_t line);
    return tx.read_set.exists(line) || tx.write_set.exists(line);
  endfunction

  function bit tx_req_live(bhn_req req);
    return (req.txrec != null) && (req.txrec == tx.rec) && (tx.state == TXS_LIVE) &&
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

  function void tx_register(line_t line, bit write);
    sb.tx.grant(id, line, write, 1'b1);
    sb.tx.add_set(id, line, write);
    if (write) tx.write_set[line] = 1'b1;
    else tx.read_set[line] = 1'b1;
  endfunction

  function void spec_store(line_t line);
    dat[line] = rng.line_data();
    poison.delete(line);
    tx.written[line] = 1'b1;
    sb.trace(line, $sformatf("core %0d stores %h.. speculatively", id, dat[line][63:0]));
    set_st(line, CL_M);
  endfunction

  // TxBegin, Commit and Abort carry no line and need no tracker
  function bhn_req send_ctl(logic [4:0] op, logic [47:0] addr);
    bhn_req req;
    req = new_req(op, addr);
    if (req == null) return null;
    req.ctl       = 1'b1;
    req.txrec     = tx.rec;
    pend[req.tag] = req;
    tx.here_owed++;
    mesh.send_req(id, mk_req(op, id, req.tag, addr, 1'b0));
    return req;
  endfunction

  // Lines written or registered for writing leave without a message, and
  // write registrations still in flight are dropped when granted
  function void tx_discard();
    foreach (tx.write_set[line]) begin
      if (state(line) != CL_I) begin
        sb.trace(line, $sformatf("core %0d discards its speculative line", id));
        set_st(line, CL_I);
      end
      dat.delete(line);
    end
    foreach (pend[tag])
      if ((pend[tag].op == `BHN_OP_TX_READ_UN) || (pend[tag].op == `BHN_OP_TX_REG_WRITE))
        pend[tag].discard = 1'b1;
    tx.write_set.delete();
    tx.written.delete();
    tx.read_set.delete();
  endfunction

  // The core ends its transaction, after its own abort (send_here) or one
  // decided by this slice or by another slice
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
    sb.note($sformatf("core %0d ts %h epoch %0d ends: outcome %0d cause %0d", id, tx.rec.ts,
                      tx.rec.epoch, outcome, cause));
  endfunction

  function bit tx_try_begin(core_op_t operation);
    bhn_tx_rec rec;
    if ((tx.state != TXS_IDLE) || (tx.out > 0) || atomic_pending()) return 1'b0;
    rec         = new;
    rec.core    = id;
    rec.ts      = operation.auto_ts ? 32'(cfg.ts_base) + 32'(now) : operation.ts;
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
    foreach (st[line]) tx.touched[line] = 1'b1;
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

  // Speculative load or store (Bayburt-HN Interface Specification, section
  // 8.4). A registered line lost to a snoop stalls the core until the Abort
  // that the slice owes arrives.
  function bit tx_try_access(line_t line, bit store, bit data_read);
    logic [1:0] cur;
    if (tx.state == TXS_BEGIN) return 1'b0;
    if (tx.state != TXS_LIVE) begin
      sb.error($sformatf("core %0d: speculative access to %h outside a transaction", id, line));
      return 1'b1;
    end
    if (busy.exists(line)) return 1'b0;
    cur = state(line);
    if (!store) begin
      if (in_tx_set(line)) begin
        if (cur == CL_I) return 1'b0;
        if (!tx.written.exists(line) && !poison.exists(line))
          sb.check_value(id, line, dat[line], "tx load");
        sb.loads++;
        return 1'b1;
      end
      if ((cur == CL_I) || data_read) return tx_issue_read(`BHN_OP_TX_READ_SH, line, 1'b0, cur);
      if (reads_out >= cfg.max_reads) return 1'b0;
      return issue(`BHN_OP_TX_REG_READ, line, 1'b0) != null;
    end
    if (tx.write_set.exists(line)) begin
      if (cur == CL_I) return 1'b0;
      spec_store(line);
      return 1'b1;
    end
    if (tx.read_set.exists(line) && (cur == CL_I)) return 1'b0;
    if ((cur == CL_I) || data_read) return tx_issue_read(`BHN_OP_TX_READ_UN, line, 1'b1, cur);

    // memory must hold the committed data before the first speculative store
    if (cur == CL_M) begin
      void'(issue(`BHN_OP_WRITE_CLEAN, line, 1'b0));
      return 1'b0;
    end
    if (reads_out >= cfg.max_reads) return 1'b0;
    return issue(`BHN_OP_TX_REG_WRITE, line, 1'b1) != null;
  endfunction

  function bit tx_issue_read(logic [4:0] op, line_t line, bit store_after, logic [1:0] cur);
    bhn_req req;
    if (reads_out >= cfg.max_reads) return 1'b0;
    if ((cur == CL_I) && (used() >= cfg.capacity)) begin
      void'(make_room());
      return 1'b0;
    end
    req = issue(op, line, store_after);
    if (req == null) return 1'b0;
    req.reread = (cur != CL_I);
    return 1'b1;
  endfunction

  function void tx_step();
    case (tx.state)
      TXS_BEGIN: begin
        if ((tx.here_owed == 0) && (now >= tx.remote_at)) begin
          tx.state = TXS_LIVE;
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
        foreach (tx.written[line]) begin
          if (state(line) != CL_M) sb.error($sformatf("core %0d: written line %h lost", id, line));
          else sb.commit_store(id, line, dat[line]);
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
  function void recv_ctl(bhn_req req, rsp_flit_t flit);
    logic      [3:0] op;
    logic      [1:0] status;
    bhn_tx_rec       rec;
    op     = flit[`BHN_RSP_OP];
    status = flit[`BHN_RSP_STATUS];
    rec    = req.txrec;
    finish(req);
    tx.here_owed--;
    if (op != `BHN_RSP_COMP) begin
      sb.error($sformatf("core %0d: %s answered op %0h", id, op_name(req.op), op));
      return;
    end
    case (req.op)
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

  // Comp to a transactional request (Bayburt-HN Interface Specification,
  // section 8.4)
  function void recv_tx_comp(bhn_req req, rsp_flit_t flit);
    logic     [1:0] status;
    line_t          line;
    bit             live;
    core_op_t       again;
    status = flit[`BHN_RSP_STATUS];
    line   = req.line;
    live   = tx_req_live(req);
    reads_out--;
    sb.tx.dec_close(req.dec, status == `BHN_ST_OK, req.contended);

    // A request type not built yet ends the transaction by a self-abort, so
    // TxBegin, Commit and Abort keep running. The test fails at its end.
    if (status == `BHN_ST_NOTSUP) begin
      sb.tx.notsup_req++;
      finish(req);
      if (live) tx_kill(TXO_SELF, `BHN_CAUSE_SELF, 1'b1);
      return;
    end
    if ((req.op == `BHN_OP_TX_READ_SH) || (req.op == `BHN_OP_TX_READ_UN)) begin
      if (status != `BHN_ST_FAIL) begin
        sb.error($sformatf("core %0d: %s %h answered Comp status %0d", id, op_name(req.op), line,
                           status));
        finish(req);
        return;
      end

      // a failed data read means the transaction has aborted here
      finish(req);
      if (live) begin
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
    again.kind      = (req.op == `BHN_OP_TX_REG_WRITE) ? OP_TX_STORE : OP_TX_LOAD;
    again.line      = line;
    again.data_read = 1'b1;
    if (status == `BHN_ST_OK) begin
      if ((req.op == `BHN_OP_TX_REG_WRITE) && (flit[`BHN_RSP_STATE] != `BHN_CS_E))
        sb.error($sformatf("core %0d: TxRegWrite OK with state %0d", id, flit[`BHN_RSP_STATE]));
      if ((req.op == `BHN_OP_TX_REG_READ) && (flit[`BHN_RSP_STATE] != `BHN_CS_I))
        sb.error($sformatf("core %0d: TxRegRead OK with state %0d", id, flit[`BHN_RSP_STATE]));
      send_ack(req);
      if (req.discard) begin
        if (state(line) != CL_I) set_st(line, CL_I);
        dat.delete(line);
      end else if (state(line) == CL_I) begin
        // a copy invalidated meanwhile makes the grant count as failed
        if (live) op_q.push_front(again);
      end else if (live) begin
        if (req.op == `BHN_OP_TX_REG_WRITE) begin
          set_st(line, CL_E);
          last_grant[line] = CL_E;
          sb.note_single_owner(line);
        end
        tx_register(line, req.op == `BHN_OP_TX_REG_WRITE);
        if (req.store_after) spec_store(line);
      end
    end else if (status == `BHN_ST_FAIL) begin
      finish(req);
      if (live) op_q.push_front(again);
    end else begin
      sb.error($sformatf("core %0d: %s %h answered status %0d", id, op_name(req.op), line, status));
      finish(req);
    end
  endfunction

  // Abort from the slice (Bayburt-HN Interface Specification, section 9.6)
  function void recv_abort(snp_flit_t flit);
    logic       [3:0] cause;
    int               epoch;
    bhn_tx_rec        record;
    bhn_tx_rec        prev;
    abort_ent_t       entry;
    line_t            touched[$];
    cause       = flit[`BHN_SNP_CAUSE];
    epoch       = int'(flit[`BHN_SNP_EPOCH]);
    entry.t     = now;
    entry.cause = cause;
    entry.epoch = epoch;
    abort_log.push_back(entry);
    aack_q.push_back(now + longint'(cfg.abort_ack_delay));
    if ((cause != `BHN_CAUSE_CONFLICT) && (cause != `BHN_CAUSE_CAPACITY) &&
        (cause != `BHN_CAUSE_ATOMIC) && (cause != `BHN_CAUSE_DMA))
      sb.error($sformatf("core %0d: Abort with cause %0d", id, cause));
    if ((cause == `BHN_CAUSE_DMA) && (now > sb.dma_until))
      sb.error($sformatf("core %0d: Abort cause DMA with no DMA access", id));

    // An Abort for the epoch before may still arrive after the core ended
    // that transaction by its own Abort and began the next
    record = tx_last();
    prev   = (tx_hist.size() > 1) ? tx_hist[tx_hist.size()-2] : null;
    if ((record != null) && (record.epoch != epoch || record.outcome == TXO_NOTSUP) &&
        (prev != null) &&
        (prev.epoch == epoch) && prev.core_abort && !prev.slice_abort)
      record = prev;
    if ((record == null) || (record.outcome == TXO_NOTSUP)) begin
      sb.error($sformatf("core %0d: Abort epoch %0d cause %0d with no transaction", id, epoch,
                         cause));
      return;
    end
    if (record.epoch != epoch) begin
      sb.error($sformatf("core %0d: Abort epoch %0d, its transaction runs in epoch %0d", id, epoch,
                         record.epoch));
      return;
    end
    if ((cause == `BHN_CAUSE_ATOMIC) && !sent_atomic_live(record))
      sb.error($sformatf("core %0d: Abort cause ATOMIC for epoch %0d, which sent no far atomic",
                         id, epoch));
    if (record.slice_abort) begin
      sb.error($sformatf("core %0d: second Abort for epoch %0d", id, epoch));
      return;
    end
    if (record.outcome == TXO_COMMITTED) begin
      sb.error($sformatf("core %0d: Abort for epoch %0d after it committed", id, epoch));
      return;
    end
    if (record.commit_status == int'(`BHN_ST_OK))
      sb.error($sformatf("core %0d: Abort for epoch %0d after Commit was answered OK", id, epoch));
    record.slice_abort = 1'b1;
    record.slice_cause = cause;
    if (record.t_abort < 0) record.t_abort = now;
    foreach (tx.touched[line]) touched.push_back(line);
    sb.tx.slice_abort(record, cause, touched);
    sb.note($sformatf("core %0d Abort epoch %0d cause %0d", id, epoch, cause));
    if ((record != tx.rec) || (record.outcome != TXO_RUNNING)) return;

    case (tx.state)
      TXS_BEGIN, TXS_LIVE: tx_kill(TXO_ABORTED, cause, 1'b0);
      TXS_COMMIT: begin
        // Commit already sent, so no Abort goes to the other slices
        record.outcome = TXO_ABORTED;
        record.cause   = cause;
        tx_discard();
      end
      TXS_DEAD: begin
        record.outcome = TXO_ABORTED;
        record.cause   = cause;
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
    foreach (pend[tag]) if (pend[tag].atomic) return 1'b1;
    return 1'b0;
  endfunction

  function bit try_atomic(core_op_t operation);
    bhn_req req;
    int     tag;
    line_t  line;
    line = operation.line;
    if (busy.exists(line) || (tx.state == TXS_BEGIN) || (tx.state == TXS_COMMIT)) return 1'b0;
    req = new_req(`BHN_OP_ATOM_SWAP + 5'(operation.aop), {line, operation.word, operation.offset});
    if (req == null) return 1'b0;
    tag         = req.tag;
    req.line    = line;
    req.atomic  = 1'b1;
    req.aop     = operation.aop;
    req.operand = (operation.cas_hit && (operation.aop == 3'd1)) ?
        sb.word_of(sb.gold(line), int'(operation.word)) : operation.operand;
    req.swap    = operation.swap;
    req.tx_live = (tx.state == TXS_LIVE);
    req.txrec   = tx.rec;
    if (req.tx_live) atomic_live.push_back(tx.rec);
    sb.req_start(req);
    pend[tag]  = req;
    busy[line] = tag;
    if (operation.offset == 0) req.iv = sb.tx.open_iv(id, line, 1'b0, 1'b1, null);
    sb.trace(line, $sformatf("core %0d sends atomic op %0d tag %0d addr %h operand %h swap %h", id,
                          operation.aop, tag, req.addr, req.operand, req.swap));
    send_req(req);
    return 1'b1;
  endfunction

  function bit sent_atomic_live(bhn_tx_rec record);
    foreach (atomic_live[i]) if (atomic_live[i] == record) return 1'b1;
    return 1'b0;
  endfunction

  function void recv_atomic_rsp(bhn_req req, rsp_flit_t flit);
    logic [3:0] op;
    logic [1:0] status;
    op     = flit[`BHN_RSP_OP];
    status = flit[`BHN_RSP_STATUS];
    if ((op == `BHN_RSP_COMP) && (status == `BHN_ST_FAIL)) begin
      if (!req.tx_live || (req.addr[2:0] != 0))
        sb.error($sformatf("core %0d: atomic %h answered Comp FAIL with no live transaction", id,
                           req.addr));
      else atomic_failed.push_back(req.txrec);
      sb.atomics_fail++;
      finish(req);
    end else if ((op == `BHN_RSP_COMP) && (status == `BHN_ST_ERR)) begin
      if (req.addr[2:0] == 0)
        sb.error($sformatf("core %0d: aligned atomic %h answered Comp ERR", id, req.addr));
      sb.atomics_misaligned++;
      finish(req);
    end else if ((op == `BHN_RSP_COMP_DBID) && (status == `BHN_ST_OK) && !req.dbid_seen &&
                 (req.addr[2:0] == 0)) begin
      bit read_err;
      req.dbid_seen = 1'b1;
      read_err      = (mesh.mem != null) && mesh.mem.rd_err.exists(req.line);
      sb.tx.grant(id, req.line, 1'b1, 1'b0);
      sb.atomic_ready(req, read_err);
      if (!read_err) mesh.home_lines++;
      send_operand(req, int'(flit[`BHN_RSP_DBID]));
    end else begin
      sb.error($sformatf("core %0d: atomic %h tag %0d answered op %0h status %0d", id, req.addr,
                         req.tag, op, status));
      if (op == `BHN_RSP_COMP) finish(req);
    end
  endfunction

  // The operand goes in beat 0, and a CAS carries its compare value in bytes
  // 0 to 7 and its swap value in bytes 8 to 15. The slice ignores the other
  // bytes, so they carry noise.
  function void send_operand(bhn_req req, int dbid);
    line_data_t data;
    data         = rng.line_data();
    data[63:0]   = req.operand;
    data[127:64] = (req.aop == 3'd1) ? req.swap : data[127:64];
    send_beats(`BHN_DAT_WRITE_DATA, id, dbid, `BHN_CS_I, data);
  endfunction

  // The CompData of an atomic carries the old word in bytes 0 to 7 of beat 0,
  // zero elsewhere, and state I
  function void recv_atomic_dat(bhn_req req, dat_flit_t flit);
    logic       [1:0] want;
    line_data_t       zero;
    if (req.beats >= 2) begin
      sb.error($sformatf("core %0d: third CompData beat for atomic tag %0d", id, req.tag));
      return;
    end
    if (!take_beat(req, flit)) return;

    want = req.exp_err ? `BHN_ST_ERR : `BHN_ST_OK;
    zero = '0;
    if (!req.dbid_seen)
      sb.error($sformatf("core %0d: atomic tag %0d got CompData with no CompDBID", id, req.tag));
    if ((req.dstatus != want) || (req.dstate != `BHN_CS_I))
      sb.error($sformatf(
          "core %0d: atomic %h CompData status %0d state %0d, expected status %0d state I", id,
          req.addr, req.dstatus, req.dstate, want));
    if (req.data[511:64] !== zero[511:64])
      sb.error($sformatf("core %0d: atomic %h CompData has data beyond the old value", id,
                         req.addr));
    if (req.exp_err) begin
      if (req.data[63:0] !== 64'h0)
        sb.error($sformatf("core %0d: atomic %h CompData ERR carries data %h", id, req.addr,
                           req.data[63:0]));
      sb.atomics_err++;
    end else begin
      if (!sb.no_check.exists(req.line) && !sb.atomic_old_ok(req, req.data[63:0]))
        sb.error($sformatf("core %0d: atomic op %0d %h returned old value %h, expected %h", id,
                           req.aop, req.addr, req.data[63:0], req.exp_old));
      sb.atomics++;
    end

    // a dead speculative writer is dropped without a snoop and goes to I
    // when its Abort arrives
    if ((state(req.line) != CL_I) && !(req.tx_live && tx.write_set.exists(req.line)))
      sb.error($sformatf("core %0d: line %h still held in %0d after its atomic", id, req.line,
                         state(req.line)));
    if (req.tx_live) atomic_done.push_back(req.txrec);
    finish(req);
  endfunction

  // The transaction of an atomic answered Comp FAIL was aborted with cause
  // ATOMIC, or by the core's own Abort where the slice sent none, and one that
  // was served had been aborted before it. An Abort with cause ATOMIC comes
  // only with Comp FAIL to an atomic of its transaction, and the first such
  // lookup ends the transaction, so a later atomic of it is served.
  function void atomic_checks();
    foreach (atomic_failed[i]) begin
      bhn_tx_rec record;
      record = atomic_failed[i];
      for (int k = 0; k < i; k++)
        if (atomic_failed[k] == record)
          sb.error($sformatf(
              "core %0d ts %h: a second atomic of the transaction answered Comp FAIL", id, record.ts));
      if (record.slice_abort ? (record.slice_cause != `BHN_CAUSE_ATOMIC) : !record.core_abort)
        sb.error($sformatf(
            "core %0d ts %h: atomic answered Comp FAIL, transaction Abort %0d cause %0d", id, record.ts,
            record.slice_abort, record.slice_cause));
    end

    foreach (atomic_done[i]) begin
      if (!atomic_done[i].slice_abort && !atomic_done[i].core_abort)
        sb.error($sformatf(
            "core %0d ts %h: atomic from a live transaction served, and the transaction was not aborted",
            id, atomic_done[i].ts));
    end

    foreach (tx_hist[i]) begin
      bit failed;
      if (!tx_hist[i].slice_abort || (tx_hist[i].slice_cause != `BHN_CAUSE_ATOMIC)) continue;
      failed = 1'b0;
      foreach (atomic_failed[k]) if (atomic_failed[k] == tx_hist[i]) failed = 1'b1;
      if (!failed)
        sb.error($sformatf(
            "core %0d ts %h: Abort cause ATOMIC, and no atomic of the transaction answered Comp FAIL",
            id, tx_hist[i].ts));
    end
  endfunction

  // ==========================================================================
  // Snoops
  // ==========================================================================
  function void recv_snp(snp_flit_t flit);
    snp_ent_t entry;
    int       wait_for;
    entry.f  = flit;
    wait_for = (cfg.snp_delay > 0) ? rng.range(cfg.snp_delay + 1) : 0;
    entry.t  = now + longint'(wait_for);
    if ((snp_q.size() > 0) && (entry.t < snp_q[$].t)) entry.t = snp_q[$].t;
    snp_q.push_back(entry);
  endfunction

  function void send_fwd(int node, int tag, logic [1:0] grant, line_data_t data);
    for (int b = 0; b < 2; b++)
      mesh.send_c2c(id, mk_dat(`BHN_DAT_COMP_DATA, node, tag, b[0], `BHN_ST_OK, grant,
                               data[b*256+:256]));
    fwd_sent++;
  endfunction

  function void do_snoop(snp_flit_t flit);
    logic       [ 2:0] op;
    logic       [47:0] addr;
    line_t             line;
    int                home_tag;
    logic       [ 1:0] cur;
    logic       [ 1:0] next_state;
    bit                in_wb;
    line_data_t        data;
    bit                dirty;
    bit                fwd;
    op       = flit[`BHN_SNP_OP];
    addr     = flit[`BHN_SNP_ADDR];
    line     = addr[47:6];
    home_tag = int'(flit[`BHN_SNP_TAG]);

    // lines written by a committing transaction answer once every slice has
    // answered the Commit
    if ((tx.state == TXS_COMMIT) && tx.write_set.exists(line)) begin
      snp_ent_t entry;
      entry.f = flit;
      entry.t = now;
      tx_held.push_back(entry);
      sb.trace(line, $sformatf("core %0d holds snoop op %0d until its Commit is answered", id, op));
      return;
    end
    if (home_tag >= 128) sb.tx.note_evidence(id, 1'b1);

    // A live speculatively written line never leaves as data. Only a
    // back-invalidation may reach it, because a losing writer is dropped
    // from the entry without a snoop.
    if (tx_running() && (tx.rec != null) && (tx.rec.outcome == TXO_RUNNING) &&
        tx.write_set.exists(line)) begin
      if (home_tag < 128)
        sb.error($sformatf("core %0d: snoop op %0d tag %0d for %h, a line of its live write set",
                           id, op, home_tag, line));
      tx_doom($sformatf("a snoop of its write-set line %h", line));
      if (op < 4) snp_seen[op[1:0]]++;
      sb.snoop_seen(line, int'(op), home_tag);
      if (state(line) != CL_I) set_st(line, CL_I);
      dat.delete(line);
      tx.write_set.delete(line);
      tx.written.delete(line);
      mesh.send_rsp(id, mk_rsp(`BHN_RSP_SNP_RESP, id, home_tag, `BHN_CS_I, 1'b0, 1'b0,
                               {line, 6'b0}));
      return;
    end
    in_wb      = wb_st.exists(line);
    cur        = in_wb ? wb_st[line] : state(line);
    data       = in_wb ? wb_dat[line] : (dat.exists(line) ? dat[line] : '0);
    next_state = cur;
    dirty      = (cur == CL_M);
    fwd        = 1'b0;
    if (op < 4) snp_seen[op[1:0]]++;
    sb.trace(line, $sformatf("core %0d snoop op %0d htag %0d in state %0d", id, op, home_tag, cur));
    sb.snoop_seen(line, int'(op), home_tag);
    if (ack_pending(line))
      sb.error($sformatf("core %0d: snoop for %h before its CompAck left", id, line));

    case (op)
      `BHN_SNP_INV: next_state = CL_I;
      `BHN_SNP_FWD_SHARED: begin
        if ((cur == CL_E) || (cur == CL_M)) begin
          send_fwd(int'(flit[`BHN_SNP_RQ_NODE]), int'(flit[`BHN_SNP_RQ_TAG]), `BHN_CS_S, data);
          fwd        = 1'b1;
          next_state = CL_S;
        end
      end
      `BHN_SNP_FWD_UNIQUE: begin
        if ((cur == CL_E) || (cur == CL_M)) begin
          send_fwd(int'(flit[`BHN_SNP_RQ_NODE]), int'(flit[`BHN_SNP_RQ_TAG]), `BHN_CS_E, data);
          fwd = 1'b1;
        end
        next_state = CL_I;
      end
      default: begin
        sb.error($sformatf("core %0d: snoop op %0d", id, op));
        return;
      end
    endcase

    // dirty data always goes home
    if (dirty) send_line(`BHN_DAT_SNP_DATA, id, home_tag, `BHN_CS_I, data);
    mesh.send_rsp(id, mk_rsp(`BHN_RSP_SNP_RESP, id, home_tag,
                             (next_state == CL_I) ? `BHN_CS_I : `BHN_CS_S, fwd, dirty,
                             {line, 6'b0}));

    if ((next_state == CL_I) && (cur != CL_I) && tx_running() && tx.read_set.exists(line) &&
        (tx.state != TXS_COMMIT))
      tx_doom($sformatf("the invalidation of its read-set line %h", line));
    if (next_state != cur) begin
      if (busy.exists(line) && pend.exists(busy[line])) begin
        pend[busy[line]].snooped = 1'b1;
        if (next_state == CL_I) pend[busy[line]].lost = 1'b1;
      end
      if (in_wb) wb_st[line] = next_state;
      else set_st(line, next_state);
    end
    if (next_state == CL_I) sb.unname(id, line);
  endfunction
endclass
