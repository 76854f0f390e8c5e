// ============================================================================
// bhn_tests_tx.svh : random transactional tests and their helpers
// ============================================================================

// ============================================================================
// Transaction helpers
// ============================================================================
function automatic void tx_push(int core, op_kind_e kind, line_t line, bit [31:0] ts,
                                bit auto_ts);
  core_op_t entry;
  entry.kind      = kind;
  entry.line      = line;
  entry.ts        = ts;
  entry.auto_ts   = auto_ts;
  entry.data_read = 1'b0;
  env.cores[core%NUM_CORES].op_q.push_back(entry);
endfunction

function automatic void tx_begin(int core, bit [31:0] ts);
  tx_push(core, OP_TX_BEGIN, '0, ts, 1'b0);
endfunction

// Timestamp taken from the cycle in which TxBegin leaves, plus cfg.ts_base
function automatic void tx_begin_auto(int core);
  tx_push(core, OP_TX_BEGIN, '0, '0, 1'b1);
endfunction

function automatic void tx_load(int core, line_t line);
  tx_push(core, OP_TX_LOAD, line, '0, 1'b0);
endfunction

function automatic void tx_store(int core, line_t line);
  tx_push(core, OP_TX_STORE, line, '0, 1'b0);
endfunction

function automatic void tx_commit(int core);
  tx_push(core, OP_TX_COMMIT, '0, '0, 1'b0);
endfunction

function automatic void tx_abort(int core);
  tx_push(core, OP_TX_ABORT, '0, '0, 1'b0);
endfunction

task automatic tx_wait(int core, int limit = 100000);
  longint from;
  from = cycle;
  while (!env.cores[core].settled()) begin
    @(posedge clk);
    if (cycle - from > longint'(limit)) begin
      env.sb.error($sformatf(
                   "core %0d not idle after %0d cycles\n%s", core, limit, env.pending_text()));
      break;
    end
  end
endtask

// Decisions after the write may use the new policy, so the model counts the
// change from the start of the access
task automatic tx_set_policy(bit older);
  env.sb.tx.policy(env.sb.tx.older_wins);
  apb_write(12'h00c, {31'b0, older});
  env.sb.tx.policy(older);
endtask

function automatic bhn_tx_rec tx_newest_done(int core);
  bhn_tx_rec history[$];
  history = env.cores[core].tx_hist;
  for (int i = history.size() - 1; i >= 0; i--)
    if (history[i].outcome != TXO_RUNNING) return history[i];
  return null;
endfunction

task automatic expect_tx_outcome(int core, tx_outcome_e outcome, string what);
  bhn_tx_rec record;
  record = tx_newest_done(core);
  if (record == null)
    env.sb.error($sformatf("%s: core %0d has no finished transaction", what, core));
  else if (record.outcome != outcome)
    env.sb.error($sformatf(
                 "%s: core %0d transaction ts %h ended %0d, expected %0d",
                 what,
                 core,
                 record.ts,
                 record.outcome,
                 outcome
                 ));
endtask

task automatic expect_tx_committed(int core, string what);
  expect_tx_outcome(core, TXO_COMMITTED, what);
endtask

task automatic expect_tx_aborted(int core, logic [3:0] cause, string what);
  bhn_tx_rec record;
  record = tx_newest_done(core);
  if (record == null)
    env.sb.error($sformatf("%s: core %0d has no finished transaction", what, core));
  else if (!record.slice_abort || (record.slice_cause != cause))
    env.sb.error($sformatf(
                 "%s: core %0d transaction ts %h: slice Abort %0d cause %0d, expected cause %0d",
                 what,
                 core,
                 record.ts,
                 record.slice_abort,
                 record.slice_cause,
                 cause
                 ));
endtask

// Abort counters against the model, and the end-of-test transaction checks
task automatic check_tx_counters();
  logic [31:0] conflict;
  logic [31:0] capacity;
  logic [31:0] other;
  logic [31:0] false_conflict;
  apb_read(12'h050, conflict);
  apb_read(12'h054, capacity);
  apb_read(12'h058, other);
  apb_read(12'h05c, false_conflict);
  env.sb.tx.final_checks(int'(conflict), int'(capacity), int'(other), int'(false_conflict), 1'b1);
endtask

task automatic tx_finish();
  finish_common();
  check_tx_counters();
endtask

// ============================================================================
// Random transactional programs
// ============================================================================
// Each core runs a number of groups. A group is a transaction of one to
// longest speculative accesses ended by Commit or by a self-abort, or a few
// plain accesses. Timestamps come from the send cycle, or are drawn from a
// small window so that ties and orders unlike the begin order occur.
task automatic tx_program(int cores, int groups, line_t pool[$], int longest, int store_pct,
                          int plain_pct, int self_abort_pct, int flush_pct,
                          bit [31:0] ts_window = 0, int first = 0);
  for (int c = first; c < first + cores; c++) begin
    for (int n = 0; n < groups; n++) begin
      int accesses;
      if (env.rng.pct(plain_pct)) begin
        accesses = 1 + env.rng.range(3);
        for (int j = 0; j < accesses; j++) begin
          line_t line;
          line = pool[env.rng.range(pool.size())];
          if (env.rng.pct(store_pct)) op(c, OP_STORE, line);
          else if (env.rng.pct(20)) op(c, OP_FLUSH, line);
          else op(c, OP_LOAD, line);
        end
        continue;
      end
      if ((ts_window != 0) && env.rng.pct(50))
        tx_begin(c, 32'(cfg.ts_base) + env.rng.next() % ts_window);
      else tx_begin_auto(c);
      accesses = 1 + env.rng.range(longest);
      for (int j = 0; j < accesses; j++) begin
        line_t line;
        line = pool[env.rng.range(pool.size())];
        if (env.rng.pct(flush_pct)) op(c, OP_FLUSH, line);
        else if (env.rng.pct(store_pct)) tx_store(c, line);
        else tx_load(c, line);
      end
      if (env.rng.pct(self_abort_pct)) tx_abort(c);
      else tx_commit(c);
    end
  end
endtask

function automatic line_q_t tx_pool(int lines, int sets, int first_set);
  line_q_t pool;
  for (int k = 0; k < lines; k++) pool.push_back(ln(first_set + (k % sets), 3000 + k));
  return pool;
endfunction

task automatic tx_knobs(int percent);
  backpressure(percent);
  cfg.capacity    = 4;
  cfg.snp_delay   = 4;
  cfg.ack_delay   = 2;
  cfg.mem_jitter  = 20;
  cfg.crd_ret_pct = 10;
endtask

// Every core works on lines of its own, so there is no conflict and every
// transaction that neither aborts itself nor loses a line to the directory
// commits
task automatic t_tx_disjoint();
  int n;
  start();
  tx_knobs(10);
  tx_set_policy(env.rng.pct(50));
  n = cores_used(12);
  for (int c = 0; c < n; c++) begin
    line_t pool[$];
    for (int k = 0; k < 3; k++) pool.push_back(ln(1050 + c * 3 + k, 3500 + c));
    tx_program(1, 10, pool, 3, 50, 10, 10, 0, 0, c);
  end
  wait_idle();
  tx_finish();

  // no CONFLICT aborts
  foreach (env.cores[c]) begin
    foreach (env.cores[c].tx_hist[i]) begin
      bhn_tx_rec record;
      record = env.cores[c].tx_hist[i];
      if (record.slice_abort && (record.slice_cause == `BHN_CAUSE_CONFLICT))
        env.sb.error($sformatf(
                     "core %0d ts %h aborted CONFLICT on lines no other core uses", c, record.ts));
    end
  end
endtask

// Policy held for the whole run
task automatic tx_random_run(bit older);
  line_t pool[$];
  start();
  if (older) tx_set_policy(1'b1);
  tx_knobs(10);
  pool = tx_pool(10, 3, 1100);
  tx_program(cores_used(12), 12, pool, 4, 40, 10, 10, 3, 32'd600);
  wait_idle();
  tx_finish();
endtask

task automatic t_tx_random();
  tx_random_run(1'b0);
endtask

task automatic t_tx_random_older();
  tx_random_run(1'b1);
endtask

// POLICY rewritten at random while transactions run
task automatic t_tx_policy();
  line_t pool[$];
  start();
  tx_knobs(10);
  pool = tx_pool(8, 2, 1150);
  tx_program(cores_used(12), 14, pool, 4, 40, 10, 5, 2, 32'd400);
  while (!env.idle() && !wd_fired && (env.sb.errors == 0)) begin
    wait_cycles(100 + env.rng.range(400));
    tx_set_policy(env.rng.pct(50));
  end
  wait_idle();
  tx_finish();
endtask

// SNP credits withheld for whole periods, so Aborts and snoops queue up
task automatic t_tx_snp_starve();
  line_t pool[$];
  start();
  tx_knobs(5);
  tx_set_policy(env.rng.pct(50));
  pool = tx_pool(8, 2, 1200);
  tx_program(cores_used(12), 12, pool, 4, 40, 10, 5, 2, 32'd400);
  while (!env.idle() && !wd_fired && (env.sb.errors == 0)) begin
    cfg.bp_snp = 100;
    wait_cycles(200 + env.rng.range(600));
    cfg.bp_snp = 5;
    wait_cycles(200 + env.rng.range(800));
  end
  cfg.bp_snp = 5;
  wait_idle();
  tx_finish();
endtask

// Half of the cores run plain traffic on the lines the transactions use
task automatic t_tx_mixed();
  line_t pool[$];
  int    n;
  start();
  tx_knobs(10);
  tx_set_policy(env.rng.pct(50));
  pool = tx_pool(8, 2, 1250);
  n    = cores_used(16);
  tx_program(n / 2 + 1, 12, pool, 4, 40, 30, 5, 2, 32'd400);

  // plain traffic of the other cores
  for (int c = n / 2 + 1; c < n; c++) begin
    for (int k = 0; k < 30; k++) begin
      line_t line;
      line = pool[env.rng.range(pool.size())];
      case (env.rng.range(4))
        0:       op(c, OP_STORE, line);
        1:       op(c, OP_FLUSH, line);
        default: op(c, OP_LOAD, line);
      endcase
    end
  end
  wait_idle();
  tx_finish();
endtask

// More lines than ways in one set and tiny caches, so read and write sets are
// evicted by the directory (CAPACITY) and by the cores (EVICT)
task automatic t_tx_capacity();
  line_t pool[$];
  start();
  tx_knobs(5);
  tx_set_policy(env.rng.pct(50));
  cfg.capacity = 3;
  for (int k = 0; k < WAYS + 4; k++) pool.push_back(ln(1300, 3100 + k));
  tx_program(cores_used(12), 12, pool, 5, 40, 10, 5, 5, 32'd400);
  wait_idle();
  tx_finish();
endtask

// Other slices abort live transactions and answer some Commits aborted
task automatic t_tx_split();
  line_t pool[$];
  start();
  tx_knobs(10);
  tx_set_policy(env.rng.pct(50));
  cfg.tx_split_pct        = 25;
  cfg.tx_remote_abort_pct = 15;
  pool                    = tx_pool(8, 2, 1350);
  tx_program(cores_used(12), 12, pool, 4, 50, 10, 5, 2, 32'd400);
  wait_idle();
  tx_finish();
endtask

// Timestamps cross 2^32 during the run, with ties broken by core number
task automatic t_tx_wrap();
  line_t pool[$];
  start();
  tx_knobs(5);
  tx_set_policy(1'b1);
  cfg.ts_base = -3000;
  pool = tx_pool(6, 2, 1400);
  tx_program(cores_used(12), 14, pool, 4, 40, 5, 5, 2, 32'd16);
  wait_idle();
  tx_finish();
endtask

// First REQ flit after each reset
logic [4:0] tx_first_req_op;
bit         tx_first_req_seen;
always @(posedge clk) begin
  if (!rst_n) tx_first_req_seen <= 1'b0;
  else if (s_req_valid && !tx_first_req_seen) begin
    tx_first_req_seen <= 1'b1;
    tx_first_req_op   <= s_req_flit[`BHN_REQ_OP];
  end
end

// Reset with transactions in flight, then a TxBegin in the first cycle that
// REQ takes after initialization
task automatic t_tx_reset_mid();
  line_t     pool[$];
  bhn_tx_rec record;
  start();
  tx_knobs(10);
  tx_set_policy(1'b1);
  pool = tx_pool(8, 2, 1450);
  tx_program(cores_used(12), 40, pool, 4, 40, 10, 5, 2, 32'd400);
  wait_cycles(1200 + env.rng.range(800));

  // REQ is not held back, so the TxBegin is the first flit after init_done
  backpressure(0);
  do_reset();
  tx_begin(0, 32'h0000_1000);
  tx_store(0, pool[0]);
  tx_commit(0);
  wait_init();
  tx_wait(0);
  record = tx_newest_done(0);
  if ((record == null) || (record.begin_status != int'(`BHN_ST_OK)) || (record.epoch != 0))
    env.sb.error("TxBegin in the first cycle after initialization was not taken in epoch 0");
  if (!tx_first_req_seen || (tx_first_req_op != `BHN_OP_TX_BEGIN))
    env.sb.error($sformatf(
                 "first REQ flit after reset has op %0h, expected TxBegin", tx_first_req_op));
  expect_tx_committed(0, "first transaction after reset");

  // more traffic after the reset
  env.sb.clear_counts();
  tx_program(cores_used(12), 6, pool, 4, 40, 10, 5, 2, 32'd400);
  wait_idle();
  finish_common(1'b0);
  env.sb.tx.final_checks(0, 0, 0, 0, 1'b0);
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_tx(string name);
  fork
  case (name)
    "tx_random":       t_tx_random();
    "tx_disjoint":     t_tx_disjoint();
    "tx_random_older": t_tx_random_older();
    "tx_policy":       t_tx_policy();
    "tx_snp_starve":   t_tx_snp_starve();
    "tx_mixed":        t_tx_mixed();
    "tx_capacity":     t_tx_capacity();
    "tx_split":        t_tx_split();
    "tx_wrap":         t_tx_wrap();
    "tx_reset_mid":    t_tx_reset_mid();
    default:           run_test_txd(name);
  endcase
  join
endtask
