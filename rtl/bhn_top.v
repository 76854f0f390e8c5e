// ============================================================================
// bhn_top.v : Bayburt-HN home node slice top level
// ============================================================================
`include "bhn_defs.vh"

module bhn_top #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 64,
    parameter RQ_ENTRIES  = 64,
    parameter EVB_ENTRIES = 8,
    parameter WBB_LINES   = 16,
    parameter WOT_ENTRIES = 32,
    parameter ACK_ENTRIES = 16,
    parameter EVQ_ENTRIES = 4,
    parameter DIR_BANKS   = 8,
    parameter DMA_ENTRIES = 4
) (
    input wire       clk,
    input wire       rst_n,
    input wire [2:0] slice_id,

    // ------------------------------------------------------------------------
    // Mesh receive
    // ------------------------------------------------------------------------
    input  wire                  s_req_valid,
    input  wire [`BHN_REQ_W-1:0] s_req_flit,
    output wire                  s_req_credit,
    input  wire                  s_rsp_valid,
    input  wire [`BHN_RSP_W-1:0] s_rsp_flit,
    output wire                  s_rsp_credit,
    input  wire                  s_dat_valid,
    input  wire [`BHN_DAT_W-1:0] s_dat_flit,
    output wire                  s_dat_credit,

    // ------------------------------------------------------------------------
    // Mesh transmit
    // ------------------------------------------------------------------------
    output wire                  m_snp_valid,
    output wire [`BHN_SNP_W-1:0] m_snp_flit,
    input  wire                  m_snp_credit,
    output wire                  m_rsp_valid,
    output wire [`BHN_RSP_W-1:0] m_rsp_flit,
    input  wire                  m_rsp_credit,
    output wire                  m_dat_valid,
    output wire [`BHN_DAT_W-1:0] m_dat_flit,
    input  wire                  m_dat_credit,

    // ------------------------------------------------------------------------
    // AXI4 memory master
    // ------------------------------------------------------------------------
    output wire [`BHN_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `BHN_ADDR_W-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire                     m_axi_awlock,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire [              3:0] m_axi_awqos,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,
    output wire [  `BHN_BEAT_W-1:0] m_axi_wdata,
    output wire [`BHN_BEAT_W/8-1:0] m_axi_wstrb,
    output wire                     m_axi_wlast,
    output wire                     m_axi_wvalid,
    input  wire                     m_axi_wready,
    input  wire [`BHN_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,
    output wire [`BHN_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `BHN_ADDR_W-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire                     m_axi_arlock,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire [              3:0] m_axi_arqos,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,
    input  wire [`BHN_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `BHN_BEAT_W-1:0] m_axi_rdata,
    input  wire [              1:0] m_axi_rresp,
    input  wire                     m_axi_rlast,
    input  wire                     m_axi_rvalid,
    output wire                     m_axi_rready,

    // ------------------------------------------------------------------------
    // AXI4 DMA slave
    // ------------------------------------------------------------------------
    input  wire [`BHN_AXI_ID_W-1:0] s_axi_awid,
    input  wire [  `BHN_ADDR_W-1:0] s_axi_awaddr,
    input  wire [              7:0] s_axi_awlen,
    input  wire [              2:0] s_axi_awsize,
    input  wire [              1:0] s_axi_awburst,
    input  wire                     s_axi_awlock,
    input  wire [              3:0] s_axi_awcache,
    input  wire [              2:0] s_axi_awprot,
    input  wire [              3:0] s_axi_awqos,
    input  wire                     s_axi_awvalid,
    output wire                     s_axi_awready,
    input  wire [  `BHN_BEAT_W-1:0] s_axi_wdata,
    input  wire [`BHN_BEAT_W/8-1:0] s_axi_wstrb,
    input  wire                     s_axi_wlast,
    input  wire                     s_axi_wvalid,
    output wire                     s_axi_wready,
    output wire [`BHN_AXI_ID_W-1:0] s_axi_bid,
    output wire [              1:0] s_axi_bresp,
    output wire                     s_axi_bvalid,
    input  wire                     s_axi_bready,
    input  wire [`BHN_AXI_ID_W-1:0] s_axi_arid,
    input  wire [  `BHN_ADDR_W-1:0] s_axi_araddr,
    input  wire [              7:0] s_axi_arlen,
    input  wire [              2:0] s_axi_arsize,
    input  wire [              1:0] s_axi_arburst,
    input  wire                     s_axi_arlock,
    input  wire [              3:0] s_axi_arcache,
    input  wire [              2:0] s_axi_arprot,
    input  wire [              3:0] s_axi_arqos,
    input  wire                     s_axi_arvalid,
    output wire                     s_axi_arready,
    output wire [`BHN_AXI_ID_W-1:0] s_axi_rid,
    output wire [  `BHN_BEAT_W-1:0] s_axi_rdata,
    output wire [              1:0] s_axi_rresp,
    output wire                     s_axi_rlast,
    output wire                     s_axi_rvalid,
    input  wire                     s_axi_rready,

    // ------------------------------------------------------------------------
    // APB4 configuration
    // ------------------------------------------------------------------------
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq
);

  // ==========================================================================
  // Derived sizes
  // ==========================================================================
  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam TRK_W = $clog2(TRACKERS);
  localparam EVB_W = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1;
  localparam WBL_W = (WBB_LINES > 1) ? $clog2(WBB_LINES) : 1;
  localparam BANK_W = (DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1;
  localparam EVB_CNT_W = $clog2(EVB_ENTRIES + 1);
  localparam CNT_INC_W = $clog2(NUM_CORES + 1);
  localparam ERR_PORTS = 8;
  localparam DMA_W = (DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1;
  localparam ECC_CNT_W = $clog2(WAYS + 1);

  // PLRU packing, shared with the PLRU array
  `include "bhn_plru_pack.vh"

  localparam DIR_ROWS = SETS / DIR_BANKS;
  localparam PLRU_ROWS = SETS / bhn_plru_sets_per_row(WAYS, SETS);
  localparam INIT_ROWS = (DIR_ROWS > PLRU_ROWS) ? DIR_ROWS : PLRU_ROWS;

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // Initialization
  wire                               init_active;
  wire [                       15:0] init_row;
  wire                               init_done;

  // Ingress to tracker and pipeline
  wire                               trk_req_valid;
  wire                               trk_req_ready;
  wire [              `BHN_RC_W-1:0] trk_req_class;
  wire [                 CORE_W-1:0] trk_req_src;
  wire [              NUM_CORES-1:0] trk_req_src_hot;
  wire [             `BHN_TAG_W-1:0] trk_req_tag;
  wire [            `BHN_ADDR_W-1:0] trk_req_addr;
  wire                               trk_req_granted;
  wire [                        2:0] trk_req_atomic_op;
  wire                               crt_valid;
  wire                               crt_ready;
  wire [                 CORE_W-1:0] crt_src;
  wire                               cack_valid;
  wire [                 CORE_W-1:0] cack_src;
  wire [            `BHN_LINE_W-1:0] cack_line;
  wire                               evq_in_valid;
  wire                               evq_in_ready;
  wire [                 CORE_W-1:0] evq_in_src;
  wire [             `BHN_TAG_W-1:0] evq_in_tag;
  wire [            `BHN_ADDR_W-1:0] evq_in_addr;
  wire                               txc_valid;
  wire                               txc_ready;
  wire [          `BHN_REQ_OP_W-1:0] txc_op;
  wire [                 CORE_W-1:0] txc_src;
  wire [              NUM_CORES-1:0] txc_src_hot;
  wire [             `BHN_TAG_W-1:0] txc_tag;
  wire [            `BHN_ADDR_W-1:0] txc_addr;
  wire                               aack_valid;
  wire [                 CORE_W-1:0] aack_src;
  wire                               sresp_valid;
  wire [             `BHN_RSP_W-1:0] sresp_flit;
  wire                               dat_in_valid;
  wire                               dat_in_ready;
  wire [             `BHN_DAT_W-1:0] dat_in_flit;

  // Egress sources
  wire                               rsp_trk_valid;
  wire                               rsp_trk_ready;
  wire [             `BHN_RSP_W-1:0] rsp_trk_flit;
  wire                               rsp_evq_valid;
  wire                               rsp_evq_ready;
  wire [             `BHN_RSP_W-1:0] rsp_evq_flit;
  wire                               rsp_err_valid;
  wire                               rsp_err_ready;
  wire [             `BHN_RSP_W-1:0] rsp_err_flit;
  wire                               snp_snp_valid;
  wire                               snp_snp_ready;
  wire [             `BHN_SNP_W-1:0] snp_snp_flit;
  wire                               rsp_txe_valid;
  wire                               rsp_txe_ready;
  wire [             `BHN_RSP_W-1:0] rsp_txe_flit;
  wire                               snp_abt_valid;
  wire                               snp_abt_ready;
  wire [             `BHN_SNP_W-1:0] snp_abt_flit;
  wire                               dat_xfr_valid;
  wire                               dat_xfr_ready;
  wire [             `BHN_DAT_W-1:0] dat_xfr_flit;

  // Tracker and pipeline
  wire                               iss_valid;
  wire                               iss_ready;
  wire [                  TRK_W-1:0] iss_id;
  wire [              `BHN_RC_W-1:0] iss_class;
  wire [                 CORE_W-1:0] iss_src;
  wire [            `BHN_ADDR_W-1:0] iss_addr;
  wire [                        2:0] blk_set_valid;
  wire [                3*SET_W-1:0] blk_set;
  wire                               blk_bank_valid;
  wire [                 BANK_W-1:0] blk_bank;
  wire                               d3_valid;
  wire [                  TRK_W-1:0] d3_id;
  wire                               d3_replay;
  wire                               d3_fail;
  wire [                  WAY_W-1:0] d3_way;
  wire [                        2:0] d3_snp_op;
  wire                               d3_snp_valid;
  wire [              NUM_CORES-1:0] d3_snp_tgt;
  wire [                 CORE_W-1:0] d3_owner;
  wire                               d3_need_wbl;
  wire                               d3_data_mem;
  wire                               d3_data_none;
  wire [                        1:0] d3_grant;
  wire [                        1:0] d3_status;
  wire                               d3_wb_accept;
  wire                               d3_need_ack;
  wire                               d3_lock;
  wire [               TRACKERS-1:0] lock_valid;
  wire [         TRACKERS*SET_W-1:0] lock_set;
  wire [         TRACKERS*WAY_W-1:0] lock_way;
  wire [            ACK_ENTRIES-1:0] alock_valid;
  wire [      ACK_ENTRIES*SET_W-1:0] alock_set;
  wire [      ACK_ENTRIES*WAY_W-1:0] alock_way;

  // Transaction engine, scrubber and pipeline
  wire [            4*NUM_CORES-1:0] live_map;
  wire [            4*NUM_CORES-1:0] dead_map;
  wire [           32*NUM_CORES-1:0] start_ts;
  wire                               abr_valid;
  wire [              NUM_CORES-1:0] abr_cores;
  wire [            2*NUM_CORES-1:0] abr_epochs;
  wire [                        3:0] abr_cause;
  wire [              NUM_CORES-1:0] abr_false;
  wire                               scr_valid;
  wire                               scr_urgent;
  wire [                  SET_W-1:0] scr_set;
  wire                               scr_ready;
  wire                               scr_done_valid;
  wire                               scr_done_cancel;
  wire                               scrub_pass_end;
  wire                               scrub_parity;
  wire                               tx_held;
  wire [                   SETS-1:0] spec_set_map;

  // Flush lookups
  wire                               flush_start;
  wire [                       10:0] flush_set;
  wire [                        3:0] flush_way;
  wire                               flush_busy;
  wire                               flush_done;
  wire                               fl_valid;
  wire                               fl_ready;
  wire [                  SET_W-1:0] fl_set;
  wire [                  WAY_W-1:0] fl_way;
  wire                               fl_done_valid;
  wire                               fl_done_retry;
  wire                               fl_done_evict;

  // Patrol visits
  wire [                       15:0] patrol_period;
  wire                               pat_valid;
  wire                               pat_urgent;
  wire [                  SET_W-1:0] pat_set;
  wire                               pat_ready;
  wire                               pat_done_valid;
  wire                               pat_done_cancel;

  // Directory error injection and events
  wire                               inj_armed;
  wire [                        6:0] inj_bit0;
  wire [                        6:0] inj_bit1;
  wire                               inj_double;
  wire [                        3:0] inj_way;
  wire                               inj_target;
  wire                               inj_done;
  wire                               ecc_valid;
  wire [              ECC_CNT_W-1:0] ecc_ce_count;
  wire [              ECC_CNT_W-1:0] ecc_ue_count;
  wire                               ecc_hard;
  wire [                  SET_W-1:0] ecc_set;
  wire [                  WAY_W-1:0] ecc_ce_way;
  wire [                        7:0] ecc_ce_syndrome;
  wire [                  WAY_W-1:0] ecc_ue_way;

  // Pipeline and snoop unit
  wire                               evb_ins_valid;
  wire [            `BHN_LINE_W-1:0] evb_ins_line;
  wire [              NUM_CORES-1:0] evb_ins_tgt;
  wire                               evb_ins_owner_e;
  wire [              EVB_CNT_W-1:0] evb_free_count;

  // Tracker and snoop unit
  wire                               snp_cmd_valid;
  wire                               snp_cmd_ready;
  wire [                  TRK_W-1:0] snp_cmd_id;
  wire [                        2:0] snp_cmd_op;
  wire [              NUM_CORES-1:0] snp_cmd_tgt;
  wire [            `BHN_ADDR_W-1:0] snp_cmd_addr;
  wire [                 CORE_W-1:0] snp_cmd_rq_node;
  wire [             `BHN_TAG_W-1:0] snp_cmd_rq_tag;
  wire                               snp_cmd_dirty_ok;
  wire                               snp_done_valid;
  wire [                  TRK_W-1:0] snp_done_id;
  wire                               snp_done_fwd;
  wire                               snp_done_dirty;
  wire [            EVB_ENTRIES-1:0] evb_valid;
  wire [EVB_ENTRIES*`BHN_LINE_W-1:0] evb_line;
  wire                               evb_new_valid;
  wire [                  EVB_W-1:0] evb_new_id;
  wire [            `BHN_LINE_W-1:0] evb_new_line;
  wire                               evb_end_valid;
  wire [                  EVB_W-1:0] evb_end_id;

  // Memory reads and line buffer
  wire                               mrd_valid;
  wire                               mrd_ready;
  wire [                  TRK_W-1:0] mrd_id;
  wire [            `BHN_LINE_W-1:0] mrd_line;
  wire                               mrd_done_valid;
  wire [                  TRK_W-1:0] mrd_done_id;
  wire                               mrd_done_err;
  wire                               rd_valid;
  wire                               rd_ready;
  wire [                  TRK_W-1:0] rd_id;
  wire                               rd_last;
  wire [            `BHN_BEAT_W-1:0] rd_data;
  wire                               rd_err;

  // Write-back lines and steering
  wire                               trk_wbl_req_valid;
  wire                               trk_wbl_req_ready;
  wire [            `BHN_LINE_W-1:0] trk_wbl_req_line;
  wire [                  WBL_W-1:0] trk_wbl_idx;
  wire                               trk_wbl_rel_valid;
  wire [                  WBL_W-1:0] trk_wbl_rel_idx;
  wire                               trk_steer_valid;
  wire [             `BHN_TAG_W-1:0] trk_steer_tag;
  wire [                  WBL_W-1:0] trk_steer_wbl;
  wire                               evb_wbl_req_valid;
  wire                               evb_wbl_req_ready;
  wire [            `BHN_LINE_W-1:0] evb_wbl_req_line;
  wire [                  WBL_W-1:0] evb_wbl_idx;
  wire                               evb_wbl_rel_valid;
  wire [                  WBL_W-1:0] evb_wbl_rel_idx;
  wire                               evb_steer_valid;
  wire [             `BHN_TAG_W-1:0] evb_steer_tag;
  wire [                  WBL_W-1:0] evb_steer_wbl;
  wire                               wbw_valid;
  wire [                  WBL_W-1:0] wbw_idx;
  wire                               wbw_beat;
  wire [            `BHN_BEAT_W-1:0] wbw_data;
  wire                               wbl_commit_valid;
  wire [                  WBL_W-1:0] wbl_commit_idx;
  wire                               dat_done_valid;
  wire [             `BHN_TAG_W-1:0] dat_done_tag;

  // Outbound data
  wire                               snd_valid;
  wire                               snd_ready;
  wire [                  TRK_W-1:0] snd_id;
  wire [                 CORE_W-1:0] snd_node;
  wire [             `BHN_TAG_W-1:0] snd_tag;
  wire [           `BHN_STATE_W-1:0] snd_state;
  wire [          `BHN_STATUS_W-1:0] snd_status;
  wire                               snd_done_valid;
  wire [                  TRK_W-1:0] snd_done_id;
  wire                               trk_steer_opnd;

  // Line operations and DMA port
  wire                               lop_valid;
  wire                               lop_ready;
  wire [                  TRK_W-1:0] lop_id;
  wire [                        1:0] lop_kind;
  wire                               lop_err;
  wire [                        2:0] lop_aop;
  wire [                        2:0] lop_word;
  wire [                 CORE_W-1:0] lop_node;
  wire [             `BHN_TAG_W-1:0] lop_tag;
  wire [                  WBL_W-1:0] lop_wbl;
  wire                               lop_done_valid;
  wire [                  TRK_W-1:0] lop_done_id;
  wire                               dma_req_valid;
  wire                               dma_req_ready;
  wire                               dma_req_write;
  wire                               dma_req_full;
  wire [                  DMA_W-1:0] dma_req_entry;
  wire [            `BHN_ADDR_W-1:0] dma_req_addr;
  wire [                  DMA_W-1:0] dma_wd_entry;
  wire [          2*`BHN_BEAT_W-1:0] dma_wd_data;
  wire [        2*`BHN_BEAT_W/8-1:0] dma_wd_strb;
  wire                               dma_rd_valid;
  wire [                  DMA_W-1:0] dma_rd_entry;
  wire                               dma_rd_beat;
  wire [            `BHN_BEAT_W-1:0] dma_rd_data;
  wire                               dma_end_valid;
  wire [                  DMA_W-1:0] dma_end_entry;
  wire                               dma_end_err;

  // Registers, errors and counters
  wire                               older_wins;
  wire [                        5:0] scrub_period_next;
  wire [              ERR_PORTS-1:0] err_valid;
  wire [              ERR_PORTS-1:0] err_lost;
  wire [            4*ERR_PORTS-1:0] err_code;
  wire [  `BHN_NODE_W*ERR_PORTS-1:0] err_node;
  wire [            2*ERR_PORTS-1:0] err_chan;
  wire [  `BHN_ADDR_W*ERR_PORTS-1:0] err_addr;
  wire                               cnt_fill;
  wire                               cnt_retry;
  wire                               cnt_lookup;
  wire                               cnt_evict;
  wire [              CNT_INC_W-1:0] cnt_abort_conflict;
  wire [              CNT_INC_W-1:0] cnt_abort_capacity;
  wire [              CNT_INC_W-1:0] cnt_abort_other;
  wire [              CNT_INC_W-1:0] cnt_false_conflict;
  wire                               cnt_overflow;

  // The tracker's steering line has no load in the slice.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [            `BHN_LINE_W-1:0] trk_steer_line;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Maintenance and registers
  // ==========================================================================
  bhn_maint #(
      .INIT_ROWS  (INIT_ROWS),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .EVB_ENTRIES(EVB_ENTRIES)
  ) u_maint (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .init_row       (init_row),
      .init_done      (init_done),
      .flush_start    (flush_start),
      .flush_set      (flush_set),
      .flush_way      (flush_way),
      .flush_busy     (flush_busy),
      .flush_done     (flush_done),
      .fl_valid       (fl_valid),
      .fl_ready       (fl_ready),
      .fl_set         (fl_set),
      .fl_way         (fl_way),
      .fl_done_valid  (fl_done_valid),
      .fl_done_retry  (fl_done_retry),
      .fl_done_evict  (fl_done_evict),
      .evb_new_valid  (evb_new_valid),
      .evb_new_id     (evb_new_id),
      .evb_end_valid  (evb_end_valid),
      .evb_end_id     (evb_end_id),
      .patrol_period  (patrol_period),
      .pat_valid      (pat_valid),
      .pat_urgent     (pat_urgent),
      .pat_set        (pat_set),
      .pat_ready      (pat_ready),
      .pat_done_valid (pat_done_valid),
      .pat_done_cancel(pat_done_cancel)
  );

  bhn_regs #(
      .NUM_CORES (NUM_CORES),
      .TRACKERS  (TRACKERS),
      .SETS      (SETS),
      .WAYS      (WAYS),
      .SHARER_FMT(SHARER_FMT),
      .ERR_PORTS (ERR_PORTS)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .init_done         (init_done),
      .flush_busy        (flush_busy),
      .flush_done        (flush_done),
      .flush_start       (flush_start),
      .flush_set         (flush_set),
      .flush_way         (flush_way),
      .older_wins        (older_wins),
      .scrub_period_next (scrub_period_next),
      .patrol_period     (patrol_period),
      .irq               (irq),
      .inj_armed         (inj_armed),
      .inj_bit0          (inj_bit0),
      .inj_bit1          (inj_bit1),
      .inj_double        (inj_double),
      .inj_way           (inj_way),
      .inj_target        (inj_target),
      .inj_done          (inj_done),
      .ecc_valid         (ecc_valid),
      .ecc_ce_count      (ecc_ce_count),
      .ecc_ue_count      (ecc_ue_count),
      .ecc_hard          (ecc_hard),
      .ecc_set           (ecc_set),
      .ecc_ce_way        (ecc_ce_way),
      .ecc_ce_syndrome   (ecc_ce_syndrome),
      .ecc_ue_way        (ecc_ue_way),
      .err_valid         (err_valid),
      .err_lost          (err_lost),
      .err_code          (err_code),
      .err_node          (err_node),
      .err_chan          (err_chan),
      .err_addr          (err_addr),
      .cnt_fill          (cnt_fill),
      .cnt_retry         (cnt_retry),
      .cnt_lookup        (cnt_lookup),
      .cnt_evict         (cnt_evict),
      .cnt_abort_conflict(cnt_abort_conflict),
      .cnt_abort_capacity(cnt_abort_capacity),
      .cnt_abort_other   (cnt_abort_other),
      .cnt_false_conflict(cnt_false_conflict),
      .cnt_overflow      (cnt_overflow)
  );

  // Only the memory port and the DMA port can drop an error event.
  assign err_lost[3:0] = 4'd0;
  assign err_lost[ERR_PORTS-1:6] = {(ERR_PORTS - 6) {1'b0}};

  // ==========================================================================
  // Ingress and egress
  // ==========================================================================
  bhn_ingress #(
      .NUM_CORES(NUM_CORES)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id         (slice_id),
      .init_done        (init_done),
      .s_req_valid      (s_req_valid),
      .s_req_flit       (s_req_flit),
      .s_req_credit     (s_req_credit),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_flit       (s_rsp_flit),
      .s_rsp_credit     (s_rsp_credit),
      .s_dat_valid      (s_dat_valid),
      .s_dat_flit       (s_dat_flit),
      .s_dat_credit     (s_dat_credit),
      .trk_req_valid    (trk_req_valid),
      .trk_req_ready    (trk_req_ready),
      .trk_req_class    (trk_req_class),
      .trk_req_src      (trk_req_src),
      .trk_req_src_hot  (trk_req_src_hot),
      .trk_req_tag      (trk_req_tag),
      .trk_req_addr     (trk_req_addr),
      .trk_req_granted  (trk_req_granted),
      .trk_req_atomic_op(trk_req_atomic_op),
      .crt_valid        (crt_valid),
      .crt_ready        (crt_ready),
      .crt_src          (crt_src),
      .cack_valid       (cack_valid),
      .cack_src         (cack_src),
      .cack_line        (cack_line),
      .txc_valid        (txc_valid),
      .txc_ready        (txc_ready),
      .txc_op           (txc_op),
      .txc_src          (txc_src),
      .txc_src_hot      (txc_src_hot),
      .txc_tag          (txc_tag),
      .txc_addr         (txc_addr),
      .aack_valid       (aack_valid),
      .aack_src         (aack_src),
      .evq_in_valid     (evq_in_valid),
      .evq_in_ready     (evq_in_ready),
      .evq_in_src       (evq_in_src),
      .evq_in_tag       (evq_in_tag),
      .evq_in_addr      (evq_in_addr),
      .sresp_valid      (sresp_valid),
      .sresp_flit       (sresp_flit),
      .dat_in_valid     (dat_in_valid),
      .dat_in_ready     (dat_in_ready),
      .dat_in_flit      (dat_in_flit),
      .rsp_err_valid    (rsp_err_valid),
      .rsp_err_ready    (rsp_err_ready),
      .rsp_err_flit     (rsp_err_flit),
      .err_valid        (err_valid[0]),
      .err_code         (err_code[4*0+:4]),
      .err_node         (err_node[`BHN_NODE_W*0+:`BHN_NODE_W]),
      .err_chan         (err_chan[2*0+:2]),
      .err_addr         (err_addr[`BHN_ADDR_W*0+:`BHN_ADDR_W])
  );

  bhn_egress u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_snp_credit (m_snp_credit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (m_rsp_flit),
      .m_rsp_credit (m_rsp_credit),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (m_dat_flit),
      .m_dat_credit (m_dat_credit),
      .rsp_trk_valid(rsp_trk_valid),
      .rsp_trk_ready(rsp_trk_ready),
      .rsp_trk_flit (rsp_trk_flit),
      .rsp_evq_valid(rsp_evq_valid),
      .rsp_evq_ready(rsp_evq_ready),
      .rsp_evq_flit (rsp_evq_flit),
      .rsp_err_valid(rsp_err_valid),
      .rsp_err_ready(rsp_err_ready),
      .rsp_err_flit (rsp_err_flit),
      .rsp_txe_valid(rsp_txe_valid),
      .rsp_txe_ready(rsp_txe_ready),
      .rsp_txe_flit (rsp_txe_flit),
      .snp_snp_valid(snp_snp_valid),
      .snp_snp_ready(snp_snp_ready),
      .snp_snp_flit (snp_snp_flit),
      .snp_abt_valid(snp_abt_valid),
      .snp_abt_ready(snp_abt_ready),
      .snp_abt_flit (snp_abt_flit),
      .dat_xfr_valid(dat_xfr_valid),
      .dat_xfr_ready(dat_xfr_ready),
      .dat_xfr_flit (dat_xfr_flit)
  );

  // ==========================================================================
  // Transaction tracker
  // ==========================================================================
  bhn_tracker #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .TRACKERS   (TRACKERS),
      .RQ_ENTRIES (RQ_ENTRIES),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WBB_LINES  (WBB_LINES),
      .DIR_BANKS  (DIR_BANKS),
      .DMA_ENTRIES(DMA_ENTRIES)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_req_valid    (trk_req_valid),
      .trk_req_ready    (trk_req_ready),
      .trk_req_class    (trk_req_class),
      .trk_req_src      (trk_req_src),
      .trk_req_src_hot  (trk_req_src_hot),
      .trk_req_tag      (trk_req_tag),
      .trk_req_addr     (trk_req_addr),
      .trk_req_granted  (trk_req_granted),
      .trk_req_atomic_op(trk_req_atomic_op),
      .crt_valid        (crt_valid),
      .crt_ready        (crt_ready),
      .crt_src          (crt_src),
      .dma_req_valid    (dma_req_valid),
      .dma_req_ready    (dma_req_ready),
      .dma_req_write    (dma_req_write),
      .dma_req_full     (dma_req_full),
      .dma_req_entry    (dma_req_entry),
      .dma_req_addr     (dma_req_addr),
      .cack_valid       (cack_valid),
      .cack_src         (cack_src),
      .cack_line        (cack_line),
      .rsp_trk_valid    (rsp_trk_valid),
      .rsp_trk_ready    (rsp_trk_ready),
      .rsp_trk_flit     (rsp_trk_flit),
      .iss_valid        (iss_valid),
      .iss_ready        (iss_ready),
      .iss_id           (iss_id),
      .iss_class        (iss_class),
      .iss_src          (iss_src),
      .iss_addr         (iss_addr),
      .blk_set_valid    (blk_set_valid),
      .blk_set          (blk_set),
      .blk_bank_valid   (blk_bank_valid),
      .blk_bank         (blk_bank),
      .d3_valid         (d3_valid),
      .d3_id            (d3_id),
      .d3_replay        (d3_replay),
      .d3_fail          (d3_fail),
      .d3_way           (d3_way),
      .d3_snp_op        (d3_snp_op),
      .d3_snp_valid     (d3_snp_valid),
      .d3_snp_tgt       (d3_snp_tgt),
      .d3_owner         (d3_owner),
      .d3_data_mem      (d3_data_mem),
      .d3_data_none     (d3_data_none),
      .d3_need_wbl      (d3_need_wbl),
      .d3_grant         (d3_grant),
      .d3_status        (d3_status),
      .d3_wb_accept     (d3_wb_accept),
      .d3_need_ack      (d3_need_ack),
      .d3_lock          (d3_lock),
      .lock_valid       (lock_valid),
      .lock_set         (lock_set),
      .lock_way         (lock_way),
      .alock_valid      (alock_valid),
      .alock_set        (alock_set),
      .alock_way        (alock_way),
      .snp_cmd_valid    (snp_cmd_valid),
      .snp_cmd_ready    (snp_cmd_ready),
      .snp_cmd_id       (snp_cmd_id),
      .snp_cmd_op       (snp_cmd_op),
      .snp_cmd_tgt      (snp_cmd_tgt),
      .snp_cmd_addr     (snp_cmd_addr),
      .snp_cmd_rq_node  (snp_cmd_rq_node),
      .snp_cmd_rq_tag   (snp_cmd_rq_tag),
      .snp_cmd_dirty_ok (snp_cmd_dirty_ok),
      .snp_done_valid   (snp_done_valid),
      .snp_done_id      (snp_done_id),
      .snp_done_fwd     (snp_done_fwd),
      .snp_done_dirty   (snp_done_dirty),
      .evb_valid        (evb_valid),
      .evb_line         (evb_line),
      .evb_new_valid    (evb_new_valid),
      .evb_new_id       (evb_new_id),
      .evb_new_line     (evb_new_line),
      .evb_end_valid    (evb_end_valid),
      .evb_end_id       (evb_end_id),
      .mrd_valid        (mrd_valid),
      .mrd_ready        (mrd_ready),
      .mrd_id           (mrd_id),
      .mrd_line         (mrd_line),
      .mrd_done_valid   (mrd_done_valid),
      .mrd_done_id      (mrd_done_id),
      .mrd_done_err     (mrd_done_err),
      .wbl_req_valid    (trk_wbl_req_valid),
      .wbl_req_ready    (trk_wbl_req_ready),
      .wbl_req_line     (trk_wbl_req_line),
      .wbl_idx          (trk_wbl_idx),
      .wbl_rel_valid    (trk_wbl_rel_valid),
      .wbl_rel_idx      (trk_wbl_rel_idx),
      .steer_valid      (trk_steer_valid),
      .steer_tag        (trk_steer_tag),
      .steer_wbl        (trk_steer_wbl),
      .steer_line       (trk_steer_line),
      .steer_opnd       (trk_steer_opnd),
      .dat_done_valid   (dat_done_valid),
      .dat_done_tag     (dat_done_tag),
      .snd_valid        (snd_valid),
      .snd_ready        (snd_ready),
      .snd_id           (snd_id),
      .snd_node         (snd_node),
      .snd_tag          (snd_tag),
      .snd_state        (snd_state),
      .snd_status       (snd_status),
      .snd_done_valid   (snd_done_valid),
      .snd_done_id      (snd_done_id),
      .lop_valid        (lop_valid),
      .lop_ready        (lop_ready),
      .lop_id           (lop_id),
      .lop_kind         (lop_kind),
      .lop_err          (lop_err),
      .lop_aop          (lop_aop),
      .lop_word         (lop_word),
      .lop_node         (lop_node),
      .lop_tag          (lop_tag),
      .lop_wbl          (lop_wbl),
      .lop_done_valid   (lop_done_valid),
      .lop_done_id      (lop_done_id),
      .err_valid        (err_valid[1]),
      .err_code         (err_code[4*1+:4]),
      .err_node         (err_node[`BHN_NODE_W*1+:`BHN_NODE_W]),
      .err_chan         (err_chan[2*1+:2]),
      .err_addr         (err_addr[`BHN_ADDR_W*1+:`BHN_ADDR_W]),
      .cnt_fill         (cnt_fill),
      .cnt_retry        (cnt_retry)
  );

  // ==========================================================================
  // Directory pipeline
  // ==========================================================================
  bhn_dir_pipe #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .SHARER_FMT (SHARER_FMT),
      .TRACKERS   (TRACKERS),
      .EVB_ENTRIES(EVB_ENTRIES),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVQ_ENTRIES(EVQ_ENTRIES),
      .DIR_BANKS  (DIR_BANKS)
  ) u_dir_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .init_row       (init_row),
      .evq_in_valid   (evq_in_valid),
      .evq_in_ready   (evq_in_ready),
      .evq_in_src     (evq_in_src),
      .evq_in_tag     (evq_in_tag),
      .evq_in_addr    (evq_in_addr),
      .rsp_evq_valid  (rsp_evq_valid),
      .rsp_evq_ready  (rsp_evq_ready),
      .rsp_evq_flit   (rsp_evq_flit),
      .iss_valid      (iss_valid),
      .iss_ready      (iss_ready),
      .iss_id         (iss_id),
      .iss_class      (iss_class),
      .iss_src        (iss_src),
      .iss_addr       (iss_addr),
      .blk_set_valid  (blk_set_valid),
      .blk_set        (blk_set),
      .blk_bank_valid (blk_bank_valid),
      .blk_bank       (blk_bank),
      .d3_valid       (d3_valid),
      .d3_id          (d3_id),
      .d3_replay      (d3_replay),
      .d3_fail        (d3_fail),
      .d3_way         (d3_way),
      .d3_snp_op      (d3_snp_op),
      .d3_snp_valid   (d3_snp_valid),
      .d3_snp_tgt     (d3_snp_tgt),
      .d3_owner       (d3_owner),
      .d3_need_wbl    (d3_need_wbl),
      .d3_data_mem    (d3_data_mem),
      .d3_data_none   (d3_data_none),
      .d3_grant       (d3_grant),
      .d3_status      (d3_status),
      .d3_wb_accept   (d3_wb_accept),
      .d3_need_ack    (d3_need_ack),
      .d3_lock        (d3_lock),
      .live_map       (live_map),
      .dead_map       (dead_map),
      .start_ts       (start_ts),
      .older_wins     (older_wins),
      .abr_valid      (abr_valid),
      .abr_cores      (abr_cores),
      .abr_epochs     (abr_epochs),
      .abr_cause      (abr_cause),
      .abr_false      (abr_false),
      .scr_valid      (scr_valid),
      .scr_urgent     (scr_urgent),
      .scr_set        (scr_set),
      .scr_ready      (scr_ready),
      .scr_done_valid (scr_done_valid),
      .scr_done_cancel(scr_done_cancel),
      .pat_valid      (pat_valid),
      .pat_urgent     (pat_urgent),
      .pat_set        (pat_set),
      .pat_ready      (pat_ready),
      .pat_done_valid (pat_done_valid),
      .pat_done_cancel(pat_done_cancel),
      .inj_armed      (inj_armed),
      .inj_bit0       (inj_bit0),
      .inj_bit1       (inj_bit1),
      .inj_double     (inj_double),
      .inj_way        (inj_way),
      .inj_target     (inj_target),
      .inj_done       (inj_done),
      .ecc_valid      (ecc_valid),
      .ecc_ce_count   (ecc_ce_count),
      .ecc_ue_count   (ecc_ue_count),
      .ecc_hard       (ecc_hard),
      .ecc_set        (ecc_set),
      .ecc_ce_way     (ecc_ce_way),
      .ecc_ce_syndrome(ecc_ce_syndrome),
      .ecc_ue_way     (ecc_ue_way),
      .fl_valid       (fl_valid),
      .fl_set         (fl_set),
      .fl_way         (fl_way),
      .fl_ready       (fl_ready),
      .fl_done_valid  (fl_done_valid),
      .fl_done_retry  (fl_done_retry),
      .fl_done_evict  (fl_done_evict),
      .cnt_overflow   (cnt_overflow),
      .lock_valid     (lock_valid),
      .lock_set       (lock_set),
      .lock_way       (lock_way),
      .alock_valid    (alock_valid),
      .alock_set      (alock_set),
      .alock_way      (alock_way),
      .evb_ins_valid  (evb_ins_valid),
      .evb_ins_line   (evb_ins_line),
      .evb_ins_tgt    (evb_ins_tgt),
      .evb_ins_owner_e(evb_ins_owner_e),
      .evb_free_count (evb_free_count),
      .spec_set_map   (spec_set_map),
      .cnt_lookup     (cnt_lookup),
      .cnt_evict      (cnt_evict)
  );

  // ==========================================================================
  // Transaction engine and scrubber
  // ==========================================================================
  bhn_tx_engine #(
      .NUM_CORES(NUM_CORES),
      .SETS     (SETS)
  ) u_tx_engine (
      .clk               (clk),
      .rst_n             (rst_n),
      .txc_valid         (txc_valid),
      .txc_ready         (txc_ready),
      .txc_op            (txc_op),
      .txc_src           (txc_src),
      .txc_src_hot       (txc_src_hot),
      .txc_tag           (txc_tag),
      .txc_addr          (txc_addr),
      .aack_valid        (aack_valid),
      .aack_src          (aack_src),
      .rsp_txe_valid     (rsp_txe_valid),
      .rsp_txe_ready     (rsp_txe_ready),
      .rsp_txe_flit      (rsp_txe_flit),
      .snp_abt_valid     (snp_abt_valid),
      .snp_abt_ready     (snp_abt_ready),
      .snp_abt_flit      (snp_abt_flit),
      .live_map          (live_map),
      .dead_map          (dead_map),
      .start_ts          (start_ts),
      .abr_valid         (abr_valid),
      .abr_cores         (abr_cores),
      .abr_epochs        (abr_epochs),
      .abr_cause         (abr_cause),
      .abr_false         (abr_false),
      .scrub_pass_end    (scrub_pass_end),
      .scrub_parity      (scrub_parity),
      .tx_held           (tx_held),
      .cnt_abort_conflict(cnt_abort_conflict),
      .cnt_abort_capacity(cnt_abort_capacity),
      .cnt_abort_other   (cnt_abort_other),
      .cnt_false_conflict(cnt_false_conflict),
      .err_valid         (err_valid[7:6]),
      .err_code          (err_code[4*6+:8]),
      .err_node          (err_node[`BHN_NODE_W*6+:2*`BHN_NODE_W]),
      .err_chan          (err_chan[2*6+:4]),
      .err_addr          (err_addr[`BHN_ADDR_W*6+:2*`BHN_ADDR_W])
  );

  bhn_scrubber #(
      .SETS(SETS)
  ) u_scrubber (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_active      (init_active),
      .scrub_period_next(scrub_period_next),
      .tx_held          (tx_held),
      .spec_set_map     (spec_set_map),
      .scr_valid        (scr_valid),
      .scr_urgent       (scr_urgent),
      .scr_set          (scr_set),
      .scr_ready        (scr_ready),
      .scr_done_valid   (scr_done_valid),
      .scr_done_cancel  (scr_done_cancel),
      .scrub_pass_end   (scrub_pass_end),
      .scrub_parity     (scrub_parity)
  );

  // ==========================================================================
  // Snoop unit
  // ==========================================================================
  bhn_snoop #(
      .NUM_CORES  (NUM_CORES),
      .TRACKERS   (TRACKERS),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WBB_LINES  (WBB_LINES)
  ) u_snoop (
      .clk              (clk),
      .rst_n            (rst_n),
      .snp_cmd_valid    (snp_cmd_valid),
      .snp_cmd_ready    (snp_cmd_ready),
      .snp_cmd_id       (snp_cmd_id),
      .snp_cmd_op       (snp_cmd_op),
      .snp_cmd_tgt      (snp_cmd_tgt),
      .snp_cmd_addr     (snp_cmd_addr),
      .snp_cmd_rq_node  (snp_cmd_rq_node),
      .snp_cmd_rq_tag   (snp_cmd_rq_tag),
      .snp_cmd_dirty_ok (snp_cmd_dirty_ok),
      .snp_done_valid   (snp_done_valid),
      .snp_done_id      (snp_done_id),
      .snp_done_fwd     (snp_done_fwd),
      .snp_done_dirty   (snp_done_dirty),
      .sresp_valid      (sresp_valid),
      .sresp_flit       (sresp_flit),
      .dat_done_valid   (dat_done_valid),
      .dat_done_tag     (dat_done_tag),
      .snp_snp_valid    (snp_snp_valid),
      .snp_snp_ready    (snp_snp_ready),
      .snp_snp_flit     (snp_snp_flit),
      .evb_ins_valid    (evb_ins_valid),
      .evb_ins_line     (evb_ins_line),
      .evb_ins_tgt      (evb_ins_tgt),
      .evb_ins_owner_e  (evb_ins_owner_e),
      .evb_free_count   (evb_free_count),
      .evb_valid        (evb_valid),
      .evb_line         (evb_line),
      .evb_new_valid    (evb_new_valid),
      .evb_new_id       (evb_new_id),
      .evb_new_line     (evb_new_line),
      .evb_end_valid    (evb_end_valid),
      .evb_end_id       (evb_end_id),
      .evb_wbl_req_valid(evb_wbl_req_valid),
      .evb_wbl_req_ready(evb_wbl_req_ready),
      .evb_wbl_req_line (evb_wbl_req_line),
      .evb_wbl_idx      (evb_wbl_idx),
      .evb_wbl_rel_valid(evb_wbl_rel_valid),
      .evb_wbl_rel_idx  (evb_wbl_rel_idx),
      .evb_steer_valid  (evb_steer_valid),
      .evb_steer_tag    (evb_steer_tag),
      .evb_steer_wbl    (evb_steer_wbl),
      .err_valid        (err_valid[2]),
      .err_code         (err_code[4*2+:4]),
      .err_node         (err_node[`BHN_NODE_W*2+:`BHN_NODE_W]),
      .err_chan         (err_chan[2*2+:2]),
      .err_addr         (err_addr[`BHN_ADDR_W*2+:`BHN_ADDR_W])
  );

  // ==========================================================================
  // Direct transfer
  // ==========================================================================
  bhn_xfer #(
      .NUM_CORES  (NUM_CORES),
      .TRACKERS   (TRACKERS),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WBB_LINES  (WBB_LINES),
      .DMA_ENTRIES(DMA_ENTRIES)
  ) u_xfer (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_valid         (rd_valid),
      .rd_ready         (rd_ready),
      .rd_id            (rd_id),
      .rd_last          (rd_last),
      .rd_data          (rd_data),
      .rd_err           (rd_err),
      .mrd_done_valid   (mrd_done_valid),
      .mrd_done_id      (mrd_done_id),
      .mrd_done_err     (mrd_done_err),
      .snd_valid        (snd_valid),
      .snd_ready        (snd_ready),
      .snd_id           (snd_id),
      .snd_node         (snd_node),
      .snd_tag          (snd_tag),
      .snd_state        (snd_state),
      .snd_status       (snd_status),
      .snd_done_valid   (snd_done_valid),
      .snd_done_id      (snd_done_id),
      .dat_xfr_valid    (dat_xfr_valid),
      .dat_xfr_ready    (dat_xfr_ready),
      .dat_xfr_flit     (dat_xfr_flit),
      .dat_in_valid     (dat_in_valid),
      .dat_in_ready     (dat_in_ready),
      .dat_in_flit      (dat_in_flit),
      .trk_steer_valid  (trk_steer_valid),
      .trk_steer_tag    (trk_steer_tag),
      .trk_steer_wbl    (trk_steer_wbl),
      .trk_steer_opnd   (trk_steer_opnd),
      .evb_steer_valid  (evb_steer_valid),
      .evb_steer_tag    (evb_steer_tag),
      .evb_steer_wbl    (evb_steer_wbl),
      .trk_wbl_rel_valid(trk_wbl_rel_valid),
      .trk_wbl_rel_idx  (trk_wbl_rel_idx),
      .evb_wbl_rel_valid(evb_wbl_rel_valid),
      .evb_wbl_rel_idx  (evb_wbl_rel_idx),
      .wbw_valid        (wbw_valid),
      .wbw_idx          (wbw_idx),
      .wbw_beat         (wbw_beat),
      .wbw_data         (wbw_data),
      .wbl_commit_valid (wbl_commit_valid),
      .wbl_commit_idx   (wbl_commit_idx),
      .dat_done_valid   (dat_done_valid),
      .dat_done_tag     (dat_done_tag),
      .lop_valid        (lop_valid),
      .lop_ready        (lop_ready),
      .lop_id           (lop_id),
      .lop_kind         (lop_kind),
      .lop_err          (lop_err),
      .lop_aop          (lop_aop),
      .lop_word         (lop_word),
      .lop_node         (lop_node),
      .lop_tag          (lop_tag),
      .lop_wbl          (lop_wbl),
      .lop_done_valid   (lop_done_valid),
      .lop_done_id      (lop_done_id),
      .dma_wd_entry     (dma_wd_entry),
      .dma_wd_data      (dma_wd_data),
      .dma_wd_strb      (dma_wd_strb),
      .dma_rd_valid     (dma_rd_valid),
      .dma_rd_entry     (dma_rd_entry),
      .dma_rd_beat      (dma_rd_beat),
      .dma_rd_data      (dma_rd_data),
      .dma_end_valid    (dma_end_valid),
      .dma_end_entry    (dma_end_entry),
      .dma_end_err      (dma_end_err),
      .err_valid        (err_valid[3]),
      .err_code         (err_code[4*3+:4]),
      .err_node         (err_node[`BHN_NODE_W*3+:`BHN_NODE_W]),
      .err_chan         (err_chan[2*3+:2]),
      .err_addr         (err_addr[`BHN_ADDR_W*3+:`BHN_ADDR_W])
  );

  // ==========================================================================
  // Memory port
  // ==========================================================================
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
      .err_valid        (err_valid[4]),
      .err_code         (err_code[4*4+:4]),
      .err_node         (err_node[`BHN_NODE_W*4+:`BHN_NODE_W]),
      .err_chan         (err_chan[2*4+:2]),
      .err_addr         (err_addr[`BHN_ADDR_W*4+:`BHN_ADDR_W]),
      .err_lost         (err_lost[4])
  );

  // ==========================================================================
  // I/O-coherent port
  // ==========================================================================
  bhn_dma_port #(
      .DMA_ENTRIES(DMA_ENTRIES)
  ) u_dma_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slice_id     (slice_id),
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
      .dma_req_valid(dma_req_valid),
      .dma_req_ready(dma_req_ready),
      .dma_req_write(dma_req_write),
      .dma_req_full (dma_req_full),
      .dma_req_entry(dma_req_entry),
      .dma_req_addr (dma_req_addr),
      .dma_wd_entry (dma_wd_entry),
      .dma_wd_data  (dma_wd_data),
      .dma_wd_strb  (dma_wd_strb),
      .dma_rd_valid (dma_rd_valid),
      .dma_rd_entry (dma_rd_entry),
      .dma_rd_beat  (dma_rd_beat),
      .dma_rd_data  (dma_rd_data),
      .dma_end_valid(dma_end_valid),
      .dma_end_entry(dma_end_entry),
      .dma_end_err  (dma_end_err),
      .err_valid    (err_valid[5]),
      .err_lost     (err_lost[5]),
      .err_code     (err_code[4*5+:4]),
      .err_node     (err_node[`BHN_NODE_W*5+:`BHN_NODE_W]),
      .err_chan     (err_chan[2*5+:2]),
      .err_addr     (err_addr[`BHN_ADDR_W*5+:`BHN_ADDR_W])
  );

endmodule
