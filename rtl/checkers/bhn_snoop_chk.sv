// ============================================================================
// bhn_snoop_chk.sv : snoop unit and eviction buffer assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_snoop_chk #(
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter NUM_CORES   = 64
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    snp_cmd_valid,
    input logic                                    snp_cmd_ready,
    input logic [            $clog2(TRACKERS)-1:0] snp_cmd_id,
    input logic                                    snp_done_valid,
    input logic [            $clog2(TRACKERS)-1:0] snp_done_id,
    input logic                                    snp_snp_valid,
    input logic                                    snp_snp_ready,
    input logic [                  `BHN_SNP_W-1:0] snp_snp_flit,
    input logic                                    evb_ins_valid,
    input logic [       $clog2(EVB_ENTRIES+1)-1:0] evb_free_count,
    input logic [                 EVB_ENTRIES-1:0] evb_valid,
    input logic                                    evb_new_valid,
    input logic [         $clog2(EVB_ENTRIES)-1:0] evb_new_id,
    input logic                                    evb_end_valid,
    input logic [         $clog2(EVB_ENTRIES)-1:0] evb_end_id,
    input logic                                    launch,
    input logic                                    launch_any,
    input logic [                   NUM_CORES-1:0] launch_tgt,
    input logic [$clog2(TRACKERS+EVB_ENTRIES)-1:0] launch_idx,
    input logic [        TRACKERS+EVB_ENTRIES-1:0] launch_hit,
    input logic [        TRACKERS+EVB_ENTRIES-1:0] active_reg,
    input logic                                    evb_wbl_req_valid,
    input logic                                    evb_wbl_rel_valid,
    input logic                                    evb_steer_valid,
    input logic                                    err_valid,
    input logic                                    rsp_valid_reg,
    input logic                                    rsp_is_snp,
    input logic                                    rsp_hit,
    input logic [        TRACKERS+EVB_ENTRIES-1:0] rsp_sel_reg,
    input logic [                   NUM_CORES-1:0] rsp_core_reg,
    input logic [        TRACKERS+EVB_ENTRIES-1:0] waiting,
    input logic [        TRACKERS+EVB_ENTRIES-1:0] complete,
    input logic [        TRACKERS+EVB_ENTRIES-1:0] retire_vec
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // SNP out handshake
  // ==========================================================================
  a_snp_stable :
  assert property (snp_snp_valid && !snp_snp_ready |=> snp_snp_valid && $stable(snp_snp_flit));

  a_snp_has_target :
  assert property (snp_snp_valid |-> |snp_snp_flit[`BHN_SNP_TGT]);

  a_known_controls :
  assert property (!$isunknown(
      {
        snp_snp_valid,
        snp_cmd_ready,
        snp_done_valid,
        evb_end_valid,
        evb_valid,
        evb_free_count,
        evb_wbl_req_valid,
        evb_wbl_rel_valid,
        evb_steer_valid,
        err_valid,
        active_reg
      }
  ));

  // The default disable is switched off to check the cycle after reset.
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !snp_snp_valid && !snp_done_valid && !evb_end_valid);

  // ==========================================================================
  // One snoop per tracker
  // ==========================================================================
  logic [TRACKERS-1:0] cmd_busy;
  logic                cmd_take;

  assign cmd_take = snp_cmd_valid && snp_cmd_ready;

  a_cmd_slot_free :
  assert property (cmd_take |-> !cmd_busy[snp_cmd_id]);

  a_done_known :
  assert property (snp_done_valid |-> cmd_busy[snp_done_id]);

  a_launch_idle :
  assert property (launch |-> !active_reg[launch_idx]);

  a_launch_hit :
  assert property (launch_hit == (launch ? ({{(TRACKERS + EVB_ENTRIES - 1) {1'b0}}, 1'b1} << launch_idx) : '0));

  a_rsp_active :
  assert property (rsp_hit |-> $onehot(rsp_sel_reg) && (|(rsp_sel_reg & active_reg)));

  a_done_retired :
  assert property (snp_done_valid |-> !active_reg[{
    {($clog2(TRACKERS+EVB_ENTRIES)-$clog2(TRACKERS)) {1'b0}}, snp_done_id
  }]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_busy <= '0;
    end else begin
      if (snp_done_valid) cmd_busy[snp_done_id] <= 1'b0;
      if (cmd_take) cmd_busy[snp_cmd_id] <= 1'b1;
    end
  end

  // ==========================================================================
  // Completion picks
  // ==========================================================================
  // Trackers and eviction entries are picked separately, and a finished
  // snoop is picked within as many cycles as its group has entries.
  localparam ENTRIES = TRACKERS + EVB_ENTRIES;

  int done_wait[ENTRIES];

  a_pick_complete :
  assert property ((retire_vec & ~complete) == '0);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_done_wait
    localparam int BOUND = (e < TRACKERS) ? TRACKERS : EVB_ENTRIES;

    a_done_wait :
    assert property (done_wait[e] < BOUND);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) done_wait[e] <= 0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        done_wait[e] <= (complete[e] && !retire_vec[e]) ? done_wait[e] + 1 : 0;
      end
    end
  end

  // ==========================================================================
  // Responses only from owing targets
  // ==========================================================================
  // Each snoop owes one response per target. A response from any other core,
  // or a second one from the same core, is not counted and is logged.
  logic [NUM_CORES-1:0] owed           [ENTRIES];
  logic                 rsp_due;
  logic [NUM_CORES-1:0] rsp_entry_owed;

  always_comb begin
    rsp_entry_owed = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (rsp_sel_reg[e]) rsp_entry_owed = rsp_entry_owed | owed[e];
    end
  end

  assign rsp_due = |(rsp_entry_owed & rsp_core_reg);

  a_rsp_one_core :
  assert property (rsp_valid_reg |-> $onehot(rsp_core_reg));

  a_rsp_counted_owed :
  assert property (rsp_valid_reg && rsp_is_snp |-> rsp_hit == rsp_due)
  else $error("snoop response counted against its owed targets wrongly");

  a_rsp_stray_logged :
  assert property (rsp_valid_reg && !rsp_hit |=> err_valid);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_owed
    a_waiting_owed :
    assert property (waiting[e] == (|owed[e]));

    a_waiting_active :
    assert property (waiting[e] |-> active_reg[e]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENTRIES; e++) owed[e] <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (rsp_valid_reg && rsp_is_snp && rsp_hit && rsp_sel_reg[e]) begin
          owed[e] <= owed[e] & ~rsp_core_reg;
        end
      end
      if (launch) owed[launch_idx] <= launch_tgt;
    end
  end

  // ==========================================================================
  // Eviction buffer occupancy
  // ==========================================================================
  // The end pulse comes in the cycle the entry is already free again.
  logic [EVB_ENTRIES-1:0] evb_held;
  logic [EVB_ENTRIES-1:0] evb_ending;
  int                     occupancy;

  assign evb_ending = evb_end_valid ? ({{(EVB_ENTRIES - 1) {1'b0}}, 1'b1} << evb_end_id) : '0;
  assign occupancy  = $countones(evb_held & ~evb_ending);

  a_evb_not_overfilled :
  assert property (evb_ins_valid |-> occupancy < EVB_ENTRIES);

  a_evb_free_count :
  assert property (int'(evb_free_count) == EVB_ENTRIES - occupancy);

  a_evb_valid_count :
  assert property ($countones(evb_valid) == occupancy);

  a_evb_new_free :
  assert property (
      evb_new_valid |-> !evb_valid[evb_new_id] &&
      (!evb_held[evb_new_id] || (evb_end_valid && (evb_end_id == evb_new_id))));

  // Launch target flag
  a_launch_any :
  assert property (launch |-> (launch_any == (|launch_tgt)))
  else $error("snoop launch target flag differs from its vector");

  a_evb_end_held :
  assert property (evb_end_valid |-> evb_held[evb_end_id] && !evb_valid[evb_end_id]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evb_held <= '0;
    end else begin
      if (evb_end_valid) evb_held[evb_end_id] <= 1'b0;
      if (evb_new_valid) evb_held[evb_new_id] <= 1'b1;
    end
  end

endmodule

bind bhn_snoop bhn_snoop_chk #(
    .TRACKERS   (TRACKERS),
    .EVB_ENTRIES(EVB_ENTRIES),
    .NUM_CORES  (NUM_CORES)
) u_snoop_chk (.*);
