// ============================================================================
// bhn_tests_ecc.svh : directory ECC correction, poisoning and registers
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */

// ============================================================================
// Helpers
// ============================================================================
localparam int ECC_APPLY_LIMIT = 20000;
localparam int ECC_RAW_LIMIT   = 20000;

// Scrub visits write their rows and so take an armed flip. After a
// transaction the test waits this long for the scrubber to clear the marks
// of its sets before it arms again.
localparam int ECC_SCRUB_WAIT  = 8000;

// Tags of requests sent outside the cache model
int ecc_raw_tag = 240;

function automatic int ecc_next_tag();
  ecc_raw_tag = (ecc_raw_tag >= 255) ? 240 : ecc_raw_tag + 1;
  return ecc_raw_tag;
endfunction

// Wait until every model is idle or holds only live transactions
task automatic ecc_settle(int limit = 200000);
  longint from;
  int     quiet;
  from  = cycle;
  quiet = 0;
  while (quiet < IDLE_QUIET) begin
    @(posedge clk);
    if (env.settled() && (env.mem.landed >= env.mesh.home_lines)) quiet++;
    else quiet = 0;
    if (wd_fired || env.sb.errors > env.sb.max_errors) break;
    if (cycle - from > longint'(limit)) begin
      env.sb.error($sformatf("not settled after %0d cycles\n%s", limit, env.pending_text()));
      break;
    end
  end
endtask

// Poll ECC_INJECT until the armed flip has been applied to a row write
task automatic ecc_wait_applied(string what, output bit applied, input int limit = ECC_APPLY_LIMIT,
                                input bit report = 1'b1);
  logic   [31:0] data;
  longint        from;
  from = cycle;
  do apb_read(REG_ECC_INJECT, data); while (data[31] && (cycle - from < longint'(limit)));
  applied = !data[31];
  if (applied && !data[30])
    env.sb.error($sformatf("%s: ECC_INJECT reads %h, disarmed without done", what, data));
  if (!applied && report)
    env.sb.error($sformatf("%s: injection still armed after %0d cycles", what, limit));
  if (applied) env.sb.ecc_injected++;
endtask

// Arm a flip, run the operation whose row write takes it, and wait for it
task automatic ecc_flip(logic [31:0] word, int core, op_kind_e kind, line_t line, string what,
                        bit in_tx = 1'b0);
  bit applied;
  apb_write(REG_ECC_INJECT, word);
  if (in_tx) tx_push(core, kind, line, '0, 1'b0);
  else op(core, kind, line);
  ecc_settle();
  ecc_wait_applied(what, applied);
endtask

task automatic ecc_expect_count(logic [11:0] addr, int want, string what);
  logic [31:0] count;
  apb_read(addr, count);
  if (count != 32'(want))
    env.sb.error($sformatf("%s: %s reads %0d, expected %0d", what,
                           (addr == REG_CNT_ECC_CORRECTED) ? "CNT_ECC_CORRECTED" :
                                                             "CNT_ECC_UNCORRECTED", count, want));
endtask

// One corrected error more, of the flip at codeword position in (set, way).
// way is -1 when the test does not know it. The way reported is returned.
task automatic ecc_expect_corrected(int set, int way, int position, string what,
                                    output int seen_way);
  logic         [31:0] data;
  ecc_ce_info_t        info;
  logic         [ 7:0] want;
  int                  weight;
  env.sb.ecc_ce_expected++;
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_ce_expected, what);
  ecc_expect_count(REG_CNT_ECC_UNCORRECTED, env.sb.ecc_ue_expected, what);
  apb_read(REG_ECC_CE_INFO, data);
  info     = ecc_ce_decode(data);
  seen_way = info.way;
  ecc_syndrome_of(position, want, weight);
  if (!info.valid) begin
    env.sb.error($sformatf("%s: ECC_CE_INFO %h not valid", what, data));
    return;
  end
  if (info.set != set)
    env.sb.error($sformatf("%s: ECC_CE_INFO set %0d, expected %0d", what, info.set, set));
  if ((info.way >= WAYS) || ((way >= 0) && (info.way != way)))
    env.sb.error($sformatf("%s: ECC_CE_INFO way %0d, expected %0d of %0d", what, info.way, way,
                           WAYS));
  if ((info.syndrome == 0) || ((want != 0) && (info.syndrome != want)) ||
      ($countones(info.syndrome) != weight))
    env.sb.error($sformatf("%s: ECC_CE_INFO syndrome %h for codeword bit %0d", what,
                           info.syndrome, position));
  if (info.hard) env.sb.error($sformatf("%s: ECC_CE_INFO reports a hard error", what));
endtask

// Error log and interrupt of one uncorrectable error in set, lowest way
// (-1 when unknown). The model learns the poisoned way from the log, which
// is cleared afterwards unless keep_log is set. IRQ_STATUS is cleared.
task automatic ecc_expect_uncorrected(int set, int way, string what, output int seen_way,
                                      input bit keep_log = 1'b0);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] status;
  env.sb.ecc_ue_expected++;
  seen_way = -1;
  ecc_expect_count(REG_CNT_ECC_UNCORRECTED, env.sb.ecc_ue_expected, what);
  apb_read(REG_ERR_INFO, info);
  apb_read(REG_ERR_ADDR_LOW, low);
  apb_read(REG_ERR_ADDR_HIGH, high);
  if (!info[0] || (info[5:2] != ERR_DIR_UNCORR) || (info[11:6] != 0) ||
      (info[14:12] != ERR_CHAN_DIR))
    env.sb.error($sformatf("%s: ERR_INFO %h, expected code %0h node 0 channel %0d", what, info,
                           ERR_DIR_UNCORR, ERR_CHAN_DIR));
  else seen_way = int'(low[19:16]);
  if ((low[15:0] != 16'(set)) || (low[31:20] != 0) || (high[15:0] != 0) ||
      (int'(low[19:16]) >= WAYS) || ((way >= 0) && (int'(low[19:16]) != way)))
    env.sb.error($sformatf("%s: error address %h_%h, expected set %0d way %0d", what, high[15:0],
                           low, set, way));
  if (!env.sb.ecc_learn_log(info, low))
    env.sb.error($sformatf("%s: the error log names no poisoned way", what));
  apb_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_FATAL] || !status[0])
    env.sb.error($sformatf("%s: IRQ_STATUS %h, expected fatal and error set", what, status));
  if (!keep_log) apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'hf);
endtask

// A further uncorrectable error while the log still holds the first one,
// named by first_set and first_way. The interrupt is set again and the log
// only gains its overflow bit.
task automatic ecc_expect_uncorrected_more(int first_set, int first_way, string what);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] status;
  env.sb.ecc_ue_expected++;
  ecc_expect_count(REG_CNT_ECC_UNCORRECTED, env.sb.ecc_ue_expected, what);
  apb_read(REG_ERR_INFO, info);
  apb_read(REG_ERR_ADDR_LOW, low);
  if (!info[0] || !info[1] || (info[5:2] != ERR_DIR_UNCORR) || (info[14:12] != ERR_CHAN_DIR) ||
      (low[15:0] != 16'(first_set)) || (int'(low[19:16]) != first_way))
    env.sb.error($sformatf(
                 "%s: ERR_INFO %h ERR_ADDR_LO %h, expected the first error (set %0d way %0d) with overflow",
                 what, info, low, first_set, first_way));
  apb_read(REG_IRQ_STATUS, status);
  if (!status[IRQ_FATAL])
    env.sb.error($sformatf("%s: IRQ_STATUS %h, fatal not set again", what, status));
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'hf);
endtask

// No new directory error in the log
task automatic ecc_expect_no_dir_log(string what);
  logic [31:0] info;
  apb_read(REG_ERR_INFO, info);
  if (info[0] && ((info[5:2] == ERR_DIR_UNCORR) || (info[5:2] == ERR_DIR_HARD)))
    env.sb.error($sformatf("%s: ERR_INFO %h logs a directory error", what, info));
endtask

// Answer at the slice ports to one request sent outside the cache model
typedef struct {
  bit         answered;
  bit         comp;
  logic [1:0] comp_status;
  bit         dbid;
  bit         data;
  logic [1:0] data_status;
  logic [1:0] data_state;
} ecc_raw_answer_t;

task automatic ecc_raw_request(int core, logic [4:0] opcode, logic [47:0] addr,
                               output ecc_raw_answer_t answer);
  int     tag;
  int     checked;
  longint from;
  tag    = ecc_next_tag();
  answer = '{default: 0};
  env.cores[core].rsp_log.delete();
  out_core = core;
  out_log.delete();
  env.cores[core].raw_req(opcode, core, tag, addr, 1'b0);
  from    = cycle;
  checked = 0;
  while (!answer.answered && (cycle - from < longint'(ECC_RAW_LIMIT)) && !wd_fired) begin
    @(posedge clk);
    foreach (env.cores[core].rsp_log[i]) begin
      rsp_flit_t flit;
      flit = env.cores[core].rsp_log[i];
      if (int'(flit[`BHN_RSP_TAG]) != tag) continue;
      if (flit[`BHN_RSP_OP] == `BHN_RSP_COMP) begin
        answer.comp        = 1'b1;
        answer.comp_status = flit[`BHN_RSP_STATUS];
        answer.answered    = 1'b1;
      end else if ((flit[`BHN_RSP_OP] == `BHN_RSP_COMP_DBID) && !answer.dbid) begin
        // an atomic's operand, which the slice must not apply
        answer.dbid = 1'b1;
        for (int b = 0; b < 2; b++)
          env.mesh.send_dat(core, mk_dat(`BHN_DAT_WRITE_DATA, core, int'(flit[`BHN_RSP_DBID]),
                                         b[0], `BHN_ST_OK, `BHN_CS_I, {8{32'h0bad_0001}}));
      end
    end
    foreach (out_log[i]) begin
      if ((out_log[i].chan != OUT_DAT) || (out_log[i].tag != tag)) continue;
      answer.data        = 1'b1;
      answer.data_status = 2'(out_log[i].status);
      answer.answered    = 1'b1;
    end

    // data forwarded by an owner never crosses the slice ports
    if (!answer.answered && !env.cores[core].pend.exists(tag)) begin
      answer.data     = 1'b1;
      answer.answered = 1'b1;
    end
  end
  out_core = -1;
  if (!answer.answered)
    env.sb.error($sformatf("core %0d %s %h: no answer after %0d cycles", core, op_name(opcode),
                           addr, ECC_RAW_LIMIT));

  // a read served by mistake still gets its CompAck, so the slice moves on
  if (answer.data && (answer.data_status == `BHN_ST_OK) && (opcode < `BHN_OP_ATOM_SWAP)) begin
    wait_cycles(8);
    env.mesh.send_rsp(core, mk_rsp(`BHN_RSP_COMP_ACK, core, tag, `BHN_CS_I, 1'b0, 1'b0, addr));
  end
  env.cores[core].pend.delete(tag);
  wait_cycles(16);
endtask

// A request of a core checked against the answer the model predicts
task automatic ecc_raw_expect(int core, logic [4:0] opcode, line_t line, string what);
  ecc_raw_answer_t                   answer;
  bhn_sb::ecc_answer_e               want;
  logic                [47:0]        addr;
  addr = {line, 6'b0};
  want = env.sb.ecc_answer(opcode, line);
  ecc_raw_request(core, opcode, addr, answer);
  case (want)
    bhn_sb::ECC_COMP_ERR:
    if (!answer.comp || answer.data || (answer.comp_status != `BHN_ST_ERR))
      env.sb.error($sformatf(
                   "%s: core %0d %s %h answered Comp %0d status %0d, CompData %0d, expected Comp ERR",
                   what, core, op_name(opcode), addr, answer.comp, answer.comp_status, answer.data));
    bhn_sb::ECC_COMPDATA_ERR:
    if (!answer.data || answer.comp || (answer.data_status != `BHN_ST_ERR))
      env.sb.error($sformatf(
                   "%s: core %0d %s %h answered Comp %0d, CompData %0d status %0d, expected CompData ERR",
                   what, core, op_name(opcode), addr, answer.comp, answer.data, answer.data_status));
    default:
    env.sb.error($sformatf("%s: the model serves core %0d %s %h, no error case", what, core,
                           op_name(opcode), addr));
  endcase
endtask

// A transactional read of a line that misses, inside a transaction that the
// core then aborts itself
task automatic ecc_raw_tx_expect(int core, logic [4:0] opcode, line_t line, string what);
  ecc_raw_answer_t answer;
  ecc_raw_request(core, `BHN_OP_TX_BEGIN, 48'(cycle), answer);
  if (!answer.comp || (answer.comp_status != `BHN_ST_OK))
    env.sb.error($sformatf("%s: TxBegin of core %0d answered status %0d", what, core,
                           answer.comp_status));
  ecc_raw_expect(core, opcode, line, what);
  ecc_raw_request(core, `BHN_OP_ABORT, 48'(`BHN_CAUSE_SELF), answer);
  if (!answer.comp || (answer.comp_status != `BHN_ST_OK))
    env.sb.error($sformatf("%s: Abort of core %0d answered status %0d", what, core,
                           answer.comp_status));
endtask

// DMA access of one line with the response the model predicts
task automatic ecc_dma_expect(bit write, line_t line, string what);
  bhn_dma_txn txn;
  line_data_t previous;
  previous = env.mem.read(line);
  txn    = write ? env.dma.write(1, dma_at(line)) : env.dma.read(1, dma_at(line));
  txn.exp_resp = env.sb.ecc_dma_resp(line);
  dma_wait(txn);
  wait_idle();
  if (write && (txn.exp_resp != `BHN_AXI_OKAY) && (env.mem.read(line) !== previous))
    env.sb.error($sformatf("%s: DMA write answered %0d reached memory", what, txn.resp));
endtask

// Flush a poisoned way back to I, and tell the model
task automatic ecc_flush_poisoned(int set, int way, string what);
  int took;
  flush_way(set, way, took);
  if (took < 0) env.sb.error($sformatf("%s: flush of set %0d way %0d never ended", what, set, way));
  env.sb.ecc_way_flushed(set, way);
endtask

task automatic ecc_finish();
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_ce_expected, "end of test");
  ecc_expect_count(REG_CNT_ECC_UNCORRECTED, env.sb.ecc_ue_expected, "end of test");
  finish_common();
endtask

// ============================================================================
// Corrected errors
// ============================================================================
// One flip in each field class of an entry, taken by the row write of a
// request that changes the entry. A lookup of another line of the set then
// corrects it, and a second flip aimed by the way field at the way reported
// must be reported in the same way. Loads of every holder check the line.
task automatic t_ecc_correct_fields();
  ecc_field_t fields[$];
  start();
  ecc_fields_of(cfg, fields);
  foreach (fields[i]) begin
    int    set;
    int    way;
    int    again;
    line_t a;
    line_t b;
    string what;
    bit    in_tx;
    set   = (20 + 3 * i) % SETS;
    a     = ln(set, 60 + i);
    b     = ln(set, 90 + i);
    what  = $sformatf("flip of %s (bit %0d)", fields[i].name, fields[i].position);
    in_tx = fields[i].setup != FIELD_PLAIN;

    // holders before the flip
    op(0, (i % 2) ? OP_STORE : OP_LOAD, a);
    wait_idle();
    if (in_tx) begin
      tx_begin_auto(1);
      tx_wait(1);
    end

    // the row write that takes the flip
    case (fields[i].setup)
      FIELD_TX_READ:  ecc_flip(ecc_inject_word(fields[i].position), 1, OP_TX_LOAD, a, what, 1'b1);
      FIELD_TX_WRITE: ecc_flip(ecc_inject_word(fields[i].position), 1, OP_TX_STORE, a, what, 1'b1);
      default:
      ecc_flip(ecc_inject_word(fields[i].position), 1, (i % 4 == 1) ? OP_STORE : OP_LOAD, a, what);
    endcase

    // a lookup of another line of the set corrects the row
    op(2, OP_LOAD, b);
    ecc_settle();
    ecc_expect_corrected(set, -1, fields[i].position, what, way);

    // the same way named by the way field
    ecc_flip(ecc_inject_word(fields[i].position, 0, 1'b0, way, 1'b0), 3, OP_LOAD, b,
             {what, " by way"});
    op(3, OP_FLUSH, b);
    ecc_settle();
    ecc_expect_corrected(set, way, fields[i].position, {what, " by way"}, again);

    // the line is intact and coherent
    if (in_tx) begin
      tx_commit(1);
      tx_wait(1);
    end
    op(2, OP_LOAD, a);
    op(3, OP_STORE, a);
    op(0, OP_LOAD, a);
    wait_idle();
    ecc_expect_no_dir_log(what);
    env.flush_all();
    wait_idle();
    if (in_tx) wait_cycles(ECC_SCRUB_WAIT);
  end
  ecc_finish();
  check_tx_counters();
endtask

// The first lookup that meets the flip comes from a core request, an Evict,
// a speculative scrub visit, a patrol visit and a flush lookup in turn. No
// other source touches the set meanwhile, which the unchanged counter shows.
task automatic t_ecc_correct_sources();
  int    way;
  int    took;
  line_t a;
  int    set;
  start();

  // core request
  set = 40 % SETS;
  a   = ln(set, 1);
  ecc_flip(ecc_inject_word(5), 0, OP_LOAD, a, "request");
  wait_cycles(200);
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_ce_expected, "request, before its lookup");
  op(1, OP_LOAD, a);
  wait_idle();
  ecc_expect_corrected(set, -1, 5, "request", way);
  expect_grant(1, a, CL_S, "request after the correction");
  env.flush_all();
  wait_idle();

  // Evict
  set = 41 % SETS;
  a   = ln(set, 2);
  ecc_flip(ecc_inject_word(ECC_CHECK_FIRST + 3), 0, OP_LOAD, a, "Evict");
  wait_cycles(200);
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_ce_expected, "Evict, before its lookup");
  op(0, OP_FLUSH, a);
  wait_idle();
  ecc_expect_corrected(set, -1, ECC_CHECK_FIRST + 3, "Evict", way);
  op(1, OP_LOAD, a);
  wait_idle();
  expect_grant(1, a, CL_E, "read after the Evict");
  env.flush_all();
  wait_idle();

  // speculative scrub visit of the set that the transactional read marked
  set = 42 % SETS;
  a   = ln(set, 3);
  tx_begin_auto(0);
  tx_wait(0);
  ecc_flip(ecc_inject_word(17), 0, OP_TX_LOAD, a, "scrub visit", 1'b1);
  begin
    logic   [31:0] count;
    longint        from;
    from = cycle;
    do apb_read(REG_CNT_ECC_CORRECTED, count);
    while ((count == 32'(env.sb.ecc_ce_expected)) && (cycle - from < 4000));
  end
  ecc_expect_corrected(set, -1, 17, "scrub visit", way);
  tx_commit(0);
  tx_wait(0);
  wait_idle();
  op(1, OP_LOAD, a);
  wait_idle();
  env.flush_all();
  wait_idle();
  wait_cycles(ECC_SCRUB_WAIT);

  // patrol visit
  set = 1;
  a   = ln(set, 4);
  ecc_flip(ecc_inject_word(60), 0, OP_STORE, a, "patrol visit");
  wait_cycles(200);
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_ce_expected, "patrol, before its visit");
  apb_write(REG_PATROL, 32'd64);
  begin
    logic   [31:0] count;
    longint        from;
    from = cycle;
    do apb_read(REG_CNT_ECC_CORRECTED, count);
    while ((count == 32'(env.sb.ecc_ce_expected)) && (cycle - from < 64 * 16 + 4000));
  end
  apb_write(REG_PATROL, 32'd0);
  ecc_expect_corrected(set, -1, 60, "patrol visit", way);
  op(1, OP_LOAD, a);
  wait_idle();
  env.flush_all();
  wait_idle();

  // flush lookup of another way of the set
  set = 43 % SETS;
  a   = ln(set, 5);
  ecc_flip(ecc_inject_word(ECC_CHECK_FIRST + 7), 0, OP_LOAD, a, "flush lookup");
  wait_cycles(200);
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_ce_expected, "flush, before its lookup");
  flush_way(set, WAYS - 1, took);
  if (took < 0) env.sb.error("flush lookup: the flush never ended");
  wait_idle();
  ecc_expect_corrected(set, -1, ECC_CHECK_FIRST + 7, "flush lookup", way);
  op(1, OP_LOAD, a);
  wait_idle();
  ecc_finish();
endtask

// ============================================================================
// Uncorrectable errors
// ============================================================================
// A double flip poisons the way of line a. Each request class that misses in
// the set is answered with an error and changes nothing, while hits on line
// b in another way are served. A flush of the poisoned way ends the test.
task automatic t_ecc_poison_answers();
  int    set;
  int    way;
  int    logged;
  int    writes_before;
  line_t a;
  line_t b;
  line_t c;
  line_t d;
  start();
  set = 60 % SETS;
  a   = ln(set, 1);
  b   = ln(set, 2);
  c   = ln(set, 3);
  d   = ln(set, 4);
  op(1, OP_LOAD, b);
  wait_idle();
  op(2, OP_LOAD, b);
  wait_idle();

  // the way of a, from a corrected flip
  ecc_flip(ecc_inject_word(5), 0, OP_LOAD, a, "way of the line");
  op(3, OP_LOAD, a);
  wait_idle();
  ecc_expect_corrected(set, -1, 5, "way of the line", way);

  // double flip, found by a hit on b
  ecc_flip(ecc_inject_word(7, 20, 1'b1), 1, OP_LOAD, a, "double flip");
  op(3, OP_LOAD, b);
  wait_idle();
  expect_grant(3, b, CL_S, "hit beside the poisoned way");
  ecc_expect_uncorrected(set, way, "double flip", logged);
  env.sb.ecc_poisoned(set, way, a, 1'b1);

  // misses answered with errors, with no snoop, memory write or allocation
  clear_snoops();
  writes_before = env.mem.writes;
  ecc_raw_expect(2, `BHN_OP_READ_SHARED, c, "ReadShared miss");
  ecc_raw_expect(2, `BHN_OP_READ_SHARED, a, "ReadShared of the poisoned line");
  ecc_raw_expect(2, `BHN_OP_READ_UNIQUE, d, "ReadUnique miss");
  ecc_raw_expect(3, `BHN_OP_UPGRADE, a, "Upgrade of the poisoned line");
  ecc_raw_tx_expect(2, `BHN_OP_TX_READ_SH, c, "TxReadShared miss");
  ecc_raw_tx_expect(2, `BHN_OP_TX_READ_UN, d, "TxReadUnique miss");
  ecc_raw_tx_expect(3, `BHN_OP_TX_REG_READ, a, "TxRegRead of the poisoned line");
  ecc_raw_tx_expect(3, `BHN_OP_TX_REG_WRITE, a, "TxRegWrite of the poisoned line");
  ecc_raw_expect(2, `BHN_OP_ATOM_ADD, c, "AtomicAdd miss");
  ecc_raw_expect(2, `BHN_OP_ATOM_SWAP, a, "AtomicSwap of the poisoned line");
  ecc_dma_expect(1'b0, c, "DMA read miss");
  ecc_dma_expect(1'b1, d, "DMA write miss");
  ecc_dma_expect(1'b0, a, "DMA read of the poisoned line");
  ecc_raw_expect(3, `BHN_OP_READ_SHARED, c, "second ReadShared miss");
  foreach (env.cores[k]) expect_snoops(k, 0, 0, 0, "requests answered with errors");
  if (env.mem.writes != writes_before)
    env.sb.error($sformatf("requests answered with errors wrote memory %0d times",
                           env.mem.writes - writes_before));

  // hits served
  op(0, OP_LOAD, b);
  wait_idle();
  expect_grant(0, b, CL_S, "read hit beside the poisoned way");
  op(2, OP_STORE, b);
  op(3, OP_LOAD, b);
  wait_idle();
  ecc_dma_expect(1'b0, b, "DMA read hit");
  ecc_dma_expect(1'b1, b, "DMA write hit");

  // nothing more was counted or logged
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_ce_expected, "after the error answers");
  ecc_expect_count(REG_CNT_ECC_UNCORRECTED, env.sb.ecc_ue_expected, "after the error answers");
  ecc_expect_no_dir_log("after the error answers");

  // the holders of a leave, then the poisoned way goes back to I
  env.flush_all();
  wait_idle();
  ecc_flush_poisoned(set, way, "poisoned way");
  op(2, OP_LOAD, c);
  op(3, OP_STORE, a);
  wait_idle();
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'hf);
  ecc_finish();
endtask

// Design review row 45. The owner of a line whose way was poisoned writes it
// back (WriteBack, then WriteClean in a second set), and memory must receive
// the data although the lookup misses. The second error finds the log full,
// so its set is recovered by a flush of every way.
task automatic t_ecc_poison_writeback();
  int    set;
  int    set2;
  int    way;
  line_t a;
  line_t a2;
  start();
  set  = 70 % SETS;
  set2 = (set + 1) % SETS;
  a    = ln(set, 1);
  a2   = ln(set2, 1);

  // WriteBack
  ecc_flip(ecc_inject_word(9, 33, 1'b1), 0, OP_STORE, a, "owner's way");
  op(0, OP_FLUSH, a);
  wait_idle();
  ecc_expect_uncorrected(set, -1, "WriteBack lookup", way, 1'b1);
  env.sb.ecc_poisoned(set, way, a, 1'b1);
  if (env.mem.read(a) !== env.sb.gold(a))
    env.sb.error($sformatf("WriteBack into the poisoned set: memory line %h is %h.., expected %h..",
                           a, env.mem.read(a), env.sb.gold(a)));

  // WriteClean
  ecc_flip(ecc_inject_word(11, ECC_CHECK_FIRST + 2, 1'b1), 1, OP_STORE, a2, "second owner's way");
  op(1, OP_WCLEAN, a2);
  wait_idle();
  ecc_expect_uncorrected_more(set, way, "WriteClean lookup");
  env.sb.ecc_poisoned(set2, -1, a2, 1'b1);
  if (env.mem.read(a2) !== env.sb.gold(a2))
    env.sb.error($sformatf(
                 "WriteClean into the poisoned set: memory line %h is %h.., expected %h..", a2,
                 env.mem.read(a2), env.sb.gold(a2)));
  expect_state(1, a2, CL_E, "WriteClean into the poisoned set");
  if (env.sb.wb_nodata != 0)
    env.sb.error($sformatf("%0d write-backs answered Comp without data", env.sb.wb_nodata));

  // both lines now miss
  ecc_raw_expect(2, `BHN_OP_READ_SHARED, a, "read of the written-back line");
  ecc_raw_expect(2, `BHN_OP_READ_SHARED, a2, "read of the written-clean line");

  // the slice recovers, and later readers get the written data from memory
  env.flush_all();
  wait_idle();
  ecc_flush_poisoned(set, way, "WriteBack's way");
  flush_set(set2, "set of the WriteClean, not named by the log");
  env.sb.ecc_set_flushed(set2);
  op(2, OP_LOAD, a);
  op(3, OP_LOAD, a2);
  wait_idle();
  expect_grant(2, a, CL_E, "read after recovery");
  expect_grant(3, a2, CL_E, "read after recovery");
  ecc_finish();
endtask

// Design review row 46. Recovery from a poisoned way: every core writes back
// and invalidates its lines of the slice, then the poisoned way is flushed.
// Later accesses of every line of the set must be coherent.
task automatic t_ecc_recovery();
  int             set;
  int             way;
  int             took;
  line_t          a;
  line_t          b;
  line_t          c;
  logic    [31:0] evictions_before;
  logic    [31:0] evictions_after;
  start();
  set = 80 % SETS;
  a   = ln(set, 1);
  b   = ln(set, 2);
  c   = ln(set, 3);
  op(1, OP_LOAD, b);
  op(2, OP_LOAD, b);
  wait_idle();

  // the owner's way is poisoned, and a hit on b finds it
  ecc_flip(ecc_inject_word(40, 41, 1'b1), 0, OP_STORE, a, "owner's way");
  op(3, OP_LOAD, b);
  wait_idle();
  ecc_expect_uncorrected(set, -1, "hit beside the owner's way", way);
  env.sb.ecc_poisoned(set, way, a, 1'b1);

  // no read is served from stale memory while the owner holds the line
  ecc_raw_expect(2, `BHN_OP_READ_SHARED, a, "read of the owned line");
  ecc_raw_expect(3, `BHN_OP_READ_UNIQUE, c, "miss in the poisoned set");

  // recovery
  env.flush_all();
  wait_idle();
  if (env.mem.read(a) !== env.sb.gold(a))
    env.sb.error($sformatf("recovery: memory line %h is %h.. after the write-backs, expected %h..",
                           a, env.mem.read(a), env.sb.gold(a)));
  apb_read(REG_CNT_EVICTIONS, evictions_before);
  ecc_flush_poisoned(set, way, "recovery");
  apb_read(REG_CNT_EVICTIONS, evictions_after);
  if (evictions_after != evictions_before)
    env.sb.error($sformatf("recovery: the flush of the poisoned way counted %0d evictions",
                           reg_delta(evictions_after, evictions_before)));

  // coherent data on later accesses
  op(2, OP_LOAD, a);
  wait_idle();
  expect_grant(2, a, CL_E, "first read after recovery");
  op(3, OP_STORE, a);
  op(1, OP_LOAD, a);
  op(0, OP_LOAD, c);
  op(1, OP_STORE, b);
  wait_idle();
  for (int k = 0; k <= WAYS; k++) op(k % NUM_CORES, (k % 2) ? OP_STORE : OP_LOAD, ln(set, 10 + k));
  wait_idle();
  foreach (env.cores[k]) if (k < 4) op(k, OP_LOAD, a);
  wait_idle();
  ecc_expect_count(REG_CNT_ECC_UNCORRECTED, env.sb.ecc_ue_expected, "after recovery");
  ecc_expect_no_dir_log("after recovery");
  ecc_finish();
endtask

// ============================================================================
// Random traffic with flips
// ============================================================================
// Loads, stores, flushes, transactions, atomics and DMA accesses on a small
// pool, with single flips armed at random points, in random ways and bits.
// Every armed flip is applied before the end, and a load of every set of the
// pool then corrects any flip still in the arrays, so every flip is counted.
task automatic t_ecc_random();
  line_t pool[$];
  int    sets_used[int];
  bit    busy;
  start();
  atomics_sent = 0;
  tx_knobs(10);
  dma_knobs(20);
  tx_set_policy(env.rng.pct(50));
  for (int k = 0; k < 12; k++) pool.push_back(ln(1500 + 7 * (k % 4), 40 + k));
  atomic_program(cores_used(12), 14, pool, 15, 25);
  busy = 1'b1;
  fork
    begin
      for (int n = 0; n < 120; n++) begin
        void'(env.dma.random_access(pool[env.rng.range(pool.size())], env.rng.range(6), 50, 0, 5));
        if (env.rng.pct(30)) wait_cycles(env.rng.range(100));
      end
    end
    begin
      for (int n = 0; n < 24; n++) begin
        bit applied;
        wait_cycles(40 + env.rng.range(400));
        apb_write(REG_ECC_INJECT, ecc_inject_word(env.rng.range(ECC_CODE_BITS), 0, 1'b0,
                                                  env.rng.range(WAYS), env.rng.pct(50)));
        ecc_wait_applied($sformatf("random flip %0d", n), applied, 4000, 1'b0);

        // traffic may have ended, so a load applies the flip
        while (!applied && !wd_fired) begin
          line_t line;
          line = pool[env.rng.range(pool.size())];
          foreach (env.cores[c]) begin
            if (env.cores[c].state(line) != CL_I) continue;
            op(c, OP_LOAD, line);
            break;
          end
          ecc_wait_applied($sformatf("random flip %0d", n), applied, 4000, 1'b0);
        end
      end
    end
  join
  wait_idle();
  dma_drain();

  // a DMA read looks up its set whoever holds the line, so one of each set
  // of the pool corrects what is left
  foreach (pool[i]) begin
    bhn_dma_txn txn;
    if (sets_used.exists(cfg.set_of(pool[i]))) continue;
    sets_used[cfg.set_of(pool[i])] = 1;
    txn = env.dma.read(1, dma_at(pool[i]));
    dma_wait(txn);
  end
  wait_idle();
  env.sb.note($sformatf("random: %0d flips applied", env.sb.ecc_injected));
  ecc_expect_count(REG_CNT_ECC_CORRECTED, env.sb.ecc_injected, "random flips");
  ecc_expect_count(REG_CNT_ECC_UNCORRECTED, 0, "random flips");
  begin
    logic         [31:0] data;
    ecc_ce_info_t        info;
    apb_read(REG_ECC_CE_INFO, data);
    info = ecc_ce_decode(data);
    if (!info.valid || info.hard || !sets_used.exists(info.set) || (info.way >= WAYS) ||
        (info.syndrome == 0))
      env.sb.error($sformatf("random flips: ECC_CE_INFO %h", data));
  end
  env.sb.ecc_ce_expected = env.sb.ecc_injected;
  atomic_checks(env.sb.atomics_fail);
  tx_finish();
  env.dma.final_checks();
endtask

// ============================================================================
// Registers
// ============================================================================
// Reset values, field widths, read-only registers, the arm and done bits of
// ECC_INJECT, the fatal interrupt and the clear of both counters
task automatic t_ecc_regs();
  logic  [31:0] data;
  int           set;
  int           way;
  int           poisoned;
  int           logged;
  line_t        a;
  line_t        c;
  bit           applied;
  start();
  apb_expect(REG_PATROL, 32'h0);
  apb_expect(REG_ECC_INJECT, 32'h0);
  apb_expect(REG_ECC_CE_INFO, 32'h0);
  apb_expect(REG_CNT_ECC_CORRECTED, 32'h0);
  apb_expect(REG_CNT_ECC_UNCORRECTED, 32'h0);
  apb_expect(REG_IRQ_ENABLE, 32'h0, 32'hf);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'hf);

  // PATROL holds 16 bits, with byte strobes
  apb_write(REG_PATROL, 32'hffff_ffff);
  apb_expect(REG_PATROL, 32'h0000_ffff);
  apb_write(REG_PATROL, 32'h0, 4'h2);
  apb_expect(REG_PATROL, 32'h0000_00ff);
  apb_write(REG_PATROL, 32'h0);
  apb_expect(REG_PATROL, 32'h0);

  // ECC_INJECT fields without arming, done read-only
  apb_write(REG_ECC_INJECT, ecc_inject_word(7'h55, 7'h2a, 1'b1, 4'ha, 1'b1, 1'b0));
  apb_expect(REG_ECC_INJECT, ecc_inject_word(7'h55, 7'h2a, 1'b1, 4'ha, 1'b1, 1'b0));
  apb_write(REG_ECC_INJECT, 32'h7fff_ffff);
  apb_expect(REG_ECC_INJECT, 32'h001f_ff7f);
  apb_write(REG_ECC_INJECT, 32'h0, 4'h1);
  apb_expect(REG_ECC_INJECT, 32'h001f_ff00);
  apb_write(REG_ECC_INJECT, 32'h0);
  apb_expect(REG_ECC_INJECT, 32'h0);

  // fatal interrupt enable
  apb_write(REG_IRQ_ENABLE, 32'hf);
  apb_expect(REG_IRQ_ENABLE, 32'hf, 32'hf);
  apb_write(REG_IRQ_ENABLE, 32'h0);

  // read-only registers ignore writes
  apb_write(REG_ECC_CE_INFO, 32'hffff_ffff);
  apb_expect(REG_ECC_CE_INFO, 32'h0);
  apb_write(REG_CNT_ECC_CORRECTED, 32'hffff_ffff);
  apb_expect(REG_CNT_ECC_CORRECTED, 32'h0);
  apb_write(REG_CNT_ECC_UNCORRECTED, 32'hffff_ffff);
  apb_expect(REG_CNT_ECC_UNCORRECTED, 32'h0);

  // armed stays armed while no row is written
  set = 12 % SETS;
  a   = ln(set, 1);
  c   = ln(set, 2);
  op(0, OP_LOAD, a);
  wait_idle();
  apb_write(REG_ECC_INJECT, ecc_inject_word(ECC_CHECK_FIRST + 2));
  apb_expect(REG_ECC_INJECT, ecc_inject_word(ECC_CHECK_FIRST + 2));
  wait_cycles(300);
  apb_expect(REG_ECC_INJECT, ecc_inject_word(ECC_CHECK_FIRST + 2));

  // applied by the next row write, then done
  op(1, OP_LOAD, a);
  wait_idle();
  ecc_wait_applied("first flip", applied);
  apb_expect(REG_ECC_INJECT, ecc_inject_word(ECC_CHECK_FIRST + 2, 0, 1'b0, 0, 1'b1, 1'b0) |
             32'h4000_0000);
  ecc_expect_count(REG_CNT_ECC_CORRECTED, 0, "flip not looked up yet");
  op(2, OP_LOAD, a);
  wait_idle();
  ecc_expect_corrected(set, -1, ECC_CHECK_FIRST + 2, "first flip", way);

  // a write that does not arm keeps done, and one that arms clears it
  apb_write(REG_ECC_INJECT, ecc_inject_word(3, 0, 1'b0, 0, 1'b1, 1'b0));
  apb_expect(REG_ECC_INJECT, 32'h4000_0000, 32'hc000_0000);
  apb_write(REG_ECC_INJECT, ecc_inject_word(3));
  apb_expect(REG_ECC_INJECT, 32'h8000_0000, 32'hc000_0000);
  op(3, OP_LOAD, a);
  wait_idle();
  ecc_wait_applied("second flip", applied);
  op(0, OP_STORE, a);
  wait_idle();
  ecc_expect_corrected(set, way, 3, "second flip", way);

  // a double flip in another way, named by the way field
  poisoned = (way + 1) % WAYS;
  ecc_flip(ecc_inject_word(3, ECC_CHECK_FIRST + 6, 1'b1, poisoned, 1'b0), 1, OP_LOAD, a,
           "double flip");
  op(2, OP_LOAD, a);
  wait_idle();
  apb_read(REG_IRQ_STATUS, data);
  apb_write(REG_IRQ_ENABLE, 32'h8);
  wait_cycles(4);
  if (data[IRQ_FATAL] && (irq !== 1'b1)) env.sb.error("irq low with fatal set and enabled");
  ecc_expect_uncorrected(set, poisoned, "double flip", logged);
  wait_cycles(4);
  if (irq !== 1'b0) env.sb.error("irq high after IRQ_STATUS was cleared");
  apb_write(REG_IRQ_ENABLE, 32'h0);
  ecc_flush_poisoned(set, poisoned, "double flip");

  // CNT_CONTROL clears both counters
  apb_write(REG_CNT_CONTROL, 32'h1);
  apb_expect(REG_CNT_ECC_CORRECTED, 32'h0);
  apb_expect(REG_CNT_ECC_UNCORRECTED, 32'h0);
  env.sb.clear_counts();

  // the set serves misses again
  op(3, OP_LOAD, c);
  wait_idle();
  ecc_finish();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_ecc(string name);
  fork
  case (name)
    "ecc_correct_fields":   t_ecc_correct_fields();
    "ecc_correct_sources":  t_ecc_correct_sources();
    "ecc_poison_answers":   t_ecc_poison_answers();
    "ecc_poison_writeback": t_ecc_poison_writeback();
    "ecc_recovery":         t_ecc_recovery();
    "ecc_random":           t_ecc_random();
    "ecc_regs":             t_ecc_regs();
    default:                run_test_tx(name);
  endcase
  join
endtask
