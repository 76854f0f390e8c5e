// ============================================================================
// bhn_tests.svh : top-level directed and random tests
// ============================================================================

// Register reads keep only the fields a check needs
/* verilator lint_off UNUSEDSIGNAL */

// ============================================================================
// Helpers
// ============================================================================
// Register offsets of the flush and error-log tests
localparam logic [11:0] REG_STATUS        = 12'h008;
localparam logic [11:0] REG_FLUSH         = 12'h014;
localparam logic [11:0] REG_IRQ_ENABLE    = 12'h018;
localparam logic [11:0] REG_IRQ_STATUS    = 12'h01c;
localparam logic [11:0] REG_ERR_INFO      = 12'h020;
localparam logic [11:0] REG_ERR_ADDR_LOW  = 12'h024;
localparam logic [11:0] REG_ERR_ADDR_HIGH = 12'h028;
localparam logic [11:0] REG_ERR_CLEAR     = 12'h02c;
localparam logic [11:0] REG_CNT_LOOKUPS   = 12'h048;
localparam logic [11:0] REG_CNT_EVICTIONS = 12'h04c;

function automatic line_t ln(int set, int tag_value);
  return cfg.make_line(set, tag_value);
endfunction

function automatic void op(int core, op_kind_e kind, line_t line);
  env.cores[core%NUM_CORES].push_op(kind, line);
endfunction

function automatic int cores_used(int want);
  return (want < NUM_CORES) ? want : NUM_CORES;
endfunction

task automatic start();
  do_reset();
  wait_init();
  env.sb.clear_counts();
  env.mem.clear_counts();
endtask

