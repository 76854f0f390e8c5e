// ============================================================================
// bhn_mem_port_chk.sv : memory port AXI and ordering assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_mem_port_chk #(
    parameter TRACKERS    = 64,
    parameter WBB_LINES   = 16,
    parameter WOT_ENTRIES = 32
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         trk_wbl_req_valid,
    input logic                         trk_wbl_req_ready,
    input logic [      `BHN_LINE_W-1:0] trk_wbl_req_line,
    input logic [$clog2(WBB_LINES)-1:0] trk_wbl_idx,
    input logic                         trk_wbl_rel_valid,
    input logic [$clog2(WBB_LINES)-1:0] trk_wbl_rel_idx,
    input logic                         evb_wbl_req_valid,
    input logic                         evb_wbl_req_ready,
    input logic [      `BHN_LINE_W-1:0] evb_wbl_req_line,
    input logic [$clog2(WBB_LINES)-1:0] evb_wbl_idx,
    input logic                         evb_wbl_rel_valid,
    input logic [$clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,
    input logic                         wbw_valid,
    input logic [$clog2(WBB_LINES)-1:0] wbw_idx,
    input logic                         wbl_commit_valid,
    input logic [$clog2(WBB_LINES)-1:0] wbl_commit_idx,
    input logic                         mrd_ready,
    input logic                         rd_valid,
    input logic                         err_valid,
    input logic [        WBB_LINES-1:0] cm_valid_reg,
    input logic [        WBB_LINES-1:0] cm_ready_reg,
    input logic [        WBB_LINES-1:0] cm_wb_dep_reg    [WBB_LINES],
    input logic [      WOT_ENTRIES-1:0] cm_wot_dep_reg   [WBB_LINES],
    input logic [        WBB_LINES-1:0] wb_line_valid,
    input logic                         mrd_valid_reg,
    input logic [ $clog2(TRACKERS)-1:0] mrd_id_reg,
    input logic [      `BHN_LINE_W-1:0] mrd_line,
    input logic [      `BHN_LINE_W-1:0] mrd_line_reg,
    input logic                         ar_load,
    input logic                         ar_bypass,
    input logic                         ar_direct,
    input logic [      `BHN_LINE_W-1:0] ar_next_line,
    input logic [ $clog2(TRACKERS)-1:0] ar_next_id,
    input logic                         aw_issue,
    input logic                         wot_full,
    input logic [      WOT_ENTRIES-1:0] wot_valid_reg,
    input logic [$clog2(WBB_LINES)-1:0] issue_idx,
    input logic [      `BHN_LINE_W-1:0] issue_line,
    input logic                         w_pending_reg,
    input logic                         w_fifo_in_ready,
    input logic [    `BHN_AXI_ID_W-1:0] m_axi_awid,
    input logic [      `BHN_ADDR_W-1:0] m_axi_awaddr,
    input logic [                  7:0] m_axi_awlen,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic [      `BHN_BEAT_W-1:0] m_axi_wdata,
    input logic [    `BHN_BEAT_W/8-1:0] m_axi_wstrb,
    input logic                         m_axi_wlast,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic [    `BHN_AXI_ID_W-1:0] m_axi_bid,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic [    `BHN_AXI_ID_W-1:0] m_axi_arid,
    input logic [      `BHN_ADDR_W-1:0] m_axi_araddr,
    input logic [                  7:0] m_axi_arlen,
    input logic                         m_axi_arvalid,
    input logic                         m_axi_arready,
    input logic [    `BHN_AXI_ID_W-1:0] m_axi_rid,
    input logic                         m_axi_rlast,
    input logic                         m_axi_rvalid,
    input logic                         m_axi_rready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam WBB_W = $clog2(WBB_LINES);
  localparam TRK_W = $clog2(TRACKERS);
  localparam LINE_W = `BHN_LINE_W;
  localparam SHADOW_N = WOT_ENTRIES + WBB_LINES;

  property held_until_taken(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // ==========================================================================
  // AXI handshake rules
  // ==========================================================================
  a_aw_stable :
  assert property (held_until_taken(
      m_axi_awvalid, m_axi_awready, {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  a_w_stable :
  assert property (held_until_taken(
      m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wlast, m_axi_wstrb}
  ));

  a_ar_stable :
  assert property (held_until_taken(
      m_axi_arvalid, m_axi_arready, {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  a_wstrb_full :
  assert property (m_axi_wvalid |-> (&m_axi_wstrb));

  a_known_controls :
  assert property (!$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axi_rready,
        m_axi_bready,
        mrd_ready,
        rd_valid,
        err_valid,
        trk_wbl_req_ready,
        evb_wbl_req_ready,
        aw_issue,
        cm_valid_reg,
        wb_line_valid
      }
  ));

  // The default disable is switched off to check the cycle after reset.
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid);

  // ==========================================================================
  // Internal queues never refuse
  // ==========================================================================
  a_w_fifo_room :
  assert property (w_pending_reg |-> w_fifo_in_ready);

  // ==========================================================================
  // Shadow of WB lines
  // ==========================================================================
  logic [WBB_LINES-1:0] wb_busy;
  logic [   LINE_W-1:0] wb_line  [WBB_LINES];
  logic                 trk_take;
  logic                 evb_take;

  assign trk_take = trk_wbl_req_valid && trk_wbl_req_ready;
  assign evb_take = evb_wbl_req_valid && evb_wbl_req_ready;

  a_trk_grant_free :
  assert property (trk_take |-> !wb_busy[trk_wbl_idx]);

  a_evb_grant_free :
  assert property (evb_take |-> !wb_busy[evb_wbl_idx]);

  a_grants_differ :
  assert property (trk_take && evb_take |-> trk_wbl_idx != evb_wbl_idx);

  a_trk_release_busy :
  assert property (trk_wbl_rel_valid |-> wb_busy[trk_wbl_rel_idx]);

  a_evb_release_busy :
  assert property (evb_wbl_rel_valid |-> wb_busy[evb_wbl_rel_idx]);

  a_data_to_busy :
  assert property (wbw_valid |-> wb_busy[wbw_idx]);

  a_commit_busy :
  assert property (wbl_commit_valid |-> wb_busy[wbl_commit_idx]);

  // ==========================================================================
  // Shadow of writes issued and awaiting W or B
  // ==========================================================================
  // Writes are kept in issue order by a stamp. W bursts follow issue order,
  // and B takes the oldest write of its ID.
  logic [SHADOW_N-1:0] wr_valid;
  logic [SHADOW_N-1:0] wr_w_done;
  logic [   WBB_W-1:0] wr_id     [SHADOW_N];
  logic [  LINE_W-1:0] wr_line   [SHADOW_N];
  logic [        31:0] wr_stamp  [SHADOW_N];
  logic [        31:0] stamp;
  logic                w_beat;
  logic                w_take;
  logic                b_take;
  int                  w_oldest;
  int                  b_oldest;
  int                  free_slot;

  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;

  function automatic logic write_issued(logic [LINE_W-1:0] line);
    for (int i = 0; i < SHADOW_N; i++) begin
      if (wr_valid[i] && (wr_line[i] == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    w_oldest  = -1;
    b_oldest  = -1;
    free_slot = -1;
    for (int i = SHADOW_N - 1; i >= 0; i--) begin
      if (!wr_valid[i]) free_slot = i;
    end
    for (int i = 0; i < SHADOW_N; i++) begin
      if (wr_valid[i] && !wr_w_done[i]) begin
        if (w_oldest < 0 || wr_stamp[i] < wr_stamp[w_oldest]) w_oldest = i;
      end
      if (wr_valid[i] && ({{(`BHN_AXI_ID_W - WBB_W) {1'b0}}, wr_id[i]} == m_axi_bid)) begin
        if (b_oldest < 0 || wr_stamp[i] < wr_stamp[b_oldest]) b_oldest = i;
      end
    end
  end

  a_w_after_aw :
  assert property (w_take |-> w_oldest >= 0);

  a_w_last_second :
  assert property (w_take |-> (m_axi_wlast == w_beat));

  a_b_expected :
  assert property (b_take |-> b_oldest >= 0);

  a_shadow_room :
  assert property (aw_issue |-> free_slot >= 0);

  a_wot_full_flag :
  assert property (wot_full == (&wot_valid_reg));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_busy   <= '0;
      wr_valid  <= '0;
      wr_w_done <= '0;
      stamp     <= '0;
      w_beat    <= 1'b0;
    end else begin
      if (trk_wbl_rel_valid) wb_busy[trk_wbl_rel_idx] <= 1'b0;
      if (evb_wbl_rel_valid) wb_busy[evb_wbl_rel_idx] <= 1'b0;
      if (w_take) begin
        w_beat <= !w_beat;
        if (m_axi_wlast && w_oldest >= 0) begin
          wr_w_done[w_oldest]      <= 1'b1;
          wb_busy[wr_id[w_oldest]] <= 1'b0;
        end
      end
      if (trk_take) begin
        wb_busy[trk_wbl_idx] <= 1'b1;
        wb_line[trk_wbl_idx] <= trk_wbl_req_line;
      end
      if (evb_take) begin
        wb_busy[evb_wbl_idx] <= 1'b1;
        wb_line[evb_wbl_idx] <= evb_wbl_req_line;
      end
      if (b_take && b_oldest >= 0) begin
        wr_valid[b_oldest] <= 1'b0;
      end
      if (aw_issue && free_slot >= 0) begin
        wr_valid[free_slot]  <= 1'b1;
        wr_w_done[free_slot] <= 1'b0;
        wr_id[free_slot]     <= issue_idx;
        wr_line[free_slot]   <= issue_line;
        wr_stamp[free_slot]  <= stamp;
        stamp                <= stamp + 1;
      end
    end
  end

  // ==========================================================================
  // Write after write on one line
  // ==========================================================================
  logic aw_line_pending;

  always_comb aw_line_pending = write_issued(issue_line);

  a_aw_no_older_write :
  assert property (aw_issue |-> !aw_line_pending);

  a_aw_line_matches :
  assert property (aw_issue |-> wb_busy[issue_idx] && (wb_line[issue_idx] == issue_line));

  // ==========================================================================
  // Ready lines
  // ==========================================================================
  logic [WBB_LINES-1:0] cm_ready_expected;

  always_comb begin
    for (int i = 0; i < WBB_LINES; i++) begin
      cm_ready_expected[i] = cm_valid_reg[i] && (cm_wb_dep_reg[i] == '0) &&
          (cm_wot_dep_reg[i] == '0);
    end
  end

  a_ready_from_wait_sets :
  assert property (cm_ready_reg == cm_ready_expected);

  // ==========================================================================
  // Commit order per line
  // ==========================================================================
  logic [WBB_LINES-1:0] committed;
  logic [         31:0] commit_stamp [WBB_LINES];
  logic [         31:0] commit_count;
  logic                 older_commit;

  always_comb begin
    older_commit = 1'b0;
    for (int i = 0; i < WBB_LINES; i++) begin
      if (committed[i] && (wb_line[i] == issue_line) &&
          (commit_stamp[i] < commit_stamp[issue_idx])) begin
        older_commit = 1'b1;
      end
    end
  end

  a_commit_once :
  assert property (wbl_commit_valid |-> !committed[wbl_commit_idx]);

  a_issue_committed :
  assert property (aw_issue |-> committed[issue_idx]);

  a_issue_in_commit_order :
  assert property (aw_issue |-> !older_commit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed    <= '0;
      commit_count <= '0;
    end else begin
      if (aw_issue) committed[issue_idx] <= 1'b0;
      if (wbl_commit_valid) begin
        committed[wbl_commit_idx]    <= 1'b1;
        commit_stamp[wbl_commit_idx] <= commit_count;
        commit_count                 <= commit_count + 1;
      end
    end
  end

  // ==========================================================================
  // Read after write
  // ==========================================================================
  // Every WB line reservation is a write with a serial number. A read notes
  // the youngest write to its line still pending when it reaches the table
  // check, and its AR may only be decided once that write has its B. Writes
  // reserved later are younger than the read and do not hold it.
  localparam SERIAL_WINDOW = 4096;

  int                       wb_serial     [WBB_LINES];
  int                       wr_serial     [ SHADOW_N];
  int                       next_serial;
  logic [SERIAL_WINDOW-1:0] write_pending;
  int                       read_waits    [ TRACKERS];
  int                       youngest;
  int                       youngest_new;
  int                       ar_wait;
  logic                     ar_waited;

  function automatic int youngest_write(logic [LINE_W-1:0] line);
    int serial = -1;
    for (int i = 0; i < WBB_LINES; i++) begin
      if (wb_busy[i] && (wb_line[i] == line) && (wb_serial[i] > serial)) serial = wb_serial[i];
    end
    for (int i = 0; i < SHADOW_N; i++) begin
      if (wr_valid[i] && (wr_line[i] == line) && (wr_serial[i] > serial)) serial = wr_serial[i];
    end
    return serial;
  endfunction

  always_comb begin
    youngest     = youngest_write(mrd_line_reg);
    youngest_new = youngest_write(mrd_line);

    // A read that goes straight from the table check to AR uses its own note.
    if (ar_direct) begin
      ar_wait = youngest_new;
    end else if (ar_bypass) begin
      ar_wait = youngest;
    end else begin
      ar_wait = read_waits[ar_next_id];
    end
    ar_waited = (ar_wait < 0) || !write_pending[ar_wait%SERIAL_WINDOW];
  end

  // At the port, an AR issues in the first cycle of its ARVALID, and no write
  // of its line may then wait for AWREADY or for its B.
  logic ar_waiting;
  logic ar_line_written;

  always_ff @(posedge clk) begin
    ar_waiting <= rst_n && m_axi_arvalid && !m_axi_arready;
  end

  always_comb begin
    ar_line_written = write_issued(m_axi_araddr[6+:LINE_W]);
    if (m_axi_awvalid && (m_axi_awaddr[6+:LINE_W] == m_axi_araddr[6+:LINE_W])) begin
      ar_line_written = 1'b1;
    end
  end

  a_ar_issue_line_free :
  assert property (m_axi_arvalid && !ar_waiting |-> !ar_line_written);

  a_ar_after_older_writes :
  assert property (ar_load |-> ar_waited);

  // The stricter rule holds too. No WB line or unanswered write may hold the
  // line when the AR is decided, except a reservation made in that same cycle.
  logic ar_line_held;

  always_comb begin
    ar_line_held = write_issued(ar_next_line);
    for (int i = 0; i < WBB_LINES; i++) begin
      if (wb_busy[i] && (wb_line[i] == ar_next_line)) ar_line_held = 1'b1;
    end
  end

  a_ar_not_held :
  assert property (ar_load |-> !ar_line_held);

  a_direct_alone :
  assert property (
      ar_direct |-> !ar_bypass && !mrd_valid_reg && !trk_wbl_req_valid && !evb_wbl_req_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_serial   <= 0;
      write_pending <= '0;
      for (int i = 0; i < TRACKERS; i++) read_waits[i] <= -1;
    end else begin
      if (trk_wbl_rel_valid) write_pending[wb_serial[trk_wbl_rel_idx]%SERIAL_WINDOW] <= 1'b0;
      if (evb_wbl_rel_valid) write_pending[wb_serial[evb_wbl_rel_idx]%SERIAL_WINDOW] <= 1'b0;
      if (b_take && b_oldest >= 0) write_pending[wr_serial[b_oldest]%SERIAL_WINDOW] <= 1'b0;
      if (trk_take) begin
        wb_serial[trk_wbl_idx]                   <= next_serial;
        write_pending[next_serial%SERIAL_WINDOW] <= 1'b1;
      end
      if (evb_take) begin
        wb_serial[evb_wbl_idx]                       <= next_serial + 1;
        write_pending[(next_serial+1)%SERIAL_WINDOW] <= 1'b1;
      end
      next_serial <= next_serial + 2;
      if (aw_issue && free_slot >= 0) wr_serial[free_slot] <= wb_serial[issue_idx];
      if (mrd_valid_reg) read_waits[mrd_id_reg] <= youngest;
    end
  end

  // ==========================================================================
  // Reads
  // ==========================================================================
  logic [TRACKERS-1:0] rd_out;
  logic                ar_take;
  logic                r_take;
  logic [   TRK_W-1:0] ar_slot;
  logic [   TRK_W-1:0] r_slot;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign ar_slot = m_axi_arid[TRK_W-1:0];
  assign r_slot  = m_axi_rid[TRK_W-1:0];

  a_ar_id_range :
  assert property (m_axi_arvalid |-> int'(m_axi_arid) < TRACKERS);

  a_ar_one_per_id :
  assert property (ar_take |-> !rd_out[ar_slot]);

  a_r_expected :
  assert property (r_take |-> (int'(m_axi_rid) < TRACKERS) && rd_out[r_slot]);

  a_burst_len :
  assert property (
      (m_axi_arvalid |-> m_axi_arlen == `BHN_AXI_LEN_LINE) and
      (m_axi_awvalid |-> m_axi_awlen == `BHN_AXI_LEN_LINE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out <= '0;
    end else begin
      if (r_take && m_axi_rlast) rd_out[r_slot] <= 1'b0;
      if (ar_take) rd_out[ar_slot] <= 1'b1;
    end
  end

endmodule

// The read table and the write issue sit in the port's two submodules.
bind bhn_mem_port bhn_mem_port_chk #(
    .TRACKERS   (TRACKERS),
    .WBB_LINES  (WBB_LINES),
    .WOT_ENTRIES(WOT_ENTRIES)
) u_mem_port_chk (
    .*,
    .cm_valid_reg   (u_mem_write.cm_valid_reg),
    .cm_ready_reg   (u_mem_write.cm_ready_reg),
    .cm_wb_dep_reg  (u_mem_write.cm_wb_dep_reg),
    .cm_wot_dep_reg (u_mem_write.cm_wot_dep_reg),
    .wot_valid_reg  (u_write_order.valid_reg),
    .w_pending_reg  (u_mem_write.w_pending_reg),
    .w_fifo_in_ready(u_mem_write.w_fifo_in_ready),
    .mrd_valid_reg  (u_mem_read.mrd_valid_reg),
    .mrd_id_reg     (u_mem_read.mrd_id_reg),
    .mrd_line_reg   (u_mem_read.mrd_line_reg),
    .ar_load        (u_mem_read.ar_load),
    .ar_bypass      (u_mem_read.ar_bypass),
    .ar_direct      (u_mem_read.ar_direct),
    .ar_next_line   (u_mem_read.ar_next_line),
    .ar_next_id     (u_mem_read.ar_next_id)
);
