// ============================================================================
// bhn_wb_buffer.v : write-back line storage and free list
// ============================================================================
`include "bhn_defs.vh"

module bhn_wb_buffer #(
    parameter WBB_LINES = 16
) (
    input wire clk,
    input wire rst_n,

    // Tracker reservation
    input  wire                         trk_wbl_req_valid,
    output wire                         trk_wbl_req_ready,
    input  wire [      `BHN_LINE_W-1:0] trk_wbl_req_line,
    output wire [$clog2(WBB_LINES)-1:0] trk_wbl_idx,
    input  wire                         trk_wbl_rel_valid,
    input  wire [$clog2(WBB_LINES)-1:0] trk_wbl_rel_idx,

    // Eviction reservation
    input  wire                         evb_wbl_req_valid,
    output wire                         evb_wbl_req_ready,
    input  wire [      `BHN_LINE_W-1:0] evb_wbl_req_line,
    output wire [$clog2(WBB_LINES)-1:0] evb_wbl_idx,
    input  wire                         evb_wbl_rel_valid,
    input  wire [$clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,

    // Line data in, from the DAT steering
    input wire                         wbw_valid,
    input wire [$clog2(WBB_LINES)-1:0] wbw_idx,
    input wire                         wbw_beat,
    input wire [      `BHN_BEAT_W-1:0] wbw_data,

    // Line data out, to the W channel
    input  wire                         wrd_valid,
    input  wire [$clog2(WBB_LINES)-1:0] wrd_idx,
    input  wire                         wrd_beat,
    output wire [      `BHN_BEAT_W-1:0] wrd_data,
    input  wire                         wdone_valid,
    input  wire [$clog2(WBB_LINES)-1:0] wdone_idx,

    // Line state for the read hazard check
    output wire [            WBB_LINES-1:0] line_valid,
    output wire [WBB_LINES*`BHN_LINE_W-1:0] line_addr,
    output wire [            WBB_LINES-1:0] line_free
);

  localparam WBB_W = $clog2(WBB_LINES);
  localparam LINE_W = `BHN_LINE_W;
  localparam BEAT_W = `BHN_BEAT_W;
  localparam ROWS = WBB_LINES * 2;

  // ==========================================================================
  // Free list picks
  // ==========================================================================
  // The trackers take the lowest free line and the eviction buffer the
  // highest. Both picks are kept one-hot, found by log-depth prefix ORs, so
  // the grants and the address writes need no encoder and no compare of the
  // two line numbers. The numbers are encoded only for the ports.
  localparam PREFIX_STEPS = (WBB_LINES > 1) ? $clog2(WBB_LINES) : 1;

  reg     [WBB_LINES-1:0] valid_reg;
  reg     [WBB_LINES-1:0] valid_next;
  reg     [   LINE_W-1:0] addr_reg     [0:WBB_LINES-1];
  reg                     evb_turn_reg;

  wire    [WBB_LINES-1:0] free_now;
  reg     [WBB_LINES-1:0] free_below;
  reg     [WBB_LINES-1:0] free_above;
  reg     [WBB_LINES-1:0] low_pick;
  reg     [WBB_LINES-1:0] high_pick;
  reg     [    WBB_W-1:0] low_idx;
  reg     [    WBB_W-1:0] high_idx;
  integer                 i;

  assign free_now = ~valid_reg;

  always @(*) begin
    free_below = free_now << 1;
    free_above = free_now >> 1;
    for (i = 0; i < PREFIX_STEPS; i = i + 1) begin
      free_below = free_below | (free_below << (1 << i));
      free_above = free_above | (free_above >> (1 << i));
    end
    low_pick  = free_now & ~free_below;
    high_pick = free_now & ~free_above;

    low_idx   = {WBB_W{1'b0}};
    high_idx  = {WBB_W{1'b0}};
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      if (low_pick[i]) begin
        low_idx = low_idx | i[WBB_W-1:0];
      end
      if (high_pick[i]) begin
        high_idx = high_idx | i[WBB_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Reservation grants
  // ==========================================================================
  // With one line left and both ports asking, the grant alternates so that
  // neither the trackers nor the eviction buffer can starve the other. Two
  // lines are free when a free line lies above the lowest.
  wire any_free = |free_now;
  wire two_free = |(free_now & free_below);
  wire contend = trk_wbl_req_valid && evb_wbl_req_valid && !two_free;

  assign trk_wbl_req_ready = any_free && !(contend && evb_turn_reg);
  assign evb_wbl_req_ready = any_free && (!contend || evb_turn_reg);
  assign trk_wbl_idx       = low_idx;
  assign evb_wbl_idx       = high_idx;

  wire trk_take = trk_wbl_req_valid && trk_wbl_req_ready;
  wire evb_take = evb_wbl_req_valid && evb_wbl_req_ready;

  // ==========================================================================
  // Line state
  // ==========================================================================
  reg [WBB_LINES-1:0] free_vec;

  always @(*) begin
    free_vec = {WBB_LINES{1'b0}};
    if (trk_wbl_rel_valid) begin
      free_vec[trk_wbl_rel_idx] = 1'b1;
    end
    if (evb_wbl_rel_valid) begin
      free_vec[evb_wbl_rel_idx] = 1'b1;
    end
    if (wdone_valid) begin
      free_vec[wdone_idx] = 1'b1;
    end

    valid_next = (valid_reg & ~free_vec) | (low_pick & {WBB_LINES{trk_take}}) |
        (high_pick & {WBB_LINES{evb_take}});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= {WBB_LINES{1'b0}};
      evb_turn_reg <= 1'b0;
    end else begin
      valid_reg <= valid_next;
      if (contend) begin
        evb_turn_reg <= !evb_turn_reg;
      end
    end
  end

  // Free lines take the offered addresses in every cycle, so the late grant
  // only sets the valid bit. The lowest takes the trackers' line and the
  // highest the eviction buffer's, and a last free line takes the line of the
  // port the grant rule favours, found from the two valids and the turn.
  wire evb_first = evb_wbl_req_valid && (!trk_wbl_req_valid || evb_turn_reg);

  always @(posedge clk) begin
    for (i = 0; i < WBB_LINES; i = i + 1) begin
      if (low_pick[i] || high_pick[i]) begin
        addr_reg[i] <= (high_pick[i] && (!low_pick[i] || evb_first)) ? evb_wbl_req_line :
            trk_wbl_req_line;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < WBB_LINES; g = g + 1) begin : g_addr
      assign line_addr[g*LINE_W+:LINE_W] = addr_reg[g];
    end
  endgenerate

  assign line_valid = valid_reg;
  assign line_free  = free_vec;

  // ==========================================================================
  // Line storage
  // ==========================================================================
  bhn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(BEAT_W)
  ) u_lines (
      .clk  (clk),
      .re   (wrd_valid),
      .raddr({wrd_idx, wrd_beat}),
      .rdata(wrd_data),
      .we   (wbw_valid),
      .waddr({wbw_idx, wbw_beat}),
      .wdata(wbw_data),
      .wmask({BEAT_W{1'b1}})
  );

endmodule
