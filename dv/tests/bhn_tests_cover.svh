// ============================================================================
// bhn_tests_cover.svh : directed tests for the remaining cover points
// ============================================================================

// ============================================================================
// Writers of an overflowed line
// ============================================================================
// Speculative readers overflow the entry (coarse mode in format 0, a third
// speculative reader in format 1), and a core with a live transaction also
// holds the line outside it. A plain store, a DMA write, a far atomic and a
// transactional store then write the line under each policy. Non-transactional
// writers always win, and the transactional writer began before every holder,
// so it wins under both policies. Every holder is aborted, the plain holder
// only through overflow.
localparam int COVER_WRITER_PLAIN  = 0;
localparam int COVER_WRITER_DMA    = 1;
localparam int COVER_WRITER_ATOMIC = 2;
localparam int COVER_WRITER_TX     = 3;

task automatic cover_overflow_round(bit older_wins, int writer_kind, int round);
  line_t      x;
  int         readers[$];
  int         plain_holder;
  int         writer;
  int         losers [$];
  logic [3:0] cause;
  bhn_dma_txn txn;
  string      what;
  x            = ln(900 + round, 1);
  readers      = '{0, 1, 2};
  plain_holder = (SHARER_FMT == 0) ? 4 : 3;
  writer       = (SHARER_FMT == 0) ? 12 : 5;
  losers       = '{0, 1, 2, plain_holder};
  cause        = (writer_kind == COVER_WRITER_DMA) ? `BHN_CAUSE_DMA : `BHN_CAUSE_CONFLICT;
  what         = $sformatf(
      "%s, %s writer",
      older_wins ? "older-wins" : "requester-wins",
      (writer_kind == COVER_WRITER_PLAIN) ? "plain" :
      (writer_kind == COVER_WRITER_DMA) ? "DMA" :
      (writer_kind == COVER_WRITER_ATOMIC) ? "atomic" : "transactional"
  );
  tx_set_policy(older_wins);
  if (writer_kind == COVER_WRITER_TX) begin
    tx_begin(writer, 32'h100 * 32'(round + 1) - 32'h80);
    tx_wait(writer);
  end

  // overflowed entry
  txd_clear();
  txd_cnt_mark();
  foreach (readers[k]) begin
    tx_begin(readers[k], 32'h100 * 32'(round + 1) + 32'(k));
    tx_load(readers[k], x);
    tx_wait(readers[k]);
  end
  tx_begin(plain_holder, 32'h100 * 32'(round + 1) + 32'h10);
  op(plain_holder, OP_LOAD, x);
  tx_wait(plain_holder);
  txd_quiet();
  txd_cnt_read();
  txd_expect_cnt(TXD_CNT_OVERFLOW, 1, 1, {what, ": speculative readers overflow the entry"});

  // write
  txd_clear();
  txd_cnt_mark();
  case (writer_kind)
    COVER_WRITER_PLAIN: op(writer, OP_STORE, x);
    COVER_WRITER_DMA: begin
      txn = env.dma.write(1, dma_at(x));
      dma_wait(txn);
      dma_expect_resp(txn, `BHN_AXI_OKAY, what);
    end
    COVER_WRITER_ATOMIC: atomic(writer, AOP_ADD, x, 0);
    default: begin
      tx_store(writer, x);
      tx_wait(writer);
    end
  endcase
  txd_quiet();
  foreach (losers[k])
    txd_expect_abort(losers[k], cause, txd_epoch(losers[k]),
                     $sformatf("%s: holder %0d", what, losers[k]));
  txd_expect_no_abort(writer, what);

  // end of the transactions
  foreach (losers[k]) tx_commit(losers[k]);
  foreach (losers[k]) tx_wait(losers[k]);
  if (writer_kind == COVER_WRITER_TX) begin
    tx_commit(writer);
    tx_wait(writer);
  end
  txd_quiet();
  txd_cnt_read();
  foreach (losers[k])
    txd_expect_outcome(losers[k], 1'b0, cause, $sformatf("%s: holder %0d", what, losers[k]));
  txd_expect_cnt(TXD_CNT_FALSE, 1, losers.size(), what);
  if (writer_kind == COVER_WRITER_TX) expect_tx_committed(writer, what);
  env.flush_all();
  wait_idle();
endtask

task automatic t_overflow_writers();
  txd_start();
  dma_knobs(0);
  atomics_sent = 0;
  for (int policy = 0; policy < 2; policy++)
    for (int kind = COVER_WRITER_PLAIN; kind <= COVER_WRITER_TX; kind++)
      cover_overflow_round(policy[0], kind, 4 * policy + kind);
  dma_drain();
  atomic_checks();
  tx_finish();
  env.dma.final_checks();
endtask

// ============================================================================
// Requests overtaken on the way
// ============================================================================
// Core a sends a request over a slow REQ path, and core b takes the line in
// the meantime, so the request finds another holder at its lookup. Each round
// gives a's hold before the request, its operation, b's operation and the
// answer a must get.
typedef struct {
  logic [4:0] opcode;
  bit         a_dirty;
  op_kind_e   a_op;
  bit         a_in_tx;
  op_kind_e   b_op;
  logic [1:0] answer;
} cover_overtake_t;

task automatic t_requests_overtaken();
  cover_overtake_t rounds[$];
  rounds = '{
      '{`BHN_OP_TX_REG_READ,  1'b0, OP_TX_LOAD,  1'b1, OP_STORE, `BHN_ST_FAIL},
      '{`BHN_OP_TX_REG_WRITE, 1'b0, OP_TX_STORE, 1'b1, OP_STORE, `BHN_ST_FAIL},
      '{`BHN_OP_UPGRADE,      1'b0, OP_STORE,    1'b0, OP_STORE, `BHN_ST_FAIL},
      '{`BHN_OP_EVICT,        1'b0, OP_FLUSH,    1'b0, OP_STORE, `BHN_ST_OK},
      '{`BHN_OP_WRITE_BACK,   1'b1, OP_FLUSH,    1'b0, OP_LOAD,  `BHN_ST_OK},
      '{`BHN_OP_WRITE_BACK,   1'b1, OP_FLUSH,    1'b0, OP_STORE, `BHN_ST_OK},
      '{`BHN_OP_WRITE_CLEAN,  1'b1, OP_WCLEAN,   1'b0, OP_LOAD,  `BHN_ST_OK},
      '{`BHN_OP_WRITE_CLEAN,  1'b1, OP_WCLEAN,   1'b0, OP_STORE, `BHN_ST_OK}
  };
  txd_start();
  foreach (rounds[n]) begin
    int              a;
    int              b;
    line_t           x;
    cover_overtake_t round;
    string           what;
    round = rounds[n];
    a     = txd_core(0);
    b     = txd_core(1);
    x     = ln(940 + n, 1);
    what  = $sformatf("round %0d: %s overtaken by core %0d", n, txd_op_name(round.opcode), b);

    // a holds M, or a and b hold S
    if (round.a_dirty) begin
      op(a, OP_STORE, x);
    end else begin
      op(a, OP_LOAD, x);
      wait_idle();
      op(b, OP_LOAD, x);
    end
    wait_idle();
    if (round.a_in_tx) begin
      tx_begin(a, 32'h40 + 32'(n));
      tx_wait(a);
    end

    // b's request is decided long before a's arrives
    txd_clear();
    cfg.req_extra[a] = 300;
    if (round.a_in_tx) tx_push(a, round.a_op, x, '0, 1'b0);
    else op(a, round.a_op, x);
    wait_cycles(20);
    op(b, round.b_op, x);
    tx_wait(a);
    txd_quiet();
    cfg.req_extra.delete(a);

    // answer to a
    txd_expect_status(a, round.opcode, x, round.answer, what);
    if (round.a_in_tx) begin
      tx_commit(a);
      tx_wait(a);
      wait_idle();
      expect_tx_committed(a, what);
    end
    env.flush_all();
    wait_idle();
  end
  tx_finish();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_cover(string name);
  fork
  case (name)
    "overflow_writers":   t_overflow_writers();
    "requests_overtaken": t_requests_overtaken();
    default:              run_test_rate(name);
  endcase
  join
endtask
