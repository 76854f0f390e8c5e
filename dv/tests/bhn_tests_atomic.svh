// ============================================================================
// bhn_tests_atomic.svh : far atomic tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
localparam int AOP_SWAP = 0;
localparam int AOP_CAS = 1;
localparam int AOP_ADD = 2;
localparam int AOP_AND = 3;
localparam int AOP_OR = 4;
localparam int AOP_XOR = 5;

int atomics_sent;

function automatic void atomic(int core, int aop, line_t l, int word, bit cas_hit = 1'b0,
                               int offset = 0);
  core_op_t o;
  o.kind    = OP_LOAD;
  o.line    = l;
  o.atomic  = 1'b1;
  o.aop     = 3'(aop);
  o.word    = 3'(word);
  o.offset  = 3'(offset);
  o.operand = {env.rng.next(), env.rng.next()};
  o.swap    = {env.rng.next(), env.rng.next()};
  o.cas_hit = cas_hit;
  env.cores[core%NUM_CORES].op_q.push_back(o);
  atomics_sent++;
endfunction

function automatic void atomic_value(int core, int aop, line_t l, int word, logic [63:0] operand);
  atomic(core, aop, l, word);
  env.cores[core%NUM_CORES].op_q[$].operand = operand;
endfunction

function automatic logic [63:0] gold_word(line_t l, int word);
  return env.sb.word_of(env.sb.gold(l), word);
endfunction

// Every atomic answered once, in its class, and every transaction that sent
// one accounted for
task automatic atomic_checks(int fail = 0, int misaligned = 0, int err = 0);
  int done;
  done = env.sb.atomics + env.sb.atomics_err + env.sb.atomics_fail + env.sb.atomics_misaligned;
  if (done != atomics_sent)
    env.sb.error($sformatf("%0d atomics sent, %0d answered", atomics_sent, done));
  if ((env.sb.atomics_fail != fail) || (env.sb.atomics_misaligned != misaligned) ||
      (env.sb.atomics_err != err))
    env.sb.error($sformatf(
                 "atomics answered FAIL %0d, ERR %0d (misaligned) and %0d (memory), expected %0d %0d %0d",
                 env.sb.atomics_fail,
                 env.sb.atomics_misaligned,
                 env.sb.atomics_err,
                 fail,
                 misaligned,
                 err
                 ));
  if (env.sb.atom_order.num() != 0)
    env.sb.error($sformatf(
                 "%0d lines with atomics taken and never answered", env.sb.atom_order.num()));
  foreach (env.cores[c]) env.cores[c].atomic_checks();
  env.sb.note($sformatf(
              "atomics: %0d served, %0d memory ERR, %0d FAIL, %0d misaligned",
              env.sb.atomics,
              env.sb.atomics_err,
              env.sb.atomics_fail,
              env.sb.atomics_misaligned
              ));
endtask

task automatic atomic_start();
  start();
  atomics_sent = 0;
endtask

task automatic atomic_flush_round();
  env.flush_all();
  wait_idle();
endtask

// Holder states of the atomic tests: requester core 0, others 1 and 2
localparam int HOLD_NONE = 0;
localparam int HOLD_REQ_S = 1;
localparam int HOLD_REQ_E = 2;
localparam int HOLD_REQ_M = 3;
localparam int HOLD_OTHER_E = 4;
localparam int HOLD_OTHER_M = 5;
localparam int HOLD_OTHERS_S = 6;
localparam int HOLD_CASES = 7;

task automatic atomic_hold(int kind, line_t l);
  case (kind)
    HOLD_REQ_S: begin
      op(1, OP_LOAD, l);
      wait_idle();
      op(0, OP_LOAD, l);
    end
    HOLD_NONE:    ;
    HOLD_REQ_E:   op(0, OP_LOAD, l);
    HOLD_REQ_M:   op(0, OP_STORE, l);
    HOLD_OTHER_E: op(1, OP_LOAD, l);
    HOLD_OTHER_M: op(1, OP_STORE, l);
    HOLD_OTHERS_S: begin
      op(1, OP_LOAD, l);
      wait_idle();
      op(2, OP_LOAD, l);
    end
    default: ;
  endcase
  wait_idle();
