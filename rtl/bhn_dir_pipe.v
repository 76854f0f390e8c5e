// ============================================================================
// bhn_dir_pipe.v : four-stage directory lookup pipeline
// ============================================================================
`include "bhn_defs.vh"

module bhn_dir_pipe #(
    parameter NUM_CORES   = 64,
    parameter SETS        = 2048,
    parameter WAYS        = 16,
    parameter SHARER_FMT  = 0,
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter ACK_ENTRIES = 16,
    parameter EVQ_ENTRIES = 4,
    parameter DIR_BANKS   = 8
) (
    input wire clk,
    input wire rst_n,

    // ------------------------------------------------------------------------
    // Initialization
    // ------------------------------------------------------------------------
    input wire        init_active,
    input wire [15:0] init_row,

    // ------------------------------------------------------------------------
    // Evict requests and completions
    // ------------------------------------------------------------------------
    input  wire                         evq_in_valid,
    output wire                         evq_in_ready,
    input  wire [$clog2(NUM_CORES)-1:0] evq_in_src,
    input  wire [       `BHN_TAG_W-1:0] evq_in_tag,
    input  wire [      `BHN_ADDR_W-1:0] evq_in_addr,
    output wire                         rsp_evq_valid,
    input  wire                         rsp_evq_ready,
    output wire [       `BHN_RSP_W-1:0] rsp_evq_flit,

    // ------------------------------------------------------------------------
    // Tracker issue
    // ------------------------------------------------------------------------
    input  wire                                               iss_valid,
    output wire                                               iss_ready,
    input  wire [                       $clog2(TRACKERS)-1:0] iss_id,
    input  wire [                              `BHN_RC_W-1:0] iss_class,
    input  wire [                      $clog2(NUM_CORES)-1:0] iss_src,
    input  wire [                            `BHN_ADDR_W-1:0] iss_addr,
    output wire [                                        2:0] blk_set_valid,
    output wire [                         3*$clog2(SETS)-1:0] blk_set,
    output wire                                               blk_bank_valid,
    output wire [(DIR_BANKS > 1 ? $clog2(DIR_BANKS) : 1)-1:0] blk_bank,

    // ------------------------------------------------------------------------
    // D3 result
    // ------------------------------------------------------------------------
    output wire                         d3_valid,
    output wire [ $clog2(TRACKERS)-1:0] d3_id,
    output wire                         d3_replay,
    output wire                         d3_fail,
    output wire [     $clog2(WAYS)-1:0] d3_way,
    output wire [    `BHN_SNP_OP_W-1:0] d3_snp_op,
    output wire                         d3_snp_valid,
    output wire [        NUM_CORES-1:0] d3_snp_tgt,
    output wire [$clog2(NUM_CORES)-1:0] d3_owner,
    output wire                         d3_need_wbl,
    output wire                         d3_data_mem,
    output wire                         d3_data_none,
    output wire [     `BHN_STATE_W-1:0] d3_grant,
    output wire [    `BHN_STATUS_W-1:0] d3_status,
    output wire                         d3_wb_accept,
    output wire                         d3_need_ack,
    output wire                         d3_lock,

    // ------------------------------------------------------------------------
    // Speculation and policy
    // ------------------------------------------------------------------------
    input  wire [ NUM_CORES*4-1:0] live_map,
    input  wire [ NUM_CORES*4-1:0] dead_map,
    input  wire [NUM_CORES*32-1:0] start_ts,
    input  wire                    older_wins,
    output wire                    abr_valid,
    output wire [   NUM_CORES-1:0] abr_cores,
    output wire [ NUM_CORES*2-1:0] abr_epochs,
    output wire [             3:0] abr_cause,
    output wire [   NUM_CORES-1:0] abr_false,

    // ------------------------------------------------------------------------
    // Scrub visits and flush lookups
    // ------------------------------------------------------------------------
    input  wire                    scr_valid,
    input  wire                    scr_urgent,
    input  wire [$clog2(SETS)-1:0] scr_set,
    output wire                    scr_ready,
    output wire                    scr_done_valid,
    output wire                    scr_done_cancel,
    input  wire                    fl_valid,
    input  wire [$clog2(SETS)-1:0] fl_set,
    input  wire [$clog2(WAYS)-1:0] fl_way,
    output wire                    fl_ready,
    output wire                    fl_done_valid,
    output wire                    fl_done_retry,
    output wire                    fl_done_evict,

    // ------------------------------------------------------------------------
    // Patrol visits
    // ------------------------------------------------------------------------
    input  wire                    pat_valid,
    input  wire                    pat_urgent,
    input  wire [$clog2(SETS)-1:0] pat_set,
    output wire                    pat_ready,
    output wire                    pat_done_valid,
    output wire                    pat_done_cancel,

    // ------------------------------------------------------------------------
    // Locked ways
    // ------------------------------------------------------------------------
    input wire [                TRACKERS-1:0] lock_valid,
    input wire [   TRACKERS*$clog2(SETS)-1:0] lock_set,
    input wire [   TRACKERS*$clog2(WAYS)-1:0] lock_way,
    input wire [             ACK_ENTRIES-1:0] alock_valid,
    input wire [ACK_ENTRIES*$clog2(SETS)-1:0] alock_set,
    input wire [ACK_ENTRIES*$clog2(WAYS)-1:0] alock_way,

    // ------------------------------------------------------------------------
    // Eviction buffer
    // ------------------------------------------------------------------------
    output wire                             evb_ins_valid,
    output wire [          `BHN_LINE_W-1:0] evb_ins_line,
    output wire [            NUM_CORES-1:0] evb_ins_tgt,
    output wire                             evb_ins_owner_e,
    input  wire [$clog2(EVB_ENTRIES+1)-1:0] evb_free_count,

    // ------------------------------------------------------------------------
    // Speculative set map and counters
    // ------------------------------------------------------------------------
    output wire [SETS-1:0] spec_set_map,
    output wire            cnt_lookup,
    output wire            cnt_evict,
    output wire            cnt_overflow,

    // ------------------------------------------------------------------------
    // Error injection and error events
    // ------------------------------------------------------------------------
    input  wire                      inj_armed,
    input  wire [               6:0] inj_bit0,
    input  wire [               6:0] inj_bit1,
    input  wire                      inj_double,
    input  wire [               3:0] inj_way,
    input  wire                      inj_target,
    output wire                      inj_done,
    output wire                      ecc_valid,
    output wire [$clog2(WAYS+1)-1:0] ecc_ce_count,
    output wire [$clog2(WAYS+1)-1:0] ecc_ue_count,
    output wire                      ecc_hard,
    output wire [  $clog2(SETS)-1:0] ecc_set,
    output wire [  $clog2(WAYS)-1:0] ecc_ce_way,
    output wire [               7:0] ecc_ce_syndrome,
    output wire [  $clog2(WAYS)-1:0] ecc_ue_way
);

  // ==========================================================================
  // Geometry and entry format
  // ==========================================================================
  localparam CORE_W = $clog2(NUM_CORES);
  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam TRK_W = $clog2(TRACKERS);
  localparam BANK_SH = $clog2(DIR_BANKS);
  localparam BANK_W = (DIR_BANKS > 1) ? BANK_SH : 1;
  localparam ROWS = SETS / DIR_BANKS;
  localparam ROW_W = $clog2(ROWS);
  localparam TAG_LSB = 9 + SET_W;
  localparam TAG_W = `BHN_ADDR_W - TAG_LSB;
  localparam ENTRY_W = (SHARER_FMT == 0) ? 35 + TAG_W : 4 + TAG_W + NUM_CORES + 2 * (CORE_W + 3);
  localparam SLOT_W = (ENTRY_W > 64) ? ENTRY_W : 64;
  localparam ROW_BITS = WAYS * SLOT_W;
  localparam CHECK_BITS = WAYS * 8;
  localparam READ_SEL_W = WAYS * DIR_BANKS;
  localparam EVB_CNT_W = $clog2(EVB_ENTRIES + 1);
  localparam MACRO_ROWS = (ROWS * ROW_BITS > 4096) ? 1 : 0;
  localparam [31:0] BANK_MASK_WORD = DIR_BANKS - 1;
  localparam [SET_W-1:0] BANK_MASK = BANK_MASK_WORD[SET_W-1:0];
  localparam [31:0] ROWS_WORD = ROWS;

  localparam ADDR_HI_W = `BHN_ADDR_W - 9 - SET_W;
  localparam [2:0] FLUSH_PATIENCE = 3'd7;
  localparam EVICT_ITEM_W = CORE_W + `BHN_TAG_W + `BHN_ADDR_W;
  localparam REOFFER_DEPTH = 4;
  localparam D0_SOURCES = 5;

  // Forms of a new entry, by operation and the speculation flags it reads
  localparam ENTRY_FORMS = 10;
  localparam FORM_W = 4;
  localparam [FORM_W-1:0] FORM_KEEP = 4'd0;
  localparam [FORM_W-1:0] FORM_OWNER = 4'd2;
  localparam [FORM_W-1:0] FORM_ADD = 4'd6;
  localparam [FORM_W-1:0] FORM_REMOVE = 4'd8;
  localparam [FORM_W-1:0] FORM_CLEAR = 4'd9;

  `include "bhn_dir_entry.vh"

  // Macro-backed arrays hold one entry in a 64-bit way slot, so a build whose
  // entry is wider than that does not elaborate.
  generate
    if ((MACRO_ROWS != 0) && (ENTRY_W > 64)) begin : g_entry_too_wide
      bhn_dir_entry_exceeds_64_bits u_entry_width_check ();
    end
  endgenerate

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  reg                      d1_valid_reg;
  reg                      d1_evict_reg;
  reg                      d1_scrub_reg;
  reg                      d1_flush_reg;
  reg                      d1_patrol_reg;
  reg  [  `BHN_ADDR_W-1:0] d1_addr_reg;
  reg  [       CORE_W-1:0] d1_src_reg;
  reg  [    `BHN_RC_W-1:0] d1_class_reg;
  reg  [        TRK_W-1:0] d1_id_reg;
  reg  [   `BHN_TAG_W-1:0] d1_evq_tag_reg;
  reg  [        WAY_W-1:0] d1_fl_way_reg;
  (* keep *)reg  [    DIR_BANKS-1:0] d1_array_sel_reg;

  // Read bank select, one copy for each way
  (* keep *)reg  [   READ_SEL_W-1:0] d1_bank_sel_reg;

  reg                      d2_valid_reg;
  reg                      d2_evict_reg;
  reg                      d2_scrub_reg;
  reg                      d2_flush_reg;
  reg                      d2_patrol_reg;
  reg  [  `BHN_ADDR_W-1:0] d2_addr_reg;

  // Copies of the D2 lookup kind. The scrub or patrol visit flag and the
  // flush flag each reach most of the decision, and the victim record
  // select reads its own flush copy, so none of them loads the other.
  (* keep *)reg                      d2_visit_reg;
  (* keep *)reg                      d2_flush_pick_reg;
  reg  [       CORE_W-1:0] d2_src_reg;
  reg  [        TRK_W-1:0] d2_id_reg;
  reg  [   `BHN_TAG_W-1:0] d2_evq_tag_reg;
  reg  [        WAY_W-1:0] d2_fl_way_reg;
  reg  [     ROW_BITS-1:0] d2_row_reg;
  reg  [         WAYS-1:0] d2_hit_reg;
  reg  [         WAYS-1:0] d2_way_valid_reg;
  reg  [         WAYS-1:0] d2_locked_reg;
  reg  [         WAYS-1:0] d2_live_spec_reg;
  reg  [         WAYS-1:0] d2_dead_way_reg;
  reg  [         WAYS-1:0] d2_own_live_reg;
  reg  [         WAYS-1:0] d2_own_exact_reg;
  reg  [       WAYS*3-1:0] d2_spec_live_reg;
  reg  [         WAYS-1:0] d2_wr_live_reg;
  reg  [         WAYS-1:0] d2_wr_dead_reg;
  reg  [    WAYS*WAYS-1:0] d2_count_gt_reg;
  reg  [       WAYS*3-1:0] d2_stale_ptr_reg;
  reg  [         WAYS-1:0] d2_stale_wr_reg;
  reg  [         WAYS-2:0] d2_plru_reg;
  reg  [              3:0] d2_req_live_reg;
  reg  [    NUM_CORES-1:0] d2_active_reg;
  reg  [  NUM_CORES*2-1:0] d2_epoch_reg;

  reg                      d3_valid_reg;
  reg                      d3_evict_reg;
  reg                      d3_scrub_reg;
  reg                      d3_flush_reg;
  reg                      d3_patrol_reg;
  reg                      d3_cancel_reg;
  reg  [  `BHN_ADDR_W-1:0] d3_addr_reg;
  reg  [       CORE_W-1:0] d3_src_reg;
  reg  [        TRK_W-1:0] d3_id_reg;
  reg  [   `BHN_TAG_W-1:0] d3_evq_tag_reg;
  reg  [     ROW_BITS-1:0] d3_row_reg;
  reg                      d3_write_reg;
  reg                      d3_row_write_reg;
  reg                      d3_touch_reg;
  reg                      d3_insert_reg;
  reg  [         WAYS-1:0] d3_target_reg;
  reg  [        WAY_W-1:0] d3_way_reg;
  reg  [       SLOT_W-1:0] d3_entry_reg;
  reg                      d3_entry_zero_reg;
  reg  [ENTRY_FORMS*8-1:0] d3_hit_check_reg;
  reg  [ENTRY_FORMS*8-1:0] d3_empty_check_reg;
  reg  [              2:0] d3_op_reg;
  reg  [              2:0] d3_stale_ptr_reg;
  reg                      d3_stale_wr_reg;
  reg  [       WAYS*3-1:0] d3_way_stale_ptr_reg;
  reg  [         WAYS-1:0] d3_way_stale_wr_reg;
  reg  [         WAYS-1:0] d3_way_dead_reg;
  reg                      d3_spec_rd_reg;
  reg                      d3_spec_wr_reg;
  reg  [              1:0] d3_spec_epoch_reg;
  reg                      d3_replay_reg;
  reg                      d3_fail_reg;
  reg                      d3_snp_valid_reg;
  reg  [`BHN_SNP_OP_W-1:0] d3_snp_op_reg;
  reg                      d3_snp_all_reg;
  reg                      d3_snp_other_reg;
  reg  [    NUM_CORES-1:0] d3_holders_reg;
  reg  [    NUM_CORES-1:0] d3_requester_reg;
  reg  [       CORE_W-1:0] d3_owner_reg;
  reg                      d3_need_wbl_reg;
  reg                      d3_data_mem_reg;
  reg                      d3_data_none_reg;
  reg  [ `BHN_STATE_W-1:0] d3_grant_reg;
  reg  [`BHN_STATUS_W-1:0] d3_status_reg;
  reg                      d3_wb_accept_reg;
  reg                      d3_need_ack_reg;
  reg                      d3_lock_reg;
  reg  [    NUM_CORES-1:0] d3_victim_tgt_reg;
  reg  [        TAG_W-1:0] d3_victim_tag_reg;
  reg                      d3_victim_owner_e_reg;
  reg                      d3_abort_reg;
  reg                      d3_abort_victim_reg;
  reg                      d3_abort_holders_reg;
  reg                      d3_abort_req_reg;
  reg                      d3_req_false_reg;
  reg  [    NUM_CORES-1:0] d3_victim_aborts_reg;
  reg  [    NUM_CORES-1:0] d3_victim_false_reg;
  reg  [    NUM_CORES-1:0] d3_conflict_reg;
  reg  [    NUM_CORES-1:0] d3_conflict_false_reg;
  reg  [ `BHN_CAUSE_W-1:0] d3_abort_cause_reg;
  reg  [  NUM_CORES*2-1:0] d3_epoch_reg;
  reg                      d3_fl_retry_reg;
  reg                      d3_fl_evict_reg;

  reg                      d4_insert_reg;
  reg                      turn_evict_reg;
  reg  [              2:0] fl_wait_reg;
  reg  [              2:0] slice_bits_reg;

  wire [        SET_W-1:0] d1_set = d1_addr_reg[9+:SET_W];
  wire [        SET_W-1:0] d2_set = d2_addr_reg[9+:SET_W];
  wire [        SET_W-1:0] d3_set = d3_addr_reg[9+:SET_W];

  // D0's set interlock reads copies of the stage sets, kept apart from the
  // address registers because those also load the tag compares, the array
  // and live-map addresses and other units' lookups. Their buffer trees
  // would otherwise come ahead of the source choice.
  (* keep *)reg  [        SET_W-1:0] d1_blk_set_reg;
  (* keep *)reg  [        SET_W-1:0] d2_blk_set_reg;
  (* keep *)reg  [        SET_W-1:0] d3_blk_set_reg;

  // ==========================================================================
  // D0: source choice and array read
  // ==========================================================================
  wire                     evq_head_valid;
  wire [       CORE_W-1:0] evq_head_src;
  wire [   `BHN_TAG_W-1:0] evq_head_tag;
  wire [  `BHN_ADDR_W-1:0] evq_head_addr;
  wire                     evq_done_valid;

  // An Evict cancelled by a row error waits in the re-offer queue and goes
  // ahead of the Evict queue head. While one waits, the head stays put, so
  // at most four Evicts are ever in D1 to D3 or waiting again.
  wire                     reoffer_valid;
  wire [ EVICT_ITEM_W-1:0] reoffer_item;
  wire                     reoffer_push;
  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     reoffer_room;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       CORE_W-1:0] reoffer_src;
  wire [   `BHN_TAG_W-1:0] reoffer_tag;
  wire [  `BHN_ADDR_W-1:0] reoffer_addr;
  wire [       CORE_W-1:0] evict_src;
  wire [   `BHN_TAG_W-1:0] evict_tag;
  wire [  `BHN_ADDR_W-1:0] evict_addr;

  assign {reoffer_src, reoffer_tag, reoffer_addr} = reoffer_item;
  assign evict_src = reoffer_valid ? reoffer_src : evq_head_src;
  assign evict_tag = reoffer_valid ? reoffer_tag : evq_head_tag;
  assign evict_addr = reoffer_valid ? reoffer_addr : evq_head_addr;

  wire [SET_W-1:0] iss_set = iss_addr[9+:SET_W];
  wire [SET_W-1:0] reoffer_set = reoffer_addr[9+:SET_W];
  wire [SET_W-1:0] evq_head_set = evq_head_addr[9+:SET_W];

  // Set in D1 to D3, or bank written by D3. The re-offered Evict and the
  // Evict queue head are compared side by side, and the re-offer valid
  // selects only the result, so no address select comes before the compare.
  wire [      5:0] blocked;

  genvar source;
  generate
    for (source = 0; source < 6; source = source + 1) begin : g_blocked
      wire [SET_W-1:0] set = (source == 0) ? iss_set : (source == 1) ? reoffer_set
          : (source == 2) ? evq_head_set : (source == 3) ? scr_set : (source == 4) ? fl_set
          : pat_set;
      assign blocked[source] = (d1_valid_reg && (d1_blk_set_reg == set))
          || (d2_valid_reg && (d2_blk_set_reg == set)) || (d3_valid_reg && (d3_blk_set_reg == set))
          || (d3_row_write_reg && (((d3_blk_set_reg ^ set) & BANK_MASK) == {SET_W{1'b0}}));
    end
  endgenerate

  wire iss_blocked = blocked[0];
  wire evq_blocked = reoffer_valid ? blocked[1] : blocked[2];
  wire scr_blocked = blocked[3];
  wire fl_blocked = blocked[4];
  wire pat_blocked = blocked[5];

  // Arbitration waits on its own registered copy of the initialization flag,
  // because the flag also drives every RAM input mux. The first slot is
  // granted one cycle after initialization ends.
  reg  arb_init_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arb_init_reg <= 1'b1;
    end else begin
      arb_init_reg <= init_active;
    end
  end

  // An urgent scrub visit, a flush that has waited long enough or an urgent
  // patrol visit takes the slot ahead of the Evict queue and the tracker, in
  // that order. Otherwise the Evict queue and tracker alternate, and flush,
  // scrub and patrol use the slots they leave.
  //
  // The pick_* signals are that choice as if no scrub visit were urgent. The
  // urgency of a visit comes late from the scrubber, so an urgent visit
  // overrides the pick only at the end.
  wire want_scrub = !arb_init_reg && scr_valid && !scr_blocked;
  wire want_flush = !arb_init_reg && fl_valid && !fl_blocked;
  wire want_patrol = !arb_init_reg && pat_valid && !pat_blocked;
  wire flush_first = want_flush && (fl_wait_reg == FLUSH_PATIENCE);
  wire urgent_patrol = want_patrol && pat_urgent;
  wire pick_preempt = flush_first || urgent_patrol;
  wire want_evict = !arb_init_reg && (reoffer_valid || evq_head_valid) && !evq_blocked;
  wire want_tracker = !arb_init_reg && iss_valid && !iss_blocked;
  wire busy = want_evict || want_tracker;
  wire pick_evict = !pick_preempt && want_evict && (!want_tracker || turn_evict_reg);
  wire pick_tracker = !pick_preempt && want_tracker && !pick_evict;
  wire pick_flush = want_flush && (flush_first || (!urgent_patrol && !busy));
  wire pick_scrub = want_scrub && !want_flush && !urgent_patrol && !busy;
  wire pick_patrol = want_patrol && !flush_first
      && (urgent_patrol || (!want_flush && !want_scrub && !busy));
  wire urgent_scrub = scr_urgent && want_scrub;
  wire take_evict = pick_evict && !urgent_scrub;
  wire take_tracker = pick_tracker && !urgent_scrub;
  wire take_flush = pick_flush && !urgent_scrub;
  wire take_scrub = pick_scrub || urgent_scrub;
  wire take_patrol = pick_patrol && !urgent_scrub;

  wire tracker_first = !(want_evict && turn_evict_reg) && !pick_preempt;

  assign iss_ready = !arb_init_reg && !iss_blocked && tracker_first && !urgent_scrub;
  assign scr_ready = take_scrub;
  assign fl_ready  = take_flush;
  assign pat_ready = take_patrol;

  wire d0_valid = take_evict || take_tracker || take_flush || take_scrub || take_patrol;
  wire [SET_W-1:0] d0_maint_set = take_scrub ? scr_set : take_patrol ? pat_set : fl_set;
  wire [`BHN_ADDR_W-1:0] d0_addr = take_evict ? evict_addr : take_tracker ? iss_addr
      : {{ADDR_HI_W{1'b0}}, d0_maint_set, 9'd0};
  wire [SET_W-1:0] d0_set = d0_addr[9+:SET_W];
  wire [CORE_W-1:0] d0_src = take_evict ? evict_src : iss_src;

  // Each source's bank select, corrected-row store hit and array row are
  // formed beside the arbitration and selected at the end, so none waits for
  // the chosen set. The one-hot pick selects the bank select, the array read
  // select (off on a store hit) and the row, and an urgent scrub visit
  // overrides the pick last. u_ecc compares each source's set with the store
  // entries, and the take selects the match. Without a lookup all are zero.
  // The row address is kept apart from d0_set, which also loads the stage
  // registers and the pseudo-LRU read.
  localparam SCRUB_SOURCE = 3;
  wire [D0_SOURCES-1:0] d0_take = {take_patrol, take_scrub, take_flush, take_tracker, take_evict};
  wire [D0_SOURCES-1:0] d0_pick = {pick_patrol, pick_scrub, pick_flush, pick_tracker, pick_evict};
  wire [D0_SOURCES*SET_W-1:0] d0_source_set = {
    pat_set, scr_set, fl_set, iss_set, evict_addr[9+:SET_W]
  };
  wire [D0_SOURCES-1:0] d0_source_hit;
  reg [DIR_BANKS-1:0] source_bank;
  reg [DIR_BANKS-1:0] scrub_bank;
  reg [SET_W-1:0] source_set;
  reg [DIR_BANKS-1:0] pick_bank_sel;
  reg [DIR_BANKS-1:0] pick_read_sel;
  reg [ROW_W-1:0] pick_read_row;
  integer d0_source;

  always @(*) begin
    pick_bank_sel = {DIR_BANKS{1'b0}};
    pick_read_sel = {DIR_BANKS{1'b0}};
    pick_read_row = {ROW_W{1'b0}};
    scrub_bank    = {DIR_BANKS{1'b0}};
    for (d0_source = 0; d0_source < D0_SOURCES; d0_source = d0_source + 1) begin
      source_set = d0_source_set[d0_source*SET_W+:SET_W];
      source_bank = {{(DIR_BANKS - 1) {1'b0}}, 1'b1} << (source_set & BANK_MASK);
      pick_bank_sel = pick_bank_sel | (source_bank & {DIR_BANKS{d0_pick[d0_source]}});
      pick_read_sel = pick_read_sel
          | (source_bank & {DIR_BANKS{d0_pick[d0_source] && !d0_source_hit[d0_source]}});
      pick_read_row = pick_read_row | (source_set[SET_W-1:BANK_SH] & {ROW_W{d0_pick[d0_source]}});
      if (d0_source == SCRUB_SOURCE) begin
        scrub_bank = source_bank;
      end
    end
  end

  wire [DIR_BANKS-1:0] scrub_read_sel = scrub_bank & {DIR_BANKS{!d0_source_hit[SCRUB_SOURCE]}};
  wire [DIR_BANKS-1:0] d0_bank_sel = !scr_urgent ? pick_bank_sel
      : want_scrub ? scrub_bank : pick_bank_sel;
  wire [DIR_BANKS-1:0] d0_read_sel = !scr_urgent ? pick_read_sel
      : want_scrub ? scrub_read_sel : pick_read_sel;
  wire [ROW_W-1:0] d0_row = !scr_urgent ? pick_read_row
      : want_scrub ? scr_set[SET_W-1:BANK_SH] : pick_read_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_evict_reg <= 1'b0;
    end else if (take_evict) begin
      turn_evict_reg <= 1'b0;
    end else if (take_tracker) begin
      turn_evict_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || take_flush || !fl_valid) begin
      fl_wait_reg <= 3'd0;
    end else if (fl_wait_reg != FLUSH_PATIENCE) begin
      fl_wait_reg <= fl_wait_reg + 3'd1;
    end
  end

  // A flush names no address, so its victim line takes the slice bits of
  // earlier requests. A valid way exists only after such a request.
  always @(posedge clk) begin
    if (take_evict || take_tracker) begin
      slice_bits_reg <= d0_addr[8:6];
    end
  end

  // Evict queue
  bhn_evict_queue #(
      .NUM_CORES  (NUM_CORES),
      .EVQ_ENTRIES(EVQ_ENTRIES)
  ) u_evict_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (evq_in_valid),
      .in_ready  (evq_in_ready),
      .in_src    (evq_in_src),
      .in_tag    (evq_in_tag),
      .in_addr   (evq_in_addr),
      .head_valid(evq_head_valid),
      .head_src  (evq_head_src),
      .head_tag  (evq_head_tag),
      .head_addr (evq_head_addr),
      .head_take (take_evict && !reoffer_valid),
      .done_valid(evq_done_valid),
      .done_src  (d3_src_reg),
      .done_tag  (d3_evq_tag_reg),
      .done_addr (d3_addr_reg),
      .rsp_valid (rsp_evq_valid),
      .rsp_ready (rsp_evq_ready),
      .rsp_flit  (rsp_evq_flit)
  );

  // Its occupancy is bounded by the Evicts in flight, so it is not used.
  /* verilator lint_off PINCONNECTEMPTY */
  bhn_fifo #(
      .DEPTH   (REOFFER_DEPTH),
      .WIDTH   (EVICT_ITEM_W),
      .HEAD_REG(1)
  ) u_reoffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reoffer_push),
      .in_ready (reoffer_room),
      .in_data  ({d3_src_reg, d3_evq_tag_reg, d3_addr_reg}),
      .out_valid(reoffer_valid),
      .out_ready(take_evict),
      .out_data (reoffer_item),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Directory banks and their check arrays
  wire [  ROW_BITS-1:0] bank_rdata                                                  [0:DIR_BANKS-1];
  wire [CHECK_BITS-1:0] check_rdata                                                 [0:DIR_BANKS-1];
  wire [  ROW_BITS-1:0] d3_row_new;
  wire [  ROW_BITS-1:0] wr_row;
  wire [CHECK_BITS-1:0] wr_check;
  wire                  init_write = init_active && ({16'd0, init_row} < ROWS_WORD);
  wire [     ROW_W-1:0] d3_row = d3_set[SET_W-1:BANK_SH];

  genvar bank;
  generate
    for (bank = 0; bank < DIR_BANKS; bank = bank + 1) begin : g_bank
      wire             bank_read = d0_bank_sel[bank];
      wire             bank_write = d3_row_write_reg && ((d3_set & BANK_MASK) == bank);
      wire             ce = init_active ? init_write : (bank_read || bank_write);
      wire             we = init_active || bank_write;
      wire [ROW_W-1:0] addr = init_active ? init_row[ROW_W-1:0] : (bank_write ? d3_row : d0_row);

      bhn_ram_sp #(
          .DEPTH(ROWS),
          .WIDTH(ROW_BITS)
      ) u_ram (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(init_active ? {ROW_BITS{1'b0}} : wr_row),
          .rdata(bank_rdata[bank])
      );

      bhn_ram_sp #(
          .DEPTH    (ROWS),
          .WIDTH    (CHECK_BITS),
          .TILE_BITS(32)
      ) u_check (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(init_active ? {CHECK_BITS{1'b0}} : wr_check),
          .rdata(check_rdata[bank])
      );
    end
  endgenerate

  // PLRU bits
  wire [WAYS-2:0] plru_bits;

  bhn_plru #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_plru (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_active(init_active),
      .init_row   (init_row),
      .rd_en      (d0_valid),
      .rd_set     (d0_set),
      .rd_bits    (plru_bits),
      .touch_en   (d3_touch_reg),
      .touch_set  (d3_set),
      .touch_way  (d3_way_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg  <= 1'b0;
      d1_evict_reg  <= 1'b0;
      d1_scrub_reg  <= 1'b0;
      d1_flush_reg  <= 1'b0;
      d1_patrol_reg <= 1'b0;
    end else begin
      d1_valid_reg  <= d0_valid;
      d1_evict_reg  <= take_evict;
      d1_scrub_reg  <= take_scrub;
      d1_flush_reg  <= take_flush;
      d1_patrol_reg <= take_patrol;
    end
  end

  always @(posedge clk) begin
    d1_addr_reg      <= d0_addr;
    d1_blk_set_reg   <= d0_set;
    d1_src_reg       <= d0_src;
    d1_class_reg     <= iss_class;
    d1_id_reg        <= iss_id;
    d1_evq_tag_reg   <= evict_tag;
    d1_fl_way_reg    <= fl_way;
    d1_bank_sel_reg  <= {WAYS{d0_read_sel}};
    d1_array_sel_reg <= d0_bank_sel;
  end

  // ==========================================================================
  // D1: tag compare, per-way decode, live map, locked ways
  // ==========================================================================
  wire    [  ROW_BITS-1:0] d1_row;

  // The read bank has its own one-hot register, one copy for each way,
  // because the row select drives every bit of the row and would load the
  // address register, and one copy would sit behind a wide buffer tree. The
  // select is all zero when the corrected-row store serves the lookup, and
  // the store's row is OR-ed in, so the store adds no mux level. The check
  // bits and the syndromes always see the array, through a second select.
  reg     [  ROW_BITS-1:0] d1_row_select;
  reg     [  ROW_BITS-1:0] d1_array_row;
  reg     [CHECK_BITS-1:0] d1_check_row;
  wire    [  ROW_BITS-1:0] d1_store_row;
  integer                  read_bank;
  integer                  read_way;
  always @(*) begin
    d1_row_select = {ROW_BITS{1'b0}};
    d1_array_row  = {ROW_BITS{1'b0}};
    d1_check_row  = {CHECK_BITS{1'b0}};
    for (read_bank = 0; read_bank < DIR_BANKS; read_bank = read_bank + 1) begin
      for (read_way = 0; read_way < WAYS; read_way = read_way + 1) begin
        d1_row_select[read_way*SLOT_W+:SLOT_W] = d1_row_select[read_way*SLOT_W+:SLOT_W]
            | (bank_rdata[read_bank][read_way*SLOT_W+:SLOT_W]
            & {SLOT_W{d1_bank_sel_reg[read_way*DIR_BANKS+read_bank]}});
      end
      d1_array_row = d1_array_row | (bank_rdata[read_bank] & {ROW_BITS{d1_array_sel_reg[read_bank]}});
      d1_check_row = d1_check_row
          | (check_rdata[read_bank] & {CHECK_BITS{d1_array_sel_reg[read_bank]}});
    end
  end

  assign d1_row = d1_row_select | d1_store_row;

  wire [       WAYS-1:0] d1_hit;
  wire [       WAYS-1:0] d1_way_valid;
  wire [       WAYS-1:0] d1_locked;
  wire [       WAYS-1:0] d1_live_spec;
  wire [       WAYS-1:0] d1_dead_way;
  wire [       WAYS-1:0] d1_own_live;
  wire [       WAYS-1:0] d1_own_exact;
  wire [     WAYS*3-1:0] d1_spec_live;
  wire [       WAYS-1:0] d1_wr_live;
  wire [       WAYS-1:0] d1_wr_dead;
  wire [  WAYS*WAYS-1:0] d1_count_gt;
  wire [     WAYS*3-1:0] d1_stale_ptr;
  wire [       WAYS-1:0] d1_stale_wr;
  wire [            3:0] d1_req_live;
  wire [  NUM_CORES-1:0] d1_active;
  wire [NUM_CORES*2-1:0] d1_epoch;

  bhn_dir_ways #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .SHARER_FMT (SHARER_FMT),
      .TRACKERS   (TRACKERS),
      .ACK_ENTRIES(ACK_ENTRIES),
      .TAG_W      (TAG_W),
      .SLOT_W     (SLOT_W)
  ) u_ways (
      .row        (d1_row),
      .tag        (d1_addr_reg[TAG_LSB+:TAG_W]),
      .set        (d1_set),
      .maint      (d1_scrub_reg || d1_flush_reg || d1_patrol_reg),
      .src        (d1_src_reg),
      .live_map   (live_map),
      .dead_map   (dead_map),
      .lock_valid (lock_valid),
      .lock_set   (lock_set),
      .lock_way   (lock_way),
      .alock_valid(alock_valid),
      .alock_set  (alock_set),
      .alock_way  (alock_way),
      .hit        (d1_hit),
      .way_valid  (d1_way_valid),
      .locked     (d1_locked),
      .live_spec  (d1_live_spec),
      .dead_way   (d1_dead_way),
      .own_live   (d1_own_live),
      .own_exact  (d1_own_exact),
      .spec_live  (d1_spec_live),
      .wr_live    (d1_wr_live),
      .wr_dead    (d1_wr_dead),
      .count_gt   (d1_count_gt),
      .stale_ptr  (d1_stale_ptr),
      .stale_wr   (d1_stale_wr),
      .req_live   (d1_req_live),
      .active     (d1_active),
      .epoch      (d1_epoch)
  );

  // ==========================================================================
  // Row check, correction and corrected-row store
  // ==========================================================================
  wire                d2_cancel;
  wire [ROW_BITS-1:0] d2_row_fixed;
  wire [ROW_BITS-1:0] d3_row_resolved;
  wire [         7:0] d3_entry_check;

  // The store hit of the chosen source is seen by the bound checkers only.
  /* verilator lint_off PINCONNECTEMPTY */
  bhn_dir_ecc #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .SLOT_W    (SLOT_W),
      .D0_SOURCES(D0_SOURCES)
  ) u_ecc (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .d0_set         (d0_set),
      .d0_source_set  (d0_source_set),
      .d0_source_take (d0_take),
      .d0_source_hit  (d0_source_hit),
      .d0_store_hit   (),
      .d1_valid       (d1_valid_reg),
      .d1_array_row   (d1_array_row),
      .d1_check_row   (d1_check_row),
      .d1_store_row   (d1_store_row),
      .d2_valid       (d2_valid_reg),
      .d2_row         (d2_row_reg),
      .d2_cancel      (d2_cancel),
      .d2_row_fixed   (d2_row_fixed),
      .d3_valid       (d3_valid_reg),
      .d3_cancel      (d3_cancel_reg),
      .d3_write       (d3_row_write_reg),
      .d3_set         (d3_set),
      .d3_row         (d3_row_new),
      .d3_resolved_row(d3_row_resolved),
      .d3_entry_check (d3_entry_check),
      .d3_target      (d3_target_reg),
      .d3_has_target  (d3_target_reg != {WAYS{1'b0}}),
      .d3_way         (d3_way_reg),
      .wr_row         (wr_row),
      .wr_check       (wr_check),
      .inj_armed      (inj_armed),
      .inj_bit0       (inj_bit0),
      .inj_bit1       (inj_bit1),
      .inj_double     (inj_double),
      .inj_way        (inj_way),
      .inj_target     (inj_target),
      .inj_done       (inj_done),
      .ecc_valid      (ecc_valid),
      .ecc_ce_count   (ecc_ce_count),
      .ecc_ue_count   (ecc_ue_count),
      .ecc_hard       (ecc_hard),
      .ecc_set        (ecc_set),
      .ecc_ce_way     (ecc_ce_way),
      .ecc_ce_syndrome(ecc_ce_syndrome),
      .ecc_ue_way     (ecc_ue_way)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    if (!rst_n) begin
      d2_valid_reg <= 1'b0;
      d2_evict_reg <= 1'b0;
      d2_scrub_reg <= 1'b0;
      d2_flush_reg <= 1'b0;
      d2_patrol_reg <= 1'b0;
      d2_visit_reg <= 1'b0;
      d2_flush_pick_reg <= 1'b0;
    end else begin
      d2_valid_reg <= d1_valid_reg;
      d2_evict_reg <= d1_evict_reg;
      d2_scrub_reg <= d1_scrub_reg;
      d2_flush_reg <= d1_flush_reg;
      d2_patrol_reg <= d1_patrol_reg;
      d2_visit_reg <= d1_scrub_reg || d1_patrol_reg;
      d2_flush_pick_reg <= d1_flush_reg;
    end
  end

  always @(posedge clk) begin
    d2_addr_reg      <= d1_addr_reg;
    d2_blk_set_reg   <= d1_blk_set_reg;
    d2_src_reg       <= d1_src_reg;
    d2_id_reg        <= d1_id_reg;
    d2_evq_tag_reg   <= d1_evq_tag_reg;
    d2_fl_way_reg    <= d1_fl_way_reg;
    d2_row_reg       <= d1_row;
    d2_hit_reg       <= d1_hit;
    d2_way_valid_reg <= d1_way_valid;
    d2_locked_reg    <= d1_locked;
    d2_live_spec_reg <= d1_live_spec;
    d2_dead_way_reg  <= d1_dead_way;
    d2_own_live_reg  <= d1_own_live;
    d2_own_exact_reg <= d1_own_exact;
    d2_spec_live_reg <= d1_spec_live;
    d2_wr_live_reg   <= d1_wr_live;
    d2_wr_dead_reg   <= d1_wr_dead;
    d2_count_gt_reg  <= d1_count_gt;
    d2_stale_ptr_reg <= d1_stale_ptr;
    d2_stale_wr_reg  <= d1_stale_wr;
    d2_plru_reg      <= plru_bits;
    d2_req_live_reg  <= d1_req_live;
    d2_active_reg    <= d1_active;
    d2_epoch_reg     <= d1_epoch;
  end

  // ==========================================================================
  // D2: hit select, conflicts, victim choice, directory decision
  // ==========================================================================
  // Insertions of the last two cycles may not be in the free count yet.
  wire [EVB_CNT_W-1:0] evb_in_flight;

  assign evb_in_flight = {{(EVB_CNT_W - 1) {1'b0}}, d3_insert_reg}
      + {{(EVB_CNT_W - 1) {1'b0}}, d4_insert_reg};
  wire                     evb_room = (evb_free_count > evb_in_flight);

  wire [              2:0] op;
  wire                     write;
  wire                     touch;
  wire                     insert;
  wire                     replay;
  wire                     fail;
  wire                     atomic_fail;
  wire                     snp_valid;
  wire [`BHN_SNP_OP_W-1:0] snp_op;
  wire                     snp_all;
  wire                     snp_other;
  wire [    NUM_CORES-1:0] hit_holders;
  wire [    NUM_CORES-1:0] requester_bit;
  wire [       CORE_W-1:0] fwd_owner;
  wire                     need_wbl;
  wire                     data_mem;
  wire                     data_none;
  wire [ `BHN_STATE_W-1:0] grant;
  wire [`BHN_STATUS_W-1:0] status;
  wire                     wb_accept;
  wire                     need_ack;
  wire                     lock;
  wire [         WAYS-1:0] target;
  wire [        WAY_W-1:0] way_chosen;
  // Only the state of the chosen entry is read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       SLOT_W-1:0] entry_chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       SLOT_W-1:0] hit_entry;
  wire [              2:0] entry_stale_ptr;
  wire                     entry_stale_wr;
  wire                     spec_rd_set;
  wire                     spec_wr_set;
  wire [              1:0] spec_epoch;
  wire [    NUM_CORES-1:0] victim_holders;
  wire [        TAG_W-1:0] victim_tag;
  wire                     victim_owner_e;
  wire                     abort_any;
  wire                     abort_victim;
  wire                     abort_holders;
  wire                     abort_requester;
  wire                     abort_req_false;
  wire [    NUM_CORES-1:0] victim_aborts;
  wire [    NUM_CORES-1:0] victim_false;
  wire [    NUM_CORES-1:0] conflict;
  wire [    NUM_CORES-1:0] conflict_false;
  wire [ `BHN_CAUSE_W-1:0] abort_cause;
  wire                     fl_retry;
  wire                     fl_evict;

  bhn_dir_decide #(
      .NUM_CORES (NUM_CORES),
      .WAYS      (WAYS),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_decide (
      .clk            (clk),
      .d0_src         (iss_src),
      .d1_src         (d1_src_reg),
      .start_ts       (start_ts),
      .d1_row         (d1_row),
      .d1_hit         (d1_hit),
      .d1_active      (d1_active),
      .evict          (d2_evict_reg),
      .scrub          (d2_visit_reg),
      .flush          (d2_flush_reg),
      .flush_pick     (d2_flush_pick_reg),
      .fl_way         (d2_fl_way_reg),
      .d1_class       (d1_class_reg),
      .src            (d2_src_reg),
      .req_live       (d2_req_live_reg),
      .active         (d2_active_reg),
      .older_wins     (older_wins),
      .evb_room       (evb_room),
      .row            (d2_row_reg),
      .hit            (d2_hit_reg),
      .way_valid      (d2_way_valid_reg),
      .locked         (d2_locked_reg),
      .live_spec      (d2_live_spec_reg),
      .dead_way       (d2_dead_way_reg),
      .own_live       (d2_own_live_reg),
      .own_exact      (d2_own_exact_reg),
      .spec_live      (d2_spec_live_reg),
      .wr_live        (d2_wr_live_reg),
      .wr_dead        (d2_wr_dead_reg),
      .stale_ptr      (d2_stale_ptr_reg),
      .stale_wr       (d2_stale_wr_reg),
      .count_gt       (d2_count_gt_reg),
      .plru           (d2_plru_reg),
      .op             (op),
      .write          (write),
      .touch          (touch),
      .insert         (insert),
      .replay         (replay),
      .fail           (fail),
      .atomic_fail    (atomic_fail),
      .snp_valid      (snp_valid),
      .snp_op         (snp_op),
      .snp_all        (snp_all),
      .snp_other      (snp_other),
      .hit_holders    (hit_holders),
      .requester_bit  (requester_bit),
      .owner          (fwd_owner),
      .need_wbl       (need_wbl),
      .data_mem       (data_mem),
      .data_none      (data_none),
      .grant          (grant),
      .status         (status),
      .wb_accept      (wb_accept),
      .need_ack       (need_ack),
      .lock           (lock),
      .target         (target),
      .way            (way_chosen),
      .hit_entry      (hit_entry),
      .entry          (entry_chosen),
      .entry_stale_ptr(entry_stale_ptr),
      .entry_stale_wr (entry_stale_wr),
      .spec_rd_set    (spec_rd_set),
      .spec_wr_set    (spec_wr_set),
      .spec_epoch     (spec_epoch),
      .victim_holders (victim_holders),
      .victim_tag     (victim_tag),
      .victim_owner_e (victim_owner_e),
      .abort_any      (abort_any),
      .abort_victim   (abort_victim),
      .abort_holders  (abort_holders),
      .abort_requester(abort_requester),
      .abort_req_false(abort_req_false),
      .victim_aborts  (victim_aborts),
      .victim_false   (victim_false),
      .conflict       (conflict),
      .conflict_false (conflict_false),
      .abort_cause    (abort_cause),
      .fl_retry       (fl_retry),
      .fl_evict       (fl_evict)
  );

  // Check bits of every new entry the decision can pick. Each form is
  // encoded from the hit way and from an empty entry (the way a dropped
  // writer left), and D3 selects by the registered operation, so the late
  // decision reaches the check arrays through a select only.
  wire [ENTRY_FORMS*8-1:0] hit_form_check;
  wire [ENTRY_FORMS*8-1:0] empty_form_check;

  genvar form;
  generate
    for (form = 0; form < ENTRY_FORMS; form = form + 1) begin : g_form
      localparam [2:0] OP = (form == FORM_KEEP) ? ENC_KEEP : (form == FORM_KEEP + 1) ? ENC_MARK
          : (form < FORM_ADD) ? ENC_OWNER : (form < FORM_REMOVE) ? ENC_ADD
          : (form == FORM_REMOVE) ? ENC_REMOVE : ENC_CLEAR;
      localparam READ = (form == FORM_KEEP + 1) || (form == FORM_OWNER + 2)
          || (form == FORM_OWNER + 3) || (form == FORM_ADD + 1);
      localparam WRITE = (form == FORM_OWNER + 1) || (form == FORM_OWNER + 3);
      wire [SLOT_W-1:0] hit_form;
      wire [SLOT_W-1:0] empty_form;

      /* verilator lint_off PINCONNECTEMPTY */
      bhn_sharer_enc #(
          .NUM_CORES (NUM_CORES),
          .SHARER_FMT(SHARER_FMT),
          .TAG_W     (TAG_W),
          .SLOT_W    (SLOT_W)
      ) u_hit_enc (
          .entry_in    (hit_entry),
          .op          (OP),
          .core        (d2_src_reg),
          .tag_in      (d2_addr_reg[TAG_LSB+:TAG_W]),
          .stale_ptr   (entry_stale_ptr),
          .stale_wr    (entry_stale_wr),
          .spec_rd_set (READ != 0),
          .spec_wr_set (WRITE != 0),
          .spec_epoch  (spec_epoch),
          .entry_out   (hit_form),
          .has_spec    (),
          .overflow_new()
      );

      bhn_sharer_enc #(
          .NUM_CORES (NUM_CORES),
          .SHARER_FMT(SHARER_FMT),
          .TAG_W     (TAG_W),
          .SLOT_W    (SLOT_W)
      ) u_empty_enc (
          .entry_in    ({SLOT_W{1'b0}}),
          .op          (OP),
          .core        (d2_src_reg),
          .tag_in      (d2_addr_reg[TAG_LSB+:TAG_W]),
          .stale_ptr   (entry_stale_ptr),
          .stale_wr    (entry_stale_wr),
          .spec_rd_set (READ != 0),
          .spec_wr_set (WRITE != 0),
          .spec_epoch  (spec_epoch),
          .entry_out   (empty_form),
          .has_spec    (),
          .overflow_new()
      );

      bhn_secded #(
          .DATA_W(SLOT_W)
      ) u_hit_check (
          .enc_data       (hit_form),
          .enc_check      (hit_form_check[form*8+:8]),
          .dec_syndrome   (8'd0),
          .dec_data       ({SLOT_W{1'b0}}),
          .dec_check      (8'd0),
          .dec_data_fixed (),
          .dec_check_fixed(),
          .dec_single     (),
          .dec_double     ()
      );

      bhn_secded #(
          .DATA_W(SLOT_W)
      ) u_empty_check (
          .enc_data       (empty_form),
          .enc_check      (empty_form_check[form*8+:8]),
          .dec_syndrome   (8'd0),
          .dec_data       ({SLOT_W{1'b0}}),
          .dec_check      (8'd0),
          .dec_data_fixed (),
          .dec_check_fixed(),
          .dec_single     (),
          .dec_double     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // An atomic failed for its core's live epoch is replayed instead when that
  // epoch has since been aborted, as the dead map or the abort now in D3
  // shows. An abort reaches the live map only after the next two lookups
  // have taken their D1 snapshot. Each D3 vector is selected by the core
  // before the flags combine them, so the flags load one gate here.
  wire [3:0] d2_req_dead = dead_map[d2_src_reg*4+:4];
  wire d3_aborts_src = (d3_abort_victim_reg && d3_victim_aborts_reg[d2_src_reg])
      || (d3_abort_holders_reg && d3_conflict_reg[d2_src_reg])
      || (d3_abort_req_reg && d3_requester_reg[d2_src_reg]);
  wire d2_req_ended = ((d2_req_dead & d2_req_live_reg) != 4'b0000)
      || (d3_abort_reg && d3_aborts_src);
  wire atomic_retry = atomic_fail && d2_req_ended;
  wire d2_replay = replay || atomic_retry;

  // A cancelled lookup only writes its corrected row, and a patrol visit
  // writes nothing of its own.
  wire d2_hold = d2_cancel || d2_patrol_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d3_valid_reg     <= 1'b0;
      d3_evict_reg     <= 1'b0;
      d3_scrub_reg     <= 1'b0;
      d3_flush_reg     <= 1'b0;
      d3_patrol_reg    <= 1'b0;
      d3_cancel_reg    <= 1'b0;
      d3_write_reg     <= 1'b0;
      d3_row_write_reg <= 1'b0;
      d3_touch_reg     <= 1'b0;
      d3_insert_reg    <= 1'b0;
      d3_abort_reg     <= 1'b0;
      d4_insert_reg    <= 1'b0;
    end else begin
      d3_valid_reg     <= d2_valid_reg;
      d3_evict_reg     <= d2_evict_reg;
      d3_scrub_reg     <= d2_scrub_reg;
      d3_flush_reg     <= d2_flush_reg;
      d3_patrol_reg    <= d2_patrol_reg;
      d3_cancel_reg    <= d2_cancel;
      d3_write_reg     <= d2_valid_reg && write && !d2_hold;
      d3_row_write_reg <= d2_cancel || (d2_valid_reg && write && !d2_patrol_reg);
      d3_touch_reg     <= d2_valid_reg && touch && !d2_hold;
      d3_insert_reg    <= d2_valid_reg && insert && !d2_hold;
      d3_abort_reg     <= d2_valid_reg && abort_any && !atomic_retry && !d2_hold;
      d4_insert_reg    <= d3_insert_reg;
    end
  end

  always @(posedge clk) begin
    d3_addr_reg           <= d2_addr_reg;
    d3_blk_set_reg        <= d2_blk_set_reg;
    d3_src_reg            <= d2_src_reg;
    d3_id_reg             <= d2_id_reg;
    d3_evq_tag_reg        <= d2_evq_tag_reg;
    d3_row_reg            <= d2_row_fixed;
    d3_target_reg         <= target & {WAYS{!d2_cancel}};
    d3_way_reg            <= way_chosen;
    d3_entry_reg          <= hit_entry;
    d3_entry_zero_reg     <= (entry_chosen[ENTRY_STATE+:ENTRY_STATE_W] == DS_I);
    d3_hit_check_reg      <= hit_form_check;
    d3_empty_check_reg    <= empty_form_check;
    d3_op_reg             <= op;
    d3_stale_ptr_reg      <= entry_stale_ptr;
    d3_stale_wr_reg       <= entry_stale_wr;
    d3_way_stale_ptr_reg  <= d2_stale_ptr_reg & {(WAYS * 3) {!d2_cancel}};
    d3_way_stale_wr_reg   <= d2_stale_wr_reg & {WAYS{!d2_cancel}};
    d3_way_dead_reg       <= d2_wr_dead_reg & {WAYS{!d2_cancel}};
    d3_spec_rd_reg        <= spec_rd_set;
    d3_spec_wr_reg        <= spec_wr_set;
    d3_spec_epoch_reg     <= spec_epoch;
    d3_replay_reg         <= d2_replay || d2_cancel;
    d3_fail_reg           <= fail;
    d3_snp_valid_reg      <= snp_valid;
    d3_snp_op_reg         <= snp_op;
    d3_snp_all_reg        <= snp_all;
    d3_snp_other_reg      <= snp_other;
    d3_holders_reg        <= hit_holders;
    d3_requester_reg      <= requester_bit;
    d3_owner_reg          <= fwd_owner;
    d3_need_wbl_reg       <= need_wbl;
    d3_data_mem_reg       <= data_mem;
    d3_data_none_reg      <= data_none;
    d3_grant_reg          <= grant;
    d3_status_reg         <= status;
    d3_wb_accept_reg      <= wb_accept;
    d3_need_ack_reg       <= need_ack;
    d3_lock_reg           <= lock && !d2_cancel;
    d3_victim_tgt_reg     <= victim_holders;
    d3_victim_tag_reg     <= victim_tag;
    d3_victim_owner_e_reg <= victim_owner_e;
    d3_abort_victim_reg   <= abort_victim;
    d3_abort_holders_reg  <= abort_holders;
    d3_abort_req_reg      <= abort_requester;
    d3_req_false_reg      <= abort_requester && abort_req_false;
    d3_victim_aborts_reg  <= victim_aborts;
    d3_victim_false_reg   <= victim_false;
    d3_conflict_reg       <= conflict;
    d3_conflict_false_reg <= conflict_false;
    d3_abort_cause_reg    <= abort_cause;
    d3_epoch_reg          <= d2_epoch_reg;
    d3_fl_retry_reg       <= fl_retry || d2_cancel;
    d3_fl_evict_reg       <= fl_evict && !d2_cancel;
  end

  // Abort cores and snoop targets
  //
  // The holder branch of the decision is reached only when the requester
  // wins, so the conflict set registered here equals the holders' aborts.
  // A snoop of the other holders leaves out the requester.
  wire [NUM_CORES-1:0] d3_abort_cores;
  wire [NUM_CORES-1:0] d3_abort_false;
  wire [NUM_CORES-1:0] d3_snp_targets;

  assign d3_abort_cores = ({NUM_CORES{d3_abort_victim_reg}} & d3_victim_aborts_reg)
      | ({NUM_CORES{d3_abort_holders_reg}} & d3_conflict_reg)
      | ({NUM_CORES{d3_abort_req_reg}} & d3_requester_reg);
  assign d3_abort_false = ({NUM_CORES{d3_abort_victim_reg}} & d3_victim_false_reg)
      | ({NUM_CORES{d3_abort_holders_reg}} & d3_conflict_false_reg)
      | ({NUM_CORES{d3_req_false_reg}} & d3_requester_reg);
  assign d3_snp_targets = d3_holders_reg & {NUM_CORES{d3_snp_all_reg || d3_snp_other_reg}}
      & ~({NUM_CORES{d3_snp_other_reg}} & d3_requester_reg);

  // ==========================================================================
  // D3: encode, resolve, write, results
  // ==========================================================================
  // The entry register holds the hit way. A hit way is S or E, so the state
  // of the chosen entry tells whether a dropped writer emptied it or nothing
  // hit, and that one late bit is applied here instead of loading the entry.
  wire [SLOT_W-1:0] d3_entry = d3_entry_reg & {SLOT_W{!d3_entry_zero_reg}};
  wire [SLOT_W-1:0] new_entry;
  wire              new_has_spec;
  wire              new_overflow;

  bhn_sharer_enc #(
      .NUM_CORES (NUM_CORES),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_enc (
      .entry_in    (d3_entry),
      .op          (d3_op_reg),
      .core        (d3_src_reg),
      .tag_in      (d3_addr_reg[TAG_LSB+:TAG_W]),
      .stale_ptr   (d3_stale_ptr_reg),
      .stale_wr    (d3_stale_wr_reg),
      .spec_rd_set (d3_spec_rd_reg),
      .spec_wr_set (d3_spec_wr_reg),
      .spec_epoch  (d3_spec_epoch_reg),
      .entry_out   (new_entry),
      .has_spec    (new_has_spec),
      .overflow_new(new_overflow)
  );

  // Other ways of the row, stale bits resolved
  wire [WAYS-1:0] resolved_spec;

  genvar slot;
  generate
    for (slot = 0; slot < WAYS; slot = slot + 1) begin : g_slot
      wire [SLOT_W-1:0] resolved;

      bhn_dir_resolve #(
          .NUM_CORES (NUM_CORES),
          .SHARER_FMT(SHARER_FMT),
          .TAG_W     (TAG_W),
          .SLOT_W    (SLOT_W)
      ) u_resolve (
          .entry_in (d3_row_reg[slot*SLOT_W+:SLOT_W]),
          .stale_ptr(d3_way_stale_ptr_reg[slot*3+:3]),
          .stale_wr (d3_way_stale_wr_reg[slot]),
          .wr_dead  (d3_way_dead_reg[slot]),
          .entry_out(resolved),
          .has_spec (resolved_spec[slot])
      );

      assign d3_row_resolved[slot*SLOT_W+:SLOT_W] = resolved;
      assign d3_row_new[slot*SLOT_W+:SLOT_W] = d3_target_reg[slot] ? new_entry : resolved;
    end
  endgenerate

  // Check bits of the new entry
  reg     [FORM_W-1:0] d3_form;
  reg     [       7:0] entry_check;
  integer              check_form;

  always @(*) begin
    case (d3_op_reg)
      ENC_OWNER: d3_form = FORM_OWNER + {2'd0, d3_spec_rd_reg, d3_spec_wr_reg};
      ENC_ADD: d3_form = FORM_ADD + {3'd0, d3_spec_rd_reg};
      ENC_REMOVE: d3_form = FORM_REMOVE;
      ENC_CLEAR: d3_form = FORM_CLEAR;
      ENC_MARK: d3_form = FORM_KEEP + {3'd0, d3_spec_rd_reg};
      default: d3_form = FORM_KEEP;
    endcase
    entry_check = 8'd0;
    for (check_form = 0; check_form < ENTRY_FORMS; check_form = check_form + 1) begin
      if (d3_form == check_form[FORM_W-1:0]) begin
        entry_check = d3_entry_zero_reg ? d3_empty_check_reg[check_form*8+:8]
            : d3_hit_check_reg[check_form*8+:8];
      end
    end
  end

  assign d3_entry_check = entry_check;

  assign evb_ins_valid = d3_insert_reg;
  assign evb_ins_line = {
    d3_victim_tag_reg, d3_set, d3_flush_reg ? slice_bits_reg : d3_addr_reg[8:6]
  };
  assign evb_ins_tgt = d3_victim_tgt_reg;
  assign evb_ins_owner_e = d3_victim_owner_e_reg;

  // Speculative set map
  wire row_has_spec = ((d3_target_reg != {WAYS{1'b0}}) && new_has_spec)
      || ((resolved_spec & ~d3_target_reg) != {WAYS{1'b0}});

  bhn_spec_set_map #(
      .SETS(SETS)
  ) u_spec_set_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark_valid (d3_write_reg && row_has_spec),
      .mark_set   (d3_set),
      .clear_valid(d3_write_reg && !row_has_spec),
      .clear_set  (d3_set),
      .map        (spec_set_map)
  );

  // Abort request
  assign abr_valid       = d3_abort_reg;
  assign abr_cores       = d3_abort_cores;
  assign abr_epochs      = d3_epoch_reg;
  assign abr_cause       = d3_abort_cause_reg;
  assign abr_false       = d3_abort_false;

  // Evict, flush, scrub and patrol completion
  assign evq_done_valid  = d3_valid_reg && d3_evict_reg && !d3_cancel_reg;
  assign reoffer_push    = d3_valid_reg && d3_evict_reg && d3_cancel_reg;
  assign fl_done_valid   = d3_valid_reg && d3_flush_reg;
  assign fl_done_retry   = d3_fl_retry_reg;
  assign fl_done_evict   = d3_fl_evict_reg;
  assign scr_done_valid  = d3_valid_reg && d3_scrub_reg;
  assign scr_done_cancel = d3_cancel_reg;
  assign pat_done_valid  = d3_valid_reg && d3_patrol_reg;
  assign pat_done_cancel = d3_cancel_reg;

  // Tracker result
  wire d3_request = !d3_evict_reg && !d3_scrub_reg && !d3_flush_reg && !d3_patrol_reg;

  assign d3_valid       = d3_valid_reg && d3_request;
  assign d3_id          = d3_id_reg;
  assign d3_replay      = d3_replay_reg;
  assign d3_fail        = d3_fail_reg;
  assign d3_way         = d3_way_reg;
  assign d3_snp_op      = d3_snp_op_reg;
  assign d3_snp_valid   = d3_snp_valid_reg;
  assign d3_snp_tgt     = d3_snp_targets;
  assign d3_owner       = d3_owner_reg;
  assign d3_need_wbl    = d3_need_wbl_reg;
  assign d3_data_mem    = d3_data_mem_reg;
  assign d3_data_none   = d3_data_none_reg;
  assign d3_grant       = d3_grant_reg;
  assign d3_status      = d3_status_reg;
  assign d3_wb_accept   = d3_wb_accept_reg;
  assign d3_need_ack    = d3_need_ack_reg;
  assign d3_lock        = d3_lock_reg;

  // Interlock view for the tracker
  assign blk_set_valid  = {d3_valid_reg, d2_valid_reg, d1_valid_reg};
  assign blk_set        = {d3_set, d2_set, d1_set};
  assign blk_bank_valid = d3_row_write_reg;
  assign blk_bank       = d3_set[BANK_W-1:0] & BANK_MASK[BANK_W-1:0];

  // Event counters
  assign cnt_lookup     = d3_valid_reg;
  assign cnt_evict      = d3_insert_reg;
  assign cnt_overflow   = d3_write_reg && (d3_target_reg != {WAYS{1'b0}}) && new_overflow;

endmodule
