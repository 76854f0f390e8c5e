// ============================================================================
// bhn_xfer_chk.sv : line buffer, send and steering assertions
// ============================================================================
`include "bhn_defs.vh"
module bhn_xfer_chk #(
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rd_valid,
    input logic                            rd_ready,
    input logic [    $clog2(TRACKERS)-1:0] rd_id,
    input logic                            rd_last,
    input logic                            mrd_done_valid,
    input logic [    $clog2(TRACKERS)-1:0] mrd_done_id,
    input logic                            snd_valid,
    input logic                            snd_ready,
    input logic [    $clog2(TRACKERS)-1:0] snd_id,
    input logic                            snd_done_valid,
    input logic [    $clog2(TRACKERS)-1:0] snd_done_id,
    input logic                            dat_xfr_valid,
    input logic                            dat_xfr_ready,
    input logic [          `BHN_DAT_W-1:0] dat_xfr_flit,
    input logic                            trk_steer_valid,
    input logic [          `BHN_TAG_W-1:0] trk_steer_tag,
    input logic                            evb_steer_valid,
    input logic [          `BHN_TAG_W-1:0] evb_steer_tag,
    input logic [TRACKERS+EVB_ENTRIES-1:0] trk_steer_sel,
    input logic [TRACKERS+EVB_ENTRIES-1:0] evb_steer_sel,
    input logic [TRACKERS+EVB_ENTRIES-1:0] st_valid_reg,
    input logic                            wbw_valid,
    input logic                            dat_done_valid,
    input logic                            wbl_commit_valid,
    input logic                            out_item,
    input logic                            err_valid,
    input logic                            out_in_ready
);

  // ==========================================================================
  // DAT out handshake
  // ==========================================================================
  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_xfr_valid && !dat_xfr_ready |=> dat_xfr_valid && $stable(
      dat_xfr_flit
  ));

  a_dat_comp_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_xfr_valid |-> dat_xfr_flit[`BHN_DAT_OP] == `BHN_DAT_COMP_DATA);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_item |-> out_in_ready);

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        dat_xfr_valid,
        snd_ready,
        snd_done_valid,
        mrd_done_valid,
        wbw_valid,
        dat_done_valid,
        wbl_commit_valid,
        err_valid,
        st_valid_reg
      }
  ));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !dat_xfr_valid && !snd_done_valid && !mrd_done_valid);

  // ==========================================================================
  // Memory beats per slot
  // ==========================================================================
  logic [TRACKERS-1:0] beat0_seen;

  a_r_always_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ready);

  a_r_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_last |-> !beat0_seen[rd_id]);

  a_r_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_last |-> beat0_seen[rd_id]);

  a_mrd_done_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrd_done_valid == (rd_valid && rd_last) && (!mrd_done_valid || mrd_done_id == rd_id));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat0_seen <= '0;
    end else if (rd_valid) begin
      beat0_seen[rd_id] <= !rd_last;
    end
  end

  // ==========================================================================
  // Sends
  // ==========================================================================
  logic [TRACKERS-1:0] snd_busy;
  logic                beat_expect;
  logic                snd_take;
  logic                dat_take;

  assign snd_take = snd_valid && snd_ready;
  assign dat_take = dat_xfr_valid && dat_xfr_ready;

  a_snd_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) snd_take |-> !snd_busy[snd_id]);

  a_snd_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) snd_done_valid |-> snd_busy[snd_done_id]);

  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dat_take |-> dat_xfr_flit[`BHN_DAT_BEAT] == beat_expect);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snd_busy    <= '0;
      beat_expect <= 1'b0;
    end else begin
      if (dat_take) beat_expect <= !beat_expect;
      if (snd_done_valid) snd_busy[snd_done_id] <= 1'b0;
      if (snd_take) snd_busy[snd_id] <= 1'b1;
    end
  end

  // ==========================================================================
  // Steering
  // ==========================================================================
  a_trk_steer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_steer_valid |-> int'(trk_steer_tag) < TRACKERS);

  a_evb_steer_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_steer_valid |-> (int'(evb_steer_tag) >= 128) && (int'(evb_steer_tag) < 128 + EVB_ENTRIES));

  a_trk_steer_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_steer_valid |-> !(|(trk_steer_sel & st_valid_reg)));

  a_evb_steer_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      evb_steer_valid |-> !(|(evb_steer_sel & st_valid_reg)));

  a_commit_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) dat_done_valid == wbl_commit_valid);

  a_done_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) dat_done_valid |-> $past(wbw_valid));

endmodule

bind bhn_xfer bhn_xfer_chk #(
    .TRACKERS   (TRACKERS),
    .EVB_ENTRIES(EVB_ENTRIES)
) u_xfer_chk (.*);
