// ============================================================================
// bhn_tracker_chk.sv : tracker invariants and handshake checks
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_chk #(
    parameter NUM_CORES     = 64,
    parameter DMA_ENTRIES   = 4,
    parameter TRACKERS      = 64,
    parameter RQ_ENTRIES    = 64,
    parameter ACK_ENTRIES   = 16,
    parameter EVB_ENTRIES   = 8,
    parameter GRANT_COUNT_W = 8,
    parameter WAIT_W        = 6,
    parameter RES_W         = 7
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    // Entries
    input logic [                                     TRACKERS-1:0] ent_valid,
    input logic [                                     TRACKERS-1:0] ent_held,
    input logic [                                     TRACKERS-1:0] ent_tail,
    input logic [                                     TRACKERS-1:0] ent_parked,
    input logic [                                     TRACKERS-1:0] ent_in_pipe,
    input logic [                                     TRACKERS-1:0] ent_past_d3,
    input logic [                                   2*TRACKERS-1:0] ent_wait_kind,
    input logic [                              WAIT_W*TRACKERS-1:0] ent_wait_id,
    input logic [                         `BHN_LINE_W*TRACKERS-1:0] ent_line,
    input logic [                           `BHN_RC_W*TRACKERS-1:0] ent_class,
    input logic [                                     TRACKERS-1:0] ent_req_rsp,
    input logic [                                     TRACKERS-1:0] ent_req_snd,
    input logic [                                     TRACKERS-1:0] ent_filled,
    input logic [                                     TRACKERS-1:0] ent_to_ack,
    input logic [                                     TRACKERS-1:0] ent_req_ret,
    input logic [                                     TRACKERS-1:0] ret_grant_vec,
    // Ack table and eviction buffer
    input logic [                                  ACK_ENTRIES-1:0] ack_valid,
    input logic [                                  ACK_ENTRIES-1:0] ack_end_vec,
    input logic [                      `BHN_LINE_W*ACK_ENTRIES-1:0] ack_line,
    input logic                                                     ret_to_ack,
    input logic                                                     ret_done_valid,
    input logic [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] ret_done_id,
    input logic                                                     ack_room,
    input logic [                                  EVB_ENTRIES-1:0] evb_valid,
    input logic [                      `BHN_LINE_W*EVB_ENTRIES-1:0] evb_line,
    input logic                                                     evb_new_valid,
    input logic [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_new_id,
    input logic                                                     evb_end_valid,
    input logic [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_end_id,
    // Allocation and grants
    input logic                                                     answer,
    input logic                                                     rq_full,
    input logic                                                     retry,
    input logic                                                     open_to_all,
    input logic                                                     gq_head_valid,
    input logic [                                GRANT_COUNT_W-1:0] gq_head_count,
    input logic                                                     gq_owe_saturated,
    input logic [                                        RES_W-1:0] free_count,
    input logic [                                        RES_W-1:0] res_total,
    input logic [                       $clog2(RQ_ENTRIES + 1)-1:0] queue_count,
    input logic                                                     queue_pop,
    input logic                                                     alloc_fire,
    input logic                                                     trk_req_valid,
    input logic                                                     trk_req_ready,
    input logic                                                     dma_req_valid,
    input logic                                                     dma_req_write,
    input logic                                                     dma_req_full,
    input logic [((DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1)-1:0] dma_req_entry,
    input logic [                                  `BHN_ADDR_W-1:0] dma_req_addr,
    input logic                                                     dma_go,
    input logic                                                     dma_turn,
    input logic                                                     dma_select,
    input logic                                                     core_select,
    input logic                                                     queue_select,
    input logic                                                     gq_head_dma,
    input logic                                                     dma_take,
    input logic                                                     dma_refuse,
    input logic                                                     dma_owe,
    input logic                                                     dma_queued,
    input logic                                                     dma_reserved,
    input logic                                                     dma_join,
    input logic [                        $clog2(NUM_CORES + 1)-1:0] dma_ahead,
    input logic [                        $clog2(NUM_CORES + 1)-1:0] gq_count,
    input logic                                                     gq_take,
    input logic                                                     gq_owe_valid,
    input logic [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] gq_owe_place,
    input logic [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] gq_head_place,
    // Pipeline and memory
    input logic                                                     iss_valid,
    input logic                                                     iss_ready,
    input logic [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] iss_id,
    input logic                                                     d3_valid,
    input logic [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] d3_id,
    input logic                                                     d3_fail,
    input logic [                                              1:0] d3_status,
    input logic                                                     mrd_done_valid,
    input logic [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] mrd_done_id,
    input logic [                                     TRACKERS-1:0] lock_valid,
    // Responses
    input logic                                                     rsp_trk_valid,
    input logic                                                     rsp_trk_ready,
    input logic [                                   `BHN_RSP_W-1:0] rsp_trk_flit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam EVB_W = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1;
  localparam LINE_W = `BHN_LINE_W;

  localparam [1:0] WAIT_TRK = 2'd0;
  localparam [1:0] WAIT_ACK = 2'd1;
  localparam [1:0] WAIT_EVB = 2'd2;

  // ==========================================================================
  // One active holder per line
  // ==========================================================================
  logic line_conflict;

  always_comb begin
    line_conflict = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (ent_held[i] && !ent_parked[i]) begin
        for (int j = i + 1; j < TRACKERS; j++) begin
          if (ent_held[j] && !ent_parked[j] &&
              (ent_line[i*LINE_W+:LINE_W] == ent_line[j*LINE_W+:LINE_W])) begin
            line_conflict = 1'b1;
          end
        end
        for (int a = 0; a < ACK_ENTRIES; a++) begin
          if (ack_valid[a] && (ack_line[a*LINE_W+:LINE_W] == ent_line[i*LINE_W+:LINE_W])) begin
            line_conflict = 1'b1;
          end
        end
        if (!ent_past_d3[i]) begin
          for (int v = 0; v < EVB_ENTRIES; v++) begin
            if (evb_valid[v] && (evb_line[v*LINE_W+:LINE_W] == ent_line[i*LINE_W+:LINE_W])) begin
              line_conflict = 1'b1;
            end
          end
        end
      end
    end
    for (int a = 0; a < ACK_ENTRIES; a++) begin
      for (int b = a + 1; b < ACK_ENTRIES; b++) begin
        if (ack_valid[a] && ack_valid[b] &&
            (ack_line[a*LINE_W+:LINE_W] == ack_line[b*LINE_W+:LINE_W])) begin
          line_conflict = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Parked entries
  // ==========================================================================
  logic                   bad_predecessor;
  logic [EVB_ENTRIES-1:0] evb_new_last;
  logic [ACK_ENTRIES-1:0] ack_end_last;

  always_ff @(posedge clk) begin
    for (int e = 0; e < EVB_ENTRIES; e++) begin
      evb_new_last[e] <= rst_n && evb_new_valid && (evb_new_id == e[EVB_W-1:0]);
    end
    ack_end_last <= rst_n ? (ack_end_vec & ack_valid) : '0;
  end

  always_comb begin
    bad_predecessor = 1'b0;
    for (int i = 0; i < TRACKERS; i++) begin
      if (ent_parked[i]) begin
        case (ent_wait_kind[i*2+:2])
          // A tracker retired last cycle is still the holder while its
          // waiters take the retirement notice.
          WAIT_TRK: begin
            for (int j = 0; j < TRACKERS; j++) begin
              if (ent_wait_id[i*WAIT_W+:WAIT_W] == j[WAIT_W-1:0]) begin
                if ((j == i) || (!ent_held[j] && !(ret_done_valid && (ret_done_id == j[$bits(
                        ret_done_id
                    )-1:0]))) || (ent_line[j*LINE_W+:LINE_W] != ent_line[i*LINE_W+:LINE_W])) begin
                  bad_predecessor = 1'b1;
                end
              end
            end
          end
          // An entry that parked on an ack entry ending in its allocation
          // cycle wakes on the free slot one cycle later.
          WAIT_ACK: begin
            for (int a = 0; a < ACK_ENTRIES; a++) begin
              if (ent_wait_id[i*WAIT_W+:WAIT_W] == a[WAIT_W-1:0]) begin
                if ((!ack_valid[a] && !ack_end_last[a]) ||
                    (ack_line[a*LINE_W+:LINE_W] != ent_line[i*LINE_W+:LINE_W])) begin
                  bad_predecessor = 1'b1;
                end
              end
            end
          end
          // The eviction buffer frees an entry in the cycle its end pulse
          // is seen, so an entry ending now still counts as live.
          WAIT_EVB: begin
            for (int v = 0; v < EVB_ENTRIES; v++) begin
              if (ent_wait_id[i*WAIT_W+:WAIT_W] == v[WAIT_W-1:0]) begin
                if ((!evb_valid[v] && !evb_new_last[v] &&
                     !(evb_end_valid && (evb_end_id == v[EVB_W-1:0]))) ||
                    (evb_line[v*LINE_W+:LINE_W] != ent_line[i*LINE_W+:LINE_W])) begin
                  bad_predecessor = 1'b1;
                end
              end
            end
          end
          default: bad_predecessor = 1'b1;
        endcase
      end
    end
  end

  // ==========================================================================
  // Atomics and DMA requests
  // ==========================================================================
  // A DMA request never answers on RSP or sends CompData, and no line
  // operation counts a fill or waits for CompAck.
  logic [TRACKERS-1:0] ent_dma;
  logic [TRACKERS-1:0] ent_line_op;

  always_comb begin
    for (int i = 0; i < TRACKERS; i++) begin
      ent_dma[i] = (ent_class[i*`BHN_RC_W+:`BHN_RC_W] == `BHN_RC_DMA_READ) ||
          (ent_class[i*`BHN_RC_W+:`BHN_RC_W] == `BHN_RC_DMA_WRITE);
      ent_line_op[i] = ent_dma[i] || (ent_class[i*`BHN_RC_W+:`BHN_RC_W] == `BHN_RC_ATOMIC);
    end
  end

  // Free trackers
  logic [RES_W-1:0] free_entries;

  always_comb begin
    free_entries = '0;
    for (int i = 0; i < TRACKERS; i++) begin
      free_entries = free_entries + {{(RES_W - 1) {1'b0}}, !ent_valid[i]};
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // Line holders
  a_one_active_per_line :
  assert property (!line_conflict)
  else $error("two active holders of one line");

  a_parked_has_live_predecessor :
  assert property (!bad_predecessor)
  else $error("parked entry waits on a dead or foreign holder");

  // Places and the request queue
  // A place is a free tracker or a free request queue entry.
  a_places_conserved :
  assert property (free_count == free_entries + RES_W'(RQ_ENTRIES) - RES_W'(queue_count))
  else $error("free place count differs from the trackers and the request queue");

  a_reservations_within_free :
  assert property (res_total <= free_count)
  else $error("more reservations than free places");

  a_queue_pop_nonempty :
  assert property (queue_pop |-> (queue_count != '0))
  else $error("request queue read while empty");

  a_queue_head_allocated :
  assert property (((queue_count != '0) && (free_entries != '0)) |-> queue_pop)
  else $error("request queue head left waiting beside a free tracker");

  a_alloc_has_free :
  assert property (alloc_fire |-> (free_count != '0))
  else $error("allocation without a free tracker");

  // Grant queue
  a_grant_count_no_underflow :
  assert property (gq_head_valid |-> (gq_head_count != '0))
  else $error("grant queue head owes no grant");

  a_grant_count_no_overflow :
  assert property (!gq_owe_saturated)
  else $error("owed grant count saturated");

  a_retry_only_without_free :
  assert property (retry |-> !open_to_all)
  else $error("RetryAck while an unreserved place is free");

  a_open_has_place :
  assert property (open_to_all |-> (free_count > res_total))
  else $error("requests admitted without a free unreserved place");

  // DMA place in the grant queue
  // The DMA port waits beside the grant queue with a count of the places
  // ahead of it.
  a_dma_refuse_only_without_free :
  assert property (dma_refuse |-> !open_to_all)
  else $error("DMA request refused while an unreserved place is free");

  a_dma_take_has_place :
  assert property (dma_take |-> (dma_reserved || open_to_all))
  else $error("DMA request taken without a place");

  a_dma_owe_once :
  assert property (dma_owe |-> !(dma_queued || dma_reserved))
  else $error("DMA port queued for a second grant");

  a_dma_owes_one :
  assert property (
      (gq_head_valid && gq_head_dma) |-> (gq_head_count == GRANT_COUNT_W'(1)) &&
      dma_queued && !dma_reserved)
  else $error("DMA port owed more than one grant");

  a_dma_ahead_queued :
  assert property ((dma_queued && !dma_join) |-> (dma_ahead <= gq_count))
  else $error("DMA port counts more places ahead than are queued");

  a_dma_ahead_step :
  assert property ((dma_queued && !dma_join && !gq_head_dma) |=> (dma_ahead == $past(
      dma_ahead
  ) - $past(
      gq_take
  )))
  else $error("DMA position moved without a grant from the queue head");

  a_dma_joins_behind :
  assert property (dma_join |=> (dma_ahead == $past(gq_count) - $past(gq_take)))
  else $error("DMA port joined ahead of or behind its place");

  a_dma_waits_turn :
  assert property ((dma_queued && (dma_join || (dma_ahead != '0))) |-> !gq_head_dma)
  else $error("DMA port granted with places ahead of it");

  // Allocation sources
  a_source_selects :
  assert property (
      (dma_select == (!queue_select && dma_turn)) &&
      (core_select == (!queue_select && !dma_turn)))
  else $error("allocation source selects differ from the queue select and the DMA turn");

  // The allocation takes the DMA fields from a copy of the previous cycle.
  a_dma_copy_current :
  assert property (dma_go |-> $past(
      dma_req_valid
  ) && $stable(
      {dma_req_write, dma_req_full, dma_req_entry, dma_req_addr}
  ))
  else $error("DMA request taken from a stale copy");

  a_dma_reserved_waits :
  assert property (dma_reserved |-> dma_req_valid)
  else $error("DMA reservation held without a waiting request");

  a_one_new_request :
  assert property (dma_take |-> !(trk_req_valid && trk_req_ready))
  else $error("REQ and DMA requests taken in one cycle");

  // Atomics and DMA requests
  a_dma_no_response :
  assert property (((ent_req_rsp | ent_req_snd) & ent_dma & ent_valid) == '0)
  else $error("response or data send for a DMA request");

  a_line_op_no_fill :
  assert property (((ent_filled | ent_to_ack) & ent_line_op & ent_valid) == '0)
  else $error("atomic or DMA request counts a fill or waits for CompAck");

  // A miss beside a poisoned directory way answers ERR
  a_dma_never_fails :
  assert property ((d3_valid && ent_dma[d3_id]) |->
      (!d3_fail && ((d3_status == `BHN_ST_OK) || (d3_status == `BHN_ST_ERR))))
  else $error("lookup of a DMA request failed");

  // Entries, ack table and answers
  a_d3_in_pipeline :
  assert property (d3_valid |-> ent_in_pipe[d3_id])
  else $error("D3 result for an entry not in the pipeline");

  a_issue_ready_entry :
  assert property (
      (iss_valid && iss_ready) |-> (ent_held[iss_id] && !ent_parked[iss_id] && !ent_in_pipe[iss_id]))
  else $error("issue of an entry that is not ready");

  a_read_done_live :
  assert property (mrd_done_valid |-> ent_valid[mrd_done_id])
  else $error("memory read finished for a freed tracker");

  a_tail_is_busy :
  assert property ((ent_tail & ~ent_held) == '0)
  else $error("free entry still marked as the tail of its line");

  a_lock_past_d3 :
  assert property ((lock_valid & ~ent_past_d3) == '0)
  else $error("way locked by an entry before its lookup");

  a_ack_room_exact :
  assert property (ack_room == !(&ack_valid))
  else $error("ack table room flag differs from its entries");

  a_ack_insert_room :
  assert property (ret_to_ack |-> ack_room)
  else $error("ack table insertion while full");

  a_rsp_hold :
  assert property ((rsp_trk_valid && !rsp_trk_ready) |=> (rsp_trk_valid && $stable(rsp_trk_flit)))
  else $error("response flit changed before it was taken");

  a_answer_has_room :
  assert property (answer |-> !rq_full)
  else $error("retry queue overflow");

  // ==========================================================================
  // Retire wait
  // ==========================================================================
  // An entry that takes no ack-table entry retires within 2*TRACKERS-1
  // cycles of asking, and one that takes an entry within TRACKERS cycles in
  // which the ack table has room.
  localparam integer RETIRE_PLAIN_BOUND = 2 * TRACKERS - 1;
  localparam integer RETIRE_ROOM_BOUND = TRACKERS;

  logic [$clog2(2*TRACKERS+1)-1:0] retire_plain_wait[TRACKERS];
  logic [$clog2(2*TRACKERS+1)-1:0] retire_room_wait [TRACKERS];

  always_ff @(posedge clk) begin
    for (int i = 0; i < TRACKERS; i++) begin
      if (!rst_n || !ent_req_ret[i] || ret_grant_vec[i]) begin
        retire_plain_wait[i] <= '0;
        retire_room_wait[i]  <= '0;
      end else if (ent_to_ack[i]) begin
        if (ack_room) retire_room_wait[i] <= retire_room_wait[i] + 1'b1;
      end else begin
        retire_plain_wait[i] <= retire_plain_wait[i] + 1'b1;
      end
    end
  end

  generate
    for (genvar i = 0; i < TRACKERS; i++) begin : g_retire_wait
      a_retire_plain_wait :
      assert property (int'(retire_plain_wait[i]) < RETIRE_PLAIN_BOUND)
      else $error("entry %0d waited past the retire bound without an ack-table entry", i);

      a_retire_room_wait :
      assert property (int'(retire_room_wait[i]) < RETIRE_ROOM_BOUND)
      else $error("entry %0d waited past the retire bound in cycles with ack-table room", i);
    end
  endgenerate

  // ==========================================================================
  // Grant wait
  // ==========================================================================
  // A core owed a grant is served before NUM_CORES-1 takes of other cores
  // from the grant queue.
  logic [        GRANT_COUNT_W:0] grant_owed[NUM_CORES];
  logic [$clog2(NUM_CORES+1)-1:0] grant_wait[NUM_CORES];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!rst_n) begin
        grant_owed[c] <= '0;
        grant_wait[c] <= '0;
      end else begin
        grant_owed[c] <= grant_owed[c] + (gq_owe_valid && (int'(gq_owe_place) == c))
            - (gq_take && (int'(gq_head_place) == c));
        if ((gq_take && (int'(gq_head_place) == c)) || (grant_owed[c] == '0)) begin
          grant_wait[c] <= '0;
        end else if (gq_take) begin
          grant_wait[c] <= grant_wait[c] + 1'b1;
        end
      end
    end
  end

  generate
    for (genvar c = 0; c < NUM_CORES; c++) begin : g_grant_wait
      a_grant_wait :
      assert property (int'(grant_wait[c]) < NUM_CORES)
      else $error("core %0d waited past NUM_CORES-1 grants to other cores", c);
    end
  endgenerate

endmodule

bind bhn_tracker bhn_tracker_chk #(
    .NUM_CORES    (NUM_CORES),
    .DMA_ENTRIES  (DMA_ENTRIES),
    .TRACKERS     (TRACKERS),
    .RQ_ENTRIES   (RQ_ENTRIES),
    .ACK_ENTRIES  (ACK_ENTRIES),
    .EVB_ENTRIES  (EVB_ENTRIES),
    .GRANT_COUNT_W(GRANT_COUNT_W),
    .WAIT_W       (WAIT_W),
    .RES_W        (RES_W)
) u_tracker_chk (
    .*,
    .dma_join     (u_alloc.dma_join_reg),
    .dma_ahead    (u_alloc.dma_ahead_reg),
    .gq_count     (u_alloc.gq_count),
    .gq_take      (u_alloc.gq_take),
    .gq_owe_valid (u_alloc.owe_core_reg),
    .gq_owe_place (u_alloc.owe_place_reg),
    .gq_head_place(u_alloc.gq_queue_place),
    .dma_go       (u_alloc.dma_go),
    .queue_select (u_alloc.queue_select_reg),
    .dma_turn     (u_alloc.dma_turn_reg),
    .dma_select   (u_alloc.dma_select_reg),
    .core_select  (u_alloc.core_select_reg)
);

// ============================================================================
// Tracker entry
// ============================================================================
// The entry's sequencer forms each state bit on its own, which relies on the
// state being one-hot and on allocation finding the entry idle. The checker
// sits in this file so that every list naming the tracker checker binds it.
/* verilator lint_off DECLFILENAME */
module bhn_tracker_entry_chk #(
    parameter STATES = 18
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STATES-1:0] state_reg,
    input logic              alloc_hit
);

  a_entry_state_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(state_reg))
  else $error("tracker entry state is not one-hot");

  a_entry_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_hit |-> state_reg[0])
  else $error("allocation of a tracker entry that is not idle");

endmodule

// ============================================================================
// Grant queue
// ============================================================================
// The membership of an owing place is looked up a cycle ahead.
module bhn_grant_queue_chk #(
    parameter PLACES = 4
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           owe_valid,
    input logic [((PLACES > 1) ? $clog2(PLACES) : 1)-1:0] owe_place,
    input logic                                           owe_queued_reg,
    input logic [                             PLACES-1:0] queued_reg
);

  a_owe_queued_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      owe_valid |-> (owe_queued_reg == queued_reg[owe_place]))
  else $error("owing place's queue membership looked up wrongly");

endmodule
/* verilator lint_on DECLFILENAME */

bind bhn_tracker_entry bhn_tracker_entry_chk #(
    .STATES(STATES)
) u_tracker_entry_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .state_reg(state_reg),
    .alloc_hit(alloc_hit)
);

bind bhn_grant_queue bhn_grant_queue_chk #(
    .PLACES(PLACES)
) u_grant_queue_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .owe_valid     (owe_valid),
    .owe_place     (owe_place),
    .owe_queued_reg(owe_queued_reg),
    .queued_reg    (queued_reg)
);
