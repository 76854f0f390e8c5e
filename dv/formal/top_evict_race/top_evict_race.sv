// ============================================================================
// top_evict_race.sv : eviction insertion against lookups in flight
// ============================================================================
`include "bhn_defs.vh"

module top_evict_race_props #(
    parameter TRACKERS = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            evb_ins_valid,
    input wire [         `BHN_LINE_W-1:0] evb_ins_line,
    input wire [            TRACKERS-1:0] ent_valid,
    input wire [            TRACKERS-1:0] ent_in_pipe,
    input wire [`BHN_LINE_W*TRACKERS-1:0] ent_line
);

  // ==========================================================================
  // Entries whose lookup is in the pipeline
  // ==========================================================================
  reg [TRACKERS-1:0] in_flight_match;

  integer entry;

  always @(*) begin
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      in_flight_match[entry] = ent_valid[entry] && ent_in_pipe[entry] &&
          (ent_line[entry*`BHN_LINE_W+:`BHN_LINE_W] == evb_ins_line);
    end
  end

  // ==========================================================================
  // A victim line never has a lookup in flight
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      a_no_race : assert (!evb_ins_valid || (in_flight_match == {TRACKERS{1'b0}}));
    end
  end

endmodule

bind bhn_top top_evict_race_props #(
    .TRACKERS(TRACKERS)
) u_evict_race_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .evb_ins_valid(evb_ins_valid),
    .evb_ins_line (evb_ins_line),
    .ent_valid    (u_tracker.ent_valid),
    .ent_in_pipe  (u_tracker.ent_in_pipe),
    .ent_line     (u_tracker.ent_line)
);