endtask

// SnpInv count each of cores 0 to 2 must see for the holders of atomic_hold
function automatic int atomic_inv(int kind, int core);
  case (kind)
    HOLD_REQ_S:    return (core <= 1) ? 1 : 0;
    HOLD_REQ_E:    return (core == 0) ? 1 : 0;
    HOLD_REQ_M:    return (core == 0) ? 1 : 0;
    HOLD_OTHER_E:  return (core == 1) ? 1 : 0;
    HOLD_OTHER_M:  return (core == 1) ? 1 : 0;
    HOLD_OTHERS_S: return ((core == 1) || (core == 2)) ? 1 : 0;
    default:       return 0;
  endcase
endfunction

// ============================================================================
// Operations
// ============================================================================
// Each operation from each holder state, on a word that moves with both, and
// CAS with a matching and a differing compare value. Core 3 reads the line
// afterwards, so the line the slice wrote is checked against the model too.
task automatic t_atomic_ops();
  atomic_start();
  for (int kind = 0; kind < HOLD_CASES; kind++) begin
    for (int aop = 0; aop < 7; aop++) begin
      line_t l;
      int    word;
      string what;
      l    = ln(1600 + kind, 10 + aop);
      word = (kind + 3 * aop) % 8;
      what = $sformatf("atomic op %0d on word %0d, holders case %0d", aop, word, kind);
      atomic_hold(kind, l);
      clear_snoops();

      // aop 6 is a CAS whose compare value differs
      if (aop == 6) begin
        atomic_value(0, AOP_CAS, l, word, ~gold_word(l, word));
      end else begin
        atomic(0, aop, l, word, 1'b1);
      end
      wait_idle();
      for (int c = 0; c < 3; c++) begin
        expect_state(c, l, CL_I, what);
        expect_snoops(c, atomic_inv(kind, c), 0, 0, what);
      end
      op(3, OP_LOAD, l);
      wait_idle();
      atomic_flush_round();
    end
  end

  // several atomics in a row on one word, then a store and one more
  begin
    line_t        l;
    logic  [63:0] previous;
    l        = ln(1610, 1);
    previous = gold_word(l, 5);
    atomic_value(0, AOP_ADD, l, 5, 64'h1);
    atomic_value(1, AOP_ADD, l, 5, 64'hFFFF_FFFF_FFFF_FFFF);
    atomic_value(2, AOP_XOR, l, 5, 64'h0);
    atomic_value(3, AOP_AND, l, 5, '1);
    wait_idle();
    if (gold_word(l, 5) !== previous)
      env.sb.error($sformatf(
                   "add 1, add -1, xor 0, and ones left %h, expected %h", gold_word(l, 5), previous
                   ));
    op(1, OP_STORE, l);
    wait_idle();
    atomic_value(2, AOP_CAS, l, 5, gold_word(l, 5));
    op(3, OP_LOAD, l);
    wait_idle();
  end
  atomic_checks();
  finish_common();
endtask

// ============================================================================
// One line
// ============================================================================
// Every core adds to one word, so the final value does not depend on the
// order, and then every operation runs on every word of the same line
task automatic t_atomic_one_line();
  line_t        l;
  logic  [63:0] expect_word;
  int           reader;
  int           rounds;
  atomic_start();
  backpressure(10);
  cfg.snp_delay = 4;
  l             = ln(1620, 1);
  reader        = NUM_CORES - 1;
  rounds        = (NUM_CORES > 16) ? 1 : 3;
  op(reader, OP_LOAD, l);
  wait_idle();
  expect_word = env.sb.word_of(env.cores[reader].dat[l], 2);
  for (int k = 0; k < rounds; k++) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [63:0] v;
      v = {env.rng.next(), env.rng.next()};
      expect_word += v;
      atomic_value(c, AOP_ADD, l, 2, v);
    end
  end
  wait_idle();
  op(reader, OP_LOAD, l);
  wait_idle();
  if (env.sb.word_of(env.cores[reader].dat[l], 2) !== expect_word)
    env.sb.error($sformatf(
                 "after %0d adds word 2 reads %h, expected %h",
                 rounds * NUM_CORES,
                 env.sb.word_of(
                     env.cores[reader].dat[l], 2
                 ),
                 expect_word
                 ));

  for (int k = 0; k <= rounds; k++) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      int aop;
      aop = env.rng.range(6);
      atomic(c, aop, l, env.rng.range(8), (aop == AOP_CAS) && env.rng.pct(50));
    end
  end
  wait_idle();
  atomic_checks();
  finish_common();
endtask

// ============================================================================
// Many lines
// ============================================================================
// More atomics than places, so trackers and the request queue fill and cores
// are retried, on lines that are also shared and owned
task automatic t_atomic_lines();
  line_t pool[$];
  int    n;
  atomic_start();
  backpressure(15);
  cfg.snp_delay  = 6;
  cfg.mem_jitter = 30;
  for (int k = 0; k < 24; k++) pool.push_back(ln(1630 + (k % 8), 20 + k));
  for (int c = 0; c < NUM_CORES; c++) if (c % 3 == 0) op(c, OP_LOAD, pool[c%24]);
  wait_idle();
  n = (NUM_CORES >= 16) ? 6 : 10;
  for (int c = 0; c < NUM_CORES; c++) begin
    for (int k = 0; k < n; k++)
    atomic(c, env.rng.range(6), pool[(c+5*k)%24], env.rng.range(8), env.rng.pct(50));
  end
  wait_idle();
  if (env.sb.retries == 0)
    env.sb.error($sformatf(
                 "%0d atomics to %0d places and no RetryAck", atomics_sent, TRACKERS + RQ_ENTRIES));
  atomic_checks();
  finish_common();
endtask

// ============================================================================
// Transactions
// ============================================================================
task automatic atomic_wait_registered(int core, line_t l, bit write);
  longint from;
  from = cycle;
  while (!(write ? env.cores[core].tx.write_set.exists(
      l
  ) : env.cores[core].tx.read_set.exists(
      l
  ))) begin
    @(posedge clk);
    if (cycle - from > 20000) begin
      env.sb.error($sformatf("core %0d never registered %h", core, l));
      break;
    end
  end
endtask

// An atomic from a core with a live transaction fails without effect and
// aborts it with cause ATOMIC. An atomic from another core aborts the live
// readers and writers of the line with cause CONFLICT under either policy.
task automatic t_atomic_tx();
  line_t a;
  line_t b;
  int    fails;
  atomic_start();
  fails = 0;
  a     = ln(1650, 1);
  b     = ln(1651, 1);

  // own transaction, line in the read set, then a line in the write set
  for (int k = 0; k < 2; k++) begin
    line_t        l;
    logic  [63:0] previous;
    l = (k != 0) ? b : a;
    op(1, OP_STORE, l);
    wait_idle();
    previous = gold_word(l, 1);
    tx_begin_auto(0);
    if (k == 0) tx_load(0, l);
    else tx_store(0, l);
    atomic(0, AOP_SWAP, l, 1);
    tx_commit(0);
    wait_idle();
    fails++;
    expect_tx_aborted(0, `BHN_CAUSE_ATOMIC, "atomic from a live transaction");
    if (gold_word(l, 1) !== previous) env.sb.error("a failed atomic changed the line");
    op(2, OP_LOAD, l);
    wait_idle();
  end

  // other cores' read and write sets
  for (int older = 0; older < 2; older++) begin
    line_t r;
    line_t w;
    tx_set_policy(older[0]);
    r = ln(1652 + 2 * older, 1);
    w = ln(1653 + 2 * older, 1);
    tx_begin_auto(1);
    tx_load(1, r);
    tx_begin_auto(2);
    tx_store(2, w);
    atomic_wait_registered(1, r, 1'b0);
    atomic_wait_registered(2, w, 1'b1);
    atomic(3, AOP_ADD, r, 0);
    atomic(3, AOP_OR, w, 7);
    tx_wait(3);
    tx_commit(1);
    tx_commit(2);
    wait_idle();
    expect_tx_aborted(1, `BHN_CAUSE_CONFLICT, "live reader of an atomic's line");
    expect_tx_aborted(2, `BHN_CAUSE_CONFLICT, "live writer of an atomic's line");
    op(0, OP_LOAD, r);
    op(0, OP_LOAD, w);
    wait_idle();
  end
  atomic_checks(fails);
  tx_finish();
endtask

// ============================================================================
// Errors
// ============================================================================
// A misaligned atomic is answered Comp ERR, logged MISALIGNED with its source
// and address, and touches nothing: the M copy of another core stays
task automatic t_atomic_misaligned();
  atomic_start();
  for (int k = 0; k < 4; k++) begin
    line_t        l;
    int           c;
    logic  [47:0] addr;
    l    = ln(1660 + k, 1);
    c    = k % NUM_CORES;
    addr = {l, 3'(2 * k + 1), 3'(k + 1)};
    op((c + 1) % NUM_CORES, OP_STORE, l);
    wait_idle();
    clear_snoops();
    atomic(c, k + 1, l, 2 * k + 1, 1'b0, k + 1);
    wait_idle();
    expect_state((c + 1) % NUM_CORES, l, CL_M, "owner after a misaligned atomic");
    expect_snoops((c + 1) % NUM_CORES, 0, 0, 0, "owner after a misaligned atomic");
    expect_error_addr(addr, "misaligned atomic");
    expect_error_log(`BHN_ERR_MISALIGNED, c, 2'd0, "misaligned atomic");
  end
  atomic_checks(0, 4);
  finish_common();
endtask

// A memory read error answers CompData ERR with zero data, writes nothing
// and still leaves the line I in every cache. The holder is clean, so the
// data must come from memory.
task automatic t_atomic_mem_err();
  atomic_start();
  for (int k = 0; k < 2; k++) begin
    line_t l;
    int    writes;
    l = ln(1670 + k, 1);
    if (k == 1) op(1, OP_LOAD, l);
    wait_idle();
    writes            = env.mem.writes;
    env.mem.rd_err[l] = 1'b1;
    atomic(0, AOP_ADD, l, 3);
    wait_idle();
    wait_cycles(2 * cfg.mem_lat);
    if (env.mem.writes != writes)
      env.sb.error($sformatf("atomic with a read error: %0d memory writes", env.mem.writes - writes
                   ));
    expect_error_addr({l, 6'b0}, "atomic read error");
    expect_error_log(`BHN_ERR_AXI_READ, 0, 2'd3, "atomic read error", 1'b0);
    env.mem.rd_err.delete(l);
    expect_state(1, l, CL_I, "owner after an atomic with a read error");
    op(2, OP_LOAD, l);
    wait_idle();
  end
  atomic_checks(0, 0, 2);
  finish_common();
endtask

// ============================================================================
// WriteBack parked behind an atomic
// ============================================================================
// The owner's WriteBack or WriteClean trails the atomic on REQ, so the atomic
// snoops the dirty copy, and the write that follows must be answered Comp OK
// and must not put the older data back. The other order is run too.
task automatic t_atomic_wb_parked();
  int nodata;
  atomic_start();
  for (int k = 0; k < 8; k++) begin
    line_t l;
    int    first;
    int    key_atomic;
    int    key_write;
    bit    clean;
    bit    atomic_first;
    l            = ln(1680 + k, 1);
    clean        = k[0];
    atomic_first = !k[2];
    op(1, OP_STORE, l);
    wait_idle();
    watch(l);
    nodata = env.sb.wb_nodata;
    if (atomic_first) cfg.req_extra[1] = 40;
    else cfg.req_extra[0] = 40;
    op(1, clean ? OP_WCLEAN : OP_FLUSH, l);
    atomic(0, k % 6, l, k, 1'b1);
    wait_idle();
    cfg.req_extra.delete();
    key_atomic = 32 * 0 + int'(`BHN_OP_ATOM_SWAP) + (k % 6);
    key_write  = 32 * 1 + (clean ? int'(`BHN_OP_WRITE_CLEAN) : int'(`BHN_OP_WRITE_BACK));
    if (!watch_req.exists(key_atomic) || !watch_req.exists(key_write))
      env.sb.error($sformatf("line %h: atomic or write never reached the slice", l));
    else if ((watch_req[key_atomic] < watch_req[key_write]) != atomic_first)
      env.sb.error($sformatf("line %h: the race did not take place in the order intended", l));
    if (atomic_first && (env.sb.wb_nodata != nodata + 1))
      env.sb.error($sformatf("line %h: write behind the atomic was not answered Comp OK", l));
    op(2, OP_LOAD, l);
    wait_idle();
    atomic_flush_round();
    if (env.mem.read(l) !== env.sb.gold(l))
      env.sb.error($sformatf("line %h: memory differs from the atomic's result", l));
  end
  watch_on = 1'b0;
  atomic_checks();
  finish_common();
endtask

// ============================================================================
// Random
// ============================================================================
// Loads, stores, flushes, transactions and atomics on a small pool. An atomic
// inside a transaction fails it, or runs if the transaction has already lost.
task automatic atomic_program(int ncores, int ngroups, line_t pool[$], int atomic_pct, int tx_pct);
  for (int c = 0; c < ncores; c++) begin
    for (int n = 0; n < ngroups; n++) begin
      int k;
      k = 1 + env.rng.range(3);
      if (env.rng.pct(tx_pct)) begin
        tx_begin_auto(c);
        for (int j = 0; j < k; j++) begin
          line_t l;
          l = pool[env.rng.range(pool.size())];
          if (env.rng.pct(8)) atomic(c, env.rng.range(6), l, env.rng.range(8), env.rng.pct(50));
          else if (env.rng.pct(40)) tx_store(c, l);
          else tx_load(c, l);
        end
        if (env.rng.pct(10)) tx_abort(c);
        else tx_commit(c);
        continue;
      end
      for (int j = 0; j < k; j++) begin
        line_t l;
        int    r;
        l = pool[env.rng.range(pool.size())];
        r = env.rng.range(100);
        if (r < atomic_pct) atomic(c, env.rng.range(6), l, env.rng.range(8), env.rng.pct(50));
        else if (r < atomic_pct + 25) op(c, OP_STORE, l);
        else if (r < atomic_pct + 35) op(c, OP_FLUSH, l);
        else op(c, OP_LOAD, l);
      end
    end
  end
endtask

task automatic t_atomic_random();
  line_t pool[$];
  atomic_start();
  tx_knobs(10);
  tx_set_policy(env.rng.pct(50));
  for (int k = 0; k < 8; k++) pool.push_back(ln(1700 + (k % 3), 40 + k));
  atomic_program(cores_used(12), 14, pool, 30, 25);
  wait_idle();
  atomic_checks(env.sb.atomics_fail);
  tx_finish();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_atomic(string name);
  case (name)
    "atomic_ops":        t_atomic_ops();
    "atomic_one_line":   t_atomic_one_line();
    "atomic_lines":      t_atomic_lines();
    "atomic_tx":         t_atomic_tx();
    "atomic_misaligned": t_atomic_misaligned();
    "atomic_mem_err":    t_atomic_mem_err();
    "atomic_wb_parked":  t_atomic_wb_parked();
    "atomic_random":     t_atomic_random();
    default:             run_test_lineop(name);
  endcase
endtask
