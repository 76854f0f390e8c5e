// ============================================================================
// tb_dma_port.sv : DMA port unit testbench
// ============================================================================
`include "bhn_defs.vh"
module tb_dma_port;

  parameter DMA_ENTRIES = 4;
  parameter PHASE_TRANSACTIONS = 1000;
  parameter [2:0] SLICE = 3'd5;
  parameter STALL_LIMIT = 4000;

  localparam DMA_W = (DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1;
  localparam ID_W = `BHN_AXI_ID_W;
  localparam ADDR_W = `BHN_ADDR_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam [1:0] OKAY = `BHN_AXI_OKAY;
  localparam [1:0] SLVERR = `BHN_AXI_SLVERR;
  localparam [1:0] DECERR = `BHN_AXI_DECERR;
  localparam [1:0] FIXED = 2'b00;
  localparam [1:0] INCR = 2'b01;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   last_progress = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > STALL_LIMIT) begin
      $error("no response for %0d cycles", STALL_LIMIT);
      $finish;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // ==========================================================================
  // Unit wiring
  // ==========================================================================
  logic [    ID_W-1:0] awid = '0;
  logic [  ADDR_W-1:0] awaddr = '0;
  logic [         7:0] awlen = '0;
  logic [         2:0] awsize = '0;
  logic [         1:0] awburst = '0;
  logic                awlock = 1'b0;
  logic                awvalid = 1'b0;
  logic                awready;
  logic [  BEAT_W-1:0] wdata = '0;
  logic [BEAT_W/8-1:0] wstrb = '0;
  logic                wlast = 1'b0;
  logic                wvalid = 1'b0;
  logic                wready;
  logic [    ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready = 1'b0;
  logic [    ID_W-1:0] arid = '0;
  logic [  ADDR_W-1:0] araddr = '0;
  logic [         7:0] arlen = '0;
  logic [         2:0] arsize = '0;
  logic [         1:0] arburst = '0;
  logic                arlock = 1'b0;
  logic                arvalid = 1'b0;
  logic                arready;
  logic [    ID_W-1:0] rid;
  logic [  BEAT_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                rvalid;
  logic                rready = 1'b0;
  logic                req_valid;
  logic                req_ready = 1'b0;
  logic                req_write;
  logic                req_full;
  logic [   DMA_W-1:0] req_entry;
  logic [  ADDR_W-1:0] req_addr;
  logic [   DMA_W-1:0] wd_entry = '0;
  logic [2*BEAT_W-1:0] wd_data;
  logic [        63:0] wd_strb;
  logic                rd_valid = 1'b0;
  logic [   DMA_W-1:0] rd_entry = '0;
  logic                rd_beat = 1'b0;
  logic [  BEAT_W-1:0] rd_data = '0;
  logic                end_valid = 1'b0;
  logic [   DMA_W-1:0] end_entry = '0;
  logic                end_err = 1'b0;
  logic                err_valid;
  logic                err_lost;
  logic [         3:0] err_code;
  logic [         5:0] err_node;
  logic [         1:0] err_chan;
  logic [  ADDR_W-1:0] err_addr;

  bhn_dma_port #(
      .DMA_ENTRIES(DMA_ENTRIES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slice_id     (SLICE),
      .s_axi_awid   (awid),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awlock (awlock),
      .s_axi_awcache(4'd0),
      .s_axi_awprot (3'd0),
      .s_axi_awqos  (4'd0),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (wready),
      .s_axi_bid    (bid),
      .s_axi_bresp  (bresp),
      .s_axi_bvalid (bvalid),
      .s_axi_bready (bready),
      .s_axi_arid   (arid),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arlock (arlock),
      .s_axi_arcache(4'd0),
      .s_axi_arprot (3'd0),
      .s_axi_arqos  (4'd0),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid    (rid),
      .s_axi_rdata  (rdata),
      .s_axi_rresp  (rresp),
      .s_axi_rlast  (rlast),
      .s_axi_rvalid (rvalid),
      .s_axi_rready (rready),
      .dma_req_valid(req_valid),
      .dma_req_ready(req_ready),
      .dma_req_write(req_write),
      .dma_req_full (req_full),
      .dma_req_entry(req_entry),
      .dma_req_addr (req_addr),
      .dma_wd_entry (wd_entry),
      .dma_wd_data  (wd_data),
      .dma_wd_strb  (wd_strb),
      .dma_rd_valid (rd_valid),
      .dma_rd_entry (rd_entry),
      .dma_rd_beat  (rd_beat),
      .dma_rd_data  (rd_data),
      .dma_end_valid(end_valid),
      .dma_end_entry(end_entry),
      .dma_end_err  (end_err),
      .err_valid    (err_valid),
      .err_code     (err_code),
      .err_node     (err_node),
      .err_chan     (err_chan),
      .err_addr     (err_addr),
      .err_lost     (err_lost)
  );

  // ==========================================================================
  // Reference model of a transaction
  // ==========================================================================
  typedef struct {
    bit              write;
    bit [ID_W-1:0]   id;
    bit [ADDR_W-1:0] addr;
    bit [7:0]        len;
    bit [2:0]        size;
    bit [1:0]        burst;
    bit              lock;
    bit              full_line;
    bit [1:0]        check;
    bit              placed;
    bit [511:0]      line;
    bit [63:0]       strb;
    bit              hn_err;
    bit              ended;
    int              beats;
  } transaction_t;

  transaction_t phase_transactions[  $];
  int           aw_list           [  $];
  int           ar_list           [  $];
  int           b_expect          [256] [$];
  int           r_expect          [256] [$];

  // Address checks on byte addresses
  function automatic bit [1:0] model_check(input transaction_t t);
    longint unsigned bytes;
    longint unsigned first;
    longint unsigned last;
    bytes = longint'(1) << t.size;
    first = (t.addr / bytes) * bytes;
    last  = first + (longint'(t.len) + 1) * bytes - 1;
    if (t.addr[8:6] != SLICE) return DECERR;
    if (t.burst != INCR && !(t.burst == FIXED && t.len == 0)) return SLVERR;
    if (t.size > 5) return SLVERR;
    if ((last >> 6) != (longint'(t.addr) >> 6)) return SLVERR;
    return OKAY;
  endfunction

  // Byte address of beat k
  function automatic longint unsigned beat_addr(input transaction_t t, input int k);
    longint unsigned bytes;
    bytes = longint'(1) << t.size;
    if (k == 0) return t.addr;
    return (t.addr / bytes) * bytes + longint'(k) * bytes;
  endfunction

  function automatic bit [BEAT_W-1:0] random_beat();
    bit [BEAT_W-1:0] value;
    for (int k = 0; k < BEAT_W / 32; k++) begin
      value[32*k+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic bit [1:0] expected_resp(input transaction_t t);
    if (t.check != OKAY) return t.check;
    if (t.write && t.lock) return OKAY;
    return t.hn_err ? SLVERR : OKAY;
  endfunction

  // ==========================================================================
  // Stimulus of one phase
  // ==========================================================================
  int n_error = 0;
  int n_lock = 0;
  int n_full = 0;
  int n_narrow = 0;
  int n_both_taken = 0;
  int n_lost = 0;
  int n_end_error = 0;
  int n_done = 0;
  int wrong_slice_percent = 5;

  function automatic transaction_t random_transaction();
    transaction_t t;
    int kind;
    int offset;
    int room;
    t = '{default: 0};
    t.write = $urandom_range(0, 1);
    kind = $urandom_range(0, 99);
    t.id = (kind < 90) ? ID_W'($urandom_range(0, 3)) : ID_W'($urandom);
    t.addr = {$urandom, $urandom};
    t.addr[ADDR_W-1:12] = ADDR_W'($urandom_range(0, 3));
    t.addr[8:6] = ($urandom_range(0, 99) < wrong_slice_percent) ? 3'($urandom) : SLICE;
    t.lock = ($urandom_range(0, 9) == 0);
    kind = $urandom_range(0, 99);
    if (kind < 15) begin
      t.addr[5:0] = 6'd0;
      t.size = 3'd5;
      t.len = 8'd1;
      t.burst = INCR;
      t.full_line = t.write;
    end else begin
      t.size = ($urandom_range(0, 29) == 0) ? 3'($urandom_range(6, 7)) : 3'($urandom_range(0, 5));
      offset = $urandom_range(0, 63);
      t.addr[5:0] = 6'(offset);
      room = t.size <= 5 ? (64 - ((offset >> t.size) << t.size)) >> t.size : 1;
      t.len = 8'($urandom_range(0, room - 1));
      kind = $urandom_range(0, 99);
      if (kind < 8) begin
        t.burst = FIXED;
        t.len   = ($urandom_range(0, 3) == 0) ? 8'($urandom_range(1, 7)) : 8'd0;
      end else if (kind < 12) begin
        t.burst = ($urandom_range(0, 1) == 0) ? 2'b10 : 2'b11;
      end else begin
        t.burst = INCR;
        if (kind < 16) begin
          t.len = ($urandom_range(0, 1) == 0) ? 8'(room + $urandom_range(0, 2)) : 8'($urandom);
        end
      end
    end
    t.check  = model_check(t);
    t.placed = (t.check == OKAY) && !(t.write && t.lock);
    return t;
  endfunction

  task automatic start_phase(input int count);
    phase_transactions.delete();
    aw_list.delete();
    ar_list.delete();
    for (int k = 0; k < 256; k++) begin
      b_expect[k].delete();
      r_expect[k].delete();
    end
    for (int k = 0; k < count; k++) begin
      phase_transactions.push_back(random_transaction());
      if (phase_transactions[k].write) begin
        aw_list.push_back(k);
      end else begin
        ar_list.push_back(k);
      end
      if (phase_transactions[k].check != OKAY) n_error++;
      if (phase_transactions[k].lock) n_lock++;
      if (phase_transactions[k].full_line) n_full++;
      if (phase_transactions[k].size < 5) n_narrow++;
    end
  endtask

  // ==========================================================================
  // Model state
  // ==========================================================================
  typedef struct {
    int index;
    int cycle;
  } ready_t;

  typedef struct {
    longint unsigned addr;
    int              cycle;
  } error_t;

  int     aw_pos;
  int     aw_taken;
  int     ar_pos;
  int     w_pos;
  int     w_beat;
  int     answered;
  ready_t req_expect        [          $];
  error_t error_expect      [          $];
  int     hn_transaction    [DMA_ENTRIES];
  bit     hn_busy           [DMA_ENTRIES];
  int     hn_due            [DMA_ENTRIES];
  int     hn_state;
  int     hn_entry;
  int     hn_wait;
  int     b_ready_percent;
  int     r_ready_percent;
  int     req_ready_percent;
  int     valid_percent;
  int     hn_delay_max;

  localparam HN_IDLE = 0;
  localparam HN_WRITE = 1;
  localparam HN_READ1 = 2;
  localparam HN_END = 3;

  task automatic clear_model();
    aw_pos   = 0;
    aw_taken = 0;
    ar_pos   = 0;
    w_pos    = 0;
    w_beat   = 0;
    answered = 0;
    hn_state = HN_IDLE;
    req_expect.delete();
    error_expect.delete();
    for (int e = 0; e < DMA_ENTRIES; e++) begin
      hn_busy[e] = 1'b0;
    end
    awvalid   <= 1'b0;
    wvalid    <= 1'b0;
    arvalid   <= 1'b0;
    bready    <= 1'b0;
    rready    <= 1'b0;
    req_ready <= 1'b0;
    rd_valid  <= 1'b0;
    end_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Observation
  // ==========================================================================
  task automatic observe_address();
    int k;
    if (awvalid && awready) begin
      k = aw_list[aw_pos];
      aw_pos++;
      aw_taken++;
      b_expect[phase_transactions[k].id].push_back(k);
      if (phase_transactions[k].check != OKAY)
        error_expect.push_back('{addr: phase_transactions[k].addr, cycle: cycle});
      if (arvalid && arready) n_both_taken++;
    end
    if (arvalid && arready) begin
      k = ar_list[ar_pos];
      ar_pos++;
      r_expect[phase_transactions[k].id].push_back(k);
      if (phase_transactions[k].check != OKAY) begin
        error_expect.push_back('{addr: phase_transactions[k].addr, cycle: cycle});
        phase_transactions[k].ended = 1'b1;
      end else begin
        req_expect.push_back('{index: k, cycle: cycle});
      end
    end
  endtask

  task automatic observe_write_data();
    int              k;
    longint unsigned where;
    int              half;
    if (!(wvalid && wready)) return;
    k = aw_list[w_pos];
    if (w_pos >= aw_taken) fail($sformatf("W beat of write %0d taken before its address", k));
    where = beat_addr(phase_transactions[k], w_beat);
    half  = (where >> 5) & 1;
    for (int b = 0; b < 32; b++) begin
      if (wstrb[b]) begin
        phase_transactions[k].line[8*(32*half+b)+:8] = wdata[8*b+:8];
        phase_transactions[k].strb[32*half+b] = 1'b1;
      end
    end
    if (w_beat == int'(phase_transactions[k].len)) begin
      w_pos++;
      w_beat = 0;
      if (phase_transactions[k].placed) begin
        req_expect.push_back('{index: k, cycle: cycle});
      end else begin
        phase_transactions[k].ended = 1'b1;
      end
    end else begin
      w_beat++;
    end
  endtask

  task automatic observe_responses();
    int              k;
    int              half;
    bit [BEAT_W-1:0] expect_data;
    if (bvalid && bready) begin
      last_progress = cycle;
      if (b_expect[bid].size() == 0) begin
        fail($sformatf("B with ID %0h and no open write of that ID", bid));
      end else begin
        k = b_expect[bid].pop_front();
        if (!phase_transactions[k].ended) fail($sformatf("B for write %0d before it finished", k));
        if (bresp != expected_resp(phase_transactions[k])) begin
          fail($sformatf(
               "BRESP %0d for write %0d, expected %0d",
               bresp,
               k,
               expected_resp(
                   phase_transactions[k]
               )
               ));
        end
        answered++;
      end
    end
    if (rvalid && rready) begin
      last_progress = cycle;
      if (r_expect[rid].size() == 0) begin
        fail($sformatf("R with ID %0h and no open read of that ID", rid));
      end else begin
        k = r_expect[rid][0];
        if (!phase_transactions[k].ended) fail($sformatf("R for read %0d before it finished", k));
        half = (beat_addr(phase_transactions[k], phase_transactions[k].beats) >> 5) & 1;
        expect_data = (expected_resp(phase_transactions[k]) == OKAY) ?
            phase_transactions[k].line[BEAT_W*half+:BEAT_W] : '0;
        if (rresp != expected_resp(phase_transactions[k])) begin
          fail(
              $sformatf(
              "RRESP %0d for read %0d, expected %0d", rresp, k, expected_resp(phase_transactions[k])
              ));
        end
        if (rdata != expect_data) begin
          fail($sformatf("RDATA of beat %0d of read %0d differs", phase_transactions[k].beats, k));
        end
        if (rlast != (phase_transactions[k].beats == int'(phase_transactions[k].len))) begin
          fail($sformatf(
               "RLAST %0b on beat %0d of read %0d with len %0d",
               rlast,
               phase_transactions[k].beats,
               k,
               phase_transactions[k].len
               ));
        end
        phase_transactions[k].beats++;
        if (rlast || phase_transactions[k].beats > int'(phase_transactions[k].len)) begin
          void'(r_expect[rid].pop_front());
          answered++;
        end
      end
    end
  endtask

  // Reads and writes that became ready in one cycle may reach the home node
  // in either order.
  task automatic observe_request();
    int found;
    int k;
    if (!(req_valid && req_ready)) return;
    found = -1;
    for (int q = 0; q < req_expect.size(); q++) begin
      if (req_expect[q].cycle != req_expect[0].cycle) break;
      if (phase_transactions[req_expect[q].index].addr == req_addr &&
          phase_transactions[req_expect[q].index].write == req_write && found < 0) begin
        found = q;
      end
    end
    if (found < 0) begin
      fail(
          $sformatf(
          "tracker request %s %h out of order or unexpected", req_write ? "write" : "read", req_addr
          ));
      return;
    end
    k = req_expect[found].index;
    req_expect.delete(found);
    if (req_full != (phase_transactions[k].write && (&phase_transactions[k].strb))) begin
      fail($sformatf("full flag %0b for transaction %0d", req_full, k));
    end
    if (hn_busy[req_entry]) fail($sformatf("entry %0d sent twice", req_entry));
    hn_busy[req_entry] = 1'b1;
    hn_transaction[req_entry] = k;
    hn_due[req_entry] = cycle + $urandom_range(1, hn_delay_max);
  endtask

  task automatic observe_errors();
    int count;
    bit match;
    count = 0;
    match = 1'b0;
    foreach (error_expect[q]) begin
      if (error_expect[q].cycle == cycle - 2) begin
        count++;
        if (error_expect[q].addr == err_addr) match = 1'b1;
      end
    end
    if (err_valid) begin
      if (!match) fail($sformatf("error logged at %h, no error transaction there", err_addr));
      if (count != 1 + int'(err_lost)) begin
        fail($sformatf("%0d error transactions, error port gave %0d", count, 1 + int'(err_lost)));
      end
      if (err_code != `BHN_ERR_DMA || err_node != 6'd0 || err_chan != 2'd3) begin
        fail("error fields differ");
      end
      if (err_lost) n_lost++;
    end else begin
      if (err_lost) fail("err_lost without err_valid");
      if (count != 0) fail($sformatf("%0d error transactions never logged", count));
    end
    while (error_expect.size() != 0 && error_expect[0].cycle <= cycle - 2) begin
      void'(error_expect.pop_front());
    end
  endtask

  // ==========================================================================
  // Home node model
  // ==========================================================================
  task automatic home_node();
    int k;
    int pick;
    int start;
    rd_valid  <= 1'b0;
    end_valid <= 1'b0;
    if (hn_wait > 0) begin
      hn_wait--;
      return;
    end
    case (hn_state)
      HN_IDLE: begin
        pick  = -1;
        start = $urandom_range(0, DMA_ENTRIES - 1);
        for (int q = 0; q < DMA_ENTRIES; q++) begin
          int e;
          e = (start + q) % DMA_ENTRIES;
          if (pick < 0 && hn_busy[e] && hn_due[e] <= cycle) pick = e;
        end
        if (pick >= 0) begin
          hn_entry = pick;
          k = hn_transaction[pick];
          phase_transactions[k].hn_err = ($urandom_range(0, 9) == 0);
          if (phase_transactions[k].write) begin
            wd_entry <= DMA_W'(pick);
            hn_state = HN_WRITE;
          end else begin
            phase_transactions[k].line[0+:BEAT_W] = random_beat();
            phase_transactions[k].line[BEAT_W+:BEAT_W] = random_beat();
            rd_valid <= 1'b1;
            rd_entry <= DMA_W'(pick);
            rd_beat  <= 1'b0;
            rd_data  <= phase_transactions[k].line[0+:BEAT_W];
            hn_state = HN_READ1;
            hn_wait  = $urandom_range(0, 2);
          end
        end
      end
      HN_WRITE: begin
        k = hn_transaction[hn_entry];
        if (wd_strb != phase_transactions[k].strb) begin
          fail($sformatf("write strobes of transaction %0d differ", k));
        end
        for (int b = 0; b < 64; b++) begin
          if (phase_transactions[k].strb[b] && wd_data[8*b+:8] != phase_transactions[k].line[8*b+:8]) begin
            fail($sformatf("write byte %0d of transaction %0d differs", b, k));
            break;
          end
        end
        hn_state = HN_END;
        hn_wait  = $urandom_range(0, 3);
      end
      HN_READ1: begin
        k = hn_transaction[hn_entry];
        rd_valid <= 1'b1;
        rd_entry <= DMA_W'(hn_entry);
        rd_beat  <= 1'b1;
        rd_data  <= phase_transactions[k].line[BEAT_W+:BEAT_W];
        hn_state = HN_END;
        if ($urandom_range(0, 1) == 0) begin
          end_now(k);
        end else begin
          hn_wait = $urandom_range(0, 3);
        end
      end
      HN_END: begin
        end_now(hn_transaction[hn_entry]);
      end
      default: hn_state = HN_IDLE;
    endcase
  endtask

  task automatic end_now(input int k);
    end_valid <= 1'b1;
    end_entry <= DMA_W'(hn_entry);
    end_err   <= phase_transactions[k].hn_err;
    if (phase_transactions[k].hn_err) n_end_error++;
    phase_transactions[k].ended = 1'b1;
    hn_busy[hn_entry] = 1'b0;
    hn_state = HN_IDLE;
  endtask

  // ==========================================================================
  // AXI master
  // ==========================================================================
  function automatic bit [31:0] legal_lanes(input transaction_t t, input int k);
    longint unsigned where;
    longint unsigned bytes;
    bit [31:0] lanes;
    where = beat_addr(t, k);
    bytes = longint'(1) << (t.size > 5 ? 5 : t.size);
    lanes = '0;
    for (longint unsigned a = where; a < (where / bytes) * bytes + bytes; a++) begin
      lanes[a%32] = 1'b1;
    end
    return lanes;
  endfunction

  task automatic drive_master();
    int k;
    int mode;
    // Write address
    if (!awvalid || awready) begin
      awvalid <= 1'b0;
      if (aw_pos < aw_list.size() && $urandom_range(0, 99) < valid_percent) begin
        k = aw_list[aw_pos];
        awvalid <= 1'b1;
        awid    <= phase_transactions[k].id;
        awaddr  <= phase_transactions[k].addr;
        awlen   <= phase_transactions[k].len;
        awsize  <= phase_transactions[k].size;
        awburst <= phase_transactions[k].burst;
        awlock  <= phase_transactions[k].lock;
      end
    end
    // Read address
    if (!arvalid || arready) begin
      arvalid <= 1'b0;
      if (ar_pos < ar_list.size() && $urandom_range(0, 99) < valid_percent) begin
        k = ar_list[ar_pos];
        arvalid <= 1'b1;
        arid    <= phase_transactions[k].id;
        araddr  <= phase_transactions[k].addr;
        arlen   <= phase_transactions[k].len;
        arsize  <= phase_transactions[k].size;
        arburst <= phase_transactions[k].burst;
        arlock  <= phase_transactions[k].lock;
      end
    end
    // Write data, possibly ahead of its address
    if (!wvalid || wready) begin
      wvalid <= 1'b0;
      if (w_pos < aw_list.size() && w_pos <= aw_pos && $urandom_range(0, 99) < valid_percent) begin
        k = aw_list[w_pos];
        mode = $urandom_range(0, 9);
        wvalid <= 1'b1;
        wdata  <= random_beat();
        wlast  <= (w_beat == int'(phase_transactions[k].len));
        if (phase_transactions[k].full_line || mode < 3) begin
          wstrb <= legal_lanes(phase_transactions[k], w_beat);
        end else if (mode < 8) begin
          wstrb <= legal_lanes(phase_transactions[k], w_beat) & $urandom;
        end else begin
          wstrb <= $urandom;
        end
      end
    end
    bready    <= ($urandom_range(0, 99) < b_ready_percent);
    rready    <= ($urandom_range(0, 99) < r_ready_percent);
    req_ready <= ($urandom_range(0, 99) < req_ready_percent);
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================
  bit running = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      clear_model();
    end else begin
      observe_write_data();
      observe_address();
      observe_responses();
      observe_request();
      observe_errors();
      home_node();
      drive_master();
    end
  end

  // Address ready stays low until init_done
  always @(posedge clk) begin
    if (rst_n && !init_done && (awready || arready)) fail("address ready before init_done");
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic reset_slice(input int init_delay);
    running = 1'b0;
    rst_n <= 1'b0;
    init_done <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (init_delay) @(posedge clk);
    init_done <= 1'b1;
  endtask

  task automatic pick_pressure();
    b_ready_percent   = $urandom_range(20, 100);
    r_ready_percent   = $urandom_range(20, 100);
    req_ready_percent = $urandom_range(10, 100);
    valid_percent     = $urandom_range(30, 100);
    hn_delay_max      = ($urandom_range(0, 1) == 0) ? 2 : 40;
  endtask

  initial begin
    reset_slice($urandom_range(5, 30));

    // Phase one is cut by a reset in mid-traffic
    start_phase(PHASE_TRANSACTIONS);
    pick_pressure();
    last_progress = cycle;
    @(posedge clk);
    running = 1'b1;
    wait (answered >= PHASE_TRANSACTIONS / 3);
    repeat ($urandom_range(0, 7)) @(posedge clk);
    $display("reset after %0d of %0d transactions answered", answered, PHASE_TRANSACTIONS);
    n_done += answered;
    reset_slice($urandom_range(2, 10));

    // Later phases to completion
    for (int phase = 0; phase < 3; phase++) begin
      wrong_slice_percent = (phase == 2) ? 60 : 5;
      start_phase(PHASE_TRANSACTIONS);
      pick_pressure();
      last_progress = cycle;
      @(posedge clk);
      running = 1'b1;
      wait (answered == PHASE_TRANSACTIONS);
      repeat (20) @(posedge clk);
      n_done += answered;
      if (awvalid || arvalid || wvalid) fail("master still has traffic at the end");
      for (int k = 0; k < 256; k++) begin
        if (b_expect[k].size() != 0 || r_expect[k].size() != 0) begin
          fail($sformatf("ID %0h still has responses open", k));
        end
      end
      if (req_expect.size() != 0) fail("transactions never reached the home node");
      for (int e = 0; e < DMA_ENTRIES; e++) begin
        if (hn_busy[e]) fail($sformatf("home node still holds entry %0d", e));
        if (dut.entry_valid[e]) fail($sformatf("DMA entry %0d still busy", e));
      end
      running = 1'b0;
      @(posedge clk);
    end

    $display("%0d cycles", cycle);
    $display("%0d answered, %0d errors, %0d exclusive, %0d full lines, %0d narrow,", n_done,
             n_error, n_lock, n_full, n_narrow);
    $display("%0d cycles with AW and AR taken, %0d lost error events, %0d home node errors",
             n_both_taken, n_lost, n_end_error);
    if (n_both_taken == 0) fail("AW and AR never taken in one cycle");
    if (n_lost == 0) fail("no cycle with two error transactions");
    if (errors != 0) begin
      $error("tb_dma_port: %0d errors", errors);
    end else begin
      $display("tb_dma_port: PASS");
    end
    $finish;
  end

endmodule
