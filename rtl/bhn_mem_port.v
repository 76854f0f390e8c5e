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
    input  wire                         clk,
    input  wire                         rst_n,
    // ------------------------------------------------------------------------
    // Memory reads from the trackers
    // ------------------------------------------------------------------------
    input  wire                         mrd_valid,
    output wire                         mrd_ready,
    input  wire [ $clog2(TRACKERS)-1:0] mrd_id,
    input  wire [      `BHN_LINE_W-1:0] mrd_line,
    // ------------------------------------------------------------------------
    // Read data to the line buffer
    // ------------------------------------------------------------------------
    output wire                         rd_valid,
    input  wire                         rd_ready,
    output wire [ $clog2(TRACKERS)-1:0] rd_id,
    output wire                         rd_last,
    output wire [      `BHN_BEAT_W-1:0] rd_data,
    output wire                         rd_err,
    // ------------------------------------------------------------------------
    // WB line reservation, tracker and eviction ports
    // ------------------------------------------------------------------------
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
    // ------------------------------------------------------------------------
    // WB line data and commit from the DAT steering
    // ------------------------------------------------------------------------
    input  wire                         wbw_valid,
    input  wire [$clog2(WBB_LINES)-1:0] wbw_idx,
    input  wire                         wbw_beat,
    input  wire [      `BHN_BEAT_W-1:0] wbw_data,
    input  wire                         wbl_commit_valid,
    input  wire [$clog2(WBB_LINES)-1:0] wbl_commit_idx,
    // ------------------------------------------------------------------------
    // AXI4 master
    // ------------------------------------------------------------------------
    output wire [    `BHN_AXI_ID_W-1:0] m_axi_awid,
    output wire [      `BHN_ADDR_W-1:0] m_axi_awaddr,
    output wire [                  7:0] m_axi_awlen,
    output wire [                  2:0] m_axi_awsize,
    output wire [                  1:0] m_axi_awburst,
    output wire                         m_axi_awlock,
    output wire [                  3:0] m_axi_awcache,
    output wire [                  2:0] m_axi_awprot,
    output wire [                  3:0] m_axi_awqos,
    output wire                         m_axi_awvalid,
    input  wire                         m_axi_awready,
    output wire [      `BHN_BEAT_W-1:0] m_axi_wdata,
    output wire [    `BHN_BEAT_W/8-1:0] m_axi_wstrb,
    output wire                         m_axi_wlast,
    output wire                         m_axi_wvalid,
    input  wire                         m_axi_wready,
    input  wire [    `BHN_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                  1:0] m_axi_bresp,
    input  wire                         m_axi_bvalid,
    output wire                         m_axi_bready,
    output wire [    `BHN_AXI_ID_W-1:0] m_axi_arid,
    output wire [      `BHN_ADDR_W-1:0] m_axi_araddr,
    output wire [                  7:0] m_axi_arlen,
    output wire [                  2:0] m_axi_arsize,
    output wire [                  1:0] m_axi_arburst,
    output wire                         m_axi_arlock,
    output wire [                  3:0] m_axi_arcache,
    output wire [                  2:0] m_axi_arprot,
    output wire [                  3:0] m_axi_arqos,
    output wire                         m_axi_arvalid,
    input  wire                         m_axi_arready,
    input  wire [    `BHN_AXI_ID_W-1:0] m_axi_rid,
    input  wire [      `BHN_BEAT_W-1:0] m_axi_rdata,
    input  wire [                  1:0] m_axi_rresp,
    input  wire                         m_axi_rlast,
    input  wire                         m_axi_rvalid,
    output wire                         m_axi_rready,
    // ------------------------------------------------------------------------
    // Error events
    // ------------------------------------------------------------------------
    output wire                         err_valid,
    output wire [                  3:0] err_code,
    output wire [                  5:0] err_node,
    output wire [                  1:0] err_chan,
    output wire [      `BHN_ADDR_W-1:0] err_addr
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam WOT_W = $clog2(WOT_ENTRIES);
  localparam PEND_W = $clog2(PEND_ENTRIES);
  localparam LINE_W = `BHN_LINE_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam ID_W = `BHN_AXI_ID_W;
  localparam OFFSET_W = `BHN_ADDR_W - `BHN_LINE_W;
  localparam W_FIFO_DEPTH = 4;
  localparam W_FIFO_W = WBB_W + 1 + BEAT_W;
  localparam [3:0] AXI_CACHE = 4'b0010;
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
  reg                         w_beat_reg;
  wire [          BEAT_W-1:0] w_read_data;
  wire                        w_done;
  reg  [           WBB_W-1:0] w_idx_reg;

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
      .wrd_beat         (w_beat_reg),
      .wrd_data         (w_read_data),
      .wdone_valid      (w_done),
      .wdone_idx        (w_idx_reg),
      .line_valid       (wb_line_valid),
      .line_addr        (wb_line_addr),
      .line_free        (wb_line_free)
  );

  wire                   aw_issue;
  wire [  WBB_LINES-1:0] cm_grant;
  wire [      WOT_W-1:0] wot_alloc_idx;
  wire                   wot_full;
  reg                    b_valid_reg;
  reg  [       ID_W-1:0] b_id_reg;
  reg  [            1:0] b_resp_reg;
  wire [WOT_ENTRIES-1:0] wot_retire_vec;
  wire [     LINE_W-1:0] wot_retired_line;
  wire                   wot_b_unexpected;
  wire [     LINE_W-1:0] issue_line;
  wire [      WBB_W-1:0] issue_idx;
  reg                    commit_valid_reg;
  reg  [      WBB_W-1:0] commit_idx_reg;
  reg  [     LINE_W-1:0] commit_line_reg;
  wire [WOT_ENTRIES-1:0] commit_wot_match;
  reg  [     LINE_W-1:0] mrd_line_reg;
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
      .b_valid     (b_valid_reg),
      .b_id        (b_id_reg),
      .retire_vec  (wot_retire_vec),
      .retired_line(wot_retired_line),
      .b_unexpected(wot_b_unexpected),
      .rd_line     (mrd_line_reg),
      .rd_match    (mrd_wot_match),
      .wr_line     (commit_line_reg),
      .wr_match    (commit_wot_match)
  );

  // ==========================================================================
  // Wait set events
  // ==========================================================================
  // Reads and committed lines wait on sets of WB lines and write ordering
  // entries, captured once by address compare. The sets then change by the
  // events below, so only new reservations are compared with waiting reads.
  // Index decodes are gated by their valid so an unknown index stays out.
  wire [WBB_LINES-1:0] issue_vec = aw_issue ? cm_grant : {WBB_LINES{1'b0}};
  wire [WBB_LINES-1:0] commit_vec =
      commit_valid_reg ? (LINE_ONE << commit_idx_reg) : {WBB_LINES{1'b0}};

  // A wait on a WB line moves to its write ordering entry one cycle after the
  // AW issue. The line stays held until its last W beat, at least two cycles
  // later, so no waiter loses its dependency in between.
  reg moved_valid_reg;
  reg [WBB_W-1:0] moved_idx_reg;
  reg [WOT_W-1:0] moved_wot_reg;
  wire [  WBB_LINES-1:0] moved_vec = moved_valid_reg ? (LINE_ONE << moved_idx_reg) : {WBB_LINES{1'b0}};
  wire [WOT_ENTRIES-1:0] moved_wot_vec = ENTRY_ONE << moved_wot_reg;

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

  // A waiting read also waits for a WB line reserved after it arrived. The
  // reservation is compared one cycle late, from registers, and in that cycle
  // it holds the read back directly.
  reg trk_resv_valid_reg;
  reg [WBB_W-1:0] trk_resv_idx_reg;
  reg [LINE_W-1:0] trk_resv_line_reg;
  reg evb_resv_valid_reg;
  reg [WBB_W-1:0] evb_resv_idx_reg;
  reg [LINE_W-1:0] evb_resv_line_reg;
  wire [WBB_LINES-1:0] trk_resv_vec =
      trk_resv_valid_reg ? (LINE_ONE << trk_resv_idx_reg) : {WBB_LINES{1'b0}};
  wire [WBB_LINES-1:0] evb_resv_vec =
      evb_resv_valid_reg ? (LINE_ONE << evb_resv_idx_reg) : {WBB_LINES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      trk_resv_valid_reg <= 1'b0;
      evb_resv_valid_reg <= 1'b0;
    end else begin
      trk_resv_valid_reg <= trk_wbl_req_valid && trk_wbl_req_ready;
      evb_resv_valid_reg <= evb_wbl_req_valid && evb_wbl_req_ready;
    end
  end

  always @(posedge clk) begin
    if (trk_wbl_req_valid && trk_wbl_req_ready) begin
      trk_resv_idx_reg  <= trk_wbl_idx;
      trk_resv_line_reg <= trk_wbl_req_line;
    end
    if (evb_wbl_req_valid && evb_wbl_req_ready) begin
      evb_resv_idx_reg  <= evb_wbl_idx;
      evb_resv_line_reg <= evb_wbl_req_line;
    end
  end

  // ==========================================================================
  // Read request stage
  // ==========================================================================
  reg mrd_valid_reg;
  reg [TRK_W-1:0] mrd_id_reg;
  reg [WBB_LINES-1:0] mrd_wb_match;
  reg [PEND_ENTRIES-1:0] pend_valid_reg;
  reg [TRK_W-1:0] pend_id_reg[0:PEND_ENTRIES-1];
  reg [LINE_W-1:0] pend_line_reg[0:PEND_ENTRIES-1];
  reg [WBB_LINES-1:0] pend_wb_dep_reg[0:PEND_ENTRIES-1];
  reg [WOT_ENTRIES-1:0] pend_wot_dep_reg[0:PEND_ENTRIES-1];
  integer i;

  always @(*) begin
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      mrd_wb_match[i] = wb_line_valid[i] && (wb_line_addr[i*LINE_W+:LINE_W] == mrd_line_reg);
    end
  end

  wire [WBB_LINES-1:0] mrd_wb_dep = mrd_wb_match & ~wb_line_free & ~moved_vec;
  wire [WOT_ENTRIES-1:0] mrd_wot_dep =
      (mrd_wot_match & ~wot_retire_vec) |
      ((|(mrd_wb_match & moved_vec)) ? moved_wot_vec : {WOT_ENTRIES{1'b0}});

  // The staged read bypasses only with no match at all, so the decision does
  // not wait for this cycle's frees, moves and B retirements. A read held
  // back by one of those is ready from the pending table a cycle later.
  wire mrd_clean = !(|mrd_wb_match) && !(|mrd_wot_match);

  // A new read goes straight to AR when no older read waits and no write is
  // held, in flight or being reserved. The new line is not compared, because
  // it arrives late from the trackers' arbiter.
  wire write_idle = !(|wb_line_valid) && wot_empty && !trk_wbl_req_valid && !evb_wbl_req_valid;

  // ==========================================================================
  // Pending reads
  // ==========================================================================

  reg [PEND_ENTRIES-1:0] pend_ready;
  reg [WBB_LINES-1:0] pend_resv_vec[0:PEND_ENTRIES-1];
  reg [PEND_W:0] pend_free_count;
  reg [PEND_W-1:0] pend_free_idx;
  reg [PEND_W-1:0] pend_ptr_reg;
  reg [PEND_W-1:0] pend_sel;
  reg [PEND_W-1:0] pend_slot;
  reg pend_any;

  always @(*) begin
    pend_free_count = {(PEND_W + 1) {1'b0}};
    pend_free_idx   = {PEND_W{1'b0}};
    for (i = PEND_ENTRIES - 1; i >= 0; i = i - 1) begin
      pend_resv_vec[i] =
          ((trk_resv_line_reg == pend_line_reg[i]) ? trk_resv_vec : {WBB_LINES{1'b0}}) |
          ((evb_resv_line_reg == pend_line_reg[i]) ? evb_resv_vec : {WBB_LINES{1'b0}});
      pend_ready[i] = pend_valid_reg[i] && !(|pend_wb_dep_reg[i]) && !(|pend_wot_dep_reg[i]) &&
          !(|pend_resv_vec[i]);
      if (!pend_valid_reg[i]) begin
        pend_free_count = pend_free_count + 1'b1;
        pend_free_idx   = i[PEND_W-1:0];
      end
    end

    // round robin from the pointer
    pend_any = 1'b0;
    pend_sel = {PEND_W{1'b0}};
    for (i = PEND_ENTRIES - 1; i >= 0; i = i - 1) begin
      pend_slot = pend_ptr_reg + i[PEND_W-1:0];
      if (pend_ready[pend_slot]) begin
        pend_any = 1'b1;
        pend_sel = pend_slot;
      end
    end
  end

  assign mrd_ready = mrd_valid_reg ? (pend_free_count > 1) : (pend_free_count != 0);

  // ==========================================================================
  // AR issue
  // ==========================================================================
  reg               ar_valid_reg;
  reg               ar_load_reg;
  reg  [ TRK_W-1:0] ar_id_reg;
  reg  [LINE_W-1:0] ar_line_reg;
  wire              ar_free = !ar_valid_reg || m_axi_arready;
  wire              ar_from_pend = ar_free && pend_any;
  wire              ar_bypass = ar_free && !pend_any && mrd_valid_reg && mrd_clean;
  wire              mrd_to_pend = mrd_valid_reg && !ar_bypass;
  wire              ar_older = (|pend_valid_reg) || mrd_valid_reg;
  wire              ar_direct = ar_free && !ar_older && mrd_valid && mrd_ready && write_idle;
  wire              ar_load = ar_from_pend || ar_bypass || ar_direct;
  wire [ TRK_W-1:0] ar_older_id = ar_from_pend ? pend_id_reg[pend_sel] : mrd_id_reg;
  wire [LINE_W-1:0] ar_older_line = ar_from_pend ? pend_line_reg[pend_sel] : mrd_line_reg;
  wire [ TRK_W-1:0] ar_next_id = ar_older ? ar_older_id : mrd_id;
  wire [LINE_W-1:0] ar_next_line = ar_older ? ar_older_line : mrd_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      mrd_valid_reg  <= 1'b0;
      pend_valid_reg <= {PEND_ENTRIES{1'b0}};
      pend_ptr_reg   <= {PEND_W{1'b0}};
      ar_valid_reg   <= 1'b0;
      ar_load_reg    <= 1'b0;
    end else begin
      mrd_valid_reg <= mrd_valid && mrd_ready && !ar_direct;
      ar_load_reg   <= ar_load;

      if (ar_from_pend) begin
        pend_valid_reg[pend_sel] <= 1'b0;
        pend_ptr_reg             <= pend_sel + 1'b1;
      end
      if (mrd_to_pend) begin
        pend_valid_reg[pend_free_idx] <= 1'b1;
      end
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (mrd_valid && mrd_ready) begin
      mrd_id_reg   <= mrd_id;
      mrd_line_reg <= mrd_line;
    end
    if (ar_load) begin
      ar_id_reg   <= ar_next_id;
      ar_line_reg <= ar_next_line;
    end
    // A staged read always has a free entry, which takes it whether or not
    // it bypasses, so the late bypass decision only sets the valid bit.
    if (mrd_valid_reg) begin
      pend_id_reg[pend_free_idx]   <= mrd_id_reg;
      pend_line_reg[pend_free_idx] <= mrd_line_reg;
    end
  end

  // wait sets, cleared as lines free and moved as lines issue
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < PEND_ENTRIES; i = i + 1) begin
        pend_wb_dep_reg[i]  <= {WBB_LINES{1'b0}};
        pend_wot_dep_reg[i] <= {WOT_ENTRIES{1'b0}};
      end
    end else begin
      for (i = 0; i < PEND_ENTRIES; i = i + 1) begin
        pend_wb_dep_reg[i] <= (pend_wb_dep_reg[i] | pend_resv_vec[i]) & ~wb_line_free & ~moved_vec;


        pend_wot_dep_reg[i] <= (pend_wot_dep_reg[i] & ~wot_retire_vec) |
            ((|(pend_wb_dep_reg[i] & moved_vec)) ? moved_wot_vec : {WOT_ENTRIES{1'b0}});
      end
      if (mrd_valid_reg) begin
        pend_wb_dep_reg[pend_free_idx]  <= mrd_wb_dep;
        pend_wot_dep_reg[pend_free_idx] <= mrd_wot_dep;
      end
    end
  end

  assign m_axi_arid    = {{(ID_W - TRK_W) {1'b0}}, ar_id_reg};
  assign m_axi_araddr  = {ar_line_reg, {OFFSET_W{1'b0}}};
  assign m_axi_arlen   = `BHN_AXI_LEN_LINE;
  assign m_axi_arsize  = `BHN_AXI_SIZE_BEAT;
  assign m_axi_arburst = `BHN_AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;
  assign m_axi_arvalid = ar_valid_reg;

  // ==========================================================================
  // R channel
  // ==========================================================================
  // The line buffer and the trackers see R beats from registers. A second
  // register catches the beat that arrives while the first waits, so RREADY
  // is a register too.
  reg                 out_of_reset_reg;
  reg                 r_valid_reg;
  reg  [   TRK_W-1:0] r_id_reg;
  reg                 r_last_reg;
  reg                 r_fail_reg;
  reg  [  BEAT_W-1:0] r_data_reg;
  reg                 r_skid_valid_reg;
  reg  [   TRK_W-1:0] r_skid_id_reg;
  reg                 r_skid_last_reg;
  reg                 r_skid_fail_reg;
  reg  [  BEAT_W-1:0] r_skid_data_reg;

  // The upper ARID bits are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    ID_W-1:0] r_id_full = m_axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                r_in = m_axi_rvalid && m_axi_rready;
  wire [   TRK_W-1:0] r_in_id = r_id_full[TRK_W-1:0];
  wire                r_in_resp_err = (m_axi_rresp != `BHN_AXI_OKAY);
  reg  [TRACKERS-1:0] r_beat0_err_reg;
  reg                 r_in_beat0_err;
  wire                r_in_fail = r_in_resp_err || (m_axi_rlast && r_in_beat0_err);

  // The error flag of the last beat covers both beats, so the first beat's
  // flag is kept per ID as it arrives.
  always @(*) begin
    r_in_beat0_err = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (r_in_id == i[TRK_W-1:0]) begin
        r_in_beat0_err = r_beat0_err_reg[i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_beat0_err_reg <= {TRACKERS{1'b0}};
    end else if (r_in && !m_axi_rlast) begin
      r_beat0_err_reg[r_in_id] <= r_in_resp_err;
    end
  end
  wire r_out_free = !r_valid_reg || rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset_reg <= 1'b0;
      r_valid_reg      <= 1'b0;
      r_skid_valid_reg <= 1'b0;
    end else begin
      out_of_reset_reg <= 1'b1;
      if (r_out_free) begin
        r_valid_reg      <= r_skid_valid_reg || r_in;
        r_skid_valid_reg <= 1'b0;
      end else if (r_in) begin
        r_skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (r_out_free && r_skid_valid_reg) begin
      r_id_reg   <= r_skid_id_reg;
      r_last_reg <= r_skid_last_reg;
      r_fail_reg <= r_skid_fail_reg;
      r_data_reg <= r_skid_data_reg;
    end else if (r_out_free && r_in) begin
      r_id_reg   <= r_in_id;
      r_last_reg <= m_axi_rlast;
      r_fail_reg <= r_in_fail;
      r_data_reg <= m_axi_rdata;
    end
    if (r_in && !r_out_free) begin
      r_skid_id_reg   <= r_in_id;
      r_skid_last_reg <= m_axi_rlast;
      r_skid_fail_reg <= r_in_fail;
      r_skid_data_reg <= m_axi_rdata;
    end
  end

  // R is refused while the port is in reset
  assign m_axi_rready = out_of_reset_reg && !r_skid_valid_reg;
  assign rd_valid     = r_valid_reg;
  assign rd_id        = r_id_reg;
  assign rd_last      = r_last_reg;
  assign rd_data      = r_data_reg;

  // ==========================================================================
  // Read errors
  // ==========================================================================
  // A failed read is reported to the line buffer and logged once. The line
  // address for the log is kept per ID.
  wire              rd_take = rd_valid && rd_ready;
  wire [LINE_W-1:0] r_err_line;

  assign rd_err = r_fail_reg;

  wire rd_line_err = rd_take && rd_last && rd_err;

  bhn_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(LINE_W)
  ) u_read_line (
      .clk  (clk),
      .re   (rd_line_err),
      .raddr(rd_id),
      .rdata(r_err_line),
      .we   (ar_load_reg),
      .waddr(ar_id_reg),
      .wdata(ar_line_reg),
      .wmask({LINE_W{1'b1}})
  );

  // ==========================================================================
  // Committed lines
  // ==========================================================================
  // A committed line waits for the older committed lines and the unanswered
  // writes of its own address, captured when it commits. Lines of other
  // addresses pass it, so one slow write never holds up the rest.
  reg  [  WBB_LINES-1:0] cm_valid_reg;
  reg  [  WBB_LINES-1:0] cm_wb_dep_reg    [0:WBB_LINES-1];
  reg  [WOT_ENTRIES-1:0] cm_wot_dep_reg   [0:WBB_LINES-1];
  reg  [  WBB_LINES-1:0] commit_wb_match;
  reg  [  WBB_LINES-1:0] cm_ready;
  wire                   cm_any;
  reg  [      WBB_W-1:0] cm_sel;
  reg  [     LINE_W-1:0] cm_line;
  wire                   w_queue_in_ready;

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

  always @(*) begin
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      commit_wb_match[i] = cm_valid_reg[i] && (wb_line_addr[i*LINE_W+:LINE_W] == commit_line_reg);
      cm_ready[i] = cm_valid_reg[i] && !(|cm_wb_dep_reg[i]) && !(|cm_wot_dep_reg[i]);
    end
  end

  // round robin pick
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

  wire [WBB_LINES-1:0] commit_wb_dep = commit_wb_match & ~moved_vec;
  wire [WOT_ENTRIES-1:0] commit_wot_dep =
      (commit_wot_match & ~wot_retire_vec) |
      ((|(commit_wb_match & moved_vec)) ? moved_wot_vec : {WOT_ENTRIES{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      cm_valid_reg <= {WBB_LINES{1'b0}};
      for (i = 0; i < WBB_LINES; i = i + 1) begin
        cm_wb_dep_reg[i]  <= {WBB_LINES{1'b0}};
        cm_wot_dep_reg[i] <= {WOT_ENTRIES{1'b0}};
      end
    end else begin
      cm_valid_reg <= (cm_valid_reg & ~issue_vec) | commit_vec;
      for (i = 0; i < WBB_LINES; i = i + 1) begin
        cm_wb_dep_reg[i] <= cm_wb_dep_reg[i] & ~moved_vec;
        cm_wot_dep_reg[i] <= (cm_wot_dep_reg[i] & ~wot_retire_vec) |
            ((|(cm_wb_dep_reg[i] & moved_vec)) ? moved_wot_vec : {WOT_ENTRIES{1'b0}});

      end
      if (commit_valid_reg) begin
        cm_wb_dep_reg[commit_idx_reg]  <= commit_wb_dep;
        cm_wot_dep_reg[commit_idx_reg] <= commit_wot_dep;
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

  always @(posedge clk) begin
    // an empty AW register follows the pick, valid or not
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
  wire                w_fifo_valid;
  wire [W_FIFO_W-1:0] w_fifo_out;
  reg                 w_valid_reg;
  reg  [  BEAT_W-1:0] w_data_reg;
  reg                 w_last_reg;
  wire                w_load = w_fifo_valid && (!w_valid_reg || m_axi_wready);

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
      w_valid_reg <= 1'b0;
    end else if (w_load) begin
      w_valid_reg <= 1'b1;
    end else if (m_axi_wready) begin
      w_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_idx_reg  <= w_fifo_out[W_FIFO_W-1-:WBB_W];
      w_last_reg <= w_fifo_out[BEAT_W];
      w_data_reg <= w_fifo_out[BEAT_W-1:0];
    end
  end

  assign w_done       = w_valid_reg && m_axi_wready && w_last_reg;
  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = {(BEAT_W / 8) {1'b1}};
  assign m_axi_wlast  = w_last_reg;
  assign m_axi_wvalid = w_valid_reg;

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
      b_id_reg   <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  assign m_axi_bready = out_of_reset_reg;

  // ==========================================================================
  // Error events
  // ==========================================================================
  // A read error and a write error in one cycle are reported in turn, the
  // write error waiting one slot in the hold register.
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
      r_err_reg     <= rd_line_err;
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

endmodule
