// ============================================================================
// bhn_tests_lineop.svh : TxBegin hold, victim races and line-operation waits
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */

// ============================================================================
// Limits
// ============================================================================
// Longest wait of a held TxBegin beyond two passes at one visit in 16 cycles,
// for the pass end, the epoch charge and the answer (Bayburt-HN Interface
// Specification, section 9.5)
localparam int SCRUB_HOLD_SLACK = 64;

// Longest time from a far atomic's REQ to its CompData, and from a DMA
// write's last W beat to its B, under unbroken inbound write data. Inbound
// data adds at most a few cycles to each line operation (Bayburt-HN Interface
// Specification, section 16), but operations of other cores queue ahead, so
// the limit is the memory latency of the test and the normal completion time
// with a margin for that queue.
localparam int LINEOP_MEM_LAT    = 16;
localparam int LINEOP_NORMAL     = 200;
localparam int LINEOP_WAIT_LIMIT = 4 * (LINEOP_MEM_LAT + LINEOP_NORMAL);

// Share of cycles with inbound DAT that makes the write-back traffic unbroken
localparam int LINEOP_DAT_PCT = 90;

// Longest time without Comp, CompDBID or CreditGrant while grants are owed and
// some place is not reserved. A free place is reserved once the answers queued
// ahead of its grant have left, at most 4 (Bayburt-HN Interface Specification,
// section 11), and each answer leaves within 8 cycles, because tracker answers
// take turns with completions and egress serves four sources in turn. A place
// in use answers or frees within a lookup, a write-back line turn of the write
// ordering entry's hold and the line's own (Bayburt-HN Microarchitecture,
// section 11.4) and a retirement wait (Bayburt-HN Microarchitecture, section
// 4.5).
localparam int STORM_ANSWERS   = 4 * 8;
localparam int STORM_LOOKUP    = 2 + 4;
localparam int STORM_WBL_TURN  = (LINEOP_MEM_LAT + 4) + 16;
localparam int STORM_RETIRE    = 2 * TRACKERS - 1;
localparam int STORM_GAP_LIMIT = STORM_ANSWERS + STORM_LOOKUP + STORM_WBL_TURN + STORM_RETIRE;

