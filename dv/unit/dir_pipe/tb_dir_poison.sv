// ============================================================================
// tb_dir_poison.sv : poisoned directory ways, directed lookups
// ============================================================================
`include "bhn_defs.vh"

module tb_dir_poison #(
    parameter NUM_CORES   = 4,
    parameter SETS        = 2,
    parameter WAYS        = 2,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 4,
    parameter EVB_ENTRIES = 2,
    parameter ACK_ENTRIES = 2,
    parameter EVQ_ENTRIES = 2,
    parameter DIR_BANKS   = 1
);

  `include "dir_pipe_dut.svh"
  `include "bhn_dir_entry.vh"

  // The rows are preloaded by name, so the bench keeps to two flop rows
  initial begin
    if ((SETS / DIR_BANKS != 2) || (DIR_BANKS != 1)) $fatal(1, "tb_dir_poison needs two rows");
  end

  int errors = 0;

  task automatic fail_check(string what);
    errors++;
    $error("%s", what);
  endtask

  // ==========================================================================
  // Rows and entries
  // ==========================================================================
  function automatic bit [SLOT_W-1:0] poison_slot();
    return SLOT_W'(DS_POISON);
  endfunction

  function automatic bit [SLOT_W-1:0] owner_slot(int core, bit [TAG_W-1:0] tag);
    bit [SLOT_W-1:0] s = '0;
    s[ENTRY_STATE+:ENTRY_STATE_W] = DS_E;
    s[ENTRY_TAG+:TAG_W]           = tag;
    if (SHARER_FMT == 0) begin
      s[F0_SHARERS+:ENTRY_CORE_W] = ENTRY_CORE_W'(core);
      s[F0_PVALID]                = 1'b1;
    end else begin
      s[F1_VECTOR+core] = 1'b1;
    end
    return s;
  endfunction

  function automatic bit [ROW_BITS-1:0] read_row(int set);
    return (set == 0) ? dut.g_bank[0].u_ram.g_flop.g_row[0].g_real.data_reg
        : dut.g_bank[0].u_ram.g_flop.g_row[1].g_real.data_reg;
  endfunction

  task automatic load_row(int set, bit [SLOT_W-1:0] way0, bit [SLOT_W-1:0] way1);
    if (set == 0) dut.g_bank[0].u_ram.g_flop.g_row[0].g_real.data_reg = {way1, way0};
    else dut.g_bank[0].u_ram.g_flop.g_row[1].g_real.data_reg = {way1, way0};
  endtask

  function automatic bit [SLOT_W-1:0] slot_of(int set, int way);
    bit [ROW_BITS-1:0] row = read_row(set);
    return row[way*SLOT_W+:SLOT_W];
  endfunction

  function automatic bit [47:0] line_addr(int set, bit [TAG_W-1:0] tag);
    bit [47:0] a = '0;
    a[9+:SET_W]       = SET_W'(set);
    a[9+SET_W+:TAG_W] = tag;
    return a;
  endfunction

  // ==========================================================================
  // Lookups
  // ==========================================================================
  typedef struct {
    bit [1:0]           status;
    bit                 fail;
    bit                 replay;
    bit                 snp_valid;
    bit [2:0]           snp_op;
    bit [NUM_CORES-1:0] snp_tgt;
    bit                 need_ack;
    bit                 lock;
    bit                 wb_accept;
    bit                 data_mem;
    bit [WAY_W-1:0]     way;
    bit [1:0]           grant;
    bit                 wrote;
    bit                 insert;
    bit                 abort;
  } result_t;

  int write_count = 0;
  int insert_count = 0;

  always @(posedge clk) begin
    if (rst_n && bank_write[0] && !init_active) write_count++;
    if (rst_n && evb_ins_valid) insert_count++;
  end

  task automatic lookup(int request_class, int src, bit [47:0] addr, output result_t r);
    iss_valid <= 1'b1;
    iss_id    <= '0;
    iss_class <= `BHN_RC_W'(request_class);
    iss_src   <= CORE_W'(src);
    iss_addr  <= addr;
    do @(posedge clk); while (!iss_ready);
    iss_valid <= 1'b0;
    do begin
      @(posedge clk);
      #1;
    end while (!d3_valid);
    r.status    = d3_status;
    r.fail      = d3_fail;
    r.replay    = d3_replay;
    r.snp_valid = d3_snp_valid;
    r.snp_op    = d3_snp_op;
    r.snp_tgt   = d3_snp_tgt;
    r.need_ack  = d3_need_ack;
    r.lock      = d3_lock;
    r.wb_accept = d3_wb_accept;
    r.data_mem  = d3_data_mem;
    r.way       = d3_way;
    r.grant     = d3_grant;
    r.wrote     = bank_write[0];
    r.insert    = evb_ins_valid;
    r.abort     = abr_valid;
    @(posedge clk);
    #1;
  endtask

  // A miss beside a poisoned way changes nothing and answers as given
  task automatic expect_untouched(string name, result_t r);
    if (r.fail || r.replay) fail_check({name, ": failed or replayed"});
    if (r.snp_valid) fail_check({name, ": snooped"});
    if (r.need_ack || r.lock) fail_check({name, ": waits for CompAck or locks a way"});
    if (r.data_mem) fail_check({name, ": reads memory"});
    if (r.wrote || r.insert || r.abort) fail_check({name, ": changed the directory"});
  endtask

  task automatic expect_error(string name, result_t r);
    expect_untouched(name, r);
    if (r.status != `BHN_ST_ERR) fail_check($sformatf("%s: status %0d, not ERR", name, r.status));
    if (r.wb_accept) fail_check({name, ": write-back accepted"});
  endtask

  task automatic expect_accept(string name, result_t r);
    expect_untouched(name, r);
    if (r.status != `BHN_ST_OK) fail_check($sformatf("%s: status %0d, not OK", name, r.status));
    if (!r.wb_accept) fail_check({name, ": data not accepted for memory"});
  endtask

  task automatic expect_poisoned(string name, int set);
    if (slot_of(set, 0) != poison_slot()) fail_check({name, ": poisoned way changed"});
  endtask

  // ==========================================================================
  // Maintenance lookups
  // ==========================================================================
  task automatic flush(int set, int way, output bit retry, output bit evict, output bit wrote);
    fl_valid <= 1'b1;
    fl_set   <= SET_W'(set);
    fl_way   <= WAY_W'(way);
    do @(posedge clk); while (!fl_ready);
    fl_valid <= 1'b0;
    do begin
      @(posedge clk);
      #1;
    end while (!fl_done_valid);
    retry = fl_done_retry;
    evict = fl_done_evict;
    wrote = bank_write[0];
    @(posedge clk);
    #1;
  endtask

  task automatic scrub(int set);
    scr_valid  <= 1'b1;
    scr_urgent <= 1'b1;
    scr_set    <= SET_W'(set);
    do @(posedge clk); while (!scr_ready);
    scr_valid <= 1'b0;
    repeat (5) @(posedge clk);
  endtask

  task automatic evict_line(int src, bit [47:0] addr, output bit [`BHN_RSP_W-1:0] flit);
    evq_in_valid <= 1'b1;
    evq_in_src   <= CORE_W'(src);
    evq_in_tag   <= 8'h5a;
    evq_in_addr  <= addr;
    do @(posedge clk); while (!evq_in_ready);
    evq_in_valid <= 1'b0;
    do begin
      @(posedge clk);
      #1;
    end while (!rsp_evq_valid);
    flit = rsp_evq_flit;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  localparam bit [TAG_W-1:0] TAG_HELD = TAG_W'(48'h2d5);
  localparam bit [TAG_W-1:0] TAG_LOST = TAG_W'(48'h1c3);

  result_t r;
  bit retry, evict, wrote;
  bit [`BHN_RSP_W-1:0] flit;
  int writes_before;

  initial begin
    rst_n          = 1'b0;
    init_active    = 1'b1;
    init_row       = 16'd0;
    evq_in_valid   = 1'b0;
    evq_in_src     = '0;
    evq_in_tag     = '0;
    evq_in_addr    = '0;
    rsp_evq_ready  = 1'b1;
    iss_valid      = 1'b0;
    iss_id         = '0;
    iss_class      = '0;
    iss_src        = '0;
    iss_addr       = '0;
    lock_valid     = '0;
    lock_set       = '0;
    lock_way       = '0;
    alock_valid    = '0;
    alock_set      = '0;
    alock_way      = '0;
    evb_free_count = EVB_CNT_W'(EVB_ENTRIES);
    live_map       = '0;
    dead_map       = '0;
    start_ts       = '0;
    older_wins     = 1'b0;
    scr_valid      = 1'b0;
    scr_urgent     = 1'b0;
    scr_set        = '0;
    fl_valid       = 1'b0;
    fl_set         = '0;
    fl_way         = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int row = 0; row < SETS; row++) begin
      @(posedge clk);
      init_row <= 16'(row);
    end
    @(posedge clk);
    init_active <= 1'b0;
    repeat (2) @(posedge clk);

    // Set 0 holds a poisoned way and core 1's E line, set 1 a poisoned way
    // beside a free one.
    load_row(0, poison_slot(), owner_slot(1, TAG_HELD));
    load_row(1, poison_slot(), '0);

    // ------------------------------------------------------------------------
    // Misses beside the poisoned way
    // ------------------------------------------------------------------------
    lookup(`BHN_RC_READ_SHARED, 2, line_addr(0, TAG_LOST), r);
    expect_error("ReadShared miss", r);
    lookup(`BHN_RC_READ_UNIQUE, 2, line_addr(0, TAG_LOST), r);
    expect_error("ReadUnique miss", r);
    lookup(`BHN_RC_UPGRADE, 2, line_addr(0, TAG_LOST), r);
    expect_error("Upgrade miss", r);
    lookup(`BHN_RC_ATOMIC, 2, line_addr(0, TAG_LOST), r);
    expect_error("atomic miss", r);
    lookup(`BHN_RC_DMA_READ, 0, line_addr(0, TAG_LOST), r);
    expect_error("DMA read miss", r);
    lookup(`BHN_RC_DMA_WRITE, 0, line_addr(0, TAG_LOST), r);
    expect_error("DMA write miss", r);

    live_map[2*4+:4] = 4'b0001;
    lookup(`BHN_RC_TX_READ_SH, 2, line_addr(0, TAG_LOST), r);
    expect_error("TxReadShared miss", r);
    lookup(`BHN_RC_TX_READ_UN, 2, line_addr(0, TAG_LOST), r);
    expect_error("TxReadUnique miss", r);
    live_map = '0;

    lookup(`BHN_RC_WRITE_BACK, 2, line_addr(0, TAG_LOST), r);
    expect_accept("WriteBack miss", r);
    lookup(`BHN_RC_WRITE_CLEAN, 2, line_addr(0, TAG_LOST), r);
    expect_accept("WriteClean miss", r);

    // A free way beside the poisoned one is not allocated either
    lookup(`BHN_RC_READ_SHARED, 0, line_addr(1, TAG_LOST), r);
    expect_error("ReadShared miss beside a free way", r);

    writes_before = write_count;
    evict_line(3, line_addr(0, TAG_LOST), flit);
    if (flit[`BHN_RSP_OP] != `BHN_RSP_COMP || flit[`BHN_RSP_STATUS] != `BHN_ST_OK)
      fail_check("Evict miss not answered Comp OK");
    if (write_count != writes_before) fail_check("Evict miss wrote the directory");
    expect_poisoned("after the misses", 0);
    expect_poisoned("after the misses", 1);
    if (slot_of(1, 1) != '0) fail_check("free way beside the poisoned one was written");

    // ------------------------------------------------------------------------
    // A hit on the other way is served, and the poisoned way is kept
    // ------------------------------------------------------------------------
    lookup(`BHN_RC_READ_SHARED, 2, line_addr(0, TAG_HELD), r);
    if (r.status != `BHN_ST_OK || r.fail || r.replay) fail_check("hit beside a poisoned way failed");
    if (!r.snp_valid || r.snp_op != `BHN_SNP_FWD_SHARED || r.snp_tgt != NUM_CORES'(1 << 1))
      fail_check("hit beside a poisoned way did not forward from its owner");
    if (!r.wrote || r.way != WAY_W'(1)) fail_check("hit beside a poisoned way not written");
    expect_poisoned("after a hit in its set", 0);

    scrub(0);
    expect_poisoned("after a scrub visit", 0);

    // ------------------------------------------------------------------------
    // Flush of the poisoned way writes I, even while the way is locked
    // ------------------------------------------------------------------------
    writes_before = write_count;
    lock_valid    = 1;
    lock_set      = '0;
    lock_way      = '0;
    flush(0, 0, retry, evict, wrote);
    lock_valid = '0;
    if (retry || evict) fail_check("flush of a poisoned way retried or evicted");
    if (!wrote) fail_check("flush of a poisoned way wrote nothing");
    if (slot_of(0, 0) != '0) fail_check("flushed poisoned way not I");
    if (slot_of(0, 1)[ENTRY_STATE+:ENTRY_STATE_W] == DS_I) fail_check("flush changed the other way");

    flush(1, 0, retry, evict, wrote);
    if (retry || evict || !wrote) fail_check("flush of a poisoned way did not complete at once");
    if (read_row(1) != '0) fail_check("set 1 not empty after its flush");
    if (insert_count != 0) fail_check("a lookup inserted into the eviction buffer");

    // ------------------------------------------------------------------------
    // After the flush the set allocates again
    // ------------------------------------------------------------------------
    lookup(`BHN_RC_READ_SHARED, 0, line_addr(1, TAG_LOST), r);
    if (r.status != `BHN_ST_OK || r.fail || r.replay || !r.data_mem || r.grant != `BHN_CS_E)
      fail_check("read miss after the flush not served from memory");
    if (!r.wrote || r.way != WAY_W'(0)) fail_check("read miss after the flush not allocated");

    if (errors == 0)
      $display("PASS tb_dir_poison cores %0d ways %0d format %0d", NUM_CORES, WAYS, SHARER_FMT);
    else $fatal(1, "FAIL tb_dir_poison with %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
