// ============================================================================
// retire_wait_formal.sv : wait of a retiring tracker entry, as counters
// ============================================================================
`include "bhn_defs.vh"

module retire_wait_formal #(
    parameter NUM_CORES   = 4,
    parameter SETS        = 2,
    parameter WAYS        = 2,
    parameter TRACKERS    = 4,
    parameter ACK_ENTRIES = 2,
    parameter EVB_ENTRIES = 2
) (
    input wire                                                              clk,
    input wire                                                              rst_n,
    input wire [                                              TRACKERS-1:0] ent_req_ret,
    input wire [                                              TRACKERS-1:0] ent_to_ack,
    input wire [                                              TRACKERS-1:0] ent_evb_hold_valid,
    input wire [TRACKERS*((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] ent_evb_hold_id,
    input wire [                                              TRACKERS-1:0] ent_cack_match,
    input wire [                                              TRACKERS-1:0] ent_filled,
    input wire [    TRACKERS*((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ent_src,
    input wire [                                  TRACKERS*`BHN_LINE_W-1:0] ent_line,
    input wire [              TRACKERS*((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] ent_way,
    input wire                                                              cack_valid,
    input wire [             ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] cack_src,
    input wire [                                           `BHN_LINE_W-1:0] cack_line
);

  localparam TRK_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam WAIT_W = $clog2(2 * TRACKERS + 1);

  // Bounds from Bayburt-HN Microarchitecture, section 4.5
  localparam integer PLAIN_BOUND = 2 * TRACKERS - 1;
  localparam integer ROOM_BOUND  = TRACKERS;

  wire [TRACKERS-1:0] ret_grant_vec;
  wire                ack_room;

  bhn_tracker_retire #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .TRACKERS   (TRACKERS),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVB_ENTRIES(EVB_ENTRIES)
  ) u_retire (
      .clk               (clk),
      .rst_n             (rst_n),
      .ent_req_ret       (ent_req_ret),
      .ent_to_ack        (ent_to_ack),
      .ent_evb_hold_valid(ent_evb_hold_valid),
      .ent_evb_hold_id   (ent_evb_hold_id),
      .ent_cack_match    (ent_cack_match),
      .ent_filled        (ent_filled),
      .ent_src           (ent_src),
      .ent_line          (ent_line),
      .ent_way           (ent_way),
      .ret_grant_vec     (ret_grant_vec),
      .ret_fire          (),
      .ret_to_ack        (),
      .ret_done_valid    (),
      .ret_done_id       (),
      .ret_done_ack      (),
      .ret_done_ack_id   (),
      .ret_done_evb      (),
      .ret_done_evb_id   (),
      .cack_valid        (cack_valid),
      .cack_src          (cack_src),
      .cack_line         (cack_line),
      .cack_valid_reg    (),
      .cack_src_reg      (),
      .cack_line_reg     (),
      .unexp_ack         (),
      .ack_room          (ack_room),
      .ack_end_vec       (),
      .ack_valid         (),
      .ack_line          (),
      .alock_set         (),
      .alock_way         (),
      .cnt_fill          ()
  );

  // ==========================================================================
  // Entries
  // ==========================================================================
  // Reset comes first. An entry that asks to retire keeps asking, with the
  // same ack-table need, until it is granted.
  reg                started = 1'b0;
  reg [TRACKERS-1:0] req_past;
  reg [TRACKERS-1:0] to_ack_past;
  reg [TRACKERS-1:0] grant_past;

  always @(posedge clk) begin
    started     <= 1'b1;
    req_past    <= ent_req_ret;
    to_ack_past <= ent_to_ack;
    grant_past  <= ret_grant_vec;
  end

  integer i;

  always @(*) begin
    if (!started) assume (!rst_n);
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (started && rst_n && req_past[i] && !grant_past[i]) begin
        assume (ent_req_ret[i] && (ent_to_ack[i] == to_ack_past[i]));
      end
    end
  end

  // ==========================================================================
  // Wait of one entry
  // ==========================================================================
  // Every cycle counts for an entry that takes no ack-table entry, because
  // one of the two arbiters grants in every cycle with a request. An entry
  // that takes one counts only cycles in which the ack table has room.
  (* anyconst *)reg  [   TRK_W-1:0] watched;

  wire [TRACKERS-1:0] watched_bit = {{(TRACKERS - 1) {1'b0}}, 1'b1} << watched;
  wire                asking = |(watched_bit & ent_req_ret & ~ret_grant_vec);
  wire                needs_room = |(watched_bit & ent_to_ack);
  reg  [  WAIT_W-1:0] plain_wait;
  reg  [  WAIT_W-1:0] room_wait;

  always @(posedge clk) begin
    if (!rst_n || !asking) begin
      plain_wait <= {WAIT_W{1'b0}};
      room_wait  <= {WAIT_W{1'b0}};
    end else if (needs_room) begin
      if (ack_room) room_wait <= room_wait + 1'b1;
    end else begin
      plain_wait <= plain_wait + 1'b1;
    end
  end

  always @(*) begin
    if (started) begin
      assert (plain_wait < PLAIN_BOUND);
      assert (room_wait < ROOM_BOUND);
    end
  end

endmodule