// ============================================================================
// Helpers
// ============================================================================
// Answer time of every TxBegin of a core, from its REQ to its Comp at the
// slice ports
task automatic lineop_tx_begin_times(int core, ref longint latencies[$]);
  latencies.delete();
  foreach (txd_req_in[i]) begin
    longint answered;
    int     status;
    if ((txd_req_in[i].op != int'(`BHN_OP_TX_BEGIN)) || (txd_req_in[i].node != core)) continue;
    status = txd_answer(i, answered);
    if (status != int'(`BHN_ST_OK)) begin
      env.sb.error(
          $sformatf("core %0d TxBegin at %0d answered %0d", core, txd_req_in[i].t, status));
      continue;
    end
    latencies.push_back(answered - txd_req_in[i].t);
  end
endtask

// Eviction snoops of a line sent from cycle first to cycle last
function automatic int lineop_evictions(line_t line, longint first, longint last);
  int n;
  n = 0;
  foreach (txd_snp_out[i])
    if ((txd_snp_out[i].op != int'(`BHN_SNP_ABORT)) && (txd_snp_out[i].tag >= 128) &&
        (txd_snp_out[i].addr[47:6] == line) && (txd_snp_out[i].t >= first) &&
        (txd_snp_out[i].t <= last))
      n++;
  return n;
endfunction

// Cycle of the last REQ of a core with this tag before cycle cutoff, -1 when none
function automatic longint lineop_req_before(int core, int tag, longint cutoff);
  longint found;
  found = -1;
  foreach (txd_req_in[i])
    if ((txd_req_in[i].node == core) && (txd_req_in[i].tag == tag) && (txd_req_in[i].t < cutoff))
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
  longint latencies[$];
  line_t  x        [2];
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

  // TxBegin answer times
  // The fastest answer is taken as the unheld one. Held answers come later,
  // within two passes at one visit in 16 cycles.
  lineop_tx_begin_times(0, latencies);
  fastest = 0;
  worst   = 0;
  foreach (latencies[i]) begin
    if ((i == 0) || (latencies[i] < fastest)) fastest = latencies[i];
    if (latencies[i] > worst) worst = latencies[i];
  end
  held = 0;
  foreach (latencies[i]) if (latencies[i] > fastest + 8) held++;
  bound = 2 * 16 * (marked + 1) + SCRUB_HOLD_SLACK;
  env.sb.note($sformatf(
              "scrub_hold: %0d of %0d TxBegin held, answers %0d to %0d cycles, %0d marked sets, bound %0d",
              held,
              latencies.size(),
              fastest,
              worst,
              marked,
              bound
              ));
  if (latencies.size() != 12)
    env.sb.error($sformatf("core 0 sent %0d TxBegin, expected 12", latencies.size()));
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
        int         first_tag;
        line_t      a;
        bhn_dma_txn txn;
        set       = (600 + 7 * rounds) % SETS;
        first_tag = 40 + 40 * rounds;
        a         = ln(set, first_tag);

        // a dirty in core 1, the other ways shared by cores 2 and 3
        op(1, OP_STORE, a);
        for (int w = 1; w < ways; w++) begin
          op(2, OP_LOAD, ln(set, first_tag + w));
          op(3, OP_LOAD, ln(set, first_tag + w));
        end
        wait_idle();
        txd_clear();

        // core 2 takes a, with a slow snoop to core 1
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
          op(reader, OP_LOAD, ln(set, first_tag + ways + w));
        end
        if (offset > 0) wait_cycles(offset);
        txn = null;
        case (kind)
          0:       atomic(0, AOP_ADD, a, offset & 7);
          1:       txn = env.dma.read(1, dma_at(a));
          default: txn = env.dma.write(1, dma_at(a, 8), 1, 4, DMA_INCR, 1'b0, STRB_RANDOM);
        endcase
        if (txn != null) dma_wait(txn);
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
        end else if (lineop_evictions(a, txn.t_req, txn.t_done) > 0) begin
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
// Place progress at the ports
// ============================================================================
// A RetryAck owes its core a grant, and a CreditGrant pays it and reserves a
// place until a granted request or a CreditReturn uses it. While grants are
// owed and some place is not reserved, that place is free or in use, so Comp,
// CompDBID or CreditGrant must keep leaving. The longest gap between them in
// that state is measured, and so is the longest stretch with every place
// reserved, in which the slice waits for the cores to resend.
bit     storm_watch;
int     storm_owed;
int     storm_reserved;
longint storm_last_progress;
longint storm_gap_worst;
longint storm_gap_end;
longint storm_full_start;
longint storm_full_worst;
int     storm_rsp_slice   [int];
int     storm_retry_slice [int];

task automatic storm_progress_start();
  storm_rsp_slice.delete();
  storm_retry_slice.delete();
  storm_owed          = 0;
  storm_reserved      = 0;
  storm_last_progress = cycle;
  storm_gap_worst     = 0;
  storm_gap_end       = cycle;
  storm_full_start    = cycle;
  storm_full_worst    = 0;
  storm_watch         = 1'b1;
endtask

always @(posedge clk) begin
  if (rst_n && storm_watch) begin
    int opcode;
    if (s_req_valid) begin
      opcode = int'(s_req_flit[`BHN_REQ_OP]);
      if (opcode == int'(`BHN_OP_CREDIT_RET)) storm_reserved--;
      else if (s_req_flit[`BHN_REQ_GRANTED] && (opcode <= int'(`BHN_OP_ATOM_XOR)) &&
               (opcode != int'(`BHN_OP_EVICT)))
        storm_reserved--;
    end
    if (m_rsp_valid) begin
      opcode = int'(m_rsp_flit[`BHN_RSP_OP]);
      storm_rsp_slice[int'(cycle/256)]++;
      if (opcode == int'(`BHN_RSP_RETRY_ACK)) begin
        storm_retry_slice[int'(cycle/256)]++;
        storm_owed++;
      end else begin
        storm_last_progress = cycle;
      end
      if (opcode == int'(`BHN_RSP_CRD_GRANT)) begin
        storm_owed--;
        storm_reserved++;
      end
    end

    if ((storm_owed == 0) || (storm_reserved >= TRACKERS + RQ_ENTRIES))
      storm_last_progress = cycle;
    if (cycle - storm_last_progress > storm_gap_worst) begin
      storm_gap_worst = cycle - storm_last_progress;
      storm_gap_end   = cycle;
    end

    if ((storm_owed == 0) || (storm_reserved < TRACKERS + RQ_ENTRIES)) storm_full_start = cycle;
    if (cycle - storm_full_start > storm_full_worst) storm_full_worst = cycle - storm_full_start;
  end
end

// ============================================================================
// Line operations under unbroken write-back traffic
// ============================================================================
// Storm cores hold many dirty lines and send WriteBack and WriteClean back
// to back, so inbound DAT carries a flit in nearly every cycle. Far atomics
// and DMA writes of other lines are issued during the storm, and each must
// finish within LINEOP_WAIT_LIMIT. In retry_storm the cores queue every
// request at once, so most are retried, and the check is instead that Comp,
// CompDBID or CreditGrant keep leaving while grants are owed.
int     lineop_dat_cycles;
longint lineop_last_dat;
bit     lineop_window;
int     lineop_dat_slice [int];

always @(posedge clk) begin
  if (rst_n && lineop_window && s_dat_valid) begin
    lineop_dat_cycles++;
    lineop_last_dat = cycle;
    lineop_dat_slice[int'(cycle/256)]++;
  end
end

task automatic t_lineop_wb_storm(bit paced);
  int         storm_cores;
  int         per_core;
  int         first_storm;
  int         atomic_count;
  int         dma_count;
  int         over;
  longint     worst;
  longint     window_start;
  int         budget;
  int         issued;
  int         next_core;
  int         sent     [int];
  longint     window;
  line_t      mine     [int] [$];
  bhn_dma_txn dma_txns [$];
  atomic_start();
  dma_knobs(0);
  cfg.mem_lat   = LINEOP_MEM_LAT;
  cfg.mesh_lat  = 1;
  first_storm   = 2;
  storm_cores   = NUM_CORES - first_storm;
  per_core      = (NUM_CORES >= 64) ? 40 : (NUM_CORES >= 16) ? 96 : 64;
  cfg.capacity  = per_core + 8;
  cfg.max_reads = 4;
  atomic_count  = 24;
  dma_count     = 24;
  budget        = paced ? TRACKERS : NUM_CORES * per_core;

  // storm cores make their lines dirty
  for (int c = first_storm; c < NUM_CORES; c++) begin
    for (int k = 0; k < per_core; k++) begin
      line_t line;
      line = ln((k * NUM_CORES + c) % SETS, 100 + (k * NUM_CORES + c) / SETS);
      mine[c].push_back(line);
      op(c, OP_STORE, line);
    end
  end
  wait_idle(400000);
  txd_clear();

  // the storm, fed so that its requests stay within the places, or queued
  // all at once when not paced, with an atomic or DMA write of an idle line
  // every 8 cycles
  storm_progress_start();
  lineop_dat_cycles = 0;
  lineop_dat_slice.delete();
  lineop_last_dat = cycle;
  window_start    = cycle;
  lineop_window   = 1'b1;
  issued          = 0;
  next_core       = first_storm;
  for (int c = first_storm; c < NUM_CORES; c++) sent[c] = 0;
  for (int step = 0; ; step++) begin
    int outstanding;
    int left;
    outstanding = 0;
    left        = 0;
    for (int c = first_storm; c < NUM_CORES; c++) begin
      outstanding += env.cores[c].op_q.size() + env.cores[c].pend.num();
      left        += mine[c].size() - sent[c];
    end
    for (int k = 0; (k < storm_cores) && (outstanding < budget) && (left > 0); k++) begin
      int c;
      c         = next_core;
      next_core = (next_core + 1 < NUM_CORES) ? next_core + 1 : first_storm;
      if (sent[c] >= mine[c].size()) continue;
      op(c, ((c + sent[c]) % 2 == 0) ? OP_FLUSH : OP_WCLEAN, mine[c][sent[c]]);
      sent[c]++;
      outstanding++;
      left--;
    end
    if ((step >= 200) && (step % 8 == 0) && (issued < atomic_count + dma_count)) begin
      line_t line;
      line = ln((1900 + issued) % SETS, 3000 + issued);
      if (issued % 2 == 0) atomic(0, AOP_ADD, line, issued % 8);
      else
        dma_txns.push_back(env.dma.write(issued % 4, dma_at(line, 16 * (issued % 4)), 0, 4,
                                         DMA_INCR, 1'b0, STRB_RANDOM));
      issued++;
    end
    if ((left == 0) && (issued == atomic_count + dma_count)) break;
    @(posedge clk);
  end
  foreach (dma_txns[i]) dma_wait(dma_txns[i], 400000);
  wait_idle(400000);
  lineop_window = 1'b0;
  storm_watch   = 1'b0;

  // the window ends with the last write-back data
  window = lineop_last_dat - window_start + 1;

  // inbound DAT profile
  begin
    string profile;
    profile = "";
    foreach (lineop_dat_slice[k])
      profile = {profile, $sformatf(" %0d:%0d", k * 256, lineop_dat_slice[k])};
    env.sb.note($sformatf("inbound DAT flits per 256 cycles from cycle%s", profile));
  end

  // completion times at the ports
  worst = 0;
  over  = 0;
  foreach (txd_dat_out[i]) begin
    longint req;
    longint took;
    if ((txd_dat_out[i].node != 0) || (txd_dat_out[i].op != int'(`BHN_DAT_COMP_DATA))) continue;
    req = lineop_req_before(0, txd_dat_out[i].tag, txd_dat_out[i].t);
    if (req < 0) continue;
    took = txd_dat_out[i].t - req;
    if (took > worst) worst = took;
    if (took > LINEOP_WAIT_LIMIT) over++;
  end
  foreach (dma_txns[i]) begin
    longint took;
    took = dma_txns[i].t_done - dma_txns[i].t_req;
    if (took > worst) worst = took;
    if (took > LINEOP_WAIT_LIMIT) over++;
  end
  env.sb.note($sformatf(
              "lineop_wb_storm: inbound DAT in %0d of %0d window cycles (%0d%%), slowest line operation %0d cycles, %0d over the limit %0d",
              lineop_dat_cycles,
              window,
              (100 * lineop_dat_cycles) / window,
              worst,
              over,
              LINEOP_WAIT_LIMIT
              ));

  // outbound RetryAck profile and place progress
  begin
    string profile;
    profile = "";
    foreach (storm_rsp_slice[k])
      profile = {
        profile,
        $sformatf(
            " %0d:%0d/%0d",
            k * 256,
            storm_retry_slice.exists(k) ? storm_retry_slice[k] : 0,
            storm_rsp_slice[k]
        )
      };
    env.sb.note(
        $sformatf("outbound RetryAck of all RSP flits per 256 cycles from cycle%s", profile));
  end
  env.sb.note($sformatf(
              "longest time without Comp, CompDBID or CreditGrant while grants were owed and a place was not reserved: %0d cycles, ending at cycle %0d, limit %0d",
              storm_gap_worst,
              storm_gap_end,
              STORM_GAP_LIMIT
              ));
  env.sb.note($sformatf(
              "longest time with every place reserved while grants were owed: %0d cycles",
              storm_full_worst
              ));

  // limits of the run
  if (!paced) begin
    if (env.sb.retries == 0) env.sb.error("the storm caused no RetryAck");
    if (storm_gap_worst > STORM_GAP_LIMIT)
      env.sb.error($sformatf(
                   "no place freed for %0d cycles up to cycle %0d while grants were owed, limit %0d",
                   storm_gap_worst,
                   storm_gap_end,
                   STORM_GAP_LIMIT
                   ));
  end else begin
    if (100 * lineop_dat_cycles < LINEOP_DAT_PCT * window)
      env.sb.error($sformatf(
                   "inbound DAT in %0d of %0d cycles, below %0d%%, so the traffic was not unbroken",
                   lineop_dat_cycles,
                   window,
                   LINEOP_DAT_PCT
                   ));
    if (over > 0)
      env.sb.error($sformatf(
                   "%0d atomics or DMA writes took longer than %0d cycles (slowest %0d)",
                   over,
                   LINEOP_WAIT_LIMIT,
                   worst
                   ));
  end
  atomic_checks();
  dma_finish();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_lineop(string name);
  fork
  case (name)
    "scrub_hold":      t_scrub_hold();
    "lineop_evict":    t_lineop_evict();
    "lineop_wb_storm": t_lineop_wb_storm(1'b1);
    "retry_storm":     t_lineop_wb_storm(1'b0);
    default:           run_test_cover(name);
  endcase
  join
endtask
