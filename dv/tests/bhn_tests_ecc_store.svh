// ============================================================================
// bhn_tests_ecc_store.svh : corrected-row store under stuck cells and flips
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off MULTIDRIVEN */

// ============================================================================
// Stuck cells
// ============================================================================
// The pad bit of a way slot is zero in every entry of the large and small
// builds (Bayburt-HN Microarchitecture, section 6.2). A pad cell held at 1
// therefore gives a single-bit error at every read of its row, whatever the
// way holds, and never changes an entry. Cells are reached through the data
// macros as in ecc_stuck_bit, one per set, and rewritten at each falling edge.
localparam int STUCK_PAD_BIT = 63;
localparam int STUCK_LIMIT   = 64;

int stuck_count[DIR_BANKS][ECM_COLS];
int stuck_row  [DIR_BANKS][ECM_COLS][STUCK_LIMIT];
int stuck_bit  [DIR_BANKS][ECM_COLS][STUCK_LIMIT];
int stuck_way  [int];

`ifndef BHN_NETLIST
if (BUILD != 2) begin : g_stuck_dir
  for (genvar b = 0; b < DIR_BANKS; b++) begin : g_bank
    for (genvar c = 0; c < ECM_COLS; c++) begin : g_col
      always @(negedge clk) begin
        for (int i = 0; i < stuck_count[b][c]; i++)
          dut.u_dir_pipe.g_bank[b].u_ram.g_macro.g_row[0].g_col[c].u_tile.mem[stuck_row[b][c][i]][stuck_bit[b][c][i]] =
              1'b1;
      end
    end
  end
end
`endif

task automatic stuck_plant(int set, int way);
  int bank;
  int column;
  int count;
  bank   = set % DIR_BANKS;
  column = way / ECM_SLOTS_PER_COL;
  count  = stuck_count[bank][column];
  if ((BUILD == 2) || (count >= STUCK_LIMIT) || stuck_way.exists(set)) begin
    env.sb.error($sformatf("no stuck cell can be placed in set %0d way %0d", set, way));
    return;
  end
  stuck_row[bank][column][count] = set / DIR_BANKS;
  stuck_bit[bank][column][count] = (way % ECM_SLOTS_PER_COL) * 64 + STUCK_PAD_BIT;
  stuck_count[bank][column]      = count + 1;
  stuck_way[set]                 = way;
  if (cov != null) begin
    cov.ecc_planted(set);
    cov.ecc_stuck_set(set);
  end
endtask

task automatic stuck_release();
  for (int b = 0; b < DIR_BANKS; b++) for (int c = 0; c < ECM_COLS; c++) stuck_count[b][c] = 0;
  stuck_way.delete();
endtask

// ============================================================================
// Counts
// ============================================================================
// Directory requests that entered REQ, less those answered RetryAck, which
// the slice never looked up
int store_requests_in;
int store_retries_out;

