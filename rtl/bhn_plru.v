// ============================================================================
// bhn_plru.v : tree pseudo-LRU bits per directory set
// ============================================================================
module bhn_plru #(
    parameter SETS = 2048,
    parameter WAYS = 16
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    init_active,
    input  wire [            15:0] init_row,
    input  wire                    rd_en,
    input  wire [$clog2(SETS)-1:0] rd_set,
    output wire [        WAYS-2:0] rd_bits,
    input  wire                    touch_en,
    input  wire [$clog2(SETS)-1:0] touch_set,
    input  wire [$clog2(WAYS)-1:0] touch_way
);

  // ==========================================================================
  // Row packing
  // ==========================================================================
  `include "bhn_plru_pack.vh"

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam NODES = WAYS - 1;
  localparam LEVELS = WAY_W;
  localparam ROW_BITS = 64;
  localparam PER_ROW = bhn_plru_sets_per_row(WAYS, SETS);
  localparam SLOT_SH = $clog2(PER_ROW);
  localparam SLOT_W = (PER_ROW > 1) ? SLOT_SH : 1;
  localparam ROWS = SETS / PER_ROW;
  localparam ROW_W = $clog2(ROWS);
  localparam [31:0] ROWS_WORD = ROWS;

  // ==========================================================================
  // Read
  // ==========================================================================
  wire [   ROW_W-1:0] rd_row = rd_set[SET_W-1:SLOT_SH];
  wire [ROW_BITS-1:0] rd_data;
  reg  [  SLOT_W-1:0] rd_slot_reg;
  wire [  SLOT_W-1:0] rd_slot;
  wire [  SLOT_W-1:0] touch_slot;

  generate
    if (PER_ROW > 1) begin : g_slot
      assign rd_slot    = rd_set[SLOT_W-1:0];
      assign touch_slot = touch_set[SLOT_W-1:0];
    end else begin : g_no_slot
      assign rd_slot    = 1'b0;
      assign touch_slot = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_slot_reg <= {SLOT_W{1'b0}};
    end else if (rd_en) begin
      rd_slot_reg <= rd_slot;
    end
  end

  assign rd_bits = rd_data[rd_slot_reg*NODES+:NODES];

  // ==========================================================================
  // Touch path
  // ==========================================================================
  reg     [NODES-1:0] path_mask;
  reg     [NODES-1:0] path_bits;
  reg     [     31:0] way_word;
  integer             level;
  // Heap index of the node on the path
  /* verilator lint_off UNUSEDSIGNAL */
  integer             node;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    path_mask = {NODES{1'b0}};
    path_bits = {NODES{1'b0}};
    way_word  = {{(32 - WAY_W) {1'b0}}, touch_way};
    for (level = 0; level < LEVELS; level = level + 1) begin
      node            = (1 << level) - 1 + (way_word >> (LEVELS - level));
      path_mask[node] = 1'b1;
      path_bits[node] = !touch_way[LEVELS-1-level];
    end
  end

  // ==========================================================================
  // Array
  // ==========================================================================
  wire init_write = init_active && ({16'd0, init_row} < ROWS_WORD);
  wire write = init_write || (touch_en && !init_active);
  wire [ROW_W-1:0] write_row = init_active ? init_row[ROW_W-1:0] : touch_set[SET_W-1:SLOT_SH];
  wire [ROW_BITS-1:0] touch_data = {{(ROW_BITS - NODES) {1'b0}}, path_bits} << (touch_slot * NODES);
  wire [ROW_BITS-1:0] touch_mask = {{(ROW_BITS - NODES) {1'b0}}, path_mask} << (touch_slot * NODES);

  bhn_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (rd_en && !init_active),
      .raddr(rd_row),
      .rdata(rd_data),
      .we   (write),
      .waddr(write_row),
      .wdata(init_active ? {ROW_BITS{1'b0}} : touch_data),
      .wmask(init_active ? {ROW_BITS{1'b1}} : touch_mask)
  );

endmodule
