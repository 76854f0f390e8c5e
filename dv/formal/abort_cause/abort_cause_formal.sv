// ============================================================================
// abort_cause_formal.sv : D2 decision raises only the four slice causes
// ============================================================================
`include "bhn_defs.vh"

module abort_cause_formal #(
    parameter NUM_CORES  = 4,
    parameter WAYS       = 2,
    parameter SHARER_FMT = 0,
    parameter TAG_W      = 38,
    parameter SLOT_W     = 73
) (
    input wire                           clk,
    input wire [  $clog2(NUM_CORES)-1:0] d0_src,
    input wire [  $clog2(NUM_CORES)-1:0] d1_src,
    input wire [NUM_CORES*`BHN_TS_W-1:0] start_ts,
    input wire [        WAYS*SLOT_W-1:0] d1_row,
    input wire [               WAYS-1:0] d1_hit,
    input wire [          NUM_CORES-1:0] d1_active,
    input wire                           evict,
    input wire                           scrub,
    input wire                           flush,
    input wire                           flush_pick,
    input wire [       $clog2(WAYS)-1:0] fl_way,
    input wire [          `BHN_RC_W-1:0] d1_class,
    input wire [  $clog2(NUM_CORES)-1:0] src,
    input wire [                    3:0] req_live,
    input wire [          NUM_CORES-1:0] active,
    input wire                           older_wins,
    input wire                           evb_room,
    input wire [        WAYS*SLOT_W-1:0] row,
    input wire [               WAYS-1:0] hit,
    input wire [               WAYS-1:0] way_valid,
    input wire [               WAYS-1:0] locked,
    input wire [               WAYS-1:0] live_spec,
    input wire [               WAYS-1:0] dead_way,
    input wire [               WAYS-1:0] own_live,
    input wire [               WAYS-1:0] own_exact,
    input wire [             WAYS*3-1:0] spec_live,
    input wire [               WAYS-1:0] wr_live,
    input wire [               WAYS-1:0] wr_dead,
    input wire [             WAYS*3-1:0] stale_ptr,
    input wire [               WAYS-1:0] stale_wr,
    input wire [          WAYS*WAYS-1:0] count_gt,
    input wire [               WAYS-2:0] plru
);

  wire                    abort_any;
  wire [`BHN_CAUSE_W-1:0] abort_cause;

  bhn_dir_decide #(
      .NUM_CORES (NUM_CORES),
      .WAYS      (WAYS),
      .SHARER_FMT(SHARER_FMT),
      .TAG_W     (TAG_W),
      .SLOT_W    (SLOT_W)
  ) u_decide (
      .clk            (clk),
      .d0_src         (d0_src),
      .d1_src         (d1_src),
      .start_ts       (start_ts),
      .d1_row         (d1_row),
      .d1_hit         (d1_hit),
      .d1_active      (d1_active),
      .evict          (evict),
      .scrub          (scrub),
      .flush          (flush),
      .flush_pick     (flush_pick),
      .fl_way         (fl_way),
      .d1_class       (d1_class),
      .src            (src),
      .req_live       (req_live),
      .active         (active),
      .older_wins     (older_wins),
      .evb_room       (evb_room),
      .row            (row),
      .hit            (hit),
      .way_valid      (way_valid),
      .locked         (locked),
      .live_spec      (live_spec),
      .dead_way       (dead_way),
      .own_live       (own_live),
      .own_exact      (own_exact),
      .spec_live      (spec_live),
      .wr_live        (wr_live),
      .wr_dead        (wr_dead),
      .stale_ptr      (stale_ptr),
      .stale_wr       (stale_wr),
      .count_gt       (count_gt),
      .plru           (plru),
      .op             (),
      .write          (),
      .touch          (),
      .insert         (),
      .replay         (),
      .fail           (),
      .snp_valid      (),
      .snp_op         (),
      .snp_all        (),
      .snp_other      (),
      .hit_holders    (),
      .requester_bit  (),
      .owner          (),
      .need_wbl       (),
      .data_mem       (),
      .data_none      (),
      .grant          (),
      .status         (),
      .wb_accept      (),
      .need_ack       (),
      .lock           (),
      .target         (),
      .way            (),
      .hit_entry      (),
      .entry          (),
      .entry_stale_ptr(),
      .entry_stale_wr (),
      .spec_rd_set    (),
      .spec_wr_set    (),
      .spec_epoch     (),
      .victim_holders (),
      .victim_tag     (),
      .victim_owner_e (),
      .abort_any      (abort_any),
      .abort_victim   (),
      .abort_holders  (),
      .abort_requester(),
      .abort_req_false(),
      .victim_aborts  (),
      .victim_false   (),
      .conflict       (),
      .conflict_false (),
      .abort_cause    (abort_cause),
      .fl_retry       (),
      .fl_evict       ()
  );

  // ==========================================================================
  // Causes the abort engine encodes
  // ==========================================================================
  // Every input is free in every cycle, and the registers inside start
  // anywhere, so the check covers every reachable D2 decision and more.
  always @(*) begin
    if (abort_any) begin
      assert ((abort_cause == `BHN_CAUSE_CONFLICT) || (abort_cause == `BHN_CAUSE_CAPACITY)
              || (abort_cause == `BHN_CAUSE_ATOMIC) || (abort_cause == `BHN_CAUSE_DMA));
    end
  end

endmodule
