// ============================================================================
// bhn_dma_port_chk.sv : AXI4 slave handshake and burst assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_dma_port_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_awid,
    input logic [              7:0] s_axi_awlen,
    input logic                     s_axi_awvalid,
    input logic                     s_axi_awready,
    input logic                     s_axi_wlast,
    input logic                     s_axi_wvalid,
    input logic                     s_axi_wready,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_bid,
    input logic [              1:0] s_axi_bresp,
    input logic                     s_axi_bvalid,
    input logic                     s_axi_bready,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_arid,
    input logic [              7:0] s_axi_arlen,
    input logic                     s_axi_arvalid,
    input logic                     s_axi_arready,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_rid,
    input logic [              1:0] s_axi_rresp,
    input logic                     s_axi_rlast,
    input logic                     s_axi_rvalid,
    input logic                     s_axi_rready
);

  // ==========================================================================
  // Requester rules
  // ==========================================================================
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awlen}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_arlen}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wlast
  ));

  // ==========================================================================
  // Completer rules
  // ==========================================================================
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rlast}
  ));

  a_closed_until_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_axi_awready && !s_axi_arready);

  a_bresp_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> s_axi_bresp == `BHN_AXI_SLVERR);

  a_rresp_slverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rresp == `BHN_AXI_SLVERR);

  // ==========================================================================
  // Burst bookkeeping
  // ==========================================================================
  typedef struct packed {
    logic [`BHN_AXI_ID_W-1:0] id;
    logic [7:0]               len;
  } burst_t;

  burst_t ar_pending[$];
  burst_t aw_pending[$];
  int     r_beat;
  int     w_bursts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pending.delete();
      aw_pending.delete();
      r_beat   <= 0;
      w_bursts <= 0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        ar_pending.push_back('{id: s_axi_arid, len: s_axi_arlen});
      end
      if (s_axi_awvalid && s_axi_awready) begin
        aw_pending.push_back('{id: s_axi_awid, len: s_axi_awlen});
      end
      if (s_axi_rvalid && s_axi_rready) begin
        if (ar_pending.size() == 0) begin
          $error("R beat with no read burst outstanding");
        end else begin
          if (s_axi_rid != ar_pending[0].id) begin
            $error("RID %0h, expected %0h", s_axi_rid, ar_pending[0].id);
          end
          if (s_axi_rlast != (r_beat == int'(ar_pending[0].len))) begin
            $error("RLAST %0b on beat %0d of a burst of %0d", s_axi_rlast, r_beat,
                   int'(ar_pending[0].len) + 1);
          end
          if (s_axi_rlast) begin
            void'(ar_pending.pop_front());
            r_beat <= 0;
          end else begin
            r_beat <= r_beat + 1;
          end
        end
      end
      if (s_axi_bvalid && s_axi_bready) begin
        if (aw_pending.size() == 0 || w_bursts == 0) begin
          $error("B response before its address and data were taken");
        end else begin
          if (s_axi_bid != aw_pending[0].id) begin
            $error("BID %0h, expected %0h", s_axi_bid, aw_pending[0].id);
          end
          void'(aw_pending.pop_front());
        end
      end
      w_bursts <= w_bursts + int'(s_axi_wvalid && s_axi_wready && s_axi_wlast)
                  - int'(s_axi_bvalid && s_axi_bready);
    end
  end

endmodule

bind bhn_dma_port bhn_dma_port_chk u_bhn_dma_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wlast  (s_axi_wlast),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_arid   (s_axi_arid),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready)
);
