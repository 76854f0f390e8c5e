// ============================================================================
// bhn_tests_atomic.svh : far atomic tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================
localparam int AOP_SWAP = 0;
localparam int AOP_CAS  = 1;
localparam int AOP_ADD  = 2;
localparam int AOP_AND  = 3;
localparam int AOP_OR   = 4;
localparam int AOP_XOR  = 5;

int atomics_sent;

function automatic void atomic(int core, int aop, line_t line, int word, bit cas_hit = 1'b0,
                               int offset = 0);
  core_op_t entry;
  entry.kind    = OP_LOAD;
  entry.line    = line;
  entry.atomic  = 1'b1;
  entry.aop     = 3'(aop);
  entry.word    = 3'(word);
  entry.offset  = 3'(offset);
  entry.operand = {env.rng.next(), env.rng.next()};
  entry.swap    = {env.rng.next(), env.rng.next()};
  entry.cas_hit = cas_hit;
  env.cores[core%NUM_CORES].op_q.push_back(entry);
  atomics_sent++;
endfunction

function automatic void atomic_value(int core, int aop, line_t line, int word,
                                     logic [63:0] operand);
  atomic(core, aop, line, word);
  env.cores[core%NUM_CORES].op_q[$].operand = operand;
endfunction

function automatic logic [63:0] gold_word(line_t line, int word);
  return env.sb.word_of(env.sb.gold(line), word);
endfunction

