// ============================================================================
// tb_top.sv : top-level testbench for the home node slice
// ============================================================================

// The models run as class methods in the clocked process and update their
// own state with blocking assignments. The module is named tb for the run
// scripts. Register reads keep only the fields a check needs.
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
`include "bhn_defs.vh"

module tb;
  import bhn_tb_pkg::*;

  // ==========================================================================
  // Build selection (0 large, 1 small, 2 proof)
  // ==========================================================================
  parameter int  BUILD            = 0;
  parameter int  PROOF_SHARER_FMT = 0;

  localparam int NUM_CORES        = (BUILD == 0) ? 64   : (BUILD == 1) ? 16   : 4;
  localparam int SETS             = (BUILD == 0) ? 2048 : (BUILD == 1) ? 1024 : 2;
  localparam int WAYS             = (BUILD == 0) ? 16   : (BUILD == 1) ? 8    : 2;
  localparam int SHARER_FMT       = (BUILD == 0) ? 0    : (BUILD == 1) ? 1    : PROOF_SHARER_FMT;
  localparam int TRACKERS         = (BUILD == 0) ? 64   : (BUILD == 1) ? 24   : 4;
  localparam int RQ_ENTRIES       = (BUILD == 0) ? 64   : (BUILD == 1) ? 8    : 2;
  localparam int EVB_ENTRIES      = (BUILD == 0) ? 8    : (BUILD == 1) ? 4    : 2;
  localparam int WBB_LINES        = (BUILD == 0) ? 16   : (BUILD == 1) ? 8    : 2;
  localparam int WOT_ENTRIES      = (BUILD == 0) ? 32   : (BUILD == 1) ? 16   : 2;
  localparam int ACK_ENTRIES      = (BUILD == 0) ? 16   : (BUILD == 1) ? 8    : 2;
  localparam int EVQ_ENTRIES      = (BUILD == 0) ? 4    : (BUILD == 1) ? 4    : 2;
  localparam int DIR_BANKS        = (BUILD == 0) ? 8    : (BUILD == 1) ? 4    : 1;
  localparam int DMA_ENTRIES      = (BUILD == 2) ? 2    : 4;
  localparam int SET_W            = $clog2(SETS);

  // ==========================================================================
  // Clock, reset and straps
  // ==========================================================================
  logic         clk;
  logic         rst_n;
  logic   [2:0] slice_id;
  longint       cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Slice ports
  // ==========================================================================
  logic                  s_req_valid;
  logic [`BHN_REQ_W-1:0] s_req_flit;
  logic                  s_req_credit;
  logic                  s_rsp_valid;
  logic [`BHN_RSP_W-1:0] s_rsp_flit;
  logic                  s_rsp_credit;
  logic                  s_dat_valid;
  logic [`BHN_DAT_W-1:0] s_dat_flit;
  logic                  s_dat_credit;
  logic                  m_snp_valid;
  logic [`BHN_SNP_W-1:0] m_snp_flit;
  logic                  m_snp_credit;
  logic                  m_rsp_valid;
  logic [`BHN_RSP_W-1:0] m_rsp_flit;
  logic                  m_rsp_credit;
  logic                  m_dat_valid;
  logic [`BHN_DAT_W-1:0] m_dat_flit;
  logic                  m_dat_credit;

  logic [           7:0] m_axi_awid;
  logic [          47:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic                  m_axi_awlock;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic [           3:0] m_axi_awqos;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [         255:0] m_axi_wdata;
  logic [          31:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [           7:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [           7:0] m_axi_arid;
  logic [          47:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic                  m_axi_arlock;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic [           3:0] m_axi_arqos;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [           7:0] m_axi_rid;
  logic [         255:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;

  logic [           7:0] s_axi_awid;
  logic [          47:0] s_axi_awaddr;
  logic [           7:0] s_axi_awlen;
  logic [           2:0] s_axi_awsize;
  logic [           1:0] s_axi_awburst;
  logic                  s_axi_awlock;
  logic [           3:0] s_axi_awcache;
  logic [           2:0] s_axi_awprot;
  logic [           3:0] s_axi_awqos;
  logic                  s_axi_awvalid;
  logic                  s_axi_awready;
  logic [         255:0] s_axi_wdata;
  logic [          31:0] s_axi_wstrb;
  logic                  s_axi_wlast;
  logic                  s_axi_wvalid;
  logic                  s_axi_wready;
  logic [           7:0] s_axi_bid;
  logic [           1:0] s_axi_bresp;
  logic                  s_axi_bvalid;
  logic                  s_axi_bready;
  logic [           7:0] s_axi_arid;
  logic [          47:0] s_axi_araddr;
  logic [           7:0] s_axi_arlen;
  logic [           2:0] s_axi_arsize;
  logic [           1:0] s_axi_arburst;
  logic                  s_axi_arlock;
  logic [           3:0] s_axi_arcache;
  logic [           2:0] s_axi_arprot;
  logic [           3:0] s_axi_arqos;
  logic                  s_axi_arvalid;
  logic                  s_axi_arready;
  logic [           7:0] s_axi_rid;
  logic [         255:0] s_axi_rdata;
  logic [           1:0] s_axi_rresp;
  logic                  s_axi_rlast;
  logic                  s_axi_rvalid;
  logic                  s_axi_rready;

  logic                  s_apb_psel;
  logic                  s_apb_penable;
  logic                  s_apb_pwrite;
  logic [          11:0] s_apb_paddr;
  logic [          31:0] s_apb_pwdata;
  logic [           3:0] s_apb_pstrb;
  logic [           2:0] s_apb_pprot;
  logic [          31:0] s_apb_prdata;
  logic                  s_apb_pready;
  logic                  s_apb_pslverr;
  logic                  irq;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  bhn_top #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .SHARER_FMT (SHARER_FMT),
      .TRACKERS   (TRACKERS),
      .RQ_ENTRIES (RQ_ENTRIES),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WBB_LINES  (WBB_LINES),
      .WOT_ENTRIES(WOT_ENTRIES),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVQ_ENTRIES(EVQ_ENTRIES),
      .DIR_BANKS  (DIR_BANKS),
      .DMA_ENTRIES(DMA_ENTRIES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (slice_id),
      .s_req_valid  (s_req_valid),
      .s_req_flit   (s_req_flit),
      .s_req_credit (s_req_credit),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_flit   (s_rsp_flit),
      .s_rsp_credit (s_rsp_credit),
      .s_dat_valid  (s_dat_valid),
      .s_dat_flit   (s_dat_flit),
      .s_dat_credit (s_dat_credit),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_snp_credit (m_snp_credit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (m_rsp_flit),
      .m_rsp_credit (m_rsp_credit),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (m_dat_flit),
      .m_dat_credit (m_dat_credit),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot (s_axi_awprot),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot (s_axi_arprot),
      .s_axi_arqos  (s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq          (irq)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  bhn_cfg cfg;
  bhn_env env;
  bit     in_reset;
  bit     models_on;
  longint max_cycles;
  bit     wd_fired;

  function automatic void build_cfg();
    int value;
    cfg            = new;
    cfg.build      = BUILD;
    cfg.sharer_fmt = SHARER_FMT;
    cfg.num_cores  = NUM_CORES;
    cfg.sets       = SETS;
    cfg.ways       = WAYS;
    cfg.set_w      = SET_W;
    cfg.trackers   = TRACKERS;
    cfg.slice_id   = 3;
    cfg.max_reads  = (BUILD == 0) ? 1 : 2;

    // run-time knobs
    if ($value$plusargs("SLICE_ID=%d", value))   cfg.slice_id   = value;
    if ($value$plusargs("MESH_LAT=%d", value))   cfg.mesh_lat   = value;
    if ($value$plusargs("CREDIT_LAT=%d", value)) cfg.credit_lat = value;
    if ($value$plusargs("MEM_LAT=%d", value))    cfg.mem_lat    = value;
    if ($value$plusargs("WD_LIMIT=%d", value))   cfg.wd_limit   = value;
  endfunction

  // ==========================================================================
  // Models run once per cycle on the values sampled at the edge
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (env != null && models_on) begin
      env.now       = cycle;
      env.sb.now    = cycle;
      env.sb.tx.now = cycle;
      if (!rst_n) begin
        if (!in_reset) env.reset();
        in_reset = 1'b1;
        drive_idle();
      end else begin
        in_reset = 1'b0;
        foreach (env.cores[i]) env.cores[i].now = cycle;

        // models, mesh first
        env.mesh.tick(cycle, s_req_credit, s_rsp_credit, s_dat_credit, m_snp_valid, m_snp_flit,
                      m_rsp_valid, m_rsp_flit, m_dat_valid, m_dat_flit);
        foreach (env.cores[i]) env.cores[i].tick(cycle);
        env.mesh.drive();
        env.mem.tick(cycle, m_axi_arvalid, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                     m_axi_arburst, m_axi_rready, m_axi_awvalid, m_axi_awid, m_axi_awaddr,
                     m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_wvalid, m_axi_wdata,
                     m_axi_wstrb, m_axi_wlast, m_axi_bready);
        env.dma.tick(cycle, s_axi_arready, s_axi_awready, s_axi_wready, s_axi_rvalid, s_axi_rid,
                     s_axi_rdata, s_axi_rresp, s_axi_rlast, s_axi_bvalid, s_axi_bid, s_axi_bresp);

        // slice inputs for the next cycle
        s_req_valid   <= env.mesh.o_req_valid;
        s_req_flit    <= env.mesh.o_req_flit;
        s_rsp_valid   <= env.mesh.o_rsp_valid;
        s_rsp_flit    <= env.mesh.o_rsp_flit;
        s_dat_valid   <= env.mesh.o_dat_valid;
        s_dat_flit    <= env.mesh.o_dat_flit;
        m_snp_credit  <= env.mesh.o_snp_credit;
        m_rsp_credit  <= env.mesh.o_rsp_credit;
        m_dat_credit  <= env.mesh.o_dat_credit;
        m_axi_arready <= env.mem.o_arready;
        m_axi_awready <= env.mem.o_awready;
        m_axi_wready  <= env.mem.o_wready;
        m_axi_rvalid  <= env.mem.o_rvalid;
        m_axi_rid     <= 8'(env.mem.o_rid);
        m_axi_rdata   <= env.mem.o_rdata;
        m_axi_rresp   <= env.mem.o_rresp;
        m_axi_rlast   <= env.mem.o_rlast;
        m_axi_bvalid  <= env.mem.o_bvalid;
        m_axi_bid     <= 8'(env.mem.o_bid);
        m_axi_bresp   <= env.mem.o_bresp;
        drive_dma();

        // progress watchdog
        if (!wd_fired && !env.settled() && (cycle - env.last_move() > longint'(cfg.wd_limit))) begin
          wd_fired = 1'b1;
          env.sb.error($sformatf("watchdog: no progress for %0d cycles\n%s", cfg.wd_limit,
                                 env.pending_text()));
        end
      end

      if (cycle > max_cycles && !wd_fired) begin
        wd_fired = 1'b1;
        env.sb.error($sformatf("cycle limit %0d reached", max_cycles));
      end
    end
  end

  task automatic drive_idle();
    s_req_valid   <= 1'b0;
    s_req_flit    <= '0;
    s_rsp_valid   <= 1'b0;
    s_rsp_flit    <= '0;
    s_dat_valid   <= 1'b0;
    s_dat_flit    <= '0;
    m_snp_credit  <= 1'b0;
    m_rsp_credit  <= 1'b0;
    m_dat_credit  <= 1'b0;
    m_axi_arready <= 1'b0;
    m_axi_awready <= 1'b0;
    m_axi_wready  <= 1'b0;
    m_axi_rvalid  <= 1'b0;
    m_axi_rid     <= '0;
    m_axi_rdata   <= '0;
    m_axi_rresp   <= '0;
    m_axi_rlast   <= 1'b0;
    m_axi_bvalid  <= 1'b0;
    m_axi_bid     <= '0;
    m_axi_bresp   <= '0;
    s_axi_arvalid <= 1'b0;
    s_axi_awvalid <= 1'b0;
    s_axi_wvalid  <= 1'b0;
    s_axi_rready  <= 1'b0;
    s_axi_bready  <= 1'b0;
  endtask

  // DMA master outputs. An idle channel keeps its payload, and AxCACHE, AxPROT
  // and AxQOS change with each transaction because the slave ignores them.
  task automatic drive_dma();
    s_axi_arvalid <= env.dma.o_arvalid;
    s_axi_awvalid <= env.dma.o_awvalid;
    s_axi_wvalid  <= env.dma.o_wvalid;
    s_axi_rready  <= env.dma.o_rready;
    s_axi_bready  <= env.dma.o_bready;
    if (env.dma.o_arvalid) begin
      s_axi_arid    <= 8'(env.dma.o_ar.id);
      s_axi_araddr  <= env.dma.o_ar.addr;
      s_axi_arlen   <= 8'(env.dma.o_ar.len);
      s_axi_arsize  <= 3'(env.dma.o_ar.size);
      s_axi_arburst <= env.dma.o_ar.burst;
      s_axi_arlock  <= env.dma.o_ar.lock;
      s_axi_arcache <= 4'(env.dma.o_ar.num);
      s_axi_arprot  <= 3'(env.dma.o_ar.num);
      s_axi_arqos   <= 4'(env.dma.o_ar.num);
    end
    if (env.dma.o_awvalid) begin
      s_axi_awid    <= 8'(env.dma.o_aw.id);
      s_axi_awaddr  <= env.dma.o_aw.addr;
      s_axi_awlen   <= 8'(env.dma.o_aw.len);
      s_axi_awsize  <= 3'(env.dma.o_aw.size);
      s_axi_awburst <= env.dma.o_aw.burst;
      s_axi_awlock  <= env.dma.o_aw.lock;
      s_axi_awcache <= 4'(env.dma.o_aw.num);
      s_axi_awprot  <= 3'(env.dma.o_aw.num);
      s_axi_awqos   <= 4'(env.dma.o_aw.num);
    end
    if (env.dma.o_wvalid) begin
      s_axi_wdata <= env.dma.o_wdata;
      s_axi_wstrb <= env.dma.o_wstrb;
      s_axi_wlast <= env.dma.o_wlast;
    end
  endtask

  // ==========================================================================
  // Interface checks on the slice outputs
  // ==========================================================================
  // AXI payload held until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=>
        m_axi_arvalid && $stable(m_axi_araddr) && $stable(m_axi_arid))
  else env.sb.error("AR changed before it was taken");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=>
        m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awid))
  else env.sb.error("AW changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=>
        m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast))
  else env.sb.error("W changed before it was taken");

  // Known control and flit headers
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({m_snp_valid, m_rsp_valid, m_dat_valid, s_req_credit, s_rsp_credit,
                   s_dat_credit, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready,
                   m_axi_bready, s_axi_arready, s_axi_awready, s_axi_wready, s_axi_rvalid,
                   s_axi_bvalid, irq}))
  else env.sb.error("control output unknown after reset");

  a_snp_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_snp_valid |-> !$isunknown(m_snp_flit))
  else env.sb.error("SNP flit with unknown bits");

  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rsp_valid |-> !$isunknown(m_rsp_flit))
  else env.sb.error("RSP flit with unknown bits");

  a_dat_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_dat_valid |-> !$isunknown({m_dat_flit[`BHN_DAT_OP], m_dat_flit[`BHN_DAT_NODE],
                                   m_dat_flit[`BHN_DAT_TAG], m_dat_flit[`BHN_DAT_BEAT],
                                   m_dat_flit[`BHN_DAT_STATUS], m_dat_flit[`BHN_DAT_STATE]}))
  else env.sb.error("DAT flit header with unknown bits");

  // Quiet ports in reset
  // The check waits until reset has been sampled on two edges, so every
  // register of the slice has seen it.
  int reset_edges;
  always @(posedge clk) reset_edges <= rst_n ? 0 : ((reset_edges < 2) ? reset_edges + 1 : 2);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && (reset_edges == 2) |->
      !(s_req_credit || s_rsp_credit || s_dat_credit || m_snp_valid || m_rsp_valid ||
        m_dat_valid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || s_axi_awready ||
        s_axi_wready || s_axi_arready || s_axi_rvalid || s_axi_bvalid || s_apb_pready))
  else env.sb.error("slice output active while held in reset");

  // ==========================================================================
  // APB driver
  // ==========================================================================
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    s_apb_psel    <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite  <= write;
    s_apb_paddr   <= addr;
    s_apb_pwdata  <= wdata;
    s_apb_pstrb   <= write ? strb : 4'h0;
    s_apb_pprot   <= 3'b000;

    @(posedge clk);
    s_apb_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_apb_pready && waited < 64);

    if (!s_apb_pready) env.sb.error($sformatf("APB access to %h never completed", addr));
    rdata  = s_apb_prdata;
    slverr = s_apb_pslverr;
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf);
    logic [31:0] read_data;
    bit          slverr;
    apb_access(1'b1, addr, data, strb, read_data, slverr);
    if (slverr) env.sb.error($sformatf("APB write %h answered PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr) env.sb.error($sformatf("APB read %h answered PSLVERR", addr));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    if ((data & mask) !== (expected & mask))
      env.sb.error($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, expected,
                             mask));
  endtask

  // ==========================================================================
  // DMA master
  // ==========================================================================
  task automatic dma_wait(bhn_dma_txn txn, int limit = 100000);
    longint from;
    from = cycle;
    while (!txn.done) begin
      @(posedge clk);
      if (wd_fired || (cycle - from > longint'(limit))) begin
        env.sb.error($sformatf("%s not answered after %0d cycles", txn.text(), cycle - from));
        break;
      end
    end
  endtask

  // Wait until the master has nothing queued or open
  task automatic dma_drain(int limit = 200000);
    longint from;
    from = cycle;
    while (!env.dma.idle()) begin
      @(posedge clk);
      if (wd_fired || (cycle - from > longint'(limit))) begin
        env.sb.error($sformatf("DMA master still busy after %0d cycles", cycle - from));
        break;
      end
    end
  endtask

  // ==========================================================================
  // Common test steps
  // ==========================================================================
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset(int cycles = 8);
    rst_n         <= 1'b0;
    s_apb_psel    <= 1'b0;
    s_apb_penable <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Wait for initialization, seen as STATUS.init_done
  task automatic wait_init();
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      apb_read(12'h008, status);
      polls++;
    end while (!status[0] && polls < 2000);
    if (!status[0]) env.sb.error("STATUS.init_done never set");
  endtask

  // Idle models alone are not enough, because the slice holds WriteData and
  // SnpData for a while before its AW. The wait also needs a B response for
  // every dirty line sent home.
  localparam int IDLE_QUIET = 16;
  localparam int HOME_LIMIT = 5000;

  task automatic wait_idle(int limit = 200000);
    longint start;
    int     quiet;
    int     owed_for;
    start    = cycle;
    quiet    = 0;
    owed_for = 0;
    while (quiet < IDLE_QUIET) begin
      @(posedge clk);
      if (env.idle() && (env.mem.landed >= env.mesh.home_lines)) quiet++;
      else quiet = 0;

      // dirty lines that never reach memory
      if (env.idle() && (env.mem.landed < env.mesh.home_lines)) owed_for++;
      else owed_for = 0;
      if (owed_for > HOME_LIMIT) begin
        env.sb.error($sformatf(
            "%0d dirty lines sent home, %0d written to memory, nothing moved for %0d cycles",
            env.mesh.home_lines, env.mem.landed, HOME_LIMIT));
        break;
      end

      if (wd_fired || env.sb.errors > env.sb.max_errors) break;
      if (cycle - start > longint'(limit)) begin
        env.sb.error($sformatf("not idle after %0d cycles\n%s", limit, env.pending_text()));
        break;
      end
    end
  endtask

  task automatic drain_and_check();
    wait_idle();
    env.flush_all();
    wait_idle();
    env.check_memory();
  endtask

  task automatic check_error_log_clear();
    logic [31:0] info;
    apb_read(12'h020, info);
    if (info[0])
      env.sb.error($sformatf("error log holds code %0d node %0d channel %0d", info[5:2],
                             info[11:6], info[13:12]));
  endtask

  // Counters against the scoreboard
  task automatic check_counters();
    logic [31:0] count;
    apb_read(12'h040, count);
    if (count != 32'(env.sb.fills))
      env.sb.error($sformatf("CNT_FILLS %0d, the cores received %0d lines", count, env.sb.fills));

    apb_read(12'h044, count);
    if (count != 32'(env.sb.retries))
      env.sb.error($sformatf("CNT_RETRIES %0d, the cores received %0d RetryAck", count,
                             env.sb.retries));

    apb_read(12'h04c, count);
    if (count < 32'(env.sb.evict_snoops))
      env.sb.error($sformatf("CNT_EVICTIONS %0d below %0d eviction snoops", count,
                             env.sb.evict_snoops));
  endtask

  // ==========================================================================
  // Memory port attributes
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && env != null) begin
      if (m_axi_arvalid && ((m_axi_arlock != 1'b0) || (m_axi_arcache != 4'b0010) ||
                            (m_axi_arprot != 3'b000) || (m_axi_arqos != 4'h0)))
        env.sb.error($sformatf("AR lock %b cache %b prot %b qos %h", m_axi_arlock, m_axi_arcache,
                               m_axi_arprot, m_axi_arqos));
      if (m_axi_awvalid && ((m_axi_awlock != 1'b0) || (m_axi_awcache != 4'b0010) ||
                            (m_axi_awprot != 3'b000) || (m_axi_awqos != 4'h0)))
        env.sb.error($sformatf("AW lock %b cache %b prot %b qos %h", m_axi_awlock, m_axi_awcache,
                               m_axi_awprot, m_axi_awqos));
    end
  end

  // ==========================================================================
  // Arrival order of one line at the slice ports
  // ==========================================================================
  // An ordering test reads here the first cycle in which each REQ (key source
  // * 32 + opcode) and RSP (key node * 16 + opcode) of the watched line entered
  // the slice, to show that its race took place.
  bit     watch_on;
  line_t  watch_line;
  longint watch_req [int];
  longint watch_rsp [int];

  task automatic watch(line_t line);
    watch_req.delete();
    watch_rsp.delete();
    watch_line = line;
    watch_on   = 1'b1;
  endtask

  always @(posedge clk) begin
    if (watch_on && rst_n) begin
      logic [47:0] addr;
      int          key;
      if (s_req_valid) begin
        addr = s_req_flit[`BHN_REQ_ADDR];
        key  = 32 * int'(s_req_flit[`BHN_REQ_SRC]) + int'(s_req_flit[`BHN_REQ_OP]);
        if ((addr[47:6] == watch_line) && !watch_req.exists(key)) watch_req[key] = cycle;
      end
      if (s_rsp_valid) begin
        addr = s_rsp_flit[`BHN_RSP_ADDR];
        key  = 16 * int'(s_rsp_flit[`BHN_RSP_NODE]) + int'(s_rsp_flit[`BHN_RSP_OP]);
        if ((addr[47:6] == watch_line) && !watch_rsp.exists(key)) watch_rsp[key] = cycle;
      end
    end
  end

  // ==========================================================================
  // Messages to one core at the slice ports
  // ==========================================================================
  // A race test reads here the order in which the slice answered. Every SNP
  // flit that names out_core and every RSP and DAT flit addressed to it is
  // logged with the cycle in which it left the slice.
  localparam int OUT_SNP = 0;
  localparam int OUT_RSP = 1;
  localparam int OUT_DAT = 2;

  typedef struct {
    longint      t;
    int          chan;
    int          op;
    int          status;
    int          cause;
    int          epoch;
    int          tag;
    logic [47:0] addr;
  } out_msg_t;

  int       out_core = -1;
  out_msg_t out_log [$];

  always @(posedge clk) begin
    if ((out_core >= 0) && rst_n) begin
      out_msg_t    message;
      logic [63:0] targets;
      message.t = cycle;
      targets   = m_snp_flit[`BHN_SNP_TGT];
      if (m_snp_valid && targets[out_core]) begin
        message.chan   = OUT_SNP;
        message.op     = int'(m_snp_flit[`BHN_SNP_OP]);
        message.status = 0;
        message.cause  = int'(m_snp_flit[`BHN_SNP_CAUSE]);
        message.epoch  = int'(m_snp_flit[`BHN_SNP_EPOCH]);
        message.tag    = int'(m_snp_flit[`BHN_SNP_TAG]);
        message.addr   = m_snp_flit[`BHN_SNP_ADDR];
        out_log.push_back(message);
      end
      if (m_rsp_valid && (m_rsp_flit[`BHN_RSP_NODE] == 6'(out_core))) begin
        message.chan   = OUT_RSP;
        message.op     = int'(m_rsp_flit[`BHN_RSP_OP]);
        message.status = int'(m_rsp_flit[`BHN_RSP_STATUS]);
        message.cause  = 0;
        message.epoch  = 0;
        message.tag    = int'(m_rsp_flit[`BHN_RSP_TAG]);
        message.addr   = m_rsp_flit[`BHN_RSP_ADDR];
        out_log.push_back(message);
      end
      if (m_dat_valid && (m_dat_flit[`BHN_DAT_NODE] == 6'(out_core))) begin
        message.chan   = OUT_DAT;
        message.op     = int'(m_dat_flit[`BHN_DAT_OP]);
        message.status = int'(m_dat_flit[`BHN_DAT_STATUS]);
        message.cause  = 0;
        message.epoch  = 0;
        message.tag    = int'(m_dat_flit[`BHN_DAT_TAG]);
        message.addr   = '0;
        out_log.push_back(message);
      end
    end
  end

  // ==========================================================================
  // Probe of the top-level checker
  // ==========================================================================
  // Worst Abort latency and ignored Abort requests
  integer dut_abort_latency_worst;
  always @(*) dut_abort_latency_worst = dut.u_top_chk.abort_latency_worst;

  integer dut_abort_ignored;
  always @(*) dut_abort_ignored = dut.u_top_chk.abort_ignored_count;

  `include "bhn_tb_cov_mon.svh"

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "bhn_tests.svh"
  `include "bhn_tests_tx.svh"
  `include "bhn_tests_txd.svh"
  `include "bhn_tests_dma.svh"
  `include "bhn_tests_atomic.svh"
  `include "bhn_tests_ecc.svh"
  `include "bhn_tests_lineop.svh"
  `include "bhn_tests_cover.svh"
  `include "bhn_tests_ecc_maint.svh"
  `include "bhn_tests_rate.svh"
  `include "bhn_tests_ecc_store.svh"

  // ==========================================================================
  // Test selection and result
  // ==========================================================================
  initial begin
    string  name;
    longint seed;
    longint value;

    // port values before reset
    cycle         = 0;
    reset_edges   = 0;
    rst_n         = 1'b0;
    slice_id      = 3'd3;
    in_reset      = 1'b0;
    models_on     = 1'b0;
    wd_fired      = 1'b0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
    s_axi_awvalid = 1'b0;
    s_axi_awid    = '0;
    s_axi_awaddr  = '0;
    s_axi_awlen   = '0;
    s_axi_awsize  = '0;
    s_axi_awburst = '0;
    s_axi_awlock  = '0;
    s_axi_awcache = '0;
    s_axi_awprot  = '0;
    s_axi_awqos   = '0;
    s_axi_wvalid  = 1'b0;
    s_axi_wdata   = '0;
    s_axi_wstrb   = '0;
    s_axi_wlast   = 1'b0;
    s_axi_bready  = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_arid    = '0;
    s_axi_araddr  = '0;
    s_axi_arlen   = '0;
    s_axi_arsize  = '0;
    s_axi_arburst = '0;
    s_axi_arlock  = '0;
    s_axi_arcache = '0;
    s_axi_arprot  = '0;
    s_axi_arqos   = '0;
    s_axi_rready  = 1'b0;

    // environment
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    max_cycles = 400000;
    if ($value$plusargs("MAX_CYCLES=%d", value)) max_cycles = value;
    build_cfg();
    slice_id           = 3'(cfg.slice_id);
    env                = new(cfg, 64'(seed));
    env.dma.init_min   = SETS / DIR_BANKS;
    env.dma.entries    = DMA_ENTRIES;
    env.mem.order_note = $test$plusargs("MEM_ORDER_NOTE");
    if ($value$plusargs("TRACE_SET=%d", value)) env.sb.trace_set = int'(value);
    if ($value$plusargs("TRACE_LINE=%h", value)) begin
      env.sb.trace_on   = 1'b1;
      env.sb.trace_line = line_t'(value);
    end
    models_on = 1'b1;
    $display("TEST %s build %0d seed %0d slice %0d", name, BUILD, seed, cfg.slice_id);

    run_test(name);

    // result
    $display(
        "SUMMARY fills %0d (error status %0d) load hits %0d stores %0d snoops %0d (eviction %0d)",
        env.sb.fills, env.sb.fills_err, env.sb.loads, env.sb.stores, env.sb.snoops,
        env.sb.evict_snoops);
    $display(
        "SUMMARY retries %0d grants %0d returned %0d notsup %0d upgrade fail %0d (held %0d) wb no data %0d",
        env.sb.retries, env.sb.grants, env.sb.credit_returns, env.sb.notsup, env.sb.upgrade_fail,
        env.sb.upgrade_fail_held, env.sb.wb_nodata);
    $display(
        "SUMMARY transactions %0d committed %0d split %0d Aborts received %0d (flits %0d) unexplained %0d older-wins checks %0d decisions %0d",
        env.sb.tx.recs.size(), env.sb.tx.commits, env.sb.tx.splits, env.sb.tx.aborts_rcvd,
        env.sb.tx_aborts, env.sb.tx.unexplained, env.sb.tx.older_checked,
        env.sb.tx.decisions_checked);
    $display("SUMMARY memory reads %0d (error %0d) writes %0d (error %0d) stray RSP %0d",
             env.mem.reads, env.mem.reads_err, env.mem.writes, env.mem.writes_err,
             env.mesh.stray_rsp);
    $display(
        "SUMMARY DMA reads %0d writes %0d (entered the golden image %0d) port errors %0d memory errors %0d exclusive %0d most open %0d live losers %0d",
        env.dma.reads_done, env.dma.writes_done, env.dma.applied_seen, env.dma.errors_seen,
        env.dma.mem_err_seen, env.dma.excl_seen, env.dma.open_most, env.dma.losers.size());
    if (env.sb.errors == 0) begin
      $display("TEST PASSED %s cycles %0d fills %0d predicted %0d", name, cycle, env.sb.fills,
               env.sb.predicted);
    end else begin
      $display("TEST FAILED %s errors %0d", name, env.sb.errors);
      $error("test %s failed", name);
    end
    $finish;
  end
endmodule
