// ============================================================================
// bhn_tracker.v : transaction trackers, hazard CAM, ack table, grants
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker #(
    parameter NUM_CORES     = 64,
    parameter SETS          = 2048,
    parameter WAYS          = 16,
    parameter TRACKERS      = 64,
    parameter ACK_ENTRIES   = 16,
    parameter EVB_ENTRIES   = 8,
    parameter WBB_LINES     = 16,
    parameter DIR_BANKS     = 8,
    parameter GRANT_COUNT_W = 8,
    parameter RETRY_DEPTH   = 4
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
    input  wire [                                   `BHN_TAG_W-1:0] trk_req_tag,
    input  wire [                                  `BHN_ADDR_W-1:0] trk_req_addr,
    input  wire                                                     trk_req_granted,
    // Far atomics are answered NOTSUP for now, so the operation is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                              2:0] trk_req_atomic_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                     crt_valid,
    output wire                                                     crt_ready,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] crt_src,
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
    // The offer is chosen a cycle ahead, so the set and bank now in D3 are
    // past by the time it is seen and only D1 and D2 are read.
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
  localparam RES_W = $clog2(TRACKERS + 1);

  // ==========================================================================
  // Entry signals
  // ==========================================================================
  wire    [              TRACKERS-1:0] ent_valid;
  wire    [              TRACKERS-1:0] ent_held;
  wire    [              TRACKERS-1:0] ent_tail;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [              TRACKERS-1:0] ent_parked;
  wire    [              TRACKERS-1:0] ent_in_pipe;
  wire    [              TRACKERS-1:0] ent_past_d3;
  wire    [            2*TRACKERS-1:0] ent_wait_kind;
  wire    [       WAIT_W*TRACKERS-1:0] ent_wait_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    `BHN_RC_W*TRACKERS-1:0] ent_class;
  wire    [       CORE_W*TRACKERS-1:0] ent_src;
  wire    [   `BHN_TAG_W*TRACKERS-1:0] ent_tag;
  wire    [  `BHN_ADDR_W*TRACKERS-1:0] ent_addr;
  wire    [       LINE_W*TRACKERS-1:0] ent_line;
  wire    [              TRACKERS-1:0] ent_req_iss;
  wire    [              TRACKERS-1:0] ent_req_mrd;
  wire    [              TRACKERS-1:0] ent_req_wbl;
  wire    [              TRACKERS-1:0] ent_req_snp;
  wire    [              TRACKERS-1:0] ent_req_snd;
  wire    [              TRACKERS-1:0] ent_want_snd;
  wire    [              TRACKERS-1:0] ent_req_rsp;
  wire    [              TRACKERS-1:0] ent_req_ret;
  wire    [              TRACKERS-1:0] ent_to_ack;
  wire    [              TRACKERS-1:0] ent_evb_hold_valid;
  wire    [        EVB_W*TRACKERS-1:0] ent_evb_hold_id;
  wire    [              TRACKERS-1:0] ent_cack_match;
  wire    [              TRACKERS-1:0] ent_filled;
  wire    [              TRACKERS-1:0] ent_lock;
  wire    [        WAY_W*TRACKERS-1:0] ent_way;
  wire    [        WBL_W*TRACKERS-1:0] ent_wbl;
  wire    [              TRACKERS-1:0] ent_need_wbl;
  wire    [            3*TRACKERS-1:0] ent_snp_op;
  wire    [    NUM_CORES*TRACKERS-1:0] ent_snp_tgt;
  wire    [ `BHN_STATE_W*TRACKERS-1:0] ent_grant_state;
  wire    [              TRACKERS-1:0] ent_rd_err;
  wire    [`BHN_RSP_OP_W*TRACKERS-1:0] ent_rsp_op;
  wire    [`BHN_STATUS_W*TRACKERS-1:0] ent_rsp_status;
  wire    [ `BHN_STATE_W*TRACKERS-1:0] ent_rsp_state;

  // ==========================================================================
  // Allocation, reservations and credit grants
  // ==========================================================================
  wire                                 alloc_fire;
  wire    [              TRACKERS-1:0] alloc_vec;
  wire                                 ans_valid;
  wire                                 ans_pop;
  wire    [         `BHN_RSP_OP_W-1:0] ans_op;
  wire    [         `BHN_STATUS_W-1:0] ans_status;
  wire    [                CORE_W-1:0] ans_src;
  wire    [            `BHN_TAG_W-1:0] ans_tag;
  wire    [           `BHN_ADDR_W-1:0] ans_addr;
  wire                                 grant_valid;
  wire                                 grant_pop;
  wire    [                CORE_W-1:0] grant_core;
  wire                                 req_error;
  wire    [                       3:0] req_error_code;
  wire                                 crt_error;
  wire                                 ret_fire;
  wire    [              TRACKERS-1:0] ret_vec;
  wire                                 rsp_ent_fire;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                 RES_W-1:0] free_count;
  wire    [                 RES_W-1:0] res_total;
  wire                                 retry;
  wire                                 open_to_all;
  wire                                 answer;
  wire                                 rq_full;
  wire                                 gq_head_valid;
  wire    [         GRANT_COUNT_W-1:0] gq_head_count;
  wire                                 gq_owe_saturated;
  /* verilator lint_on UNUSEDSIGNAL */

  integer                              i;
  genvar g;

  bhn_tracker_alloc #(
      .NUM_CORES    (NUM_CORES),
      .TRACKERS     (TRACKERS),
      .GRANT_COUNT_W(GRANT_COUNT_W),
      .RETRY_DEPTH  (RETRY_DEPTH)
  ) u_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .trk_req_valid   (trk_req_valid),
      .trk_req_ready   (trk_req_ready),
      .trk_req_class   (trk_req_class),
      .trk_req_src     (trk_req_src),
      .trk_req_tag     (trk_req_tag),
      .trk_req_addr    (trk_req_addr),
      .trk_req_granted (trk_req_granted),
      .crt_valid       (crt_valid),
      .crt_ready       (crt_ready),
      .crt_src         (crt_src),
      .ent_valid       (ent_valid),
      .ret_fire        (ret_fire),
      .alloc_fire      (alloc_fire),
      .alloc_vec       (alloc_vec),
      .ans_valid       (ans_valid),
      .ans_pop         (ans_pop),
      .ans_op          (ans_op),
      .ans_status      (ans_status),
      .ans_src         (ans_src),
      .ans_tag         (ans_tag),
      .ans_addr        (ans_addr),
      .grant_valid     (grant_valid),
      .grant_pop       (grant_pop),
      .grant_core      (grant_core),
      .req_error       (req_error),
      .req_error_code  (req_error_code),
      .crt_error       (crt_error),
      .cnt_retry       (cnt_retry),
      .free_count      (free_count),
      .res_total       (res_total),
      .retry           (retry),
      .open_to_all     (open_to_all),
      .answer          (answer),
      .rq_full         (rq_full),
      .gq_head_valid   (gq_head_valid),
      .gq_head_count   (gq_head_count),
      .gq_owe_saturated(gq_owe_saturated)
  );

  // ==========================================================================
  // Hazard search in the allocation cycle
  // ==========================================================================
  wire                          cam_park;
  wire [                   1:0] cam_wait_kind;
  wire [            WAIT_W-1:0] cam_wait_id;
  wire [          TRACKERS-1:0] cam_pred_vec;
  wire                          ret_to_ack;
  wire [             ACK_W-1:0] ack_ins_id;
  wire                          ack_room;
  wire [       ACK_ENTRIES-1:0] ack_end_vec;
  wire [       ACK_ENTRIES-1:0] ack_valid;
  wire [ACK_ENTRIES*LINE_W-1:0] ack_line;

  bhn_tracker_cam #(
      .TRACKERS   (TRACKERS),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVB_ENTRIES(EVB_ENTRIES),
      .WAIT_W     (WAIT_W)
  ) u_cam (
      .cam_line     (trk_req_addr[`BHN_ADDR_W-1:6]),
      .ent_held     (ent_held),
      .ent_tail     (ent_tail),
      .ent_line     (ent_line),
      .ack_valid    (ack_valid),
      .ack_end_vec  (ack_end_vec),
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

  // ==========================================================================
  // Event decode
  // ==========================================================================
  reg [TRACKERS-1:0] d3_vec;
  reg [TRACKERS-1:0] mrd_done_vec;
  reg [TRACKERS-1:0] snp_done_vec;
  reg [TRACKERS-1:0] snd_done_vec;
  reg [TRACKERS-1:0] dat_done_vec;

  always @(*) begin
    for (i = 0; i < TRACKERS; i = i + 1) begin
      d3_vec[i]       = d3_valid && (d3_id == i[TRK_W-1:0]);
      mrd_done_vec[i] = mrd_done_valid && (mrd_done_id == i[TRK_W-1:0]);
      snp_done_vec[i] = snp_done_valid && (snp_done_id == i[TRK_W-1:0]);
      snd_done_vec[i] = snd_done_valid && (snd_done_id == i[TRK_W-1:0]);
      dat_done_vec[i] = dat_done_valid && (dat_done_tag == i[`BHN_TAG_W-1:0]);
    end
  end

  // ==========================================================================
  // Arbiters
  // ==========================================================================
  wire [   TRACKERS-1:0] iss_cand;
  wire [   TRACKERS-1:0] iss_pick;
  wire [   TRACKERS-1:0] mrd_pick;
  wire [   TRACKERS-1:0] wbl_pick;
  wire [   TRACKERS-1:0] snp_pick;
  wire [   TRACKERS-1:0] snd_pick;
  wire [   TRACKERS-1:0] rsp_pick;
  wire [   TRACKERS-1:0] ret_pick;
  wire                   mrd_any;
  wire                   wbl_any;
  wire                   snp_any;
  wire                   snd_any;
  wire                   rsp_any;
  wire                   ret_any;
  reg  [   TRACKERS-1:0] blocked;
  reg  [  `BHN_RC_W-1:0] offer_class_reg;
  reg  [     CORE_W-1:0] offer_src_reg;
  reg  [`BHN_ADDR_W-1:0] offer_addr_reg;

  // issue offer
  // The offer is registered, so it is chosen against the sets that will be
  // in D1 to D3 next cycle: the lookup issued now and those now in D1 and D2.
  // The bank D3 writes next cycle is the bank of the set now in D2.
  reg                    offer_valid_reg;
  reg  [      TRK_W-1:0] offer_id_reg;
  reg  [   TRACKERS-1:0] offer_pick_reg;
  reg  [      SET_W-1:0] offer_set_reg;
  wire                   issue_fire;
  wire                   offer_taken;
  wire [      SET_W-1:0] d1_set = blk_set[0+:SET_W];
  wire [     BANK_W-1:0] d2_bank = blk_set[SET_W+:BANK_W];
  reg  [      SET_W-1:0] ent_set;

  assign issue_fire = iss_valid && iss_ready;

  // An offer whose entry has parked since it was chosen still blocks its set
  // for a cycle. Checking the entry here would put every entry's state in
  // front of the age matrix.
  assign offer_taken = offer_valid_reg && iss_ready;
  assign iss_cand = ent_req_iss & ~blocked;

  always @(*) begin
    for (i = 0; i < TRACKERS; i = i + 1) begin
      ent_set = ent_addr[i*`BHN_ADDR_W+9+:SET_W];
      blocked[i] = (blk_set_valid[0] && (ent_set == d1_set)) ||
          (blk_set_valid[1] && ((DIR_BANKS == 1) || (ent_set[BANK_W-1:0] == d2_bank))) ||
          (offer_taken && ((ent_set == offer_set_reg) || offer_pick_reg[i]));
    end
  end

  bhn_age_matrix #(
      .N(TRACKERS)
  ) u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .alloc(alloc_vec),
      .req  (iss_cand),
      .grant(iss_pick)
  );

  bhn_tracker_arb #(
      .N(TRACKERS)
  ) u_mrd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_mrd),
      .advance(mrd_ready),
      .grant  (mrd_pick),
      .any    (mrd_any)
  );

  bhn_tracker_arb #(
      .N(TRACKERS)
  ) u_wbl_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_wbl),
      .advance(wbl_req_ready),
      .grant  (wbl_pick),
      .any    (wbl_any)
  );

  bhn_tracker_arb #(
      .N(TRACKERS)
  ) u_snp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_snp),
      .advance(snp_cmd_ready),
      .grant  (snp_pick),
      .any    (snp_any)
  );

  bhn_tracker_arb #(
      .N(TRACKERS)
  ) u_snd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_snd),
      .advance(snd_ready),
      .grant  (snd_pick),
      .any    (snd_any)
  );

  // data send
  // A read that completes for an entry waiting on it goes straight to the
  // send port when no earlier send is waiting, so the read-done decode
  // never passes through the round-robin search.
  wire [TRACKERS-1:0] read_send_vec = mrd_done_vec & ent_want_snd;
  wire                read_send_any = |read_send_vec;
  wire [TRACKERS-1:0] snd_take = snd_pick | (read_send_vec & {TRACKERS{!snd_any}});

  bhn_tracker_arb #(
      .N(TRACKERS)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_rsp),
      .advance(rsp_ent_fire),
      .grant  (rsp_pick),
      .any    (rsp_any)
  );

  bhn_tracker_arb #(
      .N(TRACKERS)
  ) u_ret_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_ret),
      .advance(1'b1),
      .grant  (ret_pick),
      .any    (ret_any)
  );

  assign ret_fire = ret_any;
  assign ret_vec  = ret_pick;

  // ==========================================================================
  // Entries
  // ==========================================================================
  wire              ret_evb_valid;
  reg  [ EVB_W-1:0] ret_evb_id;
  reg  [ TRK_W-1:0] ret_id_mux;
  reg               ret_done_valid_reg;
  reg  [ TRK_W-1:0] ret_done_id_reg;
  reg               ret_done_ack_reg;
  reg  [ ACK_W-1:0] ret_done_ack_id_reg;
  reg               ret_done_evb_reg;
  reg  [ EVB_W-1:0] ret_done_evb_id_reg;
  reg               cack_valid_reg;
  reg  [CORE_W-1:0] cack_src_reg;
  reg  [LINE_W-1:0] cack_line_reg;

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
          .alloc_class   (trk_req_class),
          .alloc_src     (trk_req_src),
          .alloc_tag     (trk_req_tag),
          .alloc_addr    (trk_req_addr),
          .cam_park      (cam_park),
          .cam_wait_kind (cam_wait_kind),
          .cam_wait_id   (cam_wait_id),
          .cam_pred      (alloc_fire && cam_pred_vec[g]),
          .ret_done_valid(ret_done_valid_reg),
          .ret_done_id   (ret_done_id_reg),
          .ret_to_ack    (ret_done_ack_reg),
          .ret_ack_id    (ret_done_ack_id_reg),
          .ret_evb_valid (ret_done_evb_reg),
          .ret_evb_id    (ret_done_evb_id_reg),
          .ack_end_vec   (ack_end_vec),
          .evb_end_valid (evb_end_valid),
          .evb_end_id    (evb_end_id),
          .evb_new_valid (evb_new_valid),
          .evb_new_id    (evb_new_id),
          .evb_new_line  (evb_new_line),
          .iss_grant     (issue_fire && offer_pick_reg[g]),
          .d3_hit        (d3_vec[g]),
          .d3_replay     (d3_replay),
          .d3_fail       (d3_fail),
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
          .mrd_grant     (mrd_pick[g] && mrd_ready),
          .mrd_done_hit  (mrd_done_vec[g]),
          .mrd_done_err  (mrd_done_err),
          .wbl_grant     (wbl_pick[g] && wbl_req_ready),
          .wbl_idx       (wbl_idx),
          .snp_grant     (snp_pick[g] && snp_cmd_ready),
          .snp_done_hit  (snp_done_vec[g]),
          .snp_done_fwd  (snp_done_fwd),
          .snp_done_dirty(snp_done_dirty),
          .snd_grant     (snd_take[g] && snd_ready),
          .snd_done_hit  (snd_done_vec[g]),
          .rsp_grant     (rsp_pick[g] && rsp_ent_fire),
          .dat_done_hit  (dat_done_vec[g]),
          .ret_grant     (ret_pick[g]),
          .ack_room      (ack_room),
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
          .req_iss       (ent_req_iss[g]),
          .req_mrd       (ent_req_mrd[g]),
          .req_wbl       (ent_req_wbl[g]),
          .req_snp       (ent_req_snp[g]),
          .req_snd       (ent_req_snd[g]),
          .want_snd      (ent_want_snd[g]),
          .req_rsp       (ent_req_rsp[g]),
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
  // Selected entry fields
  // ==========================================================================
  reg [        TRK_W-1:0] iss_id_mux;
  reg [    `BHN_RC_W-1:0] iss_class_mux;
  reg [       CORE_W-1:0] iss_src_mux;
  reg [  `BHN_ADDR_W-1:0] iss_addr_mux;
  reg [        TRK_W-1:0] mrd_id_mux;
  reg [       LINE_W-1:0] mrd_line_mux;
  reg [        TRK_W-1:0] wbl_id_mux;
  reg [       LINE_W-1:0] wbl_line_mux;
  reg [        TRK_W-1:0] snp_id_mux;
  reg [              2:0] snp_op_mux;
  reg [    NUM_CORES-1:0] snp_tgt_mux;
  reg [  `BHN_ADDR_W-1:0] snp_addr_mux;
  reg [       CORE_W-1:0] snp_src_mux;
  reg [   `BHN_TAG_W-1:0] snp_tag_mux;
  reg                     snp_dirty_ok_mux;
  reg [        TRK_W-1:0] snd_id_mux;
  reg [       CORE_W-1:0] snd_src_mux;
  reg [   `BHN_TAG_W-1:0] snd_tag_mux;
  reg [ `BHN_STATE_W-1:0] snd_state_mux;
  reg                     snd_err_mux;
  reg [        TRK_W-1:0] rsp_id_mux;
  reg [`BHN_RSP_OP_W-1:0] rsp_op_mux;
  reg [`BHN_STATUS_W-1:0] rsp_status_mux;
  reg [ `BHN_STATE_W-1:0] rsp_state_mux;
  reg [       CORE_W-1:0] rsp_src_mux;
  reg [   `BHN_TAG_W-1:0] rsp_tag_mux;
  reg [  `BHN_ADDR_W-1:0] rsp_addr_mux;
  reg [       CORE_W-1:0] ret_src_mux;
  reg [       LINE_W-1:0] ret_line_mux;
  reg [        WAY_W-1:0] ret_way_mux;
  reg                     done_need_wbl_mux;
  reg [        WBL_W-1:0] done_wbl_mux;

  always @(*) begin
    iss_id_mux        = {TRK_W{1'b0}};
    iss_class_mux     = {`BHN_RC_W{1'b0}};
    iss_src_mux       = {CORE_W{1'b0}};
    iss_addr_mux      = {`BHN_ADDR_W{1'b0}};
    mrd_id_mux        = {TRK_W{1'b0}};
    mrd_line_mux      = {LINE_W{1'b0}};
    wbl_id_mux        = {TRK_W{1'b0}};
    wbl_line_mux      = {LINE_W{1'b0}};
    snp_id_mux        = {TRK_W{1'b0}};
    snp_op_mux        = 3'd0;
    snp_tgt_mux       = {NUM_CORES{1'b0}};
    snp_addr_mux      = {`BHN_ADDR_W{1'b0}};
    snp_src_mux       = {CORE_W{1'b0}};
    snp_tag_mux       = {`BHN_TAG_W{1'b0}};
    snp_dirty_ok_mux  = 1'b0;
    snd_id_mux        = {TRK_W{1'b0}};
    snd_src_mux       = {CORE_W{1'b0}};
    snd_tag_mux       = {`BHN_TAG_W{1'b0}};
    snd_state_mux     = {`BHN_STATE_W{1'b0}};
    snd_err_mux       = 1'b0;
    rsp_id_mux        = {TRK_W{1'b0}};
    rsp_op_mux        = {`BHN_RSP_OP_W{1'b0}};
    rsp_status_mux    = {`BHN_STATUS_W{1'b0}};
    rsp_state_mux     = {`BHN_STATE_W{1'b0}};
    rsp_src_mux       = {CORE_W{1'b0}};
    rsp_tag_mux       = {`BHN_TAG_W{1'b0}};
    rsp_addr_mux      = {`BHN_ADDR_W{1'b0}};
    ret_src_mux       = {CORE_W{1'b0}};
    ret_line_mux      = {LINE_W{1'b0}};
    ret_way_mux       = {WAY_W{1'b0}};
    ret_evb_id        = {EVB_W{1'b0}};
    ret_id_mux        = {TRK_W{1'b0}};
    done_need_wbl_mux = 1'b0;
    done_wbl_mux      = {WBL_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (iss_pick[i]) begin
        iss_id_mux    = iss_id_mux | i[TRK_W-1:0];
        iss_class_mux = iss_class_mux | ent_class[i*`BHN_RC_W+:`BHN_RC_W];
        iss_src_mux   = iss_src_mux | ent_src[i*CORE_W+:CORE_W];
        iss_addr_mux  = iss_addr_mux | ent_addr[i*`BHN_ADDR_W+:`BHN_ADDR_W];
      end
      if (mrd_pick[i]) begin
        mrd_id_mux   = mrd_id_mux | i[TRK_W-1:0];
        mrd_line_mux = mrd_line_mux | ent_line[i*LINE_W+:LINE_W];
      end
      if (wbl_pick[i]) begin
        wbl_id_mux   = wbl_id_mux | i[TRK_W-1:0];
        wbl_line_mux = wbl_line_mux | ent_line[i*LINE_W+:LINE_W];
      end
      if (snp_pick[i]) begin
        snp_id_mux       = snp_id_mux | i[TRK_W-1:0];
        snp_op_mux       = snp_op_mux | ent_snp_op[i*3+:3];
        snp_tgt_mux      = snp_tgt_mux | ent_snp_tgt[i*NUM_CORES+:NUM_CORES];
        snp_addr_mux     = snp_addr_mux | ent_addr[i*`BHN_ADDR_W+:`BHN_ADDR_W];
        snp_src_mux      = snp_src_mux | ent_src[i*CORE_W+:CORE_W];
        snp_tag_mux      = snp_tag_mux | ent_tag[i*`BHN_TAG_W+:`BHN_TAG_W];
        snp_dirty_ok_mux = snp_dirty_ok_mux | ent_need_wbl[i];
      end
      if (snd_take[i]) begin
        snd_id_mux    = snd_id_mux | i[TRK_W-1:0];
        snd_src_mux   = snd_src_mux | ent_src[i*CORE_W+:CORE_W];
        snd_tag_mux   = snd_tag_mux | ent_tag[i*`BHN_TAG_W+:`BHN_TAG_W];
        snd_state_mux = snd_state_mux | ent_grant_state[i*`BHN_STATE_W+:`BHN_STATE_W];
        snd_err_mux   = snd_err_mux | ent_rd_err[i];
      end
      if (rsp_pick[i]) begin
        rsp_id_mux     = rsp_id_mux | i[TRK_W-1:0];
        rsp_op_mux     = rsp_op_mux | ent_rsp_op[i*`BHN_RSP_OP_W+:`BHN_RSP_OP_W];
        rsp_status_mux = rsp_status_mux | ent_rsp_status[i*`BHN_STATUS_W+:`BHN_STATUS_W];
        rsp_state_mux  = rsp_state_mux | ent_rsp_state[i*`BHN_STATE_W+:`BHN_STATE_W];
        rsp_src_mux    = rsp_src_mux | ent_src[i*CORE_W+:CORE_W];
        rsp_tag_mux    = rsp_tag_mux | ent_tag[i*`BHN_TAG_W+:`BHN_TAG_W];
        rsp_addr_mux   = rsp_addr_mux | ent_addr[i*`BHN_ADDR_W+:`BHN_ADDR_W];
      end
      if (ret_pick[i]) begin
        ret_src_mux  = ret_src_mux | ent_src[i*CORE_W+:CORE_W];
        ret_line_mux = ret_line_mux | ent_line[i*LINE_W+:LINE_W];
        ret_way_mux  = ret_way_mux | ent_way[i*WAY_W+:WAY_W];
        ret_evb_id   = ret_evb_id | ent_evb_hold_id[i*EVB_W+:EVB_W];
        ret_id_mux   = ret_id_mux | i[TRK_W-1:0];
      end
      if (snp_done_vec[i]) begin
        done_need_wbl_mux = done_need_wbl_mux | ent_need_wbl[i];
        done_wbl_mux      = done_wbl_mux | ent_wbl[i*WBL_W+:WBL_W];
      end
    end
  end

  // ==========================================================================
  // Issue offer register
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid_reg <= 1'b0;
      offer_pick_reg  <= {TRACKERS{1'b0}};
    end else begin
      offer_valid_reg <= |iss_cand;
      offer_pick_reg  <= iss_pick;
    end
  end

  always @(posedge clk) begin
    offer_id_reg    <= iss_id_mux;
    offer_set_reg   <= iss_addr_mux[9+:SET_W];
    offer_class_reg <= iss_class_mux;
    offer_src_reg   <= iss_src_mux;
    offer_addr_reg  <= iss_addr_mux;
  end

  // ==========================================================================
  // Pipeline, memory read, snoop and data send requests
  // ==========================================================================
  // the offered entry may have parked since it was chosen
  assign iss_valid        = offer_valid_reg && |(offer_pick_reg & ent_req_iss);
  assign iss_id           = offer_id_reg;
  assign iss_class        = offer_class_reg;
  assign iss_src          = offer_src_reg;
  assign iss_addr         = offer_addr_reg;

  assign mrd_valid        = mrd_any;
  assign mrd_id           = mrd_id_mux;
  assign mrd_line         = mrd_line_mux;

  assign snp_cmd_valid    = snp_any;
  assign snp_cmd_id       = snp_id_mux;
  assign snp_cmd_op       = snp_op_mux;
  assign snp_cmd_tgt      = snp_tgt_mux;
  assign snp_cmd_addr     = snp_addr_mux;
  assign snp_cmd_rq_node  = snp_src_mux;
  assign snp_cmd_rq_tag   = snp_tag_mux;
  assign snp_cmd_dirty_ok = snp_dirty_ok_mux;

  assign snd_valid        = snd_any || read_send_any;
  assign snd_id           = snd_id_mux;
  assign snd_node         = snd_src_mux;
  assign snd_tag          = snd_tag_mux;
  assign snd_state        = snd_state_mux;
  assign snd_status       = snd_err_mux ? `BHN_ST_ERR : `BHN_ST_OK;

  // ==========================================================================
  // Write-back lines and steering
  // ==========================================================================
  reg              steer_valid_reg;
  reg [ TRK_W-1:0] steer_id_reg;
  reg [ WBL_W-1:0] steer_wbl_reg;
  reg [LINE_W-1:0] steer_line_reg;
  reg              wbl_rel_valid_reg;
  reg [ WBL_W-1:0] wbl_rel_idx_reg;

  assign wbl_req_valid = wbl_any;
  assign wbl_req_line  = wbl_line_mux;

  // Steering follows the reservation by one cycle, well ahead of any data
  // for the tag, which needs a response or snoop sent after this point.
  always @(posedge clk) begin
    if (!rst_n) begin
      steer_valid_reg   <= 1'b0;
      wbl_rel_valid_reg <= 1'b0;
    end else begin
      steer_valid_reg   <= wbl_any && wbl_req_ready;
      wbl_rel_valid_reg <= snp_done_valid && done_need_wbl_mux && !snp_done_dirty;
    end
  end

  always @(posedge clk) begin
    if (wbl_any && wbl_req_ready) begin
      steer_id_reg   <= wbl_id_mux;
      steer_wbl_reg  <= wbl_idx;
      steer_line_reg <= wbl_line_mux;
    end
    if (snp_done_valid) begin
      wbl_rel_idx_reg <= done_wbl_mux;
    end
  end

  assign steer_valid   = steer_valid_reg;
  assign steer_tag     = {{(`BHN_TAG_W - TRK_W) {1'b0}}, steer_id_reg};
  assign steer_wbl     = steer_wbl_reg;
  assign steer_line    = steer_line_reg;
  assign wbl_rel_valid = wbl_rel_valid_reg;
  assign wbl_rel_idx   = wbl_rel_idx_reg;

  // ==========================================================================
  // Retirement and ack table
  // ==========================================================================
  reg              late_valid_reg;
  reg  [ACK_W-1:0] late_id_reg;
  reg              cnt_fill_reg;
  wire             ack_cack_hit;

  assign ret_to_ack    = |(ret_vec & ent_to_ack);
  assign ret_evb_valid = |(ret_vec & ent_evb_hold_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      cack_valid_reg <= 1'b0;
      late_valid_reg <= 1'b0;
      cnt_fill_reg   <= 1'b0;
    end else begin
      cack_valid_reg <= cack_valid;
      late_valid_reg <= |(ret_vec & ent_to_ack & ent_cack_match);
      cnt_fill_reg   <= |(ret_vec & ent_filled);
    end
  end

  always @(posedge clk) begin
    if (cack_valid) begin
      cack_src_reg  <= cack_src;
      cack_line_reg <= cack_line;
    end
    late_id_reg <= ack_ins_id;
  end

  // Retirement notice
  // Waiters on a retiring tracker act on it one cycle later, which keeps the
  // retire arbiter off the state of every entry. Until then the retired
  // entry still counts as the holder of its line.
  always @(posedge clk) begin
    if (!rst_n) begin
      ret_done_valid_reg <= 1'b0;
      ret_done_ack_reg   <= 1'b0;
      ret_done_evb_reg   <= 1'b0;
    end else begin
      ret_done_valid_reg <= ret_fire;
      ret_done_ack_reg   <= ret_to_ack;
      ret_done_evb_reg   <= ret_evb_valid;
    end
  end

  always @(posedge clk) begin
    ret_done_id_reg     <= ret_id_mux;
    ret_done_ack_id_reg <= ack_ins_id;
    ret_done_evb_id_reg <= ret_evb_id;
  end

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

  assign alock_valid = ack_valid;
  assign cnt_fill    = cnt_fill_reg;

  // ==========================================================================
  // Response output and error events
  // ==========================================================================
  wire unexp_ack = cack_valid_reg && !ack_cack_hit && !(|ent_cack_match);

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
      .ent_rsp_valid (rsp_any),
      .ent_rsp_fire  (rsp_ent_fire),
      .ent_rsp_op    (rsp_op_mux),
      .ent_rsp_status(rsp_status_mux),
      .ent_rsp_state (rsp_state_mux),
      .ent_rsp_src   (rsp_src_mux),
      .ent_rsp_tag   (rsp_tag_mux),
      .ent_rsp_addr  (rsp_addr_mux),
      .ent_rsp_id    (rsp_id_mux),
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
      .err_valid     (err_valid),
      .err_code      (err_code),
      .err_node      (err_node),
      .err_chan      (err_chan),
      .err_addr      (err_addr)
  );

endmodule
