// ============================================================================
// bhn_axi_mem_env.sv : AXI4 memory slave, any latency from one cycle
// ============================================================================
`include "bhn_defs.vh"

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

  localparam AW_QUEUE_DEPTH = 4;
  localparam AW_QUEUE_W     = 2;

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
  wire                        r_fire  = rvalid && rready;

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
  // Writes in flight
  // ==========================================================================
  // AW addresses queue in order and the last W beat pairs with the oldest one.
  // A B response is due once both halves of a write are in.
  reg     [`BHN_AXI_ID_W-1:0] aw_queue_id   [0:AW_QUEUE_DEPTH-1];
  reg     [     AW_QUEUE_W:0] aw_queue_count;
  reg     [     AW_QUEUE_W:0] w_early;
  reg     [              2:0] b_due         [0:WRITE_IDS-1];
  reg                         b_hold;
  reg     [`BHN_AXI_ID_W-1:0] b_hold_id;
  reg     [              1:0] b_hold_resp;

  wire                        aw_fire    = awvalid && awready;
  wire                        wlast_fire = wvalid && wready && wlast;
  wire                        b_fire     = bvalid && bready;
  wire                        w_paired   = wlast_fire && (aw_queue_count != 0);
  wire    [`BHN_AXI_ID_W-1:0] w_pair_id  = aw_queue_id[0];
  wire                        aw_paired  = aw_fire &&
      (w_early != 0 || (wlast_fire && aw_queue_count == 0));

  integer                     slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue_count <= 0;
      w_early        <= 0;
      b_hold         <= 1'b0;
      for (id = 0; id < WRITE_IDS; id = id + 1) b_due[id] <= 3'd0;
    end else begin
      // AW queue
      if (w_paired) begin
        for (slot = 0; slot < AW_QUEUE_DEPTH - 1; slot = slot + 1) begin
          aw_queue_id[slot] <= aw_queue_id[slot+1];
        end
      end
      if (aw_fire && !aw_paired) begin
        aw_queue_id[aw_queue_count-(w_paired ? 1 : 0)] <= awid;
      end
      aw_queue_count <= aw_queue_count + ((aw_fire && !aw_paired) ? 1 : 0) - (w_paired ? 1 : 0);
      w_early <= w_early + ((wlast_fire && !w_paired && !aw_paired) ? 1 : 0)
          - ((aw_paired && w_early != 0) ? 1 : 0);

      // B responses due per AWID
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
// Memory behind the memory port
// ============================================================================
bind bhn_mem_port bhn_axi_mem_env #(
    .READ_IDS (TRACKERS),
    .WRITE_IDS(WBB_LINES)
) u_mem_env (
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
