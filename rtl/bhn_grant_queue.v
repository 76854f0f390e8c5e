// ============================================================================
// bhn_grant_queue.v : FIFO of requesters owed a credit grant
// ============================================================================
module bhn_grant_queue #(
    parameter PLACES  = 4,
    parameter COUNT_W = 8
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    // one more grant owed
    input  wire                                           owe_valid,
    input  wire [((PLACES > 1) ? $clog2(PLACES) : 1)-1:0] owe_place,
    // owe_place of the next cycle
    input  wire [((PLACES > 1) ? $clog2(PLACES) : 1)-1:0] owe_place_next,
    // head served with one grant
    input  wire                                           take,
    output wire                                           head_valid,
    output wire [((PLACES > 1) ? $clog2(PLACES) : 1)-1:0] head_place,
    output wire [                            COUNT_W-1:0] head_count,
    output wire                                           empty,
    output wire [                 $clog2(PLACES + 1)-1:0] count,
    output wire                                           owe_saturated
);

  localparam PLACE_W = (PLACES > 1) ? $clog2(PLACES) : 1;
  localparam CNT_W = $clog2(PLACES + 1);
  localparam integer LAST_INDEX = PLACES - 1;
  localparam [PLACE_W-1:0] LAST = LAST_INDEX[PLACE_W-1:0];
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [COUNT_W-1:0] MAX_OWED = {COUNT_W{1'b1}};

  reg     [COUNT_W-1:0] owed_reg        [0:PLACES-1];
  reg     [ PLACES-1:0] queued_reg;
  reg     [PLACE_W-1:0] place_reg       [0:PLACES-1];
  reg     [PLACE_W-1:0] head_reg;
  reg     [PLACE_W-1:0] tail_reg;
  reg     [  CNT_W-1:0] count_reg;
  reg                   empty_reg;
  reg     [PLACE_W-1:0] head_id_reg;
  reg     [PLACE_W-1:0] head_id_next;
  reg     [ PLACES-1:0] more_owed;
  reg                   owe_queued_reg;
  (* keep *)reg     [PLACE_W-1:0] head_copy_reg;
  (* keep *)reg     [PLACE_W-1:0] owe_copy_reg;

  wire    [PLACE_W-1:0] head_id;
  wire                  head_owe;
  wire                  do_take;
  wire                  push_new;
  wire                  push_again;
  wire                  requeue;
  wire    [PLACE_W-1:0] tail_plus_one;
  wire    [PLACE_W-1:0] tail_plus_two;
  wire    [PLACE_W-1:0] head_plus_one;
  wire    [PLACE_W-1:0] again_slot;
  wire                  take_only;
  wire    [  CNT_W-1:0] count_plus_one;
  wire    [  CNT_W-1:0] count_minus_one;
  wire                  count_up;
  wire                  count_down;

  integer               p;

  // ==========================================================================
  // Head and push decisions
  // ==========================================================================
  // The head's place is kept in its own register, so a take decides the
  // requeue from one flag per place instead of two chained table reads.
  always @(*) begin
    for (p = 0; p < PLACES; p = p + 1) begin
      more_owed[p] = (owed_reg[p] > ONE);
    end
  end

  assign head_id = head_id_reg;
  assign empty = empty_reg;
  assign count = count_reg;
  assign head_valid = !empty;
  assign head_place = head_id;
  assign head_count = owed_reg[head_id];
  assign owe_saturated = owe_valid && (owed_reg[owe_place] == MAX_OWED);

  assign do_take = take && head_valid;
  assign head_owe = owe_valid && (owe_place == head_id);
  assign push_new = owe_valid && !owe_queued_reg;
  assign requeue = more_owed[head_id] || head_owe;
  assign push_again = do_take && requeue;

  assign tail_plus_one = (tail_reg == LAST) ? {PLACE_W{1'b0}} : tail_reg + 1'b1;
  assign tail_plus_two = (tail_plus_one == LAST) ? {PLACE_W{1'b0}} : tail_plus_one + 1'b1;
  assign head_plus_one = (head_reg == LAST) ? {PLACE_W{1'b0}} : head_reg + 1'b1;
  assign again_slot = push_new ? tail_plus_one : tail_reg;

  // The owe and take arrive late in the cycle, so the count steps are formed
  // ahead and only selected by them, in an AND-OR that synthesis does not
  // fold into one adder behind the take. A requeued head leaves the count
  // alone. The empty flag is registered beside the count, because the grant
  // and admission decisions start from it.
  assign take_only = do_take && !requeue;
  assign count_plus_one = count_reg + 1'b1;
  assign count_minus_one = count_reg - 1'b1;
  assign count_up = push_new && !take_only;
  assign count_down = take_only && !push_new;

  // ==========================================================================
  // Owed counts and queue membership
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      for (p = 0; p < PLACES; p = p + 1) begin
        owed_reg[p] <= {COUNT_W{1'b0}};
      end
      queued_reg <= {PLACES{1'b0}};
    end else begin
      for (p = 0; p < PLACES; p = p + 1) begin
        if (do_take && (head_id == p[PLACE_W-1:0])) begin
          if (!head_owe) begin
            owed_reg[p] <= owed_reg[p] - ONE;
          end
          queued_reg[p] <= push_again;
        end else if (owe_valid && (owe_place == p[PLACE_W-1:0])) begin
          if (owed_reg[p] != MAX_OWED) begin
            owed_reg[p] <= owed_reg[p] + ONE;
          end
          queued_reg[p] <= 1'b1;
        end
      end
    end
  end

  // Whether the owing place is queued is looked up a cycle ahead, from the
  // place named next and this cycle's membership changes, so a new owe
  // decides its push without a selection over every place.
  always @(posedge clk) begin
    if (!rst_n) begin
      owe_queued_reg <= 1'b0;
    end else if (do_take && (head_id == owe_place_next)) begin
      owe_queued_reg <= push_again;
    end else if (owe_valid && (owe_place == owe_place_next)) begin
      owe_queued_reg <= 1'b1;
    end else begin
      owe_queued_reg <= queued_reg[owe_place_next];
    end
  end

  // ==========================================================================
  // Queue order
  // ==========================================================================
  // A requester that joins in the cycle the head is served and put back is
  // placed first, so the served head goes last.
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PLACE_W{1'b0}};
      tail_reg  <= {PLACE_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      empty_reg <= 1'b1;
    end else begin
      if (do_take) begin
        head_reg <= head_plus_one;
      end
      case ({
        push_new, push_again
      })
        2'b11: tail_reg <= tail_plus_two;
        2'b10, 2'b01: tail_reg <= tail_plus_one;
        default: tail_reg <= tail_reg;
      endcase
      count_reg <= ({CNT_W{count_up}} & count_plus_one) |
          ({CNT_W{count_down}} & count_minus_one) |
          ({CNT_W{!count_up && !count_down}} & count_reg);
      empty_reg <= (count_up && (count_plus_one == {CNT_W{1'b0}})) ||
          (count_down && (count_minus_one == {CNT_W{1'b0}})) ||
          (!count_up && !count_down && empty_reg);
    end
  end

  // Every take writes the head's place into the slot it would be put back
  // in, requeued or not, so the late requeue decision drives no slot. That
  // slot is free or is the head's own, and a free slot is never read. The
  // new place is written last, because with one place both writes name the
  // same slot. The data come from copies of the head and owe registers to
  // keep them off the decision logic's loads.
  always @(posedge clk) begin
    if (do_take) begin
      place_reg[again_slot] <= head_copy_reg;
    end
    if (push_new) begin
      place_reg[tail_reg] <= owe_copy_reg;
    end
  end

  // ==========================================================================
  // Place at the head
  // ==========================================================================
  // The pushes of this cycle may write the next head, so they are checked
  // before the queue slot. With one place queued, an owe names a new place
  // or the head itself, and either becomes the next head, so the long
  // membership lookup is skipped. An emptied queue keeps the old place.
  always @(*) begin
    head_id_next = head_id_reg;
    if (do_take) begin
      if (tail_reg != head_plus_one) begin
        head_id_next = place_reg[head_plus_one];
      end else if (owe_valid) begin
        head_id_next = owe_place;
      end
    end else if (empty && owe_valid) begin
      head_id_next = owe_place;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_id_reg   <= {PLACE_W{1'b0}};
      head_copy_reg <= {PLACE_W{1'b0}};
    end else begin
      head_id_reg   <= head_id_next;
      head_copy_reg <= head_id_next;
    end
  end

  // The owing place is registered from the place named a cycle ahead, as
  // the owe_place input is.
  always @(posedge clk) begin
    owe_copy_reg <= owe_place_next;
  end

endmodule
