// ============================================================================
// bhn_tracker_pipe_env.sv : directory pipeline seen from the tracker
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_pipe_env #(
    parameter SETS     = 2,
    parameter TRACKERS = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            iss_valid,
    input  wire                            iss_ready,
    input  wire [    $clog2(TRACKERS)-1:0] iss_id,
    input  wire [         `BHN_ADDR_W-1:0] iss_addr,
    input  wire                            d3_valid,
    input  wire [    $clog2(TRACKERS)-1:0] d3_id,
    input  wire                            evb_new_valid,
    input  wire [         `BHN_LINE_W-1:0] evb_new_line,
    input  wire [            TRACKERS-1:0] ent_valid,
    input  wire [            TRACKERS-1:0] ent_in_pipe,
    input  wire [`BHN_LINE_W*TRACKERS-1:0] ent_line,
    input  wire [   TRACKERS*TRACKERS-1:0] older,
    input  wire [            TRACKERS-1:0] offer_pick,
    input  wire                            offer_valid,
    input  wire [        $clog2(SETS)-1:0] offer_set,
    input  wire [         TRACKERS*18-1:0] ent_state,
    input  wire [            TRACKERS-1:0] free_pick,
    input  wire                            two_free,
    input  wire                            gq_empty,
    input  wire                            gq_none,
    input  wire [                     2:0] alloc_selects,
    output reg                             issued_twice,
    output reg                             order_broken,
    output reg                             state_broken,
    output reg                             offer_stale,
    output reg  [            TRACKERS-1:0] in_history,
    output reg  [            TRACKERS-1:0] line_kept,
    output reg  [            TRACKERS-1:0] victim_in_flight,
    output wire                            alloc_broken
);

  localparam SET_W  = $clog2(SETS);
  localparam TRK_W  = $clog2(TRACKERS);
  localparam LINE_W = `BHN_LINE_W;

  // ==========================================================================
  // Lookups in D1 to D3
  // ==========================================================================
  wire                    issue = iss_valid && iss_ready;
  wire [3:1]              issued;
  wire [3:1][  TRK_W-1:0] issued_id;
  wire [3:1][ LINE_W-1:0] issued_line;

  bhn_issue_history #(
      .TRACKERS(TRACKERS)
  ) u_history (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (issue),
      .iss_id     (iss_id),
      .iss_addr   (iss_addr),
      .issued     (issued),
      .issued_id  (issued_id),
      .issued_line(issued_line)
  );

  // ==========================================================================
  // Pipeline behaviour
  // ==========================================================================
  // The pipeline interlock proof shows these on the directory pipeline. A
  // lookup returns its D3 result three cycles after issue. A victim enters the
  // eviction buffer in D3, so its set differs from the sets of the lookups
  // issued now or in D1 or D2, and its line differs from the line in D3.
  wire [SET_W-1:0] victim_set = evb_new_line[3+:SET_W];

  always @(*) begin
    if (!rst_n) begin
      assume (!d3_valid && !evb_new_valid);
    end else begin
      assume (d3_valid == issued[3]);
      if (issued[3]) assume (d3_id == issued_id[3]);
      if (evb_new_valid) begin
        if (issue) assume (victim_set != iss_addr[9+:SET_W]);
        if (issued[1]) assume (victim_set != issued_line[1][3+:SET_W]);
        if (issued[2]) assume (victim_set != issued_line[2][3+:SET_W]);
        if (issued[3]) assume (evb_new_line != issued_line[3]);
      end
    end
  end

  // ==========================================================================
  // Entries in flight
  // ==========================================================================
  integer entry;
  integer stage;
  integer other;

  always @(*) begin
    issued_twice = (issued[1] && issued[2] && (issued_id[1] == issued_id[2])) ||
        (issued[1] && issued[3] && (issued_id[1] == issued_id[3])) ||
        (issued[2] && issued[3] && (issued_id[2] == issued_id[3]));
  end

  always @(*) begin
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      in_history[entry] = 1'b0;
      line_kept[entry]  = 1'b1;
      for (stage = 1; stage <= 3; stage = stage + 1) begin
        if (issued[stage] && (issued_id[stage] == entry)) begin
          in_history[entry] = 1'b1;
          if (ent_line[entry*LINE_W+:LINE_W] != issued_line[stage]) line_kept[entry] = 1'b0;
        end
      end
      victim_in_flight[entry] = evb_new_valid && ent_valid[entry] && ent_in_pipe[entry] &&
          (ent_line[entry*LINE_W+:LINE_W] == evb_new_line);
    end
  end

  // ==========================================================================
  // Issue order and entry state
  // ==========================================================================
  // Live entries are ordered by age, so an offer names one entry, and the set
  // registered with the offer is that entry's set. Each entry is in one state.
  always @(*) begin
    state_broken = 1'b0;
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if ((ent_state[entry*18+:18] == 18'd0) ||
          ((ent_state[entry*18+:18] & (ent_state[entry*18+:18] - 18'd1)) != 18'd0)) begin
        state_broken = 1'b1;
      end
    end
  end

  always @(*) begin
    offer_stale = 1'b0;
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if (offer_valid && offer_pick[entry] &&
          (!ent_valid[entry] || (ent_line[entry*LINE_W+3+:SET_W] != offer_set))) begin
        offer_stale = 1'b1;
      end
    end
  end

  always @(*) begin
    order_broken = 1'b0;
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      for (other = 0; other < TRACKERS; other = other + 1) begin
        if ((entry != other) && ent_valid[entry] && ent_valid[other] &&
            (older[entry*TRACKERS+other] == older[other*TRACKERS+entry])) begin
          order_broken = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Allocation registers
  // ==========================================================================
  // The pick is the lowest free entry, the second-free flag is set while two
  // entries are free, the grant queue's empty flag follows its count, and
  // exactly one allocation source is selected.
  wire [TRACKERS-1:0] free_now = ~ent_valid;

  assign alloc_broken = (free_pick != (free_now & (ent_valid + 1'b1))) ||
      (two_free != ((free_now & (free_now - 1'b1)) != {TRACKERS{1'b0}})) || (gq_empty != gq_none) ||
      ((alloc_selects != 3'b001) && (alloc_selects != 3'b010) && (alloc_selects != 3'b100));

endmodule

// ============================================================================
// Pipeline model bound to the tracker
// ============================================================================
bind bhn_tracker bhn_tracker_pipe_env #(
    .SETS    (SETS),
    .TRACKERS(TRACKERS)
) u_pipe (
    .clk             (clk),
    .rst_n           (rst_n),
    .iss_valid       (iss_valid),
    .iss_ready       (iss_ready),
    .iss_id          (iss_id),
    .iss_addr        (iss_addr),
    .d3_valid        (d3_valid),
    .d3_id           (d3_id),
    .evb_new_valid   (evb_new_valid),
    .evb_new_line    (evb_new_line),
    .ent_valid       (ent_valid),
    .ent_in_pipe     (ent_in_pipe),
    .ent_line        (ent_line),
    .older           (u_issue.u_age.older),
    .offer_pick      (u_issue.offer_pick_reg),
    .offer_valid     (u_issue.offer_valid_reg),
    .offer_set       (u_issue.offer_set_reg),
    .ent_state       ({
      g_entry[3].u_entry.state_reg,
      g_entry[2].u_entry.state_reg,
      g_entry[1].u_entry.state_reg,
      g_entry[0].u_entry.state_reg
    }),
    .free_pick       (u_alloc.free_pick),
    .two_free        (u_alloc.two_free_reg),
    .gq_empty        (u_alloc.u_grant_queue.empty_reg),
    .gq_none         (u_alloc.u_grant_queue.count_reg == 0),
    .alloc_selects   (u_alloc.alloc_selects),
    .issued_twice    (),
    .order_broken    (),
    .state_broken    (),
    .offer_stale     (),
    .in_history      (),
    .line_kept       (),
    .victim_in_flight(),
    .alloc_broken    ()
);
