// ============================================================================
// tracker_one_active_line.sv : one active holder per line in the tracker
// ============================================================================
`include "bhn_defs.vh"

`define TRK_LINE(index) ent_line[(index)*`BHN_LINE_W+:`BHN_LINE_W]
`define ACK_LINE(index) ack_line[(index)*`BHN_LINE_W+:`BHN_LINE_W]
`define EVB_LINE(index) evb_line[(index)*`BHN_LINE_W+:`BHN_LINE_W]
`define OLDER(first, second) older[(first)*TRACKERS+(second)]

// ============================================================================
// Proof top with the eviction buffer and free ports
// ============================================================================
module tracker_one_active_line_formal #(
    `include "bhn_proof_params.vh"
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           trk_req_valid,
    input wire [          `BHN_RC_W-1:0] trk_req_class,
    input wire [  $clog2(NUM_CORES)-1:0] trk_req_src,
    input wire [         `BHN_TAG_W-1:0] trk_req_tag,
    input wire [        `BHN_ADDR_W-1:0] trk_req_addr,
    input wire                           trk_req_granted,
    input wire [                    2:0] trk_req_atomic_op,
    input wire                           crt_valid,
    input wire [  $clog2(NUM_CORES)-1:0] crt_src,
    input wire                           dma_req_valid,
    input wire                           dma_req_write,
    input wire                           dma_req_full,
    input wire [$clog2(DMA_ENTRIES)-1:0] dma_req_entry,
    input wire [        `BHN_ADDR_W-1:0] dma_req_addr,
    input wire                           cack_valid,
    input wire [  $clog2(NUM_CORES)-1:0] cack_src,
    input wire [        `BHN_LINE_W-1:0] cack_line,
    input wire                           rsp_trk_ready,
    input wire                           iss_ready,
    input wire [                    2:0] blk_set_valid,
    input wire [     3*$clog2(SETS)-1:0] blk_set,
    input wire                           blk_bank_valid,
    input wire                           d3_valid,
    input wire [   $clog2(TRACKERS)-1:0] d3_id,
    input wire                           d3_replay,
    input wire                           d3_fail,
    input wire [       $clog2(WAYS)-1:0] d3_way,
    input wire [                    2:0] d3_snp_op,
    input wire                           d3_snp_valid,
    input wire [          NUM_CORES-1:0] d3_snp_tgt,
    input wire [  $clog2(NUM_CORES)-1:0] d3_owner,
    input wire                           d3_data_mem,
    input wire                           d3_data_none,
    input wire                           d3_need_wbl,
    input wire [                    1:0] d3_grant,
    input wire [                    1:0] d3_status,
    input wire                           d3_wb_accept,
    input wire                           d3_need_ack,
    input wire                           d3_lock,
    input wire                           snp_cmd_ready,
    input wire                           snp_done_valid,
    input wire [   $clog2(TRACKERS)-1:0] snp_done_id,
    input wire                           snp_done_fwd,
    input wire                           snp_done_dirty,
    input wire                           evb_ins_valid,
    input wire [        `BHN_LINE_W-1:0] evb_ins_line,
    input wire [          NUM_CORES-1:0] evb_ins_tgt,
    input wire                           evb_ins_owner_e,
    input wire [$clog2(NUM_CORES+1)-1:0] evb_ins_count,
    input wire                           evb_wbl_req_ready,
    input wire [  $clog2(WBB_LINES)-1:0] evb_wbl_idx,
    input wire                           evs_ready,
    input wire                           evs_done_valid,
    input wire [$clog2(EVB_ENTRIES)-1:0] evs_done_id,
    input wire                           evs_done_dirty,
    input wire                           mrd_ready,
    input wire                           mrd_done_valid,
    input wire [   $clog2(TRACKERS)-1:0] mrd_done_id,
    input wire                           mrd_done_err,
    input wire                           wbl_req_ready,
    input wire [  $clog2(WBB_LINES)-1:0] wbl_idx,
    input wire                           dat_done_valid,
    input wire [         `BHN_TAG_W-1:0] dat_done_tag,
    input wire                           snd_ready,
    input wire                           snd_done_valid,
    input wire [   $clog2(TRACKERS)-1:0] snd_done_id,
    input wire                           lop_ready,
    input wire                           lop_done_valid,
    input wire [   $clog2(TRACKERS)-1:0] lop_done_id
);

  wire [            EVB_ENTRIES-1:0] evb_valid;
  wire [EVB_ENTRIES*`BHN_LINE_W-1:0] evb_line;
  wire                               evb_new_valid;
  wire [    $clog2(EVB_ENTRIES)-1:0] evb_new_id;
  wire [            `BHN_LINE_W-1:0] evb_new_line;
  wire                               evb_end_valid;
  wire [    $clog2(EVB_ENTRIES)-1:0] evb_end_id;

  bhn_tracker #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .TRACKERS   (TRACKERS),
      .RQ_ENTRIES (RQ_ENTRIES),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WBB_LINES  (WBB_LINES),
      .DIR_BANKS  (DIR_BANKS),
      .DMA_ENTRIES(DMA_ENTRIES)
  ) u_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_req_valid    (trk_req_valid),
      .trk_req_ready    (),
      .trk_req_class    (trk_req_class),
      .trk_req_src      (trk_req_src),
      .trk_req_tag      (trk_req_tag),
      .trk_req_addr     (trk_req_addr),
      .trk_req_granted  (trk_req_granted),
      .trk_req_atomic_op(trk_req_atomic_op),
      .crt_valid        (crt_valid),
      .crt_ready        (),
      .crt_src          (crt_src),
      .dma_req_valid    (dma_req_valid),
      .dma_req_ready    (),
      .dma_req_write    (dma_req_write),
      .dma_req_full     (dma_req_full),
      .dma_req_entry    (dma_req_entry),
      .dma_req_addr     (dma_req_addr),
      .cack_valid       (cack_valid),
      .cack_src         (cack_src),
      .cack_line        (cack_line),
      .rsp_trk_valid    (),
      .rsp_trk_ready    (rsp_trk_ready),
      .rsp_trk_flit     (),
      .iss_valid        (),
      .iss_ready        (iss_ready),
      .iss_id           (),
      .iss_class        (),
      .iss_src          (),
      .iss_addr         (),
      .blk_set_valid    (blk_set_valid),
      .blk_set          (blk_set),
      .blk_bank_valid   (blk_bank_valid),
      .blk_bank         (1'b0),
      .d3_valid         (d3_valid),
      .d3_id            (d3_id),
      .d3_replay        (d3_replay),
      .d3_fail          (d3_fail),
      .d3_way           (d3_way),
      .d3_snp_op        (d3_snp_op),
      .d3_snp_valid     (d3_snp_valid),
      .d3_snp_tgt       (d3_snp_tgt),
      .d3_owner         (d3_owner),
      .d3_data_mem      (d3_data_mem),
      .d3_data_none     (d3_data_none),
      .d3_need_wbl      (d3_need_wbl),
      .d3_grant         (d3_grant),
      .d3_status        (d3_status),
      .d3_wb_accept     (d3_wb_accept),
      .d3_need_ack      (d3_need_ack),
      .d3_lock          (d3_lock),
      .lock_valid       (),
      .lock_set         (),
      .lock_way         (),
      .alock_valid      (),
      .alock_set        (),
      .alock_way        (),
      .snp_cmd_valid    (),
      .snp_cmd_ready    (snp_cmd_ready),
      .snp_cmd_id       (),
      .snp_cmd_op       (),
      .snp_cmd_tgt      (),
      .snp_cmd_addr     (),
      .snp_cmd_rq_node  (),
      .snp_cmd_rq_tag   (),
      .snp_cmd_dirty_ok (),
      .snp_done_valid   (snp_done_valid),
      .snp_done_id      (snp_done_id),
      .snp_done_fwd     (snp_done_fwd),
      .snp_done_dirty   (snp_done_dirty),
      .evb_valid        (evb_valid),
      .evb_line         (evb_line),
      .evb_new_valid    (evb_new_valid),
      .evb_new_id       (evb_new_id),
      .evb_new_line     (evb_new_line),
      .evb_end_valid    (evb_end_valid),
      .evb_end_id       (evb_end_id),
      .mrd_valid        (),
      .mrd_ready        (mrd_ready),
      .mrd_id           (),
      .mrd_line         (),
      .mrd_done_valid   (mrd_done_valid),
      .mrd_done_id      (mrd_done_id),
      .mrd_done_err     (mrd_done_err),
      .wbl_req_valid    (),
      .wbl_req_ready    (wbl_req_ready),
      .wbl_req_line     (),
      .wbl_idx          (wbl_idx),
      .wbl_rel_valid    (),
      .wbl_rel_idx      (),
      .steer_valid      (),
      .steer_opnd       (),
      .steer_tag        (),
      .steer_wbl        (),
      .steer_line       (),
      .dat_done_valid   (dat_done_valid),
      .dat_done_tag     (dat_done_tag),
      .snd_valid        (),
      .snd_ready        (snd_ready),
      .snd_id           (),
      .snd_node         (),
      .snd_tag          (),
      .snd_state        (),
      .snd_status       (),
      .snd_done_valid   (snd_done_valid),
      .snd_done_id      (snd_done_id),
      .lop_valid        (),
      .lop_ready        (lop_ready),
      .lop_id           (),
      .lop_kind         (),
      .lop_err          (),
      .lop_aop          (),
      .lop_word         (),
      .lop_node         (),
      .lop_tag          (),
      .lop_wbl          (),
      .lop_done_valid   (lop_done_valid),
      .lop_done_id      (lop_done_id),
      .err_valid        (),
      .err_code         (),
      .err_node         (),
      .err_chan         (),
      .err_addr         (),
      .cnt_fill         (),
      .cnt_retry        ()
  );

  bhn_evict_buffer #(
      .NUM_CORES  (NUM_CORES),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WBB_LINES  (WBB_LINES)
  ) u_evict_buffer (
      .clk              (clk),
      .rst_n            (rst_n),
      .evb_ins_valid    (evb_ins_valid),
      .evb_ins_line     (evb_ins_line),
      .evb_ins_tgt      (evb_ins_tgt),
      .evb_ins_owner_e  (evb_ins_owner_e),
      .evb_ins_count    (evb_ins_count),
      .evb_free_count   (),
      .evb_valid        (evb_valid),
      .evb_line         (evb_line),
      .evb_new_valid    (evb_new_valid),
      .evb_new_id       (evb_new_id),
      .evb_new_line     (evb_new_line),
      .evb_end_valid    (evb_end_valid),
      .evb_end_id       (evb_end_id),
      .evb_wbl_req_valid(),
      .evb_wbl_req_ready(evb_wbl_req_ready),
      .evb_wbl_req_line (),
      .evb_wbl_idx      (evb_wbl_idx),
      .evb_wbl_rel_valid(),
      .evb_wbl_rel_idx  (),
      .evb_steer_valid  (),
      .evb_steer_tag    (),
      .evb_steer_wbl    (),
      .evs_valid        (),
      .evs_ready        (evs_ready),
      .evs_id           (),
      .evs_tgt          (),
      .evs_line         (),
      .evs_count        (),
      .evs_dirty_ok     (),
      .evs_done_valid   (evs_done_valid),
      .evs_done_id      (evs_done_id),
      .evs_done_dirty   (evs_done_dirty)
  );

  // ==========================================================================
  // Snoop unit
  // ==========================================================================
  // An invalidation answer names an entry whose snoop has left.
  localparam [2:0] EVB_ST_WAIT = 3'd3;

  always @(*) begin
    if (evs_done_valid) assume (u_evict_buffer.state_reg[evs_done_id] == EVB_ST_WAIT);
  end

endmodule

// ============================================================================
// Line holders and invariants
// ============================================================================
module tracker_one_active_line_props #(
    parameter TRACKERS    = 4,
    parameter ACK_ENTRIES = 2,
    parameter EVB_ENTRIES = 2,
    parameter WAIT_W      = 2
) (
    input wire                                    clk,
    input wire                                    rst_n,
    input wire                                    d3_valid,
    input wire                                    d3_replay,
    input wire                                    d3_need_ack,
    input wire                                    d3_lock,
    input wire [                 EVB_ENTRIES-1:0] evb_valid,
    input wire [     `BHN_LINE_W*EVB_ENTRIES-1:0] evb_line,
    input wire                                    evb_new_valid,
    input wire [         $clog2(EVB_ENTRIES)-1:0] evb_new_id,
    input wire [                 `BHN_LINE_W-1:0] evb_new_line,
    input wire                                    evb_end_valid,
    input wire [         $clog2(EVB_ENTRIES)-1:0] evb_end_id,
    input wire [                    TRACKERS-1:0] ent_valid,
    input wire [                    TRACKERS-1:0] ent_parked,
    input wire [                    TRACKERS-1:0] ent_in_pipe,
    input wire [                    TRACKERS-1:0] ent_past_d3,
    input wire [                    TRACKERS-1:0] ent_tail,
    input wire [        `BHN_LINE_W*TRACKERS-1:0] ent_line,
    input wire [                  2*TRACKERS-1:0] ent_wait_kind,
    input wire [             WAIT_W*TRACKERS-1:0] ent_wait_id,
    input wire [                    TRACKERS-1:0] ent_to_ack,
    input wire [                    TRACKERS-1:0] ent_evb_hold_valid,
    input wire [TRACKERS*$clog2(EVB_ENTRIES)-1:0] ent_evb_hold_id,
    input wire [                    TRACKERS-1:0] lock_valid,
    input wire [                 ACK_ENTRIES-1:0] ack_valid,
    input wire [     `BHN_LINE_W*ACK_ENTRIES-1:0] ack_line,
    input wire                                    ack_room,
    input wire                                    ret_done_valid,
    input wire [            $clog2(TRACKERS)-1:0] ret_done_id,
    input wire                                    ret_done_ack,
    input wire [         $clog2(ACK_ENTRIES)-1:0] ret_done_ack_id,
    input wire                                    ret_done_evb,
    input wire [         $clog2(EVB_ENTRIES)-1:0] ret_done_evb_id,
    input wire [           TRACKERS*TRACKERS-1:0] older,
    input wire [                    TRACKERS-1:0] offer_pick,
    input wire                                    offer_valid,
    input wire [                 TRACKERS*18-1:0] ent_state,
    input wire                                    tracker_free,
    input wire [                    TRACKERS-1:0] ent_need_ack,
    input wire                                    issued_twice,
    input wire                                    age_order_bad,
    input wire                                    state_broken,
    input wire                                    offer_stale,
    input wire [                    TRACKERS-1:0] in_history,
    input wire [                    TRACKERS-1:0] line_kept,
    input wire [                    TRACKERS-1:0] victim_in_flight,
    input wire                                    alloc_broken
);

  localparam TRK_W = $clog2(TRACKERS);
  localparam ACK_W = $clog2(ACK_ENTRIES);
  localparam EVB_W = $clog2(EVB_ENTRIES);
  localparam LINE_W = `BHN_LINE_W;

  localparam [1:0] WAIT_TRK = 2'd0;
  localparam [1:0] WAIT_ACK = 2'd1;
  localparam [1:0] WAIT_EVB = 2'd2;

  localparam P_READY = 2;

  // ==========================================================================
  // Reset for two cycles at the start
  // ==========================================================================
  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle()
  );

  // ==========================================================================
  // Directory rules the tracker cannot see
  // ==========================================================================
  // A locked way is never a victim, and a locked way holds its locker's line,
  // so no victim is the line of a locked tracker or of an ack-table entry. An
  // evicted line leaves the directory and returns only through a lookup,
  // which waits behind the eviction entry, so no two eviction entries hold
  // one line. Insertion needs a free eviction entry, and a lookup that asks
  // for an ack-table entry also locks its way.
  integer i;
  integer j;
  integer k;

  always @(*) begin
    if (rst_n) begin
      if (d3_valid && !d3_replay && d3_need_ack) assume (d3_lock);
      if (evb_new_valid) begin
        assume (evb_valid != {EVB_ENTRIES{1'b1}});
        for (i = 0; i < TRACKERS; i = i + 1) begin
          if (lock_valid[i]) assume (evb_new_line != `TRK_LINE(i));
        end
        for (i = 0; i < ACK_ENTRIES; i = i + 1) begin
          if (ack_valid[i]) assume (evb_new_line != `ACK_LINE(i));
        end
        for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
          if (evb_valid[i]) assume (evb_new_line != `EVB_LINE(i));
        end
      end
    end
  end

  // ==========================================================================
  // Entry views
  // ==========================================================================
  reg [TRACKERS-1:0] active;
  reg [TRACKERS-1:0] ready;
  reg [TRACKERS-1:0] wait_trk;
  reg [TRACKERS-1:0] wait_ack;
  reg [TRACKERS-1:0] wait_evb;
  reg [TRACKERS-1:0] wait_head;
  reg [   TRK_W-1:0] ahead      [0:TRACKERS-1];
  reg [   ACK_W-1:0] ahead_ack  [0:TRACKERS-1];
  reg [   EVB_W-1:0] ahead_evb  [0:TRACKERS-1];
  reg [   EVB_W-1:0] hold_id    [0:TRACKERS-1];
  reg [  LINE_W-1:0] notice_line;

  always @(*) begin
    for (i = 0; i < TRACKERS; i = i + 1) begin
      active[i]    = ent_valid[i] && !ent_parked[i];
      ready[i]     = ent_state[i*18+P_READY];
      wait_trk[i]  = ent_parked[i] && (ent_wait_kind[i*2+:2] == WAIT_TRK);
      wait_ack[i]  = ent_parked[i] && (ent_wait_kind[i*2+:2] == WAIT_ACK);
      wait_evb[i]  = ent_parked[i] && (ent_wait_kind[i*2+:2] == WAIT_EVB);
      ahead[i]     = ent_wait_id[i*WAIT_W+:TRK_W];
      ahead_ack[i] = ent_wait_id[i*WAIT_W+:ACK_W];
      ahead_evb[i] = ent_wait_id[i*WAIT_W+:EVB_W];
      hold_id[i]   = ent_evb_hold_id[i*EVB_W+:EVB_W];
      // A head waiter waits on an ack or eviction entry, or on a tracker
      // that retired last cycle.
      wait_head[i] = wait_ack[i] || wait_evb[i] || (wait_trk[i] && !ent_valid[ahead[i]]);
    end
    notice_line = `TRK_LINE(ret_done_id);
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  reg active_pair;
  reg active_ack;
  reg active_evb;
  reg ack_pair;
  reg ack_evb;
  reg evb_pair;
  reg tail_idle;
  reg tail_pair;
  reg tail_missing;
  reg tail_waited;
  reg tail_not_youngest;
  reg wait_kind_bad;
  reg trk_ahead_bad;
  reg waiter_pair;
  reg ahead_not_older;
  reg ahead_not_next;
  reg active_not_oldest;
  reg head_not_oldest;
  reg ack_wait_bad;
  reg evb_wait_bad;
  reg notice_bad;
  reg hold_bad;
  reg to_ack_bad;
  reg age_chain_bad;
  reg ack_end_bad;
  reg evb_end_bad;
  reg offer_bad;
  reg found;

  // Holders that meet on one line
  always @(*) begin
    active_pair = 1'b0;
    active_ack  = 1'b0;
    active_evb  = 1'b0;
    ack_pair    = 1'b0;
    ack_evb     = 1'b0;
    evb_pair    = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      for (j = i + 1; j < TRACKERS; j = j + 1) begin
        if (active[i] && active[j] && (`TRK_LINE(i) == `TRK_LINE(j))) active_pair = 1'b1;
      end
      for (j = 0; j < ACK_ENTRIES; j = j + 1) begin
        if (active[i] && ack_valid[j] && (`ACK_LINE(j) == `TRK_LINE(i))) active_ack = 1'b1;
      end
      // An active entry meets an eviction entry of its line only past D3,
      // and then it keeps that entry as its shadow.
      for (j = 0; j < EVB_ENTRIES; j = j + 1) begin
        if (active[i] && evb_valid[j] && (`EVB_LINE(j) == `TRK_LINE(i)) &&
            !(ent_past_d3[i] && ent_evb_hold_valid[i] && (hold_id[i] == j))) begin
          active_evb = 1'b1;
        end
      end
    end
    for (i = 0; i < ACK_ENTRIES; i = i + 1) begin
      for (j = i + 1; j < ACK_ENTRIES; j = j + 1) begin
        if (ack_valid[i] && ack_valid[j] && (`ACK_LINE(i) == `ACK_LINE(j))) ack_pair = 1'b1;
      end
      for (j = 0; j < EVB_ENTRIES; j = j + 1) begin
        if (ack_valid[i] && evb_valid[j] && (`ACK_LINE(i) == `EVB_LINE(j))) ack_evb = 1'b1;
      end
    end
    for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
      for (j = i + 1; j < EVB_ENTRIES; j = j + 1) begin
        if (evb_valid[i] && evb_valid[j] && (`EVB_LINE(i) == `EVB_LINE(j))) evb_pair = 1'b1;
      end
    end
  end

  // Tails
  // Each line with busy trackers has one tail, its youngest entry, and no
  // entry waits on a tail.
  always @(*) begin
    tail_idle         = |(ent_tail & ~ent_valid);
    tail_pair         = 1'b0;
    tail_missing      = 1'b0;
    tail_waited       = 1'b0;
    tail_not_youngest = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      found = 1'b0;
      for (j = 0; j < TRACKERS; j = j + 1) begin
        if (ent_tail[j] && (`TRK_LINE(j) == `TRK_LINE(i))) found = 1'b1;
        if ((j != i) && ent_tail[i] && ent_tail[j] && (`TRK_LINE(i) == `TRK_LINE(j))) begin
          tail_pair = 1'b1;
        end
        if (ent_tail[j] && wait_trk[i] && (ahead[i] == j)) tail_waited = 1'b1;
        if ((j != i) && ent_tail[i] && ent_valid[j] && (`TRK_LINE(j) == `TRK_LINE(i)) &&
            !`OLDER(j, i)) begin
          tail_not_youngest = 1'b1;
        end
      end
      if (ent_valid[i] && !found) tail_missing = 1'b1;
    end
  end

  // Waiters
  // A holder has at most one waiter, which waits on a holder of its own line
  // in age order.
  always @(*) begin
    wait_kind_bad     = 1'b0;
    trk_ahead_bad     = 1'b0;
    waiter_pair       = 1'b0;
    ahead_not_older   = 1'b0;
    ahead_not_next    = 1'b0;
    active_not_oldest = 1'b0;
    head_not_oldest   = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (ent_parked[i] && (ent_wait_kind[i*2+:2] == 2'd3)) wait_kind_bad = 1'b1;
      if (wait_trk[i] && ((ahead[i] == i) || (`TRK_LINE(ahead[i]) != `TRK_LINE(i)) ||
                          !(ent_valid[ahead[i]] ||
                            (ret_done_valid && (ret_done_id == ahead[i]))))) begin
        trk_ahead_bad = 1'b1;
      end
      if (wait_trk[i] && ent_valid[ahead[i]] && !`OLDER(ahead[i], i)) ahead_not_older = 1'b1;
      for (j = 0; j < TRACKERS; j = j + 1) begin
        if ((j != i) && ((wait_trk[i] && wait_trk[j] && (ahead[i] == ahead[j])) ||
                         (wait_ack[i] && wait_ack[j] && (ahead_ack[i] == ahead_ack[j])) ||
                         (wait_evb[i] && wait_evb[j] && (ahead_evb[i] == ahead_evb[j])))) begin
          waiter_pair = 1'b1;
        end
        if ((j != i) && ent_valid[j] && (`TRK_LINE(j) == `TRK_LINE(i))) begin
          if (active[i] && !`OLDER(i, j)) active_not_oldest = 1'b1;
          if (wait_head[i] && !`OLDER(i, j)) head_not_oldest = 1'b1;
          if (wait_trk[i] && ent_valid[ahead[i]] && (j != ahead[i]) &&
              `OLDER(ahead[i], j) && `OLDER(j, i)) begin
            ahead_not_next = 1'b1;
          end
        end
      end
    end
  end

  // Head waiters see only their own holder of the line
  always @(*) begin
    ack_wait_bad = 1'b0;
    evb_wait_bad = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      for (j = 0; j < ACK_ENTRIES; j = j + 1) begin
        if (ack_valid[j] && (`ACK_LINE(j) == `TRK_LINE(i))) begin
          if (wait_ack[i] && (ahead_ack[i] != j)) ack_wait_bad = 1'b1;
          if (wait_evb[i]) evb_wait_bad = 1'b1;
        end
        if (wait_ack[i] && (ahead_ack[i] == j) && ack_valid[j] &&
            (`ACK_LINE(j) != `TRK_LINE(i))) begin
          ack_wait_bad = 1'b1;
        end
      end
      for (j = 0; j < EVB_ENTRIES; j = j + 1) begin
        if (evb_valid[j] && (`EVB_LINE(j) == `TRK_LINE(i))) begin
          if (wait_ack[i]) ack_wait_bad = 1'b1;
          if (wait_evb[i] && (ahead_evb[i] != j)) evb_wait_bad = 1'b1;
        end
      end
      if (wait_evb[i] && !((evb_valid[ahead_evb[i]] && (`EVB_LINE(ahead_evb[i]) == `TRK_LINE(i))) ||
                           (evb_end_valid && (evb_end_id == ahead_evb[i])))) begin
        evb_wait_bad = 1'b1;
      end
    end
  end

  // Retirement notice
  // The retired tracker's line has no active tracker, and its ack and
  // eviction entries are the ones the notice names.
  always @(*) begin
    notice_bad = 1'b0;
    if (ret_done_valid) begin
      if (ent_valid[ret_done_id]) notice_bad = 1'b1;
      if (ret_done_ack &&
          !(ack_valid[ret_done_ack_id] && (`ACK_LINE(ret_done_ack_id) == notice_line))) begin
        notice_bad = 1'b1;
      end
      if (ret_done_evb &&
          !((evb_valid[ret_done_evb_id] && (`EVB_LINE(ret_done_evb_id) == notice_line)) ||
            (evb_end_valid && (evb_end_id == ret_done_evb_id)))) begin
        notice_bad = 1'b1;
      end
      for (i = 0; i < TRACKERS; i = i + 1) begin
        if (active[i] && (`TRK_LINE(i) == notice_line)) notice_bad = 1'b1;
      end
      for (i = 0; i < ACK_ENTRIES; i = i + 1) begin
        if (ack_valid[i] && (`ACK_LINE(i) == notice_line) &&
            !(ret_done_ack && (ret_done_ack_id == i))) begin
          notice_bad = 1'b1;
        end
      end
      for (i = 0; i < EVB_ENTRIES; i = i + 1) begin
        if (evb_valid[i] && (`EVB_LINE(i) == notice_line) &&
            !(ret_done_evb && (ret_done_evb_id == i))) begin
          notice_bad = 1'b1;
        end
      end
    end
  end

  // Shadows and ack-table needs
  always @(*) begin
    hold_bad   = 1'b0;
    to_ack_bad = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      // An entry that retires as its line is inserted keeps the flag for
      // one idle cycle, which nothing reads.
      if (ent_evb_hold_valid[i] && ent_valid[i]) begin
        if (!ent_past_d3[i] || lock_valid[i]) hold_bad = 1'b1;
        if (!((evb_valid[hold_id[i]] && (`EVB_LINE(hold_id[i]) == `TRK_LINE(i))) ||
              (evb_new_valid && (evb_new_id == hold_id[i]) && (evb_new_line == `TRK_LINE(i))))) begin
          hold_bad = 1'b1;
        end
      end
      if (ent_to_ack[i] && !(ent_valid[i] && ent_past_d3[i] && lock_valid[i])) to_ack_bad = 1'b1;
    end
  end

  // Age order is transitive over the busy entries
  always @(*) begin
    age_chain_bad = 1'b0;
    for (i = 0; i < TRACKERS; i = i + 1) begin
      for (j = 0; j < TRACKERS; j = j + 1) begin
        for (k = 0; k < TRACKERS; k = k + 1) begin
          if (ent_valid[i] && ent_valid[j] && ent_valid[k] && (i != k) &&
              `OLDER(i, j) && `OLDER(j, k) && !`OLDER(i, k)) begin
            age_chain_bad = 1'b1;
          end
        end
      end
    end
  end

  // Ack table and eviction buffer bookkeeping
  always @(*) begin
    ack_end_bad = (ack_room != !(&ack_valid));
    evb_end_bad = evb_end_valid && evb_valid[evb_end_id];
    offer_bad   = offer_valid && (offer_pick == {TRACKERS{1'b0}});
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (offer_valid && offer_pick[i] && !ready[i]) offer_bad = 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // property
      a_active_pair : assert (!active_pair);
      a_active_ack : assert (!active_ack);
      a_active_evb : assert (!active_evb);
      a_ack_pair : assert (!ack_pair);
      // holders
      a_ack_evb : assert (!ack_evb);
      a_evb_pair : assert (!evb_pair);
      // tails and waiters
      a_tail_idle : assert (!tail_idle);
      a_tail_pair : assert (!tail_pair);
      a_tail_missing : assert (!tail_missing);
      a_tail_waited : assert (!tail_waited);
      a_tail_youngest : assert (!tail_not_youngest);
      a_wait_kind : assert (!wait_kind_bad);
      a_trk_ahead : assert (!trk_ahead_bad);
      a_one_waiter : assert (!waiter_pair);
      a_ahead_older : assert (!ahead_not_older);
      a_ahead_next : assert (!ahead_not_next);
      a_active_oldest : assert (!active_not_oldest);
      a_head_oldest : assert (!head_not_oldest);
      a_ack_wait : assert (!ack_wait_bad);
      a_evb_wait : assert (!evb_wait_bad);
      a_notice : assert (!notice_bad);
      a_hold : assert (!hold_bad);
      a_to_ack : assert (!to_ack_bad);
      a_need_ack_past : assert ((ent_need_ack & ~(ent_valid & ent_past_d3)) == {TRACKERS{1'b0}});
      // bookkeeping
      a_age_total : assert (!age_order_bad);
      a_age_chain : assert (!age_chain_bad);
      a_ack_end : assert (!ack_end_bad);
      a_evb_end : assert (!evb_end_bad);
      a_offer_ready : assert (!offer_bad);
      a_one_state : assert (!state_broken);
      a_tracker_free : assert (tracker_free == !(&ent_valid));
      a_one_offer : assert ((offer_pick & (offer_pick - 1'b1)) == {TRACKERS{1'b0}});
      a_offer_set : assert (!offer_stale);
      a_in_pipe_is_issued : assert ((ent_in_pipe == in_history) && !issued_twice);
      a_line_kept : assert (line_kept == {TRACKERS{1'b1}});
      a_victim_not_in_flight : assert (victim_in_flight == {TRACKERS{1'b0}});
      h_alloc : assert (!alloc_broken);
    end
  end

endmodule

`undef TRK_LINE
`undef ACK_LINE
`undef EVB_LINE
`undef OLDER

// The issue-order flags come from the pipeline model u_pipe, which the
// common environment binds to the tracker.
bind bhn_tracker tracker_one_active_line_props #(
    .TRACKERS   (TRACKERS),
    .ACK_ENTRIES(ACK_ENTRIES),
    .EVB_ENTRIES(EVB_ENTRIES),
    .WAIT_W     (WAIT_W)
) u_one_active_props (
    .clk               (clk),
    .rst_n             (rst_n),
    .d3_valid          (d3_valid),
    .d3_replay         (d3_replay),
    .d3_need_ack       (d3_need_ack),
    .d3_lock           (d3_lock),
    .evb_valid         (evb_valid),
    .evb_line          (evb_line),
    .evb_new_valid     (evb_new_valid),
    .evb_new_id        (evb_new_id),
    .evb_new_line      (evb_new_line),
    .evb_end_valid     (evb_end_valid),
    .evb_end_id        (evb_end_id),
    .ent_valid         (ent_valid),
    .ent_parked        (ent_parked),
    .ent_in_pipe       (ent_in_pipe),
    .ent_past_d3       (ent_past_d3),
    .ent_tail          (ent_tail),
    .ent_line          (ent_line),
    .ent_wait_kind     (ent_wait_kind),
    .ent_wait_id       (ent_wait_id),
    .ent_to_ack        (ent_to_ack),
    .ent_evb_hold_valid(ent_evb_hold_valid),
    .ent_evb_hold_id   (ent_evb_hold_id),
    .lock_valid        (lock_valid),
    .ack_valid         (ack_valid),
    .ack_line          (ack_line),
    .ack_room          (ack_room),
    .ret_done_valid    (ret_done_valid),
    .ret_done_id       (ret_done_id),
    .ret_done_ack      (ret_done_ack),
    .ret_done_ack_id   (ret_done_ack_id),
    .ret_done_evb      (ret_done_evb),
    .ret_done_evb_id   (ret_done_evb_id),
    .older             (u_issue.u_age.older),
    .offer_pick        (u_issue.offer_pick_reg),
    .offer_valid       (u_issue.offer_valid_reg),
    .tracker_free      (u_alloc.tracker_free_reg),
    .ent_need_ack      ({
      g_entry[3].u_entry.need_ack_reg,
      g_entry[2].u_entry.need_ack_reg,
      g_entry[1].u_entry.need_ack_reg,
      g_entry[0].u_entry.need_ack_reg
    }),
    .ent_state         ({
      g_entry[3].u_entry.state_reg,
      g_entry[2].u_entry.state_reg,
      g_entry[1].u_entry.state_reg,
      g_entry[0].u_entry.state_reg
    }),
    .issued_twice      (u_pipe.issued_twice),
    .age_order_bad     (u_pipe.order_broken),
    .state_broken      (u_pipe.state_broken),
    .offer_stale       (u_pipe.offer_stale),
    .in_history        (u_pipe.in_history),
    .line_kept         (u_pipe.line_kept),
    .victim_in_flight  (u_pipe.victim_in_flight),
    .alloc_broken      (u_pipe.alloc_broken)
);