always @(posedge clk) begin
  if (rst_n && models_on) begin
    if (s_req_valid && (s_req_flit[`BHN_REQ_OP] <= `BHN_OP_ATOM_XOR)) store_requests_in++;
    if (m_rsp_valid && (m_rsp_flit[`BHN_RSP_OP] == `BHN_RSP_RETRY_ACK)) store_retries_out++;
  end
end

typedef struct {
  logic [31:0] lookups;
  logic [31:0] corrected;
  logic [31:0] uncorrected;
  int          requests;
} store_mark_t;

task automatic store_mark(output store_mark_t mark);
  apb_read(REG_CNT_LOOKUPS, mark.lookups);
  apb_read(REG_CNT_ECC_CORRECTED, mark.corrected);
  apb_read(REG_CNT_ECC_UNCORRECTED, mark.uncorrected);
  mark.requests = store_requests_in - store_retries_out;
endtask

typedef struct {
  int lookups;
  int corrected;
  int uncorrected;
  int requests;
} store_delta_t;

task automatic store_since(store_mark_t mark, output store_delta_t delta);
  store_mark_t later;
  store_mark(later);
  delta.lookups     = reg_delta(later.lookups, mark.lookups);
  delta.corrected   = reg_delta(later.corrected, mark.corrected);
  delta.uncorrected = reg_delta(later.uncorrected, mark.uncorrected);
  delta.requests    = later.requests - mark.requests;
endtask

// ============================================================================
// Checks
// ============================================================================
// ECC_CE_INFO names a hard error of a stuck cell
task automatic store_expect_hard_info(string what);
  logic         [31:0] data;
  ecc_ce_info_t        info;
  logic         [ 7:0] want;
  int                  weight;
  apb_read(REG_ECC_CE_INFO, data);
  info = ecc_ce_decode(data);
  ecc_syndrome_of(STUCK_PAD_BIT, want, weight);
  if (!info.valid || !info.hard || !stuck_way.exists(info.set) ||
      (info.way != stuck_way[info.set]) || ($countones(info.syndrome) != weight))
    env.sb.error($sformatf(
                 "%s: ECC_CE_INFO %h, expected a hard error of a stuck cell (bit %0d, syndrome weight %0d)",
                 what, data, STUCK_PAD_BIT, weight));
endtask

// The error log holds DIR_HARD of a stuck cell, with overflow as expected
// (-1 when either is allowed). IRQ_STATUS shows the error and no fatal error.
// Log and status are cleared.
task automatic store_expect_hard_log(int overflow, string what);
  logic [31:0] info;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] status;
  int          set;
  apb_read(REG_ERR_INFO, info);
  apb_read(REG_ERR_ADDR_LOW, low);
  apb_read(REG_ERR_ADDR_HIGH, high);
  set = int'(low[15:0]);
  if (!info[0] || (info[5:2] != ERR_DIR_HARD) || (info[11:6] != 0) ||
      (info[14:12] != ERR_CHAN_DIR) || ((overflow >= 0) && (info[1] != overflow[0])))
    env.sb.error($sformatf("%s: ERR_INFO %h, expected DIR_HARD on channel DIR with overflow %0d",
                           what, info, overflow));
  if (!stuck_way.exists(set) || (int'(low[19:16]) != stuck_way[set]) || (low[31:20] != 0) ||
      (high[15:0] != 0))
    env.sb.error($sformatf("%s: error address %h_%h names no stuck cell", what, high[15:0], low));
  apb_read(REG_IRQ_STATUS, status);
  if (!status[0] || status[IRQ_FATAL])
    env.sb.error($sformatf("%s: IRQ_STATUS %h, expected error set and fatal clear", what, status));
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'hf);
endtask

// Every lookup since the mark read a row with a stuck cell and no other
// error. A cancelled lookup and a lookup served from the store with its hard
// error each count exactly one corrected way, so the two counters move
// together. Each request completed at least one lookup, and each completed
// lookup of a stuck row was served from a store entry that a cancel of the
// same set had filled, so the corrected count is at least twice the requests.
// Two requests or more report two hard errors or more, so the log overflows.
task automatic store_check_stuck(store_mark_t mark, string what);
  store_delta_t delta;
  store_since(mark, delta);
  env.sb.note($sformatf("%s: %0d requests, %0d lookups, %0d corrected", what, delta.requests,
                        delta.lookups, delta.corrected));
  if (delta.corrected != delta.lookups)
    env.sb.error($sformatf(
                 "%s: CNT_ECC_CORRECTED moved by %0d and CNT_LOOKUPS by %0d, every lookup read a stuck row",
                 what, delta.corrected, delta.lookups));
  if (delta.corrected < 2 * delta.requests)
    env.sb.error($sformatf("%s: CNT_ECC_CORRECTED moved by %0d for %0d requests, expected at least %0d",
                           what, delta.corrected, delta.requests, 2 * delta.requests));
  if (delta.uncorrected != 0)
    env.sb.error($sformatf("%s: CNT_ECC_UNCORRECTED moved by %0d", what, delta.uncorrected));
  if (delta.lookups == 0) return;
  store_expect_hard_info(what);
  store_expect_hard_log((delta.requests >= 2) ? 1 : -1, what);
endtask

// Every line of a set with a stuck cell, spread so that neighbours in the
// list fall in different sets
function automatic void store_lines(int sets[$], int per_set, int tag_base, ref line_t lines[$]);
  lines.delete();
  for (int t = 0; t < per_set; t++) foreach (sets[k]) lines.push_back(ln(sets[k], tag_base + t));
endfunction

// A load, store or flush that the chosen core must send to the slice, judged
// from the core's state of the line when it is queued. A core already in
// busy is left out, so that the requests of a burst leave together.
function automatic void store_pick_request(line_t lines[$], int cores, ref bit busy[int]);
  int draw;
  draw = env.rng.range(100);
  for (int attempt = 0; attempt < 32; attempt++) begin
    int          core;
    line_t       line;
    logic  [1:0] state;
    core  = env.rng.range(cores);
    line  = lines[env.rng.range(lines.size())];
    state = env.cores[core].state(line);
    if (busy.exists(core)) continue;
    if ((draw < 45) && (state == CL_I)) op(core, OP_LOAD, line);
    else if ((draw >= 45) && (draw < 75) && ((state == CL_I) || (state == CL_S)))
      op(core, OP_STORE, line);
    else if ((draw >= 75) && (state != CL_I)) op(core, OP_FLUSH, line);
    else continue;
    busy[core] = 1'b1;
    return;
  end
endfunction

task automatic store_finish(store_mark_t first);
  store_delta_t delta;
  store_since(first, delta);
  if ((delta.corrected != delta.lookups) || (delta.uncorrected != 0))
    env.sb.error($sformatf(
                 "whole test: %0d lookups, %0d corrected and %0d uncorrected, expected one corrected way per lookup",
                 delta.lookups, delta.corrected, delta.uncorrected));
  env.sb.note($sformatf("whole test: %0d requests, %0d lookups", delta.requests, delta.lookups));
  env.check_memory();
  check_error_log_clear();
  check_counters();
  stuck_release();
endtask

// ============================================================================
// Three sets and more at once
// ============================================================================
// Six sets in consecutive rows, so in different banks where the build has
// them, hold a stuck cell each, in a different way. Twelve cores send their
// requests in the same cycle for two lines of each set, so the requests reach
// the slice back to back, two corrections are outstanding while later ones
// arrive, and each set has a second request behind its first. Misses, shared
// reads, upgrades, forwarded reads and the write-backs and Evicts of every
// line follow in rounds. Each request must complete with the data and state
// of the reference model.
localparam int STORE_PRESSURE_SETS = 6;

task automatic t_ecc_store_pressure();
  int          sets [$];
  line_t       lines[$];
  store_mark_t first;
  store_mark_t mark;
  start();
  if (BUILD == 2) begin
    env.sb.error("ecc_store_pressure needs the directory macros of the large or small build");
    return;
  end
  for (int k = 0; k < STORE_PRESSURE_SETS; k++) begin
    sets.push_back(300 + k);
    stuck_plant(300 + k, (5 * k + 3) % WAYS);
  end
  store_lines(sets, 2, 40, lines);
  @(posedge clk);
  store_mark(first);

  // misses
  store_mark(mark);
  foreach (lines[i]) op(i, OP_LOAD, lines[i]);
  wait_idle();
  foreach (lines[i]) expect_grant(i, lines[i], CL_E, "miss in a stuck set");
  store_check_stuck(mark, "misses");

  // shared reads
  store_mark(mark);
  foreach (lines[i]) op(i + 12, OP_LOAD, lines[i]);
  wait_idle();
  foreach (lines[i]) expect_grant((i + 12) % NUM_CORES, lines[i], CL_S, "read of a held line");
  store_check_stuck(mark, "shared reads");

  // upgrades
  store_mark(mark);
  foreach (lines[i]) op(i, OP_STORE, lines[i]);
  wait_idle();
  foreach (lines[i]) begin
    expect_state(i, lines[i], CL_M, "upgrade in a stuck set");
    expect_state((i + 12) % NUM_CORES, lines[i], CL_I, "sharer after the upgrade");
  end
  store_check_stuck(mark, "upgrades");

  // forwarded reads
  store_mark(mark);
  foreach (lines[i]) op(i + 24, OP_LOAD, lines[i]);
  wait_idle();
  foreach (lines[i]) begin
    expect_grant((i + 24) % NUM_CORES, lines[i], CL_S, "read of a dirty line");
    expect_state(i, lines[i], CL_S, "owner after its forward");
  end
  store_check_stuck(mark, "forwarded reads");

  // write-backs and Evicts
  store_mark(mark);
  env.flush_all();
  wait_idle();
  store_check_stuck(mark, "write-backs and Evicts");
  store_finish(first);
endtask

// ============================================================================
// Back-to-back lookups of held sets
// ============================================================================
// Three sets in different banks hold a stuck cell each, and twelve lines of
// them take loads, stores and flushes from random cores in bursts, most in
// one cycle. Lookups of a set whose corrected row is held meet cancels and
// corrected writes of the other sets at every distance, so in some cycle a
// store read and a store fill coincide. Every burst is checked on its own.
localparam int STORE_CHURN_ROUNDS = 40;

task automatic t_ecc_store_churn();
  int          sets [$];
  line_t       lines[$];
  store_mark_t first;
  store_mark_t mark;
  int          cores;
  start();
  if (BUILD == 2) begin
    env.sb.error("ecc_store_churn needs the directory macros of the large or small build");
    return;
  end
  for (int k = 0; k < 3; k++) begin
    sets.push_back(500 + k);
    stuck_plant(500 + k, (WAYS - 1 - 2 * k) % WAYS);
  end
  store_lines(sets, 4, 70, lines);
  cores = cores_used(16);
  @(posedge clk);
  store_mark(first);

  for (int round = 0; round < STORE_CHURN_ROUNDS; round++) begin
    int count;
    bit busy[int];
    store_mark(mark);
    count = 6 + env.rng.range(8);
    for (int n = 0; n < count; n++) begin
      store_pick_request(lines, cores, busy);
      if (env.rng.pct(15)) wait_cycles(1 + env.rng.range(3));
    end
    wait_idle();
    store_check_stuck(mark, $sformatf("burst %0d", round));
  end

  // write-backs and Evicts
  store_mark(mark);
  env.flush_all();
  wait_idle();
  store_check_stuck(mark, "write-backs and Evicts");
  store_finish(first);
endtask

// ============================================================================
// Request and patrol corrections together
// ============================================================================
// Every set from 0 to 95 holds a stuck cell, and patrol runs at its shortest
// period from reset, so it starts at set 0 and all its visits read stuck rows.
// A stream of requests to lines of sets 0 to 31 runs beside it, so request
// corrections and patrol corrections are outstanding together and contend
// for the two store entries. Patrol then runs alone for a few visits, which
// must advance one set at a time with two corrected ways each (a cancel and
// a hard error). Patrol is turned off right after a completed visit, and well
// before it can have left the stuck sets at one visit per period, so every
// lookup of the test reads a stuck row.
localparam int STORE_PATROL_SETS   = 96;
localparam int STORE_PATROL_PERIOD = 64;
localparam int STORE_PATROL_ALONE  = 5;

task automatic t_ecc_store_patrol();
  line_t          lines      [$];
  int             sets       [$];
  int             seen_set   [$];
  logic    [31:0] seen_count [$];
  store_mark_t    first;
  store_mark_t    mark;
  int             cores;
  longint         patrol_on;
  longint         from;
  logic    [31:0] last_info;
  start();
  if (BUILD == 2) begin
    env.sb.error("ecc_store_patrol needs the directory macros of the large or small build");
    return;
  end
  for (int s = 0; s < STORE_PATROL_SETS; s++) stuck_plant(s, s % WAYS);
  for (int s = 0; s < 32; s++) sets.push_back(s);
  store_lines(sets, 3, 80, lines);
  cores = cores_used(16);
  @(posedge clk);
  store_mark(first);
  apb_write(REG_PATROL, 32'(STORE_PATROL_PERIOD));
  patrol_on = cycle;

  // request stream
  for (int t = 0; t < 1500; t++) begin
    if (env.rng.pct(10)) begin
      bit busy[int];
      store_pick_request(lines, cores, busy);
    end
    @(posedge clk);
  end
  wait_idle();

  // patrol alone
  apb_read(REG_ECC_CE_INFO, last_info);
  from = cycle;
  while ((seen_set.size() < STORE_PATROL_ALONE) && !wd_fired &&
         (cycle - from < 4 * STORE_PATROL_PERIOD * (STORE_PATROL_ALONE + 1))) begin
    logic [31:0] info;
    logic [31:0] count;
    apb_read(REG_ECC_CE_INFO, info);
    if ((info != last_info) && info[24] &&
        ((seen_set.size() == 0) || (int'(info[10:0]) != seen_set[$]))) begin
      apb_read(REG_CNT_ECC_CORRECTED, count);
      seen_set.push_back(int'(info[10:0]));
      seen_count.push_back(count);
      if (!stuck_way.exists(int'(info[10:0])) || (int'(info[15:12]) != stuck_way[int'(info[10:0])]))
        env.sb.error($sformatf("patrol alone: ECC_CE_INFO %h names no stuck cell", info));
    end
    last_info = info;
  end
  apb_write(REG_PATROL, 32'h0);
  begin
    string visited;
    visited = "";
    foreach (seen_set[i]) visited = {visited, $sformatf(" %0d", seen_set[i])};
    env.sb.note($sformatf("patrol on for %0d cycles, alone through sets%s", cycle - patrol_on,
                          visited));
  end
  if (seen_set.size() < STORE_PATROL_ALONE)
    env.sb.error($sformatf("patrol alone: %0d sets visited in %0d cycles, expected %0d",
                           seen_set.size(), cycle - from, STORE_PATROL_ALONE));
  for (int i = 1; i < seen_set.size(); i++) begin
    if (seen_set[i] != seen_set[i-1] + 1)
      env.sb.error($sformatf("patrol alone: set %0d visited after set %0d", seen_set[i],
                             seen_set[i-1]));
    if (seen_count[i] - seen_count[i-1] != 32'd2)
      env.sb.error($sformatf("patrol alone: visit of set %0d counted %0d corrected ways, expected 2",
                             seen_set[i], seen_count[i] - seen_count[i-1]));
  end
  if (cycle - patrol_on > longint'(STORE_PATROL_PERIOD * (STORE_PATROL_SETS - 2)))
    env.sb.error($sformatf("patrol was on for %0d cycles, so it may have left the stuck sets",
                           cycle - patrol_on));
  wait_cycles(2 * STORE_PATROL_PERIOD);
  wait_idle();
  store_check_stuck(first, "requests beside patrol");

  // write-backs and Evicts
  store_mark(mark);
  env.flush_all();
  wait_idle();
  store_check_stuck(mark, "write-backs and Evicts");
  store_finish(first);
endtask

// ============================================================================
// Flip injected into the corrected write of a cancel
// ============================================================================
// A flip through ECC_INJECT puts a single-bit error in the way of line a, and
// a second flip is armed for the next row write, which is the corrected write
// of the cancel that the first error causes. That write carries a new error
// and must not be taken as a corrected row, so the next attempt reads the
// array, finds the flip as a single-bit error (not hard) and is cancelled
// again, and the third attempt completes from the store with no error. This
// costs two lookups more than the same operation on a clean set, which the
// test measures first on line c. The operations are a read hit, an Evict and
// an upgrade. No cell is stuck, so the proof build runs the test too.
localparam int STORE_FLIP_WAY = WAYS - 1;
localparam int STORE_FLIP_BIT = ECC_CHECK_FIRST + 3;

typedef struct {
  int       first_core;
  op_kind_e first_kind;
  int       core;
  op_kind_e kind;
  string    name;
} store_flip_step_t;

task automatic store_step_lookups(int core, op_kind_e kind, line_t line, output int lookups);
  store_mark_t  mark;
  store_delta_t delta;
  store_mark(mark);
  op(core, kind, line);
  wait_idle();
  store_since(mark, delta);
  lookups = delta.lookups;
  if (delta.corrected != 0)
    env.sb.error($sformatf("core %0d %s on a clean set counted %0d corrected ways", core,
                           kind.name(), delta.corrected));
endtask

task automatic t_ecc_store_flip();
  store_flip_step_t steps[3];
  store_mark_t      first;
  store_delta_t     total;
  line_t            a;
  line_t            c;
  int               set;
  start();
  set      = 1;
  a        = ln(set, 5);
  c        = ln(0, 5);
  steps[0] = '{2, OP_LOAD, 3, OP_LOAD, "read hit"};
  steps[1] = '{1, OP_FLUSH, 2, OP_FLUSH, "Evict"};
  steps[2] = '{1, OP_LOAD, 3, OP_STORE, "upgrade"};
  op(0, OP_LOAD, a);
  op(1, OP_LOAD, a);
  op(0, OP_LOAD, c);
  op(1, OP_LOAD, c);
  wait_idle();
  store_mark(first);

  foreach (steps[k]) begin
    int           clean;
    int           ignored;
    bit           applied;
    store_mark_t  mark;
    store_delta_t delta;
    logic  [31:0] data;
    bhn_dma_txn   txn;
    string        what;
    what = $sformatf("flip into the corrected write, %s", steps[k].name);

    // the same steps on the clean set
    store_step_lookups(steps[k].first_core, steps[k].first_kind, c, ignored);
    store_step_lookups(steps[k].core, steps[k].kind, c, clean);

    // first error, in the way of a
    apb_write(REG_ECC_INJECT, ecc_inject_word(10 + 20 * k));
    op(steps[k].first_core, steps[k].first_kind, a);
    wait_idle();
    ecc_wait_applied({what, ", first flip"}, applied);
    if (cov != null) cov.ecc_planted(set);

    // second flip, into the write that the cancel makes
    store_mark(mark);
    apb_write(REG_ECC_INJECT, ecc_inject_word(STORE_FLIP_BIT, 0, 1'b0, STORE_FLIP_WAY, 1'b0));
    op(steps[k].core, steps[k].kind, a);
    wait_idle();
    ecc_wait_applied({what, ", second flip"}, applied);
    store_since(mark, delta);
    if ((delta.lookups != clean + 2) || (delta.corrected != 2) || (delta.uncorrected != 0))
      env.sb.error($sformatf(
                   "%s: %0d lookups, %0d corrected and %0d uncorrected, expected %0d, 2 and 0",
                   what, delta.lookups, delta.corrected, delta.uncorrected, clean + 2));
    apb_expect(REG_ECC_CE_INFO, {1'b1, 6'b0, 1'b0, 8'h08, 4'(STORE_FLIP_WAY), 1'b0, 11'(set)});
    ecc_expect_no_dir_log(what);
    apb_read(REG_IRQ_STATUS, data);
    if (data[IRQ_FATAL]) env.sb.error($sformatf("%s: IRQ_STATUS %h with fatal", what, data));
    apb_write(REG_IRQ_STATUS, 32'hf);

    // A DMA read looks up the set without changing its holders, and must
    // find the row clean.
    store_mark(mark);
    txn = env.dma.read(1, dma_at(a));
    dma_wait(txn);
    wait_idle();
    store_since(mark, delta);
    if ((delta.lookups == 0) || (delta.corrected != 0))
      env.sb.error($sformatf("%s: DMA read after it made %0d lookups with %0d corrected ways",
                             what, delta.lookups, delta.corrected));
  end

  // two corrected ways for each step and nothing else
  env.flush_all();
  wait_idle();
  store_since(first, total);
  if ((total.corrected != 2 * $size(steps)) || (total.uncorrected != 0))
    env.sb.error($sformatf("whole test: %0d corrected and %0d uncorrected, expected %0d and 0",
                           total.corrected, total.uncorrected, 2 * $size(steps)));
  env.check_memory();
  check_error_log_clear();
  check_counters();
endtask

// ============================================================================
// Flip into the corrected write of a stuck row
// ============================================================================
// Set s holds a stuck cell in its last way. A lookup of s alone takes two
// attempts, a cancel and a hard error from the store. A flip armed for the
// next row write lands in way 0 of the cancel's corrected write, which must
// then not fill the store. The second attempt reads the array with errors in
// way 0 and the stuck way, both corrected and neither hard, and only the third
// attempt completes from the store with the hard error of the stuck way. The
// operations are a read hit and an Evict, each checked against the same
// operation on a clean set.
task automatic t_ecc_store_flip_stuck();
  store_flip_step_t steps[2];
  line_t            a;
  line_t            c;
  int               set;
  start();
  if (BUILD == 2) begin
    env.sb.error("ecc_store_flip_stuck needs the directory macros of the large or small build");
    return;
  end
  set      = 700;
  a        = ln(set, 9);
  c        = ln(set + 1, 9);
  steps[0] = '{2, OP_LOAD, 3, OP_LOAD, "read hit"};
  steps[1] = '{1, OP_FLUSH, 2, OP_FLUSH, "Evict"};
  op(0, OP_LOAD, c);
  op(1, OP_LOAD, c);
  wait_idle();
  stuck_plant(set, WAYS - 1);
  op(0, OP_LOAD, a);
  op(1, OP_LOAD, a);
  wait_idle();
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'hf);

  foreach (steps[k]) begin
    int           clean;
    int           first_clean;
    bit           applied;
    store_mark_t  mark;
    store_delta_t delta;
    string        what;
    what = $sformatf("flip into the corrected write of a stuck row, %s", steps[k].name);
    store_step_lookups(steps[k].first_core, steps[k].first_kind, c, first_clean);
    store_step_lookups(steps[k].core, steps[k].kind, c, clean);

    // stuck row alone
    store_mark(mark);
    op(steps[k].first_core, steps[k].first_kind, a);
    wait_idle();
    store_since(mark, delta);
    if ((delta.lookups != 2 * first_clean) || (delta.corrected != 2 * first_clean))
      env.sb.error($sformatf("%s, stuck row alone: %0d lookups and %0d corrected, expected %0d",
                             what, delta.lookups, delta.corrected, 2 * first_clean));
    store_expect_hard_info({what, ", stuck row alone"});
    store_expect_hard_log((first_clean > 1) ? 1 : 0, {what, ", stuck row alone"});

    // flip into the corrected write
    store_mark(mark);
    apb_write(REG_ECC_INJECT, ecc_inject_word(STORE_FLIP_BIT, 0, 1'b0, 0, 1'b0));
    op(steps[k].core, steps[k].kind, a);
    wait_idle();
    ecc_wait_applied(what, applied);
    store_since(mark, delta);
    if ((delta.lookups != 2 * clean + 1) || (delta.corrected != 2 * clean + 2) ||
        (delta.uncorrected != 0))
      env.sb.error($sformatf(
                   "%s: %0d lookups, %0d corrected and %0d uncorrected, expected %0d, %0d and 0",
                   what, delta.lookups, delta.corrected, delta.uncorrected, 2 * clean + 1,
                   2 * clean + 2));
    store_expect_hard_info(what);
    store_expect_hard_log((clean > 1) ? 1 : 0, what);
  end
  env.flush_all();
  wait_idle();
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'hf);
  env.check_memory();
  check_error_log_clear();
  check_counters();
  stuck_release();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test_ecc_store(string name);
  fork
  case (name)
    "ecc_store_pressure":   t_ecc_store_pressure();
    "ecc_store_churn":      t_ecc_store_churn();
    "ecc_store_patrol":     t_ecc_store_patrol();
    "ecc_store_flip":       t_ecc_store_flip();
    "ecc_store_flip_stuck": t_ecc_store_flip_stuck();
    default:                env.sb.error($sformatf("unknown test %s", name));
  endcase
  join
endtask
