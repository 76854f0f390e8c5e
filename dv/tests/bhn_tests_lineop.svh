// ============================================================================
// bhn_tests_lineop.svh : TxBegin hold, victim races and line-operation waits
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */

// ============================================================================
// Limits
// ============================================================================
// Longest wait of a held TxBegin beyond two passes at one visit in 16 cycles,
// for the pass end, the epoch charge and the answer (Interface Specification,
// section 9.5)
localparam int SCRUB_HOLD_SLACK = 64;

// ============================================================================
// Helpers
// ============================================================================
// Answer time of every TxBegin of a core, from its REQ to its Comp at the
// slice ports
task automatic lineop_tx_begin_times(int core, ref longint lat[$]);
  lat.delete();
  foreach (txd_req_in[i]) begin
    longint t;
    int     s;
    if ((txd_req_in[i].op != int'(`BHN_OP_TX_BEGIN)) || (txd_req_in[i].node != core)) continue;
    s = txd_answer(i, t);
    if (s != int'(`BHN_ST_OK)) begin
      env.sb.error($sformatf("core %0d TxBegin at %0d answered %0d", core, txd_req_in[i].t, s));
      continue;
    end
    lat.push_back(t - txd_req_in[i].t);
  end
endtask

// Eviction snoops of a line sent from t0 to t1
function automatic int lineop_evictions(line_t l, longint t0, longint t1);
  int n;
  n = 0;
  foreach (txd_snp_out[i])
  if ((txd_snp_out[i].op != int'(`BHN_SNP_ABORT)) && (txd_snp_out[i].tag >= 128) &&
      (txd_snp_out[i].addr[47:6] == l) && (txd_snp_out[i].t >= t0) && (txd_snp_out[i].t <= t1))
    n++;
  return n;
endfunction

// Cycle of the last REQ of a core with this tag before t, -1 when none
function automatic longint lineop_req_before(int core, int tag, longint t);
  longint found;
  found = -1;
  foreach (txd_req_in[i])
  if ((txd_req_in[i].node == core) && (txd_req_in[i].tag == tag) && (txd_req_in[i].t < t))
    found = txd_req_in[i].t;
  return found;
endfunction

// ============================================================================
// TxBegin held for the scrubber
// ============================================================================
// Flood cores keep transactions live over many sets, so a scrub pass is long
// even with free slots, and SCRUB.period is set to its slowest value. Core 0
// then runs short transactions back to back and comes round to an epoch that
// is not clean, so its TxBegin is held. The first two transactions read x0
// and x1, and when the same epochs come round another core writes each line,
// which a stale reader bit must not turn into an abort.
task automatic t_scrub_hold();
  int     flood_cores;
  int     per_core;
  int     marked;
  int     writer;
  int     held;
  longint fastest;
  longint worst;
  longint bound;
  longint lat   [$];
  line_t  x     [2];
  txd_start();
  apb_write(12'h010, 32'd63);
  flood_cores    = (NUM_CORES > 16) ? 16 : NUM_CORES - 2;
  per_core       = (SETS >= 1024) ? 24 : 1;
  writer         = NUM_CORES - 1;
  cfg.capacity   = per_core + 8;
  cfg.max_reads  = 4;
  cfg.remote_lat = 1;
  x[0]           = ln(SETS - 1, 9);
  x[1]           = ln(SETS - 2, 9);

  // long transactions over sets of their own
  marked = 2;
  for (int c = 1; c <= flood_cores; c++) begin
    tx_begin(c, 32'h100 + 32'(c));
    for (int k = 0; k < per_core; k++) tx_load(c, ln(((c - 1) * per_core + k) % SETS, 5 + c));
    marked += per_core;
  end
  for (int c = 1; c <= flood_cores; c++) tx_wait(c, 200000);
  if (marked > SETS) marked = SETS;

  // short transactions of core 0, reads of x0 and x1 first
  txd_clear();
  for (int round = 0; round < 4; round++) begin
    tx_begin(0, 32'h1000 + 32'(round));
    if (round < 2) tx_load(0, x[round]);
    tx_commit(0);
  end
  for (int round = 4; round < 12; round++) begin
    tx_begin(0, 32'h1000 + 32'(round));
    if (round < 6) begin
      tx_wait(0, 200000);
      op(writer, OP_STORE, x[round-4]);
      tx_wait(writer, 200000);
      txd_expect_no_abort(0, $sformatf("stale reader bit of x%0d, same epoch value", round - 4));
    end
    tx_commit(0);
  end
  tx_wait(0, 200000);
  foreach (env.cores[0].tx_hist[i])
  if (env.cores[0].tx_hist[i].outcome != TXO_COMMITTED)
    env.sb.error($sformatf("core 0 transaction %0d did not commit", i));

  // answer times: the fastest is the unheld answer, held ones come later
  // but within two passes at one visit in 16 cycles
  lineop_tx_begin_times(0, lat);
  fastest = 0;
  worst   = 0;
  foreach (lat[i]) begin
    if ((i == 0) || (lat[i] < fastest)) fastest = lat[i];
    if (lat[i] > worst) worst = lat[i];
  end
  held = 0;
  foreach (lat[i]) if (lat[i] > fastest + 8) held++;
  bound = 2 * 16 * (marked + 1) + SCRUB_HOLD_SLACK;
  env.sb.note($sformatf(
              "scrub_hold: %0d of %0d TxBegin held, answers %0d to %0d cycles, %0d marked sets, bound %0d",
              held,
              lat.size(),
              fastest,
              worst,
              marked,
              bound
              ));
  if (lat.size() != 12)
    env.sb.error($sformatf("core 0 sent %0d TxBegin, expected 12", lat.size()));
  if (held == 0) env.sb.error("no TxBegin of core 0 was held, so the hold was not reached");
  if (worst > bound)
    env.sb.error($sformatf(
                 "a TxBegin was answered after %0d cycles, %0d marked sets allow %0d",
                 worst,
                 marked,
                 bound
                 ));

  // the flood transactions end too
  for (int c = 1; c <= flood_cores; c++) tx_commit(c);
  for (int c = 1; c <= flood_cores; c++) tx_wait(c, 200000);
  foreach (env.cores[c])
  foreach (env.cores[c].tx_hist[i])
  if (env.cores[c].tx_hist[i].outcome != TXO_COMMITTED)
    env.sb.error($sformatf("core %0d transaction %0d did not commit", c, i));
  apb_write(12'h010, 32'h0);
  tx_finish();
endtask

// ============================================================================
// Victim of a waiting far atomic or DMA access
// ============================================================================
// Line a sits in a full set with one dirty holder, and every other way has
// two holders, so a miss in the set picks a as its victim. New lines of the
// set are then read while an atomic or DMA access of a arrives, at a range
// of offsets, so the eviction of a falls before, during and after the wait
// of the access. In the busy rounds a ReadUnique with a slow snoop answer
// holds a first. Values are checked by the reference model, and a core reads
// a at the end of each round.
task automatic t_lineop_evict();
  int ways;
  int raced;
  int rounds;
  atomic_start();
  dma_knobs(0);
  txd_clear();
  ways   = WAYS;
  raced  = 0;
  rounds = 0;
  for (int kind = 0; kind < 3; kind++) begin
    for (int busy = 0; busy < 2; busy++) begin
      for (int offset = -6; offset <= 18; offset += 3) begin
        int         set;
        int         tag0;
        line_t      a;
        bhn_dma_txn t;
        set  = (600 + 7 * rounds) % SETS;
        tag0 = 40 + 40 * rounds;
        a    = ln(set, tag0);

        // a dirty in core 1, the other ways shared by cores 2 and 3
        op(1, OP_STORE, a);
        for (int w = 1; w < ways; w++) begin
          op(2, OP_LOAD, ln(set, tag0 + w));
          op(3, OP_LOAD, ln(set, tag0 + w));
        end
        wait_idle();
        txd_clear();

        // a busy line: core 2 takes a while its snoop to core 1 is slow
        if (busy == 1) begin
          cfg.snp_delay = 40;
          op(2, OP_STORE, a);
          wait_cycles(12);
        end

        // misses that need victims, and the access of a at an offset
        if (offset < 0) wait_cycles(-offset);
        for (int w = 0; w < ways; w++) begin
          int reader;
          reader = (NUM_CORES > 4) ? 4 + w % (NUM_CORES - 4) : 3;
          op(reader, OP_LOAD, ln(set, tag0 + ways + w));
        end
        if (offset > 0) wait_cycles(offset);
        t = null;
        case (kind)
          0:       atomic(0, AOP_ADD, a, offset & 7);
          1:       t = env.dma.read(1, dma_at(a));
          default: t = env.dma.write(1, dma_at(a, 8), 1, 4, DMA_INCR, 1'b0, STRB_RANDOM);
        endcase
        if (t != null) dma_wait(t);
        wait_idle();
        cfg.snp_delay = 0;

        // the eviction of a fell in the life of the access
        if (kind == 0) begin
          foreach (txd_dat_out[i]) begin
            longint req;
            if ((txd_dat_out[i].node != 0) || (txd_dat_out[i].op != int'(`BHN_DAT_COMP_DATA)))
              continue;
            req = lineop_req_before(0, txd_dat_out[i].tag, txd_dat_out[i].t);
            if ((req >= 0) && (lineop_evictions(a, req, txd_dat_out[i].t) > 0)) raced++;
          end
        end else if (lineop_evictions(a, t.t_req, t.t_done) > 0) begin
          raced++;
        end

        // the line the slice left, read back by a core
        op(5 % NUM_CORES, OP_LOAD, a);
        wait_idle();
        env.flush_all();
        wait_idle();
        rounds++;
      end
    end
  end
  env.sb.note($sformatf(
              "lineop_evict: %0d rounds, %0d with the line evicted while its access was in progress",
              rounds,
              raced
              ));
  if (raced == 0) env.sb.error("no round evicted the line of a waiting atomic or DMA access");
  atomic_checks();
  dma_finish();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_lineop(string name);
  case (name)
    "scrub_hold":   t_scrub_hold();
    "lineop_evict": t_lineop_evict();
    default:        env.sb.error($sformatf("unknown test %s", name));
  endcase
endtask
