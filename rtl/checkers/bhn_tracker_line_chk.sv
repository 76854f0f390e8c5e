// ============================================================================
// bhn_tracker_line_chk.sv : line holder chains and grant queue invariants
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_line_chk #(
    parameter SETS = 2048,
    parameter TRACKERS = 64,
    parameter ACK_ENTRIES = 16,
    parameter EVB_ENTRIES = 8,
    parameter TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    parameter ACK_W = (ACK_ENTRIES > 1) ? $clog2(ACK_ENTRIES) : 1,
    parameter EVB_W = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1,
    // Wait identifier as wide as its widest kind
    parameter WAIT_W = (TRK_W > ACK_W) ? ((TRK_W > EVB_W) ? TRK_W : EVB_W) :
        ((ACK_W > EVB_W) ? ACK_W : EVB_W)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    // Pipeline
    input logic                                       iss_valid,
    input logic                                       iss_ready,
    input logic [                          TRK_W-1:0] iss_id,
    input logic [                    `BHN_LINE_W-1:0] iss_line,
    input logic                                       d3_valid,
    input logic                                       d3_replay,
    input logic                                       d3_need_ack,
    input logic                                       d3_lock,
    // Eviction buffer
    input logic [                    EVB_ENTRIES-1:0] evb_valid,
    input logic [        `BHN_LINE_W*EVB_ENTRIES-1:0] evb_line,
    input logic                                       evb_new_valid,
    input logic [                          EVB_W-1:0] evb_new_id,
    input logic [                    `BHN_LINE_W-1:0] evb_new_line,
    input logic                                       evb_end_valid,
    input logic [                          EVB_W-1:0] evb_end_id,
    // Entries
    input logic [                       TRACKERS-1:0] ent_valid,
    input logic [                       TRACKERS-1:0] ent_parked,
    input logic [                       TRACKERS-1:0] ent_in_pipe,
    input logic [                       TRACKERS-1:0] ent_past_d3,
    input logic [                       TRACKERS-1:0] ent_req_iss,
    input logic [                       TRACKERS-1:0] ent_tail,
    input logic [           `BHN_LINE_W*TRACKERS-1:0] ent_line,
    input logic [                     2*TRACKERS-1:0] ent_wait_kind,
    input logic [                WAIT_W*TRACKERS-1:0] ent_wait_id,
    input logic [                       TRACKERS-1:0] ent_to_ack,
    input logic [                       TRACKERS-1:0] ent_evb_hold_valid,
    input logic [                 TRACKERS*EVB_W-1:0] ent_evb_hold_id,
    input logic [                       TRACKERS-1:0] lock_valid,
    // Ack table and retirement notice
    input logic [                    ACK_ENTRIES-1:0] ack_valid,
    input logic [        `BHN_LINE_W*ACK_ENTRIES-1:0] ack_line,
    input logic                                       ret_done_valid,
    input logic [                          TRK_W-1:0] ret_done_id,
    input logic                                       ret_done_ack,
    input logic [                          ACK_W-1:0] ret_done_ack_id,
    input logic                                       ret_done_evb,
    input logic [                          EVB_W-1:0] ret_done_evb_id,
    // Issue
    input logic [              TRACKERS*TRACKERS-1:0] older,
    input logic [                       TRACKERS-1:0] offer_pick,
    input logic                                       offer_valid,
    input logic [((SETS > 1) ? $clog2(SETS) : 1)-1:0] offer_set
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam int LINE_W = `BHN_LINE_W;

  localparam logic [1:0] WAIT_TRK = 2'd0;
  localparam logic [1:0] WAIT_ACK = 2'd1;
  localparam logic [1:0] WAIT_EVB = 2'd2;

  // ==========================================================================
  // Field views
  // ==========================================================================
  logic [  LINE_W-1:0] trk_line    [   TRACKERS];
  logic [  LINE_W-1:0] a_line      [ACK_ENTRIES];
  logic [  LINE_W-1:0] e_line      [EVB_ENTRIES];
  logic [   TRK_W-1:0] pred        [   TRACKERS];
  logic [   ACK_W-1:0] pred_ack    [   TRACKERS];
  logic [   EVB_W-1:0] pred_evb    [   TRACKERS];
  logic [   EVB_W-1:0] hold_id     [   TRACKERS];
  logic [TRACKERS-1:0] active;
  logic [TRACKERS-1:0] wait_trk;
  logic [TRACKERS-1:0] wait_ack;
  logic [TRACKERS-1:0] wait_evb;
  logic [TRACKERS-1:0] wait_head;
  logic [  LINE_W-1:0] notice_line;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      trk_line[i] = ent_line[i*LINE_W+:LINE_W];
      pred[i]     = ent_wait_id[i*WAIT_W+:TRK_W];
      pred_ack[i] = ent_wait_id[i*WAIT_W+:ACK_W];
      pred_evb[i] = ent_wait_id[i*WAIT_W+:EVB_W];
      hold_id[i]  = ent_evb_hold_id[i*EVB_W+:EVB_W];
      active[i]   = ent_valid[i] && !ent_parked[i];
      wait_trk[i] = ent_parked[i] && (ent_wait_kind[i*2+:2] == WAIT_TRK);
      wait_ack[i] = ent_parked[i] && (ent_wait_kind[i*2+:2] == WAIT_ACK);
      wait_evb[i] = ent_parked[i] && (ent_wait_kind[i*2+:2] == WAIT_EVB);
    end
    for (int i = 0; i < TRACKERS; i++) begin
      wait_head[i] = wait_ack[i] || wait_evb[i] || (wait_trk[i] && !ent_valid[pred[i]]);
    end
    for (int a = 0; a < ACK_ENTRIES; a++) a_line[a] = ack_line[a*LINE_W+:LINE_W];
    for (int v = 0; v < EVB_ENTRIES; v++) e_line[v] = evb_line[v*LINE_W+:LINE_W];
    notice_line = trk_line[ret_done_id];
  end

  // ==========================================================================
  // Holders that meet on one line
  // ==========================================================================
  // An active entry meets an eviction entry of its line only past D3, and
  // then it holds that entry as its shadow.
  logic active_evb;
  logic ack_evb;
  logic evb_pair;

  always_comb begin
    active_evb = 1'b0;
    ack_evb    = 1'b0;
    evb_pair   = 1'b0;
    for (int v = 0; v < EVB_ENTRIES; v++) begin
      for (int i = 0; i < TRACKERS; i++) begin
        if (active[i] && evb_valid[v] && (e_line[v] == trk_line[i]) &&
            !(ent_past_d3[i] && ent_evb_hold_valid[i] && (hold_id[i] == v[EVB_W-1:0]))) begin
          active_evb = 1'b1;
        end
      end
      for (int a = 0; a < ACK_ENTRIES; a++) begin
        if (ack_valid[a] && evb_valid[v] && (a_line[a] == e_line[v])) ack_evb = 1'b1;
      end
      for (int w = v + 1; w < EVB_ENTRIES; w++) begin
        if (evb_valid[v] && evb_valid[w] && (e_line[v] == e_line[w])) evb_pair = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Tails
  // ==========================================================================
  // Every line with busy trackers has exactly one tail, its youngest entry,
  // which nothing waits on.
  logic tail_pair;
  logic tail_missing;
  logic tail_waited;
  logic tail_not_youngest;

  always_comb begin
    tail_pair         = 1'b0;
    tail_missing      = 1'b0;
    tail_waited       = 1'b0;
    tail_not_youngest = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      logic found;
      found = 1'b0;
      for (int j = 0; j < TRACKERS; j++) begin
        if (ent_tail[j] && (trk_line[j] == trk_line[i])) found = 1'b1;
        if ((j != i) && ent_tail[i] && ent_tail[j] && (trk_line[i] == trk_line[j])) begin
          tail_pair = 1'b1;
        end
        if (ent_tail[j] && wait_trk[i] && (pred[i] == j[TRK_W-1:0])) tail_waited = 1'b1;
        if ((j != i) && ent_tail[i] && ent_valid[j] && (trk_line[j] == trk_line[i]) &&
            !older[j*TRACKERS+i]) begin
          tail_not_youngest = 1'b1;
        end
      end
      if (ent_valid[i] && !found) tail_missing = 1'b1;
    end
  end

  // ==========================================================================
  // Waiters
  // ==========================================================================
  // Each holder has at most one waiter. A tracker waits on the next older
  // tracker of its line, and only the oldest busy tracker of a line is
  // active or waits on an ack-table entry, an eviction entry or a tracker
  // that retired in the last cycle.
  logic wait_kind_bad;
  logic trk_pred_bad;
  logic waiter_pair;
  logic pred_not_older;
  logic pred_not_next;
  logic active_not_oldest;
  logic head_not_oldest;

  always_comb begin
    wait_kind_bad     = 1'b0;
    trk_pred_bad      = 1'b0;
    waiter_pair       = 1'b0;
    pred_not_older    = 1'b0;
    pred_not_next     = 1'b0;
    active_not_oldest = 1'b0;
    head_not_oldest   = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (ent_parked[i] && (ent_wait_kind[i*2+:2] == 2'd3)) wait_kind_bad = 1'b1;
      if (wait_trk[i] && ((pred[i] == i[TRK_W-1:0]) || (trk_line[pred[i]] != trk_line[i]) ||
                          !(ent_valid[pred[i]] || (ret_done_valid && (ret_done_id == pred[i]))))) begin
        trk_pred_bad = 1'b1;
      end
      if (wait_trk[i] && ent_valid[pred[i]] && !older[pred[i]*TRACKERS+i]) pred_not_older = 1'b1;
      for (int j = 0; j < TRACKERS; j++) begin
        if ((j != i) && ((wait_trk[i] && wait_trk[j] && (pred[i] == pred[j])) ||
                         (wait_ack[i] && wait_ack[j] && (pred_ack[i] == pred_ack[j])) ||
                         (wait_evb[i] && wait_evb[j] && (pred_evb[i] == pred_evb[j])))) begin
          waiter_pair = 1'b1;
        end
        if ((j != i) && ent_valid[j] && (trk_line[j] == trk_line[i])) begin
          if (active[i] && !older[i*TRACKERS+j]) active_not_oldest = 1'b1;
          if (wait_head[i] && !older[i*TRACKERS+j]) head_not_oldest = 1'b1;
          if (wait_trk[i] && ent_valid[pred[i]] && (j[TRK_W-1:0] != pred[i]) &&
              older[pred[i]*TRACKERS+j] && older[j*TRACKERS+i]) begin
            pred_not_next = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Head waiters
  // ==========================================================================
  // A tracker that waits on an ack-table or eviction entry sees no other
  // holder of its line.
  logic ack_wait_bad;
  logic evb_wait_bad;

  always_comb begin
    ack_wait_bad = 1'b0;
    evb_wait_bad = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      for (int a = 0; a < ACK_ENTRIES; a++) begin
        if (ack_valid[a] && (a_line[a] == trk_line[i])) begin
          if (wait_ack[i] && (pred_ack[i] != a[ACK_W-1:0])) ack_wait_bad = 1'b1;
          if (wait_evb[i]) evb_wait_bad = 1'b1;
        end
        if (wait_ack[i] && (pred_ack[i] == a[ACK_W-1:0]) && ack_valid[a] &&
            (a_line[a] != trk_line[i])) begin
          ack_wait_bad = 1'b1;
        end
      end
      for (int v = 0; v < EVB_ENTRIES; v++) begin
        if (evb_valid[v] && (e_line[v] == trk_line[i])) begin
          if (wait_ack[i]) ack_wait_bad = 1'b1;
          if (wait_evb[i] && (pred_evb[i] != v[EVB_W-1:0])) evb_wait_bad = 1'b1;
        end
      end
      if (wait_evb[i] && !((evb_valid[pred_evb[i]] && (e_line[pred_evb[i]] == trk_line[i])) ||
                           (evb_end_valid && (evb_end_id == pred_evb[i])))) begin
        evb_wait_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Retirement notice
  // ==========================================================================
  // In the cycle after a retirement, the retired line has no active
  // tracker, and its ack-table and eviction entries are those of the notice.
  logic notice_bad;

  always_comb begin
    notice_bad = 1'b0;
    if (ret_done_valid) begin
      if (ent_valid[ret_done_id]) notice_bad = 1'b1;
      if (ret_done_ack && !(ack_valid[ret_done_ack_id] && (a_line[ret_done_ack_id] == notice_line))) begin
        notice_bad = 1'b1;
      end
      if (ret_done_evb &&
          !((evb_valid[ret_done_evb_id] && (e_line[ret_done_evb_id] == notice_line)) ||
            (evb_end_valid && (evb_end_id == ret_done_evb_id)))) begin
        notice_bad = 1'b1;
      end
      for (int i = 0; i < TRACKERS; i++) begin
        if (active[i] && (trk_line[i] == notice_line)) notice_bad = 1'b1;
      end
      for (int a = 0; a < ACK_ENTRIES; a++) begin
        if (ack_valid[a] && (a_line[a] == notice_line) &&
            !(ret_done_ack && (ret_done_ack_id == a[ACK_W-1:0]))) begin
          notice_bad = 1'b1;
        end
      end
      for (int v = 0; v < EVB_ENTRIES; v++) begin
        if (evb_valid[v] && (e_line[v] == notice_line) &&
            !(ret_done_evb && (ret_done_evb_id == v[EVB_W-1:0]))) begin
          notice_bad = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Shadows and ack-table needs
  // ==========================================================================
  // An entry that retires as its line is inserted keeps its shadow flag for
  // one idle cycle, which nothing reads.
  logic hold_bad;
  logic to_ack_bad;

  always_comb begin
    hold_bad   = 1'b0;
    to_ack_bad = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (ent_evb_hold_valid[i] && ent_valid[i]) begin
        if (!ent_past_d3[i] || lock_valid[i]) hold_bad = 1'b1;
        if (!((evb_valid[hold_id[i]] && (e_line[hold_id[i]] == trk_line[i])) ||
              (evb_new_valid && (evb_new_id == hold_id[i]) && (evb_new_line == trk_line[i])))) begin
          hold_bad = 1'b1;
        end
      end
      if (ent_to_ack[i] && !(ent_valid[i] && ent_past_d3[i] && lock_valid[i])) to_ack_bad = 1'b1;
    end
  end

  // ==========================================================================
  // Age order and issue
  // ==========================================================================
  logic age_order_bad;
  logic age_chain_bad;
  logic offer_bad;

  always_comb begin
    age_order_bad = 1'b0;
    age_chain_bad = 1'b0;
    offer_bad     = offer_valid && (offer_pick == '0);
    for (int i = 0; i < TRACKERS; i++) begin
      if (offer_valid && offer_pick[i] &&
          (!ent_req_iss[i] || (trk_line[i][3+:SET_W] != offer_set))) begin
        offer_bad = 1'b1;
      end
      for (int j = 0; j < TRACKERS; j++) begin
        if ((i != j) && ent_valid[i] && ent_valid[j] &&
            (older[i*TRACKERS+j] == older[j*TRACKERS+i])) begin
          age_order_bad = 1'b1;
        end
        for (int k = 0; k < TRACKERS; k++) begin
          if (ent_valid[i] && ent_valid[j] && ent_valid[k] && (i != k) &&
              older[i*TRACKERS+j] && older[j*TRACKERS+k] && !older[i*TRACKERS+k]) begin
            age_chain_bad = 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Lookups in flight
  // ==========================================================================
  // A tracker result returns three cycles after issue, so the entries in
  // the pipeline are exactly those issued in the last three cycles.
  logic [         3:1] issued;
  logic [   TRK_W-1:0] issued_id   [1:3];
  logic [  LINE_W-1:0] issued_line [1:3];
  logic [TRACKERS-1:0] in_history;
  logic                history_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      issued <= {issued[2:1], iss_valid && iss_ready};
    end
    issued_id[1]   <= iss_id;
    issued_id[2]   <= issued_id[1];
    issued_id[3]   <= issued_id[2];
    issued_line[1] <= iss_line;
    issued_line[2] <= issued_line[1];
    issued_line[3] <= issued_line[2];
  end

  always_comb begin
    in_history  = '0;
    history_bad = 1'b0;
    for (int stage = 1; stage <= 3; stage++) begin
      if (issued[stage]) begin
        if (in_history[issued_id[stage]]) history_bad = 1'b1;
        in_history[issued_id[stage]] = 1'b1;
        if (trk_line[issued_id[stage]] != issued_line[stage]) history_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pipeline rules the proof assumes
  // ==========================================================================
  // A victim is never a locked line, a line already in the eviction buffer
  // or the line of a lookup in flight, and insertion needs a free entry.
  logic victim_bad;

  always_comb begin
    victim_bad = 1'b0;
    if (evb_new_valid) begin
      if (&evb_valid) victim_bad = 1'b1;
      for (int i = 0; i < TRACKERS; i++) begin
        if ((lock_valid[i] || ent_in_pipe[i]) && (trk_line[i] == evb_new_line)) victim_bad = 1'b1;
      end
      for (int a = 0; a < ACK_ENTRIES; a++) begin
        if (ack_valid[a] && (a_line[a] == evb_new_line)) victim_bad = 1'b1;
      end
      for (int v = 0; v < EVB_ENTRIES; v++) begin
        if (evb_valid[v] && (e_line[v] == evb_new_line)) victim_bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_active_meets_eviction :
  assert property (!active_evb)
  else $error("active entry meets an eviction entry of its line that is not its shadow");

  a_ack_meets_eviction :
  assert property (!ack_evb)
  else $error("ack-table entry and eviction entry hold one line");

  a_eviction_lines_differ :
  assert property (!evb_pair)
  else $error("two eviction entries hold one line");

  a_tail_busy :
  assert property ((ent_tail & ~ent_valid) == '0)
  else $error("idle entry marked as tail");

  a_tail_one_per_line :
  assert property (!tail_pair)
  else $error("two tails on one line");

  a_tail_present :
  assert property (!tail_missing)
  else $error("busy entry whose line has no tail");

  a_tail_not_waited :
  assert property (!tail_waited)
  else $error("entry waits on a tail");

  a_tail_youngest :
  assert property (!tail_not_youngest)
  else $error("tail is not the youngest entry of its line");

  a_wait_kind_known :
  assert property (!wait_kind_bad)
  else $error("parked entry with an unknown wait kind");

  a_wait_tracker_line :
  assert property (!trk_pred_bad)
  else $error("entry waits on a tracker of another line, itself, or an idle tracker");

  a_one_waiter :
  assert property (!waiter_pair)
  else $error("two entries wait on one holder");

  a_wait_older :
  assert property (!pred_not_older)
  else $error("entry waits on a younger tracker");

  a_wait_next_older :
  assert property (!pred_not_next)
  else $error("entry waits past a tracker of its line between it and its predecessor");

  a_active_oldest :
  assert property (!active_not_oldest)
  else $error("active entry is not the oldest of its line");

  a_head_oldest :
  assert property (!head_not_oldest)
  else $error("entry waiting on a non-tracker holder is not the oldest of its line");

  a_wait_ack_alone :
  assert property (!ack_wait_bad)
  else $error("entry waiting on an ack-table entry sees another holder of its line");

  a_wait_eviction_alone :
  assert property (!evb_wait_bad)
  else $error("entry waiting on an eviction entry sees another holder of its line");

  a_notice_holders :
  assert property (!notice_bad)
  else $error("retirement notice disagrees with the holders of the retired line");

  a_shadow_unlocked :
  assert property (!hold_bad)
  else $error("eviction shadow on a locked entry, before D3, or of another line");

  a_ack_need_locked :
  assert property (!to_ack_bad)
  else $error("entry that takes an ack-table entry holds no lock");

  a_age_total :
  assert property (!age_order_bad)
  else $error("two busy entries are not ordered by age");

  a_age_transitive :
  assert property (!age_chain_bad)
  else $error("age order of busy entries is not transitive");

  a_eviction_end_free :
  assert property (!(evb_end_valid && evb_valid[evb_end_id]))
  else $error("eviction entry still busy in its end cycle");

  a_offer_ready :
  assert property (!offer_bad)
  else $error("offer names no entry, or an entry that is not ready or of another set");

  a_offer_one :
  assert property ($onehot0(offer_pick))
  else $error("offer names more than one entry");

  a_pipe_is_issued :
  assert property ((ent_in_pipe == in_history) && !history_bad)
  else
    $error(
        "entries in the pipeline differ from the lookups of the last three cycles, or one is in twice"
    );

  a_victim_allowed :
  assert property (!victim_bad)
  else
    $error("victim is a locked line, a line in flight or in the eviction buffer, or finds no room");

  a_need_ack_locks :
  assert property (d3_valid && !d3_replay && d3_need_ack |-> d3_lock)
  else $error("lookup asks for an ack-table entry without locking its way");

endmodule

// The invariants rest on the rules of the directory pipeline and the
// eviction buffer, so the checker is bound where the real ones drive the
// tracker, and not in the tracker's own testbenches.
bind bhn_top bhn_tracker_line_chk #(
    .SETS       (SETS),
    .TRACKERS   (TRACKERS),
    .ACK_ENTRIES(ACK_ENTRIES),
    .EVB_ENTRIES(EVB_ENTRIES)
) u_tracker_line_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .iss_valid         (u_tracker.iss_valid),
    .iss_ready         (u_tracker.iss_ready),
    .iss_id            (u_tracker.iss_id),
    .d3_valid          (u_tracker.d3_valid),
    .d3_replay         (u_tracker.d3_replay),
    .d3_need_ack       (u_tracker.d3_need_ack),
    .d3_lock           (u_tracker.d3_lock),
    .evb_valid         (u_tracker.evb_valid),
    .evb_line          (u_tracker.evb_line),
    .evb_new_valid     (u_tracker.evb_new_valid),
    .evb_new_id        (u_tracker.evb_new_id),
    .evb_new_line      (u_tracker.evb_new_line),
    .evb_end_valid     (u_tracker.evb_end_valid),
    .evb_end_id        (u_tracker.evb_end_id),
    .ent_valid         (u_tracker.ent_valid),
    .ent_parked        (u_tracker.ent_parked),
    .ent_in_pipe       (u_tracker.ent_in_pipe),
    .ent_past_d3       (u_tracker.ent_past_d3),
    .ent_req_iss       (u_tracker.ent_req_iss),
    .ent_tail          (u_tracker.ent_tail),
    .ent_line          (u_tracker.ent_line),
    .ent_wait_kind     (u_tracker.ent_wait_kind),
    .ent_wait_id       (u_tracker.ent_wait_id),
    .ent_to_ack        (u_tracker.ent_to_ack),
    .ent_evb_hold_valid(u_tracker.ent_evb_hold_valid),
    .ent_evb_hold_id   (u_tracker.ent_evb_hold_id),
    .lock_valid        (u_tracker.lock_valid),
    .ack_valid         (u_tracker.ack_valid),
    .ack_line          (u_tracker.ack_line),
    .ret_done_valid    (u_tracker.ret_done_valid),
    .ret_done_id       (u_tracker.ret_done_id),
    .ret_done_ack      (u_tracker.ret_done_ack),
    .ret_done_ack_id   (u_tracker.ret_done_ack_id),
    .ret_done_evb      (u_tracker.ret_done_evb),
    .ret_done_evb_id   (u_tracker.ret_done_evb_id),
    .iss_line          (u_tracker.iss_addr[`BHN_ADDR_W-1:6]),
    .older             (u_tracker.u_issue.u_age.older),
    .offer_pick        (u_tracker.u_issue.offer_pick_reg),
    .offer_valid       (u_tracker.u_issue.offer_valid_reg),
    .offer_set         (u_tracker.u_issue.offer_set_reg)
);

// ============================================================================
// Tracker entry
// ============================================================================
/* verilator lint_off DECLFILENAME */
module bhn_tracker_entry_line_chk (
    input logic clk,
    input logic rst_n,
    input logic need_ack_reg,
    input logic past_d3
);

  a_need_ack_past_d3 :
  assert property (@(posedge clk) disable iff (!rst_n) need_ack_reg |-> past_d3)
  else $error("tracker entry holds an ack-table need outside the states past D3");

endmodule
/* verilator lint_on DECLFILENAME */

bind bhn_tracker_entry bhn_tracker_entry_line_chk u_tracker_entry_line_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .need_ack_reg(need_ack_reg),
    .past_d3     (past_d3)
);

// ============================================================================
// Grant queue shape
// ============================================================================
/* verilator lint_off DECLFILENAME */
module bhn_grant_queue_shape_chk #(
    parameter PLACES  = 4,
    parameter COUNT_W = 8,
    parameter PLACE_W = (PLACES > 1) ? $clog2(PLACES) : 1,
    parameter CNT_W   = $clog2(PLACES + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               owe_valid,
    input logic [PLACE_W-1:0] owe_place,
    input logic               do_take,
    input logic               head_owe,
    input logic [PLACE_W-1:0] head_id,
    input logic [PLACE_W-1:0] head_reg,
    input logic [PLACE_W-1:0] tail_reg,
    input logic [  CNT_W-1:0] count_reg,
    input logic [ PLACES-1:0] queued_reg,
    input logic               owe_queued_reg,
    input logic [COUNT_W-1:0] owed_reg      [PLACES],
    input logic [PLACE_W-1:0] place_reg     [PLACES]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam logic [COUNT_W-1:0] MAX_OWED = '1;

  // ==========================================================================
  // Slots from the head
  // ==========================================================================
  // The place count is a power of two, so the slot pointers wrap by
  // truncation.
  logic              shape_bad;
  logic [PLACES-1:0] in_slots;
  logic [ CNT_W-1:0] position  [PLACES];

  always_comb begin
    shape_bad = (count_reg > CNT_W'(PLACES)) ||
        (head_reg + PLACE_W'(count_reg) != tail_reg) ||
        ((count_reg != '0) && (head_id != place_reg[head_reg]));
    in_slots = '0;
    for (int p = 0; p < PLACES; p++) position[p] = '0;
    for (int k = 0; k < PLACES; k++) begin
      logic [PLACE_W-1:0] slot;
      slot = head_reg + PLACE_W'(k);
      if (k < int'(count_reg)) begin
        if (in_slots[place_reg[slot]]) shape_bad = 1'b1;
        in_slots[place_reg[slot]] = 1'b1;
        position[place_reg[slot]] = CNT_W'(k);
      end
      if (queued_reg[k] != (owed_reg[k] != '0)) shape_bad = 1'b1;
    end
    if (in_slots != queued_reg) shape_bad = 1'b1;
  end

  // ==========================================================================
  // Owed grants and waits per place
  // ==========================================================================
  logic [COUNT_W:0] owed_count[PLACES];
  logic [  CNT_W:0] wait_takes[PLACES];
  logic             count_bad;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PLACES; p++) begin
      logic owe_new;
      logic served;
      owe_new = owe_valid && (owe_place == PLACE_W'(p)) && (owed_reg[p] != MAX_OWED) &&
          !(do_take && (head_id == PLACE_W'(p)));
      served = do_take && (head_id == PLACE_W'(p)) && !head_owe;
      if (!rst_n) begin
        owed_count[p] <= '0;
        wait_takes[p] <= '0;
      end else begin
        owed_count[p] <= owed_count[p] + owe_new - served;
        if ((do_take && (head_id == PLACE_W'(p))) || !queued_reg[p]) begin
          wait_takes[p] <= '0;
        end else if (do_take) begin
          wait_takes[p] <= wait_takes[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    count_bad = 1'b0;
    for (int p = 0; p < PLACES; p++) begin
      if (owed_count[p] != {1'b0, owed_reg[p]}) count_bad = 1'b1;
      if (queued_reg[p] && (int'(wait_takes[p]) + int'(position[p]) > PLACES - 1)) count_bad = 1'b1;
    end
  end

  a_grant_queue_shape :
  assert property (!shape_bad)
  else $error("grant queue slots, queued flags, owed counts or head place disagree");

  a_grant_queue_owe_queued :
  assert property ($isunknown(owe_place) || (owe_queued_reg == queued_reg[owe_place]))
  else $error("owing place's queue membership copy is stale");

  a_grant_queue_position :
  assert property (!count_bad)
  else $error("owed count or takes ahead plus queue position of a place out of bound");

endmodule
/* verilator lint_on DECLFILENAME */

bind bhn_grant_queue bhn_grant_queue_shape_chk #(
    .PLACES (PLACES),
    .COUNT_W(COUNT_W)
) u_grant_queue_shape_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .owe_valid     (owe_valid),
    .owe_place     (owe_place),
    .do_take       (do_take),
    .head_owe      (head_owe),
    .head_id       (head_id),
    .head_reg      (head_reg),
    .tail_reg      (tail_reg),
    .count_reg     (count_reg),
    .queued_reg    (queued_reg),
    .owe_queued_reg(owe_queued_reg),
    .owed_reg      (owed_reg),
    .place_reg     (place_reg)
);
