// ============================================================================
// bhn_tests_ecc_maint.svh : directory ECC maintenance and snoop response tests
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */

// ============================================================================
// Registers and limits
// ============================================================================
localparam logic [11:0] ECM_REG_PATROL        = 12'h030;
localparam logic [11:0] ECM_REG_ECC_INJECT    = 12'h034;
localparam logic [11:0] ECM_REG_ECC_CE_INFO   = 12'h038;
localparam logic [11:0] ECM_REG_CNT_CORRECTED = 12'h068;
localparam logic [11:0] ECM_REG_CNT_UNCORR    = 12'h06c;

localparam logic [3:0]  ECM_CODE_UNEXP_RSP  = 4'h7;
localparam logic [3:0]  ECM_CODE_DIR_UNCORR = 4'hd;
localparam logic [3:0]  ECM_CODE_DIR_HARD   = 4'he;
localparam logic [2:0]  ECM_CHAN_RSP        = 3'd1;
localparam logic [2:0]  ECM_CHAN_DIR        = 3'd4;

localparam int          ECM_PATROL_MIN    = 64;
localparam int          ECM_INJECT_LIMIT  = 4000;
localparam int          ECM_POLL_GAP      = 8;
localparam int          ECM_POLL_SLACK    = 24;
localparam int          ECM_DOUBLE_AHEAD  = 8;

// ============================================================================
// Directory array access
// ============================================================================
// Set s sits in bank s mod DIR_BANKS at row s / DIR_BANKS, and a 64-bit way
// slot is a quarter of a 256-bit column of the data macro. The proof build
// keeps its directory in flops, so it has no macro to reach. A stuck bit is
// written back on each falling edge, after the array's own write at the
// rising edge and before its next read.
localparam int ECM_SLOTS_PER_COL = 4;
localparam int ECM_COLS          = (WAYS + ECM_SLOTS_PER_COL - 1) / ECM_SLOTS_PER_COL;

bit                    ecm_stuck_on;
int                    ecm_stuck_set;
int                    ecm_stuck_way;
int                    ecm_stuck_bit;
bit                    ecm_stuck_value;

bit                    ecm_flip_pending;
int                    ecm_flip_set;
int                    ecm_flip_way;
int                    ecm_flip_bit;

int                    ecm_watch_set = -1;
logic [WAYS*64-1:0]    ecm_watch_row;

// The netlist has no RTL hierarchy, so the cells are reached only in RTL runs
`ifndef BHN_NETLIST
if (BUILD != 2) begin : g_ecm_dir
  for (genvar b = 0; b < DIR_BANKS; b++) begin : g_bank
    for (genvar c = 0; c < ECM_COLS; c++) begin : g_col
      always @(negedge clk) begin
        int row;
        int slot_bit;

        // stuck cell
        if (ecm_stuck_on && ((ecm_stuck_set % DIR_BANKS) == b) &&
            ((ecm_stuck_way / ECM_SLOTS_PER_COL) == c)) begin
          row      = ecm_stuck_set / DIR_BANKS;
          slot_bit = (ecm_stuck_way % ECM_SLOTS_PER_COL) * 64 + ecm_stuck_bit;
          dut.u_dir_pipe.g_bank[b].u_ram.g_macro.g_row[0].g_col[c].u_tile.mem[row][slot_bit] =
              ecm_stuck_value;
        end

        // one flipped cell
        if (ecm_flip_pending && ((ecm_flip_set % DIR_BANKS) == b) &&
            ((ecm_flip_way / ECM_SLOTS_PER_COL) == c)) begin
          row      = ecm_flip_set / DIR_BANKS;
          slot_bit = (ecm_flip_way % ECM_SLOTS_PER_COL) * 64 + ecm_flip_bit;
          dut.u_dir_pipe.g_bank[b].u_ram.g_macro.g_row[0].g_col[c].u_tile.mem[row][slot_bit] =
              ~dut.u_dir_pipe.g_bank[b].u_ram.g_macro.g_row[0].g_col[c].u_tile.mem[row][slot_bit];
          ecm_flip_pending = 1'b0;
        end

        // watched row
        if ((ecm_watch_set >= 0) && ((ecm_watch_set % DIR_BANKS) == b))
          ecm_watch_row[c*256+:256] =
              dut.u_dir_pipe.g_bank[b].u_ram.g_macro.g_row[0].g_col[c].u_tile.mem[ecm_watch_set / DIR_BANKS];
      end
    end
  end
end
`endif

// Changes of the watched row, with the cycle in which each was seen
typedef struct {
  longint             t;
  logic [WAYS*64-1:0] row;
} ecm_row_change_t;

bit                 ecm_watch_on;
logic [WAYS*64-1:0] ecm_watch_last;
ecm_row_change_t    ecm_row_changes[$];

