// ============================================================================
// bhn_tracker_issue.v : oldest-first issue offer to the directory pipeline
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_issue #(
    parameter NUM_CORES = 64,
    parameter SETS      = 2048,
    parameter TRACKERS  = 64,
    parameter DIR_BANKS = 8
) (
    input  wire                                                          clk,
    input  wire                                                          rst_n,
    // entries
    // lowest free entry, the only one that can be allocated this cycle
    input  wire [                                          TRACKERS-1:0] free_pick,
    input  wire [                                          TRACKERS-1:0] ent_valid,
    input  wire [         ((DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1)-1:0] alloc_bank,
    input  wire [                                          TRACKERS-1:0] ent_req_iss,
    input  wire [                                          TRACKERS-1:0] ent_iss_park,
    input  wire [                                `BHN_RC_W*TRACKERS-1:0] ent_class,
    input  wire [TRACKERS*((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ent_src,
    input  wire [                              `BHN_ADDR_W*TRACKERS-1:0] ent_addr,
    output wire [                                          TRACKERS-1:0] iss_grant_vec,
    // bank of the set in D1
    input  wire                                                          d1_set_valid,
    input  wire [         ((DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1)-1:0] d1_bank,
    // offer
    output wire                                                          iss_valid,
    input  wire                                                          iss_ready,
    output wire [           ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] iss_id,
    output wire [                                         `BHN_RC_W-1:0] iss_class,
    output wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] iss_src,
    output wire [                                       `BHN_ADDR_W-1:0] iss_addr
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam BANK_W = (DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1;

  wire    [TRACKERS-1:0] stay_candidates;
  wire    [TRACKERS-1:0] stay_pick;
  wire    [TRACKERS-1:0] move_candidates;
  wire    [TRACKERS-1:0] move_pick;
  reg     [  BANK_W-1:0] next_bank;
  reg     [TRACKERS-1:0] bank_busy_next;
  reg     [TRACKERS-1:0] bank_busy_reg;
  reg     [   SET_W-1:0] stay_set_mux;
  reg     [   SET_W-1:0] move_set_mux;

  reg                    offer_valid_reg;
  reg     [TRACKERS-1:0] offer_pick_reg;
  reg     [   SET_W-1:0] offer_set_reg;
  wire                   offer_taken;

  integer                i;

  // ==========================================================================
  // Candidates
  // ==========================================================================
  // The offer is registered, so it is chosen a cycle ahead. Entries whose
  // bank D3 writes next cycle are masked, so a younger entry is offered in
  // their place. A set in D1 to D3 is left to the pipeline, which refuses the
  // offer, and the refused entry is chosen again.
  // A choice is made both for an offer that stays and for one that is taken,
  // because the pipeline's ready arrives too late to pass the age matrix.
  assign offer_taken     = offer_valid_reg && iss_ready;
  assign stay_candidates = ent_req_iss & ~bank_busy_reg;
  assign move_candidates = stay_candidates & ~offer_pick_reg;

  // Busy banks
  // The set now in D1 is in D2 next cycle, so its bank is compared a cycle
  // early and the wide fan-out of the D2 set stays off the choice. An idle
  // entry may be allocated the new request, whose bank is compared once.
  wire alloc_bank_busy = d1_set_valid && ((DIR_BANKS == 1) || (alloc_bank == d1_bank));

  always @(*) begin
    for (i = 0; i < TRACKERS; i = i + 1) begin
      next_bank = ent_addr[i*`BHN_ADDR_W+9+:BANK_W];
      bank_busy_next[i] = ent_valid[i] ?
          (d1_set_valid && ((DIR_BANKS == 1) || (next_bank == d1_bank))) : alloc_bank_busy;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_busy_reg <= {TRACKERS{1'b0}};
    end else begin
      bank_busy_reg <= bank_busy_next;
    end
  end

  // Age order
  // One allocation order serves both choices. The entry that may be
  // allocated is made the youngest whether or not it is, which leaves the
  // order of the busy entries alone and keeps the allocation decision off
  // the matrix.
  bhn_age_matrix #(
      .N    (TRACKERS),
      .PORTS(2)
  ) u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .alloc(free_pick),
      .req  ({move_candidates, stay_candidates}),
      .grant({move_pick, stay_pick})
  );

  // ==========================================================================
  // Offer register
  // ==========================================================================
  // Only the choice, its set and its valid flag are registered. The set
  // feeds the pipeline's bank and row decode, and the other fields are read
  // from the chosen entry, whose request fields do not change while it waits.
  // Set of each choice
  always @(*) begin
    stay_set_mux = {SET_W{1'b0}};
    move_set_mux = {SET_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (stay_pick[i]) begin
        stay_set_mux = stay_set_mux | ent_addr[i*`BHN_ADDR_W+9+:SET_W];
      end
      if (move_pick[i]) begin
        move_set_mux = move_set_mux | ent_addr[i*`BHN_ADDR_W+9+:SET_W];
      end
    end
  end

  // A chosen entry that parks in this cycle is not offered, so no entry state
  // is read behind the valid register.
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      offer_pick_reg  <= {TRACKERS{1'b0}};
    end else if (offer_taken) begin
      offer_valid_reg <= |(move_pick & ~ent_iss_park);
      offer_pick_reg  <= move_pick;
    end else begin
      offer_valid_reg <= |(stay_pick & ~ent_iss_park);
      offer_pick_reg  <= stay_pick;
    end
  end

  always @(posedge clk) begin
    offer_set_reg <= offer_taken ? move_set_mux : stay_set_mux;
  end

  // ==========================================================================
  // Offered entry fields
  // ==========================================================================
  reg [      TRK_W-1:0] iss_id_mux;
  reg [  `BHN_RC_W-1:0] iss_class_mux;
  reg [     CORE_W-1:0] iss_src_mux;
  reg [`BHN_ADDR_W-1:0] iss_addr_mux;

  always @(*) begin
    iss_id_mux    = {TRK_W{1'b0}};
    iss_class_mux = {`BHN_RC_W{1'b0}};
    iss_src_mux   = {CORE_W{1'b0}};
    iss_addr_mux  = {`BHN_ADDR_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (offer_pick_reg[i]) begin
        iss_id_mux    = iss_id_mux | i[TRK_W-1:0];
        iss_class_mux = iss_class_mux | ent_class[i*`BHN_RC_W+:`BHN_RC_W];
        iss_src_mux   = iss_src_mux | ent_src[i*CORE_W+:CORE_W];
        iss_addr_mux  = iss_addr_mux | ent_addr[i*`BHN_ADDR_W+:`BHN_ADDR_W];
      end
    end
  end

  assign iss_valid = offer_valid_reg;
  assign iss_id = iss_id_mux;
  assign iss_class = iss_class_mux;
  assign iss_src = iss_src_mux;
  assign iss_addr = {iss_addr_mux[`BHN_ADDR_W-1:9+SET_W], offer_set_reg, iss_addr_mux[8:0]};
  assign iss_grant_vec = offer_pick_reg & {TRACKERS{iss_valid && iss_ready}};

endmodule
