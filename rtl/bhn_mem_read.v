// ============================================================================
// bhn_mem_read.v : memory read table, AR issue and R channel
// ============================================================================
`include "bhn_defs.vh"

module bhn_mem_read #(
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

    // WB lines and their reservations
    input wire [            WBB_LINES-1:0] wb_line_valid,
    input wire [WBB_LINES*`BHN_LINE_W-1:0] wb_line_addr,
    input wire [            WBB_LINES-1:0] wb_line_free,
    input wire                             trk_wbl_req_valid,
    input wire                             trk_wbl_req_ready,
    input wire [          `BHN_LINE_W-1:0] trk_wbl_req_line,
    input wire [    $clog2(WBB_LINES)-1:0] trk_wbl_idx,
    input wire                             evb_wbl_req_valid,
    input wire                             evb_wbl_req_ready,
    input wire [          `BHN_LINE_W-1:0] evb_wbl_req_line,
    input wire [    $clog2(WBB_LINES)-1:0] evb_wbl_idx,

    // Write ordering table and wait set events
    output wire [`BHN_LINE_W-1:0] lookup_line,
    input  wire [WOT_ENTRIES-1:0] lookup_wot_match,
    input  wire                   wot_empty,
    input  wire [WOT_ENTRIES-1:0] wot_retire_vec,
    input  wire [  WBB_LINES-1:0] moved_vec,
    input  wire [WOT_ENTRIES-1:0] moved_wot_vec,

    // AXI4 read channels
    input  wire                     axi_open,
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

    // Failed lines, the address a cycle after the pulse
    output wire                   err_valid,
    output wire [`BHN_LINE_W-1:0] err_line
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam WBB_W = $clog2(WBB_LINES);
  localparam PEND_W = $clog2(PEND_ENTRIES);
  localparam LINE_W = `BHN_LINE_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam ID_W = `BHN_AXI_ID_W;
  localparam OFFSET_W = `BHN_ADDR_W - `BHN_LINE_W;
  localparam [3:0] AXI_CACHE = 4'b0010;
  localparam [WBB_LINES-1:0] LINE_ONE = {{(WBB_LINES - 1) {1'b0}}, 1'b1};

  // ==========================================================================
  // Reservations made while reads wait
  // ==========================================================================
  // A waiting read also waits for a WB line reserved after it arrived. The
  // reservation is compared one cycle late, from registers, and in that cycle
  // it holds the read back directly.
  reg                  trk_resv_valid_reg;
  reg  [    WBB_W-1:0] trk_resv_idx_reg;
  reg                  evb_resv_valid_reg;
  reg  [    WBB_W-1:0] evb_resv_idx_reg;
  wire [WBB_LINES-1:0] trk_resv_vec;
  wire [WBB_LINES-1:0] evb_resv_vec;

  assign trk_resv_vec = trk_resv_valid_reg ? (LINE_ONE << trk_resv_idx_reg) : {WBB_LINES{1'b0}};
  assign evb_resv_vec = evb_resv_valid_reg ? (LINE_ONE << evb_resv_idx_reg) : {WBB_LINES{1'b0}};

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
      trk_resv_idx_reg <= trk_wbl_idx;
    end
    if (evb_wbl_req_valid && evb_wbl_req_ready) begin
      evb_resv_idx_reg <= evb_wbl_idx;
    end
  end

  // ==========================================================================
  // Read request stage
  // ==========================================================================
  reg                        mrd_valid_reg;
  reg     [      LINE_W-1:0] mrd_line_reg;
  reg     [       TRK_W-1:0] mrd_id_reg;
  reg     [   WBB_LINES-1:0] mrd_wb_match;
  reg     [PEND_ENTRIES-1:0] pend_valid_reg;
  reg     [       TRK_W-1:0] pend_id_reg     [0:PEND_ENTRIES-1];
  reg     [      LINE_W-1:0] pend_line_reg   [0:PEND_ENTRIES-1];
  reg     [   WBB_LINES-1:0] pend_wb_dep_reg [0:PEND_ENTRIES-1];
  reg     [ WOT_ENTRIES-1:0] pend_wot_dep_reg[0:PEND_ENTRIES-1];
  integer                    i;

  always @(*) begin
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      mrd_wb_match[i] = wb_line_valid[i] && (wb_line_addr[i*LINE_W+:LINE_W] == mrd_line_reg);
    end
  end

  wire [  WBB_LINES-1:0] mrd_wb_dep = mrd_wb_match & ~wb_line_free & ~moved_vec;
  wire [WOT_ENTRIES-1:0] mrd_wot_dep;

  assign mrd_wot_dep = (lookup_wot_match & ~wot_retire_vec) |
      ((|(mrd_wb_match & moved_vec)) ? moved_wot_vec : {WOT_ENTRIES{1'b0}});

  // The staged read bypasses only with no match at all, so the decision does
  // not wait for this cycle's frees, moves and B retirements. A read held
  // back by one of those is ready from the pending table a cycle later.
  wire mrd_clean = !(|mrd_wb_match) && !(|lookup_wot_match);

  // A new read goes straight to AR when no older read waits and no write is
  // held, in flight or being reserved. The new line is not compared, because
  // it arrives late from the trackers' arbiter.
  wire write_idle;

  assign write_idle = !(|wb_line_valid) && wot_empty && !trk_wbl_req_valid && !evb_wbl_req_valid;

  // ==========================================================================
  // Pending reads
  // ==========================================================================
  reg [PEND_ENTRIES-1:0] pend_ready;
  reg [PEND_ENTRIES-1:0] trk_resv_match_reg;
  reg [PEND_ENTRIES-1:0] evb_resv_match_reg;
  reg [PEND_ENTRIES-1:0] trk_resv_match_next;
  reg [PEND_ENTRIES-1:0] evb_resv_match_next;
  reg [      LINE_W-1:0] pend_line_next;
  reg [   WBB_LINES-1:0] pend_resv_vec       [0:PEND_ENTRIES-1];
  reg [        PEND_W:0] pend_free_count;
  reg [      PEND_W-1:0] pend_free_idx;
  reg [      PEND_W-1:0] pend_ptr_reg;
  reg [      PEND_W-1:0] pend_sel;
  reg [      PEND_W-1:0] pend_slot;
  reg                    pend_any;

  always @(*) begin
    pend_free_count = {(PEND_W + 1) {1'b0}};
    pend_free_idx   = {PEND_W{1'b0}};
    for (i = PEND_ENTRIES - 1; i >= 0; i = i - 1) begin
      pend_resv_vec[i] = (trk_resv_match_reg[i] ? trk_resv_vec : {WBB_LINES{1'b0}}) |
          (evb_resv_match_reg[i] ? evb_resv_vec : {WBB_LINES{1'b0}});
      pend_ready[i] = pend_valid_reg[i] && !(|pend_wb_dep_reg[i]) && !(|pend_wot_dep_reg[i]) &&
          !(|pend_resv_vec[i]);
      if (!pend_valid_reg[i]) begin
        pend_free_count = pend_free_count + 1'b1;
        pend_free_idx   = i[PEND_W-1:0];
      end
    end

    // Round-robin pick from the pointer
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
  reg               ar_new_reg;
  reg  [ TRK_W-1:0] ar_new_id_reg;
  reg  [LINE_W-1:0] ar_new_line_reg;
  reg  [ TRK_W-1:0] ar_old_id_reg;
  reg  [LINE_W-1:0] ar_old_line_reg;
  wire [ TRK_W-1:0] ar_id;
  wire [LINE_W-1:0] ar_line;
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
    // A staged read always has a free entry, which takes it whether or not
    // it bypasses, so the late bypass decision only sets the valid bit.
    if (mrd_valid_reg) begin
      pend_id_reg[pend_free_idx]   <= mrd_id_reg;
      pend_line_reg[pend_free_idx] <= mrd_line_reg;
    end
  end

  // Pending lines are compared with the lines offered for reservation as both
  // are written, and a flag is used a cycle later only if its reservation was
  // granted, so no line compare lies before the choice of the next AR.
  always @(*) begin
    for (i = 0; i < PEND_ENTRIES; i = i + 1) begin
      pend_line_next = (mrd_valid_reg && (pend_free_idx == i[PEND_W-1:0])) ? mrd_line_reg :
          pend_line_reg[i];
      trk_resv_match_next[i] = (trk_wbl_req_line == pend_line_next);
      evb_resv_match_next[i] = (evb_wbl_req_line == pend_line_next);
    end
  end

  always @(posedge clk) begin
    trk_resv_match_reg <= trk_resv_match_next;
    evb_resv_match_reg <= evb_resv_match_next;
  end

  // Wait sets, cleared as lines free and moved as lines issue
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

  // ==========================================================================
  // AR address
  // ==========================================================================
  // A free AR register takes the next address in every cycle, and the late
  // bypass decision only sets the select. The previous address is kept
  // beside it, so AR shows the same address as a register loaded under the
  // decision. The select has no reset, because it steers data alone.
  always @(posedge clk) begin
    ar_new_reg <= ar_load;
    if (ar_free) begin
      ar_new_id_reg   <= ar_next_id;
      ar_new_line_reg <= ar_next_line;
    end
    if (ar_new_reg) begin
      ar_old_id_reg   <= ar_new_id_reg;
      ar_old_line_reg <= ar_new_line_reg;
    end
  end

  assign ar_id         = ar_new_reg ? ar_new_id_reg : ar_old_id_reg;
  assign ar_line       = ar_new_reg ? ar_new_line_reg : ar_old_line_reg;

  assign m_axi_arid    = {{(ID_W - TRK_W) {1'b0}}, ar_id};
  assign m_axi_araddr  = {ar_line, {OFFSET_W{1'b0}}};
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

  // Only the low RID bits are read, because ARID is zero above them.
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
      r_valid_reg      <= 1'b0;
      r_skid_valid_reg <= 1'b0;
    end else begin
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
  assign m_axi_rready = axi_open && !r_skid_valid_reg;
  assign rd_valid     = r_valid_reg;
  assign rd_id        = r_id_reg;
  assign rd_last      = r_last_reg;
  assign rd_data      = r_data_reg;

  // ==========================================================================
  // Read errors
  // ==========================================================================
  // Failed reads, logged with the line kept per ID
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
      .waddr(ar_new_id_reg),
      .wdata(ar_new_line_reg),
      .wmask({LINE_W{1'b1}})
  );

  assign lookup_line = mrd_line_reg;
  assign err_valid   = rd_line_err;
  assign err_line    = r_err_line;

endmodule
