// ============================================================================
// bhn_top_env.sv : slice under mesh, memory and core assumptions
// ============================================================================
`include "bhn_defs.vh"

// ============================================================================
// AXI4 memory slave, any latency from one cycle
// ============================================================================
module bhn_axi_mem_env #(
    parameter READ_IDS  = 4,
    parameter WRITE_IDS = 2
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [`BHN_AXI_ID_W-1:0] awid,
    input wire                     awvalid,
    input wire                     awready,
    input wire                     wlast,
    input wire                     wvalid,
    input wire                     wready,
    input wire [`BHN_AXI_ID_W-1:0] bid,
    input wire [              1:0] bresp,
    input wire                     bvalid,
    input wire                     bready,
    input wire [`BHN_AXI_ID_W-1:0] arid,
    input wire                     arvalid,
    input wire                     arready,
    input wire [`BHN_AXI_ID_W-1:0] rid,
    input wire [              1:0] rresp,
    input wire                     rlast,
    input wire                     rvalid,
    input wire                     rready
);

  localparam WQ_DEPTH = 4;
  localparam WQ_W = 2;

  // ==========================================================================
  // Reads in flight, one per ARID
  // ==========================================================================
  reg     [     READ_IDS-1:0] read_open;
  reg     [     READ_IDS-1:0] read_beat;
  reg                         r_hold;
  reg     [`BHN_AXI_ID_W-1:0] r_hold_id;
  reg     [              1:0] r_hold_resp;
  reg                         r_hold_last;

  wire                        ar_fire = arvalid && arready;
  wire                        r_fire = rvalid && rready;

  integer                     id;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open <= {READ_IDS{1'b0}};
      read_beat <= {READ_IDS{1'b0}};
      r_hold    <= 1'b0;
    end else begin
      for (id = 0; id < READ_IDS; id = id + 1) begin
        if (ar_fire && (arid == id)) begin
          read_open[id] <= 1'b1;
          read_beat[id] <= 1'b0;
        end else if (r_fire && (rid == id)) begin
          read_beat[id] <= 1'b1;
          if (rlast) read_open[id] <= 1'b0;
        end
      end
      r_hold <= rvalid && !rready;
    end
    r_hold_id   <= rid;
    r_hold_resp <= rresp;
    r_hold_last <= rlast;
  end

  // ==========================================================================
  // Writes: AW in order, W pairs with the oldest AW, B once both are in
  // ==========================================================================
  reg [`BHN_AXI_ID_W-1:0] wq_id[0:WQ_DEPTH-1];
  reg [WQ_W:0] wq_count;
  reg [WQ_W:0] w_early;
  reg [2:0] b_due[0:WRITE_IDS-1];
  reg b_hold;
  reg [`BHN_AXI_ID_W-1:0] b_hold_id;
  reg [1:0] b_hold_resp;

  wire aw_fire = awvalid && awready;
  wire wlast_fire = wvalid && wready && wlast;
  wire b_fire = bvalid && bready;
  wire aw_paired = aw_fire && (w_early != 0 || (wlast_fire && wq_count == 0));
  wire w_paired = wlast_fire && (wq_count != 0);
  wire [`BHN_AXI_ID_W-1:0] w_pair_id = wq_id[0];

  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      wq_count <= 0;
      w_early  <= 0;
      b_hold   <= 1'b0;
      for (id = 0; id < WRITE_IDS; id = id + 1) b_due[id] <= 3'd0;
    end else begin
      // queue of AWs waiting for their last W beat
      if (w_paired) begin
        for (slot = 0; slot < WQ_DEPTH - 1; slot = slot + 1) wq_id[slot] <= wq_id[slot+1];
      end
      if (aw_fire && !aw_paired) begin
        wq_id[wq_count-(w_paired?1 : 0)] <= awid;
      end
      wq_count <= wq_count + ((aw_fire && !aw_paired) ? 1 : 0) - (w_paired ? 1 : 0);
      w_early <= w_early + ((wlast_fire && !w_paired && !aw_paired) ? 1 : 0)
          - ((aw_paired && w_early != 0) ? 1 : 0);

      for (id = 0; id < WRITE_IDS; id = id + 1) begin
        b_due[id] <= b_due[id] + ((w_paired && w_pair_id == id) ? 1 : 0)
            + ((aw_paired && awid == id) ? 1 : 0) - ((b_fire && bid == id) ? 1 : 0);
      end
      b_hold <= bvalid && !bready;
    end
    b_hold_id   <= bid;
    b_hold_resp <= bresp;
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================
  always @(*) begin
    if (rst_n) begin
      if (rvalid) begin
        assume (rid < READ_IDS);
        assume (read_open[rid]);
        assume (rlast == read_beat[rid]);
      end
      if (r_hold) begin
        assume (rvalid && rid == r_hold_id && rresp == r_hold_resp && rlast == r_hold_last);
      end
      if (bvalid) begin
        assume (bid < WRITE_IDS);
        assume (b_due[bid] != 0);
      end
      if (b_hold) begin
        assume (bvalid && bid == b_hold_id && bresp == b_hold_resp);
      end
    end else begin
      assume (!rvalid && !bvalid);
    end
  end

endmodule

// ============================================================================
// Credit-based receive channel into the slice
// ============================================================================
module bhn_rx_credit_env (
    input wire clk,
    input wire rst_n,
    input wire credit,
    input wire valid
);

  reg [4:0] held;

  always @(posedge clk) begin
    if (!rst_n) held <= 5'd0;
    else held <= held + credit - valid;
  end

  // A flit goes only with a credit returned in an earlier cycle.
  always @(*) begin
    if (!rst_n || held == 5'd0) assume (!valid);
  end

endmodule

// ============================================================================
// Credit-based transmit channel out of the slice
// ============================================================================
module bhn_tx_credit_env #(
    parameter LIMIT = 4
) (
    input wire clk,
    input wire rst_n,
    input wire credit,
    input wire valid
);

  reg [4:0] given;

  always @(posedge clk) begin
    if (!rst_n) given <= 5'd0;
    else given <= given + credit - valid;
  end

  // The mesh keeps at most LIMIT credits at the slice, below the 31 allowed.
  always @(*) begin
    if (!rst_n || given >= LIMIT) assume (!credit);
  end

endmodule

// ============================================================================
// Proof top: the slice with DMA and APB idle
// ============================================================================
module bhn_top_formal #(
    parameter NUM_CORES   = 4,
    parameter SETS        = 2,
    parameter WAYS        = 2,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 4,
    parameter RQ_ENTRIES  = 2,
    parameter EVB_ENTRIES = 2,
    parameter WBB_LINES   = 2,
    parameter WOT_ENTRIES = 2,
    parameter ACK_ENTRIES = 2,
    parameter EVQ_ENTRIES = 2,
    parameter DIR_BANKS   = 1,
    parameter DMA_ENTRIES = 2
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
  // Reset for two cycles at the start, then never again
  // ==========================================================================
  reg [1:0] reset_cycles = 2'd0;

  always @(posedge clk) begin
    if (reset_cycles != 2'd3) reset_cycles <= reset_cycles + 2'd1;
  end

  always @(*) begin
    assume (rst_n == (reset_cycles >= 2'd2));
  end

  // Static strap
  reg [2:0] slice_id_first;

  always @(posedge clk) slice_id_first <= slice_id;

  always @(*) begin
    if (reset_cycles != 2'd0) assume (slice_id == slice_id_first);
  end

  // ==========================================================================
  // Slice outputs
  // ==========================================================================
  wire                     s_req_credit;
  wire                     s_rsp_credit;
  wire                     s_dat_credit;
  wire                     m_snp_valid;
  wire [   `BHN_SNP_W-1:0] m_snp_flit;
  wire                     m_rsp_valid;
  wire [   `BHN_RSP_W-1:0] m_rsp_flit;
  wire                     m_dat_valid;
  wire [   `BHN_DAT_W-1:0] m_dat_flit;
  wire [`BHN_AXI_ID_W-1:0] m_axi_awid;
  wire [  `BHN_ADDR_W-1:0] m_axi_awaddr;
  wire                     m_axi_awvalid;
  wire                     m_axi_wlast;
  wire                     m_axi_wvalid;
  wire                     m_axi_bready;
  wire [`BHN_AXI_ID_W-1:0] m_axi_arid;
  wire [  `BHN_ADDR_W-1:0] m_axi_araddr;
  wire                     m_axi_arvalid;
  wire                     m_axi_rready;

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
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_arlock (),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arqos  (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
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
      .valid (s_req_valid)
  );

  bhn_rx_credit_env u_rsp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_rsp_credit),
      .valid (s_rsp_valid)
  );

  bhn_rx_credit_env u_dat_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(s_dat_credit),
      .valid (s_dat_valid)
  );

  bhn_tx_credit_env u_snp_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_snp_credit),
      .valid (m_snp_valid)
  );

  bhn_tx_credit_env u_rsp_out_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_rsp_credit),
      .valid (m_rsp_valid)
  );

  bhn_tx_credit_env u_dat_out_credit (
      .clk   (clk),
      .rst_n (rst_n),
      .credit(m_dat_credit),
      .valid (m_dat_valid)
  );

  // ==========================================================================
  // Memory
  // ==========================================================================
  bhn_axi_mem_env #(
      .READ_IDS (TRACKERS),
      .WRITE_IDS(WBB_LINES)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

endmodule
