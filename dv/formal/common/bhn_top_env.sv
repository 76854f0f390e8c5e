// ============================================================================
// bhn_top_env.sv : slice under mesh, memory and core assumptions
// ============================================================================
`include "bhn_defs.vh"

// ============================================================================
// Proof top with DMA and APB idle
// ============================================================================
module bhn_top_formal #(
    `include "bhn_proof_params.vh"
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [              2:0] slice_id,
    input wire                     s_req_valid,
    input wire [   `BHN_REQ_W-1:0] s_req_flit,
    input wire                     s_rsp_valid,
    input wire [   `BHN_RSP_W-1:0] s_rsp_flit,
    input wire                     s_dat_valid,
    input wire [   `BHN_DAT_W-1:0] s_dat_flit,
    input wire                     m_snp_credit,
    input wire                     m_rsp_credit,
    input wire                     m_dat_credit,
    input wire                     m_axi_awready,
    input wire                     m_axi_wready,
    input wire [`BHN_AXI_ID_W-1:0] m_axi_bid,
    input wire [              1:0] m_axi_bresp,
    input wire                     m_axi_bvalid,
    input wire                     m_axi_arready,
    input wire [`BHN_AXI_ID_W-1:0] m_axi_rid,
    input wire [  `BHN_BEAT_W-1:0] m_axi_rdata,
    input wire [              1:0] m_axi_rresp,
    input wire                     m_axi_rlast,
    input wire                     m_axi_rvalid
);

  // ==========================================================================
  // Reset and static strap
  // ==========================================================================
  wire first_cycle;

  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  bhn_static_env #(
      .WIDTH(3)
  ) u_slice_id (
      .clk        (clk),
      .first_cycle(first_cycle),
      .value      (slice_id)
  );

  // ==========================================================================
  // Slice outputs
  // ==========================================================================
  wire                  s_req_credit;
  wire                  s_rsp_credit;
  wire                  s_dat_credit;
  wire                  m_snp_valid;
  wire [`BHN_SNP_W-1:0] m_snp_flit;
  wire                  m_rsp_valid;
  wire [`BHN_RSP_W-1:0] m_rsp_flit;
  wire                  m_dat_valid;
  wire [`BHN_DAT_W-1:0] m_dat_flit;

  // ==========================================================================
  // Slice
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
  ) u_top (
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
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_awvalid(),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_wvalid (),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arqos  (),
      .m_axi_arvalid(),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (),
      .s_axi_awid   ({`BHN_AXI_ID_W{1'b0}}),
      .s_axi_awaddr ({`BHN_ADDR_W{1'b0}}),
      .s_axi_awlen  (8'd0),
      .s_axi_awsize (3'd0),
      .s_axi_awburst(2'd0),
      .s_axi_awlock (1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot (3'd0),
      .s_axi_awqos  (4'd0),
      .s_axi_awvalid(1'b0),
      .s_axi_awready(),
      .s_axi_wdata  ({`BHN_BEAT_W{1'b0}}),
      .s_axi_wstrb  ({(`BHN_BEAT_W / 8) {1'b0}}),
      .s_axi_wlast  (1'b0),
      .s_axi_wvalid (1'b0),
      .s_axi_wready (),
      .s_axi_bid    (),
      .s_axi_bresp  (),
      .s_axi_bvalid (),
      .s_axi_bready (1'b1),
      .s_axi_arid   ({`BHN_AXI_ID_W{1'b0}}),
      .s_axi_araddr ({`BHN_ADDR_W{1'b0}}),
      .s_axi_arlen  (8'd0),
      .s_axi_arsize (3'd0),
      .s_axi_arburst(2'd0),
      .s_axi_arlock (1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot (3'd0),
      .s_axi_arqos  (4'd0),
      .s_axi_arvalid(1'b0),
      .s_axi_arready(),
      .s_axi_rid    (),
      .s_axi_rdata  (),
      .s_axi_rresp  (),
      .s_axi_rlast  (),
      .s_axi_rvalid (),
      .s_axi_rready (1'b1),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (12'd0),
      .s_apb_pwdata (32'd0),
      .s_apb_pstrb  (4'd0),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (),
      .s_apb_pready (),
      .s_apb_pslverr(),
      .irq          ()
  );

  // ==========================================================================
  // Mesh credits
  // ==========================================================================
  bhn_rx_credit_env u_req_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_req_credit),
      .valid (s_req_valid),
      .held  ()
  );

  bhn_rx_credit_env u_rsp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_rsp_credit),
      .valid (s_rsp_valid),
      .held  ()
  );

  bhn_rx_credit_env u_dat_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_dat_credit),
      .valid (s_dat_valid),
      .held  ()
  );

  bhn_tx_credit_env u_snp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_snp_credit),
      .valid (m_snp_valid),
      .given ()
  );

  bhn_tx_credit_env u_rsp_out_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_rsp_credit),
      .valid (m_rsp_valid),
      .given ()
  );

  bhn_tx_credit_env u_dat_out_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_dat_credit),
      .valid (m_dat_valid),
      .given ()
  );

  // The memory model is bound to the memory port rather than placed here.

endmodule
