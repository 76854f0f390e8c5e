// ============================================================================
// bhn_tests_dma.svh : DMA port tests
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */

// ============================================================================
// Helpers
// ============================================================================
task automatic dma_knobs(int percent);
  env.dma.ar_gap = percent;
  env.dma.aw_gap = percent;
  env.dma.w_gap  = percent;
  env.dma.r_bp   = percent;
  env.dma.b_bp   = percent;
endtask

task automatic dma_finish(bit counters = 1'b1);
  dma_drain();
  finish_common(counters);
  env.dma.final_checks();
endtask

function automatic logic [47:0] dma_at(line_t line, int offset = 0);
  return {line, 6'(offset)};
endfunction

// Holders of a line by kind: 0 none, 1 S (cores 0 and 1), 2 E and 3 M (core 0)
task automatic dma_hold(line_t line, int kind);
  case (kind)
    1: begin
      op(0, OP_LOAD, line);
      wait_idle();
      op(1, OP_LOAD, line);
    end
    2: op(0, OP_LOAD, line);
    3: op(0, OP_STORE, line);
    default: ;
  endcase
  wait_idle();
endtask

function automatic string dma_kind_name(int kind);
  case (kind)
    1:       return "S";
    2:       return "E";
    3:       return "M";
    default: return "I";
  endcase
endfunction

// Read data against one known line value
task automatic dma_expect_read(bhn_dma_txn txn, line_data_t want, string what);
  if (txn.resp != `BHN_AXI_OKAY) begin
    env.sb.error($sformatf("%s: %s answered %0d", what, txn.text(), txn.resp));
    return;
  end
  foreach (txn.rdata[k])
    if (txn.rdata[k] !== want[(txn.beat_addr(k)/32)*256+:256])
      env.sb.error($sformatf(
                   "%s: %s beat %0d reads %h.., expected %h..",
                   what,
                   txn.text(),
                   k,
                   txn.rdata[k][63:0],
                   want[(txn.beat_addr(k)/32)*256+:64]
                   ));
endtask

// Golden line and memory image after a write that was answered OKAY
task automatic dma_expect_line(line_t line, line_data_t want, string what);
  wait_idle();
  if (env.sb.gold(line) !== want)
    env.sb.error($sformatf("%s: golden line %h is %h.., expected %h..", what, line,
                           env.sb.gold(line), want[63:0]));
  if (env.mem.read(line) !== want)
    env.sb.error($sformatf("%s: memory line %h is %h.., expected %h..", what, line,
                           env.mem.read(line), want[63:0]));
endtask

task automatic dma_expect_resp(bhn_dma_txn txn, logic [1:0] resp, string what);
  if (txn.resp != resp)
    env.sb.error($sformatf("%s: %s answered %0d, expected %0d", what, txn.text(), txn.resp, resp));
endtask

// ============================================================================
// Basic reads and writes
// ============================================================================
// Reads of lines held I, S, E and M, then narrow, unaligned and FIXED reads
task automatic t_dma_read_basic();
  bhn_dma_txn txn;
  start();
  for (int kind = 0; kind < 4; kind++) begin
    line_t      line;
    line_data_t want;
    string      what;
    line = ln(700 + kind, 1);
    what = $sformatf("DMA read of a line held %s", dma_kind_name(kind));
    dma_hold(line, kind);
    want = env.sb.gold(line);
    txn  = env.dma.read(1, dma_at(line));
    dma_wait(txn);
    dma_expect_read(txn, want, what);
    wait_idle();

    // E and M owners are invalidated, S holders keep their copies
    case (kind)
      1: begin
        expect_state(0, line, CL_S, what);
        expect_state(1, line, CL_S, what);
      end
      2, 3: expect_state(0, line, CL_I, what);
      default: ;
    endcase
    if ((kind == 3) && (env.mem.read(line) !== want))
      env.sb.error($sformatf("%s: the dirty line did not reach memory", what));
  end

  // every size, unaligned starts, FIXED single beats
  for (int size = 0; size <= 5; size++) begin
    for (int n = 0; n < 4; n++) begin
      line_t      line;
      int         offset;
      int         start_byte;
      int         len;
      line_data_t want;
      line       = ln(710 + size, 1 + n);
      offset     = env.rng.range(64);
      start_byte = (offset >> size) << size;
      len        = (n == 3) ? 0 : env.rng.range((64 - start_byte) >> size);
      want       = env.sb.gold(line);
      txn        = env.dma.read(2 + n, dma_at(line, offset), len, size,
                                (n == 3) ? DMA_FIXED : DMA_INCR);
      dma_wait(txn);
      dma_expect_read(txn, want, $sformatf("narrow read size %0d", size));
    end
  end
  dma_finish();
endtask

// Full and partial writes of idle lines, narrow writes, and a write that
// invalidates two sharers
task automatic t_dma_write_basic();
  bhn_dma_txn txn;
  line_t      line;
  line_data_t old;
  start();

  // full lines in two beats and in four 16-byte beats, without a memory read
  for (int n = 0; n < 2; n++) begin
    line = ln(720, 1 + n);
    old  = env.sb.gold(line);
    txn  = (n == 0) ? env.dma.write(1, dma_at(line)) : env.dma.write(1, dma_at(line), 3, 4);
    dma_wait(txn);
    dma_expect_resp(txn, `BHN_AXI_OKAY, "full write");
    dma_expect_line(line, env.dma.merge(old, txn), "full write");
    if (env.mem.ar_time.exists(line)) env.sb.error("a full-line DMA write read memory");
    op(2, OP_LOAD, line);
    wait_idle();
  end

  // partial line merged with memory
  line = ln(720, 3);
  old  = env.sb.gold(line);
  txn  = env.dma.write(1, dma_at(line), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
  dma_wait(txn);
  dma_expect_resp(txn, `BHN_AXI_OKAY, "partial write");
  dma_expect_line(line, env.dma.merge(old, txn), "partial write");
  if (!env.mem.ar_time.exists(line)) env.sb.error("a partial DMA write did not read memory");

  // every size, unaligned starts, FIXED single beats
  for (int size = 0; size <= 5; size++) begin
    for (int n = 0; n < 4; n++) begin
      int offset;
      int start_byte;
      int len;
      line       = ln(721 + size, 1 + n);
      old        = env.sb.gold(line);
      offset     = env.rng.range(64);
      start_byte = (offset >> size) << size;
      len        = (n == 3) ? 0 : env.rng.range((64 - start_byte) >> size);
      txn        = env.dma.write(2 + n, dma_at(line, offset), len, size,
                                 (n == 3) ? DMA_FIXED : DMA_INCR);
      dma_wait(txn);
      dma_expect_resp(txn, `BHN_AXI_OKAY, "narrow write");
      dma_expect_line(line, env.dma.merge(old, txn), $sformatf("narrow write size %0d", size));
    end
  end

  // both copies of a shared line invalidated
  line = ln(728, 1);
  dma_hold(line, 1);
  old = env.sb.gold(line);
  txn = env.dma.write(1, dma_at(line));
  dma_wait(txn);
  dma_expect_line(line, env.dma.merge(old, txn), "write of a shared line");
  expect_state(0, line, CL_I, "write of a shared line");
  expect_state(1, line, CL_I, "write of a shared line");
  op(3, OP_LOAD, line);
  dma_finish();
endtask

// Random strobes over lines held M, S, E and I
task automatic t_dma_partial_merge();
  start();
  for (int n = 0; n < 16; n++) begin
    bhn_dma_txn txn;
    line_t      line;
    line_data_t old;
    int         kind;
    string      what;
    kind = n % 4;
    line = ln(730 + n, 1);
    what = $sformatf("partial write of a line held %s", dma_kind_name(kind));
    dma_hold(line, kind);
    old = env.sb.gold(line);
    txn = env.dma.write(n % 3, dma_at(line), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
    dma_wait(txn);
    dma_expect_resp(txn, `BHN_AXI_OKAY, what);
    dma_expect_line(line, env.dma.merge(old, txn), what);
    expect_state(0, line, CL_I, what);
    expect_state(1, line, CL_I, what);

    // the next core read sees the merged line
    op(2, (n % 2 == 1) ? OP_STORE : OP_LOAD, line);
    wait_idle();
  end
  dma_finish();
endtask

// A dirty owner's line is returned, written to memory, and the owner dropped
task automatic t_dma_read_dirty();
  start();
  for (int n = 0; n < 6; n++) begin
    bhn_dma_txn txn;
    line_t      line;
    line_data_t want;
    line = ln(750 + n, 1);
    op(n % 3, OP_STORE, line);
    wait_idle();
    want = env.sb.gold(line);
    txn  = env.dma.read(n, dma_at(line, 32 * (n % 2)), (n % 2 == 1) ? 0 : 1);
    dma_wait(txn);
    dma_expect_read(txn, want, "read of a dirty line");
    wait_idle();
    expect_state(n % 3, line, CL_I, "read of a dirty line");
    if (env.mem.read(line) !== want) env.sb.error("read of a dirty line: memory holds old data");
    op((n + 1) % 3, OP_LOAD, line);
    wait_idle();
  end

  // the read arrives while the store's ReadUnique is still on its way, so it
  // waits behind it and must not use memory data read before the store
  for (int n = 0; n < 8; n++) begin
    bhn_dma_txn txn;
    line_t      line;
    line = ln(756 + n, 1);
    op(n % 3, OP_STORE, line);
    wait_cycles(n);
    txn = env.dma.read(n, dma_at(line));
    dma_wait(txn);
    if (txn.resp != `BHN_AXI_OKAY) env.sb.error($sformatf("%s answered %0d", txn.text(), txn.resp));
    wait_idle();
  end
  dma_finish();
endtask

// A full-line write of a dirty line while memory takes no write. The owner's
// dirty line and the DMA line both wait, and memory must end with the DMA line.
task automatic t_dma_full_after_dirty();
  start();
  for (int n = 0; n < 4; n++) begin
    bhn_dma_txn txn;
    line_t      line;
    line = ln(758 + n, 2);
    op(n % 2, OP_STORE, line);
    wait_idle();
    cfg.mem_bp = 100;
    txn        = env.dma.write(n, dma_at(line));
    dma_wait(txn);
    wait_cycles(300);
    cfg.mem_bp = 0;
    dma_expect_resp(txn, `BHN_AXI_OKAY, "full write of a dirty line");
    dma_expect_line(line, txn.wline, "full write of a dirty line");
    op(2, OP_LOAD, line);
    wait_idle();
  end
  dma_finish();
endtask

// ============================================================================
// DMA against cores
// ============================================================================
// DMA writes and reads of one line against core loads, stores and flushes
task automatic t_dma_write_vs_cores();
  line_t pool[$];
  start();
  backpressure(10);
  dma_knobs(20);
  cfg.snp_delay = 6;
  for (int k = 0; k < 2; k++) pool.push_back(ln(760, k + 1));
  random_ops(cores_used(6), 30, pool, 40, 15, 5);
  for (int n = 0; n < 60; n++) begin
    void'(env.dma.random_access(pool[n%2], n % 4, 70, 0));
    wait_cycles(env.rng.range(60));
  end
  wait_idle();
  dma_finish();
endtask

// Live transactions lose to DMA under both policies, with cause DMA
task automatic dma_tx_case(bit older, int base);
  line_t      read_line;
  line_t      write_line;
  line_t      shared_line;
  line_t      plain_line;
  line_data_t committed;
  bhn_dma_txn txn;
  int         reader;
  int         writer;
  int         sharer;
  string      what;
  what        = older ? "older-wins" : "requester-wins";
  reader      = txd_core(0);
  writer      = txd_core(1);
  sharer      = txd_core(2);
  read_line   = ln(770 + 2 * base, 1);
  write_line  = ln(771 + 2 * base, 1);
  shared_line = ln(771 + 2 * base, 2);
  plain_line  = ln(770 + 2 * base, 2);
  tx_set_policy(older);

  // the reader holds the shared line outside its transaction
  op(reader, OP_LOAD, shared_line);
  wait_idle();
  tx_begin(reader, 32'h10);
  tx_begin(writer, 32'h11);
  tx_begin(sharer, 32'h12);
  tx_wait(reader);
  tx_wait(writer);
  tx_wait(sharer);
  tx_load(reader, read_line);
  tx_store(writer, write_line);
  tx_load(sharer, shared_line);
  tx_wait(reader);
  tx_wait(writer);
  tx_wait(sharer);

  // DMA write of a read-set line, DMA read of a write-set line
  committed = env.sb.gold(write_line);
  txn       = env.dma.write(1, dma_at(read_line), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
  dma_wait(txn);
  dma_expect_resp(txn, `BHN_AXI_OKAY, {what, ": write of a read-set line"});
  txn = env.dma.read(1, dma_at(write_line));
  dma_wait(txn);
  dma_expect_read(txn, committed, {what, ": read of a write-set line"});

  // a DMA read of a shared read-set line conflicts with nothing
  txn = env.dma.read(2, dma_at(shared_line));
  dma_wait(txn);
  wait_cycles(100);
  tx_commit(reader);
  tx_commit(writer);
  tx_commit(sharer);
  tx_wait(reader);
  tx_wait(writer);
  tx_wait(sharer);
  wait_idle();
  expect_tx_aborted(reader, `BHN_CAUSE_DMA, {what, ": reader"});
  expect_tx_aborted(writer, `BHN_CAUSE_DMA, {what, ": writer"});
  expect_tx_committed(sharer, {what, ": reader of a shared line"});

  // a DMA write of a line that a transaction reads while the DMA waits
  tx_begin(sharer, 32'h20);
  tx_wait(sharer);
  txn = env.dma.write(3, dma_at(plain_line));
  tx_store(sharer, plain_line);
  dma_wait(txn);
  tx_wait(sharer);
  tx_commit(sharer);
  tx_wait(sharer);
  wait_idle();
endtask

task automatic t_dma_vs_tx();
  txd_start(1'b0);
  dma_knobs(0);
  dma_tx_case(1'b0, 0);
  env.flush_all();
  wait_idle();
  dma_tx_case(1'b1, 1);
  dma_drain();
  tx_finish();
  env.dma.final_checks();
endtask

// ============================================================================
// Ordering and resources
// ============================================================================
// Many IDs and transactions outstanding under backpressure on every channel.
// Each transaction has a line of its own, so a response out of order carries
// the wrong data or the wrong length. Slow snoops and memory reads let a
// younger transaction of an ID finish at the home node first.
task automatic t_dma_ids();
  bhn_dma_txn txns[$];
  start();
  dma_knobs(30);
  env.dma.w_early = 1'b1;
  cfg.snp_delay   = 60;
  cfg.mem_jitter  = 150;
  for (int n = 0; n < 96; n++) begin
    line_t line;
    line = ln(780 + n / 8, 1 + n % 8);
    if (n % 5 == 0) begin
      op(n % cores_used(8), OP_STORE, line);
    end
    txns.push_back(env.dma.random_access(
                line, env.rng.pct(80) ? env.rng.range(3) : 3 + env.rng.range(13), 50, 0));
    if (n % 24 == 23) wait_cycles(env.rng.range(200));
  end
  foreach (txns[i]) dma_wait(txns[i]);
  dma_knobs(0);
  dma_finish();
endtask

// With every place taken by core reads, the DMA port waits in the grant queue
// and is served
task automatic t_dma_places();
  bhn_dma_txn txns[$];
  start();
  cfg.max_reads = 4;
  cfg.capacity  = 8;
  cfg.mem_lat   = 300;
  for (int c = 0; c < NUM_CORES; c++)
    for (int k = 0; k < 6; k++) op(c, OP_LOAD, ln(790 + k, 1 + c));
  wait_cycles(40);
  for (int n = 0; n < 8; n++) txns.push_back(env.dma.random_access(ln(798, 1 + n), n % 3, 50, 0));
  wait_cycles(200);
  if (env.sb.retries == 0)
    env.sb.error("no RetryAck while the DMA waited: places were not all taken");
  foreach (txns[i]) dma_wait(txns[i], 400000);
  wait_idle();
  dma_finish(1'b1);
endtask

// ============================================================================
// Errors
// ============================================================================
// One error transaction, logged with code DMA on channel AXI with its AxADDR
task automatic dma_error_case(bhn_dma_txn txn, bit overflow, logic [47:0] logged, string what);
  logic [31:0] info;
  logic [47:0] addr;
  dma_wait(txn);
  wait_cycles(20);
  read_error_log(info, addr);
  if (!info[0]) env.sb.error($sformatf("%s: error log empty", what));
  else if ((info[5:2] != `BHN_ERR_DMA) || (info[11:6] != 0) || (info[13:12] != 2'd3) ||
           (addr != logged))
    env.sb.error($sformatf(
                 "%s: log holds code %0d node %0d channel %0d addr %h, expected DMA 0 3 %h",
                 what,
                 info[5:2],
                 info[11:6],
                 info[13:12],
                 addr,
                 logged
                 ));
  if (info[1] != overflow)
    env.sb.error($sformatf("%s: overflow %0d, expected %0d", what, info[1], overflow));
endtask

task automatic t_dma_errors();
  line_t             line;
  line_t             other;
  line_data_t        old;
  bhn_dma_txn        txn;
  bhn_dma_txn        second;
  logic       [31:0] data;
  start();
  line  = ln(800, 1);
  other = line ^ line_t'(1);

  // each kind alone, as a read and as a write
  for (int kind = 0; kind < 6; kind++) begin
    for (int write = 0; write < 2; write++) begin
      logic  [47:0] addr;
      int           len;
      int           size;
      logic  [ 1:0] burst;
      string        what;
      addr  = dma_at(line, 8);
      len   = 1;
      size  = 5;
      burst = DMA_INCR;
      case (kind)
        0: addr = dma_at(other, 8);
        1: addr = dma_at(line, 40);
        2: burst = DMA_WRAP;
        3: burst = DMA_FIXED;
        4: size = 6;
        default: burst = 2'b11;
      endcase
      what = $sformatf("error kind %0d %s", kind, (write != 0) ? "write" : "read");
      txn = (write != 0) ? env.dma.write(kind, addr, len, size, burst) :
          env.dma.read(kind, addr, len, size, burst);
      dma_error_case(txn, 1'b0, addr, what);
      dma_expect_resp(txn, (kind == 0) ? `BHN_AXI_DECERR : `BHN_AXI_SLVERR, what);
      clear_error_log(what);
    end
  end

  // DECERR is checked before the SLVERR kinds
  txn = env.dma.read(1, dma_at(other, 40), 1, 6, DMA_WRAP);
  dma_error_case(txn, 1'b0, dma_at(other, 40), "other slice and bad burst");
  dma_expect_resp(txn, `BHN_AXI_DECERR, "other slice and bad burst");
  clear_error_log("other slice and bad burst");

  // the log keeps the first, a second sets overflow
  txn = env.dma.read(2, dma_at(line, 40));
  dma_error_case(txn, 1'b0, dma_at(line, 40), "first of two errors");
  second = env.dma.write(2, dma_at(other, 0));
  dma_error_case(second, 1'b1, dma_at(line, 40), "second of two errors");
  clear_error_log("two errors");

  // an error keeps its place in the order of its ID
  txn    = env.dma.read(3, dma_at(line), 1);
  second = env.dma.read(3, dma_at(line, 48), 1);
  void'(env.dma.read(3, dma_at(line, 4), 0, 2));
  dma_drain();
  dma_expect_resp(second, `BHN_AXI_SLVERR, "error between reads of one ID");
  clear_error_log("error between reads of one ID");

  // an error write to an owned line touches nothing
  op(0, OP_STORE, line);
  wait_idle();
  txn = env.dma.write(4, dma_at(line, 32), 1);
  dma_wait(txn);
  wait_idle();
  expect_state(0, line, CL_M, "error write of an owned line");
  clear_error_log("error write of an owned line");

  // exclusive read served, exclusive write dropped
  old = env.sb.gold(line);
  txn = env.dma.read(5, dma_at(line), 1, 5, DMA_INCR, 1'b1);
  dma_wait(txn);
  dma_expect_read(txn, old, "exclusive read");
  txn    = env.dma.write(5, dma_at(line), 1, 5, DMA_INCR, 1'b1);
  second = env.dma.read(5, dma_at(line));
  dma_wait(txn);
  dma_wait(second);
  dma_expect_resp(txn, `BHN_AXI_OKAY, "exclusive write");
  dma_expect_read(second, old, "read after an exclusive write");
  dma_expect_line(line, old, "exclusive write");
  apb_read(REG_ERR_INFO, data);
  if (data[0]) env.sb.error($sformatf("exclusive accesses logged an error (ERR_INFO %h)", data));
  dma_finish();
endtask

// A failing memory read answers SLVERR, and a failed partial write writes
// nothing. A full write reads no memory and succeeds.
task automatic t_dma_mem_err();
  line_t             line;
  line_data_t        old;
  bhn_dma_txn        txn;
  logic       [31:0] info;
  logic       [47:0] addr;
  start();
  for (int n = 0; n < 3; n++) begin
    string what;
    line                 = ln(810 + n, 1);
    old                  = env.sb.gold(line);
    what                 = (n == 0) ? "read" : (n == 1) ? "partial write" : "full write";
    env.mem.rd_err[line] = 1'b1;
    case (n)
      0:       txn = env.dma.read(1, dma_at(line));
      1:       txn = env.dma.write(1, dma_at(line), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
      default: txn = env.dma.write(1, dma_at(line));
    endcase
    dma_wait(txn);
    wait_idle();
    env.mem.rd_err.delete(line);
    dma_expect_resp(txn, (n == 2) ? `BHN_AXI_OKAY : `BHN_AXI_SLVERR, what);
    dma_expect_line(line, (n == 2) ? env.dma.merge(old, txn) : old, what);

    // the memory port logs the read error, the DMA port logs nothing
    read_error_log(info, addr);
    if (n < 2) begin
      if (!info[0] || (info[5:2] != `BHN_ERR_AXI_READ) || (info[13:12] != 2'd3) || info[1] ||
          (addr != dma_at(line)))
        env.sb.error($sformatf(
                     "memory error on a DMA %s: ERR_INFO %h address %h, expected one AXI_READ of %h",
                     what,
                     info,
                     addr,
                     dma_at(line)
                     ));
    end else if (info[0]) begin
      env.sb.error($sformatf("full DMA write over a failing line logged ERR_INFO %h", info));
    end
    apb_write(REG_ERR_CLEAR, 32'h1);
    apb_write(REG_IRQ_STATUS, 32'h1);
    op(0, OP_LOAD, line);
    wait_idle();
  end
  dma_finish(1'b0);
endtask

// ============================================================================
// Reset
// ============================================================================
// Reset of the slice in the middle of DMA bursts, then accesses waiting in
// the first cycle after reset. AWREADY and ARREADY stay low while STATUS
// reads init_done clear.
task automatic t_dma_reset_mid();
  bhn_dma_txn        read_txn;
  bhn_dma_txn        write_txn;
  logic       [31:0] data;
  longint            last_low;
  line_t             pool     [$];
  int                n;
  start();
  dma_knobs(20);
  for (int k = 0; k < 6; k++) pool.push_back(ln(815, k + 1));
  random_ops(cores_used(8), 30, pool, 40, 10, 5);
  for (int k = 0; k < 40; k++) void'(env.dma.random_access(pool[k%6], k % 4, 60, 0));

  // reset while a write has some of its W beats out
  n = 0;
  do begin
    bit mid;
    @(posedge clk);
    n++;
    mid = 1'b0;
    foreach (env.dma.w_q[i]) if ((env.dma.w_q[i].w_sent > 0)) mid = 1'b1;
    if (mid && (n > 300)) break;
  end while (n < 5000);
  do_reset();

  // waiting from the first cycle after reset
  dma_knobs(0);
  read_txn  = env.dma.read(1, dma_at(pool[0]));
  write_txn = env.dma.write(2, dma_at(pool[1]), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
  last_low  = -1;
  n         = 0;
  do begin
    apb_read(REG_STATUS, data);
    if (!data[0]) last_low = cycle;
    n++;
  end while (!data[0] && (n < 2000));
  if (!data[0]) env.sb.error("STATUS.init_done never set after reset");

  // STATUS may reach PRDATA up to two cycles late
  if ((env.dma.t_first_ready >= 0) && (env.dma.t_first_ready + 2 < last_low))
    env.sb.error($sformatf(
                 "AWREADY or ARREADY high at %0d, while STATUS read init_done clear at %0d",
                 env.dma.t_first_ready,
                 last_low
                 ));
  dma_wait(read_txn);
  dma_wait(write_txn);
  random_ops(cores_used(8), 10, pool, 40, 10, 5);
  wait_idle();
  env.sb.clear_counts();
  dma_finish(1'b0);
endtask

// ============================================================================
// WriteBack parked behind a DMA write
// ============================================================================
// The owner's WriteBack or WriteClean of the line reaches the slice after the
// DMA write took it. Its lookup no longer finds the owner, so it must not
// write its older data over the merged line.
task automatic t_dma_wb_parked();
  start();
  for (int n = 0; n < 12; n++) begin
    bhn_dma_txn txn;
    line_t      line;
    line_data_t old;
    line = ln(820 + n, 1);
    op(0, OP_STORE, line);
    wait_idle();
    old = env.sb.gold(line);
    txn = env.dma.write(1, dma_at(line), 1, 5, DMA_INCR, 1'b0, STRB_RANDOM);
    wait_cycles(3 * (n % 6));
    op(0, (n < 6) ? OP_FLUSH : OP_WCLEAN, line);
    dma_wait(txn);
    wait_idle();
    dma_expect_line(line, env.dma.merge(old, txn),
                    $sformatf("DMA write, WriteBack %0d cycles later", n));
    op(1, OP_LOAD, line);
    wait_idle();
  end
  if (env.sb.wb_nodata == 0) env.sb.note("no WriteBack was answered without data");
  dma_finish();
endtask

// ============================================================================
// Random traffic
// ============================================================================
task automatic t_dma_random();
  line_t pool[$];
  start();
  backpressure(20);
  dma_knobs(25);
  env.dma.w_early = 1'b1;
  cfg.capacity    = 3;
  cfg.snp_delay   = 6;
  cfg.crd_ret_pct = 10;
  cfg.mem_jitter  = 30;
  for (int k = 0; k < 8; k++) pool.push_back(ln(860 + (k % 2), k + 1));
  random_ops(cores_used(16), 40, pool, 30, 10, 5);
  for (int n = 0; n < 150; n++) begin
    void'(env.dma.random_access(pool[env.rng.range(pool.size())], env.rng.range(6), 50, 5, 5));
    if (env.rng.pct(30)) wait_cycles(env.rng.range(100));
  end
  wait_idle();
  drain_and_check();
  env.dma.final_checks();
  apb_write(REG_ERR_CLEAR, 32'h1);
  check_error_log_clear();
  check_counters();
endtask

// Cores with transactions and far atomics, and DMA, on one pool of lines
task automatic t_dma_atomic_random();
  line_t pool[$];
  atomic_start();
  tx_knobs(10);
  dma_knobs(20);
  tx_set_policy(env.rng.pct(50));
  for (int k = 0; k < 8; k++) pool.push_back(ln(870 + (k % 3), 40 + k));
  atomic_program(cores_used(12), 14, pool, 30, 25);
  for (int n = 0; n < 120; n++) begin
    void'(env.dma.random_access(pool[env.rng.range(pool.size())], env.rng.range(6), 50, 0, 5));
    if (env.rng.pct(30)) wait_cycles(env.rng.range(100));
  end
  wait_idle();
  dma_drain();
  atomic_checks(env.sb.atomics_fail);
  tx_finish();
  env.dma.final_checks();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_dma(string name);
  fork
  case (name)
    "dma_read_basic":       t_dma_read_basic();
    "dma_write_basic":      t_dma_write_basic();
    "dma_partial_merge":    t_dma_partial_merge();
    "dma_read_dirty":       t_dma_read_dirty();
    "dma_full_after_dirty": t_dma_full_after_dirty();
    "dma_write_vs_cores":   t_dma_write_vs_cores();
    "dma_vs_tx":            t_dma_vs_tx();
    "dma_ids":              t_dma_ids();
    "dma_errors":           t_dma_errors();
    "dma_mem_err":          t_dma_mem_err();
    "dma_reset_mid":        t_dma_reset_mid();
    "dma_wb_parked":        t_dma_wb_parked();
    "dma_places":           t_dma_places();
    "dma_random":           t_dma_random();
    "dma_atomic_random":    t_dma_atomic_random();
    default:                run_test_atomic(name);
  endcase
  join
endtask