// Every atomic answered once, in its class, and every transaction that sent
// one accounted for
task automatic atomic_checks(int fail = 0, int misaligned = 0, int errors = 0);
  int done;
  done = env.sb.atomics + env.sb.atomics_err + env.sb.atomics_fail + env.sb.atomics_misaligned;
  if (done != atomics_sent)
    env.sb.error($sformatf("%0d atomics sent, %0d answered", atomics_sent, done));
  if ((env.sb.atomics_fail != fail) || (env.sb.atomics_misaligned != misaligned) ||
      (env.sb.atomics_err != errors))
    env.sb.error($sformatf(
                 "atomics answered FAIL %0d, ERR %0d (misaligned) and %0d (memory), expected %0d %0d %0d",
                 env.sb.atomics_fail,
                 env.sb.atomics_misaligned,
                 env.sb.atomics_err,
                 fail,
                 misaligned,
                 errors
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

// Holder states of the atomic tests, with core 0 as the requester and cores 1
// and 2 as the others
localparam int HOLD_NONE     = 0;
localparam int HOLD_REQ_S    = 1;
localparam int HOLD_REQ_E    = 2;
localparam int HOLD_REQ_M    = 3;
localparam int HOLD_OTHER_E  = 4;
localparam int HOLD_OTHER_M  = 5;
localparam int HOLD_OTHERS_S = 6;
localparam int HOLD_CASES    = 7;

task automatic atomic_hold(int kind, line_t line);
  case (kind)
    HOLD_REQ_S: begin
      op(1, OP_LOAD, line);
      wait_idle();
      op(0, OP_LOAD, line);
    end
    HOLD_NONE:    ;
    HOLD_REQ_E:   op(0, OP_LOAD, line);
    HOLD_REQ_M:   op(0, OP_STORE, line);
    HOLD_OTHER_E: op(1, OP_LOAD, line);
    HOLD_OTHER_M: op(1, OP_STORE, line);
    HOLD_OTHERS_S: begin
      op(1, OP_LOAD, line);
      wait_idle();
      op(2, OP_LOAD, line);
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
      line_t line;
      int    word;
      string what;
      line = ln(1600 + kind, 10 + aop);
      word = (kind + 3 * aop) % 8;
      what = $sformatf("atomic op %0d on word %0d, holders case %0d", aop, word, kind);
      atomic_hold(kind, line);
      clear_snoops();

      // aop 6 is a CAS whose compare value differs
      if (aop == 6) begin
        atomic_value(0, AOP_CAS, line, word, ~gold_word(line, word));
      end else begin
        atomic(0, aop, line, word, 1'b1);
      end
      wait_idle();
      for (int c = 0; c < 3; c++) begin
        expect_state(c, line, CL_I, what);
        expect_snoops(c, atomic_inv(kind, c), 0, 0, what);
      end
      op(3, OP_LOAD, line);
      wait_idle();
      atomic_flush_round();
    end
  end

  // several atomics in a row on one word, then a store and one more
  begin
    line_t        line;
    logic  [63:0] previous;
    line     = ln(1610, 1);
    previous = gold_word(line, 5);
    atomic_value(0, AOP_ADD, line, 5, 64'h1);
    atomic_value(1, AOP_ADD, line, 5, 64'hFFFF_FFFF_FFFF_FFFF);
    atomic_value(2, AOP_XOR, line, 5, 64'h0);
    atomic_value(3, AOP_AND, line, 5, '1);
    wait_idle();
    if (gold_word(line, 5) !== previous)
      env.sb.error($sformatf("add 1, add -1, xor 0, and ones left %h, expected %h",
                             gold_word(line, 5), previous));
    op(1, OP_STORE, line);
    wait_idle();
    atomic_value(2, AOP_CAS, line, 5, gold_word(line, 5));
    op(3, OP_LOAD, line);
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
  line_t        line;
  logic  [63:0] expect_word;
  int           reader;
  int           rounds;
  atomic_start();
  backpressure(10);
  cfg.snp_delay = 4;
  line          = ln(1620, 1);
  reader        = NUM_CORES - 1;
  rounds        = (NUM_CORES > 16) ? 1 : 3;
  op(reader, OP_LOAD, line);
  wait_idle();
  expect_word = env.sb.word_of(env.cores[reader].dat[line], 2);
  for (int k = 0; k < rounds; k++) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [63:0] value;
      value = {env.rng.next(), env.rng.next()};
      expect_word += value;
      atomic_value(c, AOP_ADD, line, 2, value);
    end
  end
  wait_idle();
  op(reader, OP_LOAD, line);
  wait_idle();
  if (env.sb.word_of(env.cores[reader].dat[line], 2) !== expect_word)
    env.sb.error($sformatf(
                 "after %0d adds word 2 reads %h, expected %h",
                 rounds * NUM_CORES,
                 env.sb.word_of(env.cores[reader].dat[line], 2),
                 expect_word
                 ));

  // every operation on every word

  for (int k = 0; k <= rounds; k++) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      int aop;
      aop = env.rng.range(6);
      atomic(c, aop, line, env.rng.range(8), (aop == AOP_CAS) && env.rng.pct(50));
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
task automatic atomic_wait_registered(int core, line_t line, bit write);
  longint from;
  from = cycle;
  while (!(write ? env.cores[core].tx.write_set.exists(line) :
                   env.cores[core].tx.read_set.exists(line))) begin
    @(posedge clk);
    if (cycle - from > 20000) begin
      env.sb.error($sformatf("core %0d never registered %h", core, line));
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
    line_t        line;
    logic  [63:0] previous;
    line = (k != 0) ? b : a;
    op(1, OP_STORE, line);
    wait_idle();
    previous = gold_word(line, 1);
    tx_begin_auto(0);
    if (k == 0) tx_load(0, line);
    else tx_store(0, line);
    atomic(0, AOP_SWAP, line, 1);
    tx_commit(0);
    wait_idle();
    fails++;
    expect_tx_aborted(0, `BHN_CAUSE_ATOMIC, "atomic from a live transaction");
    if (gold_word(line, 1) !== previous) env.sb.error("a failed atomic changed the line");
    op(2, OP_LOAD, line);
    wait_idle();
  end

  // other cores' read and write sets
  for (int older = 0; older < 2; older++) begin
    line_t read_line;
    line_t write_line;
    tx_set_policy(older[0]);
    read_line  = ln(1652 + 2 * older, 1);
    write_line = ln(1653 + 2 * older, 1);
    tx_begin_auto(1);
    tx_load(1, read_line);
    tx_begin_auto(2);
    tx_store(2, write_line);
    atomic_wait_registered(1, read_line, 1'b0);
    atomic_wait_registered(2, write_line, 1'b1);
    atomic(3, AOP_ADD, read_line, 0);
    atomic(3, AOP_OR, write_line, 7);
    tx_wait(3);
    tx_commit(1);
    tx_commit(2);
    wait_idle();
    expect_tx_aborted(1, `BHN_CAUSE_CONFLICT, "live reader of an atomic's line");
    expect_tx_aborted(2, `BHN_CAUSE_CONFLICT, "live writer of an atomic's line");
    op(0, OP_LOAD, read_line);
    op(0, OP_LOAD, write_line);
    wait_idle();
  end
  atomic_checks(fails);
  tx_finish();
endtask

// Core 1 forwarded its dirty copy of x once to core 0 and wrote it home
task automatic atomic_expect_forward(line_t x, int fwd_before);
  expect_snoops(1, 0, 1, 0, "owner after the ReadShared");
  if (env.cores[1].fwd_sent - fwd_before != 1)
    env.sb.error($sformatf(
                 "core 1 forwarded %0d times, expected once", env.cores[1].fwd_sent - fwd_before));
  expect_state(1, x, CL_S, "owner after the forward");
  expect_grant(0, x, CL_S, "reader");
  if (env.mem.read(x) !== env.sb.gold(x))
    env.sb.error("the forwarded dirty line did not reach memory");
endtask

// The atomic of a live transaction is answered Comp FAIL and its Abort is
// held at the core, which still sees the transaction live and registers its
// first load of the M line. The slice refuses the TxRegRead and must keep the
// core as owner, so a ReadShared that trails on REQ is forwarded from the
// dirty copy. Core 1 follows the requester rules (Bayburt-HN Interface
// Specification, section 8.4) and reads the line once more with TxReadShared
// after the refusal, because its transaction is still live. That read is
// refused too and plays no part in the race.
task automatic t_atomic_fail_keeps_copy();
  line_t         x;
  logic   [63:0] previous;
  int            reg_key;
  int            retry_key;
  int            read_key;
  int            ack_key;
  longint        from;
  bit            fwd_queued;
  int            fwd_before;
  atomic_start();
  tx_set_policy(1'b0);
  x = ln(1730, 5);

  // committed owner in M, memory stale
  tx_begin_auto(1);
  tx_store(1, x);
  tx_commit(1);
  wait_idle();
  expect_state(1, x, CL_M, "owner after its committed transaction");
  if (env.mem.read(x) === env.sb.gold(x))
    env.sb.error("memory already holds the committed data, so a stale read would pass");
  previous   = gold_word(x, 2);
  fwd_before = env.cores[1].fwd_sent;
  clear_snoops();
  watch(x);

  // ReadShared trails on REQ, Abort held at the core
  cfg.req_extra[0]      = 400;
  env.cores[1].snp_hold = 1'b1;
  op(0, OP_LOAD, x);
  tx_begin_auto(1);
  atomic(1, AOP_ADD, x, 2);
  tx_load(1, x);
  tx_commit(1);

  // the ReadShared enters, and its forward queues behind the Abort
  read_key = 32 * 0 + int'(`BHN_OP_READ_SHARED);
  from     = cycle;
  while (!watch_req.exists(read_key) && (cycle - from < 2000)) @(posedge clk);
  if (!watch_req.exists(read_key)) env.sb.error("ReadShared of core 0 never reached the slice");
  from       = cycle;
  fwd_queued = 1'b0;
  while (!fwd_queued && (cycle - from < 400)) begin
    @(posedge clk);
    foreach (env.cores[1].snp_q[i])
      if (env.cores[1].snp_q[i].f[`BHN_SNP_OP] != `BHN_SNP_ABORT) fwd_queued = 1'b1;
  end
  if (env.cores[1].snp_q.size() == 0) env.sb.error("no Abort held at core 1");
  else if (env.cores[1].snp_q[0].f[`BHN_SNP_OP] != `BHN_SNP_ABORT)
    env.sb.error("the first snoop held at core 1 is not its Abort");
  if (fwd_queued) env.sb.note("SnpFwdShared queued behind the Abort at core 1");
  else env.sb.note("no snoop reached core 1 before its Abort was released");
  expect_state(1, x, CL_M, "owner after the refused TxRegRead");
  foreach (env.cores[1].pend[t])
    if (env.cores[1].pend[t].op == `BHN_OP_TX_REG_READ)
      env.sb.error("TxRegRead of core 1 still unanswered when its Abort was released");

  // Abort and forward reach the core
  env.cores[1].snp_hold = 1'b0;
  wait_idle();
  cfg.req_extra.delete();
  watch_on  = 1'b0;

  // TxRegRead refused before the ReadShared entered
  reg_key   = 32 * 1 + int'(`BHN_OP_TX_REG_READ);
  retry_key = 32 * 1 + int'(`BHN_OP_TX_READ_SH);
  ack_key   = 16 * 1 + int'(`BHN_RSP_COMP_ACK);
  if (!watch_req.exists(reg_key)) begin
    env.sb.error("TxRegRead of core 1 never reached the slice");
  end else if (watch_req.exists(read_key)) begin
    expect_entered_before("TxRegRead", watch_req[reg_key], "ReadShared", watch_req[read_key]);
  end
  if (watch_req.exists(retry_key))
    env.sb.note($sformatf("TxReadShared of core 1 entered at %0d", watch_req[retry_key]));
  if (watch_rsp.exists(ack_key))
    env.sb.error("core 1 sent CompAck for the line, so a registration was granted");
  expect_tx_aborted(1, `BHN_CAUSE_ATOMIC, "transaction of the failed atomic");
  if (gold_word(x, 2) !== previous) env.sb.error("the failed atomic changed the line");

  // forwarded from the dirty copy
  atomic_expect_forward(x, fwd_before);
  expect_snoops(0, 0, 0, 0, "reader");
  expect_state(0, x, CL_S, "reader");
  atomic_checks(1);
  tx_finish();
endtask

// The same race on the first speculative store. The core cleans its M line
// with WriteClean, and its TxRegWrite is then refused while the Abort is held.
// The core keeps E, and after the Abort it stores without a message, so the
// entry must still name it and a later read must be forwarded from the dirty
// copy. Core 1 reads the line once more with TxReadUnique after the refusal,
// as the requester rules ask of a live transaction (Bayburt-HN Interface
// Specification, section 8.4).
task automatic t_atomic_fail_keeps_owner();
  line_t  x;
  int     reg_key;
  int     clean_key;
  int     ack_key;
  longint from;
  int     fwd_before;
  atomic_start();
  tx_set_policy(1'b0);
  x = ln(1731, 5);

  // owner in M
  op(1, OP_STORE, x);
  wait_idle();
  expect_state(1, x, CL_M, "owner after its store");
  clear_snoops();
  watch(x);

  // TxRegWrite refused with the Abort held at the core
  env.cores[1].snp_hold = 1'b1;
  tx_begin_auto(1);
  atomic(1, AOP_ADD, x, 4);
  tx_store(1, x);
  tx_commit(1);
  reg_key = 32 * 1 + int'(`BHN_OP_TX_REG_WRITE);
  from    = cycle;
  while ((!watch_req.exists(reg_key) || (env.cores[1].pend.num() != 0)) &&
         (cycle - from < 2000))
    @(posedge clk);
  if (!watch_req.exists(reg_key)) env.sb.error("TxRegWrite of core 1 never reached the slice");
  if (env.cores[1].pend.num() != 0)
    env.sb.error("core 1 still has requests outstanding 2000 cycles after its atomic");
  if (env.cores[1].snp_q.size() == 0) env.sb.error("no Abort held at core 1");
  else if (env.cores[1].snp_q[0].f[`BHN_SNP_OP] != `BHN_SNP_ABORT)
    env.sb.error("the first snoop held at core 1 is not its Abort");
  expect_state(1, x, CL_E, "owner after the refused TxRegWrite");

  // Abort, then a store without a message
  env.cores[1].snp_hold = 1'b0;
  wait_idle();
  watch_on  = 1'b0;
  clean_key = 32 * 1 + int'(`BHN_OP_WRITE_CLEAN);
  ack_key   = 16 * 1 + int'(`BHN_RSP_COMP_ACK);
  if (!watch_req.exists(clean_key)) env.sb.error("core 1 sent no WriteClean before TxRegWrite");
  if (watch_rsp.exists(ack_key))
    env.sb.error("core 1 sent CompAck for the line, so a registration was granted");
  expect_tx_aborted(1, `BHN_CAUSE_ATOMIC, "transaction of the failed atomic");
  expect_state(1, x, CL_E, "owner after its Abort");
  fwd_before = env.cores[1].fwd_sent;
  op(1, OP_STORE, x);
  wait_idle();
  expect_state(1, x, CL_M, "owner after the store that follows the Abort");

  // forwarded from the dirty copy
  op(0, OP_LOAD, x);
  wait_idle();
  atomic_expect_forward(x, fwd_before);
  atomic_checks(1);
  tx_finish();
endtask

// ============================================================================
// Errors
// ============================================================================
// A misaligned atomic is answered Comp ERR, is logged MISALIGNED with its
// source and address, and touches nothing, so the M copy of another core stays
task automatic t_atomic_misaligned();
  atomic_start();
  for (int k = 0; k < 4; k++) begin
    line_t        line;
    int           c;
    logic  [47:0] addr;
    line = ln(1660 + k, 1);
    c    = k % NUM_CORES;
    addr = {line, 3'(2 * k + 1), 3'(k + 1)};
    op((c + 1) % NUM_CORES, OP_STORE, line);
    wait_idle();
    clear_snoops();
    atomic(c, k + 1, line, 2 * k + 1, 1'b0, k + 1);
    wait_idle();
    expect_state((c + 1) % NUM_CORES, line, CL_M, "owner after a misaligned atomic");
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
    line_t line;
    int    writes;
    line = ln(1670 + k, 1);
    if (k == 1) op(1, OP_LOAD, line);
    wait_idle();
    writes               = env.mem.writes;
    env.mem.rd_err[line] = 1'b1;
    atomic(0, AOP_ADD, line, 3);
    wait_idle();
    wait_cycles(2 * cfg.mem_lat);
    if (env.mem.writes != writes)
      env.sb.error(
          $sformatf("atomic with a read error: %0d memory writes", env.mem.writes - writes));
    expect_error_addr({line, 6'b0}, "atomic read error");
    expect_error_log(`BHN_ERR_AXI_READ, 0, 2'd3, "atomic read error", 1'b0);
    env.mem.rd_err.delete(line);
    expect_state(1, line, CL_I, "owner after an atomic with a read error");
    op(2, OP_LOAD, line);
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
    line_t line;
    int    key_atomic;
    int    key_write;
    bit    clean;
    bit    atomic_first;
    line         = ln(1680 + k, 1);
    clean        = k[0];
    atomic_first = !k[2];
    op(1, OP_STORE, line);
    wait_idle();
    watch(line);
    nodata = env.sb.wb_nodata;
    if (atomic_first) cfg.req_extra[1] = 40;
    else cfg.req_extra[0] = 40;
    op(1, clean ? OP_WCLEAN : OP_FLUSH, line);
    atomic(0, k % 6, line, k, 1'b1);
    wait_idle();
    cfg.req_extra.delete();
    key_atomic = 32 * 0 + int'(`BHN_OP_ATOM_SWAP) + (k % 6);
    key_write  = 32 * 1 + (clean ? int'(`BHN_OP_WRITE_CLEAN) : int'(`BHN_OP_WRITE_BACK));
    if (!watch_req.exists(key_atomic) || !watch_req.exists(key_write))
      env.sb.error($sformatf("line %h: atomic or write never reached the slice", line));
    else if ((watch_req[key_atomic] < watch_req[key_write]) != atomic_first)
      env.sb.error($sformatf("line %h: the race did not take place in the order intended", line));
    if (atomic_first && (env.sb.wb_nodata != nodata + 1))
      env.sb.error($sformatf("line %h: write behind the atomic was not answered Comp OK", line));
    op(2, OP_LOAD, line);
    wait_idle();
    atomic_flush_round();
    if (env.mem.read(line) !== env.sb.gold(line))
      env.sb.error($sformatf("line %h: memory differs from the atomic's result", line));
  end
  watch_on = 1'b0;
  atomic_checks();
  finish_common();
endtask

// ============================================================================
// Own conflict abort
// ============================================================================
// The far atomic of core 0 reaches the slice near the abort of its own
// transaction. In the first five shapes core 1 or the DMA port takes line x
// of the transaction from core 0, in the sixth a second atomic of core 0 ends
// the transaction, and in the last the core's own Abort does. Each shape runs
// at every offset in [-OWN_REACH, OWN_REACH], the cycles by which the message
// that lets the atomic look up trails the one that ends the transaction, so
// the sweep runs from a lookup well before the abort to one well after it.
localparam int OWN_READER  = 0;  // store of core 1 to x of the read set
localparam int OWN_WRITER  = 1;  // atomic of core 1 to x of the write set
localparam int OWN_PARKED  = 2;  // atomic of core 1 waits for core 0's CompAck of x
localparam int OWN_WAITING = 3;  // atomic of core 0 waits for core 2's CompAck of y
localparam int OWN_DMA     = 4;  // DMA write to x of the read set
localparam int OWN_TWO     = 5;  // atomic of core 0 to z ends the transaction instead
localparam int OWN_SELF    = 6;  // Abort of core 0 itself ends the transaction instead
localparam int OWN_SHAPES  = 7;
localparam int OWN_REACH   = 12;
localparam int OWN_SETTLE  = 30;

function automatic int own_max0(int value);
  return (value > 0) ? value : 0;
endfunction

task automatic own_wait(int core, string what, bit acks);
  longint from;
  from = cycle;
  while (acks ? (env.cores[core].ack_q.size() == 0) : !env.cores[core].settled()) begin
    @(posedge clk);
    if (cycle - from > 20000) begin
      env.sb.error($sformatf("core %0d: %s never happened", core, what));
      break;
    end
  end
endtask

// Answer of the atomic and Aborts of core 0, as they left the slice
typedef struct {
  int     aborts;
  int     cause;
  longint t_abort;
  longint t_fail;
  longint t_dbid;
  longint t_data;
} own_seen_t;

function automatic own_seen_t own_read_log(line_t y, int word);
  own_seen_t seen;
  int        tag;
  seen.aborts  = 0;
  seen.cause   = 0;
  seen.t_abort = -1;
  seen.t_fail  = -1;
  seen.t_dbid  = -1;
  seen.t_data  = -1;
  tag          = -1;
  foreach (out_log[i]) begin
    out_msg_t message;
    message = out_log[i];
    if ((message.chan == OUT_SNP) && (message.op == int'(`BHN_SNP_ABORT))) begin
      seen.aborts++;
      if (seen.t_abort < 0) begin
        seen.t_abort = message.t;
        seen.cause   = message.cause;
      end
    end
    if ((message.chan == OUT_RSP) && (message.addr == {y, 3'(word), 3'b0})) begin
      tag = message.tag;
      if ((message.op == int'(`BHN_RSP_COMP)) && (message.status == int'(`BHN_ST_FAIL)))
        seen.t_fail = message.t;
      if (message.op == int'(`BHN_RSP_COMP_DBID)) seen.t_dbid = message.t;
    end
    if ((message.chan == OUT_DAT) && (message.tag == tag) && (seen.t_data < 0))
      seen.t_data = message.t;
  end
  return seen;
endfunction

// Expected answer of an atomic at the ports, and its effect on its word
function automatic void own_check_answer(string what, own_seen_t seen, line_t line, int word,
                                         logic [63:0] old_word, logic [63:0] operand,
                                         output bit served);
  bit failed;
  failed = (seen.t_fail >= 0);
  served = (seen.t_data >= 0);
  if (failed == served)
    env.sb.error($sformatf("%s: atomic failed %0d and served %0d", what, failed, served));
  if (failed && (seen.t_dbid >= 0)) env.sb.error($sformatf("%s: CompDBID and Comp FAIL", what));
  if (served && (seen.t_dbid < 0)) env.sb.error($sformatf("%s: CompData with no CompDBID", what));
  if (failed && (gold_word(line, word) !== old_word))
    env.sb.error($sformatf("%s: a failed atomic changed its word", what));
  if (served && (gold_word(line, word) !== old_word + operand))
    env.sb.error($sformatf("%s: word holds %h after the add, expected %h", what,
                           gold_word(line, word), old_word + operand));
endfunction

// One meeting. Returns 1 when the atomic to y was served, 0 when it failed.
task automatic own_abort_round(int shape, int offset, line_t x, line_t y, line_t z,
                               output bit served);
  int                word;
  logic       [63:0] operand;
  logic       [63:0] operand_z;
  logic       [63:0] old_word;
  logic       [63:0] old_z;
  own_seen_t         seen;
  own_seen_t         seen_z;
  bit                served_z;
  string             what;
  bhn_dma_txn        dma;
  bit                hold;
  word      = (offset + OWN_REACH) % 8;
  operand   = {env.rng.next(), env.rng.next()};
  operand_z = {env.rng.next(), env.rng.next()};
  what      = $sformatf("shape %0d offset %0d", shape, offset);
  served    = 1'b0;

  // transaction of core 0 holds x
  env.cores[0].ack_hold = (shape == OWN_PARKED);
  tx_begin_auto(0);
  if ((shape == OWN_WRITER) || (shape == OWN_PARKED)) tx_store(0, x);
  else tx_load(0, x);
  if (shape == OWN_PARKED) begin
    longint from;
    from = cycle;
    while (!env.cores[0].busy.exists(x) && (cycle - from < 20000)) @(posedge clk);
    atomic(1, AOP_SWAP, x, word ^ 1);
    own_wait(0, "the grant of x", 1'b1);
  end else begin
    atomic_wait_registered(0, x, shape == OWN_WRITER);
    own_wait(0, "the CompAck of x", 1'b0);
    wait_cycles(OWN_SETTLE);
  end

  // a read of y by core 2 holds the line
  if (shape == OWN_WAITING) begin
    env.cores[2].ack_hold = 1'b1;
    op(2, OP_LOAD, y);
    own_wait(2, "the grant of y", 1'b1);
  end
  old_word = gold_word(y, word);
  old_z    = gold_word(z, word);
  out_log.delete();
  out_core = 0;

  // At odd offsets core 0 holds its snoops until its atomic is answered, so
  // it takes the answer before the Abort. Not with a second atomic, which may
  // need a back-invalidation of x that core 0 would hold too.
  hold                  = (offset % 2 != 0) && (shape < OWN_TWO);
  env.cores[0].snp_hold = hold;

  // the meeting
  case (shape)
    OWN_READER, OWN_WRITER: begin
      cfg.req_extra[0] = own_max0(offset);
      cfg.req_extra[1] = own_max0(-offset);
      if (shape == OWN_READER) op(1, OP_STORE, x);
      else atomic(1, AOP_SWAP, x, word ^ 1);
      atomic_value(0, AOP_ADD, y, word, operand);
    end
    OWN_PARKED: begin
      cfg.req_extra[0] = own_max0(offset);
      cfg.rsp_extra[0] = own_max0(-offset);
      atomic_value(0, AOP_ADD, y, word, operand);
      env.cores[0].ack_hold = 1'b0;
    end
    OWN_WAITING: begin
      atomic_value(0, AOP_ADD, y, word, operand);
      wait_cycles(OWN_SETTLE);
      cfg.rsp_extra[2] = own_max0(offset);
      cfg.req_extra[1] = own_max0(-offset);
      op(1, OP_STORE, x);
      env.cores[2].ack_hold = 1'b0;
    end
    OWN_DMA: begin
      if (offset < 0) begin
        atomic_value(0, AOP_ADD, y, word, operand);
        wait_cycles(-offset);
        dma = env.dma.write(1, dma_at(x), 1, 5, DMA_INCR, 1'b0, STRB_ALL);
      end else begin
        dma = env.dma.write(1, dma_at(x), 1, 5, DMA_INCR, 1'b0, STRB_ALL);
        wait_cycles(offset);
        atomic_value(0, AOP_ADD, y, word, operand);
      end
    end
    OWN_TWO: begin
      if (offset <= 0) atomic_value(0, AOP_ADD, y, word, operand);
      else atomic_value(0, AOP_ADD, z, word, operand_z);
      wait_cycles((offset < 0) ? -offset : offset);
      if (offset <= 0) atomic_value(0, AOP_ADD, z, word, operand_z);
      else atomic_value(0, AOP_ADD, y, word, operand);
    end
    default: begin
      // the core's own Abort leaves 1 to 2 * OWN_REACH + 1 cycles after the
      // atomic, because one sent in the same cycle goes first
      atomic_value(0, AOP_ADD, y, word, operand);
      @(posedge clk);
      env.cores[0].tx.remote_abort_t = cycle + longint'(offset + OWN_REACH + 1);
    end
  endcase
  if (hold) begin
    longint from;
    from = cycle;
    wait_cycles(2);
    while (env.cores[0].atomic_pending() && (cycle - from < 20000)) @(posedge clk);
    if (env.cores[0].atomic_pending()) env.sb.error($sformatf("%s: atomic never answered", what));
    env.cores[0].snp_hold = 1'b0;
  end
  tx_commit(0);
  wait_idle();
  out_core = -1;
  cfg.req_extra.delete();
  cfg.rsp_extra.delete();

  // answers and Aborts at the ports
  seen = own_read_log(y, word);
  own_check_answer(what, seen, y, word, old_word, operand, served);
  env.sb.note($sformatf(
              "%s: %s, %0d Aborts, cause %0d at %0d, Comp FAIL at %0d, CompDBID at %0d, CompData at %0d",
              what,
              served ? "served" : "failed",
              seen.aborts,
              seen.cause,
              seen.t_abort,
              seen.t_fail,
              seen.t_dbid,
              seen.t_data
              ));

  // The first of the two lookups decides (Bayburt-HN Interface Specification,
  // section 10). An atomic that finds the transaction ACTIVE is answered Comp
  // FAIL without effect and aborts it with cause ATOMIC, and one that looks up
  // after the abort is performed as without a transaction. The core gets one
  // Abort, unless its own Abort ended the transaction first, and the Abort and
  // the answer may come in either order.
  case (shape)
    OWN_TWO: begin
      seen_z = own_read_log(z, word);
      own_check_answer({what, ", second line"}, seen_z, z, word, old_z, operand_z, served_z);
      if (served == served_z)
        env.sb.error($sformatf(
                     "%s: %0d of two atomics served, expected one", what, served + served_z));
      if ((seen.aborts != 1) || (seen.cause != int'(`BHN_CAUSE_ATOMIC)))
        env.sb.error($sformatf(
                     "%s: %0d Aborts, the first with cause %0d, expected one with cause ATOMIC",
                     what,
                     seen.aborts,
                     seen.cause
                     ));
    end
    OWN_SELF: begin
      if (served && (seen.aborts != 0))
        env.sb.error($sformatf(
                     "%s: atomic served after the core Abort, and the slice sent an Abort too", what
                     ));
      if (!served && ((seen.aborts > 1) ||
                      ((seen.aborts == 1) && (seen.cause != int'(`BHN_CAUSE_ATOMIC)))))
        env.sb.error($sformatf(
                     "%s: atomic answered Comp FAIL, %0d Aborts, the first with cause %0d",
                     what,
                     seen.aborts,
                     seen.cause
                     ));
    end
    default: begin
      if (seen.aborts != 1)
        env.sb.error($sformatf("%s: %0d Aborts sent to core 0, expected one", what, seen.aborts));
      if (!served && (seen.cause != int'(`BHN_CAUSE_ATOMIC)))
        env.sb.error(
            $sformatf(
            "%s: atomic answered Comp FAIL, transaction aborted with cause %0d", what, seen.cause));
      if (served && (seen.cause != ((shape == OWN_DMA) ? int'(`BHN_CAUSE_DMA) :
                                                         int'(`BHN_CAUSE_CONFLICT))))
        env.sb.error($sformatf(
                     "%s: atomic served, transaction aborted with cause %0d", what, seen.cause));
    end
  endcase

  // y read back, then every line home and memory checked
  op(3 % NUM_CORES, OP_LOAD, y);
  wait_idle();
  atomic_flush_round();
  if (env.mem.read(y) !== env.sb.gold(y)) env.sb.error($sformatf("%s: memory of y differs", what));
  if (env.mem.read(z) !== env.sb.gold(z)) env.sb.error($sformatf("%s: memory of z differs", what));
  if (env.mem.read(x) !== env.sb.gold(x)) env.sb.error($sformatf("%s: memory of x differs", what));
endtask

task automatic t_atomic_own_abort();
  line_t x;
  line_t y;
  line_t z;
  atomic_start();
  tx_set_policy(1'b0);
  x = ln(1740, 5);
  y = ln(1741, 5);
  z = ln(1742, 5);
  for (int shape = 0; shape < OWN_SHAPES; shape++) begin
    int served;
    int failed;
    int first_served;
    int last_failed;
    bit got;
    served       = 0;
    failed       = 0;
    first_served = OWN_REACH + 1;
    last_failed  = -OWN_REACH - 1;
    for (int offset = -OWN_REACH; offset <= OWN_REACH; offset++) begin
      own_abort_round(shape, offset, x, y, z, got);
      if (got) begin
        served++;
        if (offset < first_served) first_served = offset;
      end else begin
        failed++;
        last_failed = offset;
      end
    end
    env.sb.note($sformatf(
                "shape %0d: atomic failed at %0d offsets, served at %0d, last failed %0d, first served %0d",
                shape,
                failed,
                served,
                last_failed,
                first_served
                ));
    if ((served == 0) || (failed == 0))
      env.sb.error($sformatf(
                   "shape %0d: the atomic was %s at every offset, so the sweep never crossed the abort",
                   shape,
                   (served == 0) ? "failed" : "served"
                   ));
  end
  dma_drain();
  atomic_checks(env.sb.atomics_fail);
  tx_finish();
  env.dma.final_checks();
endtask

// ============================================================================
// Random
// ============================================================================
// Loads, stores, flushes, transactions and atomics on a small pool. An atomic
// inside a transaction fails it, or runs if the transaction has already lost.
task automatic atomic_program(int cores, int groups, line_t pool[$], int atomic_pct, int tx_pct);
  for (int c = 0; c < cores; c++) begin
    for (int n = 0; n < groups; n++) begin
      int accesses;
      accesses = 1 + env.rng.range(3);
      if (env.rng.pct(tx_pct)) begin
        tx_begin_auto(c);
        for (int j = 0; j < accesses; j++) begin
          line_t line;
          line = pool[env.rng.range(pool.size())];
          if (env.rng.pct(8)) atomic(c, env.rng.range(6), line, env.rng.range(8), env.rng.pct(50));
          else if (env.rng.pct(40)) tx_store(c, line);
          else tx_load(c, line);
        end
        if (env.rng.pct(10)) tx_abort(c);
        else tx_commit(c);
        continue;
      end
      for (int j = 0; j < accesses; j++) begin
        line_t line;
        int    draw;
        line = pool[env.rng.range(pool.size())];
        draw = env.rng.range(100);
        if (draw < atomic_pct) atomic(c, env.rng.range(6), line, env.rng.range(8), env.rng.pct(50));
        else if (draw < atomic_pct + 25) op(c, OP_STORE, line);
        else if (draw < atomic_pct + 35) op(c, OP_FLUSH, line);
        else op(c, OP_LOAD, line);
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
  fork
  case (name)
    "atomic_ops":              t_atomic_ops();
    "atomic_one_line":         t_atomic_one_line();
    "atomic_lines":            t_atomic_lines();
    "atomic_tx":               t_atomic_tx();
    "atomic_fail_keeps_copy":  t_atomic_fail_keeps_copy();
    "atomic_fail_keeps_owner": t_atomic_fail_keeps_owner();
    "atomic_misaligned":       t_atomic_misaligned();
    "atomic_mem_err":          t_atomic_mem_err();
    "atomic_wb_parked":        t_atomic_wb_parked();
    "atomic_own_abort":        t_atomic_own_abort();
    "atomic_random":           t_atomic_random();
    default:                   run_test_lineop(name);
  endcase
  join
endtask
