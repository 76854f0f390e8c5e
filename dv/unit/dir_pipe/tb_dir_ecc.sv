// ============================================================================
// tb_dir_ecc.sv : directory row errors, store, injection and patrol
// ============================================================================
`include "bhn_defs.vh"

module tb_dir_ecc;

  localparam NUM_CORES = 4;
  localparam SETS = 2;
  localparam WAYS = 2;
  localparam SHARER_FMT = 0;
  localparam TRACKERS = 4;
  localparam EVB_ENTRIES = 2;
  localparam ACK_ENTRIES = 2;
  localparam EVQ_ENTRIES = 2;
  localparam DIR_BANKS = 1;

  `include "dir_pipe_dut.svh"

  assign live_map   = '0;
  assign dead_map   = '0;
  assign start_ts   = '0;
  assign older_wins = 1'b0;

  localparam [2:0] SLICE = 3'd5;
  localparam CHECK_BITS = WAYS * 8;
  localparam RC_W = `BHN_RC_W;

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail_check(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // Array access
  // ==========================================================================
  // The proof build holds each bank row in flops.
  function automatic logic [ROW_BITS-1:0] peek_row(int set);
    return (set == 0) ? dut.g_bank[0].u_ram.g_flop.g_row[0].g_real.data_reg
        : dut.g_bank[0].u_ram.g_flop.g_row[1].g_real.data_reg;
  endfunction

  function automatic logic [CHECK_BITS-1:0] peek_check(int set);
    return (set == 0) ? dut.g_bank[0].u_check.g_flop.g_row[0].g_real.data_reg
        : dut.g_bank[0].u_check.g_flop.g_row[1].g_real.data_reg;
  endfunction

  task automatic flip_row_bit(int set, int index);
    if (set == 0) begin
      dut.g_bank[0].u_ram.g_flop.g_row[0].g_real.data_reg[index] =
          !dut.g_bank[0].u_ram.g_flop.g_row[0].g_real.data_reg[index];
    end else begin
      dut.g_bank[0].u_ram.g_flop.g_row[1].g_real.data_reg[index] =
          !dut.g_bank[0].u_ram.g_flop.g_row[1].g_real.data_reg[index];
    end
  endtask

  // Stuck cell of row 1
  bit   stuck_on = 0;
  int   stuck_index = 0;
  logic stuck_value = 1'b0;

  always @(negedge clk) begin
    if (stuck_on) dut.g_bank[0].u_ram.g_flop.g_row[1].g_real.data_reg[stuck_index] = stuck_value;
  end

  // ==========================================================================
  // Event monitor
  // ==========================================================================
  int ecc_events = 0;
  int inj_events = 0;
  int evict_comps = 0;
  int reoffers = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (ecc_valid) ecc_events++;
      if (inj_done) inj_events++;
      if (rsp_evq_valid && rsp_evq_ready) evict_comps++;
      if (dut.reoffer_push) reoffers++;
    end
  end

  // Results sampled in D3
  typedef struct {
    bit              d3;
    bit              replay;
    bit              ecc;
    int              ce;
    int              ue;
    bit              hard;
    int              ce_way;
    int              ue_way;
    logic [7:0]      syndrome;
    bit              inj;
    bit              pat_done;
    bit              pat_cancel;
  } result_t;

  result_t last;

  task automatic sample();
    last.d3         = d3_valid;
    last.replay     = d3_replay;
    last.ecc        = ecc_valid;
    last.ce         = int'(ecc_ce_count);
    last.ue         = int'(ecc_ue_count);
    last.hard       = ecc_hard;
    last.ce_way     = int'(ecc_ce_way);
    last.ue_way     = int'(ecc_ue_way);
    last.syndrome   = ecc_ce_syndrome;
    last.inj        = inj_done;
    last.pat_done   = pat_done_valid;
    last.pat_cancel = pat_done_cancel;
  endtask

  // ==========================================================================
  // Sources
  // ==========================================================================
  function automatic logic [47:0] make_addr(int set, int tag);
    logic [47:0] a;
    a = '0;
    a[9+:SET_W] = set[SET_W-1:0];
    a[8:6] = SLICE;
    a[TAG_W+9+SET_W-1:9+SET_W] = TAG_W'(tag);
    return a;
  endfunction

  task automatic request(int request_class, int core, int set, int tag);
    @(negedge clk);
    iss_valid = 1'b1;
    iss_id    = '0;
    iss_class = RC_W'(request_class);
    iss_src   = CORE_W'(core);
    iss_addr  = make_addr(set, tag);
    #1;
    while (!iss_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    iss_valid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    sample();
    repeat (3) @(negedge clk);
  endtask

  task automatic patrol(int set);
    @(negedge clk);
    pat_valid = 1'b1;
    pat_set   = SET_W'(set);
    #1;
    while (!pat_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    pat_valid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    sample();
    repeat (3) @(negedge clk);
  endtask

  task automatic expect_result(string step, bit replay, bit ecc, int ce, int ue, bit hard);
    // Replay is read only with a tracker result
    if ((last.d3 && last.replay) != replay)
      fail_check($sformatf("%s: replay %0d", step, last.replay));
    if (last.ecc != ecc) fail_check($sformatf("%s: error event %0d", step, last.ecc));
    if (ecc && (last.ce != ce || last.ue != ue || last.hard != hard))
      fail_check($sformatf("%s: corrected %0d uncorrectable %0d hard %0d", step, last.ce, last.ue,
                           last.hard));
  endtask

  task automatic init_arrays();
    @(negedge clk);
    init_active = 1'b1;
    for (int r = 0; r < SETS; r++) begin
      init_row = 16'(r);
      @(negedge clk);
    end
    init_active = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  logic [  ROW_BITS-1:0] good_row;
  logic [CHECK_BITS-1:0] good_check;

  initial begin
    init_active    = 1'b1;
    init_row       = '0;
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
    scr_valid      = 1'b0;
    scr_urgent     = 1'b0;
    scr_set        = '0;
    fl_valid       = 1'b0;
    fl_set         = '0;
    fl_way         = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_arrays();

    // Clean lookup
    request(`BHN_RC_READ_SHARED, 1, 0, 5);
    expect_result("clean read", 0, 0, 0, 0, 0);
    good_row   = peek_row(0);
    good_check = peek_check(0);

    // Single-bit error found by a patrol visit, then the store serves it
    flip_row_bit(0, 5);
    patrol(0);
    if (!last.pat_done || !last.pat_cancel) fail_check("patrol over an error not cancelled");
    expect_result("patrol single", 0, 1, 1, 0, 0);
    if (last.ce_way != 0 || last.syndrome == 8'd0) fail_check("corrected way or syndrome wrong");
    if (peek_row(0) !== good_row || peek_check(0) !== good_check)
      fail_check("corrected row not written back");
    patrol(0);
    if (!last.pat_done || last.pat_cancel) fail_check("patrol of a corrected set cancelled");
    expect_result("patrol clean", 0, 0, 0, 0, 0);
    if (peek_row(0) !== good_row) fail_check("patrol visit wrote its row");

    // Stuck cell: the request is cancelled, and its replay reads the store
    request(`BHN_RC_READ_SHARED, 2, 1, 9);
    expect_result("read set 1", 0, 0, 0, 0, 0);
    good_row    = peek_row(1);
    stuck_index = 7;
    stuck_value = !good_row[7];
    stuck_on    = 1;
    request(`BHN_RC_READ_SHARED, 3, 1, 9);
    expect_result("stuck first", 1, 1, 1, 0, 0);
    request(`BHN_RC_READ_SHARED, 3, 1, 9);
    expect_result("stuck replay", 0, 1, 1, 0, 1);
    stuck_on = 0;

    // Injected double-bit error in way 1 of set 0 becomes a poisoned way
    @(negedge clk);
    inj_armed  = 1'b1;
    inj_bit0   = 7'd3;
    inj_bit1   = 7'd70;
    inj_double = 1'b1;
    inj_way    = 4'd1;
    inj_target = 1'b0;
    request(`BHN_RC_READ_SHARED, 2, 0, 6);
    inj_armed = 1'b0;
    if (!last.inj) fail_check("injection not applied to the next row write");
    if (inj_events != 1) fail_check($sformatf("injection applied %0d times", inj_events));
    patrol(0);
    expect_result("patrol double", 0, 1, 0, 1, 0);
    if (last.ue_way != 1) fail_check("uncorrectable way wrong");
    good_row = peek_row(0);
    if (good_row[SLOT_W+:SLOT_W] != SLOT_W'(3)) fail_check("double-bit way not poisoned");

    // Cancelled Evict is offered again and completes once
    @(negedge clk);
    rst_n       = 1'b0;
    init_active = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    init_arrays();
    request(`BHN_RC_READ_UNIQUE, 1, 1, 12);
    flip_row_bit(1, 9);
    @(negedge clk);
    evq_in_valid = 1'b1;
    evq_in_src   = CORE_W'(1);
    evq_in_tag   = 8'd33;
    evq_in_addr  = make_addr(1, 12);
    #1;
    while (!evq_in_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    evq_in_valid = 1'b0;
    repeat (20) @(negedge clk);
    if (evict_comps != 1) fail_check($sformatf("Evict completed %0d times", evict_comps));
    if (reoffers != 1) fail_check($sformatf("Evict offered again %0d times", reoffers));

    if (ecc_events != 5) fail_check($sformatf("%0d error events, expected 5", ecc_events));

    if (errors == 0) $display("PASS tb_dir_ecc cycles %0d", cycle);
    else $error("FAIL tb_dir_ecc with %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
