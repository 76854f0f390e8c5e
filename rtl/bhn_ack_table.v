// ============================================================================
// bhn_ack_table.v : lines locked until the requester's CompAck
// ============================================================================
`include "bhn_defs.vh"

module bhn_ack_table #(
    parameter ENTRIES   = 2,
    parameter NUM_CORES = 4,
    parameter SETS      = 2,
    parameter WAYS      = 2
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // insertion from a retiring tracker, and any retirement this cycle
    input  wire                                                 ins_valid,
    input  wire                                                 ret_valid,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ins_src,
    input  wire [                              `BHN_LINE_W-1:0] ins_line,
    input  wire [          ((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] ins_way,
    output reg  [    ((ENTRIES > 1) ? $clog2(ENTRIES) : 1)-1:0] ins_id,
    output wire                                                 room,
    // registered CompAck
    input  wire                                                 cack_valid,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] cack_src,
    input  wire [                              `BHN_LINE_W-1:0] cack_line,
    output wire                                                 cack_hit,
    // CompAck that reached the tracker as it retired into this table
    input  wire                                                 late_valid,
    input  wire [    ((ENTRIES > 1) ? $clog2(ENTRIES) : 1)-1:0] late_id,
    // entry state
    output wire [                                  ENTRIES-1:0] end_vec,
    output wire [                                  ENTRIES-1:0] alock_valid,
    output wire [  ENTRIES*((SETS > 1) ? $clog2(SETS) : 1)-1:0] alock_set,
    output wire [  ENTRIES*((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] alock_way,
    output wire [                      ENTRIES*`BHN_LINE_W-1:0] ack_line
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam ACK_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1;

  reg     [    ENTRIES-1:0] valid_reg;
  reg     [     CORE_W-1:0] src_reg   [0:ENTRIES-1];
  reg     [`BHN_LINE_W-1:0] line_reg  [0:ENTRIES-1];
  reg     [      WAY_W-1:0] way_reg   [0:ENTRIES-1];

  reg     [    ENTRIES-1:0] match_vec;
  reg     [    ENTRIES-1:0] match_reg;
  reg     [    ENTRIES-1:0] late_vec;
  reg     [    ENTRIES-1:0] ins_vec;
  reg     [    ENTRIES-1:0] fill_vec;
  reg                       room_reg;
  wire    [    ENTRIES-1:0] kept_vec;
  wire    [    ENTRIES-1:0] spare_vec;
  wire                      one_spare;
  wire                      two_spare;

  integer                   e;
  genvar g;

  // ==========================================================================
  // Free slot and CompAck match
  // ==========================================================================
  always @(*) begin
    ins_id = {ACK_W{1'b0}};
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (!valid_reg[e]) begin
        ins_id = e[ACK_W-1:0];
      end
    end
  end

  always @(*) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      match_vec[e] = cack_valid && valid_reg[e] && !match_reg[e] && (src_reg[e] == cack_src) &&
          (line_reg[e] == cack_line);
      late_vec[e] = late_valid && (late_id == e[ACK_W-1:0]);
      ins_vec[e] = ins_valid && (ins_id == e[ACK_W-1:0]);
      fill_vec[e] = ret_valid && room_reg && (ins_id == e[ACK_W-1:0]);
    end
  end

  // A matched entry ends one cycle after its CompAck, which keeps the compare
  // off the wake-up of every waiting tracker. It no longer matches meanwhile.
  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg <= {ENTRIES{1'b0}};
    end else begin
      match_reg <= match_vec;
    end
  end

  assign cack_hit  = |match_vec;
  assign end_vec   = match_reg | late_vec;

  // ==========================================================================
  // Room for an insertion
  // ==========================================================================
  // Room is registered, taken from the next state with this cycle's insertion
  // chosen last, because the retirement that inserts depends on it.
  assign kept_vec  = valid_reg & ~end_vec;
  assign spare_vec = ~kept_vec;
  assign one_spare = |spare_vec;
  assign two_spare = |(spare_vec & (spare_vec -{{(ENTRIES - 1) {1'b0}}, 1'b1}));

  always @(posedge clk) begin
    if (!rst_n) begin
      room_reg <= 1'b1;
    end else begin
      room_reg <= ins_valid ? two_spare : one_spare;
    end
  end

  assign room = room_reg;

  // ==========================================================================
  // Entries
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~end_vec) | ins_vec;
    end
  end

  // Every retirement writes its fields into the free slot and only a real
  // insertion sets the valid bit, which keeps the late insert decision off
  // the field enables.
  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (fill_vec[e]) begin
        src_reg[e]  <= ins_src;
        line_reg[e] <= ins_line;
        way_reg[e]  <= ins_way;
      end
    end
  end

  // ==========================================================================
  // Locked ways
  // ==========================================================================
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_lock
      assign alock_set[g*SET_W+:SET_W]            = line_reg[g][3+:SET_W];
      assign alock_way[g*WAY_W+:WAY_W]            = way_reg[g];
      assign ack_line[g*`BHN_LINE_W+:`BHN_LINE_W] = line_reg[g];
    end
  endgenerate

  assign alock_valid = valid_reg;

endmodule
