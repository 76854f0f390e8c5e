// ============================================================================
// bhn_mem_write.v : committed WB lines, AW issue and W channel
// ============================================================================
`include "bhn_defs.vh"

module bhn_mem_write #(
    parameter WBB_LINES   = 16,
    parameter WOT_ENTRIES = 32
) (
    input wire clk,
    input wire rst_n,

    // Commits from the DAT steering
    input wire                         wbl_commit_valid,
    input wire [$clog2(WBB_LINES)-1:0] wbl_commit_idx,

    // WB line storage
    input  wire [WBB_LINES*`BHN_LINE_W-1:0] wb_line_addr,
    output wire                             w_read,
    output wire [    $clog2(WBB_LINES)-1:0] w_read_idx,
    output wire                             w_read_beat,
    input  wire [          `BHN_BEAT_W-1:0] w_read_data,
    output wire                             w_done,
    output wire [    $clog2(WBB_LINES)-1:0] w_done_idx,

    // Write ordering table and wait set events
    output wire                         aw_issue,
    output wire [$clog2(WBB_LINES)-1:0] issue_idx,
    output wire [      `BHN_LINE_W-1:0] issue_line,
    output wire [        WBB_LINES-1:0] issue_id_vec,
    output wire [      `BHN_LINE_W-1:0] lookup_line,
    input  wire [      WOT_ENTRIES-1:0] lookup_wot_match,
    input  wire                         wot_full,
    input  wire [      WOT_ENTRIES-1:0] wot_retire_vec,
    input  wire [        WBB_LINES-1:0] moved_vec,
    input  wire [      WOT_ENTRIES-1:0] moved_wot_vec,

    // AXI4 write address and data channels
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
    input  wire                     m_axi_wready
);

  localparam WBB_W = $clog2(WBB_LINES);
  localparam LINE_W = `BHN_LINE_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam ID_W = `BHN_AXI_ID_W;
  localparam OFFSET_W = `BHN_ADDR_W - `BHN_LINE_W;
  localparam W_FIFO_DEPTH = 4;
  localparam W_FIFO_W = WBB_W + 1 + BEAT_W;
  localparam [3:0] AXI_CACHE = 4'b0010;
  localparam [WBB_LINES-1:0] LINE_ONE = {{(WBB_LINES - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Committed lines
  // ==========================================================================
  // A committed line waits for the older committed lines and the unanswered
  // writes of its own address, captured when it commits. Lines of other
  // addresses pass it, so one slow write never holds up the rest.
  reg                       commit_valid_reg;
  reg     [      WBB_W-1:0] commit_idx_reg;
  reg     [     LINE_W-1:0] commit_line_reg;
  reg     [  WBB_LINES-1:0] cm_valid_reg;
  reg     [  WBB_LINES-1:0] cm_wb_dep_reg    [0:WBB_LINES-1];
  reg     [WOT_ENTRIES-1:0] cm_wot_dep_reg   [0:WBB_LINES-1];
  reg     [  WBB_LINES-1:0] cm_ready_reg;
  reg     [  WBB_LINES-1:0] cm_wb_dep_next   [0:WBB_LINES-1];
  reg     [WOT_ENTRIES-1:0] cm_wot_dep_next  [0:WBB_LINES-1];
  reg     [  WBB_LINES-1:0] cm_valid_next;
  reg     [  WBB_LINES-1:0] cm_ready_next;
  reg     [  WBB_LINES-1:0] commit_wb_match;
  wire    [  WBB_LINES-1:0] cm_ready;
  wire                      cm_any;
  reg     [      WBB_W-1:0] cm_sel;
  reg     [     LINE_W-1:0] cm_line;
  wire                      w_queue_in_ready;
  wire    [  WBB_LINES-1:0] cm_grant;
  reg                       w_beat_reg;
  integer                   i;

  // A committed line is staged for a cycle, so its compares start from
  // registers. The line stays held in its WB line meanwhile.
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_valid_reg <= 1'b0;
    end else begin
      commit_valid_reg <= wbl_commit_valid;
    end
  end

  always @(posedge clk) begin
    if (wbl_commit_valid) begin
      commit_idx_reg  <= wbl_commit_idx;
      commit_line_reg <= wb_line_addr[wbl_commit_idx*LINE_W+:LINE_W];
    end
  end

  // Index decodes gated by their valid
  wire [WBB_LINES-1:0] issue_vec = aw_issue ? cm_grant : {WBB_LINES{1'b0}};
  wire [WBB_LINES-1:0] commit_vec =
      commit_valid_reg ? (LINE_ONE << commit_idx_reg) : {WBB_LINES{1'b0}};

  always @(*) begin
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      commit_wb_match[i] = cm_valid_reg[i] && (wb_line_addr[i*LINE_W+:LINE_W] == commit_line_reg);
    end
  end

  // Round-robin pick
  assign cm_ready = cm_ready_reg;

  bhn_tracker_arb #(
      .N(WBB_LINES)
  ) u_cm_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cm_ready),
      .advance(aw_issue),
      .grant  (cm_grant),
      .any    (cm_any)
  );

  always @(*) begin
    cm_sel  = {WBB_W{1'b0}};
    cm_line = {LINE_W{1'b0}};
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      if (cm_grant[i]) begin
        cm_sel  = cm_sel | i[WBB_W-1:0];
        cm_line = cm_line | wb_line_addr[i*LINE_W+:LINE_W];
      end
    end
  end

  wire [  WBB_LINES-1:0] commit_wb_dep = commit_wb_match & ~moved_vec;
  wire [WOT_ENTRIES-1:0] commit_wot_dep;

  assign commit_wot_dep = (lookup_wot_match & ~wot_retire_vec) |
      ((|(commit_wb_match & moved_vec)) ? moved_wot_vec : {WOT_ENTRIES{1'b0}});

  // A line is ready when it is committed and waits on nothing. The flag is
  // kept in a register, so the pick starts from a flop and not from the
  // wait sets. The issue of this cycle only clears it.
  always @(*) begin
    cm_valid_next = (cm_valid_reg & ~issue_vec) | commit_vec;
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      cm_wb_dep_next[i] = cm_wb_dep_reg[i] & ~moved_vec;
      cm_wot_dep_next[i] = (cm_wot_dep_reg[i] & ~wot_retire_vec) |
          ((|(cm_wb_dep_reg[i] & moved_vec)) ? moved_wot_vec : {WOT_ENTRIES{1'b0}});
    end
    if (commit_valid_reg) begin
      cm_wb_dep_next[commit_idx_reg]  = commit_wb_dep;
      cm_wot_dep_next[commit_idx_reg] = commit_wot_dep;
    end
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      cm_ready_next[i] = cm_valid_next[i] && !(|cm_wb_dep_next[i]) && !(|cm_wot_dep_next[i]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cm_valid_reg <= {WBB_LINES{1'b0}};
      cm_ready_reg <= {WBB_LINES{1'b0}};
      for (i = 0; i < WBB_LINES; i = i + 1) begin
        cm_wb_dep_reg[i]  <= {WBB_LINES{1'b0}};
        cm_wot_dep_reg[i] <= {WOT_ENTRIES{1'b0}};
      end
    end else begin
      cm_valid_reg <= cm_valid_next;
      cm_ready_reg <= cm_ready_next;
      for (i = 0; i < WBB_LINES; i = i + 1) begin
        cm_wb_dep_reg[i]  <= cm_wb_dep_next[i];
        cm_wot_dep_reg[i] <= cm_wot_dep_next[i];
      end
    end
  end

  assign issue_idx  = cm_sel;
  assign issue_line = cm_line;

  // ==========================================================================
  // AW issue
  // ==========================================================================
  reg              aw_valid_reg;
  reg [ WBB_W-1:0] aw_id_reg;
  reg [LINE_W-1:0] aw_line_reg;

  // An AW is loaded only into an empty register, so AWREADY reaches no
  // table update. Two W beats per AW keep the W channel busy at this rate.
  assign aw_issue = cm_any && !wot_full && w_queue_in_ready && !aw_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
    end else if (aw_issue) begin
      aw_valid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      aw_valid_reg <= 1'b0;
    end
  end

  // An empty AW register follows the pick, valid or not
  always @(posedge clk) begin
    if (!aw_valid_reg) begin
      aw_id_reg   <= issue_idx;
      aw_line_reg <= issue_line;
    end
  end

  assign m_axi_awid    = {{(ID_W - WBB_W) {1'b0}}, aw_id_reg};
  assign m_axi_awaddr  = {aw_line_reg, {OFFSET_W{1'b0}}};
  assign m_axi_awlen   = `BHN_AXI_LEN_LINE;
  assign m_axi_awsize  = `BHN_AXI_SIZE_BEAT;
  assign m_axi_awburst = `BHN_AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_awvalid = aw_valid_reg;

  // ==========================================================================
  // W beat reads
  // ==========================================================================
  wire                              w_queue_valid;
  wire [$clog2(W_FIFO_DEPTH+1)-1:0] w_fifo_count;
  reg                               w_pending_reg;

  // Beat reads are counted against the beat FIFO, so it never refuses a push
  // and its ready goes only to the checker. The queue count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                              w_fifo_in_ready;
  wire [$clog2(W_FIFO_DEPTH+1)-1:0] w_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [                 WBB_W-1:0] w_pending_idx_reg;
  reg                               w_pending_beat_reg;

  bhn_fifo #(
      .DEPTH(W_FIFO_DEPTH),
      .WIDTH(WBB_W)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_issue),
      .in_ready (w_queue_in_ready),
      .in_data  (issue_idx),
      .out_valid(w_queue_valid),
      .out_ready(w_read && w_beat_reg),
      .out_data (w_read_idx),
      .count    (w_queue_count)
  );

  // Room is counted with the read in flight so the beat FIFO never overflows.
  assign w_read = w_queue_valid && ({1'b0, w_fifo_count} + w_pending_reg < W_FIFO_DEPTH);

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beat_reg    <= 1'b0;
      w_pending_reg <= 1'b0;
    end else begin
      w_pending_reg <= w_read;
      if (w_read) begin
        w_beat_reg <= !w_beat_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (w_read) begin
      w_pending_idx_reg  <= w_read_idx;
      w_pending_beat_reg <= w_beat_reg;
    end
  end

  // ==========================================================================
  // W channel
  // ==========================================================================
  // Two output registers take turns, one shown on W and the other filled
  // from the FIFO once empty. WREADY arrives late from the port, so it only
  // clears a full flag and moves the read turn and enables no data bit. The
  // FIFO refills a register while the other is shown, so a beat still leaves
  // in every cycle.
  wire                w_fifo_valid;
  wire [W_FIFO_W-1:0] w_fifo_out;
  reg  [         1:0] w_full_reg;
  reg                 w_rd_reg;
  reg                 w_wr_reg;
  reg  [  BEAT_W-1:0] w_data_reg   [0:1];
  reg  [         1:0] w_last_reg;
  reg  [   WBB_W-1:0] w_idx_reg    [0:1];
  wire                w_valid;
  wire                w_take;
  wire                w_load;

  assign w_valid = w_full_reg[w_rd_reg];
  assign w_take  = w_valid && m_axi_wready;
  assign w_load  = w_fifo_valid && !w_full_reg[w_wr_reg];

  bhn_fifo #(
      .DEPTH(W_FIFO_DEPTH),
      .WIDTH(W_FIFO_W)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_pending_reg),
      .in_ready (w_fifo_in_ready),
      .in_data  ({w_pending_idx_reg, w_pending_beat_reg, w_read_data}),
      .out_valid(w_fifo_valid),
      .out_ready(w_load),
      .out_data (w_fifo_out),
      .count    (w_fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      w_full_reg <= 2'b00;
      w_rd_reg   <= 1'b0;
      w_wr_reg   <= 1'b0;
    end else begin
      if (w_take) begin
        w_full_reg[w_rd_reg] <= 1'b0;
        w_rd_reg             <= !w_rd_reg;
      end
      if (w_load) begin
        w_full_reg[w_wr_reg] <= 1'b1;
        w_wr_reg             <= !w_wr_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_idx_reg[w_wr_reg]  <= w_fifo_out[W_FIFO_W-1-:WBB_W];
      w_last_reg[w_wr_reg] <= w_fifo_out[BEAT_W];
      w_data_reg[w_wr_reg] <= w_fifo_out[BEAT_W-1:0];
    end
  end

  assign w_done       = w_take && w_last_reg[w_rd_reg];
  assign m_axi_wdata  = w_data_reg[w_rd_reg];
  assign m_axi_wstrb  = {(BEAT_W / 8) {1'b1}};
  assign m_axi_wlast  = w_last_reg[w_rd_reg];
  assign m_axi_wvalid = w_valid;

  assign issue_id_vec = cm_grant;
  assign lookup_line  = commit_line_reg;
  assign w_read_beat  = w_beat_reg;
  assign w_done_idx   = w_idx_reg[w_rd_reg];

endmodule
