// ============================================================================
// bhn_dma_port_chk.sv : DMA slave handshake, order and entry assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_dma_port_chk #(
    parameter DMA_ENTRIES = 4,
    parameter DMA_W       = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_awid,
    input logic [  `BHN_ADDR_W-1:0] s_axi_awaddr,
    input logic [              7:0] s_axi_awlen,
    input logic [              2:0] s_axi_awsize,
    input logic [              1:0] s_axi_awburst,
    input logic                     s_axi_awlock,
    input logic                     s_axi_awvalid,
    input logic                     s_axi_awready,
    input logic [  `BHN_BEAT_W-1:0] s_axi_wdata,
    input logic [`BHN_BEAT_W/8-1:0] s_axi_wstrb,
    input logic                     s_axi_wlast,
    input logic                     s_axi_wvalid,
    input logic                     s_axi_wready,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_bid,
    input logic [              1:0] s_axi_bresp,
    input logic                     s_axi_bvalid,
    input logic                     s_axi_bready,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_arid,
    input logic [  `BHN_ADDR_W-1:0] s_axi_araddr,
    input logic [              7:0] s_axi_arlen,
    input logic [              2:0] s_axi_arsize,
    input logic [              1:0] s_axi_arburst,
    input logic                     s_axi_arlock,
    input logic                     s_axi_arvalid,
    input logic                     s_axi_arready,
    input logic [`BHN_AXI_ID_W-1:0] s_axi_rid,
    input logic [  `BHN_BEAT_W-1:0] s_axi_rdata,
    input logic [              1:0] s_axi_rresp,
    input logic                     s_axi_rlast,
    input logic                     s_axi_rvalid,
    input logic                     s_axi_rready,
    input logic                     dma_req_valid,
    input logic                     dma_req_ready,
    input logic                     dma_req_write,
    input logic                     dma_req_full,
    input logic [        DMA_W-1:0] dma_req_entry,
    input logic [  `BHN_ADDR_W-1:0] dma_req_addr,
    input logic                     dma_rd_valid,
    input logic [        DMA_W-1:0] dma_rd_entry,
    input logic                     dma_end_valid,
    input logic [        DMA_W-1:0] dma_end_entry,
    input logic                     err_valid,
    input logic                     err_lost,
    input logic [  DMA_ENTRIES-1:0] entry_valid,
    input logic [  DMA_ENTRIES-1:0] entry_held,
    input logic [  DMA_ENTRIES-1:0] entry_write,
    input logic [        DMA_W-1:0] aw_entry,
    input logic [        DMA_W-1:0] ar_entry,
    input logic [        DMA_W-1:0] b_entry,
    input logic [        DMA_W-1:0] r_entry
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held_until_taken(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // ==========================================================================
  // Requester rules
  // ==========================================================================
  a_aw_hold :
  assert property (held_until_taken(
      s_axi_awvalid,
      s_axi_awready,
      {
        s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awlock
      }
  ));

  a_ar_hold :
  assert property (held_until_taken(
      s_axi_arvalid,
      s_axi_arready,
      {
        s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, s_axi_arlock
      }
  ));

  a_w_hold :
  assert property (held_until_taken(
      s_axi_wvalid, s_axi_wready, {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  // ==========================================================================
  // Completer rules
  // ==========================================================================
  a_b_hold :
  assert property (held_until_taken(s_axi_bvalid, s_axi_bready, {s_axi_bid, s_axi_bresp}));

  a_r_hold :
  assert property (held_until_taken(
      s_axi_rvalid, s_axi_rready, {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  // The default disable is switched off to check the cycle after reset.
  a_quiet_after_reset :
  assert property (disable iff (1'b0)
      !rst_n |=> !s_axi_awready && !s_axi_arready && !s_axi_wready && !s_axi_bvalid &&
      !s_axi_rvalid && !dma_req_valid && !err_valid);

  a_closed_until_init :
  assert property (!init_done |-> !s_axi_awready && !s_axi_arready);

  a_no_bexokay :
  assert property (s_axi_bvalid |-> s_axi_bresp != `BHN_AXI_EXOKAY);

  a_no_rexokay :
  assert property (s_axi_rvalid |-> s_axi_rresp != `BHN_AXI_EXOKAY);

  a_lost_with_valid :
  assert property (err_lost |-> err_valid);

  // ==========================================================================
  // Tracker requests
  // ==========================================================================
  a_req_hold :
  assert property (held_until_taken(
      dma_req_valid, dma_req_ready, {dma_req_entry, dma_req_write, dma_req_full, dma_req_addr}
  ));

  // ==========================================================================
  // Transaction bookkeeping
  // ==========================================================================
  typedef struct packed {
    logic [`BHN_AXI_ID_W-1:0] id;
    logic [DMA_W-1:0]         entry;
    logic [7:0]               len;
  } burst_t;

  burst_t                   w_expect   [          $];
  burst_t                   b_pending  [          $];
  burst_t                   r_pending  [          $];
  logic   [DMA_ENTRIES-1:0] sent;
  int                       w_beat;
  int                       r_beat     [DMA_ENTRIES];
  int                       open_count;

  // Oldest open burst of the ID
  function automatic int response_slot(ref burst_t list[$], input logic [`BHN_AXI_ID_W-1:0] id,
                                       input logic [DMA_W-1:0] entry, input string channel,
                                       input string kind);
    for (int k = 0; k < list.size(); k++) begin
      if (list[k].id == id) begin
        if (list[k].entry != entry) begin
          $error("%s for ID %0h from entry %0d ahead of older entry %0d", channel, id, entry,
                 list[k].entry);
        end
        return k;
      end
    end
    $error("%s with ID %0h and no %s of that ID open", channel, id, kind);
    return -1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_expect.delete();
      b_pending.delete();
      r_pending.delete();
      sent       <= '0;
      w_beat     <= 0;
      open_count <= 0;
      for (int e = 0; e < DMA_ENTRIES; e++) begin
        r_beat[e] <= 0;
      end
    end else begin
      int opened;
      int closed;
      int slot;
      opened = 0;
      closed = 0;

      if (s_axi_awvalid && s_axi_awready) begin
        if (entry_valid[aw_entry] || entry_held[aw_entry]) begin
          $error("write taken into busy DMA entry %0d", aw_entry);
        end
        w_expect.push_back('{id: s_axi_awid, entry: aw_entry, len: s_axi_awlen});
        b_pending.push_back('{id: s_axi_awid, entry: aw_entry, len: s_axi_awlen});
        opened++;
      end
      if (s_axi_arvalid && s_axi_arready) begin
        if (entry_valid[ar_entry] || entry_held[ar_entry]) begin
          $error("read taken into busy DMA entry %0d", ar_entry);
        end
        if (s_axi_awvalid && s_axi_awready && (aw_entry == ar_entry)) begin
          $error("write and read taken into one DMA entry %0d", ar_entry);
        end
        r_pending.push_back('{id: s_axi_arid, entry: ar_entry, len: s_axi_arlen});
        opened++;
      end

      // W beats of taken writes
      if (s_axi_wready && (w_expect.size() == 0)) begin
        $error("WREADY with no write expecting beats");
      end
      if (s_axi_wvalid && s_axi_wready && (w_expect.size() != 0)) begin
        if (w_beat == int'(w_expect[0].len)) begin
          void'(w_expect.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // B order per ID
      if (s_axi_bvalid && s_axi_bready) begin
        slot = response_slot(b_pending, s_axi_bid, b_entry, "B", "write");
        if (slot >= 0) begin
          b_pending.delete(slot);
          closed++;
        end
      end

      // R order per ID and RLAST
      if (s_axi_rvalid && s_axi_rready) begin
        slot = response_slot(r_pending, s_axi_rid, r_entry, "R", "read");
        if (slot >= 0) begin
          if (s_axi_rlast != (r_beat[r_entry] == int'(r_pending[slot].len))) begin
            $error("RLAST %0b on beat %0d of a burst of %0d", s_axi_rlast, r_beat[r_entry],
                   int'(r_pending[slot].len) + 1);
          end
          if (s_axi_rlast) begin
            r_pending.delete(slot);
            r_beat[r_entry] <= 0;
            closed++;
          end else begin
            r_beat[r_entry] <= r_beat[r_entry] + 1;
          end
        end
      end

      open_count <= open_count + opened - closed;

      // Requests and ends
      if (dma_req_valid) begin
        if (!entry_valid[dma_req_entry] || sent[dma_req_entry]) begin
          $error("tracker request for DMA entry %0d, which is free or already sent", dma_req_entry);
        end
        if (dma_req_write != entry_write[dma_req_entry]) begin
          $error("tracker request direction differs from DMA entry %0d", dma_req_entry);
        end
      end
      if (dma_rd_valid && !(sent[dma_rd_entry] && !entry_write[dma_rd_entry])) begin
        $error("read data for DMA entry %0d, which has no read at the home node", dma_rd_entry);
      end
      if (dma_end_valid && !sent[dma_end_entry]) begin
        $error("end for DMA entry %0d, which never went to the home node", dma_end_entry);
      end
      for (int e = 0; e < DMA_ENTRIES; e++) begin
        if ((dma_req_valid && dma_req_ready && (int'(dma_req_entry) == e)) ||
            (sent[e] && !(dma_end_valid && (int'(dma_end_entry) == e)))) begin
          sent[e] <= 1'b1;
        end else begin
          sent[e] <= 1'b0;
        end
      end
    end
  end

  // An address channel waiting alone with an entry free is taken within two
  // cycles, whatever the turn between the channels says.
  int aw_alone;
  int ar_alone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_alone <= 0;
      ar_alone <= 0;
    end else begin
      aw_alone <= (init_done && s_axi_awvalid && !s_axi_awready && !s_axi_arvalid &&
                   !(&(entry_valid | entry_held))) ? aw_alone + 1 : 0;
      ar_alone <= (init_done && s_axi_arvalid && !s_axi_arready && !s_axi_awvalid &&
                   !(&(entry_valid | entry_held))) ? ar_alone + 1 : 0;
    end
  end

  a_alone_taken :
  assert property (aw_alone <= 2 && ar_alone <= 2);

  // Held address in a free entry
  a_held_entry_free :
  assert property ((entry_held & entry_valid) == '0);

  // Entries in use
  a_entry_count :
  assert property (open_count <= DMA_ENTRIES && open_count == $countones(entry_valid | entry_held));

endmodule

bind bhn_dma_port bhn_dma_port_chk #(
    .DMA_ENTRIES(DMA_ENTRIES),
    .DMA_W      (DMA_W)
) u_bhn_dma_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (init_done),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awsize (s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awlock (s_axi_awlock),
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
    .dma_rd_valid (dma_rd_valid),
    .dma_rd_entry (dma_rd_entry),
    .dma_end_valid(dma_end_valid),
    .dma_end_entry(dma_end_entry),
    .err_valid    (err_valid),
    .err_lost     (err_lost),
    .entry_valid  (entry_valid),
    .entry_held   (hold_onehot),
    .entry_write  (entry_write),
    .aw_entry     (aw_entry),
    .ar_entry     (ar_entry),
    .b_entry      (u_resp.b_entry_reg),
    .r_entry      (u_resp.r_out_entry)
);
