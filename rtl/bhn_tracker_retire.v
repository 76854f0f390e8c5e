// ============================================================================
// bhn_tracker_retire.v : tracker retirement, CompAck matching and ack table
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_retire #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter TRACKERS    = 64,
    parameter ACK_ENTRIES = 16,
    parameter EVB_ENTRIES = 8
) (
    input  wire                                                              clk,
    input  wire                                                              rst_n,
    // entries
    input  wire [                                              TRACKERS-1:0] ent_req_ret,
    input  wire [                                              TRACKERS-1:0] ent_to_ack,
    input  wire [                                              TRACKERS-1:0] ent_evb_hold_valid,
    input  wire [TRACKERS*((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] ent_evb_hold_id,
    input  wire [                                              TRACKERS-1:0] ent_cack_match,
    input  wire [                                              TRACKERS-1:0] ent_filled,
    input  wire [    TRACKERS*((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ent_src,
    input  wire [                                  TRACKERS*`BHN_LINE_W-1:0] ent_line,
    input  wire [              TRACKERS*((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] ent_way,
    output wire [                                              TRACKERS-1:0] ret_grant_vec,
    output wire                                                              ret_fire,
    output wire                                                              ret_to_ack,
    // retirement notice, one cycle after the retirement
    output reg                                                               ret_done_valid,
    output reg  [               ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] ret_done_id,
    output reg                                                               ret_done_ack,
    output reg  [         ((ACK_ENTRIES > 1) ? $clog2(ACK_ENTRIES) : 1)-1:0] ret_done_ack_id,
    output reg                                                               ret_done_evb,
    output reg  [         ((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] ret_done_evb_id,
    // CompAck, registered for the entries
    input  wire                                                              cack_valid,
    input  wire [             ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] cack_src,
    input  wire [                                           `BHN_LINE_W-1:0] cack_line,
    output reg                                                               cack_valid_reg,
    output reg  [             ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] cack_src_reg,
    output reg  [                                           `BHN_LINE_W-1:0] cack_line_reg,
    output wire                                                              unexp_ack,
    // ack table
    output wire                                                              ack_room,
    output wire [                                           ACK_ENTRIES-1:0] ack_end_vec,
    output wire [                                           ACK_ENTRIES-1:0] ack_valid,
    output wire [                               ACK_ENTRIES*`BHN_LINE_W-1:0] ack_line,
    output wire [           ACK_ENTRIES*((SETS > 1) ? $clog2(SETS) : 1)-1:0] alock_set,
    output wire [           ACK_ENTRIES*((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] alock_way,
    output wire                                                              cnt_fill
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam ACK_W = (ACK_ENTRIES > 1) ? $clog2(ACK_ENTRIES) : 1;
  localparam EVB_W = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1;
  localparam LINE_W = `BHN_LINE_W;

  wire    [TRACKERS-1:0] plain_req;
  wire    [TRACKERS-1:0] room_pick;
  wire                   room_any;
  wire    [TRACKERS-1:0] plain_pick;
  wire                   plain_any;
  wire    [TRACKERS-1:0] ret_pick;
  wire                   ret_any;
  wire                   ret_evb_valid;
  wire    [   ACK_W-1:0] ack_ins_id;
  wire                   ack_cack_hit;

  integer                i;

  // ==========================================================================
  // Retire arbiters
  // ==========================================================================
  // An entry that still owes an ack-table entry retires only with room. One
  // arbiter searches every retiring entry and a second only those that owe
  // none, and the room flag picks a grant, so the flag stays off the priority
  // search. Each pointer moves only when its own grant is used.
  assign plain_req = ent_req_ret & ~ent_to_ack;

  bhn_tracker_arb2 #(
      .N(TRACKERS)
  ) u_ret_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_ret),
      .advance(ack_room),
      .grant  (room_pick),
      .any    (room_any)
  );

  bhn_tracker_arb2 #(
      .N(TRACKERS)
  ) u_plain_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (plain_req),
      .advance(!ack_room),
      .grant  (plain_pick),
      .any    (plain_any)
  );

  assign ret_pick      = ack_room ? room_pick : plain_pick;
  assign ret_any       = ack_room ? room_any : plain_any;
  assign ret_fire      = ret_any;
  assign ret_grant_vec = ret_pick;
  assign ret_to_ack    = ack_room && |(room_pick & ent_to_ack);
  assign ret_evb_valid = |(ret_pick & ent_evb_hold_valid);

  // Retiring entry's fields
  reg [CORE_W-1:0] ret_src_mux;
  reg [LINE_W-1:0] ret_line_mux;
  reg [ WAY_W-1:0] ret_way_mux;
  reg [ EVB_W-1:0] ret_evb_id;
  reg [ TRK_W-1:0] ret_id_mux;

  always @(*) begin
    ret_src_mux  = {CORE_W{1'b0}};
    ret_line_mux = {LINE_W{1'b0}};
    ret_way_mux  = {WAY_W{1'b0}};
    ret_evb_id   = {EVB_W{1'b0}};
    ret_id_mux   = {TRK_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (ret_pick[i]) begin
        ret_src_mux  = ret_src_mux | ent_src[i*CORE_W+:CORE_W];
        ret_line_mux = ret_line_mux | ent_line[i*LINE_W+:LINE_W];
        ret_way_mux  = ret_way_mux | ent_way[i*WAY_W+:WAY_W];
        ret_evb_id   = ret_evb_id | ent_evb_hold_id[i*EVB_W+:EVB_W];
        ret_id_mux   = ret_id_mux | i[TRK_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Retirement notice
  // ==========================================================================
  // Waiters on a retiring tracker act on it one cycle later, which keeps the
  // retire arbiter off the state of every entry. Until then the retired
  // entry still counts as the holder of its line.
  always @(posedge clk) begin
    if (!rst_n) begin
      ret_done_valid <= 1'b0;
      ret_done_ack   <= 1'b0;
      ret_done_evb   <= 1'b0;
    end else begin
      ret_done_valid <= ret_fire;
      ret_done_ack   <= ret_to_ack;
      ret_done_evb   <= ret_evb_valid;
    end
  end

  always @(posedge clk) begin
    ret_done_id     <= ret_id_mux;
    ret_done_ack_id <= ack_ins_id;
    ret_done_evb_id <= ret_evb_id;
  end

  // ==========================================================================
  // CompAck and fill count
  // ==========================================================================
  reg             late_valid_reg;
  reg [ACK_W-1:0] late_id_reg;
  reg             cnt_fill_reg;

  // CompAck register and late match
  always @(posedge clk) begin
    if (!rst_n) begin
      cack_valid_reg <= 1'b0;
      late_valid_reg <= 1'b0;
      cnt_fill_reg   <= 1'b0;
    end else begin
      cack_valid_reg <= cack_valid;
      late_valid_reg <= |(ret_pick & ent_to_ack & ent_cack_match);
      cnt_fill_reg   <= |(ret_pick & ent_filled);
    end
  end

  always @(posedge clk) begin
    if (cack_valid) begin
      cack_src_reg  <= cack_src;
      cack_line_reg <= cack_line;
    end
    late_id_reg <= ack_ins_id;
  end

  assign unexp_ack = cack_valid_reg && !ack_cack_hit && !(|ent_cack_match);
  assign cnt_fill  = cnt_fill_reg;

  // ==========================================================================
  // Ack table
  // ==========================================================================
  bhn_ack_table #(
      .ENTRIES  (ACK_ENTRIES),
      .NUM_CORES(NUM_CORES),
      .SETS     (SETS),
      .WAYS     (WAYS)
  ) u_ack_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_valid  (ret_to_ack),
      .ret_valid  (ret_fire),
      .ins_src    (ret_src_mux),
      .ins_line   (ret_line_mux),
      .ins_way    (ret_way_mux),
      .ins_id     (ack_ins_id),
      .room       (ack_room),
      .cack_valid (cack_valid_reg),
      .cack_src   (cack_src_reg),
      .cack_line  (cack_line_reg),
      .cack_hit   (ack_cack_hit),
      .late_valid (late_valid_reg),
      .late_id    (late_id_reg),
      .end_vec    (ack_end_vec),
      .alock_valid(ack_valid),
      .alock_set  (alock_set),
      .alock_way  (alock_way),
      .ack_line   (ack_line)
  );

endmodule
