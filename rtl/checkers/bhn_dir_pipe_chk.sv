// ============================================================================
// bhn_dir_pipe_chk.sv : directory pipeline interlock and result assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_dir_pipe_chk #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter DIR_BANKS   = 8
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             init_active,
    input wire                             d0_valid,
    input wire [         $clog2(SETS)-1:0] d0_set,
    input wire                             take_evict,
    input wire                             iss_valid,
    input wire                             iss_ready,
    input wire [     $clog2(TRACKERS)-1:0] iss_id,
    input wire                             d1_valid,
    input wire [         $clog2(SETS)-1:0] d1_set,
    input wire                             d2_valid,
    input wire [         $clog2(SETS)-1:0] d2_set,
    input wire                             d3_lookup,
    input wire [         $clog2(SETS)-1:0] d3_set,
    input wire                             d3_write,
    input wire                             d2_allocate,
    input wire                             d2_replay,
    input wire [                 WAYS-1:0] d2_victim,
    input wire [                 WAYS-1:0] d2_locked,
    input wire [                 WAYS-1:0] d2_pool,
    input wire                             d2_victim_valid,
    input wire [            WAYS*WAYS-1:0] d2_count_gt,
    input wire                             d3_valid,
    input wire                             d3_replay,
    input wire [     $clog2(TRACKERS)-1:0] d3_id,
    input wire                             evq_done_valid,
    input wire                             evq_done_ready,
    input wire                             evb_ins_valid,
    input wire                             evb_prev_insert,
    input wire [$clog2(EVB_ENTRIES+1)-1:0] evb_free_count,
    input wire                             evq_in_valid,
    input wire                             evq_in_ready,
    input wire [   $clog2(NUM_CORES)+55:0] evq_in_item,
    input wire                             rsp_evq_valid,
    input wire                             rsp_evq_ready,
    input wire [                     79:0] rsp_evq_flit,
    input wire [                 WAYS-1:0] d2_own_live,
    input wire [            NUM_CORES-1:0] d2_active,
    input wire                             abr_valid,
    input wire [            NUM_CORES-1:0] abr_cores,
    input wire [            NUM_CORES-1:0] abr_false,
    input wire [         `BHN_CAUSE_W-1:0] abr_cause,
    input wire                             d2_atomic_retry,
    input wire                             scr_valid,
    input wire                             scr_ready,
    input wire                             fl_valid,
    input wire                             fl_ready,
    input wire                             fl_done_valid,
    input wire                             fl_done_retry,
    input wire                             fl_done_evict,
    input wire                             d2_request,
    input wire                             d2_atomic,
    input wire                             d2_dma,
    input wire                             d2_invalidate,
    input wire                             d2_req_active,
    input wire [    $clog2(NUM_CORES)-1:0] d2_src,
    input wire [                 WAYS-1:0] d2_hit,
    input wire                             d2_insert,
    input wire                             d2_write,
    input wire [                      2:0] d2_op,
    input wire [                 WAYS-1:0] d2_target,
    input wire                             d2_entry_empty,
    input wire                             d2_need_ack,
    input wire                             d2_lock,
    input wire [        `BHN_STATUS_W-1:0] d2_status,
    input wire [                 WAYS-1:0] d2_poisoned,
    input wire                             d2_poison_miss,
    input wire                             d2_abort_any,
    input wire [         `BHN_CAUSE_W-1:0] d2_abort_cause,
    input wire                             d2_overflow,
    input wire [            NUM_CORES-1:0] d2_holders,
    input wire                             d2_spec_read,
    input wire                             d2_spec_rd_set,
    input wire [         $clog2(SETS)-1:0] iss_set,
    input wire [          `BHN_LINE_W-1:0] evb_ins_line,
    input wire [          `BHN_LINE_W-1:0] d3_line,
    input wire                             d3_flush,
    input wire                             d3_cancel,
    input wire                             d3_write_decided,
    input wire                             d3_touch,
    input wire                             d3_patrol,
    input wire                             reoffer_push,
    input wire                             reoffer_room,
    input wire                             pat_valid,
    input wire                             pat_ready,
    input wire                             pat_done_valid,
    input wire                             scr_done_valid
);

  localparam SET_W = $clog2(SETS);
  localparam EVB_CNT_W = $clog2(EVB_ENTRIES + 1);
  localparam [31:0] BANK_MASK_WORD = DIR_BANKS - 1;
  localparam [SET_W-1:0] BANK_MASK = BANK_MASK_WORD[SET_W-1:0];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Interlock
  // ==========================================================================
  set_d1_d2 :
  assert property (d1_valid && d2_valid |-> d1_set != d2_set)
  else $error("one set in D1 and D2");

  set_d1_d3 :
  assert property (d1_valid && d3_lookup |-> d1_set != d3_set)
  else $error("one set in D1 and D3");

  set_d2_d3 :
  assert property (d2_valid && d3_lookup |-> d2_set != d3_set)
  else $error("one set in D2 and D3");

  issue_set_free :
  assert property (iss_valid && iss_ready |->
      !(d1_valid && d1_set == iss_set) && !(d2_valid && d2_set == iss_set) &&
      !(d3_lookup && d3_set == iss_set))
  else $error("tracker lookup issued for a set in flight");

  victim_from_d3 :
  assert property (evb_ins_valid |-> d3_lookup && evb_ins_line[3+:SET_W] == d3_set)
  else $error("victim not of the set in D3");

  victim_not_own_line :
  assert property (evb_ins_valid && !d3_flush |-> evb_ins_line != d3_line)
  else $error("victim is the line of its own lookup");

  bank_read_write :
  assert property (d0_valid && d3_write |-> ((d0_set ^ d3_set) & BANK_MASK) != '0)
  else $error("D0 reads the bank D3 writes");

  init_blocks_lookups :
  assert property (init_active |-> !d0_valid && !iss_ready)
  else $error("lookup during initialization");

  // ==========================================================================
  // Victims and the eviction buffer
  // ==========================================================================
  victim_unlocked :
  assert property (d2_valid && d2_allocate && !d2_replay |-> (d2_victim & d2_locked) == '0)
  else $error("locked way chosen as victim");

  victim_one_hot :
  assert property (d2_valid && d2_allocate && !d2_replay |-> $onehot(d2_victim))
  else $error("victim not one way");

  // Sharer count compare
  logic            count_gt_ordered;
  logic [WAYS-1:0] victim_above;

  always_comb begin
    count_gt_ordered = 1'b1;
    victim_above     = '0;
    for (int more_way = 0; more_way < WAYS; more_way++) begin
      if (d2_victim[more_way]) begin
        victim_above = victim_above | d2_count_gt[more_way*WAYS+:WAYS];
      end
      for (int less_way = 0; less_way < WAYS; less_way++) begin
        if (d2_count_gt[more_way*WAYS+less_way]
            && ((more_way == less_way) || d2_count_gt[less_way*WAYS+more_way])) begin
          count_gt_ordered = 1'b0;
        end
      end
    end
  end

  count_gt_order :
  assert property (d2_valid |-> count_gt_ordered)
  else $error("sharer count compare matrix not antisymmetric");

  victim_fewest_sharers :
  assert property (d2_valid && d2_allocate && !d2_replay && d2_victim_valid
                   |-> (victim_above & d2_pool) == '0)
  else $error("victim has more sharers than another candidate");

  victim_not_own :
  assert property (d2_valid && d2_allocate && !d2_replay |-> (d2_victim & d2_own_live) == '0)
  else $error("victim carries the requester's own live bits");

  // The free count seen in D2 must exceed the insertions it has not yet counted.
  wire [EVB_CNT_W-1:0] evb_flight;

  assign evb_flight = {{(EVB_CNT_W - 1) {1'b0}}, evb_ins_valid}
      + {{(EVB_CNT_W - 1) {1'b0}}, evb_prev_insert};

  evb_not_overfilled :
  assert property (evb_ins_valid |-> $past(evb_free_count) > $past(evb_flight))
  else $error("eviction buffer overfilled");

  // ==========================================================================
  // One result per lookup
  // ==========================================================================
  issue_has_result :
  assert property (iss_valid && iss_ready |-> ##3 d3_valid && d3_id == $past(iss_id, 3))
  else $error("issued lookup without its D3 result");

  result_was_issued :
  assert property (d3_valid |-> $past(iss_valid && iss_ready, 3))
  else $error("D3 result without an issue");

  evict_has_result :
  assert property (take_evict |-> ##3 evq_done_valid || reoffer_push)
  else $error("Evict lookup neither completed nor offered again");

  reoffer_has_room :
  assert property (reoffer_push |-> reoffer_room)
  else $error("cancelled Evict lost, re-offer queue full");

  evict_result_was_issued :
  assert property (evq_done_valid |-> $past(take_evict, 3))
  else $error("Evict completion without a lookup");

  completion_slot_free :
  assert property (evq_done_valid |-> evq_done_ready)
  else $error("Evict completion queue full");

  // ==========================================================================
  // Abort requests
  // ==========================================================================
  // Live cores at D3
  logic [NUM_CORES-1:0] d3_active;
  logic                 d3_atomic_retry;

  // An atomic that looks up again keeps its cores but drops its abort request.
  always_ff @(posedge clk) begin
    d3_active       <= d2_active;
    d3_atomic_retry <= d2_valid && d2_atomic_retry;
  end

  abort_only_live :
  assert property (abr_valid |-> abr_cores != '0 && (abr_cores & ~d3_active) == '0)
  else $error("abort request for a core not live in the lookup's snapshot");

  // A cancelled lookup keeps its decided cores but sends no abort
  abort_valid_matches :
  assert property (d3_lookup && !d3_atomic_retry && !d3_cancel |-> abr_valid == (abr_cores != '0))
  else $error("abort request flag does not match its cores");

  abort_false_subset :
  assert property (abr_valid |-> (abr_false & ~abr_cores) == '0)
  else $error("false abort outside the aborted cores");

  // Causes the abort engine encodes
  localparam [`BHN_CAUSE_W-1:0] CAUSE_CONFLICT = `BHN_CAUSE_CONFLICT;
  localparam [`BHN_CAUSE_W-1:0] CAUSE_CAPACITY = `BHN_CAUSE_CAPACITY;
  localparam [`BHN_CAUSE_W-1:0] CAUSE_ATOMIC = `BHN_CAUSE_ATOMIC;
  localparam [`BHN_CAUSE_W-1:0] CAUSE_DMA = `BHN_CAUSE_DMA;

  abort_cause_encoded :
  assert property (d2_valid && d2_abort_any |-> d2_abort_cause inside
                   {CAUSE_CONFLICT, CAUSE_CAPACITY, CAUSE_ATOMIC, CAUSE_DMA})
  else $error("lookup raised an abort cause the abort engine does not encode");

  // ==========================================================================
  // Far atomics and DMA
  // ==========================================================================
  localparam [2:0] ENC_KEEP = 3'd0;
  localparam [2:0] ENC_OWNER = 3'd1;
  localparam [2:0] ENC_CLEAR = 3'd4;
  localparam [`BHN_STATUS_W-1:0] STATUS_OK = `BHN_ST_OK;
  localparam [`BHN_STATUS_W-1:0] STATUS_FAIL = `BHN_ST_FAIL;
  localparam [`BHN_STATUS_W-1:0] STATUS_ERR = `BHN_ST_ERR;

  logic [NUM_CORES-1:0] d2_src_bit;
  logic                 d2_no_line;
  logic                 d2_atomic_fails;
  logic                 d2_way_emptied;

  assign d2_src_bit      = {{(NUM_CORES - 1) {1'b0}}, 1'b1} << d2_src;
  assign d2_no_line      = d2_valid && d2_request && (d2_atomic || d2_invalidate || d2_dma);
  assign d2_atomic_fails = d2_valid && d2_request && d2_atomic && d2_req_active;
  assign d2_way_emptied  = d2_op == ENC_CLEAR || (d2_op == ENC_KEEP && d2_entry_empty);

  atomic_dma_no_way :
  assert property (d2_no_line |-> !d2_allocate && !d2_replay && !d2_insert)
  else $error("atomic or DMA lookup allocated, replayed or evicted");

  atomic_dma_no_ack :
  assert property (d2_no_line |-> !d2_need_ack && !d2_lock)
  else $error("atomic or DMA lookup expects CompAck or locks its way");

  dma_never_fails :
  assert property (d2_valid && d2_request && d2_dma
                   |-> (d2_status == STATUS_OK) || (d2_status == STATUS_ERR && d2_poison_miss))
  else $error("DMA lookup answered with a failure");

  dma_aborts_with_dma :
  assert property (d2_valid && d2_request && d2_dma && d2_abort_any |-> d2_abort_cause == CAUSE_DMA)
  else $error("DMA lookup aborted a holder with a cause other than DMA");

  // An atomic behind an abort of its own core looks up again and raises no
  // abort, and an ATOMIC request never names a core that one of the two
  // requests before it named.
  logic [NUM_CORES-1:0] abr_prev_1;
  logic [NUM_CORES-1:0] abr_prev_2;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abr_prev_1 <= '0;
      abr_prev_2 <= '0;
    end else begin
      abr_prev_1 <= abr_valid ? abr_cores : '0;
      abr_prev_2 <= abr_prev_1;
    end
  end

  atomic_retry_only_failing :
  assert property (d2_valid && d2_atomic_retry |-> d2_atomic_fails)
  else $error("atomic looked up again although its core was not live");

  atomic_retry_no_abort :
  assert property (d2_valid && d2_atomic_retry |=> !abr_valid)
  else $error("atomic looked up again and still raised an abort");

  atomic_abort_first :
  assert property (abr_valid && abr_cause == CAUSE_ATOMIC
                   |-> (abr_cores & (abr_prev_1 | abr_prev_2)) == '0)
  else $error("ATOMIC abort requested behind an abort of the same core");

  atomic_active_fails :
  assert property (d2_atomic_fails |-> d2_status == STATUS_FAIL && d2_abort_any
                   && d2_abort_cause == CAUSE_ATOMIC && !d2_write)
  else $error("atomic of an active core did not fail with cause ATOMIC");

  // The abort cores of a lookup are formed in D3
  logic                 d3_atomic_fails;
  logic [NUM_CORES-1:0] d3_src_bit;

  always_ff @(posedge clk) begin
    d3_atomic_fails <= d2_atomic_fails;
    d3_src_bit      <= d2_src_bit;
  end

  atomic_aborts_alone :
  assert property (d3_atomic_fails |-> abr_cores == d3_src_bit)
  else $error("atomic of an active core aborted other cores");

  // A hit way is cleared, unless a dropped writer has already left it empty.
  invalidate_hit_clears :
  assert property (d2_no_line && d2_invalidate && !d2_atomic_fails && d2_hit != '0
                   |-> d2_write && d2_target == d2_hit && d2_way_emptied)
  else $error("atomic or DMA write hit did not leave the way I");

  dma_read_keeps_or_clears :
  assert property (d2_no_line && !d2_invalidate && d2_write |-> d2_target == d2_hit && d2_way_emptied)
  else $error("DMA read wrote anything but an empty way");

  // ==========================================================================
  // Overflow
  // ==========================================================================
  overflow_reader_named :
  assert property (d2_valid && d2_request && d2_op == ENC_OWNER && d2_hit != '0 && d2_overflow
                   && d2_spec_rd_set && !d2_spec_read |-> (d2_holders & d2_src_bit) != '0)
  else $error("overflow reader bit kept for a new owner that the entry did not name");

  // ==========================================================================
  // Poisoned ways
  // ==========================================================================
  poisoned_never_hits :
  assert property (d2_valid |-> (d2_hit & d2_poisoned) == '0)
  else $error("poisoned way hit");

  poisoned_only_cleared :
  assert property (d2_valid && d2_write && (d2_target & d2_poisoned) != '0
                   |-> d2_op == ENC_CLEAR && !d2_insert && !d2_allocate)
  else $error("poisoned way written other than by a flush to I");

  poisoned_miss_no_change :
  assert property (d2_valid && d2_request && d2_poison_miss
                   |-> !d2_write && !d2_insert && !d2_allocate && !d2_lock && !d2_need_ack)
  else $error("miss beside a poisoned way changed the directory");

  // ==========================================================================
  // Scrub visits and flush lookups
  // ==========================================================================
  scrub_taken_when_asked :
  assert property (scr_ready |-> scr_valid)
  else $error("scrub visit taken without a request");

  flush_taken_when_asked :
  assert property (fl_ready |-> fl_valid)
  else $error("flush lookup taken without a request");

  flush_has_result :
  assert property (fl_valid && fl_ready |-> ##3 fl_done_valid)
  else $error("flush lookup without its result");

  flush_result_was_taken :
  assert property (fl_done_valid |-> $past(fl_valid && fl_ready, 3))
  else $error("flush result without a lookup");

  flush_result_one_kind :
  assert property (fl_done_valid |-> !(fl_done_retry && fl_done_evict))
  else $error("flush result both retried and evicted");

  flush_evicts_through_buffer :
  assert property (fl_done_valid && fl_done_evict |-> evb_ins_valid)
  else $error("flushed way not sent to the eviction buffer");

  one_source_per_slot :
  assert property ($onehot0({take_evict, iss_valid && iss_ready, scr_ready, fl_ready, pat_ready}))
  else $error("two sources took one lookup slot");

  // ==========================================================================
  // Patrol visits and cancelled lookups
  // ==========================================================================
  patrol_taken_when_asked :
  assert property (pat_ready |-> pat_valid)
  else $error("patrol visit taken without a request");

  patrol_has_result :
  assert property (pat_ready |-> ##3 pat_done_valid)
  else $error("patrol visit without its result");

  scrub_has_result :
  assert property (scr_ready |-> ##3 scr_done_valid)
  else $error("scrub visit without its result");

  patrol_writes_nothing :
  assert property (d3_lookup && d3_patrol && !d3_cancel |-> !d3_write)
  else $error("patrol visit wrote a row without an error");

  cancel_writes_row :
  assert property (d3_lookup && d3_cancel |-> d3_write && !d3_write_decided)
  else $error("cancelled lookup did not write its corrected row alone");

  cancel_no_side_effects :
  assert property (d3_lookup && d3_cancel |-> !d3_touch && !evb_ins_valid && !abr_valid
                   && !evq_done_valid)
  else $error("cancelled lookup touched, evicted, aborted or completed");

  cancel_replays :
  assert property (d3_valid && d3_cancel |-> d3_replay)
  else $error("cancelled request not replayed");

  cancel_flush_retries :
  assert property (fl_done_valid && d3_cancel |-> fl_done_retry && !fl_done_evict)
  else $error("cancelled flush not retried");

  // ==========================================================================
  // Evict request and completion handshakes
  // ==========================================================================
  evict_request_held :
  assert property (evq_in_valid && !evq_in_ready |=> evq_in_valid && $stable(evq_in_item))
  else $error("Evict request withdrawn or changed before it was taken");

  rsp_held :
  assert property (rsp_evq_valid && !rsp_evq_ready |=> rsp_evq_valid && $stable(rsp_evq_flit))
  else $error("Evict completion dropped or changed before it was taken");

endmodule

bind bhn_dir_pipe bhn_dir_pipe_chk #(
    .NUM_CORES  (NUM_CORES),
    .SETS       (SETS),
    .WAYS       (WAYS),
    .TRACKERS   (TRACKERS),
    .EVB_ENTRIES(EVB_ENTRIES),
    .DIR_BANKS  (DIR_BANKS)
) u_dir_pipe_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_active     (init_active),
    .d0_valid        (d0_valid),
    .d0_set          (d0_set),
    .take_evict      (take_evict),
    .iss_valid       (iss_valid),
    .iss_ready       (iss_ready),
    .iss_id          (iss_id),
    .d1_valid        (d1_valid_reg),
    .d1_set          (d1_set),
    .d2_valid        (d2_valid_reg),
    .d2_set          (d2_set),
    .d3_lookup       (d3_valid_reg),
    .d3_set          (d3_set),
    .d3_write        (d3_row_write_reg),
    .d2_allocate     (u_decide.allocate),
    .d2_replay       (replay),
    .d2_victim       (u_decide.victim_choice),
    .d2_locked       (d2_locked_reg),
    .d2_pool         (u_decide.u_victim.pool),
    .d2_victim_valid (u_decide.victim_valid),
    .d2_count_gt     (d2_count_gt_reg),
    .d3_valid        (d3_valid),
    .d3_replay       (d3_replay),
    .d3_id           (d3_id),
    .evq_done_valid  (evq_done_valid),
    .evq_done_ready  (u_evict_queue.done_ready),
    .evb_ins_valid   (evb_ins_valid),
    .evb_prev_insert (d4_insert_reg),
    .evb_free_count  (evb_free_count),
    .evq_in_valid    (evq_in_valid),
    .evq_in_ready    (evq_in_ready),
    .evq_in_item     ({evq_in_src, evq_in_tag, evq_in_addr}),
    .rsp_evq_valid   (rsp_evq_valid),
    .rsp_evq_ready   (rsp_evq_ready),
    .rsp_evq_flit    (rsp_evq_flit),
    .d2_own_live     (d2_own_live_reg),
    .d2_active       (d2_active_reg),
    .abr_valid       (abr_valid),
    .abr_cores       (abr_cores),
    .abr_false       (abr_false),
    .abr_cause       (abr_cause),
    .d2_atomic_retry (atomic_retry),
    .scr_valid       (scr_valid),
    .scr_ready       (scr_ready),
    .fl_valid        (fl_valid),
    .fl_ready        (fl_ready),
    .fl_done_valid   (fl_done_valid),
    .fl_done_retry   (fl_done_retry),
    .fl_done_evict   (fl_done_evict),
    .d2_request      (u_decide.request),
    .d2_atomic       (u_decide.atomic),
    .d2_dma          (u_decide.dma_request),
    .d2_invalidate   (u_decide.invalidate),
    .d2_req_active   (u_decide.req_active),
    .d2_src          (d2_src_reg),
    .d2_hit          (d2_hit_reg),
    .d2_insert       (insert),
    .d2_write        (write),
    .d2_op           (op),
    .d2_target       (target),
    .d2_entry_empty  (entry_chosen == '0),
    .d2_need_ack     (need_ack),
    .d2_lock         (lock),
    .d2_status       (status),
    .d2_poisoned     (u_decide.poisoned),
    .d2_poison_miss  (u_decide.poisoned_miss),
    .d2_abort_any    (abort_any),
    .d2_abort_cause  (abort_cause),
    .d2_overflow     (u_decide.hit_overflow),
    .d2_holders      (u_decide.hit_holders),
    .d2_spec_read    (u_decide.tx_read_shared || u_decide.tx_reg_read),
    .d2_spec_rd_set  (spec_rd_set),
    .iss_set         (iss_addr[9+:SET_W]),
    .evb_ins_line    (evb_ins_line),
    .d3_line         (d3_addr_reg[6+:`BHN_LINE_W]),
    .d3_flush        (d3_flush_reg),
    .d3_cancel       (d3_cancel_reg),
    .d3_write_decided(d3_write_reg),
    .d3_touch        (d3_touch_reg),
    .d3_patrol       (d3_patrol_reg),
    .reoffer_push    (reoffer_push),
    .reoffer_room    (reoffer_room),
    .pat_valid       (pat_valid),
    .pat_ready       (pat_ready),
    .pat_done_valid  (pat_done_valid),
    .scr_done_valid  (scr_done_valid)
);
