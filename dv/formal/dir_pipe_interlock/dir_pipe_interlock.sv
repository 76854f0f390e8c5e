// ============================================================================
// dir_pipe_interlock.sv : same-set interlock of the directory pipeline
// ============================================================================
`include "bhn_defs.vh"

module dir_pipe_interlock_props #(
    parameter SETS     = 2,
    parameter TRACKERS = 4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        d1_valid,
    input wire                        d2_valid,
    input wire                        d3_valid,
    input wire [    $clog2(SETS)-1:0] d1_set,
    input wire [    $clog2(SETS)-1:0] d2_set,
    input wire [    $clog2(SETS)-1:0] d3_set,
    input wire                        d0_valid,
    input wire [    $clog2(SETS)-1:0] d0_set,
    input wire                        iss_valid,
    input wire                        iss_ready,
    input wire [     `BHN_ADDR_W-1:0] iss_addr,
    input wire                        evb_ins_valid,
    input wire [     `BHN_LINE_W-1:0] evb_ins_line,
    input wire                        d3_flush,
    input wire [     `BHN_ADDR_W-1:0] d3_addr,
    input wire [$clog2(TRACKERS)-1:0] iss_id,
    input wire                        d3_result,
    input wire [$clog2(TRACKERS)-1:0] d3_id
);

  localparam SET_W  = $clog2(SETS);
  localparam TRK_W  = $clog2(TRACKERS);
  localparam LINE_W = `BHN_LINE_W;

  // ==========================================================================
  // Reset at the start
  // ==========================================================================
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always @(*) begin
    if (!reset_seen) assume (!rst_n);
  end

  // ==========================================================================
  // Tracker lookups in D1 to D3
  // ==========================================================================
  wire [3:1]             issued;
  wire [3:1][ TRK_W-1:0] issued_id;
  wire [3:1][LINE_W-1:0] issued_line;

  bhn_issue_history #(
      .TRACKERS(TRACKERS)
  ) u_history (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (iss_valid && iss_ready),
      .iss_id     (iss_id),
      .iss_addr   (iss_addr),
      .issued     (issued),
      .issued_id  (issued_id),
      .issued_line(issued_line)
  );

  // ==========================================================================
  // Stage contents and set interlock
  // ==========================================================================
  wire [SET_W-1:0] iss_set = iss_addr[9+:SET_W];
  wire [SET_W-1:0] ins_set = evb_ins_line[3+:SET_W];

  always @(posedge clk) begin
    if (reset_seen && rst_n) begin
      a_issue_in_d1 : assert (!issued[1] || (d1_valid && (d1_set == issued_line[1][3+:SET_W])));
      a_issue_in_d2 : assert (!issued[2] || (d2_valid && (d2_set == issued_line[2][3+:SET_W])));
      a_result_three_after_issue : assert (d3_result == issued[3]);
      a_result_id :
      assert (!d3_result || (d3_id == issued_id[3] && d3_addr[6+:LINE_W] == issued_line[3]));
      a_insert_not_own_line :
      assert (!evb_ins_valid || d3_flush || (evb_ins_line != d3_addr[6+:LINE_W]));
      a_d1_d2 : assert (!(d1_valid && d2_valid) || (d1_set != d2_set));
      a_d1_d3 : assert (!(d1_valid && d3_valid) || (d1_set != d3_set));
      a_d2_d3 : assert (!(d2_valid && d3_valid) || (d2_set != d3_set));
      a_d0_free :
      assert (!d0_valid || !(d1_valid && (d1_set == d0_set)) &&
              !(d2_valid && (d2_set == d0_set)) && !(d3_valid && (d3_set == d0_set)));
      a_issue_free :
      assert (!(iss_valid && iss_ready) || !(d1_valid && (d1_set == iss_set)) &&
              !(d2_valid && (d2_set == iss_set)) && !(d3_valid && (d3_set == iss_set)));
      a_insert_d3 : assert (!evb_ins_valid || (d3_valid && (ins_set == d3_set)));
    end
  end

endmodule

// ============================================================================
// Proof top with free inputs
// ============================================================================
module dir_pipe_interlock #(
    `include "bhn_proof_params.vh"
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                init_active,
    input wire [                        15:0] init_row,
    input wire                                evq_in_valid,
    input wire [       $clog2(NUM_CORES)-1:0] evq_in_src,
    input wire [              `BHN_TAG_W-1:0] evq_in_tag,
    input wire [             `BHN_ADDR_W-1:0] evq_in_addr,
    input wire                                rsp_evq_ready,
    input wire                                iss_valid,
    input wire [        $clog2(TRACKERS)-1:0] iss_id,
    input wire [               `BHN_RC_W-1:0] iss_class,
    input wire [       $clog2(NUM_CORES)-1:0] iss_src,
    input wire [             `BHN_ADDR_W-1:0] iss_addr,
    input wire [             NUM_CORES*4-1:0] live_map,
    input wire [             NUM_CORES*4-1:0] dead_map,
    input wire [            NUM_CORES*32-1:0] start_ts,
    input wire                                older_wins,
    input wire                                scr_valid,
    input wire                                scr_urgent,
    input wire [            $clog2(SETS)-1:0] scr_set,
    input wire                                fl_valid,
    input wire [            $clog2(SETS)-1:0] fl_set,
    input wire [            $clog2(WAYS)-1:0] fl_way,
    input wire [                TRACKERS-1:0] lock_valid,
    input wire [   TRACKERS*$clog2(SETS)-1:0] lock_set,
    input wire [   TRACKERS*$clog2(WAYS)-1:0] lock_way,
    input wire [             ACK_ENTRIES-1:0] alock_valid,
    input wire [ACK_ENTRIES*$clog2(SETS)-1:0] alock_set,
    input wire [ACK_ENTRIES*$clog2(WAYS)-1:0] alock_way,
    input wire [   $clog2(EVB_ENTRIES+1)-1:0] evb_free_count
);

  wire                   iss_ready;
  wire                   evb_ins_valid;
  wire [`BHN_LINE_W-1:0] evb_ins_line;

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  bhn_dir_pipe #(
      .NUM_CORES  (NUM_CORES),
      .SETS       (SETS),
      .WAYS       (WAYS),
      .SHARER_FMT (SHARER_FMT),
      .TRACKERS   (TRACKERS),
      .EVB_ENTRIES(EVB_ENTRIES),
      .ACK_ENTRIES(ACK_ENTRIES),
      .EVQ_ENTRIES(EVQ_ENTRIES),
      .DIR_BANKS  (DIR_BANKS)
  ) u_dir_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_active    (init_active),
      .init_row       (init_row),
      .evq_in_valid   (evq_in_valid),
      .evq_in_ready   (),
      .evq_in_src     (evq_in_src),
      .evq_in_tag     (evq_in_tag),
      .evq_in_addr    (evq_in_addr),
      .rsp_evq_valid  (),
      .rsp_evq_ready  (rsp_evq_ready),
      .rsp_evq_flit   (),
      .iss_valid      (iss_valid),
      .iss_ready      (iss_ready),
      .iss_id         (iss_id),
      .iss_class      (iss_class),
      .iss_src        (iss_src),
      .iss_addr       (iss_addr),
      .blk_set_valid  (),
      .blk_set        (),
      .blk_bank_valid (),
      .blk_bank       (),
      .d3_valid       (),
      .d3_id          (),
      .d3_replay      (),
      .d3_fail        (),
      .d3_way         (),
      .d3_snp_op      (),
      .d3_snp_valid   (),
      .d3_snp_tgt     (),
      .d3_owner       (),
      .d3_need_wbl    (),
      .d3_data_mem    (),
      .d3_data_none   (),
      .d3_grant       (),
      .d3_status      (),
      .d3_wb_accept   (),
      .d3_need_ack    (),
      .d3_lock        (),
      .live_map       (live_map),
      .dead_map       (dead_map),
      .start_ts       (start_ts),
      .older_wins     (older_wins),
      .abr_valid      (),
      .abr_cores      (),
      .abr_epochs     (),
      .abr_cause      (),
      .abr_false      (),
      .scr_valid      (scr_valid),
      .scr_urgent     (scr_urgent),
      .scr_set        (scr_set),
      .scr_ready      (),
      .fl_valid       (fl_valid),
      .fl_set         (fl_set),
      .fl_way         (fl_way),
      .fl_ready       (),
      .fl_done_valid  (),
      .fl_done_retry  (),
      .fl_done_evict  (),
      .lock_valid     (lock_valid),
      .lock_set       (lock_set),
      .lock_way       (lock_way),
      .alock_valid    (alock_valid),
      .alock_set      (alock_set),
      .alock_way      (alock_way),
      .evb_ins_valid  (evb_ins_valid),
      .evb_ins_line   (evb_ins_line),
      .evb_ins_tgt    (),
      .evb_ins_owner_e(),
      .evb_free_count (evb_free_count),
      .spec_set_map   (),
      .cnt_lookup     (),
      .cnt_evict      (),
      .cnt_overflow   ()
  );

endmodule

// ============================================================================
// Properties bound to the pipeline
// ============================================================================
bind bhn_dir_pipe dir_pipe_interlock_props #(
    .SETS    (SETS),
    .TRACKERS(TRACKERS)
) u_interlock_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .d1_valid     (d1_valid_reg),
    .d2_valid     (d2_valid_reg),
    .d3_valid     (d3_valid_reg),
    .d1_set       (d1_set),
    .d2_set       (d2_set),
    .d3_set       (d3_set),
    .d0_valid     (d0_valid),
    .d0_set       (d0_set),
    .iss_valid    (iss_valid),
    .iss_ready    (iss_ready),
    .iss_addr     (iss_addr),
    .evb_ins_valid(evb_ins_valid),
    .evb_ins_line (evb_ins_line),
    .d3_flush     (d3_flush_reg),
    .d3_addr      (d3_addr_reg),
    .iss_id       (iss_id),
    .d3_result    (d3_valid),
    .d3_id        (d3_id)
);
