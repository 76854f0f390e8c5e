// ============================================================================
// bhn_xfer_chk.sv : line buffer, send and steering assertions
// ============================================================================
`include "bhn_defs.vh"

module bhn_xfer_chk #(
    parameter TRACKERS    = 64,
    parameter EVB_ENTRIES = 8,
    parameter WBB_LINES   = 16,
    parameter DMA_ENTRIES = 4,
    parameter DMA_W       = $clog2(DMA_ENTRIES)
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
    input logic                            out_in_ready,
    input logic                            trk_steer_opnd,
    input logic                            din_hit,
    input logic                            din_beat,
    input logic                            din_wbw,
    input logic [          `BHN_TAG_W-1:0] din_tag,
    input logic                            opnd_we,
    input logic                            done_opnd_reg,
    input logic                            din_commit,
    input logic [   $clog2(WBB_LINES)-1:0] wbw_idx,
    input logic                            wbw_beat,
    input logic [   $clog2(WBB_LINES)-1:0] wbl_commit_idx,
    input logic                            trk_wbl_rel_valid,
    input logic [   $clog2(WBB_LINES)-1:0] trk_wbl_rel_idx,
    input logic                            evb_wbl_rel_valid,
    input logic [   $clog2(WBB_LINES)-1:0] evb_wbl_rel_idx,
    input logic                            lop_valid,
    input logic                            lop_ready,
    input logic [    $clog2(TRACKERS)-1:0] lop_id,
    input logic [                     1:0] lop_kind,
    input logic                            lop_err,
    input logic [                     2:0] lop_aop,
    input logic [                     2:0] lop_word,
    input logic [          `BHN_TAG_W-1:0] lop_tag,
    input logic [   $clog2(WBB_LINES)-1:0] lop_wbl,
    input logic                            lop_done_valid,
    input logic [    $clog2(TRACKERS)-1:0] lop_done_id,
    input logic                            dma_rd_valid,
    input logic [               DMA_W-1:0] dma_rd_entry,
    input logic                            dma_rd_beat,
    input logic                            dma_end_valid,
    input logic [               DMA_W-1:0] dma_end_entry
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held_until_taken(valid, ready, payload);
    valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // ==========================================================================
  // DAT out handshake
  // ==========================================================================
  a_dat_stable :
  assert property (held_until_taken(dat_xfr_valid, dat_xfr_ready, dat_xfr_flit));

  a_dat_comp_data :
  assert property (dat_xfr_valid |-> dat_xfr_flit[`BHN_DAT_OP] == `BHN_DAT_COMP_DATA);

  a_out_room :
  assert property (out_item |-> out_in_ready);

  a_known_controls :
  assert property (!$isunknown(
      {
        dat_xfr_valid,
        snd_ready,
        snd_done_valid,
        mrd_done_valid,
        wbw_valid,
        dat_done_valid,
        wbl_commit_valid,
        err_valid,
        st_valid_reg,
        lop_ready,
        lop_done_valid,
        dma_rd_valid,
        dma_end_valid
      }
  ));

  // The default disable is switched off to check the cycle after reset.
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !dat_xfr_valid && !snd_done_valid && !mrd_done_valid &&
      !lop_done_valid && !dma_rd_valid && !dma_end_valid && !wbl_commit_valid);

  // ==========================================================================
  // Memory beats per slot
  // ==========================================================================
  logic [TRACKERS-1:0] beat0_seen;

  a_r_always_ready :
  assert property (rd_ready);

  a_r_first_beat :
  assert property (rd_valid && !rd_last |-> !beat0_seen[rd_id]);

  a_r_last_beat :
  assert property (rd_valid && rd_last |-> beat0_seen[rd_id]);

  a_mrd_done_with_last :
  assert property (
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
  assert property (snd_take |-> !snd_busy[snd_id]);

  a_snd_done_known :
  assert property (snd_done_valid |-> snd_busy[snd_done_id]);

  a_beats_in_order :
  assert property (dat_take |-> dat_xfr_flit[`BHN_DAT_BEAT] == beat_expect);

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
  assert property (trk_steer_valid |-> int'(trk_steer_tag) < TRACKERS);

  a_evb_steer_range :
  assert property (
      evb_steer_valid |-> (int'(evb_steer_tag) >= 128) && (int'(evb_steer_tag) < 128 + EVB_ENTRIES));

  a_trk_steer_fresh :
  assert property (trk_steer_valid |-> !(|(trk_steer_sel & st_valid_reg)));

  a_evb_steer_fresh :
  assert property (evb_steer_valid |-> !(|(evb_steer_sel & st_valid_reg)));

  a_commit_with_done :
  assert property (dat_done_valid && !done_opnd_reg |-> wbl_commit_valid && din_commit);

  a_done_after_data :
  assert property (dat_done_valid && !done_opnd_reg |-> $past(wbw_valid));

  // ==========================================================================
  // Operand tags
  // ==========================================================================
  logic [TRACKERS-1:0] opnd_tag;
  logic                din_opnd_tag;

  assign din_opnd_tag = (int'(din_tag) < TRACKERS) && opnd_tag[din_tag[$clog2(TRACKERS)-1:0]];

  a_opnd_no_wbw :
  assert property (din_hit && din_opnd_tag |-> !din_wbw);

  a_opnd_write :
  assert property (din_hit && din_opnd_tag |-> opnd_we == !din_beat);

  a_line_data_write :
  assert property (din_hit && !din_opnd_tag |-> din_wbw && wbw_valid && !opnd_we);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      opnd_tag <= '0;
    end else if (trk_steer_valid && int'(trk_steer_tag) < TRACKERS) begin
      opnd_tag[trk_steer_tag[$clog2(TRACKERS)-1:0]] <= trk_steer_opnd;
    end
  end

  // ==========================================================================
  // Write-back line beats and commits
  // ==========================================================================
  // A line is committed only with both beats written since its reservation
  // or its last commit. A line operation commits only the line it was given.
  logic [WBB_LINES-1:0] beat0_written;
  logic [WBB_LINES-1:0] beat1_written;
  logic [WBB_LINES-1:0] lop_line_owed;
  logic                 lop_commit;

  assign lop_commit = wbl_commit_valid && !din_commit;

  a_commit_written :
  assert property (
      wbl_commit_valid |-> beat0_written[wbl_commit_idx] && beat1_written[wbl_commit_idx]);

  a_lop_commit_owed :
  assert property (lop_commit |-> lop_line_owed[wbl_commit_idx]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat0_written <= '0;
      beat1_written <= '0;
      lop_line_owed <= '0;
    end else begin
      if (trk_wbl_rel_valid) begin
        beat0_written[trk_wbl_rel_idx] <= 1'b0;
        beat1_written[trk_wbl_rel_idx] <= 1'b0;
      end
      if (evb_wbl_rel_valid) begin
        beat0_written[evb_wbl_rel_idx] <= 1'b0;
        beat1_written[evb_wbl_rel_idx] <= 1'b0;
      end
      if (wbl_commit_valid) begin
        beat0_written[wbl_commit_idx] <= 1'b0;
        beat1_written[wbl_commit_idx] <= 1'b0;
      end
      if (wbw_valid && !wbw_beat) beat0_written[wbw_idx] <= 1'b1;
      if (wbw_valid && wbw_beat) beat1_written[wbw_idx] <= 1'b1;
      if (lop_commit) lop_line_owed[wbl_commit_idx] <= 1'b0;
      if (lop_valid && lop_ready && lop_kind != 2'd2 && !lop_err) lop_line_owed[lop_wbl] <= 1'b1;
    end
  end

  // ==========================================================================
  // Line operations
  // ==========================================================================
  logic [         TRACKERS-1:0] lop_busy;
  logic [         TRACKERS-1:0] lop_writes;
  logic [$clog2(WBB_LINES)-1:0] lop_line    [   TRACKERS];
  logic [      DMA_ENTRIES-1:0] dma_busy;
  logic [      DMA_ENTRIES-1:0] dma_is_read;
  logic [                  1:0] dma_beats   [DMA_ENTRIES];
  logic                         lop_take;

  assign lop_take = lop_valid && lop_ready;

  a_lop_held :
  assert property (held_until_taken(
      lop_valid, lop_ready, {lop_id, lop_kind, lop_err, lop_aop, lop_word, lop_tag, lop_wbl}
  ));

  a_lop_kind :
  assert property (lop_valid |-> lop_kind != 2'd3);

  a_lop_fresh :
  assert property (lop_take |-> !lop_busy[lop_id]);

  a_lop_done_taken :
  assert property (lop_done_valid |-> lop_busy[lop_done_id]);

  a_lop_done_committed :
  assert property (
      lop_done_valid && lop_writes[lop_done_id] |-> !lop_line_owed[lop_line[lop_done_id]]);

  a_dma_fresh :
  assert property (lop_take && lop_kind != 2'd0 |-> !dma_busy[lop_tag[DMA_W-1:0]]);

  a_dma_rd_read :
  assert property (dma_rd_valid |-> dma_busy[dma_rd_entry] && dma_is_read[dma_rd_entry]);

  a_dma_rd_order :
  assert property (dma_rd_valid |-> int'(dma_beats[dma_rd_entry]) == int'(dma_rd_beat));

  a_dma_end_after_beats :
  assert property (
      dma_end_valid |-> dma_busy[dma_end_entry] &&
      (dma_beats[dma_end_entry] == (dma_is_read[dma_end_entry] ? 2'd2 : 2'd0)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lop_busy <= '0;
      dma_busy <= '0;
    end else begin
      if (lop_done_valid) lop_busy[lop_done_id] <= 1'b0;
      if (dma_end_valid) dma_busy[dma_end_entry] <= 1'b0;
      if (dma_rd_valid) dma_beats[dma_rd_entry] <= dma_beats[dma_rd_entry] + 2'd1;
      if (lop_take) begin
        lop_busy[lop_id]   <= 1'b1;
        lop_writes[lop_id] <= (lop_kind != 2'd2) && !lop_err;
        lop_line[lop_id]   <= lop_wbl;
        if (lop_kind != 2'd0) begin
          dma_busy[lop_tag[DMA_W-1:0]]    <= 1'b1;
          dma_is_read[lop_tag[DMA_W-1:0]] <= (lop_kind == 2'd2);
          dma_beats[lop_tag[DMA_W-1:0]]   <= 2'd0;
        end
      end
    end
  end

endmodule

bind bhn_xfer bhn_xfer_chk #(
    .TRACKERS   (TRACKERS),
    .EVB_ENTRIES(EVB_ENTRIES),
    .WBB_LINES  (WBB_LINES),
    .DMA_ENTRIES(DMA_ENTRIES)
) u_xfer_chk (.*);
