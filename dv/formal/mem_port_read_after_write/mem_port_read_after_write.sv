// ============================================================================
// mem_port_read_after_write.sv : no read of a line while it is written
// ============================================================================
`include "bhn_defs.vh"

module mem_port_read_after_write #(
    `include "bhn_proof_params.vh"
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         mrd_valid,
    input wire [ $clog2(TRACKERS)-1:0] mrd_id,
    input wire [      `BHN_LINE_W-1:0] mrd_line,
    input wire                         rd_ready,
    input wire                         trk_wbl_req_valid,
    input wire [      `BHN_LINE_W-1:0] trk_wbl_req_line,
    input wire                         trk_wbl_rel_valid,
    input wire [$clog2(WBB_LINES)-1:0] trk_wbl_rel_idx,
    input wire                         evb_wbl_req_valid,
    input wire [      `BHN_LINE_W-1:0] evb_wbl_req_line,
    input wire                         evb_wbl_rel_valid,
    input wire [$clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,
    input wire                         wbw_valid,
    input wire [$clog2(WBB_LINES)-1:0] wbw_idx,
    input wire                         wbw_beat,
    input wire                         wbl_commit_valid,
    input wire [$clog2(WBB_LINES)-1:0] wbl_commit_idx,
    input wire                         m_axi_awready,
    input wire                         m_axi_wready,
    input wire [    `BHN_AXI_ID_W-1:0] m_axi_bid,
    input wire [                  1:0] m_axi_bresp,
    input wire                         m_axi_bvalid,
    input wire                         m_axi_arready,
    input wire [    `BHN_AXI_ID_W-1:0] m_axi_rid,
    input wire [                  1:0] m_axi_rresp,
    input wire                         m_axi_rlast,
    input wire                         m_axi_rvalid,
    input wire [      `BHN_LINE_W-1:0] watched_line
);

  localparam TRK_W  = $clog2(TRACKERS);
  localparam WBL_W  = $clog2(WBB_LINES);
  localparam LINE_W = `BHN_LINE_W;

  // ==========================================================================
  // Reset and watched line
  // ==========================================================================
  wire first_cycle;

  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle(first_cycle)
  );

  bhn_static_env #(
      .WIDTH(LINE_W)
  ) u_watched_line (
      .clk        (clk),
      .first_cycle(first_cycle),
      .value      (watched_line)
  );

  // ==========================================================================
  // Memory port
  // ==========================================================================
  wire                     mrd_ready;
  wire                     rd_valid;
  wire [        TRK_W-1:0] rd_id;
  wire                     rd_last;
  wire                     trk_wbl_req_ready;
  wire [        WBL_W-1:0] trk_wbl_idx;
  wire                     evb_wbl_req_ready;
  wire [        WBL_W-1:0] evb_wbl_idx;
  wire [`BHN_AXI_ID_W-1:0] m_axi_awid;
  wire [  `BHN_ADDR_W-1:0] m_axi_awaddr;
  wire                     m_axi_awvalid;
  wire                     m_axi_bready;
  wire [  `BHN_ADDR_W-1:0] m_axi_araddr;
  wire                     m_axi_arvalid;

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
      .rd_data          (),
      .rd_err           (),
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
      .wbw_data         ({`BHN_BEAT_W{1'b0}}),
      .wbl_commit_valid (wbl_commit_valid),
      .wbl_commit_idx   (wbl_commit_idx),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (),
      .m_axi_awsize     (),
      .m_axi_awburst    (),
      .m_axi_awlock     (),
      .m_axi_awcache    (),
      .m_axi_awprot     (),
      .m_axi_awqos      (),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (),
      .m_axi_wstrb      (),
      .m_axi_wlast      (),
      .m_axi_wvalid     (),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (),
      .m_axi_arsize     (),
      .m_axi_arburst    (),
      .m_axi_arlock     (),
      .m_axi_arcache    (),
      .m_axi_arprot     (),
      .m_axi_arqos      (),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      ({`BHN_BEAT_W{1'b0}}),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (),
      .err_valid        (),
      .err_code         (),
      .err_node         (),
      .err_chan         (),
      .err_addr         (),
      .err_lost         ()
  );

  // ==========================================================================
  // Tracker reads
  // ==========================================================================
  // The tracker has one read open per id and holds a request until it is
  // taken.
  reg     [TRACKERS-1:0] read_open;
  reg                    mrd_hold;
  reg     [   TRK_W-1:0] mrd_id_last;
  reg     [  LINE_W-1:0] mrd_line_last;

  integer                id;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open <= {TRACKERS{1'b0}};
      mrd_hold  <= 1'b0;
    end else begin
      for (id = 0; id < TRACKERS; id = id + 1) begin
        if (mrd_valid && mrd_ready && (mrd_id == id)) read_open[id] <= 1'b1;
        else if (rd_valid && rd_ready && rd_last && (rd_id == id)) read_open[id] <= 1'b0;
      end
      mrd_hold <= mrd_valid && !mrd_ready;
    end
    mrd_id_last   <= mrd_id;
    mrd_line_last <= mrd_line;
  end

  always @(*) begin
    if (!rst_n) assume (!mrd_valid);
    if (mrd_valid) assume (!read_open[mrd_id]);
    if (mrd_hold) assume (mrd_valid && (mrd_id == mrd_id_last) && (mrd_line == mrd_line_last));
  end

  // ==========================================================================
  // Write-back lines
  // ==========================================================================
  // A line is reserved, written with both beats, and then committed or
  // released.
  localparam [1:0] WBL_FREE    = 2'd0;
  localparam [1:0] WBL_TRACKER = 2'd1;
  localparam [1:0] WBL_EVICT   = 2'd2;
  localparam [1:0] WBL_DONE    = 2'd3;

  reg     [       1:0] wbl_state         [0:WBB_LINES-1];
  reg     [       1:0] wbl_beats         [0:WBB_LINES-1];
  reg                  trk_req_hold;
  reg                  evb_req_hold;
  reg     [LINE_W-1:0] trk_req_line_last;
  reg     [LINE_W-1:0] evb_req_line_last;

  integer              line;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (line = 0; line < WBB_LINES; line = line + 1) begin
        wbl_state[line] <= WBL_FREE;
        wbl_beats[line] <= 2'd0;
      end
      trk_req_hold <= 1'b0;
      evb_req_hold <= 1'b0;
    end else begin
      for (line = 0; line < WBB_LINES; line = line + 1) begin
        if (trk_wbl_req_valid && trk_wbl_req_ready && (trk_wbl_idx == line)) begin
          wbl_state[line] <= WBL_TRACKER;
          wbl_beats[line] <= 2'd0;
        end else if (evb_wbl_req_valid && evb_wbl_req_ready && (evb_wbl_idx == line)) begin
          wbl_state[line] <= WBL_EVICT;
          wbl_beats[line] <= 2'd0;
        end else if ((trk_wbl_rel_valid && (trk_wbl_rel_idx == line)) ||
                     (evb_wbl_rel_valid && (evb_wbl_rel_idx == line))) begin
          wbl_state[line] <= WBL_FREE;
        end else if (wbl_commit_valid && (wbl_commit_idx == line)) begin
          wbl_state[line] <= WBL_DONE;
        end else if (wbw_valid && (wbw_idx == line)) begin
          wbl_beats[line] <= wbl_beats[line] + 2'd1;
        end
      end
      trk_req_hold <= trk_wbl_req_valid && !trk_wbl_req_ready;
      evb_req_hold <= evb_wbl_req_valid && !evb_wbl_req_ready;
    end
    trk_req_line_last <= trk_wbl_req_line;
    evb_req_line_last <= evb_wbl_req_line;
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!trk_wbl_req_valid && !evb_wbl_req_valid && !trk_wbl_rel_valid);
      assume (!evb_wbl_rel_valid && !wbw_valid && !wbl_commit_valid);
    end
    if (trk_req_hold) assume (trk_wbl_req_valid && (trk_wbl_req_line == trk_req_line_last));
    if (evb_req_hold) assume (evb_wbl_req_valid && (evb_wbl_req_line == evb_req_line_last));
    if (trk_wbl_rel_valid) assume (wbl_state[trk_wbl_rel_idx] == WBL_TRACKER);
    if (evb_wbl_rel_valid) assume (wbl_state[evb_wbl_rel_idx] == WBL_EVICT);
    if (trk_wbl_rel_valid && evb_wbl_rel_valid) assume (trk_wbl_rel_idx != evb_wbl_rel_idx);
    if (wbw_valid) begin
      assume ((wbl_state[wbw_idx] == WBL_TRACKER) || (wbl_state[wbw_idx] == WBL_EVICT));
      assume (wbw_beat == wbl_beats[wbw_idx][0]);
      assume (wbl_beats[wbw_idx] != 2'd2);
    end
    if (wbl_commit_valid) begin
      assume ((wbl_state[wbl_commit_idx] == WBL_TRACKER) ||
              (wbl_state[wbl_commit_idx] == WBL_EVICT));
      assume (wbl_beats[wbl_commit_idx] == 2'd2);
      assume (!(trk_wbl_rel_valid && (trk_wbl_rel_idx == wbl_commit_idx)));
      assume (!(evb_wbl_rel_valid && (evb_wbl_rel_idx == wbl_commit_idx)));
    end
    if (wbw_valid && wbl_commit_valid) assume (wbw_idx != wbl_commit_idx);
    if (wbw_valid && trk_wbl_rel_valid) assume (wbw_idx != trk_wbl_rel_idx);
    if (wbw_valid && evb_wbl_rel_valid) assume (wbw_idx != evb_wbl_rel_idx);
  end

  // ==========================================================================
  // Writes of the watched line between AW and B
  // ==========================================================================
  // B returns in order per AWID, so one bit per write says whether it was
  // the watched line.
  reg  [1:0] id_count     [0:WBB_LINES-1];
  reg  [1:0] id_watched   [0:WBB_LINES-1];
  reg  [2:0] watched_open;

  wire       aw_fire    = m_axi_awvalid && m_axi_awready;
  wire       b_fire     = m_axi_bvalid && m_axi_bready;
  wire       aw_watched = (m_axi_awaddr[6+:LINE_W] == watched_line);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (line = 0; line < WBB_LINES; line = line + 1) begin
        id_count[line]   <= 2'd0;
        id_watched[line] <= 2'd0;
      end
    end else begin
      for (line = 0; line < WBB_LINES; line = line + 1) begin
        case ({
          aw_fire && (m_axi_awid == line), b_fire && (m_axi_bid == line)
        })
          2'b10: begin
            id_watched[line][id_count[line][0]] <= aw_watched;
            id_count[line] <= id_count[line] + 2'd1;
          end
          2'b01: begin
            id_watched[line] <= {1'b0, id_watched[line][1]};
            id_count[line]   <= id_count[line] - 2'd1;
          end
          2'b11: begin
            id_watched[line] <= (id_count[line] == 2'd1) ? {1'b0, aw_watched}
                : {aw_watched, id_watched[line][1]};
          end
          default: ;
        endcase
      end
    end
  end

  always @(*) begin
    watched_open = 3'd0;
    for (line = 0; line < WBB_LINES; line = line + 1) begin
      if ((id_count[line] >= 2'd1) && id_watched[line][0]) watched_open = watched_open + 3'd1;
      if ((id_count[line] == 2'd2) && id_watched[line][1]) watched_open = watched_open + 3'd1;
    end
  end

  // ==========================================================================
  // A read of the watched line waits for its writes
  // ==========================================================================
  // A read issues in the first cycle of its ARVALID. A read still waiting for
  // ARREADY when a later write of its line leaves was issued first, and AXI
  // leaves the two unordered, so only the issue cycle is checked.
  reg ar_waiting;

  always @(posedge clk) begin
    ar_waiting <= rst_n && m_axi_arvalid && !m_axi_arready;
  end

  wire ar_watched = m_axi_arvalid && !ar_waiting && (m_axi_araddr[6+:LINE_W] == watched_line);
  wire aw_pending = m_axi_awvalid && aw_watched;

  always @(posedge clk) begin
    if (rst_n) begin
      a_read_after_write : assert (!ar_watched || ((watched_open == 3'd0) && !aw_pending));
      a_two_writes_per_awid : assert ((id_count[0] <= 2'd2) && (id_count[WBB_LINES-1] <= 2'd2));
    end
  end

endmodule
