// ============================================================================
// bhn_dma_port.v : AXI4 DMA slave answering every burst with SLVERR
// ============================================================================
`include "bhn_defs.vh"

module bhn_dma_port (
    input wire clk,
    input wire rst_n,
    input wire init_done,

    // AXI4 write address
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

    // AXI4 write data
    input  wire [  `BHN_BEAT_W-1:0] s_axi_wdata,
    input  wire [`BHN_BEAT_W/8-1:0] s_axi_wstrb,
    input  wire                     s_axi_wlast,
    input  wire                     s_axi_wvalid,
    output wire                     s_axi_wready,

    // AXI4 write response
    output wire [`BHN_AXI_ID_W-1:0] s_axi_bid,
    output wire [              1:0] s_axi_bresp,
    output wire                     s_axi_bvalid,
    input  wire                     s_axi_bready,

    // AXI4 read address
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

    // AXI4 read data
    output wire [`BHN_AXI_ID_W-1:0] s_axi_rid,
    output wire [  `BHN_BEAT_W-1:0] s_axi_rdata,
    output wire [              1:0] s_axi_rresp,
    output wire                     s_axi_rlast,
    output wire                     s_axi_rvalid,
    input  wire                     s_axi_rready
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam ID_W = `BHN_AXI_ID_W;
  localparam ADDR_QUEUE = 2;
  localparam QUEUE_CNT_W = $clog2(ADDR_QUEUE + 1);
  localparam WDONE_W = 2;
  localparam [WDONE_W-1:0] WDONE_MAX = {WDONE_W{1'b1}};

  // The I/O port is not built yet, so addresses, attributes and write data
  // are accepted and ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst,
                         s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_awqos,
                         s_axi_wdata, s_axi_wstrb, s_axi_araddr, s_axi_arsize,
                         s_axi_arburst, s_axi_arlock, s_axi_arcache, s_axi_arprot,
                         s_axi_arqos};
  wire [QUEUE_CNT_W-1:0] aw_queue_count;
  wire [QUEUE_CNT_W-1:0] ar_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Write address queue
  // ==========================================================================
  wire aw_queue_ready;
  wire aw_head_valid;
  wire [ID_W-1:0] aw_head_id;
  wire b_load;

  assign s_axi_awready = init_done && aw_queue_ready;

  bhn_fifo #(
      .DEPTH(ADDR_QUEUE),
      .WIDTH(ID_W)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axi_awvalid && init_done),
      .in_ready (aw_queue_ready),
      .in_data  (s_axi_awid),
      .out_valid(aw_head_valid),
      .out_ready(b_load),
      .out_data (aw_head_id),
      .count    (aw_queue_count)
  );

  // ==========================================================================
  // Write data, counted by burst
  // ==========================================================================
  reg  [WDONE_W-1:0] wdone_count_reg;
  reg  [WDONE_W-1:0] wdone_count_next;
  reg                wready_reg;

  // Write data is taken from the first cycle after reset, ahead of its
  // address if the master sends it first.
  wire               wlast_taken = s_axi_wvalid && wready_reg && s_axi_wlast;

  always @(*) begin
    wdone_count_next = wdone_count_reg + {{(WDONE_W - 1) {1'b0}}, wlast_taken}
                       - {{(WDONE_W - 1) {1'b0}}, b_load};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wdone_count_reg <= {WDONE_W{1'b0}};
      wready_reg      <= 1'b0;
    end else begin
      wdone_count_reg <= wdone_count_next;
      wready_reg      <= (wdone_count_next != WDONE_MAX);
    end
  end

  assign s_axi_wready = wready_reg;

  // ==========================================================================
  // Write response
  // ==========================================================================
  reg            bvalid_reg;
  reg [ID_W-1:0] bid_reg;

  assign b_load = aw_head_valid && (wdone_count_reg != {WDONE_W{1'b0}}) &&
                  (!bvalid_reg || s_axi_bready);

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg <= 1'b0;
    end else if (!bvalid_reg || s_axi_bready) begin
      bvalid_reg <= b_load;
    end
  end

  always @(posedge clk) begin
    if (b_load) begin
      bid_reg <= aw_head_id;
    end
  end

  assign s_axi_bid    = bid_reg;
  assign s_axi_bresp  = `BHN_AXI_SLVERR;
  assign s_axi_bvalid = bvalid_reg;

  // ==========================================================================
  // Read address queue
  // ==========================================================================
  wire            ar_queue_ready;
  wire            ar_head_valid;
  wire [ID_W-1:0] ar_head_id;
  wire [     7:0] ar_head_len;
  wire            burst_load;

  assign s_axi_arready = init_done && ar_queue_ready;

  bhn_fifo #(
      .DEPTH(ADDR_QUEUE),
      .WIDTH(ID_W + 8)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axi_arvalid && init_done),
      .in_ready (ar_queue_ready),
      .in_data  ({s_axi_arid, s_axi_arlen}),
      .out_valid(ar_head_valid),
      .out_ready(burst_load),
      .out_data ({ar_head_id, ar_head_len}),
      .count    (ar_queue_count)
  );

  // ==========================================================================
  // Read burst
  // ==========================================================================
  reg             burst_valid_reg;
  reg  [ID_W-1:0] burst_id_reg;
  reg  [     7:0] burst_left_reg;
  reg             rvalid_reg;
  reg  [ID_W-1:0] rid_reg;
  reg             rlast_reg;

  wire            r_slot_free = !rvalid_reg || s_axi_rready;
  wire            beat_send = burst_valid_reg && r_slot_free;
  wire            burst_end = beat_send && (burst_left_reg == 8'd0);
  assign burst_load = ar_head_valid && (!burst_valid_reg || burst_end);

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_valid_reg <= 1'b0;
    end else if (burst_load) begin
      burst_valid_reg <= 1'b1;
    end else if (burst_end) begin
      burst_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (burst_load) begin
      burst_id_reg   <= ar_head_id;
      burst_left_reg <= ar_head_len;
    end else if (beat_send) begin
      burst_left_reg <= burst_left_reg - 8'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rlast_reg  <= 1'b0;
    end else if (r_slot_free) begin
      rvalid_reg <= beat_send;
      rlast_reg  <= burst_end;
    end
  end

  always @(posedge clk) begin
    if (beat_send) begin
      rid_reg <= burst_id_reg;
    end
  end

  assign s_axi_rid    = rid_reg;
  assign s_axi_rdata  = {`BHN_BEAT_W{1'b0}};
  assign s_axi_rresp  = `BHN_AXI_SLVERR;
  assign s_axi_rlast  = rlast_reg;
  assign s_axi_rvalid = rvalid_reg;

endmodule