always @(posedge clk) begin
  if (ecm_watch_on && (ecm_watch_row !== ecm_watch_last)) begin
    ecm_row_change_t change;
    change.t   = cycle;
    change.row = ecm_watch_row;
    ecm_row_changes.push_back(change);
    ecm_watch_last = ecm_watch_row;
  end
end

task automatic ecm_watch(int set);
  ecm_watch_on  = 1'b0;
  ecm_watch_set = set;
  repeat (2) @(posedge clk);
  ecm_watch_last = ecm_watch_row;
  ecm_row_changes.delete();
  ecm_watch_on = 1'b1;
endtask

// Flip one cell of the array at the next falling edge
task automatic ecm_flip(int set, int way, int slot_bit);
  if (BUILD == 2) begin
    env.sb.error("the proof build keeps its directory in flops, with no macro to flip");
    return;
  end
  ecm_flip_set     = set;
  ecm_flip_way     = way;
  ecm_flip_bit     = slot_bit;
  ecm_flip_pending = 1'b1;
  while (ecm_flip_pending) @(posedge clk);
  if (cov != null) cov.ecc_planted(set);
endtask

// ============================================================================
// Helpers
// ============================================================================
// Arm ECC_INJECT, hand one core an operation and wait until the flips are
// in. The operation's write is the only directory write while the slice is
// idle.
task automatic ecm_inject_by_op(int core, op_kind_e kind, line_t line, int bit0, int bit1,
                                bit double, int way, bit target, string what);
  logic [31:0] word;
  longint      from;
  word = {1'b1, 1'b0, 9'b0, target, 4'(way), double, 7'(bit1), 1'b0, 7'(bit0)};
  apb_write(ECM_REG_ECC_INJECT, word);
  op(core, kind, line);
  from = cycle;
  do begin
    apb_read(ECM_REG_ECC_INJECT, word);
  end while (word[31] && !wd_fired && (cycle - from < ECM_INJECT_LIMIT));
  if (word[31] || !word[30])
    env.sb.error($sformatf("%s: ECC_INJECT reads %h %0d cycles after the operation on %h", what,
                           word, cycle - from, line));
  wait_idle();
endtask

task automatic ecm_read_counts(output logic [31:0] corrected, output logic [31:0] uncorrected);
  apb_read(ECM_REG_CNT_CORRECTED, corrected);
  apb_read(ECM_REG_CNT_UNCORR, uncorrected);
endtask

// Latest corrected error against its set, way and hard bit
task automatic ecm_expect_ce(int set, int way, bit hard, string what);
  logic [31:0] info;
  apb_read(ECM_REG_ECC_CE_INFO, info);
  if (!info[31]) begin
    env.sb.error($sformatf("%s: ECC_CE_INFO %h not valid", what, info));
    return;
  end
  if ((int'(info[10:0]) != set) || (int'(info[15:12]) != way) || (info[24] != hard) ||
      (info[23:16] == 8'h0))
    env.sb.error($sformatf(
                 "%s: ECC_CE_INFO %h holds set %0d way %0d syndrome %h hard %0d, expected set %0d way %0d hard %0d",
                 what,
                 info,
                 info[10:0],
                 info[15:12],
                 info[23:16],
                 info[24],
                 set,
                 way,
                 hard
                 ));
endtask

// Latest corrected error against its set and way, hard or not
task automatic ecm_expect_ce_set(int set, int way, string what);
  logic [31:0] info;
  apb_read(ECM_REG_ECC_CE_INFO, info);
  if (!info[31] || (int'(info[10:0]) != set) || (int'(info[15:12]) != way))
    env.sb.error($sformatf("%s: ECC_CE_INFO %h, expected a valid error of set %0d way %0d", what,
                           info, set, way));
endtask

// Directory error held in the log, then cleared
task automatic ecm_expect_dir_log(logic [3:0] code, int set, int way, string what);
  logic [31:0] info;
  logic [31:0] low;
  apb_read(REG_ERR_INFO, info);
  apb_read(REG_ERR_ADDR_LOW, low);
  if (!info[0]) env.sb.error($sformatf("%s: error log empty, expected code %0h", what, code));
  else if ((info[5:2] != code) || (info[11:6] != 6'd0) || (info[14:12] != ECM_CHAN_DIR) ||
           (int'(low[15:0]) != set) || (int'(low[19:16]) != way))
    env.sb.error($sformatf(
                 "%s: error log code %0h node %0d channel %0d address %h, expected code %0h node 0 channel 4 set %0d way %0d",
                 what,
                 info[5:2],
                 info[11:6],
                 info[14:12],
                 low,
                 code,
                 set,
                 way
                 ));
  apb_write(REG_ERR_CLEAR, 32'h1);
endtask

// Drain, then the usual end checks. The error log may hold only the
// directory code the test expects (0 for none), which is cleared with the
// interrupt status first.
task automatic ecm_finish(logic [3:0] allowed = 4'h0);
  logic [31:0] info;
  drain_and_check();
  apb_read(REG_ERR_INFO, info);
  if (info[0] && ((allowed == 4'h0) || (info[5:2] != allowed) || (info[14:12] != ECM_CHAN_DIR)))
    env.sb.error($sformatf("error log holds code %0h channel %0d at the end", info[5:2],
                           info[14:12]));
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'hf);
  check_error_log_clear();
  check_counters();
endtask

// ============================================================================
// Stuck cell (Bayburt-HN Design Review, row 43)
// ============================================================================
// One cell of an empty way of set s is held at 1 through the data macro, so
// every read of the array row has a single-bit error and every corrected
// write leaves it in place. Reads, Evicts and a scrub pass of the set must
// all complete, the error after the first cancel is reported as hard, and
// each phase first pushes the set's row out of the corrected-row store with
// errors in two other sets, so it meets the stuck cell again.
function automatic int ecm_stuck_set_of();
  return 3 * DIR_BANKS + (5 % DIR_BANKS);
endfunction

task automatic ecm_churn_store(int first_core, int tag_base, string what);
  logic [31:0] first;
  logic [31:0] last;
  logic [31:0] uncorrected;
  int          set;
  ecm_read_counts(first, uncorrected);
  for (int k = 0; k < 2; k++) begin
    set = ecm_stuck_set_of() + 1 + k;
    ecm_flip(set, WAYS - 1, 9 + k);
    op(first_core + k, OP_LOAD, ln(set, tag_base + k));
    tx_wait(first_core + k, 20000);
  end
  ecm_read_counts(last, uncorrected);
  if (last - first < 2)
    env.sb.error($sformatf("%s: two flipped cells in sets %0d and %0d, %0d corrected", what,
                           ecm_stuck_set_of() + 1, ecm_stuck_set_of() + 2, last - first));
endtask

task automatic t_ecc_stuck_bit();
  int          set;
  int          way;
  int          tx_core;
  line_t       lines      [3];
  logic [31:0] corrected;
  logic [31:0] uncorrected;
  logic [31:0] irq_status;
  start();
  if (BUILD == 2) begin
    env.sb.error("ecc_stuck_bit needs the directory macros of the large or small build");
    return;
  end
  set     = ecm_stuck_set_of();
  way     = WAYS - 1;
  tx_core = 7;
  foreach (lines[i]) lines[i] = ln(set, 60 + i);

  ecm_stuck_set   = set;
  ecm_stuck_way   = way;
  ecm_stuck_bit   = 17;
  ecm_stuck_value = 1'b1;
  ecm_stuck_on    = 1'b1;
  @(posedge clk);
  if (cov != null) cov.ecc_planted(set);

  // reads
  foreach (lines[i]) op(i, OP_LOAD, lines[i]);
  wait_idle();
  foreach (lines[i])
    if (env.cores[i].state(lines[i]) == CL_I)
      env.sb.error($sformatf("stuck cell: core %0d holds no copy of %h after its read", i,
                             lines[i]));
  ecm_expect_ce(set, way, 1'b1, "stuck cell, reads");
  ecm_expect_dir_log(ECM_CODE_DIR_HARD, set, way, "stuck cell, reads");
  ecm_read_counts(corrected, uncorrected);
  if ((corrected < 2) || (uncorrected != 0))
    env.sb.error($sformatf(
                 "stuck cell, reads: CNT_ECC_CORRECTED %0d CNT_ECC_UNCORRECTED %0d, expected at least 2 and 0",
                 corrected, uncorrected));
  apb_read(REG_IRQ_STATUS, irq_status);
  if (!irq_status[0] || irq_status[3])
    env.sb.error($sformatf("stuck cell: IRQ_STATUS %h, expected error set and fatal clear",
                           irq_status));
  apb_write(REG_IRQ_STATUS, 32'hf);

  // Evicts
  ecm_churn_store(3, 80, "stuck cell, Evicts");
  foreach (lines[i]) op(i, OP_FLUSH, lines[i]);
  wait_idle();
  foreach (lines[i])
    if (env.cores[i].state(lines[i]) != CL_I)
      env.sb.error($sformatf("stuck cell: core %0d still holds %h after its Evict", i, lines[i]));
  ecm_expect_ce(set, way, 1'b1, "stuck cell, Evicts");
  ecm_expect_dir_log(ECM_CODE_DIR_HARD, set, way, "stuck cell, Evicts");

  // scrub pass
  // The first transaction reads a line of the set, and the fifth TxBegin of
  // the core reuses its epoch, so it is answered only after a scrub pass has
  // resolved the stale reader bit in the set. The row leaves the store before
  // the Commit, so the next lookup of the set meets the stuck cell again.
  ecm_churn_store(3, 90, "stuck cell, scrub");
  tx_begin(tx_core, 32'h200);
  tx_load(tx_core, ln(set, 64));
  tx_wait(tx_core, 20000);
  ecm_churn_store(3, 100, "stuck cell, scrub visit");
  tx_commit(tx_core);
  for (int round = 1; round < 6; round++) begin
    tx_begin(tx_core, 32'h200 + 32'(round));
    tx_commit(tx_core);
  end
  tx_wait(tx_core, 100000);
  foreach (env.cores[tx_core].tx_hist[i])
    if (env.cores[tx_core].tx_hist[i].outcome != TXO_COMMITTED)
      env.sb.error($sformatf("stuck cell: core %0d transaction %0d did not commit", tx_core, i));
  if (env.cores[tx_core].tx_hist.size() != 6)
    env.sb.error($sformatf("stuck cell: core %0d ran %0d transactions, expected 6", tx_core,
                           env.cores[tx_core].tx_hist.size()));
  ecm_expect_ce(set, way, 1'b1, "stuck cell, scrub");

  // the set still serves requests
  op(0, OP_STORE, lines[0]);
  op(1, OP_LOAD, lines[0]);
  wait_idle();
  ecm_read_counts(corrected, uncorrected);
  if (uncorrected != 0)
    env.sb.error($sformatf("stuck cell: CNT_ECC_UNCORRECTED %0d, expected 0", uncorrected));
  ecm_finish(ECM_CODE_DIR_HARD);
  ecm_stuck_on = 1'b0;
endtask

// ============================================================================
// Cancelled scrub visit in the last marked set (Bayburt-HN Design Review, row 44)
// ============================================================================
// As in scrub_hold, flood cores keep many sets marked, and core 0 runs short
// transactions until its epoch comes round. Its first transaction reads x0
// in the last set of the map. From the cycle its Commit enters the slice
// until the TxBegin that reuses the epoch is answered, a cell of an empty way
// of that set is held at 1, so every lookup of the set, the scrub visit that
// resolves the stale reader bit included, is cancelled the first time. The
// cell is held rather than flipped once because a write already in the
// pipeline would overwrite a single flip unseen. The TxBegin must wait for
// the visit's completed write (Bayburt-HN Interface Specification, section
// 9.5), seen as the first change of the array row outside the held way, and
// the stale bit must not make a later write of x0 abort core 0.
function automatic logic [WAYS*64-1:0] ecm_mask_way(logic [WAYS*64-1:0] row, int way);
  logic [WAYS*64-1:0] masked;
  masked            = row;
  masked[way*64+:64] = '0;
  return masked;
endfunction

task automatic t_ecc_scrub_pass();
  int                 flood_cores;
  int                 per_core;
  int                 writer;
  int                 set;
  int                 way;
  int                 held_bit;
  int                 index;
  longint             answered;
  longint             resolved_at;
  int                 status;
  line_t              x          [2];
  logic [WAYS*64-1:0] baseline;
  logic [31:0]        corrected;
  logic [31:0]        uncorrected;
  txd_start();
  if (BUILD == 2) begin
    env.sb.error("ecc_scrub_pass needs the directory macros of the large or small build");
    return;
  end
  apb_write(12'h010, 32'd63);
  flood_cores    = (NUM_CORES > 16) ? 16 : NUM_CORES - 2;
  per_core       = 24;
  writer         = NUM_CORES - 1;
  cfg.capacity   = per_core + 8;
  cfg.max_reads  = 4;
  cfg.remote_lat = 1;
  set            = SETS - 1;
  held_bit       = 21;
  x[0]           = ln(SETS - 1, 9);
  x[1]           = ln(SETS - 2, 9);

  // long transactions over sets of their own
  for (int c = 1; c <= flood_cores; c++) begin
    tx_begin(c, 32'h100 + 32'(c));
    for (int k = 0; k < per_core; k++) tx_load(c, ln(((c - 1) * per_core + k) % SETS, 5 + c));
  end
  for (int c = 1; c <= flood_cores; c++) tx_wait(c, 200000);

  // first transaction of core 0, and the held cell from its Commit on
  txd_clear();
  tx_begin(0, 32'h1000);
  tx_load(0, x[0]);
  tx_wait(0, 200000);
  ecm_watch(set);
  if (ecm_watch_row == '0)
    env.sb.error($sformatf("set %0d holds no entry in the array after the read of x0", set));
  way = WAYS - 1;
  while ((way > 0) && (ecm_watch_row[way*64+:64] != '0)) way--;
  baseline = ecm_mask_way(ecm_watch_row, way);
  tx_commit(0);
  while ((txd_find_req(0, `BHN_OP_COMMIT, '0) < 0) && !wd_fired) @(posedge clk);
  ecm_stuck_set   = set;
  ecm_stuck_way   = way;
  ecm_stuck_bit   = held_bit;
  ecm_stuck_value = 1'b1;
  ecm_stuck_on    = 1'b1;
  if (cov != null) cov.ecc_planted(set);
  tx_wait(0, 200000);

  // the rest, as in scrub_hold
  for (int round = 1; round < 4; round++) begin
    tx_begin(0, 32'h1000 + 32'(round));
    if (round < 2) tx_load(0, x[round]);
    tx_commit(0);
  end
  for (int round = 4; round < 12; round++) begin
    tx_begin(0, 32'h1000 + 32'(round));
    if (round < 6) begin
      tx_wait(0, 200000);
      if (round == 4) begin
        ecm_stuck_on = 1'b0;
        ecm_watch_on = 1'b0;
        ecm_expect_ce_set(set, way, "held cell in the last marked set");
      end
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

  // first change outside the held way
  resolved_at = -1;
  foreach (ecm_row_changes[i])
    if ((resolved_at < 0) && (ecm_mask_way(ecm_row_changes[i].row, way) != baseline))
      resolved_at = ecm_row_changes[i].t;
  index  = txd_find_req(0, `BHN_OP_TX_BEGIN, '0, 4);
  status = txd_answer(index, answered);
  env.sb.note($sformatf(
              "ecc_scrub_pass: cell of way %0d held, stale bit resolved at %0d, fifth TxBegin at %0d answered at %0d",
              way,
              resolved_at,
              (index < 0) ? -1 : txd_req_in[index].t,
              answered
              ));
  if (status != int'(`BHN_ST_OK))
    env.sb.error($sformatf("fifth TxBegin of core 0 answered %0d", status));
  else if (resolved_at < 0)
    env.sb.error($sformatf(
                 "fifth TxBegin of core 0 answered at %0d, and set %0d still held the stale reader bit of x0",
                 answered, set));
  else if (answered <= resolved_at)
    env.sb.error($sformatf(
                 "fifth TxBegin of core 0 answered at %0d, before the scrub visit of set %0d completed its write at %0d",
                 answered,
                 set,
                 resolved_at
                 ));
  ecm_read_counts(corrected, uncorrected);
  if ((corrected < 1) || (uncorrected != 0))
    env.sb.error($sformatf("CNT_ECC_CORRECTED %0d CNT_ECC_UNCORRECTED %0d, expected at least 1 and 0",
                           corrected, uncorrected));

  // the flood transactions end too
  for (int c = 1; c <= flood_cores; c++) tx_commit(c);
  for (int c = 1; c <= flood_cores; c++) tx_wait(c, 200000);
  apb_write(12'h010, 32'h0);
  ecm_finish(ECM_CODE_DIR_HARD);
  check_tx_counters();
endtask

// ============================================================================
// Patrol visits
// ============================================================================
// Single-bit errors are placed through ECC_INJECT by a read of each chosen
// set while patrol is off, and no later lookup touches those sets. With
// PATROL on, each error must then be found by a patrol visit, in set order
// and no faster than one visit per period. The proof build seeds both of its
// sets and runs a second pass with PATROL at 1, which counts as 64. The large
// and small builds seed 16 sets spread over every bank within the first 256
// sets, because a full pass of the large build takes 131,072 cycles. One more
// seed makes an empty way uncorrectable, which patrol must poison and report,
// and a flush of that way clears it.
task automatic ecm_patrol_seed(int sets[$], int tag_base, string what);
  foreach (sets[k]) begin
    int bit0;
    bit0 = (k * 13 + 3) % 72;
    ecm_inject_by_op(k % NUM_CORES, OP_LOAD, ln(sets[k], tag_base + k), bit0, 0, 1'b0, 0, 1'b1,
                     what);
  end
endtask

// Poll the counter until every seed is found, and record the set of each
task automatic ecm_patrol_observe(int sets[$], int period, bit in_order, string what);
  logic [31:0] count;
  logic [31:0] last;
  logic [31:0] info;
  logic [31:0] uncorrected;
  longint      from;
  longint      limit;
  longint      found_at [$];
  int          found_set[$];
  int          highest;
  highest = 0;
  foreach (sets[k]) if (sets[k] > highest) highest = sets[k];
  limit = 2 * longint'(period) * longint'(in_order ? highest + 2 + sets.size() : 2 * SETS + 4) +
      2000;
  ecm_read_counts(last, uncorrected);
  from = cycle;
  while ((found_set.size() < sets.size()) && !wd_fired && (cycle - from < limit)) begin
    wait_cycles(ECM_POLL_GAP);
    apb_read(ECM_REG_CNT_CORRECTED, count);
    if (count == last) continue;
    apb_read(ECM_REG_ECC_CE_INFO, info);
    if (count - last != 1)
      env.sb.error($sformatf("%s: CNT_ECC_CORRECTED moved by %0d between polls", what,
                             count - last));
    found_at.push_back(cycle);
    found_set.push_back(int'(info[10:0]));
    if (info[24])
      env.sb.error($sformatf("%s: error in set %0d reported as hard", what, info[10:0]));
    last = count;
  end
  if (found_set.size() < sets.size())
    env.sb.error($sformatf("%s: %0d of %0d seeded sets found in %0d cycles", what,
                           found_set.size(), sets.size(), cycle - from));

  // every seed once
  foreach (sets[k]) begin
    int seen;
    seen = 0;
    foreach (found_set[i]) if (found_set[i] == sets[k]) seen++;
    if (seen != 1)
      env.sb.error($sformatf("%s: seeded set %0d found %0d times", what, sets[k], seen));
  end

  // order and spacing of the visits
  for (int i = 1; i < found_set.size(); i++) begin
    longint gap;
    longint least;
    gap   = found_at[i] - found_at[i-1];
    least = in_order ? longint'(found_set[i] - found_set[i-1]) * period : period;
    if (in_order && (found_set[i] <= found_set[i-1]))
      env.sb.error($sformatf("%s: set %0d found after set %0d", what, found_set[i],
                             found_set[i-1]));
    if (gap + ECM_POLL_SLACK < least)
      env.sb.error($sformatf("%s: sets %0d and %0d found %0d cycles apart, period %0d", what,
                             found_set[i-1], found_set[i], gap, period));
  end
  env.sb.note($sformatf("%s: %0d seeded sets found by patrol, last after %0d cycles", what,
                        found_set.size(), (found_at.size() > 0) ? found_at[$] - from : -1));
endtask

task automatic t_patrol_visit();
  int          sets     [$];
  int          spare_set;
  int          spare_way;
  int          took;
  logic [31:0] corrected;
  logic [31:0] uncorrected;
  logic [31:0] data;
  start();
  if (BUILD == 2) for (int s = 0; s < SETS; s++) sets.push_back(s);
  else for (int k = 0; k < 16; k++) sets.push_back(k * 17);

  // first pass at period 64
  ecm_patrol_seed(sets, 300, "patrol seeds");
  ecm_read_counts(corrected, uncorrected);
  if ((corrected != 0) || (uncorrected != 0))
    env.sb.error($sformatf("seeded errors counted before patrol started: %0d and %0d", corrected,
                           uncorrected));
  apb_write(ECM_REG_PATROL, 32'd64);
  apb_expect(ECM_REG_PATROL, 32'd64, 32'hffff);
  ecm_patrol_observe(sets, ECM_PATROL_MIN, 1'b1, "patrol pass, period 64");
  apb_write(ECM_REG_PATROL, 32'd0);
  wait_idle();

  // second pass of the proof build, PATROL at 1
  if (BUILD == 2) begin
    env.flush_all();
    wait_idle();
    ecm_patrol_seed(sets, 400, "patrol seeds, second pass");
    apb_write(ECM_REG_PATROL, 32'd1);
    apb_expect(ECM_REG_PATROL, 32'd1, 32'hffff);
    ecm_patrol_observe(sets, ECM_PATROL_MIN, 1'b0, "patrol pass, period 1");
    apb_write(ECM_REG_PATROL, 32'd0);
    wait_idle();
  end

  // an uncorrectable error in an empty way, poisoned by patrol
  // The set lies a few sets past the last one visited, so patrol reaches it
  // without a full pass. The flips ride on the Evict that empties the set.
  env.flush_all();
  wait_idle();
  spare_set = (sets[$] + ECM_DOUBLE_AHEAD) % SETS;
  spare_way = WAYS - 1;
  apb_write(REG_IRQ_STATUS, 32'hf);
  op(0, OP_LOAD, ln(spare_set, 500));
  wait_idle();
  ecm_inject_by_op(0, OP_FLUSH, ln(spare_set, 500), 5, 40, 1'b1, spare_way, 1'b0,
                   "double seed");
  apb_write(ECM_REG_PATROL, 32'd64);
  begin
    longint from;
    from = cycle;
    do begin
      wait_cycles(ECM_POLL_GAP);
      apb_read(ECM_REG_CNT_UNCORR, uncorrected);
    end while ((uncorrected == 0) && !wd_fired &&
               (cycle - from < 2 * ECM_PATROL_MIN * (ECM_DOUBLE_AHEAD + 16) + 2000));
  end
  apb_write(ECM_REG_PATROL, 32'd0);
  if (uncorrected != 1)
    env.sb.error($sformatf("double seed in set %0d: CNT_ECC_UNCORRECTED %0d, expected 1",
                           spare_set, uncorrected));
  ecm_expect_dir_log(ECM_CODE_DIR_UNCORR, spare_set, spare_way, "double seed found by patrol");
  apb_read(REG_IRQ_STATUS, data);
  if (!data[3]) env.sb.error($sformatf("double seed: IRQ_STATUS %h without fatal", data));
  apb_write(REG_IRQ_STATUS, 32'hf);
  flush_way(spare_set, spare_way, took);
  if (took < 0) env.sb.error($sformatf("flush of poisoned set %0d way %0d never finished",
                                       spare_set, spare_way));
  wait_idle();
  ecm_finish();
endtask

// ============================================================================
// Uncorrectable errors by lookup source
// ============================================================================
// For each source (request, Evict, flush, scrub visit) a double-bit error is
// placed in an empty way of a set that holds one line a, and the source's
// lookup must poison that way and report it, while a itself stays served
// unless the flush evicts it.
// The way of a is read from ECC_CE_INFO after a single-bit error placed on
// its own slot, so the double error never lands on a. While the set holds
// the poisoned way, a WriteClean of a still hits and is answered CompDBID.
// Every line is then dropped before the poisoned way is flushed (Bayburt-HN
// Interface Specification, section 14.6).
typedef enum int {
  ECM_BY_REQUEST,
  ECM_BY_EVICT,
  ECM_BY_FLUSH,
  ECM_BY_SCRUB
} ecm_source_e;

task automatic ecm_uncorrectable_case(ecm_source_e source, int set, int tag_value);
  line_t       a;
  int          way;
  int          spare;
  int          took;
  logic [31:0] info;
  logic [31:0] first;
  logic [31:0] count;
  logic [31:0] corrected;
  longint      from;
  string       what;
  what = $sformatf("uncorrectable error found by %s", source.name());
  a    = ln(set, tag_value);

  // the way of a
  ecm_inject_by_op(0, OP_LOAD, a, 7, 0, 1'b0, 0, 1'b1, what);
  op(1, OP_LOAD, a);
  wait_idle();
  apb_read(ECM_REG_ECC_CE_INFO, info);
  if (!info[31] || (int'(info[10:0]) != set)) begin
    env.sb.error($sformatf("%s: ECC_CE_INFO %h does not name set %0d", what, info, set));
    return;
  end
  way   = int'(info[15:12]);
  spare = (way == WAYS - 1) ? 0 : WAYS - 1;

  // double error in the empty way, carried by the next write of the set
  ecm_read_counts(corrected, first);
  apb_write(REG_IRQ_STATUS, 32'hf);
  if (source == ECM_BY_SCRUB) begin
    tx_begin(3, 32'h300 + 32'(tag_value));
    tx_wait(3, 20000);
    apb_write(ECM_REG_ECC_INJECT, {1'b1, 10'b0, 1'b0, 4'(spare), 1'b1, 7'd33, 1'b0, 7'd2});
    tx_load(3, a);
    tx_wait(3, 20000);
    apb_read(ECM_REG_ECC_INJECT, info);
    if (info[31] || !info[30])
      env.sb.error($sformatf("%s: ECC_INJECT reads %h after the transactional read", what, info));
    tx_commit(3);
  end else begin
    ecm_inject_by_op(2, OP_LOAD, a, 2, 33, 1'b1, spare, 1'b0, what);
    case (source)
      ECM_BY_REQUEST: op(3, OP_LOAD, a);
      ECM_BY_EVICT:   op(1, OP_FLUSH, a);
      default: begin
        flush_way(set, way, took);
        if (took < 0) env.sb.error($sformatf("%s: flush of way %0d never finished", what, way));
      end
    endcase
  end

  // poisoned and reported
  from = cycle;
  do begin
    wait_cycles(ECM_POLL_GAP);
    apb_read(ECM_REG_CNT_UNCORR, count);
  end while ((count == first) && !wd_fired && (cycle - from < 20000));
  tx_wait(3, 20000);
  wait_idle();
  if (count - first != 1)
    env.sb.error($sformatf("%s: CNT_ECC_UNCORRECTED moved by %0d, expected 1", what,
                           count - first));
  ecm_expect_dir_log(ECM_CODE_DIR_UNCORR, set, spare, what);
  apb_read(REG_IRQ_STATUS, info);
  if (!info[3]) env.sb.error($sformatf("%s: IRQ_STATUS %h without fatal", what, info));
  apb_write(REG_IRQ_STATUS, 32'hf);

  // a still served, and a WriteClean beside the poisoned way
  if (source == ECM_BY_REQUEST) begin
    op(0, OP_STORE, a);
    op(0, OP_WCLEAN, a);
    wait_idle();
  end
  // The flush case has evicted a, and a read of it would miss in the set.
  if (source != ECM_BY_FLUSH) begin
    op(3, OP_LOAD, a);
    wait_idle();
    if (env.cores[3].state(a) == CL_I)
      env.sb.error($sformatf("%s: a read of %h beside the poisoned way was not served", what,
                             a));
  end

  // recovery
  env.flush_all();
  wait_idle();
  flush_way(set, spare, took);
  if (took < 0) env.sb.error($sformatf("%s: flush of poisoned way %0d never finished", what, spare));
  wait_idle();
endtask

task automatic t_ecc_uncorrectable_sources();
  start();
  ecm_uncorrectable_case(ECM_BY_REQUEST, 20 % SETS, 600);
  ecm_uncorrectable_case(ECM_BY_EVICT, 21 % SETS, 610);
  ecm_uncorrectable_case(ECM_BY_FLUSH, 22 % SETS, 620);
  ecm_uncorrectable_case(ECM_BY_SCRUB, 23 % SETS, 630);
  ecm_finish();
endtask

// ============================================================================
// Unexpected snoop responses
// ============================================================================
// A SnpResp from a core the snoop did not name, and a second SnpResp from a
// core it did, are dropped and logged UNEXP_RSP (Bayburt-HN Interface
// Specification, section 14.2). Neither may count, so the request still
// waits for the true responses, which the held cores then send.
localparam int ECM_SNOOP_WAIT = 600;

task automatic ecm_wait_snoop(int core, output int home_tag, output logic [47:0] addr,
                              input string what);
  longint from;
  from     = cycle;
  home_tag = -1;
  addr     = '0;
  while ((env.cores[core].snp_q.size() == 0) && !wd_fired && (cycle - from < 5000))
    @(posedge clk);
  if (env.cores[core].snp_q.size() == 0) begin
    env.sb.error($sformatf("%s: no snoop reached core %0d", what, core));
    return;
  end
  home_tag = int'(env.cores[core].snp_q[0].f[`BHN_SNP_TAG]);
  addr     = env.cores[core].snp_q[0].f[`BHN_SNP_ADDR];
endtask

task automatic ecm_expect_waiting(int core, line_t line, string what);
  if (env.cores[core].state(line) != CL_I)
    env.sb.error($sformatf("%s: core %0d was answered for %h before every snooped core answered",
                           what, core, line));
endtask

task automatic ecm_expect_unexp(int node, string what);
  logic [31:0] info;
  apb_read(REG_ERR_INFO, info);
  if (!info[0] || (info[5:2] != ECM_CODE_UNEXP_RSP) || (int'(info[11:6]) != node) ||
      (info[14:12] != ECM_CHAN_RSP) || info[1])
    env.sb.error($sformatf(
                 "%s: ERR_INFO %h, expected one UNEXP_RSP from node %0d on channel RSP",
                 what, info, node));
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'h1);
endtask

task automatic t_snoop_unexp_rsp();
  int          owner;
  int          reader;
  int          stranger;
  int          sharer;
  int          home_tag;
  int          invalidations;
  logic [47:0] addr;
  line_t       a;
  line_t       b;
  start();
  owner    = 0;
  reader   = 1;
  stranger = 2;
  sharer   = 3 % NUM_CORES;
  a        = ln(12 % SETS, 70);
  b        = ln(13 % SETS, 70);

  // response from a core the snoop did not name
  op(owner, OP_STORE, a);
  wait_idle();
  env.cores[owner].snp_hold = 1'b1;
  op(reader, OP_LOAD, a);
  ecm_wait_snoop(owner, home_tag, addr, "stranger");
  env.mesh.send_rsp(stranger, mk_rsp(`BHN_RSP_SNP_RESP, stranger, home_tag, `BHN_CS_I, 1'b0,
                                     1'b0, addr));
  wait_cycles(ECM_SNOOP_WAIT);
  ecm_expect_waiting(reader, a, "response from a core not snooped");
  ecm_expect_unexp(stranger, "response from a core not snooped");
  env.cores[owner].snp_hold = 1'b0;
  wait_idle();
  expect_state(reader, a, CL_S, "reader after the owner answered");
  expect_state(owner, a, CL_S, "owner after its forward");
  check_error_log_clear();

  // second response from a snooped core
  op(owner, OP_LOAD, b);
  wait_idle();
  op(sharer, OP_LOAD, b);
  wait_idle();
  env.cores[sharer].snp_hold = 1'b1;
  invalidations = env.cores[owner].snp_seen[0];
  op(reader, OP_STORE, b);
  ecm_wait_snoop(sharer, home_tag, addr, "duplicate");
  while ((env.cores[owner].snp_seen[0] == invalidations) && !wd_fired) @(posedge clk);
  wait_cycles(4 * cfg.mesh_lat + 8);
  env.mesh.send_rsp(owner, mk_rsp(`BHN_RSP_SNP_RESP, owner, home_tag, `BHN_CS_I, 1'b0, 1'b0,
                                  addr));
  wait_cycles(ECM_SNOOP_WAIT);
  ecm_expect_waiting(reader, b, "second response from a snooped core");
  ecm_expect_unexp(owner, "second response from a snooped core");
  env.cores[sharer].snp_hold = 1'b0;
  wait_idle();
  expect_state(reader, b, CL_M, "writer after both sharers answered");
  expect_state(owner, b, CL_I, "first sharer after the write");
  expect_state(sharer, b, CL_I, "second sharer after the write");
  finish_common();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_ecc_maint(string name);
  fork
  case (name)
    "ecc_stuck_bit":             t_ecc_stuck_bit();
    "ecc_scrub_pass":            t_ecc_scrub_pass();
    "patrol_visit":              t_patrol_visit();
    "snoop_unexp_rsp":           t_snoop_unexp_rsp();
    "ecc_uncorrectable_sources": t_ecc_uncorrectable_sources();
    default:                     run_test_ecc_store(name);
  endcase
  join
endtask
