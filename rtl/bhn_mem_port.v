// ============================================================================
// bhn_mem_port.v : AXI4 memory master with write-back ordering
// ============================================================================
`include "bhn_defs.vh"

module bhn_mem_port #(
    parameter TRACKERS     = 64,
    parameter WBB_LINES    = 16,
    parameter WOT_ENTRIES  = 32,
    parameter PEND_ENTRIES = 4
) (
    input wire clk,
    input wire rst_n,

    // Memory reads from the trackers
    input  wire                        mrd_valid,
    output wire                        mrd_ready,
    input  wire [$clog2(TRACKERS)-1:0] mrd_id,
    input  wire [     `BHN_LINE_W-1:0] mrd_line,

    // Read data to the line buffer
    output wire                        rd_valid,
    input  wire                        rd_ready,
    output wire [$clog2(TRACKERS)-1:0] rd_id,
    output wire                        rd_last,
    output wire [     `BHN_BEAT_W-1:0] rd_data,
    output wire                        rd_err,

    // WB line reservation, tracker and eviction ports
    input  wire                         trk_wbl_req_valid,
    output wire                         trk_wbl_req_ready,
    input  wire [      `BHN_LINE_W-1:0] trk_wbl_req_line,
    output wire [$clog2(WBB_LINES)-1:0] trk_wbl_idx,
    input  wire                         trk_wbl_rel_valid,
    input  wire [$clog2(WBB_LINES)-1:0] trk_wbl_rel_idx,
    input  wire                         evb_wbl_req_valid,
    output wire                         evb_wbl_req_ready,
    input  wire [      `BHN_LINE_W-1:0] evb_wbl_req_line,
    output wire [$clog2(WBB_LINES)-1:0] evb_wbl_idx,
    input  wire                         evb_wbl_rel_valid,
    input  wire [$clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,

    // WB line data and commit from the DAT steering
    input wire                         wbw_valid,
    input wire [$clog2(WBB_LINES)-1:0] wbw_idx,
    input wire                         wbw_beat,
    input wire [      `BHN_BEAT_W-1:0] wbw_data,
    input wire                         wbl_commit_valid,
    input wire [$clog2(WBB_LINES)-1:0] wbl_commit_idx,

    // AXI4 master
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

    // Error events
    output wire                   err_valid,
    output wire [            3:0] err_code,
    output wire [            5:0] err_node,
    output wire [            1:0] err_chan,
    output wire [`BHN_ADDR_W-1:0] err_addr,
    output wire                   err_lost
);

  localparam WBB_W = $clog2(WBB_LINES);
  localparam WOT_W = $clog2(WOT_ENTRIES);
  localparam LINE_W = `BHN_LINE_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam OFFSET_W = `BHN_ADDR_W - `BHN_LINE_W;
  localparam [1:0] CHAN_AXI = 2'd3;
  localparam [WBB_LINES-1:0] LINE_ONE = {{(WBB_LINES - 1) {1'b0}}, 1'b1};
  localparam [WOT_ENTRIES-1:0] ENTRY_ONE = {{(WOT_ENTRIES - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // WB line storage and write ordering table
  // ==========================================================================
  wire [       WBB_LINES-1:0] wb_line_valid;
  wire [WBB_LINES*LINE_W-1:0] wb_line_addr;
  wire [       WBB_LINES-1:0] wb_line_free;
  wire                        w_read;
  wire [           WBB_W-1:0] w_read_idx;
  wire                        w_read_beat;
  wire [          BEAT_W-1:0] w_read_data;
  wire                        w_done;
  wire [           WBB_W-1:0] w_done_idx;

  bhn_wb_buffer #(
      .WBB_LINES(WBB_LINES)
  ) u_wb_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .wrd_valid        (w_read),
      .wrd_idx          (w_read_idx),
      .wrd_beat         (w_read_beat),
      .wrd_data         (w_read_data),
      .wdone_valid      (w_done),
      .wdone_idx        (w_done_idx),
      .line_valid       (wb_line_valid),
      .line_addr        (wb_line_addr),
      .line_free        (wb_line_free)
  );

  wire                   aw_issue;
  wire [  WBB_LINES-1:0] cm_grant;
  wire [      WOT_W-1:0] wot_alloc_idx;
  wire                   wot_full;
  reg                    b_valid_reg;
  reg  [            1:0] b_resp_reg;
  wire [WOT_ENTRIES-1:0] wot_retire_vec;
  wire [     LINE_W-1:0] wot_retired_line;
  wire                   wot_b_unexpected;
  wire [     LINE_W-1:0] issue_line;
  wire [      WBB_W-1:0] issue_idx;
  wire [     LINE_W-1:0] commit_line;
  wire [WOT_ENTRIES-1:0] commit_wot_match;
  wire [     LINE_W-1:0] mrd_line_staged;
  wire [WOT_ENTRIES-1:0] mrd_wot_match;
  wire                   wot_empty;

  bhn_write_order #(
      .WBB_LINES  (WBB_LINES),
      .WOT_ENTRIES(WOT_ENTRIES)
  ) u_write_order (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (aw_issue),
      .alloc_line  (issue_line),
      .alloc_id    (issue_idx),
      .alloc_id_vec(cm_grant),
      .alloc_idx   (wot_alloc_idx),
      .full        (wot_full),
      .empty       (wot_empty),
      .b_in_valid  (m_axi_bvalid && m_axi_bready),
      .b_in_id     (m_axi_bid),
      .b_valid     (b_valid_reg),
      .retire_vec  (wot_retire_vec),
      .retired_line(wot_retired_line),
      .b_unexpected(wot_b_unexpected),
      .rd_line     (mrd_line_staged),
      .rd_match    (mrd_wot_match),
      .wr_line     (commit_line),
      .wr_match    (commit_wot_match)
  );

  // ==========================================================================
  // Wait set events
  // ==========================================================================
  // Waiting reads and committed lines keep their wait sets up to date from
  // these events, so only new reservations are compared with waiting reads.
  //
  // A wait on a WB line moves to its write ordering entry one cycle after the
  // AW issue. The line stays held until its last W beat, at least two cycles
  // later, so no waiter loses its dependency in between.
  reg                    moved_valid_reg;
  reg  [      WBB_W-1:0] moved_idx_reg;
  reg  [      WOT_W-1:0] moved_wot_reg;
  wire [  WBB_LINES-1:0] moved_vec;
  wire [WOT_ENTRIES-1:0] moved_wot_vec = ENTRY_ONE << moved_wot_reg;

  assign moved_vec = moved_valid_reg ? (LINE_ONE << moved_idx_reg) : {WBB_LINES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      moved_valid_reg <= 1'b0;
    end else begin
      moved_valid_reg <= aw_issue;
    end
  end

  always @(posedge clk) begin
    moved_idx_reg <= issue_idx;
    moved_wot_reg <= wot_alloc_idx;
  end

  // ==========================================================================
  // Reads
  // ==========================================================================
  reg               out_of_reset_reg;
  wire              r_err_pulse;
  wire [LINE_W-1:0] r_err_line;

  bhn_mem_read #(
      .TRACKERS    (TRACKERS),
      .WBB_LINES   (WBB_LINES),
      .WOT_ENTRIES (WOT_ENTRIES),
      .PEND_ENTRIES(PEND_ENTRIES)
  ) u_mem_read (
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
      .wb_line_valid    (wb_line_valid),
      .wb_line_addr     (wb_line_addr),
      .wb_line_free     (wb_line_free),
      .trk_wbl_req_valid(trk_wbl_req_valid),
      .trk_wbl_req_ready(trk_wbl_req_ready),
      .trk_wbl_req_line (trk_wbl_req_line),
      .trk_wbl_idx      (trk_wbl_idx),
      .evb_wbl_req_valid(evb_wbl_req_valid),
      .evb_wbl_req_ready(evb_wbl_req_ready),
      .evb_wbl_req_line (evb_wbl_req_line),
      .evb_wbl_idx      (evb_wbl_idx),
      .lookup_line      (mrd_line_staged),
      .lookup_wot_match (mrd_wot_match),
      .wot_empty        (wot_empty),
      .wot_retire_vec   (wot_retire_vec),
      .moved_vec        (moved_vec),
      .moved_wot_vec    (moved_wot_vec),
      .axi_open         (out_of_reset_reg),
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
      .err_valid        (r_err_pulse),
      .err_line         (r_err_line)
  );

  // ==========================================================================
  // Writes
  // ==========================================================================
  bhn_mem_write #(
      .WBB_LINES  (WBB_LINES),
      .WOT_ENTRIES(WOT_ENTRIES)
  ) u_mem_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .wbl_commit_valid(wbl_commit_valid),
      .wbl_commit_idx  (wbl_commit_idx),
      .wb_line_addr    (wb_line_addr),
      .w_read          (w_read),
      .w_read_idx      (w_read_idx),
      .w_read_beat     (w_read_beat),
      .w_read_data     (w_read_data),
      .w_done          (w_done),
      .w_done_idx      (w_done_idx),
      .aw_issue        (aw_issue),
      .issue_idx       (issue_idx),
      .issue_line      (issue_line),
      .issue_id_vec    (cm_grant),
      .lookup_line     (commit_line),
      .lookup_wot_match(commit_wot_match),
      .wot_full        (wot_full),
      .wot_retire_vec  (wot_retire_vec),
      .moved_vec       (moved_vec),
      .moved_wot_vec   (moved_wot_vec),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready)
  );

  // ==========================================================================
  // B channel
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid && m_axi_bready;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_resp_reg <= m_axi_bresp;
    end
  end

  // B and R are refused while the port is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_reg <= 1'b0;
    end else begin
      out_of_reset_reg <= 1'b1;
    end
  end

  assign m_axi_bready = out_of_reset_reg;

  // ==========================================================================
  // Error events
  // ==========================================================================
  // A read error and a write error in one cycle are reported in turn, and
  // the write error waits in the hold register meanwhile.
  reg               r_err_reg;
  reg               w_err_reg;
  reg               hold_valid_reg;
  reg  [LINE_W-1:0] hold_line_reg;
  reg               err_valid_reg;
  reg  [       3:0] err_code_reg;
  reg  [LINE_W-1:0] err_line_reg;
  wire              b_error = b_valid_reg && (wot_b_unexpected || (b_resp_reg != `BHN_AXI_OKAY));

  always @(posedge clk) begin
    if (!rst_n) begin
      r_err_reg      <= 1'b0;
      w_err_reg      <= 1'b0;
      hold_valid_reg <= 1'b0;
      err_valid_reg  <= 1'b0;
    end else begin
      r_err_reg     <= r_err_pulse;
      w_err_reg     <= b_error;
      err_valid_reg <= r_err_reg || w_err_reg || hold_valid_reg;
      if (r_err_reg) begin
        hold_valid_reg <= hold_valid_reg || w_err_reg;
      end else if (hold_valid_reg) begin
        hold_valid_reg <= w_err_reg;
      end
    end
  end

  // The line of a failed write comes from the entry that B retired in the
  // previous cycle, the cycle w_err_reg is high.
  always @(posedge clk) begin
    if (r_err_reg) begin
      err_code_reg <= `BHN_ERR_AXI_READ;
      err_line_reg <= r_err_line;
      if (!hold_valid_reg) begin
        hold_line_reg <= wot_retired_line;
      end
    end else if (hold_valid_reg) begin
      err_code_reg  <= `BHN_ERR_AXI_WRITE;
      err_line_reg  <= hold_line_reg;
      hold_line_reg <= wot_retired_line;
    end else begin
      err_code_reg <= `BHN_ERR_AXI_WRITE;
      err_line_reg <= wot_retired_line;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_code  = err_code_reg;
  assign err_node  = 6'd0;
  assign err_chan  = CHAN_AXI;
  assign err_addr  = {err_line_reg, {OFFSET_W{1'b0}}};

  // A write error that meets a read error while another write error is held
  // has no slot left, so it is counted as lost in the error log.
  assign err_lost  = r_err_reg && hold_valid_reg && w_err_reg;

endmodule
