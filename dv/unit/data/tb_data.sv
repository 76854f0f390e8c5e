// ============================================================================
// tb_data.sv : snoop, transfer and memory port unit testbench
// ============================================================================
`include "bhn_defs.vh"
module tb;

  parameter NUM_CORES = 16;
  parameter TRACKERS = 24;
  parameter EVB_ENTRIES = 4;
  parameter WBB_LINES = 8;
  parameter WOT_ENTRIES = 16;
  parameter OPS = 40;
  parameter EVICT_THREADS = EVB_ENTRIES + 1;
  parameter POOL_LINES = 64;
  parameter WATCHDOG = 200000;

  localparam CORE_W = $clog2(NUM_CORES);
  localparam TRK_W = $clog2(TRACKERS);
  localparam EVB_W = $clog2(EVB_ENTRIES);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam DMA_ENTRIES = 4;
  localparam DMA_W = $clog2(DMA_ENTRIES);
  localparam LINE_W = `BHN_LINE_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam DRAIN_CYCLES = 256;

  `include "data_clock.svh"

  // ==========================================================================
  // Unit wiring
  // ==========================================================================
  logic                             snp_cmd_valid = 1'b0;
  logic                             snp_cmd_ready;
  logic [                TRK_W-1:0] snp_cmd_id;
  logic [        `BHN_SNP_OP_W-1:0] snp_cmd_op;
  logic [            NUM_CORES-1:0] snp_cmd_tgt;
  logic [          `BHN_ADDR_W-1:0] snp_cmd_addr;
  logic [               CORE_W-1:0] snp_cmd_rq_node;
  logic [           `BHN_TAG_W-1:0] snp_cmd_rq_tag;
  logic                             snp_cmd_dirty_ok;
  logic                             snp_done_valid;
  logic [                TRK_W-1:0] snp_done_id;
  logic                             snp_done_fwd;
  logic                             snp_done_dirty;
  logic                             sresp_valid = 1'b0;
  logic [           `BHN_RSP_W-1:0] sresp_flit;
  logic                             dat_done_valid;
  logic [           `BHN_TAG_W-1:0] dat_done_tag;
  logic                             snp_snp_valid;
  logic                             snp_snp_ready = 1'b0;
  logic [           `BHN_SNP_W-1:0] snp_snp_flit;
  logic                             evb_ins_valid = 1'b0;
  logic [               LINE_W-1:0] evb_ins_line;
  logic [            NUM_CORES-1:0] evb_ins_tgt;
  logic                             evb_ins_owner_e;
  logic [$clog2(EVB_ENTRIES+1)-1:0] evb_free_count;
  logic [          EVB_ENTRIES-1:0] evb_valid;
  logic [   EVB_ENTRIES*LINE_W-1:0] evb_line;
  logic                             evb_new_valid;
  logic [                EVB_W-1:0] evb_new_id;
  logic [               LINE_W-1:0] evb_new_line;
  logic                             evb_end_valid;
  logic [                EVB_W-1:0] evb_end_id;
  logic                             evb_wbl_req_valid;
  logic                             evb_wbl_req_ready;
  logic [               LINE_W-1:0] evb_wbl_req_line;
  logic [                WBB_W-1:0] evb_wbl_idx;
  logic                             evb_wbl_rel_valid;
  logic [                WBB_W-1:0] evb_wbl_rel_idx;
  logic                             evb_steer_valid;
  logic [           `BHN_TAG_W-1:0] evb_steer_tag;
  logic [                WBB_W-1:0] evb_steer_wbl;
  logic                             snoop_err_valid;
  logic [                      3:0] snoop_err_code;
  logic [                      5:0] snoop_err_node;
  logic [                      1:0] snoop_err_chan;
  logic [          `BHN_ADDR_W-1:0] snoop_err_addr;

  logic                             mrd_valid = 1'b0;
  logic                             mrd_ready;
  logic [                TRK_W-1:0] mrd_id;
  logic [               LINE_W-1:0] mrd_line;
  logic                             rd_valid;
  logic                             rd_ready;
  logic [                TRK_W-1:0] rd_id;
  logic                             rd_last;
  logic [               BEAT_W-1:0] rd_data;
  logic                             rd_err;
  logic                             mrd_done_valid;
  logic [                TRK_W-1:0] mrd_done_id;
  logic                             mrd_done_err;
  logic                             snd_valid = 1'b0;
  logic                             snd_ready;
  logic [                TRK_W-1:0] snd_id;
  logic [               CORE_W-1:0] snd_node;
  logic [           `BHN_TAG_W-1:0] snd_tag;
  logic [         `BHN_STATE_W-1:0] snd_state;
  logic [        `BHN_STATUS_W-1:0] snd_status;
  logic                             snd_done_valid;
  logic [                TRK_W-1:0] snd_done_id;
  logic                             dat_xfr_valid;
  logic                             dat_xfr_ready = 1'b0;
  logic [           `BHN_DAT_W-1:0] dat_xfr_flit;
  logic                             dat_in_valid = 1'b0;
  logic                             dat_in_ready;
  logic [           `BHN_DAT_W-1:0] dat_in_flit;
  logic                             trk_steer_valid = 1'b0;
  logic [           `BHN_TAG_W-1:0] trk_steer_tag;
  logic [                WBB_W-1:0] trk_steer_wbl;
  logic                             trk_wbl_req_valid = 1'b0;
  logic                             trk_wbl_req_ready;
  logic [               LINE_W-1:0] trk_wbl_req_line;
  logic [                WBB_W-1:0] trk_wbl_idx;
  logic                             trk_wbl_rel_valid = 1'b0;
  logic [                WBB_W-1:0] trk_wbl_rel_idx;
  logic                             wbw_valid;
  logic [                WBB_W-1:0] wbw_idx;
  logic                             wbw_beat;
  logic [               BEAT_W-1:0] wbw_data;
  logic                             wbl_commit_valid;
  logic [                WBB_W-1:0] wbl_commit_idx;
  logic                             xfer_err_valid;
  logic [                      3:0] xfer_err_code;
  logic [                      5:0] xfer_err_node;
  logic [                      1:0] xfer_err_chan;
  logic [          `BHN_ADDR_W-1:0] xfer_err_addr;
  logic                             mem_err_valid;
  logic [                      3:0] mem_err_code;
  logic [                      5:0] mem_err_node;
  logic [                      1:0] mem_err_chan;
  logic [          `BHN_ADDR_W-1:0] mem_err_addr;
  // A lost write error is checked at the top level
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             mem_err_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [        `BHN_AXI_ID_W-1:0] m_axi_awid;
  logic [          `BHN_ADDR_W-1:0] m_axi_awaddr;
  logic [                      7:0] m_axi_awlen;
  logic [                      2:0] m_axi_awsize;
  logic [                      1:0] m_axi_awburst;
  logic                             m_axi_awlock;
  logic [                      3:0] m_axi_awcache;
  logic [                      2:0] m_axi_awprot;
  logic [                      3:0] m_axi_awqos;
  logic                             m_axi_awvalid;
  logic                             m_axi_awready = 1'b0;
  logic [          `BHN_BEAT_W-1:0] m_axi_wdata;
  logic [        `BHN_BEAT_W/8-1:0] m_axi_wstrb;
  logic                             m_axi_wlast;
  logic                             m_axi_wvalid;
  logic                             m_axi_wready = 1'b0;
  logic [        `BHN_AXI_ID_W-1:0] m_axi_bid;
  logic [                      1:0] m_axi_bresp;
  logic                             m_axi_bvalid = 1'b0;
  logic                             m_axi_bready;
  logic [        `BHN_AXI_ID_W-1:0] m_axi_arid;
  logic [          `BHN_ADDR_W-1:0] m_axi_araddr;
  logic [                      7:0] m_axi_arlen;
  logic [                      2:0] m_axi_arsize;
  logic [                      1:0] m_axi_arburst;
  logic                             m_axi_arlock;
  logic [                      3:0] m_axi_arcache;
  logic [                      2:0] m_axi_arprot;
  logic [                      3:0] m_axi_arqos;
  logic                             m_axi_arvalid;
  logic                             m_axi_arready = 1'b0;
  logic [        `BHN_AXI_ID_W-1:0] m_axi_rid;
  logic [          `BHN_BEAT_W-1:0] m_axi_rdata;
  logic [                      1:0] m_axi_rresp;
  logic                             m_axi_rlast;
  logic                             m_axi_rvalid = 1'b0;
  logic                             m_axi_rready;

  `include "snoop_dut.svh"

  // Line operation and DMA ports unused
  wire                  trk_steer_opnd = 1'b0;
  wire                  lop_valid      = 1'b0;
  wire                  lop_ready;
  wire [TRK_W-1:0]      lop_id         = '0;
  wire [1:0]            lop_kind       = 2'd0;
  wire                  lop_err        = 1'b0;
  wire [2:0]            lop_aop        = 3'd0;
  wire [2:0]            lop_word       = 3'd0;
  wire [CORE_W-1:0]     lop_node       = '0;
  wire [`BHN_TAG_W-1:0] lop_tag        = '0;
  wire [WBB_W-1:0]      lop_wbl        = '0;
  wire                  lop_done_valid;
  wire [TRK_W-1:0]      lop_done_id;
  wire [DMA_W-1:0]      dma_wd_entry;
  wire [511:0]          dma_wd_data    = '0;
  wire [63:0]           dma_wd_strb    = '0;
  wire                  dma_rd_valid;
  wire [DMA_W-1:0]      dma_rd_entry;
  wire                  dma_rd_beat;
  wire [BEAT_W-1:0]     dma_rd_data;
  wire                  dma_end_valid;
  wire [DMA_W-1:0]      dma_end_entry;
  wire                  dma_end_err;

  `include "xfer_dut.svh"

  bhn_mem_port #(
      .TRACKERS   (TRACKERS),
      .WBB_LINES  (WBB_LINES),
      .WOT_ENTRIES(WOT_ENTRIES)
  ) u_mem_port (
      .clk              (clk),
      .rst_n            (rst_n),
      .mrd_valid        (mrd_valid),
      .mrd_ready        (mrd_ready),
      .mrd_id           (mrd_id),
      .mrd_line         (mrd_line),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_id            (rd_id),
      .rd_last          (rd_last),
      .rd_data          (rd_data),
      .rd_err           (rd_err),
      .trk_wbl_req_valid(trk_wbl_req_valid),
      .trk_wbl_req_ready(trk_wbl_req_ready),
      .trk_wbl_req_line (trk_wbl_req_line),
      .trk_wbl_idx      (trk_wbl_idx),
      .trk_wbl_rel_valid(trk_wbl_rel_valid),
      .trk_wbl_rel_idx  (trk_wbl_rel_idx),
      .evb_wbl_req_valid(evb_wbl_req_valid),
      .evb_wbl_req_ready(evb_wbl_req_ready),
      .evb_wbl_req_line (evb_wbl_req_line),
      .evb_wbl_idx      (evb_wbl_idx),
      .evb_wbl_rel_valid(evb_wbl_rel_valid),
      .evb_wbl_rel_idx  (evb_wbl_rel_idx),
      .wbw_valid        (wbw_valid),
      .wbw_idx          (wbw_idx),
      .wbw_beat         (wbw_beat),
      .wbw_data         (wbw_data),
      .wbl_commit_valid (wbl_commit_valid),
      .wbl_commit_idx   (wbl_commit_idx),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arqos      (m_axi_arqos),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .err_valid        (mem_err_valid),
      .err_code         (mem_err_code),
      .err_node         (mem_err_node),
      .err_chan         (mem_err_chan),
      .err_addr         (mem_err_addr),
      .err_lost         (mem_err_lost)
  );

  // ==========================================================================
  // Line pool and reference data
  // ==========================================================================
  // Every request locks its line, as the trackers do, so the reference
  // value of a line changes only through the request holding it.
  int                pool_used;
  logic [LINE_W-1:0] pool          [POOL_LINES];
  bit                pool_lock     [POOL_LINES];
  logic [     511:0] expect_mem    [logic        [LINE_W-1:0]];
  logic [     511:0] mem_model     [logic        [LINE_W-1:0]];
  logic [       1:0] read_err_line [logic        [LINE_W-1:0]];
  bit                write_err_line[logic        [LINE_W-1:0]];

  function automatic logic [511:0] init_data(input logic [LINE_W-1:0] line);
    logic [511:0] value;
    for (int i = 0; i < 8; i++) begin
      value[i*64+:64] = {line[31:0] ^ 32'h5a5a_0000, i[7:0], line[LINE_W-1:LINE_W-24]};
    end
    return value;
  endfunction

  function automatic logic [511:0] expect_get(input logic [LINE_W-1:0] line);
    return expect_mem.exists(line) ? expect_mem[line] : init_data(line);
  endfunction

  function automatic logic [511:0] mem_get(input logic [LINE_W-1:0] line);
    return mem_model.exists(line) ? mem_model[line] : init_data(line);
  endfunction

  function automatic logic [511:0] random_line_data();
    logic [511:0] value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  task automatic lock_line(output int slot);
    int start;
    forever begin
      start = $urandom_range(0, pool_used - 1);
      for (int i = 0; i < pool_used; i++) begin
        slot = (start + i) % pool_used;
        if (!pool_lock[slot]) begin
          pool_lock[slot] = 1'b1;
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  // Ready with occasional long stalls, so queues behind the port fill up.
  function automatic bit ready_draw(inout int stall, input int percent);
    if (stall > 0) begin
      stall--;
      return 1'b0;
    end
    if ($urandom_range(0, 199) == 0) stall = $urandom_range(10, 60);
    return $urandom_range(0, 99) < percent;
  endfunction

  int stall_snp = 0;
  int stall_dat = 0;
  int stall_ar = 0;
  int stall_aw = 0;
  int stall_w = 0;

  task automatic idle(input int low, input int high);
    repeat ($urandom_range(low, high)) @(posedge clk);
  endtask

  // ==========================================================================
  // Completion monitors
  // ==========================================================================
  bit           mrd_done_seen      [   TRACKERS];
  bit           mrd_done_error     [   TRACKERS];
  bit           snd_done_seen      [   TRACKERS];
  bit           snp_done_seen      [   TRACKERS];
  bit           snp_done_forwarded [   TRACKERS];
  bit           snp_done_dirty_seen[   TRACKERS];
  bit           dat_done_seen      [        256];
  int           evb_end_count      [EVB_ENTRIES];
  int           comp_beats         [        256];
  logic [511:0] comp_data          [        256];
  logic [  5:0] comp_node          [        256];
  logic [  1:0] comp_state         [        256];
  logic [  1:0] comp_status        [        256];

  typedef struct packed {
    logic [3:0]  code;
    logic [5:0]  node;
    logic [1:0]  chan;
    logic [47:0] addr;
  } error_entry_t;
  error_entry_t err_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (mrd_done_valid) begin
        mrd_done_seen[mrd_done_id]  = 1'b1;
        mrd_done_error[mrd_done_id] = mrd_done_err;
      end
      if (snd_done_valid) snd_done_seen[snd_done_id] = 1'b1;
      if (snp_done_valid) begin
        snp_done_seen[snp_done_id] = 1'b1;
        snp_done_forwarded[snp_done_id]    = snp_done_fwd;
        snp_done_dirty_seen[snp_done_id]    = snp_done_dirty;
      end
      if (dat_done_valid) dat_done_seen[dat_done_tag] = 1'b1;
      if (evb_end_valid) evb_end_count[evb_end_id]++;
      if (dat_xfr_valid && dat_xfr_ready) begin
        automatic int tag = dat_xfr_flit[`BHN_DAT_TAG];
        automatic int beat = dat_xfr_flit[`BHN_DAT_BEAT];
        comp_data[tag][beat*256+:256] = dat_xfr_flit[`BHN_DAT_DATA];
        comp_node[tag] = dat_xfr_flit[`BHN_DAT_NODE];
        comp_state[tag] = dat_xfr_flit[`BHN_DAT_STATE];
        comp_status[tag] = dat_xfr_flit[`BHN_DAT_STATUS];
        comp_beats[tag]++;
      end
      if (snoop_err_valid)
        err_log.push_back({snoop_err_code, snoop_err_node, snoop_err_chan, snoop_err_addr});
      if (xfer_err_valid)
        err_log.push_back({xfer_err_code, xfer_err_node, xfer_err_chan, xfer_err_addr});
      if (mem_err_valid)
        err_log.push_back({mem_err_code, mem_err_node, mem_err_chan, mem_err_addr});
    end
  end

  // ==========================================================================
  // Event trace (+trace)
  // ==========================================================================
  bit trace_on;
  initial trace_on = $test$plusargs("trace");

  always @(posedge clk) begin
    if (rst_n && trace_on) begin
      if (mrd_valid && mrd_ready) $display("%0d mrd id %0d line %h", cycle, mrd_id, mrd_line);
      if (m_axi_arvalid && m_axi_arready)
        $display("%0d AR id %0d line %h", cycle, m_axi_arid, m_axi_araddr[47:6]);
      if (m_axi_awvalid && m_axi_awready)
        $display("%0d AW id %0d line %h", cycle, m_axi_awid, m_axi_awaddr[47:6]);
      if (m_axi_bvalid && m_axi_bready) $display("%0d B id %0d", cycle, m_axi_bid);
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) $display("%0d W last", cycle);
      if (trk_wbl_req_valid && trk_wbl_req_ready)
        $display("%0d trk wbl %0d line %h", cycle, trk_wbl_idx, trk_wbl_req_line);
      if (evb_wbl_req_valid && evb_wbl_req_ready)
        $display("%0d evb wbl %0d line %h", cycle, evb_wbl_idx, evb_wbl_req_line);
      if (trk_wbl_rel_valid) $display("%0d trk rel %0d", cycle, trk_wbl_rel_idx);
      if (evb_wbl_rel_valid) $display("%0d evb rel %0d", cycle, evb_wbl_rel_idx);
      if (wbl_commit_valid)
        $display("%0d commit wbl %0d tag %0d", cycle, wbl_commit_idx, dat_done_tag);
      if (evb_ins_valid)
        $display(
            "%0d evb ins id %0d line %h tgt %h e %0d",
            cycle,
            evb_new_id,
            evb_ins_line,
            evb_ins_tgt,
            evb_ins_owner_e
        );
      if (evb_end_valid) $display("%0d evb end %0d", cycle, evb_end_id);
      if (mrd_done_valid) $display("%0d mrd done %0d", cycle, mrd_done_id);
    end
  end

  // ==========================================================================
  // Coverage counts
  // ==========================================================================
  int cov_mrd_stall = 0;
  int cov_ar_wait = 0;
  int cov_aw_same_line = 0;
  int cov_wot_full = 0;
  int cov_wbl_full = 0;
  int cov_wbl_contend = 0;
  int cov_snp_stall = 0;
  int cov_evb_full = 0;
  int cov_r_interleave = 0;
  int r_last_id = -1;
  bit r_open;

  always @(posedge clk) begin
    if (rst_n) begin
      if (mrd_valid && !mrd_ready) cov_mrd_stall++;
      if (u_mem_port.u_mem_read.pend_valid_reg != 0) cov_ar_wait++;
      if ((u_mem_port.u_mem_write.cm_valid_reg & ~u_mem_port.u_mem_write.cm_ready) != 0)
        cov_aw_same_line++;
      if (u_mem_port.wot_full) cov_wot_full++;
      if (trk_wbl_req_valid && !trk_wbl_req_ready) cov_wbl_full++;
      if (trk_wbl_req_valid && evb_wbl_req_valid) cov_wbl_contend++;
      if (snp_cmd_valid && !snp_cmd_ready) cov_snp_stall++;
      if (evb_free_count == 0) cov_evb_full++;
      if (m_axi_rvalid && m_axi_rready) begin
        if (r_open && m_axi_rid != r_last_id) cov_r_interleave++;
        r_open    = !m_axi_rlast;
        r_last_id = m_axi_rid;
      end
    end
  end

  // ==========================================================================
  // Shared request ports
  // ==========================================================================
  bit mrd_busy;
  bit snd_busy;
  bit snp_busy;
  bit wbl_busy;
  bit release_busy;
  bit steer_busy;
  bit evb_busy;

  task automatic mrd_send(input int id, input logic [LINE_W-1:0] line);
    while (mrd_busy) @(posedge clk);
    mrd_busy = 1'b1;
    #1;
    mrd_valid = 1'b1;
    mrd_id    = id[TRK_W-1:0];
    mrd_line  = line;
    do @(posedge clk); while (!mrd_ready);
    #1;
    mrd_valid = 1'b0;
    mrd_busy  = 1'b0;
  endtask

  `include "xfer_drive.svh"

  task automatic wbl_reserve(input logic [LINE_W-1:0] line, output int idx);
    while (wbl_busy) @(posedge clk);
    wbl_busy = 1'b1;
    #1;
    trk_wbl_req_valid = 1'b1;
    trk_wbl_req_line  = line;
    do @(posedge clk); while (!trk_wbl_req_ready);
    idx = trk_wbl_idx;
    #1;
    trk_wbl_req_valid = 1'b0;
    wbl_busy          = 1'b0;
  endtask

  task automatic steer(input int tag, input int idx);
    while (steer_busy) @(posedge clk);
    steer_busy = 1'b1;
    #1;
    trk_steer_valid = 1'b1;
    trk_steer_tag   = tag[7:0];
    trk_steer_wbl   = idx[WBB_W-1:0];
    @(posedge clk);
    #1;
    trk_steer_valid = 1'b0;
    steer_busy      = 1'b0;
  endtask

  task automatic snp_send(input int id, input logic [2:0] op, input logic [NUM_CORES-1:0] tgt,
                          input logic [LINE_W-1:0] line, input bit dirty_ok);
    while (snp_busy) @(posedge clk);
    snp_busy = 1'b1;
    #1;
    snp_cmd_valid    = 1'b1;
    snp_cmd_id       = id[TRK_W-1:0];
    snp_cmd_op       = op;
    snp_cmd_tgt      = tgt;
    snp_cmd_addr     = {line, 6'd0};
    snp_cmd_rq_node  = CORE_W'($urandom);
    snp_cmd_rq_tag   = 8'($urandom);
    snp_cmd_dirty_ok = dirty_ok;
    do @(posedge clk); while (!snp_cmd_ready);
    #1;
    snp_cmd_valid = 1'b0;
    snp_busy      = 1'b0;
  endtask

  // ==========================================================================
  // Inbound RSP and DAT queues
  // ==========================================================================
  logic [`BHN_RSP_W-1:0] rsp_q[$];
  logic [`BHN_DAT_W-1:0] dat_q[$];

  // No line operation runs here, so inbound DAT is never held.
  always @(posedge clk) begin
    if (rst_n && !dat_in_ready) fail("inbound DAT held without a line operation");
  end

  always @(posedge clk) begin
    #1;
    sresp_valid  = 1'b0;
    dat_in_valid = 1'b0;
    if (rst_n && rsp_q.size() != 0) begin
      sresp_valid = 1'b1;
      sresp_flit  = rsp_q.pop_front();
    end
    if (rst_n && dat_q.size() != 0) begin
      dat_in_valid = 1'b1;
      dat_in_flit  = dat_q.pop_front();
    end
  end

  function automatic logic [`BHN_DAT_W-1:0] make_dat(input logic [2:0] op, input int node,
                                                     input int tag, input int beat,
                                                     input logic [255:0] data);
    logic [`BHN_DAT_W-1:0] flit;
    flit                = '0;
    flit[`BHN_DAT_OP]   = op;
    flit[`BHN_DAT_NODE] = node[5:0];
    flit[`BHN_DAT_TAG]  = tag[7:0];
    flit[`BHN_DAT_BEAT] = beat[0];
    flit[`BHN_DAT_DATA] = data;
    return flit;
  endfunction

  function automatic logic [`BHN_RSP_W-1:0] make_snp_resp(input int node, input int tag,
                                                          input bit fwd, input bit dirty);
    logic [`BHN_RSP_W-1:0] flit;
    flit                 = '0;
    flit[`BHN_RSP_OP]    = `BHN_RSP_SNP_RESP;
    flit[`BHN_RSP_NODE]  = node[5:0];
    flit[`BHN_RSP_TAG]   = tag[7:0];
    flit[`BHN_RSP_STATE] = `BHN_CS_I;
    flit[`BHN_RSP_FWD]   = fwd;
    flit[`BHN_RSP_DIRTY] = dirty;
    return flit;
  endfunction

  task automatic send_line(input logic [2:0] op, input int node, input int tag,
                           input logic [511:0] data);
    dat_q.push_back(make_dat(op, node, tag, 0, data[255:0]));
    idle(0, 6);
    dat_q.push_back(make_dat(op, node, tag, 1, data[511:256]));
  endtask

  // ==========================================================================
  // Core model: answers every snoop
  // ==========================================================================
  // The issuing thread leaves a plan per home tag naming the core that
  // forwards and the core that holds the line dirty, with its data.
  int           plan_fwd        [256];
  int           plan_dirty      [256];
  logic [511:0] plan_data       [256];
  int           plan_stray      [256];
  int           plan_twice      [256];
  int           snoops_seen = 0;

  task automatic core_answer(input int core, input int tag);
    bit fwd;
    bit dirty;
    fwd   = (plan_fwd[tag] == core);
    dirty = (plan_dirty[tag] == core);
    idle(1, 30);
    if (dirty && $urandom_range(0, 1) == 0) begin
      send_line(`BHN_DAT_SNP_DATA, core, tag, plan_data[tag]);
      idle(0, 10);
      rsp_q.push_back(make_snp_resp(core, tag, fwd, dirty));
    end else begin
      rsp_q.push_back(make_snp_resp(core, tag, fwd, dirty));
      if (dirty) begin
        idle(0, 10);
        send_line(`BHN_DAT_SNP_DATA, core, tag, plan_data[tag]);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && snp_snp_valid && snp_snp_ready) begin
      automatic logic [`BHN_SNP_W-1:0] flit = snp_snp_flit;
      automatic int tag = flit[`BHN_SNP_TAG];
      snoops_seen++;
      // Planned extra answers go ahead of the real ones
      if (plan_stray[tag] >= 0) rsp_q.push_back(make_snp_resp(plan_stray[tag], tag, 1'b1, 1'b0));
      if (plan_twice[tag] >= 0) rsp_q.push_back(make_snp_resp(plan_twice[tag], tag, 1'b0, 1'b0));
      plan_stray[tag] = -1;
      plan_twice[tag] = -1;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (flit[`BHN_SNP_TGT] >> c & 64'd1) begin
          automatic int core = c;
          fork
            core_answer(core, tag);
          join_none
        end
      end
    end
    #1;
    snp_snp_ready = ready_draw(stall_snp, 70);
    dat_xfr_ready = ready_draw(stall_dat, 80);
  end

  // ==========================================================================
  // AXI memory model
  // ==========================================================================
  // Reads take their data when the AR is accepted and writes land when the B
  // is sent, the widest window in which a missing hazard shows up.
  typedef struct packed {
    logic [7:0]   id;
    logic [41:0]  line;
    logic [511:0] data;
    logic [1:0]   err;
    logic         beat;
    int           due;
  } axi_op_t;

  axi_op_t         ar_q             [$];
  axi_op_t         aw_q             [$];
  axi_op_t         b_q              [$];
  logic    [511:0] w_q              [$];
  logic    [255:0] w_beat0;
  bit              w_has_beat0;
  int              r_sel = -1;
  bit              r_hold;
  int              b_sel = -1;
  bit              slow_b = 1'b0;
  int              axi_reads = 0;
  int              axi_writes = 0;
  bit              ar_manual = 1'b0;
  bit              b_hold = 1'b0;
  logic    [ 41:0] b_hold_line;

  // AXI events per line
  int              ar_seen          [logic [LINE_W-1:0]][$];
  int              aw_seen          [logic [LINE_W-1:0]][$];
  int              b_seen           [logic [LINE_W-1:0]][$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        automatic axi_op_t op;
        op.id = m_axi_arid;
        op.line = m_axi_araddr[47:6];
        op.data = mem_get(m_axi_araddr[47:6]);
        op.err = read_err_line.exists(m_axi_araddr[47:6]) ? read_err_line[m_axi_araddr[47:6]] :
            2'b00;
        op.beat = 1'b0;
        op.due = cycle + $urandom_range(8, 60);
        ar_q.push_back(op);
        axi_reads++;
        if (m_axi_araddr[5:0] != 0 || m_axi_arlen != 1 || m_axi_arsize != 5 ||
            m_axi_arburst != 1 || m_axi_arcache != 4'b0010) begin
          fail("AR attributes");
        end
      end
      r_hold = m_axi_rvalid && !m_axi_rready;
      if (m_axi_rvalid && m_axi_rready) begin
        if (ar_q[r_sel].beat) ar_q.delete(r_sel);
        else ar_q[r_sel].beat = 1'b1;
        r_sel = -1;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        automatic axi_op_t op;
        op.id   = m_axi_awid;
        op.line = m_axi_awaddr[47:6];
        op.err  = {1'b0, write_err_line.exists(m_axi_awaddr[47:6])};
        aw_q.push_back(op);
        if (m_axi_awaddr[5:0] != 0 || m_axi_awlen != 1 || m_axi_awsize != 5) fail("AW attributes");
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (!w_has_beat0) begin
          w_beat0     = m_axi_wdata;
          w_has_beat0 = 1'b1;
          if (m_axi_wlast) fail("WLAST on first beat");
        end else begin
          w_q.push_back({m_axi_wdata, w_beat0});
          w_has_beat0 = 1'b0;
          if (!m_axi_wlast) fail("WLAST missing on second beat");
        end
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        automatic axi_op_t op = aw_q.pop_front();
        op.data = w_q.pop_front();
        op.due  = cycle + (slow_b ? $urandom_range(40, 300) : $urandom_range(4, 40));
        b_q.push_back(op);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_seen[b_q[b_sel].line].push_back(cycle);
        if (b_q[b_sel].err == 2'b00) mem_model[b_q[b_sel].line] = b_q[b_sel].data;
        b_q.delete(b_sel);
        b_sel = -1;
        axi_writes++;
      end
    end

    #1;
    if (!ar_manual) m_axi_arready = ready_draw(stall_ar, 70);
    m_axi_awready = ready_draw(stall_aw, 70);
    m_axi_wready  = ready_draw(stall_w, 70);

    // R beats from any due read, so bursts of different IDs interleave
    if (!r_hold) begin
      r_sel = -1;
      for (int i = 0; i < ar_q.size(); i++) begin
        if (ar_q[i].due <= cycle && (r_sel < 0 || $urandom_range(0, 1) == 0)) r_sel = i;
      end
      if ($urandom_range(0, 3) == 0) r_sel = -1;
    end
    m_axi_rvalid = (r_sel >= 0);
    if (r_sel >= 0) begin
      m_axi_rid   = ar_q[r_sel].id;
      m_axi_rdata = ar_q[r_sel].beat ? ar_q[r_sel].data[511:256] : ar_q[r_sel].data[255:0];
      m_axi_rresp = ar_q[r_sel].err[ar_q[r_sel].beat] ? `BHN_AXI_SLVERR : `BHN_AXI_OKAY;
      m_axi_rlast = ar_q[r_sel].beat;
    end

    // B, oldest per ID
    if (b_sel < 0) begin
      for (int i = 0; i < b_q.size(); i++) begin
        automatic bit older = 1'b0;
        for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1'b1;
        if (b_hold && b_q[i].line == b_hold_line) continue;
        if (!older && b_q[i].due <= cycle && (b_sel < 0 || $urandom_range(0, 1) == 0)) b_sel = i;
      end
    end
    m_axi_bvalid = (b_sel >= 0);
    if (b_sel >= 0) begin
      m_axi_bid   = b_q[b_sel].id;
      m_axi_bresp = (b_q[b_sel].err != 2'b00) ? `BHN_AXI_SLVERR : `BHN_AXI_OKAY;
    end
  end

  // ==========================================================================
  // Tracker stand-in operations
  // ==========================================================================
  int reads_done = 0;
  int writes_done = 0;
  int releases_done = 0;
  int snoops_done = 0;
  int evicts_done = 0;
  int dirty_snoops = 0;
  int dirty_evicts = 0;

  task automatic op_read(input int id, input int slot, input bit expect_read_error);
    logic [LINE_W-1:0] line;
    logic [     511:0] want;
    int                node;
    logic [       1:0] state;
    logic [       1:0] status;
    line = pool[slot];
    want = expect_get(line);
    alt_valid[slot] = 1'b0;
    alt_used[slot] = 1'b0;
    read_on[slot] = 1'b1;
    mrd_done_seen[id] = 1'b0;
    mrd_send(id, line);
    while (!mrd_done_seen[id]) @(posedge clk);
    if (mrd_done_error[id] != expect_read_error)
      fail($sformatf("read %0d: error flag %0d", id, mrd_done_error[id]));
    node   = $urandom_range(0, NUM_CORES - 1);
    state  = ($urandom_range(0, 1) == 0) ? `BHN_CS_S : `BHN_CS_E;
    status = mrd_done_error[id] ? `BHN_ST_ERR : `BHN_ST_OK;
    comp_beats[id]    = 0;
    snd_done_seen[id] = 1'b0;
    snd_send(id, node, id, state, status);
    while (!snd_done_seen[id]) @(posedge clk);
    // The slot is released when its second beat is read, so the beats can
    // still be queued for egress.
    repeat (DRAIN_CYCLES) begin
      if (comp_beats[id] >= 2) break;
      @(posedge clk);
    end
    if (comp_beats[id] != 2) fail($sformatf("read %0d: %0d CompData beats", id, comp_beats[id]));
    if (comp_node[id] != node || comp_state[id] != state || comp_status[id] != status) begin
      fail($sformatf("read %0d: CompData header", id));
    end
    read_on[slot] = 1'b0;
    if (!expect_read_error && comp_data[id] != want && !(alt_valid[slot] && comp_data[id] == alt_data[slot])) begin
      fail($sformatf(
           "read %0d line %h: data mismatch, got %h want %h memory %h",
           id,
           line,
           comp_data[id][63:0],
           want[63:0],
           mem_get(
               line
           ) & 512'hffff_ffff_ffff_ffff
           ));
    end
    reads_done++;
  endtask

  task automatic op_write(input int id, input int slot);
    logic [LINE_W-1:0] line;
    logic [     511:0] data;
    int                idx;
    line = pool[slot];
    data = random_line_data();
    wbl_reserve(line, idx);
    steer(id, idx);
    if ($urandom_range(0, 9) == 0) begin
      idle(0, 5);
      wbl_release(idx);
      releases_done++;
      return;
    end
    dat_done_seen[id] = 1'b0;
    idle(1, 20);
    send_line(`BHN_DAT_WRITE_DATA, $urandom_range(0, NUM_CORES - 1), id, data);
    while (!dat_done_seen[id]) @(posedge clk);
    if (!write_err_line.exists(line)) expect_mem[line] = data;
    if (trace_on) $display("%0d expect %h = %h (write %0d)", cycle, line, data[63:0], id);
    writes_done++;
  endtask

  task automatic op_snoop(input int id, input int slot);
    logic [   LINE_W-1:0] line;
    logic [NUM_CORES-1:0] tgt;
    logic [          2:0] op;
    int                   owner;
    int                   idx;
    bit                   dirty_ok;
    line  = pool[slot];
    tgt   = '0;
    op    = 3'($urandom_range(0, 2));
    owner = $urandom_range(0, NUM_CORES - 1);
    plan_fwd[id]   = -1;
    plan_dirty[id] = -1;
    plan_data[id]  = random_line_data();
    if (op == `BHN_SNP_INV) begin
      repeat ($urandom_range(0, 4)) tgt[$urandom_range(0, NUM_CORES-1)] = 1'b1;
      if (tgt[owner] && $urandom_range(0, 1) == 0) plan_dirty[id] = owner;
    end else begin
      tgt[owner] = 1'b1;
      if ($urandom_range(0, 1) == 0) plan_fwd[id] = owner;
      if ($urandom_range(0, 1) == 0) plan_dirty[id] = owner;
    end
    dirty_ok = (plan_dirty[id] >= 0) || ($urandom_range(0, 3) == 0);
    if (dirty_ok) begin
      wbl_reserve(line, idx);
      steer(id, idx);
    end
    dat_done_seen[id] = 1'b0;
    snp_done_seen[id] = 1'b0;
    snp_send(id, op, tgt, line, dirty_ok);
    while (!snp_done_seen[id]) @(posedge clk);
    if (snp_done_forwarded[id] != (plan_fwd[id] >= 0) || snp_done_dirty_seen[id] != (plan_dirty[id] >= 0)) begin
      fail($sformatf(
           "snoop %0d: fwd %0d dirty %0d", id, snp_done_forwarded[id], snp_done_dirty_seen[id]));
    end
    if (plan_dirty[id] >= 0) begin
      if (!dat_done_seen[id]) fail($sformatf("snoop %0d: done before its data", id));
      expect_mem[line] = plan_data[id];
      if (trace_on)
        $display("%0d expect %h = %h (snoop %0d)", cycle, line, plan_data[id][63:0], id);
      dirty_snoops++;
    end else if (dirty_ok) begin
      wbl_release(idx);
    end
    snoops_done++;
  endtask

  // ==========================================================================
  // Pipeline stand-in: evictions
  // ==========================================================================
  int           evb_inflight = 0;

  // An eviction may also hit a line whose read is in flight, as a directory
  // eviction does after the read's early memory access. The read may then
  // return either the old data or the victim's dirty data, so one such eviction
  // is allowed per read.
  bit           read_on          [POOL_LINES];
  bit           evict_on         [POOL_LINES];
  bit           alt_valid        [POOL_LINES];
  bit           alt_used         [POOL_LINES];

  logic [511:0] alt_data         [POOL_LINES];

  task automatic op_evict(input int slot);
    logic [   LINE_W-1:0] line;
    logic [NUM_CORES-1:0] tgt;
    bit                   owner_e;
    int                   owner;
    int                   id;
    int                   tag;
    int                   ends;
    bit                   dirty;
    logic [        511:0] data;
    line    = pool[slot];
    tgt     = '0;
    owner_e = ($urandom_range(0, 1) == 0);
    owner   = $urandom_range(0, NUM_CORES - 1);
    data    = random_line_data();
    dirty   = owner_e && ($urandom_range(0, 1) == 0);
    if (owner_e) tgt[owner] = 1'b1;
    else repeat ($urandom_range(0, 3)) tgt[$urandom_range(0, NUM_CORES-1)] = 1'b1;
    while (evb_busy || evb_inflight >= EVB_ENTRIES) @(posedge clk);
    evb_busy = 1'b1;
    evb_inflight++;
    #1;
    evb_ins_valid   = 1'b1;
    evb_ins_line    = line;
    evb_ins_tgt     = tgt;
    evb_ins_owner_e = owner_e;
    @(posedge clk);
    id  = evb_new_id;
    tag = 128 + id;
    if (evb_new_line != line) fail("evb_new_line");
    plan_fwd[tag]   = -1;
    plan_dirty[tag] = dirty ? owner : -1;
    plan_data[tag]  = data;
    alt_data[slot]  = data;
    alt_valid[slot] = dirty;

    // The end pulse of the entry's previous use may be counted at this edge.
    #1;
    ends          = evb_end_count[id];
    evb_ins_valid = 1'b0;
    evb_busy      = 1'b0;
    @(posedge clk);
    if (!evb_valid[id] || evb_line[id*LINE_W+:LINE_W] != line) fail("evb entry export");
    while (evb_end_count[id] == ends) @(posedge clk);
    if (dirty) begin
      expect_mem[line] = data;
      if (trace_on) $display("%0d expect %h = %h (evict %0d)", cycle, line, data[63:0], id);
      dirty_evicts++;
    end
    evb_inflight--;
    evicts_done++;
  endtask

  // ==========================================================================
  // Random phase
  // ==========================================================================
  task automatic tracker_thread(input int id);
    int slot;
    int kind;
    repeat (OPS) begin
      idle(0, 8);
      lock_line(slot);
      kind = $urandom_range(0, 9);
      if (kind < 4) op_read(id, slot, 1'b0);
      else if (kind < 7) op_write(id, slot);
      else op_snoop(id, slot);
      while (evict_on[slot]) @(posedge clk);
      pool_lock[slot] = 1'b0;
    end
  endtask

  task automatic evict_thread();
    int slot;
    bit overlap;
    repeat (OPS) begin
      idle(0, 20);
      overlap = 1'b0;
      if ($urandom_range(0, 3) == 0) begin
        for (int i = 0; i < pool_used; i++) begin
          if (!overlap && read_on[i] && !evict_on[i] && !alt_used[i]) begin
            slot        = i;
            overlap     = 1'b1;
            alt_used[i] = 1'b1;
          end
        end
      end
      if (!overlap) lock_line(slot);
      evict_on[slot] = 1'b1;
      op_evict(slot);
      evict_on[slot] = 1'b0;
      if (!overlap) pool_lock[slot] = 1'b0;
    end

  endtask

  // ==========================================================================
  // Directed memory ordering cases
  // ==========================================================================
  int ar_total = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        ar_seen[m_axi_araddr[47:6]].push_back(cycle);
        ar_total++;
      end
      if (m_axi_awvalid && m_axi_awready) aw_seen[m_axi_awaddr[47:6]].push_back(cycle);
    end
  end

  // Reads ready together are issued in turn. Two reads wait behind held WB
  // lines and a stream of fresh reads keeps refilling the table. The watched
  // read is released only once the stream runs, and must then be issued
  // within one turn of the table.
  localparam PEND_ENTRIES = 4;
  localparam RR_STREAM = 8;
  localparam RR_LIMIT = 40;

  int rr_ready_total = -1;
  int rr_issue_total = -1;
  bit rr_stream_on;
  bit rr_watch = 1'b0;

  always @(posedge clk) begin
    if (rr_watch && m_axi_arvalid && m_axi_arready && m_axi_arid == 3 && rr_issue_total < 0) begin
      rr_issue_total = ar_total;
    end
  end

  task automatic rr_stream(input int id);
    while (rr_stream_on) op_read(id, id, 1'b0);
  endtask

  task automatic rr_slot();
    repeat (7) @(posedge clk);
    #1 m_axi_arready = 1'b1;
    @(posedge clk);
    #1 m_axi_arready = 1'b0;
  endtask

  task automatic read_rr_phase();
    int held_a;
    int held_b;
    int held_watched;
    int passed;
    wbl_reserve(pool[0], held_a);
    wbl_reserve(pool[1], held_b);
    wbl_reserve(pool[2], held_watched);
    ar_manual = 1'b1;
    #1 m_axi_arready = 1'b0;
    rr_stream_on = 1'b1;
    rr_watch     = 1'b1;

    // AR register, then table entries 0 to 3: held, stream, watched, held
    fork
      op_read(0, 3, 1'b0);
    join_none
    repeat (6) @(posedge clk);
    fork
      op_read(1, 0, 1'b0);
    join_none
    repeat (6) @(posedge clk);
    fork
      rr_stream(4);
    join_none
    repeat (6) @(posedge clk);
    fork
      op_read(3, 2, 1'b0);
    join_none
    repeat (6) @(posedge clk);
    fork
      op_read(2, 1, 1'b0);
    join_none
    repeat (6) @(posedge clk);
    for (int t = 1; t < RR_STREAM; t++) begin
      automatic int id = 4 + t;
      fork
        rr_stream(id);
      join_none
    end

    // One AR slot every eight cycles, so refills are ready at each slot
    repeat (3) rr_slot();
    if (rr_issue_total >= 0) fail("watched read issued while its line was held");
    wbl_release(held_watched);
    rr_ready_total = ar_total;
    while (rr_issue_total < 0 && ar_total - rr_ready_total < RR_LIMIT) rr_slot();
    passed = (rr_issue_total < 0 ? ar_total : rr_issue_total) - rr_ready_total;
    if (rr_issue_total < 0 || passed > PEND_ENTRIES) begin
      fail($sformatf("ready read waited through %0d other reads, bound %0d", passed, PEND_ENTRIES));
    end
    $display("round robin: watched read issued after %0d other reads", passed);

    rr_stream_on = 1'b0;
    rr_watch     = 1'b0;
    ar_manual    = 1'b0;
    wbl_release(held_a);
    wbl_release(held_b);
    wait fork;
  endtask

  // A second write of a line waits for the first one's B, and a read of the
  // line waits for both. B answers of the line are held meanwhile.
  task automatic write_order_phase();
    logic [LINE_W-1:0] line;
    logic [     511:0] first;
    logic [     511:0] second;
    int                idx;
    line        = pool[12];
    first       = random_line_data();
    second      = random_line_data();
    b_hold_line = line;
    b_hold      = 1'b1;
    aw_seen.delete(line);
    ar_seen.delete(line);
    b_seen.delete(line);

    wbl_reserve(line, idx);
    steer(20, idx);
    dat_done_seen[20] = 1'b0;
    send_line(`BHN_DAT_WRITE_DATA, 1, 20, first);
    while (!dat_done_seen[20]) @(posedge clk);
    while (aw_seen[line].size() == 0) @(posedge clk);
    repeat (40) @(posedge clk);

    wbl_reserve(line, idx);
    steer(21, idx);
    dat_done_seen[21] = 1'b0;
    send_line(`BHN_DAT_WRITE_DATA, 2, 21, second);
    while (!dat_done_seen[21]) @(posedge clk);
    expect_mem[line] = second;
    fork
      op_read(22, 12, 1'b0);
    join_none

    repeat (150) @(posedge clk);
    if (aw_seen[line].size() != 1) begin
      fail($sformatf("%0d writes of one line sent before the first B", aw_seen[line].size()));
    end
    if (ar_seen[line].size() != 0) fail("read of a written line sent before the writes' B");

    b_hold = 1'b0;
    wait fork;
    if (aw_seen[line].size() != 2 || b_seen[line].size() != 2 || ar_seen[line].size() != 1) begin
      fail($sformatf(
           "line events: %0d AW, %0d B, %0d AR",
           aw_seen[line].size(),
           b_seen[line].size(),
           ar_seen[line].size()
           ));
    end else begin
      if (aw_seen[line][1] <= b_seen[line][0]) fail("second write sent before the first B");
      if (ar_seen[line][0] <= b_seen[line][1]) fail("read sent before the second write's B");
    end
    if (mem_get(line) != second) fail("memory does not hold the second write");
  endtask

  // ==========================================================================
  // Directed error cases
  // ==========================================================================
  task automatic expect_error(input logic [3:0] code, input logic [47:0] addr, input string what);
    int found;
    int waited;
    waited = 0;
    while (err_log.size() == 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    found = 0;
    foreach (err_log[i]) if (err_log[i].code == code && err_log[i].addr == addr) found++;
    if (found != 1 || err_log.size() != 1) begin
      fail($sformatf("%s: %0d events, %0d with code %0d", what, err_log.size(), found, code));
    end
    err_log.delete();
  endtask

  task automatic error_phase();
    int slot;
    int idx;
    logic [LINE_W-1:0] line;
    err_log.delete();

    // SnpResp nobody waits for
    rsp_q.push_back(make_snp_resp(3, 1, 1'b0, 1'b0));
    expect_error(`BHN_ERR_UNEXP_RSP, 48'd0, "stray SnpResp");

    // A snoop of cores 1 and 2 also answered by core 5 and twice by core 1.
    // Both extra answers are logged, and neither is counted.
    begin
      logic [NUM_CORES-1:0] tgt;
      int                   logged;
      int                   waited;
      bit                   nodes [NUM_CORES];
      tgt              = '0;
      tgt[1]           = 1'b1;
      tgt[2]           = 1'b1;
      plan_fwd[0]      = -1;
      plan_dirty[0]    = -1;
      plan_stray[0]    = 5;
      plan_twice[0]    = 1;
      snp_done_seen[0] = 1'b0;
      snp_send(0, `BHN_SNP_INV, tgt, pool[1], 1'b0);
      waited = 0;
      while (!snp_done_seen[0] && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      if (!snp_done_seen[0]) fail("snoop with extra answers never done");
      if (snp_done_forwarded[0]) fail("answer of a core not snooped was counted");
      repeat (40) @(posedge clk);
      logged = 0;
      foreach (err_log[i]) begin
        if (err_log[i].code == `BHN_ERR_UNEXP_RSP && err_log[i].chan == 2'd1) begin
          logged++;
          if (err_log[i].node < NUM_CORES) nodes[err_log[i].node] = 1'b1;
        end
      end
      if (logged != 2 || err_log.size() != 2 || !nodes[5] || !nodes[1]) begin
        fail($sformatf("extra snoop answers: %0d events, %0d UNEXP_RSP", err_log.size(), logged));
      end
      err_log.delete();
    end

    // Unsteered DAT and inbound CompData
    dat_q.push_back(make_dat(`BHN_DAT_WRITE_DATA, 2, 5, 0, '0));
    expect_error(`BHN_ERR_UNEXP_DAT, 48'd0, "unsteered WriteData");
    dat_q.push_back(make_dat(`BHN_DAT_COMP_DATA, 2, 5, 0, '0));
    expect_error(`BHN_ERR_UNEXP_DAT, 48'd0, "inbound CompData");

    // Dirty data from the holder of a shared victim. No WB line was steered,
    // so both beats are dropped and logged, and the entry still ends.
    begin
      int id;
      int ends;
      int waited;
      int dropped;
      while (evb_busy || evb_inflight >= EVB_ENTRIES) @(posedge clk);
      #1;
      evb_ins_valid   = 1'b1;
      evb_ins_line    = pool[2];
      evb_ins_tgt     = '0;
      evb_ins_tgt[1]  = 1'b1;
      evb_ins_owner_e = 1'b0;
      @(posedge clk);
      id                 = evb_new_id;
      plan_fwd[128+id]   = -1;
      plan_dirty[128+id] = 1;
      plan_data[128+id]  = random_line_data();
      #1;
      evb_ins_valid = 1'b0;
      ends          = evb_end_count[id];
      waited        = 0;
      while (evb_end_count[id] == ends && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (evb_end_count[id] == ends) fail("shared victim answered dirty never ended");
      repeat (60) @(posedge clk);
      dropped = 0;
      foreach (err_log[i]) if (err_log[i].code == `BHN_ERR_UNEXP_DAT) dropped++;
      if (dropped != 2 || err_log.size() != 2) begin
        fail($sformatf(
             "shared victim answered dirty: %0d events, %0d dropped beats", err_log.size(), dropped
             ));
      end
      err_log.delete();
    end

    // Read errors, logged once each
    slot = 0;
    line = pool[slot];
    for (int mask = 1; mask < 4; mask++) begin
      read_err_line[line] = 2'(mask);
      op_read(0, slot, 1'b1);
      expect_error(`BHN_ERR_AXI_READ, {line, 6'd0}, $sformatf("read SLVERR mask %0d", mask));
    end
    read_err_line.delete(line);

    // Memory write error
    slot = 1;
    line = pool[slot];
    write_err_line[line] = 1'b1;
    wbl_reserve(line, idx);
    steer(1, idx);
    dat_done_seen[1] = 1'b0;
    send_line(`BHN_DAT_WRITE_DATA, 4, 1, random_line_data());
    while (!dat_done_seen[1]) @(posedge clk);
    expect_error(`BHN_ERR_AXI_WRITE, {line, 6'd0}, "write SLVERR");
    write_err_line.delete(line);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    // A small pool makes requests meet on a line, and a large one fills the
    // tables.
    pool_used = $urandom_range(6, POOL_LINES);
    if ($value$plusargs("pool=%d", pool_used)) $display("pool of %0d lines", pool_used);

    for (int i = 0; i < POOL_LINES; i++) begin
      pool[i]      = ({$urandom, 10'($urandom)} & ~42'hf) | 42'(i);
      pool_lock[i] = 1'b0;
    end
    for (int t = 0; t < 256; t++) begin
      plan_stray[t] = -1;
      plan_twice[t] = -1;
    end
    // Half of the seeds answer writes slowly, so the write table fills.
    slow_b = $urandom_range(0, 1);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    fork
      begin
        for (int t = 0; t < TRACKERS; t++) begin
          automatic int id = t;
          fork
            tracker_thread(id);
          join_none
        end
        for (int e = 0; e < EVICT_THREADS; e++) begin
          fork
            evict_thread();
          join_none
        end
        wait fork;
      end
    join

    if (err_log.size() != 0) fail($sformatf("%0d unexpected error events", err_log.size()));

    // Drain and compare memory
    begin
      int waited = 0;
      while ((u_mem_port.u_wb_buffer.valid_reg != 0 || u_mem_port.u_write_order.valid_reg != 0 ||
              b_q.size() != 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
    end
    repeat (20) @(posedge clk);
    if (u_mem_port.u_write_order.valid_reg != 0) fail("writes still awaiting B");
    if (u_mem_port.u_wb_buffer.valid_reg != 0) fail("WB lines still held");
    if (evb_valid != 0) fail("eviction entries still held");
    foreach (pool[i]) begin
      if (mem_get(pool[i]) != expect_get(pool[i]))
        fail($sformatf("memory line %h differs", pool[i]));
    end

    read_rr_phase();
    write_order_phase();
    if (err_log.size() != 0)
      fail($sformatf("%0d error events in the ordering cases", err_log.size()));
    error_phase();

    $display("reads %0d writes %0d releases %0d snoops %0d (dirty %0d) evictions %0d (dirty %0d)",
             reads_done, writes_done, releases_done, snoops_done, dirty_snoops, evicts_done,
             dirty_evicts);
    $display("AXI reads %0d writes %0d, SNP flits %0d, cycles %0d", axi_reads, axi_writes,
             snoops_seen, cycle);
    $display(
        "cycles with: read stall %0d, reads waiting on writes %0d, writes held for an older write %0d",
        cov_mrd_stall, cov_ar_wait, cov_aw_same_line);
    $display("  write table full %0d, WB lines full %0d, WB port contention %0d", cov_wot_full,
             cov_wbl_full, cov_wbl_contend);
    $display("  snoop command stall %0d, eviction buffer full %0d, R interleaved %0d",
             cov_snp_stall, cov_evb_full, cov_r_interleave);
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