task automatic finish_common(bit counters = 1'b1);
  drain_and_check();
  check_error_log_clear();
  if (counters) check_counters();
endtask

task automatic expect_state(int core, line_t line, logic [1:0] state, string what);
  if (env.cores[core].state(line) != state)
    env.sb.error($sformatf("%s: core %0d holds %h in %0d, expected %0d", what, core, line,
                           env.cores[core].state(line), state));
endtask

task automatic expect_grant(int core, line_t line, logic [1:0] state, string what);
  if (!env.cores[core].last_grant.exists(line) || (env.cores[core].last_grant[line] != state))
    env.sb.error(
        $sformatf("%s: core %0d was not granted %h in state %0d", what, core, line, state));
endtask

task automatic expect_snoops(int core, int invalidations, int fwd_shared, int fwd_unique,
                             string what);
  if ((env.cores[core].snp_seen[0] != invalidations) ||
      (env.cores[core].snp_seen[1] != fwd_shared) || (env.cores[core].snp_seen[2] != fwd_unique))
    env.sb.error($sformatf(
                 "%s: core %0d saw snoops inv %0d fs %0d fu %0d, expected %0d %0d %0d",
                 what,
                 core,
                 env.cores[core].snp_seen[0],
                 env.cores[core].snp_seen[1],
                 env.cores[core].snp_seen[2],
                 invalidations,
                 fwd_shared,
                 fwd_unique
                 ));
endtask

task automatic clear_snoops();
  foreach (env.cores[i]) foreach (env.cores[i].snp_seen[k]) env.cores[i].snp_seen[k] = 0;
endtask

// Check the single event held in the error log, then clear it
task automatic expect_error_log(logic [3:0] code, int node, logic [1:0] chan, string what,
                                bit check_node = 1'b1);
  logic [31:0] data;
  apb_read(REG_ERR_INFO, data);
  if (!data[0]) env.sb.error($sformatf("%s: error log empty, expected code %0d", what, code));
  else begin
    if (data[5:2] != code)
      env.sb.error($sformatf("%s: error code %0d, expected %0d", what, data[5:2], code));
    if (check_node && (data[11:6] != 6'(node)))
      env.sb.error($sformatf("%s: error node %0d, expected %0d", what, data[11:6], node));
    if (data[13:12] != chan)
      env.sb.error($sformatf("%s: error channel %0d, expected %0d", what, data[13:12], chan));
  end
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_read(REG_ERR_INFO, data);
  if (data[1:0] != 2'b00) env.sb.error($sformatf("%s: ERR_CLEAR left %b", what, data[1:0]));
endtask

task automatic expect_error_addr(logic [47:0] addr, string what);
  logic [31:0] low;
  logic [31:0] high;
  apb_read(REG_ERR_ADDR_LOW, low);
  apb_read(REG_ERR_ADDR_HIGH, high);
  if ({high[15:0], low} != addr)
    env.sb.error($sformatf("%s: error address %h, expected %h", what, {high[15:0], low}, addr));
endtask

// Random operations on a pool of lines
task automatic random_ops(int cores, int ops, line_t pool[$], int store_pct, int flush_pct,
                          int wclean_pct);
  for (int c = 0; c < cores; c++) begin
    for (int n = 0; n < ops; n++) begin
      int    draw;
      line_t line;
      draw = env.rng.range(100);
      line = pool[env.rng.range(pool.size())];
      if (draw < store_pct) op(c, OP_STORE, line);
      else if (draw < store_pct + flush_pct) op(c, OP_FLUSH, line);
      else if (draw < store_pct + flush_pct + wclean_pct) op(c, OP_WCLEAN, line);
      else op(c, OP_LOAD, line);
    end
  end
endtask

task automatic backpressure(int percent);
  cfg.bp_req     = percent;
  cfg.bp_rsp_in  = percent;
  cfg.bp_dat_in  = percent;
  cfg.bp_snp     = percent;
  cfg.bp_rsp_out = percent;
  cfg.bp_dat_out = percent;
  cfg.mem_bp     = percent;
endtask

// Longest time a read (ReadShared, ReadUnique, Upgrade) has been outstanding,
// counted from its first issue, so a retried read includes its wait
longint read_age_worst;

function automatic void sample_read_ages();
  foreach (env.cores[c])
    foreach (env.cores[c].pend[t]) begin
      bhn_req request;
      request = env.cores[c].pend[t];
      if (!request.raw &&
          ((request.op == `BHN_OP_READ_SHARED) || (request.op == `BHN_OP_READ_UNIQUE) ||
           (request.op == `BHN_OP_UPGRADE)) && (cycle - request.t_issue > read_age_worst))
        read_age_worst = cycle - request.t_issue;
    end
endfunction

task automatic wait_cycles_aging(int n);
  repeat (n) begin
    @(posedge clk);
    sample_read_ages();
  end
endtask

// Until no core has an operation queued or a read outstanding
task automatic wait_reads(int limit = 200000);
  longint start_cycle;
  bit     busy;
  start_cycle = cycle;
  do begin
    @(posedge clk);
    sample_read_ages();
    busy = 1'b0;
    foreach (env.cores[c])
      if ((env.cores[c].op_q.size() > 0) || (env.cores[c].reads_out > 0)) busy = 1'b1;
    if (cycle - start_cycle > longint'(limit)) begin
      env.sb.error($sformatf("reads still outstanding after %0d cycles", limit));
      break;
    end
  end while (busy && !wd_fired && (env.sb.errors <= env.sb.max_errors));
endtask

// ============================================================================
// Registers
// ============================================================================
task automatic t_regs();
  logic [31:0] data;
  logic [31:0] build;
  bit          slave_error;
  start();
  build = {
    4'h0,
    3'(cfg.slice_id),
    1'(SHARER_FMT),
    4'($clog2(SETS)),
    4'($clog2(WAYS)),
    8'(TRACKERS),
    8'(NUM_CORES)
  };
  apb_expect(12'h000, 32'h4248_4E01);
  apb_expect(12'h004, build, 32'h0FFF_FFFF);
  apb_expect(12'h008, 32'h1, 32'h3);
  apb_expect(12'h00c, 32'h0, 32'h1);
  apb_expect(12'h010, 32'h0, 32'h3f);
  apb_expect(12'h018, 32'h0, 32'h7);
  apb_expect(12'h01c, 32'h0, 32'h7);
  apb_expect(12'h020, 32'h0);
  for (int a = 'h040; a <= 'h060; a += 4) apb_expect(12'(a), 32'h0);

  // read-write fields with strobes
  apb_write(12'h00c, 32'h1);
  apb_expect(12'h00c, 32'h1, 32'h1);
  apb_write(12'h00c, 32'h0, 4'h2);
  apb_expect(12'h00c, 32'h1, 32'h1);
  apb_write(12'h00c, 32'h0, 4'h1);
  apb_expect(12'h00c, 32'h0, 32'h1);
  apb_write(12'h018, 32'h7);
  apb_expect(12'h018, 32'h7, 32'h7);
  apb_write(12'h018, 32'h0);
  apb_expect(12'h018, 32'h0, 32'h7);
  apb_write(12'h010, 32'h2a);
  apb_expect(12'h010, 32'h2a, 32'h3f);
  apb_write(12'h010, 32'h0);

  // IRQ_STATUS is write-one-to-clear and starts clear
  apb_write(12'h01c, 32'h7);
  apb_expect(12'h01c, 32'h0, 32'h7);
  if (irq !== 1'b0) env.sb.error("irq asserted after reset");

  // read-only registers keep their value
  apb_access(1'b1, 12'h000, 32'h0, 4'hf, data, slave_error);
  apb_expect(12'h000, 32'h4248_4E01);

  // unmapped offsets answer PSLVERR
  apb_access(1'b0, 12'h100, 32'h0, 4'h0, data, slave_error);
  if (!slave_error) env.sb.error("read of unmapped 0x100 gave no PSLVERR");
  apb_access(1'b1, 12'hffc, 32'h0, 4'hf, data, slave_error);
  if (!slave_error) env.sb.error("write of unmapped 0xffc gave no PSLVERR");

  // counters count and clear
  op(0, OP_LOAD, ln(5, 1));
  wait_idle();
  apb_expect(12'h040, 32'h1);
  apb_read(12'h048, data);
  if (data == 0) env.sb.error("CNT_LOOKUPS did not count");
  apb_write(12'h064, 32'h1);
  apb_expect(12'h040, 32'h0);
  apb_expect(12'h048, 32'h0);
  env.sb.clear_counts();
  finish_common();
endtask

task automatic t_reset_first_cycle();
  logic   [31:0] data;
  longint        seen;
  rst_n <= 1'b0;
  repeat (2) @(posedge clk);

  // an APB access held during reset must not complete
  s_apb_psel   <= 1'b1;
  s_apb_pwrite <= 1'b0;
  s_apb_paddr  <= 12'h000;
  @(posedge clk);
  s_apb_penable <= 1'b1;
  repeat (4) @(posedge clk);
  s_apb_psel    <= 1'b0;
  s_apb_penable <= 1'b0;
  repeat (2) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);

  // a request waits for credit from the first cycle, and APB works at once
  op(0, OP_LOAD, ln(9, 2));
  apb_read(12'h000, data);
  if (data != 32'h4248_4E01) env.sb.error($sformatf("ID read at once after reset gave %h", data));
  seen = cycle;
  apb_read(12'h008, data);
  if (!data[0] && (env.mesh.first_req_credit >= 0) && (env.mesh.first_req_credit <= seen))
    env.sb.error($sformatf("REQ credit at %0d before init_done", env.mesh.first_req_credit));
  if (data[0]) env.sb.note("initialization ended before the first STATUS read");
  if (env.mesh.cr_rsp != 4)
    env.sb.error($sformatf("%0d RSP credits eight cycles after reset", env.mesh.cr_rsp));
  if (env.mesh.cr_dat != 4)
    env.sb.error($sformatf("%0d DAT credits eight cycles after reset", env.mesh.cr_dat));
  wait_init();
  wait_idle();
  if (env.sb.fills != 1) env.sb.error("first read after reset did not complete");
  finish_common();
endtask

// ============================================================================
// Basic flows
// ============================================================================
task automatic t_smoke();
  line_t a;
  start();
  a = ln(3, 1);
  op(0, OP_LOAD, a);
  wait_idle();
  expect_grant(0, a, CL_E, "first read");
  op(0, OP_STORE, a);
  op(0, OP_LOAD, a);
  op(0, OP_FLUSH, a);
  op(1, OP_LOAD, a);
  wait_idle();
  finish_common();
endtask

task automatic t_read_grant();
  line_t a;
  start();
  a = ln(7, 3);
  op(0, OP_LOAD, a);
  wait_idle();
  expect_grant(0, a, CL_E, "read of an idle line");
  op(1, OP_LOAD, a);
  wait_idle();
  expect_snoops(0, 0, 1, 0, "read of an owned line");
  expect_grant(1, a, CL_S, "read of an owned line");
  expect_state(0, a, CL_S, "owner after SnpFwdShared");
  op(2, OP_LOAD, a);
  wait_idle();
  expect_grant(2, a, CL_S, "read of a shared line");
  expect_snoops(0, 0, 1, 0, "read of a shared line");
  expect_snoops(1, 0, 0, 0, "read of a shared line");
  finish_common();
endtask

task automatic t_owned_read();
  line_t a;
  line_t b;
  start();
  a = ln(11, 4);
  b = ln(12, 4);

  // clean owner
  op(0, OP_LOAD, a);
  wait_idle();
  op(1, OP_LOAD, a);
  wait_idle();
  expect_grant(1, a, CL_S, "read from a clean owner");
  if (env.cores[0].fwd_sent != 1) env.sb.error("clean owner did not forward");

  // dirty owner forwards and writes home
  op(2, OP_STORE, b);
  wait_idle();
  op(3, OP_LOAD, b);
  wait_idle();
  expect_grant(3, b, CL_S, "read from a dirty owner");
  expect_state(2, b, CL_S, "dirty owner after SnpFwdShared");
  if (env.mem.read(b) !== env.sb.gold(b)) env.sb.error("dirty forward did not update memory");

  // ReadUnique from a dirty owner
  op(4, OP_STORE, b);
  op(5, OP_STORE, a);
  wait_idle();
  op(6, OP_STORE, b);
  wait_idle();
  expect_state(4, b, CL_I, "owner after SnpFwdUnique");
  expect_state(6, b, CL_M, "ReadUnique after an owner");
  finish_common();
endtask

task automatic t_ru_sharers();
  line_t a;
  int    n;
  start();
  n = cores_used(5);
  a = ln(21, 2);
  for (int c = 0; c < n - 1; c++) op(c, OP_LOAD, a);
  wait_idle();
  clear_snoops();
  op(n - 1, OP_STORE, a);
  wait_idle();
  for (int c = 0; c < n - 1; c++) begin
    expect_state(c, a, CL_I, "sharer after ReadUnique");
    if (env.cores[c].snp_seen[0] != 1) env.sb.error($sformatf("sharer %0d saw no SnpInv", c));
  end
  expect_state(n - 1, a, CL_M, "ReadUnique with sharers");
  finish_common();
endtask

task automatic t_upgrade();
  line_t a;
  line_t b;
  start();
  a = ln(30, 1);
  b = ln(31, 1);

  // plain upgrade
  op(0, OP_LOAD, a);
  wait_idle();
  op(1, OP_LOAD, a);
  wait_idle();
  op(0, OP_STORE, a);
  wait_idle();
  expect_state(0, a, CL_M, "upgrade");
  expect_state(1, a, CL_I, "sharer after upgrade");

  // two sharers upgrade together, one loses and reads again
  op(2, OP_LOAD, b);
  op(3, OP_LOAD, b);
  wait_idle();
  op(2, OP_STORE, b);
  op(3, OP_STORE, b);
  wait_idle();
  if (env.sb.upgrade_fail != 1)
    env.sb.error($sformatf("%0d upgrade failures, expected 1", env.sb.upgrade_fail));
  finish_common();
endtask

task automatic t_writeback();
  line_t lines[$];
  start();
  for (int k = 0; k < 6; k++) lines.push_back(ln(40 + k, 2));
  foreach (lines[k]) op(k, OP_STORE, lines[k]);
  wait_idle();
  foreach (lines[k]) op(k, OP_FLUSH, lines[k]);
  wait_idle();
  foreach (lines[k])
    if (env.mem.read(lines[k]) !== env.sb.gold(lines[k])) env.sb.error("WriteBack data lost");
  foreach (lines[k]) op(k + 1, OP_LOAD, lines[k]);
  wait_idle();
  finish_common();
endtask

task automatic t_writeclean();
  line_t a;
  start();
  a = ln(50, 3);
  op(0, OP_STORE, a);
  op(0, OP_WCLEAN, a);
  wait_idle();
  expect_state(0, a, CL_E, "after WriteClean");
  if (env.mem.read(a) !== env.sb.gold(a)) env.sb.error("WriteClean data not in memory");
  op(0, OP_STORE, a);
  op(0, OP_WCLEAN, a);
  op(1, OP_LOAD, a);
  wait_idle();
  finish_common();
endtask

task automatic t_evict();
  line_t a;
  start();
  a = ln(60, 5);
  op(0, OP_LOAD, a);
  wait_idle();
  op(0, OP_FLUSH, a);
  wait_idle();
  op(1, OP_LOAD, a);
  wait_idle();
  expect_grant(1, a, CL_E, "read after the only holder evicted");
  expect_snoops(0, 0, 0, 0, "read after evict");
  op(2, OP_LOAD, a);
  wait_idle();
  op(1, OP_FLUSH, a);
  op(2, OP_FLUSH, a);
  wait_idle();
  finish_common();
endtask

// Core 0 drops line a while core 1 accesses it, and the access goes first by
// gap cycles when access_first is set
task automatic drop_race(line_t a, op_kind_e access, bit access_first, int gap);
  if (access_first) begin
    op(1, access, a);
    wait_cycles(gap);
    op(0, OP_FLUSH, a);
  end else begin
    op(0, OP_FLUSH, a);
    wait_cycles(gap);
    op(1, access, a);
  end
  wait_idle();
endtask

// WriteBack and a snoop meet on one line
task automatic t_wb_race();
  start();
  for (int k = 0; k < 8; k++) begin
    line_t a;
    a = ln(70 + k, 1);
    op(0, OP_STORE, a);
    wait_idle();

    // the other core goes first by a few cycles on odd rounds
    drop_race(a, ((k % 2) != 0) ? OP_STORE : OP_LOAD, (k % 2) != 0, k);
  end
  finish_common();
endtask

// An Upgrade that reaches the slice after its sender was invalidated and
// after new readers set the sender's coarse group again (large build)
task automatic t_upgrade_stale();
  line_t a;
  start();
  a = ln(190, 5);
  foreach (env.cores[c]) if (c % 4 == 0 || c == 3) op(c, OP_LOAD, a);
  wait_idle();
  cfg.req_extra[3] = 600;
  op(5, OP_STORE, a);
  wait_cycles(2);
  op(3, OP_STORE, a);
  wait_cycles(300);
  op(0, OP_LOAD, a);
  op(6, OP_LOAD, a);
  op(9, OP_LOAD, a);
  op(13, OP_LOAD, a);
  wait_idle();
  cfg.req_extra.delete();
  if (env.sb.upgrade_fail != 1)
    env.sb.error($sformatf("%0d Upgrade FAIL, expected 1", env.sb.upgrade_fail));
  finish_common();
endtask

// An Upgrade from a sharer of a coarse entry fails, and the core reads the
// line again with ReadUnique while it still holds S (pointer format)
task automatic t_upgrade_coarse();
  line_t a;
  int    reader;
  start();
  a = ln(192, 7);
  op(0, OP_STORE, a);
  wait_idle();
  for (int c = 1; c < cores_used(6); c++) op(c, OP_LOAD, a);
  wait_idle();
  for (int c = 0; c < cores_used(6); c++) expect_state(c, a, CL_S, "sharer before the Upgrade");
  clear_snoops();
  op(2, OP_STORE, a);
  wait_idle();
  if (env.sb.upgrade_fail != 1)
    env.sb.error($sformatf("%0d Upgrade FAIL, expected 1", env.sb.upgrade_fail));
  if (env.sb.upgrade_fail_held != 1)
    env.sb.error($sformatf(
                 "%0d Upgrade FAIL with the line still held, expected 1", env.sb.upgrade_fail_held
                 ));
  expect_state(2, a, CL_M, "writer after the failed Upgrade");
  if (env.cores[2].snp_seen[0] != 0) env.sb.error("the ReadUnique snooped its own requester");
  for (int c = 0; c < cores_used(6); c++) begin
    if (c == 2) continue;
    expect_state(c, a, CL_I, "sharer after the ReadUnique");
    if (env.cores[c].snp_seen[0] != 1)
      env.sb.error($sformatf("sharer %0d saw %0d SnpInv, expected 1", c, env.cores[c].snp_seen[0]));
  end

  // the stored value reaches another reader and memory
  reader = (NUM_CORES > 7) ? 7 : NUM_CORES - 1;
  op(reader, OP_LOAD, a);
  wait_idle();
  expect_grant(reader, a, CL_S, "read after the coarse Upgrade");
  if (env.mem.read(a) !== env.sb.gold(a)) env.sb.error("dirty forward did not update memory");
  finish_common();
endtask

// A CompAck overtakes the SnpResp of the owner that forwarded the line
task automatic t_compack_overtake();
  line_t a;
  int    ack_key;
  int    resp_key;
  start();
  a = ln(195, 6);
  op(0, OP_LOAD, a);
  wait_idle();
  cfg.rsp_extra[0] = 100;
  watch(a);
  op(1, OP_LOAD, a);
  wait_idle();
  cfg.rsp_extra.delete();
  watch_on = 1'b0;

  // core 1's CompAck entered before core 0's SnpResp
  ack_key  = 16 * 1 + int'(`BHN_RSP_COMP_ACK);
  resp_key = 16 * 0 + int'(`BHN_RSP_SNP_RESP);
  if (!watch_rsp.exists(ack_key) || !watch_rsp.exists(resp_key))
    env.sb.error("CompAck of core 1 or SnpResp of core 0 never reached the slice");
  else if (watch_rsp[ack_key] >= watch_rsp[resp_key])
    env.sb.error($sformatf(
                 "CompAck at %0d did not overtake the SnpResp at %0d",
                 watch_rsp[ack_key],
                 watch_rsp[resp_key]
                 ));
  else
    env.sb.note(
        $sformatf(
        "CompAck at %0d overtook the SnpResp at %0d", watch_rsp[ack_key], watch_rsp[resp_key]));
  op(0, OP_STORE, a);
  op(2, OP_LOAD, a);
  wait_idle();
  finish_common();
endtask

// Check that request first entered the slice before request second
task automatic expect_entered_before(string first, longint first_at, string second,
                                     longint second_at);
  if (first_at >= second_at)
    env.sb.error($sformatf("%s at %0d did not enter before the %s at %0d", first, first_at, second,
                           second_at));
  else
    env.sb.note($sformatf("%s at %0d entered before the %s at %0d", first, first_at, second,
                          second_at));
endtask

// The slice takes a read before the WriteBack of the owner it forwards from
task automatic t_wb_after_fwd();
  line_t a;
  int    read_key;
  int    wb_key;
  start();
  a = ln(196, 6);
  op(0, OP_STORE, a);
  wait_idle();
  cfg.req_extra[0] = 60;
  watch(a);
  op(0, OP_FLUSH, a);
  op(1, OP_LOAD, a);
  wait_cycles(30);
  op(1, OP_STORE, a);
  wait_idle();
  cfg.req_extra.delete();
  watch_on = 1'b0;

  // core 1's read entered before core 0's WriteBack
  read_key = 32 * 1 + int'(`BHN_OP_READ_SHARED);
  wb_key   = 32 * 0 + int'(`BHN_OP_WRITE_BACK);
  if (!watch_req.exists(read_key) || !watch_req.exists(wb_key))
    env.sb.error("ReadShared of core 1 or WriteBack of core 0 never reached the slice");
  else expect_entered_before("ReadShared", watch_req[read_key], "WriteBack", watch_req[wb_key]);
  if (env.sb.wb_nodata != 1)
    env.sb.error($sformatf("%0d WriteBacks answered without data, expected 1", env.sb.wb_nodata));
  expect_state(1, a, CL_M, "writer after the refused WriteBack");
  finish_common();
endtask

// A request on a line whose CompAck is still on its way
task automatic t_ack_race();
  start();
  cfg.ack_delay = 20;
  for (int k = 0; k < 4; k++) begin
    line_t a;
    a = ln(170 + k, 2);
    op(k, OP_STORE, a);
    if ((k % 2) != 0) op(k, OP_FLUSH, a);
    else op(k, OP_WCLEAN, a);
    op(k + 4, OP_LOAD, a);
  end
  wait_idle();
  finish_common();
endtask

// An owner's Evict crosses a forward to it
task automatic t_evict_fwd_race();
  start();
  for (int k = 0; k < 6; k++) begin
    line_t a;
    a = ln(180 + k, 4);
    op(0, OP_LOAD, a);
    wait_idle();
    drop_race(a, ((k % 4) == 2) ? OP_STORE : OP_LOAD, (k % 2) != 0, k);
  end
  finish_common();
endtask

// ============================================================================
// Directory eviction and memory ordering
// ============================================================================
task automatic t_dir_evict();
  int set;
  start();
  cfg.capacity = 64;
  set          = 77 % SETS;
  for (int k = 0; k < WAYS + 4; k++) begin
    if ((k % 2) != 0) op(k, OP_STORE, ln(set, k + 1));
    else op(k, OP_LOAD, ln(set, k + 1));
  end
  wait_idle();
  if (env.sb.evict_snoops < 4)
    env.sb.error($sformatf("%0d back-invalidations for 4 extra lines", env.sb.evict_snoops));
  for (int k = 0; k < WAYS + 4; k++) op(k + 1, OP_LOAD, ln(set, k + 1));
  wait_idle();
  finish_common();
endtask

task automatic t_raw_wot();
  start();
  for (int k = 0; k < 12; k++) begin
    line_t a;
    a = ln(90 + k % 3, k + 1);
    op(k, OP_STORE, a);
    op(k, OP_FLUSH, a);
    op(k + 1, OP_LOAD, a);
  end
  wait_idle();
  finish_common();
endtask

task automatic t_park_wake();
  line_t a;
  int    n;
  start();
  n = cores_used(12);
  a = ln(100, 7);
  for (int c = 0; c < n; c++) begin
    if (c % 3 == 0) op(c, OP_STORE, a);
    else op(c, OP_LOAD, a);
  end
  for (int c = 0; c < n; c++) op(c, OP_LOAD, a);
  wait_idle();
  finish_common();
endtask

// Requests parked on one line wake in arrival order
task automatic t_park_order();
  line_t  a;
  int     n;
  longint last;
  start();
  n = cores_used(10);
  a = ln(105, 3);
  op(0, OP_STORE, a);
  wait_idle();
  if ($value$plusargs("PARK_N=%d", n)) n = cores_used(n);
  env.cores[0].snp_hold = !$test$plusargs("PARK_NO_HOLD");
  op(1, OP_STORE, a);
  wait_cycles(20);
  for (int c = 2; c < n; c++) begin
    op(c, OP_LOAD, a);
    wait_cycles(3);
  end
  wait_cycles(40);
  env.cores[0].snp_hold = 1'b0;
  wait_idle();
  last = 0;
  for (int c = 1; c < n; c++) begin
    if (env.cores[c].last_fill_time <= last)
      env.sb.error($sformatf(
                   "core %0d filled at %0d, not after the core that asked before it (%0d)",
                   c,
                   env.cores[c].last_fill_time,
                   last
                   ));
    last = env.cores[c].last_fill_time;
  end
  finish_common();
endtask

// A read parks behind a read that a dirty owner serves
task automatic t_dirty_fwd_park();
  start();
  for (int k = 0; k < 2; k++) begin
    line_t a;
    a = ln(107 + k, 3);
    op(0, OP_STORE, a);
    wait_idle();
    op(1, (k != 0) ? OP_STORE : OP_LOAD, a);
    wait_cycles(2);
    op(2, OP_LOAD, a);
    wait_cycles(2);
    op(3, OP_LOAD, a);
    wait_idle();
  end
  finish_common();
endtask

// Many cores miss in one set together
task automatic t_set_conflict();
  int n;
  start();
  n = cores_used(16);
  for (int c = 0; c < n; c++) op(c, OP_LOAD, ln(110, c + 1));
  for (int c = 0; c < n; c++) op(c, OP_STORE, ln(110, c + 1 + n));
  wait_idle();
  finish_common();
endtask

// Fill a set whose lines wait for CompAck, then miss in it
task automatic t_locked_ways();
  int set;
  int n;
  start();
  set = 120 % SETS;
  n   = WAYS;
  foreach (env.cores[c]) env.cores[c].ack_hold = 1'b1;
  for (int k = 0; k < n; k++) op(k, OP_LOAD, ln(set, k + 1));
  wait_cycles(cfg.mem_lat + 200);
  op(n, OP_LOAD, ln(set, n + 5));
  wait_cycles(400);
  foreach (env.cores[c]) env.cores[c].ack_hold = 1'b0;
  wait_idle();
  finish_common();
endtask

// Dirty victim evicted while a read of it arrives
task automatic t_early_read_drop();
  int set;
  start();
  cfg.capacity = 64;
  set          = 130 % SETS;
  for (int round = 0; round < 4; round++) begin
    for (int k = 0; k < WAYS; k++) op(k, OP_STORE, ln(set, round * 64 + k + 1));
    wait_idle();
    for (int k = 0; k < WAYS; k++) begin
      op(WAYS + k, OP_LOAD, ln(set, round * 64 + 40 + k));
      op(k + 1, OP_LOAD, ln(set, round * 64 + k + 1));
    end
    wait_idle();
  end
  finish_common();
endtask

task automatic t_owner_reread();
  line_t a;
  start();
  a = ln(140, 9);
  op(0, OP_STORE, a);
  op(0, OP_WCLEAN, a);
  wait_idle();

  // the core drops its clean copy without telling the slice, then reads again
  env.cores[0].set_st(a, CL_I);
  op(0, OP_LOAD, a);
  wait_idle();
  op(1, OP_LOAD, a);
  wait_idle();
  finish_common();
endtask

// A line enters the eviction buffer after a read of it allocated
task automatic t_evb_after_alloc();
  int set;
  start();
  cfg.capacity = 64;
  set          = 150 % SETS;
  for (int k = 0; k < WAYS; k++) op(k, OP_LOAD, ln(set, k + 1));
  wait_idle();
  for (int round = 0; round < WAYS; round++) begin
    op(WAYS + 1, OP_LOAD, ln(set, 100 + 2 * round));
    op(WAYS + 2, OP_LOAD, ln(set, 101 + 2 * round));
    op(WAYS + 3, OP_STORE, ln(set, round + 1));
    wait_idle();
  end
  finish_common();
endtask

// A WriteBack parked behind a request that takes the line away
task automatic t_wb_parked();
  start();
  for (int k = 0; k < 4; k++) begin
    line_t a;
    a = ln(160 + k, 3);
    op(0, OP_STORE, a);
    wait_idle();
    op(1, OP_STORE, a);
    wait_cycles(2);
    op(0, OP_FLUSH, a);
    wait_idle();
  end
  if (env.sb.wb_nodata == 0) env.sb.note("no WriteBack was answered without data");
  finish_common();
endtask

// ============================================================================
// Resources
// ============================================================================
task automatic t_retry();
  int n;
  start();
  cfg.max_reads   = 4;
  cfg.capacity    = 8;
  cfg.crd_ret_pct = 25;
  n               = NUM_CORES;
  for (int c = 0; c < n; c++) for (int k = 0; k < 6; k++) op(c, OP_LOAD, ln(c * 8 + k, 200 + k));
  wait_idle();
  if (env.sb.retries == 0) env.sb.error("no RetryAck with more requests than trackers");
  if (env.sb.grants != env.sb.retries)
    env.sb.error($sformatf("%0d grants for %0d retries", env.sb.grants, env.sb.retries));
  if (env.sb.rr_order_errors > 0)
    env.sb.error($sformatf("%0d grants out of oldest-first order", env.sb.rr_order_errors));
  if ((env.sb.retries >= 20) && (env.sb.credit_returns == 0))
    env.sb.error("no credit was returned in 20 or more grants");
  env.sb.note($sformatf(
              "grant order: %0d out of FIFO-with-count order, %0d out of rotating order",
              env.sb.grant_order_errors,
              env.sb.rr_order_errors
              ));
  env.sb.note(
      $sformatf("%0d retries, %0d credits returned", env.sb.retries, env.sb.credit_returns));
  finish_common();
endtask

// More reads than places (trackers and request queue entries), so RetryAck
// and CreditGrant both run
task automatic t_fairness();
  int     n;
  int     places;
  longint worst;
  start();
  cfg.max_reads = 4;
  cfg.capacity  = 4;
  n             = NUM_CORES;
  places        = TRACKERS + ((BUILD == 0) ? 64 : (BUILD == 1) ? 8 : 2);
  if (n * cfg.max_reads <= places)
    env.sb.error($sformatf("%0d reads offered for %0d places", n * cfg.max_reads, places));
  for (int c = 0; c < n; c++) for (int k = 0; k < 10; k++) op(c, OP_LOAD, ln(c * 16 + k, 300 + k));
  wait_idle();
  if (env.sb.rr_order_errors > 0)
    env.sb.error($sformatf("%0d grants out of oldest-first order", env.sb.rr_order_errors));
  worst = 0;
  foreach (env.cores[c])
    if (env.cores[c].retry_wait_max > worst) worst = env.cores[c].retry_wait_max;
  env.sb.note($sformatf(
              "longest wait for a grant %0d cycles, %0d RetryAck, %0d CreditGrant, %0d places",
              worst,
              env.sb.retries,
              env.sb.grants,
              places
              ));
  if (env.sb.retries == 0) env.sb.error("fairness run caused no RetryAck");
  if (env.sb.grants == 0) env.sb.error("fairness run caused no CreditGrant");
  if (env.sb.grants != env.sb.retries)
    env.sb.error($sformatf("%0d CreditGrant for %0d RetryAck", env.sb.grants, env.sb.retries));
  if (worst > 4000) env.sb.error($sformatf("a core waited %0d cycles for a grant", worst));
  finish_common();
endtask

// Several ReadUnique requests, each to a line that every other core shares,
// so their snoop responses arrive interleaved and the requests complete
// together. Every request must finish within the time the RSP channel needs
// for all the responses, plus two memory reads.
task automatic t_snoop_fair();
  int     writers;
  int     responses;
  longint bound;
  line_t  lines     [$];
  start();
  cfg.capacity = 64;
  writers      = (NUM_CORES >= 64) ? 8 : (NUM_CORES >= 16) ? 4 : 2;
  for (int round = 0; round < 3; round++) begin
    lines.delete();
    cfg.snp_delay = (round == 0) ? 0 : (round == 1) ? 6 : 24;
    for (int k = 0; k < writers; k++) lines.push_back(ln(1250 + 16 * round + k, 5));
    for (int c = writers; c < NUM_CORES; c++) foreach (lines[k]) op(c, OP_LOAD, lines[k]);
    wait_idle();

    // the writers go at once, and in the last round a sharer of each line
    // stores to it as well
    read_age_worst = 0;
    clear_snoops();
    foreach (lines[k]) op(k, OP_STORE, lines[k]);
    if (round == 2) foreach (lines[k]) op(writers + k, OP_STORE, lines[k]);
    wait_reads();
    wait_idle();

    responses = writers * (NUM_CORES - writers) * ((round == 2) ? 2 : 1);
    bound     = 2 * responses + 2 * cfg.mem_lat + cfg.snp_delay + 200;
    $display(
        "snoop_fair round %0d: %0d writers, %0d sharers, longest request %0d cycles (bound %0d)",
        round, writers, NUM_CORES - writers, read_age_worst, bound);
    if (read_age_worst > bound)
      env.sb.error($sformatf(
                   "round %0d: a request took %0d cycles, bound %0d", round, read_age_worst, bound
                   ));
    foreach (lines[k]) begin
      int holders;
      holders = 0;
      foreach (env.cores[c]) if (env.cores[c].state(lines[k]) != CL_I) holders++;
      if (holders != 1)
        env.sb.error($sformatf("line %h held by %0d cores after the stores", lines[k], holders));
    end
  end
  finish_common();
endtask

task automatic t_ack_full();
  start();
  cfg.ack_delay = 300;
  cfg.wd_limit  = 2000;
  for (int c = 0; c < NUM_CORES; c++) op(c, OP_LOAD, ln(c + 400, 1));
  for (int c = 0; c < NUM_CORES; c++) op(c, OP_LOAD, ln(c + 500, 1));
  wait_idle();
  finish_common();
endtask

task automatic t_evb_full();
  start();
  cfg.capacity  = 64;
  cfg.snp_delay = 60;
  for (int s = 0; s < 8; s++) for (int k = 0; k < WAYS; k++) op(k, OP_STORE, ln(600 + s, k + 1));
  wait_idle();
  for (int s = 0; s < 8; s++)
    for (int k = 0; k < 3; k++) op(WAYS + k, OP_LOAD, ln(600 + s, 50 + k));
  wait_idle();
  finish_common();
endtask

task automatic t_wbb_full();
  start();
  cfg.capacity = 64;
  cfg.mem_lat  = 400;
  for (int k = 0; k < 48; k++) op(k, OP_STORE, ln(700 + k, 1));
  wait_idle();
  for (int k = 0; k < 48; k++) op(k, OP_FLUSH, ln(700 + k, 1));
  for (int k = 0; k < 48; k++) op(k + 1, OP_LOAD, ln(700 + k, 1));
  wait_idle();
  finish_common();
endtask

// ============================================================================
// Memory port
// ============================================================================
// Reads wait behind write-backs of their lines while the memory accepts
// nothing. The memory then takes everything at once, stalls again until every
// B response and R beat is due, and releases them together, so the waiting
// reads and plain misses become ready in the same few cycles.
task automatic t_mem_read_burst();
  int    writers;
  int    missers;
  int    stall;
  line_t written  [$];
  line_t missed   [$];
  int    base_writes;
  int    rounds;
  longint bound;
  start();
  cfg.capacity = 64;
  writers      = (NUM_CORES >= 32) ? 8 : NUM_CORES / 4;
  missers      = NUM_CORES - 2 * writers;
  if (missers > 16) missers = 16;
  stall          = 200;
  read_age_worst = 0;

  // dirty lines, two per writer
  for (int w = 0; w < writers; w++)
    for (int k = 0; k < 2; k++) begin
      written.push_back(ln(1100 + 2 * w + k, 3));
      op(w, OP_STORE, written[$]);
    end
  wait_idle();
  base_writes = env.mem.writes;

  // write-backs first, then the reads of those lines and the plain misses
  cfg.mem_bp  = 100;
  foreach (written[i]) op(i / 2, OP_FLUSH, written[i]);
  wait_cycles_aging(60);
  foreach (written[i]) op(writers + i / 2, OP_LOAD, written[i]);
  for (int m = 0; m < missers; m++)
    for (int k = 0; k < 2; k++) begin
      missed.push_back(ln(1150 + 2 * m + k, 3));
      op(2 * writers + m, OP_LOAD, missed[$]);
    end
  wait_cycles_aging(stall);
  if (env.mem.writes != base_writes) env.sb.error("the memory took a write while it was stalled");

  // take every write and queued read, then hold the answers until all are due
  cfg.mem_bp = 0;
  while ((env.mem.writes - base_writes < written.size()) && !wd_fired) wait_cycles_aging(1);
  cfg.mem_bp = 100;
  wait_cycles_aging(cfg.mem_lat + 40);
  cfg.mem_bp = 0;
  wait_reads();
  wait_idle();

  // every read of a written line went to memory, after its write
  foreach (written[i])
    if (!env.mem.ar_time.exists(written[i]))
      env.sb.error($sformatf("read of written line %h was not served from memory", written[i]));
  bound = 2 * stall + 3 * cfg.mem_lat + 4 * (written.size() + missed.size()) + 200;
  $display(
      "mem_read_burst: %0d reads after writes, %0d plain misses, longest read %0d cycles (bound %0d)",
      written.size(), missed.size(), read_age_worst, bound);
  if (read_age_worst > bound)
    env.sb.error($sformatf("a read took %0d cycles, bound %0d", read_age_worst, bound));

  // Each core writes a line back and reads it again, over and over, with the
  // memory stalled at random, so reads keep waiting on writes for thousands
  // of cycles. A fair port serves such a read within two memory latencies
  // plus the transfers of every tracker and write-back line ahead of it, two
  // beats each at 40% acceptance. Reads beyond the tracker count wait for a
  // tracker to free, once per round of TRACKERS reads. The bound is twice
  // that.
  read_age_worst = 0;
  cfg.mem_bp     = 60;
  for (int k = 0; k < 12; k++)
    for (int c = 0; c < NUM_CORES; c++) begin
      line_t line;
      line = ln(1400 + k * NUM_CORES + c, 6);
      op(c, OP_STORE, line);
      op(c, OP_FLUSH, line);
      op(c, OP_LOAD, line);
      op(c, OP_FLUSH, line);
    end
  wait_reads();
  cfg.mem_bp = 0;
  wait_idle();
  rounds = (NUM_CORES * cfg.max_reads + TRACKERS - 1) / TRACKERS;
  bound  = 2 * rounds * (2 * cfg.mem_lat + 5 * (TRACKERS + WBB_LINES));
  $display("mem_read_burst: read after write-back, longest read %0d cycles (bound %0d)",
           read_age_worst, bound);
  if (read_age_worst > bound)
    env.sb.error($sformatf(
                 "a read after its write-back took %0d cycles, bound %0d", read_age_worst, bound));
  finish_common();
endtask

// Several writes of one line in flight behind a slow B response, then a read
// of the line from memory. Each line gets WriteClean, WriteClean and WriteBack
// before the first B returns.
task automatic t_mem_write_order();
  int    lines;
  int    base_writes;
  int    in_flight_max;
  line_t written [$];
  bit    busy;
  start();
  cfg.capacity = 64;
  cfg.mem_lat  = 400;
  lines        = cores_used(8) / 2;
  base_writes  = env.mem.writes;
  for (int k = 0; k < lines; k++) begin
    written.push_back(ln(1200 + k, 4));
    op(k, OP_STORE, written[k]);
    op(k, OP_WCLEAN, written[k]);
    op(k, OP_STORE, written[k]);
    op(k, OP_WCLEAN, written[k]);
    op(k, OP_STORE, written[k]);
    op(k, OP_FLUSH, written[k]);
  end

  // the owners are done once their WriteBack data has left
  in_flight_max = 0;
  do begin
    @(posedge clk);
    if (env.mesh.home_lines - env.mem.landed > in_flight_max)
      in_flight_max = env.mesh.home_lines - env.mem.landed;
    busy = 1'b0;
    for (int k = 0; k < lines; k++) if (!env.cores[k].idle()) busy = 1'b1;
  end while (busy && !wd_fired);
  if (in_flight_max < 2)
    env.sb.error(
        $sformatf("at most %0d write in flight, so no two writes overlapped", in_flight_max));
  for (int k = 0; k < lines; k++) op(lines + k, OP_LOAD, written[k]);
  wait_idle();

  foreach (written[k]) begin
    if (!env.mem.ar_time.exists(written[k]))
      env.sb.error($sformatf("read of %h was not served from memory", written[k]));
    expect_grant(lines + k, written[k], CL_E, "read after the writes");
  end
  $display("mem_write_order: %0d lines, %0d memory writes, at most %0d writes in flight", lines,
           env.mem.writes - base_writes, in_flight_max);
  finish_common();
endtask

// ============================================================================
// Errors
// ============================================================================
task automatic t_malformed();
  line_t        a;
  logic  [47:0] wrong;
  start();
  a = ln(800, 1);
  foreach (env.cores[c]) env.cores[c].lenient = 1'b1;

  env.cores[0].raw_req(5'h1f, 0, 201, {a, 6'b0}, 1'b0, 1'b0);
  wait_cycles(200);
  expect_error_addr({a, 6'b0}, "unknown opcode");
  expect_error_log(`BHN_ERR_BAD_OPCODE, 0, 2'd0, "unknown opcode");

  // the first error is kept and a second one sets overflow
  env.cores[0].raw_req(5'h1e, 0, 205, {a, 6'b0}, 1'b0, 1'b0);
  wait_cycles(50);
  env.cores[1].raw_req(5'h1d, 1, 206, {a, 6'b0}, 1'b0, 1'b0);
  wait_cycles(200);
  begin
    logic [31:0] data;
    apb_read(REG_ERR_INFO, data);
    if (data[1:0] != 2'b11 || data[11:6] != 6'd0)
      env.sb.error($sformatf("two errors: ERR_INFO %h, expected valid, overflow, node 0", data));
  end
  expect_error_log(`BHN_ERR_BAD_OPCODE, 0, 2'd0, "first of two errors");

  wrong = {a, 6'b0};
  wrong[8:6] = wrong[8:6] ^ 3'd1;
  env.cores[1].raw_req(`BHN_OP_READ_SHARED, 1, 202, wrong, 1'b0, 1'b0);
  wait_cycles(200);
  expect_error_log(`BHN_ERR_WRONG_SLICE, 1, 2'd0, "wrong slice");

  if (NUM_CORES < 64) begin
    env.cores[2].raw_req(`BHN_OP_READ_SHARED, NUM_CORES, 203, {a, 6'b0}, 1'b0, 1'b0);
    wait_cycles(200);
    expect_error_log(`BHN_ERR_BAD_SOURCE, NUM_CORES, 2'd0, "source out of range");
  end

  env.cores[3].raw_req(`BHN_OP_READ_SHARED, 3, 204, {ln(801, 1), 6'b0}, 1'b1, 1'b0);
  wait_cycles(400);
  expect_error_log(`BHN_ERR_BAD_CREDIT, 3, 2'd0, "granted without reservation");

  env.mesh.send_rsp(0, mk_rsp(`BHN_RSP_COMP_ACK, 0, 9, `BHN_CS_I, 1'b0, 1'b0, {ln(802, 1), 6'b0}));
  wait_cycles(100);
  expect_error_log(`BHN_ERR_UNEXP_RSP, 0, 2'd1, "CompAck without a request");

  for (int b = 0; b < 2; b++)
    env.mesh.send_dat(0, mk_dat(`BHN_DAT_WRITE_DATA, 0, 77, b[0], `BHN_ST_OK, `BHN_CS_I, '0));
  wait_cycles(100);
  expect_error_log(`BHN_ERR_UNEXP_DAT, 0, 2'd2, "WriteData without a request", 1'b0);

  // the slice keeps working
  foreach (env.cores[c]) begin
    env.cores[c].lenient = 1'b0;
    env.cores[c].pend.delete();
  end
  op(4, OP_STORE, ln(803, 1));
  op(5, OP_LOAD, ln(803, 1));
  wait_idle();
  finish_common(1'b0);
endtask

task automatic t_axi_err();
  line_t        a;
  line_t        b;
  logic  [31:0] data;
  start();
  apb_write(12'h018, 32'h1);
  a = ln(820, 1);
  b = ln(821, 1);
  env.mem.rd_err[a] = 1'b1;
  env.sb.no_check[a] = 1'b1;
  op(0, OP_LOAD, a);
  wait_idle();
  if (env.sb.fills_err != 1) env.sb.error("read error not passed on in CompData status");
  expect_error_log(`BHN_ERR_AXI_READ, 0, 2'd3, "AXI read error", 1'b0);
  op(0, OP_FLUSH, a);

  env.mem.wr_err[b] = 1'b1;
  op(1, OP_STORE, b);
  op(1, OP_FLUSH, b);
  wait_idle();
  wait_cycles(2 * cfg.mem_lat);
  expect_error_log(`BHN_ERR_AXI_WRITE, 0, 2'd3, "AXI write error", 1'b0);
  apb_read(12'h01c, data);
  if (!data[0]) env.sb.error("IRQ_STATUS.error not set by a logged error");
  if (irq !== 1'b1) env.sb.error("irq low with IRQ_STATUS.error and IRQ_ENABLE.error set");
  apb_write(12'h01c, 32'h1);
  apb_expect(12'h01c, 32'h0, 32'h1);
  wait_cycles(2);
  if (irq !== 1'b0) env.sb.error("irq still high after IRQ_STATUS was cleared");
  finish_common(1'b0);
endtask

// ============================================================================
// Error log
// ============================================================================
// Error events of the log tests
typedef enum int {
  EV_REQ,
  EV_RSP,
  EV_DAT,
  EV_AXI
} err_event_e;

typedef struct {
  err_event_e  kind;
  int          core;
  logic [3:0]  code;
  logic [1:0]  chan;
  logic [47:0] addr;
} err_event_t;

int error_tag = 0;

// Raise one event from a core: a reserved REQ opcode, a CompAck that matches
// no request, or a WriteData line whose tag waits for no data
function automatic err_event_t raise_error(err_event_e kind, int core, line_t line);
  err_event_t raised;
  raised.kind = kind;
  raised.core = core;
  case (kind)
    EV_REQ: begin
      raised.code = `BHN_ERR_BAD_OPCODE;
      raised.chan = 2'd0;
      raised.addr = {line, 6'b0};
      env.cores[core].raw_req(5'h1f, core, 240 + error_tag, raised.addr, 1'b0);
      error_tag = (error_tag + 1) % 16;
    end
    EV_RSP: begin
      raised.code = `BHN_ERR_UNEXP_RSP;
      raised.chan = 2'd1;
      raised.addr = {line, 6'b0};
      env.mesh.send_rsp(core,
                        mk_rsp(`BHN_RSP_COMP_ACK, core, 9, `BHN_CS_I, 1'b0, 1'b0, raised.addr));
    end
    default: begin
      raised.code = `BHN_ERR_UNEXP_DAT;
      raised.chan = 2'd2;
      raised.addr = '0;
      for (int b = 0; b < 2; b++)
        env.mesh.send_dat(core,
                          mk_dat(`BHN_DAT_WRITE_DATA, core, 99, b[0], `BHN_ST_OK, `BHN_CS_I, '0));
    end
  endcase
  return raised;
endfunction

function automatic bit err_matches(logic [31:0] info, logic [47:0] addr, err_event_t expected);
  return (info[5:2] == expected.code) && (info[11:6] == 6'(expected.core)) &&
      (info[13:12] == expected.chan) && (addr == expected.addr);
endfunction

task automatic read_error_log(output logic [31:0] info, output logic [47:0] addr);
  logic [31:0] low;
  logic [31:0] high;
  apb_read(REG_ERR_INFO, info);
  apb_read(REG_ERR_ADDR_LOW, low);
  apb_read(REG_ERR_ADDR_HIGH, high);
  addr = {high[15:0], low};
endtask

// The log holds one of the events given, with overflow as expected, and
// IRQ_STATUS[0] is set
task automatic expect_logged(err_event_t events[$], bit overflow, string what);
  logic [31:0] info;
  logic [31:0] data;
  logic [47:0] addr;
  bit          found;
  read_error_log(info, addr);
  found = 1'b0;
  foreach (events[i]) if (err_matches(info, addr, events[i])) found = 1'b1;
  if (!info[0]) env.sb.error($sformatf("%s: error log empty", what));
  else if (!found)
    env.sb.error($sformatf(
                 "%s: log holds code %0d node %0d channel %0d addr %h, none of the %0d events",
                 what,
                 info[5:2],
                 info[11:6],
                 info[13:12],
                 addr,
                 events.size()
                 ));
  if (info[1] != overflow)
    env.sb.error($sformatf("%s: overflow %0d, expected %0d", what, info[1], overflow));
  apb_read(REG_IRQ_STATUS, data);
  if (!data[0]) env.sb.error($sformatf("%s: IRQ_STATUS[0] clear", what));
endtask

// Clear the log and IRQ_STATUS[0], and check that no event that was waiting
// in the slice shows up afterwards
task automatic clear_error_log(string what);
  logic [31:0] data;
  apb_write(REG_ERR_CLEAR, 32'h1);
  apb_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(100);
  apb_read(REG_ERR_INFO, data);
  if (data[1:0] != 2'b00)
    env.sb.error($sformatf("%s: log reads valid %0d overflow %0d after ERR_CLEAR with no new event",
                           what, data[0], data[1]));
  apb_read(REG_IRQ_STATUS, data);
  if (data[0]) env.sb.error($sformatf("%s: IRQ_STATUS[0] set again with no new event", what));
endtask

// A read of a line whose memory read answers SLVERR
function automatic err_event_t axi_read_error(int core, line_t line);
  err_event_t raised;
  raised.kind           = EV_AXI;
  raised.core           = 0;
  raised.code           = `BHN_ERR_AXI_READ;
  raised.chan           = 2'd3;
  raised.addr           = {line, 6'b0};
  env.mem.rd_err[line]  = 1'b1;
  env.sb.no_check[line] = 1'b1;
  op(core, OP_LOAD, line);
  return raised;
endfunction

// Cycles from raising one event to the first ERR_INFO read that shows it
task automatic error_latency(bit axi, line_t line, output int took);
  logic   [31:0] data;
  longint        from;
  from = cycle;
  if (axi) void'(axi_read_error(0, line));
  else void'(raise_error(EV_REQ, 1, line));
  do apb_read(REG_ERR_INFO, data); while (!data[0] && (cycle - from < 2000));
  took = int'(cycle - from);
  if (!data[0]) env.sb.error("calibration event never reached the error log");
  wait_idle();
  clear_error_log("calibration event");
  if (axi) op(0, OP_FLUSH, line);
  wait_idle();
endtask

// Back-to-back events of one unit, with the log clear and with it valid
task automatic t_err_burst();
  err_event_t events     [$];
  err_event_t first;
  line_t      a;
  longint     apart;
  start();
  a = ln(840, 1);

  // two malformed requests in consecutive cycles
  watch(a);
  events.push_back(raise_error(EV_REQ, 0, a));
  events.push_back(raise_error(EV_REQ, 1, a));
  wait_cycles(100);
  watch_on = 1'b0;
  apart    = -1;
  if (watch_req.exists(32 * 0 + 'h1f) && watch_req.exists(32 * 1 + 'h1f))
    apart = watch_req[32*1+'h1f] - watch_req[32*0+'h1f];
  if (apart != 1)
    env.sb.error($sformatf("the two malformed requests entered %0d cycles apart, not 1", apart));
  expect_logged(events[0:0], 1'b1, "two malformed requests");
  clear_error_log("two malformed requests");

  // the same with the log already holding an event
  first = raise_error(EV_REQ, 2, ln(841, 1));
  wait_cycles(100);
  expect_logged('{first}, 1'b0, "single malformed request");
  apb_write(REG_IRQ_STATUS, 32'h1);
  events.delete();
  for (int c = 0; c < 4; c++) events.push_back(raise_error(EV_REQ, c, ln(842, c)));
  wait_cycles(100);
  expect_logged('{first}, 1'b1, "four malformed requests after a logged one");
  clear_error_log("four malformed requests after a logged one");

  // two stray CompAck flits in consecutive cycles
  events.delete();
  events.push_back(raise_error(EV_RSP, 2, ln(843, 1)));
  events.push_back(raise_error(EV_RSP, 3, ln(843, 2)));
  wait_cycles(100);
  expect_logged(events[0:0], 1'b1, "two stray CompAck");
  clear_error_log("two stray CompAck");

  // two stray WriteData lines, four flits back to back
  events.delete();
  events.push_back(raise_error(EV_DAT, 1, a));
  events.push_back(raise_error(EV_DAT, 2, a));
  wait_cycles(100);
  expect_logged(events[0:0], 1'b1, "two stray WriteData lines");
  clear_error_log("two stray WriteData lines");

  // the next event after a clear is logged whole
  events.delete();
  events.push_back(raise_error(EV_RSP, 1, ln(844, 3)));
  wait_cycles(100);
  expect_logged(events, 1'b0, "event after ERR_CLEAR");
  clear_error_log("event after ERR_CLEAR");

  op(4, OP_STORE, ln(845, 1));
  op(5, OP_LOAD, ln(845, 1));
  wait_idle();
  finish_common(1'b0);
endtask

// Events of two units at offsets of zero to six cycles in both orders, so
// that some of them reach the log in one cycle, with the log clear and with
// it valid. Every pair sets overflow and leaves one of its own events logged,
// or, with the log valid, the event logged before it.
task automatic t_err_units();
  err_event_e kinds   [3] [2];
  err_event_t events       [$];
  err_event_t first;
  int         n;
  int         axi_latency;
  int         request_latency;
  start();
  kinds = '{'{EV_REQ, EV_RSP}, '{EV_REQ, EV_DAT}, '{EV_RSP, EV_DAT}};
  n     = 0;
  for (int pair = 0; pair < 3; pair++)
    for (int gap = -6; gap <= 6; gap++)
      for (int held = 0; held < 2; held++) begin
        string what;
        what = $sformatf(
            "%s then %s %0d cycles later, log %s",
            kinds[pair][gap<0].name(),
            kinds[pair][gap>=0].name(),
            (gap < 0) ? -gap : gap,
            held ? "valid" : "clear"
        );
        if (held) begin
          first = raise_error(EV_REQ, 3, ln(850, n));
          wait_cycles(100);
          apb_write(REG_IRQ_STATUS, 32'h1);
        end
        events.delete();
        events.push_back(raise_error(kinds[pair][gap<0], 1, ln(851, n)));
        wait_cycles((gap < 0) ? -gap : gap);
        events.push_back(raise_error(kinds[pair][gap>=0], 2, ln(852, n)));
        wait_cycles(100);
        if (held) expect_logged('{first}, 1'b1, what);
        else expect_logged(events, 1'b1, what);
        clear_error_log(what);
        n++;
      end

  // three units in one step
  events.delete();
  events.push_back(raise_error(EV_REQ, 0, ln(853, 1)));
  events.push_back(raise_error(EV_RSP, 1, ln(853, 2)));
  events.push_back(raise_error(EV_DAT, 2, ln(853, 3)));
  wait_cycles(100);
  expect_logged(events, 1'b1, "three units at once");
  clear_error_log("three units at once");

  // A memory read error and a malformed request. The time each takes to
  // reach the log is measured first, and the request is then sent at
  // offsets around the one that makes the two arrive together.
  error_latency(1'b1, ln(855, 0), axi_latency);
  error_latency(1'b0, ln(855, 1), request_latency);
  env.sb.note($sformatf("AXI read error logged after %0d cycles, malformed request after %0d",
                        axi_latency, request_latency));
  for (int gap = axi_latency - request_latency - 10; gap <= axi_latency - request_latency + 10;
       gap++) begin
    string what;
    line_t line;
    what = $sformatf("AXI read error and a malformed request %0d cycles later", gap);
    line = ln(856, gap + 64);
    events.delete();
    if (gap < 0) begin
      events.push_back(raise_error(EV_REQ, 1, ln(857, gap + 64)));
      wait_cycles(-gap);
      events.push_back(axi_read_error(0, line));
    end else begin
      events.push_back(axi_read_error(0, line));
      wait_cycles(gap);
      events.push_back(raise_error(EV_REQ, 1, ln(857, gap + 64)));
    end
    wait_idle();
    expect_logged(events, 1'b1, what);
    clear_error_log(what);
    op(0, OP_FLUSH, line);
    wait_idle();
  end

  op(4, OP_STORE, ln(854, 1));
  op(5, OP_LOAD, ln(854, 1));
  wait_idle();
  finish_common(1'b0);
endtask

// ============================================================================
// Flush
// ============================================================================
// A flush of an I way needs only its own lookup
localparam int FLUSH_IDLE_LIMIT = 40;

function automatic logic [31:0] flush_word(int set, int way, bit go = 1'b1);
  return {go, 11'b0, 4'(way), 5'b0, 11'(set)};
endfunction

// Poll STATUS until flush_busy drops, or limit cycles have passed
task automatic flush_wait(longint from, int limit, output int took);
  logic [31:0] data;
  do apb_read(REG_STATUS, data); while (data[1] && (cycle - from < longint'(limit)));
  took = data[1] ? -1 : int'(cycle - from);
endtask

// Start a flush of (set, way) and wait for it. took is the number of cycles
// from the write to the STATUS read that saw flush_busy low, or -1 while the
// flush is still busy after limit cycles.
task automatic flush_way(int set, int way, output int took, input int limit = 20000);
  longint from;
  apb_write(REG_FLUSH, flush_word(set, way));
  from = cycle;
  flush_wait(from, limit, took);
endtask

// Every way of a set in turn, each expected to finish within limit cycles
task automatic flush_set(int set, string what, int limit = 20000);
  int took;
  for (int w = 0; w < WAYS; w++) begin
    flush_way(set, w, took, limit);
    if (took < 0)
      env.sb.error($sformatf(
                   "%s: flush of set %0d way %0d busy after %0d cycles", what, set, w, limit));
  end
endtask

// Lines of a set that some core holds in the reference model
function automatic line_q_t held_in_set(int set);
  line_q_t lines;
  foreach (env.sb.valid_mask[line]) if (cfg.set_of(line) == set) lines.push_back(line);
  return lines;
endfunction

function automatic int reg_delta(logic [31:0] later, logic [31:0] earlier);
  return int'(later - earlier);
endfunction

// Flush every way of a set and check what the reference model expects: each
// holder of each line of the set gets one SnpInv and nothing else, dirty data
// reaches memory, CNT_EVICTIONS counts the valid ways, and a later read of
// each line misses and is served from memory. Set and way bits above the
// build widths are set on the writes, because they must be ignored.
task automatic flush_and_check(int set, string what, bit exact = 1'b1);
  line_q_t        lines;
  int             invalidations_wanted [];
  int             dirty;
  int             reader;
  int             high_set;
  int             high_way;
  int             took;
  longint         from;
  logic    [31:0] evictions_before;
  logic    [31:0] evictions_after;
  logic    [31:0] lookups_before;
  logic    [31:0] lookups_after;
  int             writes_before;

  // holders before the flush
  lines                = held_in_set(set);
  invalidations_wanted = new[NUM_CORES];
  dirty                = 0;
  foreach (lines[i])
    foreach (env.cores[c])
      if (env.cores[c].state(lines[i]) != CL_I) begin
        invalidations_wanted[c]++;
        if (env.cores[c].state(lines[i]) == CL_M) dirty++;
      end
  clear_snoops();
  apb_read(REG_CNT_EVICTIONS, evictions_before);
  apb_read(REG_CNT_LOOKUPS, lookups_before);
  writes_before = env.mem.writes;
  high_set      = (SET_W < 11) ? (1 << SET_W) : 0;
  high_way      = ($clog2(WAYS) < 4) ? (1 << $clog2(WAYS)) : 0;

  from     = cycle;
  for (int w = 0; w < WAYS; w++) begin
    flush_way(set + high_set, w + high_way, took);
    if (took < 0) env.sb.error($sformatf("%s: flush of way %0d never finished", what, w));
  end
  wait_idle();

  // holders are invalidated and memory holds the newest data
  foreach (lines[i]) begin
    foreach (env.cores[c]) expect_state(c, lines[i], CL_I, what);
    if (env.mem.read(lines[i]) !== env.sb.gold(lines[i]))
      env.sb.error($sformatf("%s: memory does not hold the newest data of %h", what, lines[i]));
  end
  if (exact) foreach (env.cores[c]) expect_snoops(c, invalidations_wanted[c], 0, 0, what);
  else
    foreach (env.cores[c])
      if ((env.cores[c].snp_seen[0] < invalidations_wanted[c]) || (env.cores[c].snp_seen[1] != 0) ||
          (env.cores[c].snp_seen[2] != 0))
        env.sb.error($sformatf(
                     "%s: core %0d saw %0d SnpInv and %0d forwards for %0d lines",
                     what,
                     c,
                     env.cores[c].snp_seen[0],
                     env.cores[c].snp_seen[1] + env.cores[c].snp_seen[2],
                     invalidations_wanted[c]
                     ));
  if (env.mem.writes - writes_before < dirty)
    env.sb.error($sformatf("%s: %0d memory writes for %0d dirty lines", what,
                           env.mem.writes - writes_before, dirty));
  apb_read(REG_CNT_EVICTIONS, evictions_after);
  apb_read(REG_CNT_LOOKUPS, lookups_after);
  if (reg_delta(evictions_after, evictions_before) != lines.size())
    env.sb.error($sformatf("%s: CNT_EVICTIONS rose by %0d for %0d valid ways", what,
                           reg_delta(evictions_after, evictions_before), lines.size()));
  if (reg_delta(lookups_after, lookups_before) < WAYS)
    env.sb.error($sformatf("%s: CNT_LOOKUPS rose by %0d for %0d flushes", what,
                           reg_delta(lookups_after, lookups_before), WAYS));

  // a later read of each line misses
  foreach (lines[i]) begin
    reader = (i + 1) % NUM_CORES;
    op(reader, OP_LOAD, lines[i]);
    wait_idle();
    expect_grant(reader, lines[i], CL_E, what);
    if (!env.mem.ar_time.exists(lines[i]) || (env.mem.ar_time[lines[i]] < from))
      env.sb.error($sformatf(
                   "%s: read of %h after the flush was not served from memory", what, lines[i]));
    op(reader, OP_FLUSH, lines[i]);
    wait_idle();
  end
  env.sb.note($sformatf("%s: %0d lines flushed, %0d dirty", what, lines.size(), dirty));
endtask

// Flushes of an empty set complete at once, raise IRQ_STATUS[1], and drive
// irq only while IRQ_ENABLE[1] is set
task automatic t_flush_idle();
  logic [31:0] data;
  logic [31:0] lookups_before;
  logic [31:0] lookups_after;
  int          set;
  int          took;
  int          worst;
  start();
  set   = 1500 % SETS;
  worst = 0;
  apb_expect(REG_FLUSH, 32'h0);
  apb_read(REG_CNT_LOOKUPS, lookups_before);
  for (int w = 0; w < WAYS; w++) begin
    flush_way(set, w, took, 2000);
    if (took > worst) worst = took;
    if ((took < 0) || (took > FLUSH_IDLE_LIMIT))
      env.sb.error($sformatf(
                   "flush of I way %0d took %0d cycles, limit %0d", w, took, FLUSH_IDLE_LIMIT));
    apb_read(REG_IRQ_STATUS, data);
    if (!data[1]) env.sb.error($sformatf("IRQ_STATUS[1] clear after the flush of way %0d", w));
    if (irq !== 1'b0) env.sb.error("irq high with IRQ_ENABLE clear");
    apb_write(REG_IRQ_STATUS, 32'h2);
    apb_expect(REG_IRQ_STATUS, 32'h0, 32'h2);
  end
  env.sb.note($sformatf("flushes of I ways done within %0d cycles of the write", worst));
  apb_expect(REG_FLUSH, flush_word(set, WAYS - 1, 1'b0));
  apb_read(REG_CNT_LOOKUPS, lookups_after);
  if (reg_delta(lookups_after, lookups_before) < WAYS)
    env.sb.error($sformatf("CNT_LOOKUPS rose by %0d for %0d flushes",
                           reg_delta(lookups_after, lookups_before), WAYS));
  apb_expect(REG_CNT_EVICTIONS, 32'h0);
  if ((env.sb.snoops != 0) || (env.mem.reads != 0) || (env.mem.writes != 0))
    env.sb.error($sformatf(
                 "flushes of I ways caused %0d snoops, %0d memory reads, %0d writes",
                 env.sb.snoops,
                 env.mem.reads,
                 env.mem.writes
                 ));

  // irq follows IRQ_ENABLE[1]
  apb_write(REG_IRQ_ENABLE, 32'h2);
  flush_way(set, 0, took, 2000);
  wait_cycles(2);
  if (irq !== 1'b1) env.sb.error("irq low after a flush with IRQ_ENABLE[1] set");
  apb_write(REG_IRQ_STATUS, 32'h2);
  wait_cycles(2);
  if (irq !== 1'b0) env.sb.error("irq still high after IRQ_STATUS[1] was cleared");
  apb_write(REG_IRQ_ENABLE, 32'h0);

  // a write with start clear only sets the fields, and a write of the start
  // byte alone flushes the entry they name
  apb_write(REG_FLUSH, flush_word(set, 1, 1'b0));
  wait_cycles(20);
  apb_expect(REG_STATUS, 32'h0, 32'h2);
  apb_expect(REG_IRQ_STATUS, 32'h0, 32'h2);
  apb_expect(REG_FLUSH, flush_word(set, 1, 1'b0));
  apb_read(REG_CNT_LOOKUPS, lookups_before);
  apb_write(REG_FLUSH, 32'h8000_0000, 4'b1000);
  flush_wait(cycle, 2000, took);
  if (took < 0) env.sb.error("flush started by the start byte alone never finished");
  apb_expect(REG_IRQ_STATUS, 32'h2, 32'h2);
  apb_expect(REG_FLUSH, flush_word(set, 1, 1'b0));
  apb_read(REG_CNT_LOOKUPS, lookups_after);
  if (lookups_after == lookups_before)
    env.sb.error("no lookup for the flush started by the start byte alone");
  finish_common();
endtask

// One line in each of the states E, S (three holders) and M, and then a
// full set of mixed states
task automatic t_flush_states();
  int set;
  int n;
  start();
  cfg.capacity = 64;
  n            = cores_used(4);

  // clean E
  set          = 1510 % SETS;
  op(0, OP_LOAD, ln(set, 1));
  op(n - 1, OP_LOAD, ln(set + 1, 1));
  wait_idle();
  flush_and_check(set, "flush of an E line");
  expect_state(n - 1, ln(set + 1, 1), CL_E, "line of the next set");

  // shared by three cores
  for (int c = 1; c < n; c++) op(c, OP_LOAD, ln(set, 2));
  wait_idle();
  flush_and_check(set, "flush of an S line");

  // shared by up to twelve cores, coarse in the pointer format, where cores
  // of a group that hold nothing may be snooped as well
  for (int c = 0; c < cores_used(12); c++) op(c, OP_LOAD, ln(set, 4));
  wait_idle();
  flush_and_check(set, "flush of a widely shared line", 1'b0);

  // dirty at one core
  op(2 % n, OP_STORE, ln(set, 3));
  wait_idle();
  flush_and_check(set, "flush of an M line");

  // every way valid, in E, S and M
  for (int k = 0; k < WAYS; k++) begin
    line_t line;
    line = ln(set, 10 + k);
    case (k % 3)
      0: op(k, OP_LOAD, line);
      1: op(k, OP_STORE, line);
      default: begin
        op(k, OP_LOAD, line);
        op(k + 1, OP_LOAD, line);
      end
    endcase
  end
  wait_idle();
  if (held_in_set(set).size() != WAYS)
    env.sb.error($sformatf("%0d lines held in a set of %0d ways", held_in_set(set).size(), WAYS));
  flush_and_check(set, "flush of a full set");
  finish_common();
endtask

// Flush the ways of a set in turn until one stays busy, which is the way of
// the line whose holder keeps the snoop. Returns that way, or -1.
task automatic flush_find_held(int set, int hold_for, output int way);
  int took;
  way = -1;
  for (int w = 0; (w < WAYS) && (way < 0); w++) begin
    flush_way(set, w, took, hold_for);
    if (took < 0) way = w;
  end
endtask

// flush_busy and FLUSH.start read as busy until the flush is done, a FLUSH
// write meanwhile is ignored, and IRQ_STATUS[1] sets only at the end
task automatic t_flush_busy();
  logic  [31:0] data;
  logic  [31:0] evictions_before;
  logic  [31:0] evictions_after;
  int           set;
  int           other;
  int           way;
  int           took;
  line_t        a;
  line_t        b;
  start();
  cfg.capacity = 64;
  set          = 1520 % SETS;
  other        = (set + 1) % SETS;
  a            = ln(set, 1);
  b            = ln(other, 1);
  op(0, OP_STORE, a);
  op(1, OP_LOAD, b);
  wait_idle();
  clear_snoops();
  apb_read(REG_CNT_EVICTIONS, evictions_before);

  env.cores[0].snp_hold = 1'b1;
  flush_find_held(set, 300, way);
  if (way < 0) begin
    env.sb.error("no flush of the set waited for the held snoop");
    env.cores[0].snp_hold = 1'b0;
  end else begin
    apb_expect(REG_STATUS, 32'h2, 32'h2);
    apb_expect(REG_FLUSH, flush_word(set, way), 32'h800f_07ff);
    apb_read(REG_IRQ_STATUS, data);
    if (data[1]) env.sb.error("IRQ_STATUS[1] set while the flush is busy");

    // writes while busy, to every way of another set and with start clear
    for (int w = 0; w < WAYS; w++) apb_write(REG_FLUSH, flush_word(other, w));
    apb_write(REG_FLUSH, flush_word(other, 0, 1'b0));
    apb_expect(REG_FLUSH, flush_word(set, way), 32'h800f_07ff);
    apb_expect(REG_STATUS, 32'h2, 32'h2);
    env.cores[0].snp_hold = 1'b0;
    flush_wait(cycle, 20000, took);
    if (took < 0) env.sb.error("flush still busy after the snoop was answered");
    apb_read(REG_IRQ_STATUS, data);
    if (!data[1]) env.sb.error("IRQ_STATUS[1] clear after the flush ended");
    apb_expect(REG_FLUSH, flush_word(set, way, 1'b0), 32'h800f_07ff);
  end
  wait_idle();
  apb_read(REG_CNT_EVICTIONS, evictions_after);
  if (reg_delta(evictions_after, evictions_before) != 1)
    env.sb.error($sformatf("CNT_EVICTIONS rose by %0d for one flushed line",
                           reg_delta(evictions_after, evictions_before)));
  expect_state(0, a, CL_I, "holder of the flushed line");
  expect_snoops(0, 1, 0, 0, "holder of the flushed line");
  if (env.mem.read(a) !== env.sb.gold(a)) env.sb.error("flushed dirty line not in memory");
  expect_state(1, b, CL_E, "holder of a line in the set written while busy");
  expect_snoops(1, 0, 0, 0, "holder of a line in the set written while busy");
  finish_common();
endtask

// A request for the line that arrives while its flush waits for a snoop waits
// too and then misses. Random traffic on the set follows while every way is
// flushed in turn.
task automatic t_flush_traffic();
  int     set;
  int     way;
  int     took;
  int     others;
  int     writer;
  longint held_at;
  line_t  a;
  line_t  pool    [$];
  start();
  cfg.capacity = 64;
  set          = 1530 % SETS;
  a            = ln(set, 1);
  others       = (WAYS - 1 < 2) ? WAYS - 1 : 2;
  op(0, OP_STORE, a);
  wait_idle();
  clear_snoops();

  env.cores[0].snp_hold = 1'b1;
  flush_find_held(set, 300, way);
  held_at = cycle;
  if (way < 0) env.sb.error("no flush of the set waited for the held snoop");
  op(1, OP_LOAD, a);
  for (int k = 0; k < others; k++) op(2 + k, (k == 0) ? OP_STORE : OP_LOAD, ln(set, 2 + k));
  wait_cycles(3);
  writer = 2 + others;
  op(writer, OP_STORE, a);
  wait_cycles(300);
  if (env.cores[1].last_grant.exists(a) || env.cores[writer].last_grant.exists(a))
    env.sb.error("request for the line served during its flush");
  env.cores[0].snp_hold = 1'b0;
  flush_wait(held_at, 20000, took);
  if (took < 0) env.sb.error("flush still busy after the snoop was answered");
  wait_idle();
  expect_grant(1, a, CL_E, "read that waited behind the flush");
  if (!env.mem.ar_time.exists(a) || (env.mem.ar_time[a] < held_at))
    env.sb.error("read that waited behind the flush was not served from memory");
  expect_snoops(0, 1, 0, 0, "holder of the flushed line");
  expect_state(0, a, CL_I, "holder of the flushed line");
  expect_state(writer, a, CL_M, "store that waited behind the flush");
  expect_state(1, a, CL_I, "reader after the later store");
  if (env.cores[writer].last_fill_time <= env.cores[1].last_fill_time)
    env.sb.error("the store that waited behind the flush was served before the earlier read");

  // flush the set three times over under random traffic
  backpressure(10);
  cfg.snp_delay = 6;
  cfg.ack_delay = 4;
  for (int k = 0; k < WAYS + 2; k++) pool.push_back(ln(set, 20 + k));
  random_ops(cores_used(8), 25, pool, 30, 10, 5);
  for (int pass = 0; pass < 3; pass++) flush_set(set, $sformatf("flush pass %0d", pass));
  wait_idle();
  backpressure(0);
  finish_common();
endtask

// A holder drops its line with WriteBack or Evict while every way of the set
// is flushed, at offsets that put the drop before, during and after the
// flush of the line's way
task automatic t_flush_race();
  int    set;
  line_t a;
  start();
  cfg.capacity = 64;
  set          = 1570 % SETS;
  for (int delay = 0; delay < 6 * WAYS + 12; delay += 2) begin
    a = ln(set, 100 + delay);
    op(0, ((delay / 2) % 2 == 0) ? OP_STORE : OP_LOAD, a);
    wait_idle();
    fork
      flush_set(set, $sformatf("flush with the holder dropping its line after %0d cycles", delay));
      begin
        wait_cycles(delay);
        op(0, OP_FLUSH, a);
      end
    join
    wait_idle();
    expect_state(0, a, CL_I, "holder that dropped its line during a flush");
    if (env.mem.read(a) !== env.sb.gold(a))
      env.sb.error($sformatf("memory does not hold the newest data of %h", a));
  end
  env.sb.note($sformatf("%0d WriteBacks answered without data", env.sb.wb_nodata));
  finish_common();
endtask

// Flushes while every eviction-buffer entry waits for slow snoop responses
task automatic t_flush_evb_full();
  start();
  cfg.capacity = 64;
  for (int s = 0; s < 8; s++)
    for (int k = 0; k < WAYS; k++) op(k, OP_STORE, ln(1580 + s, 16 * s + k + 1));
  wait_idle();
  cfg.snp_delay = 60;
  for (int s = 0; s < 8; s++)
    for (int k = 0; k < 3; k++) op(WAYS + k, OP_LOAD, ln(1580 + s, 16 * s + 200 + k));
  wait_cycles(30);
  for (int s = 0; s < 2; s++) flush_set(1580 + s, "flush while the eviction buffer is full");
  wait_idle();
  finish_common();
endtask

// A flush of a way whose line still waits for CompAck waits for it, and the
// requester keeps its copy until the back-invalidation
task automatic t_flush_locked();
  int    set;
  int    way;
  int    took;
  line_t a;
  line_t b;
  start();
  cfg.capacity          = 64;
  set                   = 1540 % SETS;
  a                     = ln(set, 1);
  env.cores[0].ack_hold = 1'b1;
  op(0, OP_STORE, a);
  wait_cycles(cfg.mem_lat + 200);
  expect_state(0, a, CL_M, "writer before the flush");

  way = -1;
  for (int w = 0; w < WAYS; w++) begin
    flush_way(set, w, took, 400);
    if (took >= 0) continue;
    if (way >= 0) env.sb.error($sformatf("flushes of ways %0d and %0d both waited", way, w));
    way = w;
    expect_state(0, a, CL_M, "writer while its CompAck is held");
    expect_snoops(0, 0, 0, 0, "writer while its CompAck is held");
    env.cores[0].ack_hold = 1'b0;
    flush_wait(cycle, 20000, took);
    if (took < 0) env.sb.error("flush still busy after the CompAck");
    else env.sb.note($sformatf("flush of way %0d ended %0d cycles after the CompAck", w, took));
  end
  env.cores[0].ack_hold = 1'b0;
  if (way < 0) env.sb.error("no flush waited for the held CompAck");
  wait_idle();
  expect_state(0, a, CL_I, "writer after the flush");
  expect_snoops(0, 1, 0, 0, "writer after the flush");
  if (env.mem.read(a) !== env.sb.gold(a)) env.sb.error("stored data did not reach memory");
  op(1, OP_LOAD, a);
  wait_idle();
  expect_grant(1, a, CL_E, "read after the flush");

  // the same while a read of another line of the set waits for memory
  b          = ln(set, 2);
  cfg.mem_bp = 100;
  op(2, OP_LOAD, b);
  wait_cycles(100);
  clear_snoops();
  way = -1;
  for (int w = 0; w < WAYS; w++) begin
    flush_way(set, w, took, 400);
    if (took >= 0) continue;
    if (way >= 0) env.sb.error($sformatf("flushes of ways %0d and %0d both waited", way, w));
    way = w;
    if (env.cores[2].last_grant.exists(b)) env.sb.error("read granted while memory was stalled");
    expect_snoops(2, 0, 0, 0, "reader while its memory read waits");
    cfg.mem_bp = 0;
    flush_wait(cycle, 20000, took);
    if (took < 0) env.sb.error("flush still busy after the read ended");
  end
  cfg.mem_bp = 0;
  if (way < 0) env.sb.error("no flush waited for the read in progress");
  wait_idle();
  expect_grant(2, b, CL_E, "read during the flush");
  expect_state(2, b, CL_I, "reader after the flush");
  expect_state(1, a, CL_I, "holder of the other line after the flush");
  op(3, OP_STORE, b);
  wait_idle();
  expect_state(3, b, CL_M, "writer after the flush");
  finish_common();
endtask

// Speculative holders of a flushed line are aborted with cause CAPACITY
task automatic t_flush_capacity();
  int    set;
  line_t read_line;
  line_t write_line;
  start();
  cfg.capacity = 64;
  set          = 1550 % SETS;
  read_line    = ln(set, 1);
  write_line   = ln(set, 2);
  tx_begin(0, 32'h100);
  tx_load(0, read_line);
  tx_begin(1, 32'h200);
  tx_store(1, write_line);
  tx_wait(0);
  tx_wait(1);
  flush_set(set, "flush of speculative lines");
  tx_commit(0);
  tx_commit(1);
  tx_wait(0);
  tx_wait(1);
  wait_idle();
  expect_tx_aborted(0, `BHN_CAUSE_CAPACITY, "speculative reader of a flushed line");
  expect_tx_aborted(1, `BHN_CAUSE_CAPACITY, "speculative writer of a flushed line");
  expect_state(0, read_line, CL_I, "speculative reader of a flushed line");
  expect_state(1, write_line, CL_I, "speculative writer of a flushed line");
  tx_finish();
endtask

// ============================================================================
// Random traffic
// ============================================================================
task automatic random_traffic(int cores, int ops, int lines);
  line_t pool[$];
  for (int k = 0; k < lines; k++) pool.push_back(ln(900 + (k % 3) * (SETS > 4 ? 1 : 0), k + 1));
  random_ops(cores, ops, pool, 30, 12, 5);
endtask

task automatic t_random();
  start();
  backpressure(25);
  cfg.capacity    = 3;
  cfg.snp_delay   = 8;
  cfg.ack_delay   = 3;
  cfg.crd_ret_pct = 20;
  cfg.mem_jitter  = 40;
  random_traffic(cores_used(24), 40, 10);
  wait_idle();
  finish_common();
endtask

// Random traffic that also overflows one set, so back-invalidations meet requests
task automatic t_random_evict();
  line_t pool[$];
  start();
  backpressure(20);
  cfg.capacity    = 6;
  cfg.snp_delay   = 10;
  cfg.ack_delay   = 2;
  cfg.crd_ret_pct = 10;
  cfg.mem_jitter  = 30;
  for (int k = 0; k < WAYS + 4; k++) pool.push_back(ln(930, k + 1));
  for (int k = 0; k < 4; k++) pool.push_back(ln(931, k + 1));
  random_ops(cores_used(16), 40, pool, 30, 10, 5);
  wait_idle();
  finish_common();
endtask

// Short mesh and memory latency, so requests overlap in the pipeline
task automatic t_random_fast();
  start();
  cfg.mesh_lat    = 1;
  cfg.mem_lat     = 16;
  cfg.capacity    = 3;
  cfg.snp_delay   = 2;
  cfg.crd_ret_pct = 20;
  random_traffic(cores_used(32), 40, 6);
  wait_idle();
  finish_common();
endtask

// One-line caches, so almost every access is a miss with an Evict or WriteBack
task automatic t_random_tiny();
  line_t pool[$];
  start();
  backpressure(10);
  cfg.capacity  = 1;
  cfg.max_reads = 1;
  cfg.snp_delay = 4;
  for (int k = 0; k < WAYS + 6; k++) pool.push_back(ln(940 + (k % 2), k + 1));
  random_ops(NUM_CORES, 25, pool, 35, 15, 5);
  wait_idle();
  finish_common();
endtask

// Malformed requests and stray responses mixed into random traffic
task automatic t_random_errors();
  line_t        pool[$];
  logic  [31:0] data;
  start();
  backpressure(15);
  cfg.capacity = 3;
  for (int k = 0; k < 8; k++) pool.push_back(ln(950, k + 1));
  random_ops(cores_used(16), 30, pool, 30, 10, 5);
  for (int n = 0; n < 20; n++) begin
    int c;
    c = env.rng.range(cores_used(16));
    wait_cycles(40 + env.rng.range(80));
    case (n % 3)
      0: env.cores[c].raw_req(5'h1f, c, 240 + (n % 16), {pool[n%8], 6'b0}, 1'b0, 1'b0);
      1:
        env.mesh.send_rsp(c, mk_rsp(`BHN_RSP_COMP_ACK, c, 9, `BHN_CS_I, 1'b0, 1'b0,
                                    {ln(951, n), 6'b0}));
      default:
        env.cores[c].raw_req(`BHN_OP_ATOM_SWAP, c, 240 + (n % 16), {pool[n%8], 6'b000100}, 1'b0,
                             1'b0);
    endcase
  end
  wait_idle();
  drain_and_check();

  // log valid with overflow
  apb_read(REG_ERR_INFO, data);
  if (!data[0] || !data[1])
    env.sb.error($sformatf("ERR_INFO %h after 20 errors: expected valid and overflow", data));
  apb_write(REG_ERR_CLEAR, 32'h1);
  check_error_log_clear();
endtask

task automatic t_random_init();
  start();
  cfg.capacity = 4;
  random_traffic(cores_used(8), 30, 8);
  wait_idle();
  finish_common();
endtask

task automatic t_reset_mid();
  start();
  backpressure(10);
  cfg.capacity = 3;
  random_traffic(cores_used(16), 200, 12);
  wait_cycles(1500);
  do_reset();
  op(0, OP_LOAD, ln(950, 1));
  wait_init();
  random_traffic(cores_used(16), 20, 12);
  wait_idle();
  env.sb.clear_counts();
  finish_common(1'b0);
endtask

// ============================================================================
// Fill rate
// ============================================================================
// The target holds at two reads per core. Other counts (FILL_READS) are only
// measured.
task automatic t_fill_rate(bit with_target);
  int            reads;
  int            per_core;
  int            total;
  longint        window_start;
  longint        window_end;
  int            fills_start;
  int            fills_end;
  logic   [31:0] lookups_start;
  logic   [31:0] lookups_end;
  real           rate;
  real           lookups;
  real           target;
  string         build_name;
  start();
  reads = 2;
  void'($value$plusargs("FILL_READS=%d", reads));
  if (with_target && (reads != 2))
    env.sb.error($sformatf("the fill target is set for two reads per core, not %0d", reads));
  cfg.max_reads = reads;
  cfg.capacity  = (reads > 2) ? reads : 2;
  per_core      = (BUILD == 0) ? 40 : 80;
  target        = (BUILD == 0) ? 0.45 : 0.17;
  build_name    = (BUILD == 0) ? "large" : (BUILD == 1) ? "small" : "proof";
  total         = per_core * NUM_CORES;
  for (int k = 0; k < per_core; k++)
    for (int c = 0; c < NUM_CORES; c++) begin
      int i;
      i = k * NUM_CORES + c;
      op(c, OP_LOAD, ln(i % SETS, 1000 + i / SETS));
    end

  // window from a fifth to four fifths of the fills
  while (env.sb.fills < total / 5 && !wd_fired) @(posedge clk);
  apb_read(REG_CNT_LOOKUPS, lookups_start);
  window_start = cycle;
  fills_start  = env.sb.fills;
  while (env.sb.fills < total * 4 / 5 && !wd_fired) @(posedge clk);
  apb_read(REG_CNT_LOOKUPS, lookups_end);
  window_end = cycle;
  fills_end  = env.sb.fills;
  rate       = real'(fills_end - fills_start) / real'(window_end - window_start);
  lookups    = real'(lookups_end - lookups_start) / real'(window_end - window_start);

  $display("fill_rate build %s reads %0d: %0.4f fills/cycle", build_name, reads, rate);
  $display("fill_rate lookups/cycle %0.3f, window %0d cycles, target %0.2f%s", lookups,
           window_end - window_start, target, with_target ? "" : " (measured only)");
  $display("fill_rate mean read latency %0.1f cycles, %0d RetryAck in %0d fills",
           real'(env.sb.fill_latency) / real'(env.sb.fills), env.sb.retries, env.sb.fills);
  if (env.sb.mem_fills > 0)
    $display(
        "fill_rate mean issue to AR %0.1f cycles, last R beat to fill %0.1f cycles",
        real'(env.sb.to_ar_latency) / real'(env.sb.mem_fills),
        real'(env.sb.from_r_latency) / real'(env.sb.mem_fills)
    );
  if (window_end - window_start < 2000)
    env.sb.error(
        $sformatf("fill window spans %0d cycles, fewer than 2,000", window_end - window_start));
  if (with_target && (rate < target))
    env.sb.error($sformatf("fill rate %0.3f below %0.2f", rate, target));
  wait_idle();
  finish_common();
endtask

// Every core writes back its dirty lines at once to measure write-back
// throughput. The rate is reported between a quarter and three quarters of the
// writes landed, and only data errors fail the test.
task automatic t_writeback_rate();
  int     per_core;
  int     total;
  int     base;
  longint started;
  longint ended;
  longint quarter;
  longint three_quarters;
  line_t  lines    [$];
  start();
  per_core     = (BUILD == 0) ? 4 : 8;
  total        = per_core * NUM_CORES;
  cfg.capacity = per_core + 1;
  for (int k = 0; k < per_core; k++)
    for (int c = 0; c < NUM_CORES; c++) begin
      int i;
      i = k * NUM_CORES + c;
      lines.push_back(ln(i % SETS, 2000 + i / SETS));
      op(c, OP_STORE, lines[$]);
    end
  wait_idle();

  // all write-backs at once
  base           = env.mem.landed;
  started        = cycle;
  quarter        = -1;
  three_quarters = -1;
  foreach (lines[i]) op(i % NUM_CORES, OP_FLUSH, lines[i]);
  while ((env.mem.landed - base < total) && !wd_fired && (env.sb.errors == 0)) begin
    @(posedge clk);
    if ((quarter < 0) && (env.mem.landed - base >= total / 4)) quarter = cycle;
    if ((three_quarters < 0) && (env.mem.landed - base >= total * 3 / 4)) three_quarters = cycle;
  end
  ended = cycle;
  if ((quarter >= 0) && (three_quarters > quarter))
    $display(
        "WRITEBACK_RATE build %0d write-backs/cycle %0.3f (middle half), %0.3f (all %0d from %0d cycles), memory latency %0d",
        BUILD,
        real'(total / 2) / real'(three_quarters - quarter),
        real'(total) / real'(ended - started),
        total,
        ended - started,
        cfg.mem_lat
    );
  wait_idle();
  if (env.sb.wb_nodata != 0)
    env.sb.error($sformatf("%0d WriteBacks answered without data", env.sb.wb_nodata));

  // every written line reads back from memory through another core
  foreach (lines[i]) op((i + 1) % NUM_CORES, OP_LOAD, lines[i]);
  wait_idle();
  finish_common();
endtask

// ============================================================================
// Dispatcher
// ============================================================================
task automatic run_test(string name);
  // Each file's tests run in a process of their own, which Verilator compiles
  // as a separate function, so the groups compile side by side.
  fork
  case (name)
    "smoke":              t_smoke();
    "regs":               t_regs();
    "reset_first_cycle":  t_reset_first_cycle();
    "read_grant":         t_read_grant();
    "owned_read":         t_owned_read();
    "ru_sharers":         t_ru_sharers();
    "upgrade":            t_upgrade();
    "writeback":          t_writeback();
    "writeclean":         t_writeclean();
    "evict":              t_evict();
    "wb_race":            t_wb_race();
    "dir_evict":          t_dir_evict();
    "raw_wot":            t_raw_wot();
    "park_wake":          t_park_wake();
    "park_order":         t_park_order();
    "dirty_fwd_park":     t_dirty_fwd_park();
    "set_conflict":       t_set_conflict();
    "locked_ways":        t_locked_ways();
    "early_read_drop":    t_early_read_drop();
    "owner_reread":       t_owner_reread();
    "evb_after_alloc":    t_evb_after_alloc();
    "wb_parked":          t_wb_parked();
    "upgrade_stale":      t_upgrade_stale();
    "upgrade_coarse":     t_upgrade_coarse();
    "compack_overtake":   t_compack_overtake();
    "wb_after_fwd":       t_wb_after_fwd();
    "ack_race":           t_ack_race();
    "evict_fwd_race":     t_evict_fwd_race();
    "retry":              t_retry();
    "fairness":           t_fairness();
    "snoop_fair":         t_snoop_fair();
    "ack_full":           t_ack_full();
    "evb_full":           t_evb_full();
    "wbb_full":           t_wbb_full();
    "malformed":          t_malformed();
    "axi_err":            t_axi_err();
    "err_burst":          t_err_burst();
    "err_units":          t_err_units();
    "flush_idle":         t_flush_idle();
    "flush_states":       t_flush_states();
    "flush_busy":         t_flush_busy();
    "flush_traffic":      t_flush_traffic();
    "flush_locked":       t_flush_locked();
    "flush_race":         t_flush_race();
    "flush_evb_full":     t_flush_evb_full();
    "flush_capacity":     t_flush_capacity();
    "mem_read_burst":     t_mem_read_burst();
    "mem_write_order":    t_mem_write_order();
    "random":             t_random();
    "random_tiny":        t_random_tiny();
    "random_errors":      t_random_errors();
    "random_init":        t_random_init();
    "random_evict":       t_random_evict();
    "random_other_slice": t_random();
    "random_fast":        t_random_fast();
    "reset_mid":          t_reset_mid();
    "fill_rate":          t_fill_rate(1'b1);
    "fill_rate_1":        t_fill_rate(1'b0);
    "fill_rate_4":        t_fill_rate(1'b0);
    "writeback_rate":     t_writeback_rate();
    default:              run_test_ecc(name);
  endcase
  join
endtask
