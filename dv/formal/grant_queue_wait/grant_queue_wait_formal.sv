// ============================================================================
// grant_queue_wait_formal.sv : takes ahead of an owed place, as a counter
// ============================================================================
module grant_queue_wait_formal #(
    parameter PLACES  = 4,
    parameter COUNT_W = 8
) (
    input wire                                           clk,
    input wire                                           rst_n,
    input wire                                           owe_valid,
    input wire [((PLACES > 1) ? $clog2(PLACES) : 1)-1:0] owe_place_next,
    input wire                                           take,
    input wire [((PLACES > 1) ? $clog2(PLACES) : 1)-1:0] watched_next
);

  localparam PLACE_W = (PLACES > 1) ? $clog2(PLACES) : 1;
  localparam WAIT_W  = $clog2(PLACES + 1);

  // Bound from Bayburt-HN Microarchitecture, section 4.1
  localparam integer TAKE_BOUND = PLACES - 1;

  reg  [PLACE_W-1:0] owe_place;
  wire               head_valid;
  wire [PLACE_W-1:0] head_place;
  wire               owe_saturated;

  bhn_grant_queue #(
      .PLACES (PLACES),
      .COUNT_W(COUNT_W)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .owe_valid     (owe_valid),
      .owe_place     (owe_place),
      .owe_place_next(owe_place_next),
      .take          (take),
      .head_valid    (head_valid),
      .head_place    (head_place),
      .head_count    (),
      .empty         (),
      .count         (),
      .owe_saturated (owe_saturated)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Reset comes first, and no count is driven past its limit, which the
  // tracker checker asserts.
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // The owing place is registered from the place named a cycle ahead,
  // without reset, as the tracker's allocation drives it.
  always @(posedge clk) begin
    owe_place <= owe_place_next;
  end

  always @(*) begin
    if (!started) assume (!rst_n);
    assume (!owe_saturated);
  end

  // ==========================================================================
  // Takes of other places while one place is owed
  // ==========================================================================
  // The watched place is taken from an input in the first cycle and then
  // held.
  reg [PLACE_W-1:0] watched;

  always @(posedge clk) begin
    if (!started) watched <= watched_next;
  end

  wire              do_take    = take && head_valid;
  wire              served     = do_take && (head_place == watched);
  wire              owe_new    = owe_valid && (owe_place == watched);
  reg  [ COUNT_W:0] owed;
  reg  [WAIT_W-1:0] wait_takes;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed       <= {(COUNT_W + 1) {1'b0}};
      wait_takes <= {WAIT_W{1'b0}};
    end else begin
      owed <= owed + owe_new - served;
      if (served || (owed == {(COUNT_W + 1) {1'b0}})) begin
        wait_takes <= {WAIT_W{1'b0}};
      end else if (do_take) begin
        wait_takes <= wait_takes + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Queue shape, which the induction needs
  // ==========================================================================
  // The queued places sit once each in the slots from the head, the queued
  // flag of a place is set exactly while it is owed, and the head's place
  // is kept beside the slot. The place count is a power of two, so the slot
  // pointers wrap by truncation.
  reg               shape_bad;
  reg               watched_queued;
  reg [ WAIT_W-1:0] watched_pos;
  reg [ PLACES-1:0] in_slots;
  reg [PLACE_W-1:0] slot;

  integer           k;

  always @(*) begin
    shape_bad      = 1'b0;
    in_slots       = {PLACES{1'b0}};
    watched_queued = 1'b0;
    watched_pos    = {WAIT_W{1'b0}};
    if (u_queue.count_reg > PLACES) shape_bad = 1'b1;
    if (u_queue.empty_reg != (u_queue.count_reg == 0)) shape_bad = 1'b1;
    if (u_queue.head_reg + u_queue.count_reg[PLACE_W-1:0] != u_queue.tail_reg) shape_bad = 1'b1;
    for (k = 0; k < PLACES; k = k + 1) begin
      slot = u_queue.head_reg + k[PLACE_W-1:0];
      if (k < u_queue.count_reg) begin
        if (in_slots[u_queue.place_reg[slot]]) shape_bad = 1'b1;
        in_slots[u_queue.place_reg[slot]] = 1'b1;
        if (u_queue.place_reg[slot] == watched) begin
          watched_queued = 1'b1;
          watched_pos    = k[WAIT_W-1:0];
        end
      end
      if (u_queue.queued_reg[k] != (u_queue.owed_reg[k] != {COUNT_W{1'b0}})) shape_bad = 1'b1;
    end
    if (in_slots != u_queue.queued_reg) shape_bad = 1'b1;
    if ((u_queue.count_reg != 0) && (u_queue.head_id_reg != u_queue.place_reg[u_queue.head_reg])) begin
      shape_bad = 1'b1;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      assert (wait_takes <= TAKE_BOUND);
      assert (!served || (owed != {(COUNT_W + 1) {1'b0}}) || owe_new);
      // helper invariants
      assert (!shape_bad);
      assert (u_queue.owe_queued_reg == u_queue.queued_reg[owe_place]);
      assert (owed == {1'b0, u_queue.owed_reg[watched]});
      assert (!watched_queued || (wait_takes + watched_pos <= TAKE_BOUND));
      assert (watched_queued || (wait_takes == {WAIT_W{1'b0}}));
    end
  end

endmodule
