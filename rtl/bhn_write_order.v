// ============================================================================
// bhn_write_order.v : memory writes awaiting their B response
// ============================================================================
`include "bhn_defs.vh"

module bhn_write_order #(
    parameter WBB_LINES   = 16,
    parameter WOT_ENTRIES = 32
) (
    input wire clk,
    input wire rst_n,

    // Allocation at AW issue
    input  wire                           alloc_valid,
    input  wire [        `BHN_LINE_W-1:0] alloc_line,
    input  wire [  $clog2(WBB_LINES)-1:0] alloc_id,
    input  wire [          WBB_LINES-1:0] alloc_id_vec,
    output wire [$clog2(WOT_ENTRIES)-1:0] alloc_idx,
    output wire                           full,
    output wire                           empty,

    // B handshake, and its retirement in the next cycle
    input  wire                     b_in_valid,
    input  wire [`BHN_AXI_ID_W-1:0] b_in_id,
    input  wire                     b_valid,
    output wire [  WOT_ENTRIES-1:0] retire_vec,
    output reg  [  `BHN_LINE_W-1:0] retired_line,
    output wire                     b_unexpected,

    // Line lookups
    input  wire [`BHN_LINE_W-1:0] rd_line,
    output wire [WOT_ENTRIES-1:0] rd_match,
    input  wire [`BHN_LINE_W-1:0] wr_line,
    output wire [WOT_ENTRIES-1:0] wr_match
);

  localparam WBB_W = $clog2(WBB_LINES);
  localparam WOT_W = $clog2(WOT_ENTRIES);
  localparam LINE_W = `BHN_LINE_W;

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Writes that share an AWID get their B responses in issue order. Each
  // entry keeps the set of older entries with its ID, and only an entry whose
  // set is empty can be retired by a B of that ID.
  reg     [WOT_ENTRIES-1:0] valid_reg;
  reg     [     LINE_W-1:0] line_reg   [0:WOT_ENTRIES-1];
  reg     [     LINE_W-1:0] entry_line [0:WOT_ENTRIES-1];
  reg     [      WBB_W-1:0] id_reg     [0:WOT_ENTRIES-1];
  reg     [WOT_ENTRIES-1:0] older_reg  [0:WOT_ENTRIES-1];
  reg                       full_reg;

  // ==========================================================================
  // Free entry pick
  // ==========================================================================
  reg     [      WOT_W-1:0] free_idx;
  reg     [WOT_ENTRIES-1:0] free_below;
  reg     [WOT_ENTRIES-1:0] free_pick;
  integer                   i;

  // The lowest free entry is picked one-hot by a log-depth prefix OR, which
  // avoids a priority chain across the entries and a decode for the writes.
  always @(*) begin
    free_below = ~valid_reg << 1;
    for (i = 0; i < WOT_W; i = i + 1) begin
      free_below = free_below | (free_below << (1 << i));
    end
    free_pick = ~valid_reg & ~free_below;
    free_idx  = {WOT_W{1'b0}};
    for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
      if (free_pick[i]) begin
        free_idx = free_idx | i[WOT_W-1:0];
      end
    end
  end

  assign alloc_idx = free_idx;
  assign full      = full_reg;
  assign empty     = ~|valid_reg;

  // ==========================================================================
  // B match
  // ==========================================================================
  // A B ID is compared with every entry as it is taken, against the ID the
  // entry holds in the next cycle, so the match of a registered response
  // starts from a flag per entry.
  wire [WBB_W-1:0] b_in_short = b_in_id[WBB_W-1:0];
  reg b_id_ok_reg;
  reg [WOT_ENTRIES-1:0] b_hit_reg;
  reg [WOT_ENTRIES-1:0] b_hit_next;
  reg [WOT_ENTRIES-1:0] b_match;
  reg [WOT_ENTRIES-1:0] retired_reg;
  reg [WOT_ENTRIES-1:0] alloc_older;

  // The offered ID is matched through its one-hot grant, and an empty grant
  // stands for ID 0, as the encoded ID does.
  wire [WBB_LINES-1:0] b_in_onehot = {{(WBB_LINES - 1) {1'b0}}, 1'b1} << b_in_short;
  wire alloc_hit = (|alloc_id_vec) ? |(alloc_id_vec & b_in_onehot) : (b_in_short == {WBB_W{1'b0}});

  always @(*) begin
    for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
      b_hit_next[i] = free_pick[i] ? alloc_hit : (id_reg[i] == b_in_short);
    end
  end

  always @(posedge clk) begin
    if (b_in_valid) begin
      b_id_ok_reg <= ((b_in_id >> WBB_W) == {`BHN_AXI_ID_W{1'b0}});
      b_hit_reg   <= b_hit_next;
    end
  end

  always @(*) begin
    retired_line = {LINE_W{1'b0}};
    for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
      b_match[i] = b_valid && b_id_ok_reg && valid_reg[i] && !(|older_reg[i]) && b_hit_reg[i];
      alloc_older[i] = valid_reg[i] && !b_match[i] && alloc_id_vec[id_reg[i]];

      // A retired entry keeps its line until it is allocated again
      if (retired_reg[i]) begin
        retired_line = retired_line | entry_line[i];
      end
    end
  end

  wire retire_valid = |b_match;
  assign retire_vec   = b_match;
  assign b_unexpected = b_valid && !retire_valid;

  // ==========================================================================
  // Line lookups
  // ==========================================================================
  reg [WOT_ENTRIES-1:0] rd_match_vec;
  reg [WOT_ENTRIES-1:0] wr_match_vec;

  always @(*) begin
    for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
      rd_match_vec[i] = valid_reg[i] && (entry_line[i] == rd_line);
      wr_match_vec[i] = valid_reg[i] && (entry_line[i] == wr_line);
    end
  end

  assign rd_match = rd_match_vec;
  assign wr_match = wr_match_vec;

  // ==========================================================================
  // Entry update
  // ==========================================================================
  // The full flag is registered, because the AW issue that it gates also
  // loads the write beat queue. A table with one free entry fills on an
  // allocation, and any retirement leaves a free entry.
  wire full_next = !retire_valid && (alloc_valid ? &(valid_reg | free_pick) : &valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg    <= 1'b0;
      valid_reg   <= {WOT_ENTRIES{1'b0}};
      retired_reg <= {WOT_ENTRIES{1'b0}};
      for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
        older_reg[i] <= {WOT_ENTRIES{1'b0}};
      end
    end else begin
      full_reg    <= full_next;
      valid_reg   <= (valid_reg & ~b_match) | (alloc_valid ? free_pick : {WOT_ENTRIES{1'b0}});
      retired_reg <= b_match;

      // Every free entry takes the older set of the offered write, so the
      // wide load follows the entry's own valid bit and not the free pick
      for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
        older_reg[i] <= valid_reg[i] ? (older_reg[i] & ~b_match) : alloc_older;
      end
    end
  end

  // The free entry takes the offered write in every cycle, whether or not it
  // is issued, so that the late issue decision only sets the valid bit. The
  // offered line is staged in one register and reaches the entry a cycle
  // later, so the line select drives one register rather than every entry, and
  // the entry's line is read through the stage until then.
  reg [     LINE_W-1:0] stage_line_reg;
  reg [WOT_ENTRIES-1:0] stage_pick_reg;

  always @(*) begin
    for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
      entry_line[i] = stage_pick_reg[i] ? stage_line_reg : line_reg[i];
    end
  end

  // The stage steers data only, so it has no reset
  always @(posedge clk) begin
    stage_pick_reg <= free_pick;
    stage_line_reg <= alloc_line;
    for (i = 0; i < WOT_ENTRIES; i = i + 1) begin
      if (stage_pick_reg[i]) begin
        line_reg[i] <= stage_line_reg;
      end
      if (free_pick[i]) begin
        id_reg[i] <= alloc_id;
      end
    end
  end

endmodule
