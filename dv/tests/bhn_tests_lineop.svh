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
// Dispatcher
// ============================================================================
task automatic run_test_lineop(string name);
  case (name)
    "scrub_hold": t_scrub_hold();
    default:      env.sb.error($sformatf("unknown test %s", name));
  endcase
endtask
