// ============================================================================
// bhn_spec_set_map.v : one marker bit per set holding speculation
// ============================================================================
module bhn_spec_set_map #(
    parameter SETS = 2048
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    mark_valid,
    input  wire [$clog2(SETS)-1:0] mark_set,
    input  wire                    clear_valid,
    input  wire [$clog2(SETS)-1:0] clear_set,
    output wire [        SETS-1:0] map
);

  localparam SET_W = $clog2(SETS);

  // Each set number is kept as two one-hot halves, so a map bit reads one
  // bit of each half instead of a decoder of the whole number.
  localparam LOW_W = (SET_W + 1) / 2;
  localparam HIGH_W = SET_W - LOW_W;
  localparam LOW_N = 1 << LOW_W;
  localparam HIGH_N = 1 << HIGH_W;

  // A mark or clear waits one cycle in the pending registers before it reaches
  // map_reg, so the late mark decision loads a few flops rather than every bit
  // of the map. The map output applies the pending update, so a mark or clear
  // still shows in the cycle after it arrives. The pending valid is held in
  // the high half, which is all zero without an update.
  reg     [HIGH_N-1:0] mark_high_reg;
  reg     [ LOW_N-1:0] mark_low_reg;
  reg     [HIGH_N-1:0] clear_high_reg;
  reg     [ LOW_N-1:0] clear_low_reg;

  reg     [  SETS-1:0] map_reg;
  reg     [  SETS-1:0] map_now;

  // One-hot halves of the arriving sets
  reg     [HIGH_N-1:0] mark_high;
  reg     [ LOW_N-1:0] mark_low;
  reg     [HIGH_N-1:0] clear_high;
  reg     [ LOW_N-1:0] clear_low;

  wire    [      31:0] mark_number = {{(32 - SET_W) {1'b0}}, mark_set};
  wire    [      31:0] clear_number = {{(32 - SET_W) {1'b0}}, clear_set};
  integer              part;

  always @(*) begin
    for (part = 0; part < HIGH_N; part = part + 1) begin
      mark_high[part]  = mark_valid && ((mark_number >> LOW_W) == part);
      clear_high[part] = clear_valid && ((clear_number >> LOW_W) == part);
    end
    for (part = 0; part < LOW_N; part = part + 1) begin
      mark_low[part]  = ((mark_number % LOW_N) == part);
      clear_low[part] = ((clear_number % LOW_N) == part);
    end
  end

  // Map with the pending update
  integer set;

  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      map_now[set] = (map_reg[set] && !(clear_high_reg[set/LOW_N] && clear_low_reg[set%LOW_N]))
          || (mark_high_reg[set/LOW_N] && mark_low_reg[set%LOW_N]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_high_reg  <= {HIGH_N{1'b0}};
      clear_high_reg <= {HIGH_N{1'b0}};
      map_reg        <= {SETS{1'b0}};
    end else begin
      mark_high_reg  <= mark_high;
      clear_high_reg <= clear_high;
      map_reg        <= map_now;
    end
  end

  always @(posedge clk) begin
    mark_low_reg  <= mark_low;
    clear_low_reg <= clear_low;
  end

  assign map = map_now;

endmodule
