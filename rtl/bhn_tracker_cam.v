// ============================================================================
// bhn_tracker_cam.v : line hazard search for a new tracker entry
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_cam #(
    parameter TRACKERS    = 4,
    parameter ACK_ENTRIES = 2,
    parameter EVB_ENTRIES = 2,
    parameter WAIT_W      = 2
) (
    // line of each source of the entry being placed, one of them selected
    input  wire [                                `BHN_LINE_W*3-1:0] cam_lines,
    input  wire [                                              2:0] cam_selects,
    // tracker entries
    input  wire [                                     TRACKERS-1:0] ent_tail,
    input  wire [                         TRACKERS*`BHN_LINE_W-1:0] ent_line,
    // ack table
    input  wire [                                  ACK_ENTRIES-1:0] ack_valid,
    input  wire [                      ACK_ENTRIES*`BHN_LINE_W-1:0] ack_line,
    // eviction buffer
    input  wire [                                  EVB_ENTRIES-1:0] evb_valid,
    input  wire [                      EVB_ENTRIES*`BHN_LINE_W-1:0] evb_line,
    input  wire                                                     evb_end_valid,
    input  wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_end_id,
    input  wire                                                     evb_new_valid,
    input  wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_new_id,
    input  wire [                                  `BHN_LINE_W-1:0] evb_new_line,
    // result
    output reg                                                      park,
    output reg  [                                              1:0] wait_kind,
    output reg  [                                       WAIT_W-1:0] wait_id,
    output wire [                                     TRACKERS-1:0] pred_vec
);

  localparam [1:0] WAIT_TRK = 2'd0;
  localparam [1:0] WAIT_ACK = 2'd1;
  localparam [1:0] WAIT_EVB = 2'd2;

  reg     [   TRACKERS-1:0] trk_hit;
  reg     [ACK_ENTRIES-1:0] ack_hit;
  reg     [EVB_ENTRIES-1:0] evb_hit;
  reg     [     WAIT_W-1:0] trk_id;
  reg     [     WAIT_W-1:0] ack_id;
  reg     [     WAIT_W-1:0] evb_id;
  reg     [     WAIT_W-1:0] evb_new_wait;
  wire                      evb_new_hit;

  integer                   i;

  // ==========================================================================
  // Compare against every holder
  // ==========================================================================
  // Each holder is compared with the line of every source, and the selected
  // source's result is taken.
  function automatic line_hit;
    input [`BHN_LINE_W-1:0] line;
    input [`BHN_LINE_W*3-1:0] lines;
    input [2:0] selects;
    integer source;
    begin
      line_hit = 1'b0;
      for (source = 0; source < 3; source = source + 1) begin
        if (selects[source] && (line == lines[source*`BHN_LINE_W+:`BHN_LINE_W])) begin
          line_hit = 1'b1;
        end
      end
    end
  endfunction

  always @(*) begin
    for (i = 0; i < TRACKERS; i = i + 1) begin
      trk_hit[i] = ent_tail[i] &&
          line_hit(ent_line[i*`BHN_LINE_W+:`BHN_LINE_W], cam_lines, cam_selects);
    end
    for (i = 0; i < ACK_ENTRIES; i = i + 1) begin
      ack_hit[i] = ack_valid[i] &&
          line_hit(ack_line[i*`BHN_LINE_W+:`BHN_LINE_W], cam_lines, cam_selects);
    end
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      evb_hit[i] = evb_valid[i] &&
          !(evb_end_valid && (evb_end_id == i[((EVB_ENTRIES>1)?$clog2(EVB_ENTRIES) : 1)-1:0])) &&
          line_hit(evb_line[i*`BHN_LINE_W+:`BHN_LINE_W], cam_lines, cam_selects);
    end
  end

  assign evb_new_hit = evb_new_valid && line_hit(evb_new_line, cam_lines, cam_selects);
  assign pred_vec    = trk_hit;

  // ==========================================================================
  // Encode the single hit of each kind
  // ==========================================================================
  always @(*) begin
    trk_id = {WAIT_W{1'b0}};
    ack_id = {WAIT_W{1'b0}};
    evb_id = {WAIT_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (trk_hit[i]) begin
        trk_id = trk_id | i[WAIT_W-1:0];
      end
    end
    for (i = 0; i < ACK_ENTRIES; i = i + 1) begin
      if (ack_hit[i]) begin
        ack_id = ack_id | i[WAIT_W-1:0];
      end
    end
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      if (evb_hit[i]) begin
        evb_id = evb_id | i[WAIT_W-1:0];
      end
    end
    evb_new_wait = {WAIT_W{1'b0}};
    evb_new_wait[((EVB_ENTRIES>1)?$clog2(EVB_ENTRIES) : 1)-1:0] = evb_new_id;
  end

  // ==========================================================================
  // Youngest holder wins
  // ==========================================================================
  // A tracker that retires this cycle is still waited on, and its waiters
  // learn where the line went from the retirement notice next cycle. An ack
  // entry that ends this cycle is waited on too, and its waiter wakes on the
  // free slot next cycle, which keeps the CompAck match out of this search.
  always @(*) begin
    park      = 1'b1;
    wait_kind = WAIT_TRK;
    wait_id   = trk_id;
    if (|trk_hit) begin
      wait_kind = WAIT_TRK;
      wait_id   = trk_id;
    end else if (|ack_hit) begin
      wait_kind = WAIT_ACK;
      wait_id   = ack_id;
    end else if (evb_new_hit) begin
      wait_kind = WAIT_EVB;
      wait_id   = evb_new_wait;
    end else if (|evb_hit) begin
      wait_kind = WAIT_EVB;
      wait_id   = evb_id;
    end else begin
      park = 1'b0;
    end
  end

endmodule
