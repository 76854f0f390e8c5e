// ============================================================================
// top_one_active_line.sv : one active holder per line in the slice
// ============================================================================
`include "bhn_defs.vh"

module top_one_active_line_props #(
    parameter TRACKERS    = 4,
    parameter ACK_ENTRIES = 2,
    parameter EVB_ENTRIES = 2
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire [               TRACKERS-1:0] ent_held,
    input wire [               TRACKERS-1:0] ent_parked,
    input wire [               TRACKERS-1:0] ent_past_d3,
    input wire [   `BHN_LINE_W*TRACKERS-1:0] ent_line,
    input wire [            ACK_ENTRIES-1:0] ack_valid,
    input wire [`BHN_LINE_W*ACK_ENTRIES-1:0] ack_line,
    input wire [            EVB_ENTRIES-1:0] evb_valid,
    input wire [`BHN_LINE_W*EVB_ENTRIES-1:0] evb_line
);

  localparam LINE_W = `BHN_LINE_W;

  // ==========================================================================
  // Holders that meet on one line
  // ==========================================================================
  // An active tracker meets another active tracker, an ack-table entry, or,
  // before its D3 result, an eviction entry. Two ack-table entries meet too.
  reg line_conflict;

  integer i;
  integer j;

  always @(*) begin
    line_conflict = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (ent_held[i] && !ent_parked[i]) begin
        for (j = i + 1; j < TRACKERS; j = j + 1) begin
          if (ent_held[j] && !ent_parked[j] &&
              (ent_line[i*LINE_W+:LINE_W] == ent_line[j*LINE_W+:LINE_W])) begin
            line_conflict = 1'b1;
          end
        end
        for (j = 0; j < ACK_ENTRIES; j = j + 1) begin
          if (ack_valid[j] && (ack_line[j*LINE_W+:LINE_W] == ent_line[i*LINE_W+:LINE_W])) begin
            line_conflict = 1'b1;
          end
        end
        if (!ent_past_d3[i]) begin
          for (j = 0; j < EVB_ENTRIES; j = j + 1) begin
            if (evb_valid[j] && (evb_line[j*LINE_W+:LINE_W] == ent_line[i*LINE_W+:LINE_W])) begin
              line_conflict = 1'b1;
            end
          end
        end
      end
    end
    for (i = 0; i < ACK_ENTRIES; i = i + 1) begin
      for (j = i + 1; j < ACK_ENTRIES; j = j + 1) begin
        if (ack_valid[i] && ack_valid[j] &&
            (ack_line[i*LINE_W+:LINE_W] == ack_line[j*LINE_W+:LINE_W])) begin
          line_conflict = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_active_per_line : assert (!line_conflict);
    end
  end

endmodule

bind bhn_tracker top_one_active_line_props #(
    .TRACKERS   (TRACKERS),
    .ACK_ENTRIES(ACK_ENTRIES),
    .EVB_ENTRIES(EVB_ENTRIES)
) u_one_active_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .ent_held   (ent_held),
    .ent_parked (ent_parked),
    .ent_past_d3(ent_past_d3),
    .ent_line   (ent_line),
    .ack_valid  (ack_valid),
    .ack_line   (ack_line),
    .evb_valid  (evb_valid),
    .evb_line   (evb_line)
);
