// ============================================================================
// bhn_tracker.v : transaction trackers, hazard CAM, ack table, grants
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker #(
    parameter NUM_CORES     = 64,
    parameter SETS          = 2048,
    parameter WAYS          = 16,
    parameter TRACKERS      = 64,
    parameter RQ_ENTRIES    = 64,
    parameter ACK_ENTRIES   = 16,
    parameter EVB_ENTRIES   = 8,
    parameter WBB_LINES     = 16,
    parameter DIR_BANKS     = 8,
    parameter GRANT_COUNT_W = 8,
    parameter RETRY_DEPTH   = 4,
    parameter DMA_ENTRIES   = 4
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // ------------------------------------------------------------------------
    // Requests from ingress
    // ------------------------------------------------------------------------
    input  wire                                                     trk_req_valid,
    output wire                                                     trk_req_ready,
    input  wire [                                    `BHN_RC_W-1:0] trk_req_class,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] trk_req_src,
    input  wire [                                    NUM_CORES-1:0] trk_req_src_hot,
    input  wire [                                   `BHN_TAG_W-1:0] trk_req_tag,
    input  wire [                                  `BHN_ADDR_W-1:0] trk_req_addr,
    input  wire                                                     trk_req_granted,
    input  wire [                                              2:0] trk_req_atomic_op,
    input  wire                                                     crt_valid,
    output wire                                                     crt_ready,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] crt_src,
    input  wire                                                     dma_req_valid,
    output wire                                                     dma_req_ready,
    input  wire                                                     dma_req_write,
    input  wire                                                     dma_req_full,
    input  wire [((DMA_ENTRIES > 1) ? $clog2(DMA_ENTRIES) : 1)-1:0] dma_req_entry,
    input  wire [                                  `BHN_ADDR_W-1:0] dma_req_addr,
    input  wire                                                     cack_valid,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] cack_src,
    input  wire [                                  `BHN_LINE_W-1:0] cack_line,
    // ------------------------------------------------------------------------
    // Responses to egress
    // ------------------------------------------------------------------------
    output wire                                                     rsp_trk_valid,
    input  wire                                                     rsp_trk_ready,
    output wire [                                   `BHN_RSP_W-1:0] rsp_trk_flit,
    // ------------------------------------------------------------------------
    // Directory pipeline
    // ------------------------------------------------------------------------
    output wire                                                     iss_valid,
    input  wire                                                     iss_ready,
    output wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] iss_id,
    output wire [                                    `BHN_RC_W-1:0] iss_class,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] iss_src,
    output wire [                                  `BHN_ADDR_W-1:0] iss_addr,
    // Only the bank of the set in D1 is read, because the offer is chosen a
    // cycle ahead. The pipeline refuses an offer whose set is in D1 to D3.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                              2:0] blk_set_valid,
    input  wire [            3*((SETS > 1) ? $clog2(SETS) : 1)-1:0] blk_set,
    input  wire                                                     blk_bank_valid,
    input  wire [    ((DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1)-1:0] blk_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                     d3_valid,
    input  wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] d3_id,
    input  wire                                                     d3_replay,
    input  wire                                                     d3_fail,
    input  wire [              ((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] d3_way,
    input  wire [                                              2:0] d3_snp_op,
    input  wire                                                     d3_snp_valid,
    input  wire [                                    NUM_CORES-1:0] d3_snp_tgt,
    // The data source follows from the request class and the snoop result,
    // so these three D3 fields are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] d3_owner,
    input  wire                                                     d3_data_mem,
    input  wire                                                     d3_data_none,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                     d3_need_wbl,
    input  wire [                                              1:0] d3_grant,
    input  wire [                                              1:0] d3_status,
    input  wire                                                     d3_wb_accept,
    input  wire                                                     d3_need_ack,
    input  wire                                                     d3_lock,
    output wire [                                     TRACKERS-1:0] lock_valid,
    output wire [     TRACKERS*((SETS > 1) ? $clog2(SETS) : 1)-1:0] lock_set,
    output wire [     TRACKERS*((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] lock_way,
    output wire [                                  ACK_ENTRIES-1:0] alock_valid,
    output wire [  ACK_ENTRIES*((SETS > 1) ? $clog2(SETS) : 1)-1:0] alock_set,
    output wire [  ACK_ENTRIES*((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] alock_way,
    // ------------------------------------------------------------------------
    // Snoop unit
    // ------------------------------------------------------------------------
    output wire                                                     snp_cmd_valid,
    input  wire                                                     snp_cmd_ready,
    output wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snp_cmd_id,
    output wire [                                              2:0] snp_cmd_op,
    output wire [                                    NUM_CORES-1:0] snp_cmd_tgt,
    output wire [                                  `BHN_ADDR_W-1:0] snp_cmd_addr,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] snp_cmd_rq_node,
    output wire [                                   `BHN_TAG_W-1:0] snp_cmd_rq_tag,
    output wire                                                     snp_cmd_dirty_ok,
    input  wire                                                     snp_done_valid,
    input  wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snp_done_id,
    input  wire                                                     snp_done_fwd,
    input  wire                                                     snp_done_dirty,
    input  wire [                                  EVB_ENTRIES-1:0] evb_valid,
    input  wire [                      EVB_ENTRIES*`BHN_LINE_W-1:0] evb_line,
    input  wire                                                     evb_new_valid,
    input  wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_new_id,
    input  wire [                                  `BHN_LINE_W-1:0] evb_new_line,
    input  wire                                                     evb_end_valid,
    input  wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_end_id,
    // ------------------------------------------------------------------------
    // Memory port and transfer unit
    // ------------------------------------------------------------------------
    output wire                                                     mrd_valid,
    input  wire                                                     mrd_ready,
    output wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] mrd_id,
    output wire [                                  `BHN_LINE_W-1:0] mrd_line,
    input  wire                                                     mrd_done_valid,
    input  wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] mrd_done_id,
    input  wire                                                     mrd_done_err,
    output wire                                                     wbl_req_valid,
    input  wire                                                     wbl_req_ready,
    output wire [                                  `BHN_LINE_W-1:0] wbl_req_line,
    input  wire [    ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] wbl_idx,
    output wire                                                     wbl_rel_valid,
    output wire [    ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] wbl_rel_idx,
    output wire                                                     steer_valid,
    output wire                                                     steer_opnd,
    output wire [                                   `BHN_TAG_W-1:0] steer_tag,
    output wire [    ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] steer_wbl,
    output wire [                                  `BHN_LINE_W-1:0] steer_line,
    input  wire                                                     dat_done_valid,
    input  wire [                                   `BHN_TAG_W-1:0] dat_done_tag,
    output wire                                                     snd_valid,
    input  wire                                                     snd_ready,
    output wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snd_id,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] snd_node,
    output wire [                                   `BHN_TAG_W-1:0] snd_tag,
    output wire [                                 `BHN_STATE_W-1:0] snd_state,
    output wire [                                `BHN_STATUS_W-1:0] snd_status,
    input  wire                                                     snd_done_valid,
    input  wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snd_done_id,
    output wire                                                     lop_valid,
    input  wire                                                     lop_ready,
    output wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] lop_id,
    output wire [                                              1:0] lop_kind,
    output wire                                                     lop_err,
    output wire [                                              2:0] lop_aop,
    output wire [                                              2:0] lop_word,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] lop_node,
    output wire [                                   `BHN_TAG_W-1:0] lop_tag,
    output wire [    ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] lop_wbl,
    input  wire                                                     lop_done_valid,
    input  wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] lop_done_id,
    // ------------------------------------------------------------------------
    // Error log and counters
    // ------------------------------------------------------------------------
    output wire                                                     err_valid,
    output wire [                                              3:0] err_code,
    output wire [                                  `BHN_NODE_W-1:0] err_node,
    output wire [                                              1:0] err_chan,
    output wire [                                  `BHN_ADDR_W-1:0] err_addr,
    output wire                                                     cnt_fill,
    output wire                                                     cnt_retry
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam SET_W = (SETS > 1) ? $clog2(SETS) : 1;
  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam ACK_W = (ACK_ENTRIES > 1) ? $clog2(ACK_ENTRIES) : 1;
  localparam EVB_W = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1;
  localparam WBL_W = (WBB_LINES > 1) ? $clog2(WBB_LINES) : 1;
  localparam BANK_W = (DIR_BANKS > 1) ? $clog2(DIR_BANKS) : 1;
  localparam WAIT_W = (TRK_W > ACK_W) ? ((TRK_W > EVB_W) ? TRK_W : EVB_W) :
      ((ACK_W > EVB_W) ? ACK_W : EVB_W);
  localparam LINE_W = `BHN_LINE_W;
  localparam RES_W = $clog2(TRACKERS + RQ_ENTRIES + 1);
  localparam QCNT_W = $clog2(RQ_ENTRIES + 1);

  // ==========================================================================
  // Entry signals
  // ==========================================================================
  wire [              TRACKERS-1:0] ent_valid;
  wire [              TRACKERS-1:0] ent_held;
  wire [              TRACKERS-1:0] ent_tail;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              TRACKERS-1:0] ent_parked;
  wire [              TRACKERS-1:0] ent_in_pipe;
  wire [              TRACKERS-1:0] ent_past_d3;
  wire [            2*TRACKERS-1:0] ent_wait_kind;
  wire [       WAIT_W*TRACKERS-1:0] ent_wait_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    `BHN_RC_W*TRACKERS-1:0] ent_class;
  wire [       CORE_W*TRACKERS-1:0] ent_src;
  wire [   `BHN_TAG_W*TRACKERS-1:0] ent_tag;
  wire [  `BHN_ADDR_W*TRACKERS-1:0] ent_addr;
  wire [            3*TRACKERS-1:0] ent_aop;
  wire [       LINE_W*TRACKERS-1:0] ent_line;
  wire [              TRACKERS-1:0] ent_req_iss;
  wire [              TRACKERS-1:0] ent_iss_park;
  wire [              TRACKERS-1:0] ent_req_mrd;
  wire [              TRACKERS-1:0] ent_req_wbl;
  wire [              TRACKERS-1:0] ent_wbl_steer;
  wire [              TRACKERS-1:0] ent_req_opnd;
  wire [              TRACKERS-1:0] ent_req_lop;
  wire [              TRACKERS-1:0] ent_req_snp;
  wire [              TRACKERS-1:0] ent_req_snd;
  wire [              TRACKERS-1:0] ent_want_snd;
  wire [              TRACKERS-1:0] ent_req_rsp;
  wire [              TRACKERS-1:0] ent_req_ret;
  wire [              TRACKERS-1:0] ent_to_ack;
  wire [              TRACKERS-1:0] ent_evb_hold_valid;
  wire [        EVB_W*TRACKERS-1:0] ent_evb_hold_id;
  wire [              TRACKERS-1:0] ent_cack_match;
  wire [              TRACKERS-1:0] ent_filled;
  wire [              TRACKERS-1:0] ent_lock;
  wire [        WAY_W*TRACKERS-1:0] ent_way;
  wire [        WBL_W*TRACKERS-1:0] ent_wbl;
  wire [              TRACKERS-1:0] ent_need_wbl;
  wire [            3*TRACKERS-1:0] ent_snp_op;
  wire [    NUM_CORES*TRACKERS-1:0] ent_snp_tgt;
  wire [ `BHN_STATE_W*TRACKERS-1:0] ent_grant_state;
  wire [              TRACKERS-1:0] ent_rd_err;
  wire [              TRACKERS-1:0] ent_op_err;
  wire [`BHN_RSP_OP_W*TRACKERS-1:0] ent_rsp_op;
  wire [`BHN_STATUS_W*TRACKERS-1:0] ent_rsp_status;
  wire [ `BHN_STATE_W*TRACKERS-1:0] ent_rsp_state;

  // ==========================================================================
  // Allocation, reservations and credit grants
  // ==========================================================================
  wire                              alloc_fire;
  wire [              TRACKERS-1:0] alloc_vec;
  wire [              TRACKERS-1:0] free_pick;
  wire [             `BHN_RC_W-1:0] alloc_class;
  wire [                CORE_W-1:0] alloc_src;
  wire [            `BHN_TAG_W-1:0] alloc_tag;
  wire [           `BHN_ADDR_W-1:0] alloc_addr;
  wire [                       2:0] alloc_aop;
  wire [              3*LINE_W-1:0] alloc_lines;
  wire [                       2:0] alloc_selects;
  wire                              ans_valid;
  wire                              ans_pop;
  wire [         `BHN_RSP_OP_W-1:0] ans_op;
  wire [         `BHN_STATUS_W-1:0] ans_status;
  wire [                CORE_W-1:0] ans_src;
  wire [            `BHN_TAG_W-1:0] ans_tag;
  wire [           `BHN_ADDR_W-1:0] ans_addr;
  wire                              grant_valid;
  wire                              grant_pop;
  wire [                CORE_W-1:0] grant_core;
  wire                              req_error;
  wire [                       3:0] req_error_code;
  wire                              crt_error;
  wire                              req_err_busy;
  wire                              crt_err_busy;
  wire                              ret_fire;
  wire [              TRACKERS-1:0] ret_grant_vec;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                 RES_W-1:0] free_count;
  wire [                 RES_W-1:0] res_total;
  wire [                QCNT_W-1:0] queue_count;
  wire                              queue_push;
  wire                              queue_pop;
  wire                              queue_full;
  wire                              retry;
  wire                              open_to_all;
  wire                              answer;
  wire                              rq_full;
  wire                              gq_head_valid;
  wire [         GRANT_COUNT_W-1:0] gq_head_count;
  wire                              gq_owe_saturated;
  wire                              gq_head_dma;
  wire                              dma_take;
  wire                              dma_refuse;
  wire                              dma_owe;
  wire                              dma_queued;
  wire                              dma_reserved;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;

  bhn_tracker_alloc #(
      .NUM_CORES    (NUM_CORES),
      .TRACKERS     (TRACKERS),
      .RQ_ENTRIES   (RQ_ENTRIES),
      .GRANT_COUNT_W(GRANT_COUNT_W),
      .RETRY_DEPTH  (RETRY_DEPTH),
      .DMA_ENTRIES  (DMA_ENTRIES)
  ) u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .trk_req_valid    (trk_req_valid),
      .trk_req_ready    (trk_req_ready),
      .trk_req_class    (trk_req_class),
      .trk_req_src      (trk_req_src),
      .trk_req_src_hot  (trk_req_src_hot),
      .trk_req_tag      (trk_req_tag),
      .trk_req_addr     (trk_req_addr),
      .trk_req_granted  (trk_req_granted),
      .trk_req_atomic_op(trk_req_atomic_op),
      .dma_req_valid    (dma_req_valid),
      .dma_req_ready    (dma_req_ready),
      .dma_req_write    (dma_req_write),
      .dma_req_full     (dma_req_full),
      .dma_req_entry    (dma_req_entry),
      .dma_req_addr     (dma_req_addr),
      .crt_valid        (crt_valid),
      .crt_ready        (crt_ready),
      .crt_src          (crt_src),
      .req_err_busy     (req_err_busy),
      .crt_err_busy     (crt_err_busy),
      .ent_valid        (ent_valid),
      .ret_fire         (ret_fire),
      .ret_vec          (ret_grant_vec),
      .alloc_fire       (alloc_fire),
      .alloc_vec        (alloc_vec),
      .free_pick        (free_pick),
      .alloc_class      (alloc_class),
      .alloc_src        (alloc_src),
      .alloc_tag        (alloc_tag),
      .alloc_addr       (alloc_addr),
      .alloc_aop        (alloc_aop),
      .alloc_lines      (alloc_lines),
      .alloc_selects    (alloc_selects),
      .ans_valid        (ans_valid),
      .ans_pop          (ans_pop),
      .ans_op           (ans_op),
      .ans_status       (ans_status),
      .ans_src          (ans_src),
      .ans_tag          (ans_tag),
      .ans_addr         (ans_addr),
      .grant_valid      (grant_valid),
      .grant_pop        (grant_pop),
      .grant_core       (grant_core),
      .req_error        (req_error),
      .req_error_code   (req_error_code),
      .crt_error        (crt_error),
      .cnt_retry        (cnt_retry),
      .free_count       (free_count),
      .res_total        (res_total),
      .queue_count      (queue_count),
      .queue_push       (queue_push),
      .queue_pop        (queue_pop),
      .queue_full       (queue_full),
      .retry            (retry),
      .open_to_all      (open_to_all),
      .answer           (answer),
      .rq_full          (rq_full),
      .gq_head_valid    (gq_head_valid),
      .gq_head_count    (gq_head_count),
      .gq_owe_saturated (gq_owe_saturated),
      .gq_head_dma      (gq_head_dma),
      .dma_take         (dma_take),
      .dma_refuse       (dma_refuse),
      .dma_owe          (dma_owe),
      .dma_queued       (dma_queued),
      .dma_reserved     (dma_reserved)
  );

  // ==========================================================================
  // Hazard search in the allocation cycle
  // ==========================================================================
  wire                          cam_park;
  wire [                   1:0] cam_wait_kind;
  wire [            WAIT_W-1:0] cam_wait_id;
  wire [          TRACKERS-1:0] cam_pred_vec;
  wire [       ACK_ENTRIES-1:0] ack_end_vec;
  wire [       ACK_ENTRIES-1:0] ack_gone_vec;
  wire [       ACK_ENTRIES-1:0] ack_valid;
  wire [ACK_ENTRIES*LINE_W-1:0] ack_line;

  bhn_tracker_cam #(
      .TRACKERS   (TRACKERS),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WAIT_W     (WAIT_W)
  ) u_cam (
      .cam_lines    (alloc_lines),
      .cam_selects  (alloc_selects),
      .ent_tail     (ent_tail),
      .ent_line     (ent_line),
      .ack_valid    (ack_valid),
      .ack_line     (ack_line),
      .evb_valid    (evb_valid),
      .evb_line     (evb_line),
      .evb_end_valid(evb_end_valid),
      .evb_end_id   (evb_end_id),
      .evb_new_valid(evb_new_valid),
      .evb_new_id   (evb_new_id),
      .evb_new_line (evb_new_line),
      .park         (cam_park),
      .wait_kind    (cam_wait_kind),
      .wait_id      (cam_wait_id),
      .pred_vec     (cam_pred_vec)
  );

  // Holder found for the entry allocated last cycle
  reg [       1:0] cam_kind_reg;
  reg [WAIT_W-1:0] cam_id_reg;

  always @(posedge clk) begin
    cam_kind_reg <= cam_wait_kind;
    cam_id_reg   <= cam_wait_id;
  end

  // ==========================================================================
  // Event decode
  // ==========================================================================
  reg     [TRACKERS-1:0] d3_vec;
  reg     [TRACKERS-1:0] mrd_done_vec;
  reg     [TRACKERS-1:0] snp_done_vec;
  reg     [TRACKERS-1:0] snd_done_vec;
  reg     [TRACKERS-1:0] dat_done_vec;
  reg     [TRACKERS-1:0] lop_done_vec;

  // A refused upgrade or registration and a transactional request that
  // lost its conflict come back with status FAIL, which ends them as a
  // failed lookup does.
  wire                   d3_failed = d3_fail || (d3_status != `BHN_ST_OK);

  integer                i;

  always @(*) begin
    for (i = 0; i < TRACKERS; i = i + 1) begin
      d3_vec[i]       = d3_valid && (d3_id == i[TRK_W-1:0]);
      mrd_done_vec[i] = mrd_done_valid && (mrd_done_id == i[TRK_W-1:0]);
      snp_done_vec[i] = snp_done_valid && (snp_done_id == i[TRK_W-1:0]);
      snd_done_vec[i] = snd_done_valid && (snd_done_id == i[TRK_W-1:0]);
      dat_done_vec[i] = dat_done_valid && (dat_done_tag == i[`BHN_TAG_W-1:0]);
      lop_done_vec[i] = lop_done_valid && (lop_done_id == i[TRK_W-1:0]);
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================
  wire [TRACKERS-1:0] iss_grant_vec;
  wire [TRACKERS-1:0] mrd_grant_vec;
  wire [TRACKERS-1:0] wbl_grant_vec;
  wire [TRACKERS-1:0] snp_grant_vec;
  wire [TRACKERS-1:0] snd_grant_vec;
  wire [TRACKERS-1:0] opnd_grant_vec;
  wire [TRACKERS-1:0] lop_grant_vec;
  wire [TRACKERS-1:0] rsp_grant_vec;
  wire                ret_to_ack;
  wire                ret_ack_live;
  wire                ret_done_valid;
  wire [   TRK_W-1:0] ret_done_id;
  wire                ret_done_ack;
  wire [   ACK_W-1:0] ret_done_ack_id;
  wire                ret_done_evb;
  wire [   EVB_W-1:0] ret_done_evb_id;
  wire                ack_room;
  wire                cack_valid_reg;
  wire [  CORE_W-1:0] cack_src_reg;
  wire [  LINE_W-1:0] cack_line_reg;
  wire                unexp_ack;

  // Whether a retired tracker's ack entry is still live is looked up once
  // here, so the entries' wake logic reads one flag instead of each
  // selecting from the ack table.
  assign ack_gone_vec = ack_end_vec | ~ack_valid;
  assign ret_ack_live = ret_done_ack && !ack_gone_vec[ret_done_ack_id];

  generate
    for (g = 0; g < TRACKERS; g = g + 1) begin : g_entry
      bhn_tracker_entry #(
          .TRACKERS   (TRACKERS),
          .NUM_CORES  (NUM_CORES),
          .WAYS       (WAYS),
          .ACK_ENTRIES(ACK_ENTRIES),
          .EVB_ENTRIES(EVB_ENTRIES),
          .WBB_LINES  (WBB_LINES),
          .WAIT_W     (WAIT_W)
      ) u_entry (
          .clk           (clk),
          .rst_n         (rst_n),
          .alloc_hit     (alloc_vec[g]),
          .alloc_class   (alloc_class),
          .alloc_src     (alloc_src),
          .alloc_tag     (alloc_tag),
          .alloc_addr    (alloc_addr),
          .alloc_aop     (alloc_aop),
          .cam_park      (cam_park),
          .cam_wait_kind (cam_kind_reg),
          .cam_wait_id   (cam_id_reg),
          .cam_pred      (alloc_fire && cam_pred_vec[g]),
          .ret_done_valid(ret_done_valid),
          .ret_done_id   (ret_done_id),
          .ret_ack_live  (ret_ack_live),
          .ret_ack_id    (ret_done_ack_id),
          .ret_evb_valid (ret_done_evb),
          .ret_evb_id    (ret_done_evb_id),
          .ack_gone_vec  (ack_gone_vec),
          .evb_end_valid (evb_end_valid),
          .evb_end_id    (evb_end_id),
          .evb_new_valid (evb_new_valid),
          .evb_new_id    (evb_new_id),
          .evb_new_line  (evb_new_line),
          .iss_grant     (iss_grant_vec[g]),
          .d3_hit        (d3_vec[g]),
          .d3_replay     (d3_replay),
          .d3_fail       (d3_failed),
          .d3_way        (d3_way),
          .d3_snp_op     (d3_snp_op),
          .d3_snp_valid  (d3_snp_valid),
          .d3_snp_tgt    (d3_snp_tgt),
          .d3_need_wbl   (d3_need_wbl),
          .d3_grant      (d3_grant),
          .d3_status     (d3_status),
          .d3_wb_accept  (d3_wb_accept),
          .d3_need_ack   (d3_need_ack),
          .d3_lock       (d3_lock),
          .mrd_grant     (mrd_grant_vec[g]),
          .mrd_done_hit  (mrd_done_vec[g]),
          .mrd_done_err  (mrd_done_err),
          .wbl_grant     (wbl_grant_vec[g]),
          .wbl_idx       (wbl_idx),
          .snp_grant     (snp_grant_vec[g]),
          .snp_done_hit  (snp_done_vec[g]),
          .snp_done_fwd  (snp_done_fwd),
          .snp_done_dirty(snp_done_dirty),
          .snd_grant     (snd_grant_vec[g]),
          .snd_done_hit  (snd_done_vec[g]),
          .opnd_grant    (opnd_grant_vec[g]),
          .lop_grant     (lop_grant_vec[g]),
          .lop_done_hit  (lop_done_vec[g]),
          .rsp_grant     (rsp_grant_vec[g]),
          .dat_done_hit  (dat_done_vec[g]),
          .ret_grant     (ret_grant_vec[g]),
          .cack_valid    (cack_valid_reg),
          .cack_src      (cack_src_reg),
          .cack_line     (cack_line_reg),
          .valid         (ent_valid[g]),
          .held          (ent_held[g]),
          .parked        (ent_parked[g]),
          .in_pipe       (ent_in_pipe[g]),
          .past_d3       (ent_past_d3[g]),
          .tail          (ent_tail[g]),
          .wait_kind     (ent_wait_kind[g*2+:2]),
          .wait_id       (ent_wait_id[g*WAIT_W+:WAIT_W]),
          .req_class     (ent_class[g*`BHN_RC_W+:`BHN_RC_W]),
          .req_src       (ent_src[g*CORE_W+:CORE_W]),
          .req_tag       (ent_tag[g*`BHN_TAG_W+:`BHN_TAG_W]),
          .req_addr      (ent_addr[g*`BHN_ADDR_W+:`BHN_ADDR_W]),
          .req_aop       (ent_aop[g*3+:3]),
          .req_iss       (ent_req_iss[g]),
          .iss_park      (ent_iss_park[g]),
          .req_mrd       (ent_req_mrd[g]),
          .req_wbl       (ent_req_wbl[g]),
          .wbl_steer     (ent_wbl_steer[g]),
          .req_snp       (ent_req_snp[g]),
          .req_snd       (ent_req_snd[g]),
          .want_snd      (ent_want_snd[g]),
          .req_rsp       (ent_req_rsp[g]),
          .req_opnd      (ent_req_opnd[g]),
          .req_lop       (ent_req_lop[g]),
          .req_ret       (ent_req_ret[g]),
          .to_ack        (ent_to_ack[g]),
          .evb_hold_valid(ent_evb_hold_valid[g]),
          .evb_hold_id   (ent_evb_hold_id[g*EVB_W+:EVB_W]),
          .cack_match    (ent_cack_match[g]),
          .filled        (ent_filled[g]),
          .lock          (ent_lock[g]),
          .way           (ent_way[g*WAY_W+:WAY_W]),
          .wbl           (ent_wbl[g*WBL_W+:WBL_W]),
          .need_wbl      (ent_need_wbl[g]),
          .snp_op        (ent_snp_op[g*3+:3]),
          .snp_tgt       (ent_snp_tgt[g*NUM_CORES+:NUM_CORES]),
          .grant_state   (ent_grant_state[g*`BHN_STATE_W+:`BHN_STATE_W]),
          .rd_err        (ent_rd_err[g]),
          .op_err        (ent_op_err[g]),
          .rsp_op        (ent_rsp_op[g*`BHN_RSP_OP_W+:`BHN_RSP_OP_W]),
          .rsp_status    (ent_rsp_status[g*`BHN_STATUS_W+:`BHN_STATUS_W]),
          .rsp_state     (ent_rsp_state[g*`BHN_STATE_W+:`BHN_STATE_W])
      );

      assign ent_line[g*LINE_W+:LINE_W] = ent_addr[g*`BHN_ADDR_W+6+:LINE_W];
      assign lock_valid[g]              = ent_lock[g];
      assign lock_set[g*SET_W+:SET_W]   = ent_addr[g*`BHN_ADDR_W+9+:SET_W];
      assign lock_way[g*WAY_W+:WAY_W]   = ent_way[g*WAY_W+:WAY_W];
    end
  endgenerate

  // ==========================================================================
  // Pipeline issue
  // ==========================================================================
  bhn_tracker_issue #(
      .NUM_CORES(NUM_CORES),
      .SETS     (SETS),
      .TRACKERS (TRACKERS),
      .DIR_BANKS(DIR_BANKS)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .free_pick    (free_pick),
      .alloc_bank   (alloc_addr[9+:BANK_W]),
      .ent_valid    (ent_valid),
      .ent_req_iss  (ent_req_iss),
      .ent_iss_park (ent_iss_park),
      .ent_class    (ent_class),
      .ent_src      (ent_src),
      .ent_addr     (ent_addr),
      .iss_grant_vec(iss_grant_vec),
      .d1_set_valid (blk_set_valid[0]),
      .d1_bank      (blk_set[0+:BANK_W]),
      .iss_valid    (iss_valid),
      .iss_ready    (iss_ready),
      .iss_id       (iss_id),
      .iss_class    (iss_class),
      .iss_src      (iss_src),
      .iss_addr     (iss_addr)
  );

  // ==========================================================================
  // Memory reads, snoops, write-back lines and data sends
  // ==========================================================================
  bhn_tracker_send #(
      .NUM_CORES(NUM_CORES),
      .TRACKERS (TRACKERS),
      .WBB_LINES(WBB_LINES)
  ) u_send (
      .clk             (clk),
      .rst_n           (rst_n),
      .ent_req_mrd     (ent_req_mrd),
      .ent_req_wbl     (ent_req_wbl),
      .ent_req_snp     (ent_req_snp),
      .ent_req_snd     (ent_req_snd),
      .ent_want_snd    (ent_want_snd),
      .ent_wbl_steer   (ent_wbl_steer),
      .ent_req_opnd    (ent_req_opnd),
      .ent_req_lop     (ent_req_lop),
      .ent_class       (ent_class),
      .ent_aop         (ent_aop),
      .ent_line        (ent_line),
      .ent_addr        (ent_addr),
      .ent_src         (ent_src),
      .ent_tag         (ent_tag),
      .ent_snp_op      (ent_snp_op),
      .ent_snp_tgt     (ent_snp_tgt),
      .ent_need_wbl    (ent_need_wbl),
      .ent_wbl         (ent_wbl),
      .ent_grant_state (ent_grant_state),
      .ent_rd_err      (ent_rd_err),
      .ent_op_err      (ent_op_err),
      .mrd_grant_vec   (mrd_grant_vec),
      .wbl_grant_vec   (wbl_grant_vec),
      .snp_grant_vec   (snp_grant_vec),
      .snd_grant_vec   (snd_grant_vec),
      .opnd_grant_vec  (opnd_grant_vec),
      .lop_grant_vec   (lop_grant_vec),
      .mrd_done_vec    (mrd_done_vec),
      .snp_done_vec    (snp_done_vec),
      .snp_done_valid  (snp_done_valid),
      .snp_done_dirty  (snp_done_dirty),
      .mrd_valid       (mrd_valid),
      .mrd_ready       (mrd_ready),
      .mrd_id          (mrd_id),
      .mrd_line        (mrd_line),
      .wbl_req_valid   (wbl_req_valid),
      .wbl_req_ready   (wbl_req_ready),
      .wbl_req_line    (wbl_req_line),
      .wbl_idx         (wbl_idx),
      .wbl_rel_valid   (wbl_rel_valid),
      .wbl_rel_idx     (wbl_rel_idx),
      .steer_valid     (steer_valid),
      .steer_opnd      (steer_opnd),
      .steer_tag       (steer_tag),
      .steer_wbl       (steer_wbl),
      .steer_line      (steer_line),
      .snp_cmd_valid   (snp_cmd_valid),
      .snp_cmd_ready   (snp_cmd_ready),
      .snp_cmd_id      (snp_cmd_id),
      .snp_cmd_op      (snp_cmd_op),
      .snp_cmd_tgt     (snp_cmd_tgt),
      .snp_cmd_addr    (snp_cmd_addr),
      .snp_cmd_rq_node (snp_cmd_rq_node),
      .snp_cmd_rq_tag  (snp_cmd_rq_tag),
      .snp_cmd_dirty_ok(snp_cmd_dirty_ok),
      .snd_valid       (snd_valid),
      .snd_ready       (snd_ready),
      .snd_id          (snd_id),
      .snd_node        (snd_node),
      .snd_tag         (snd_tag),
      .snd_state       (snd_state),
      .snd_status      (snd_status),
      .lop_valid       (lop_valid),
      .lop_ready       (lop_ready),
      .lop_id          (lop_id),
      .lop_kind        (lop_kind),
      .lop_err         (lop_err),
      .lop_aop         (lop_aop),
      .lop_word        (lop_word),
      .lop_node        (lop_node),
      .lop_tag         (lop_tag),
      .lop_wbl         (lop_wbl)
  );

  // ==========================================================================
  // Retirement and ack table
  // ==========================================================================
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
      .ret_fire          (ret_fire),
      .ret_to_ack        (ret_to_ack),
      .ret_done_valid    (ret_done_valid),
      .ret_done_id       (ret_done_id),
      .ret_done_ack      (ret_done_ack),
      .ret_done_ack_id   (ret_done_ack_id),
      .ret_done_evb      (ret_done_evb),
      .ret_done_evb_id   (ret_done_evb_id),
      .cack_valid        (cack_valid),
      .cack_src          (cack_src),
      .cack_line         (cack_line),
      .cack_valid_reg    (cack_valid_reg),
      .cack_src_reg      (cack_src_reg),
      .cack_line_reg     (cack_line_reg),
      .unexp_ack         (unexp_ack),
      .ack_room          (ack_room),
      .ack_end_vec       (ack_end_vec),
      .ack_valid         (ack_valid),
      .ack_line          (ack_line),
      .alock_set         (alock_set),
      .alock_way         (alock_way),
      .cnt_fill          (cnt_fill)
  );

  assign alock_valid = ack_valid;

  // ==========================================================================
  // Response output and error events
  // ==========================================================================
  bhn_tracker_rsp #(
      .NUM_CORES(NUM_CORES),
      .TRACKERS (TRACKERS)
  ) u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant_valid   (grant_valid),
      .grant_pop     (grant_pop),
      .grant_core    (grant_core),
      .ans_valid     (ans_valid),
      .ans_pop       (ans_pop),
      .ans_op        (ans_op),
      .ans_status    (ans_status),
      .ans_src       (ans_src),
      .ans_tag       (ans_tag),
      .ans_addr      (ans_addr),
      .ent_req_rsp   (ent_req_rsp),
      .ent_rsp_op    (ent_rsp_op),
      .ent_rsp_status(ent_rsp_status),
      .ent_rsp_state (ent_rsp_state),
      .ent_src       (ent_src),
      .ent_tag       (ent_tag),
      .ent_addr      (ent_addr),
      .rsp_grant_vec (rsp_grant_vec),
      .rsp_trk_valid (rsp_trk_valid),
      .rsp_trk_ready (rsp_trk_ready),
      .rsp_trk_flit  (rsp_trk_flit),
      .req_error     (req_error),
      .req_error_code(req_error_code),
      .req_src       (trk_req_src),
      .req_addr      (trk_req_addr),
      .crt_error     (crt_error),
      .crt_src       (crt_src),
      .unexp_ack     (unexp_ack),
      .ack_src       (cack_src_reg),
      .ack_line      (cack_line_reg),
      .req_err_busy  (req_err_busy),
      .crt_err_busy  (crt_err_busy),
      .err_valid     (err_valid),
      .err_code      (err_code),
      .err_node      (err_node),
      .err_chan      (err_chan),
      .err_addr      (err_addr)
  );

endmodule
