// ============================================================================
// xfer_drive.svh : send and write-back release drivers
// ============================================================================
  task automatic snd_send(input int id, input int node, input int tag, input logic [1:0] state,
                          input logic [1:0] status);
    while (snd_busy) @(posedge clk);
    snd_busy = 1'b1;
    #1;
    snd_valid  = 1'b1;
    snd_id     = id[TRK_W-1:0];
    snd_node   = node[CORE_W-1:0];
    snd_tag    = tag[7:0];
    snd_state  = state;
    snd_status = status;
    do @(posedge clk); while (!snd_ready);
    #1;
    snd_valid = 1'b0;
    snd_busy  = 1'b0;
  endtask

  task automatic wbl_release(input int idx);
    while (release_busy) @(posedge clk);
    release_busy = 1'b1;
    #1;
    trk_wbl_rel_valid = 1'b1;
    trk_wbl_rel_idx   = idx[WBB_W-1:0];
    @(posedge clk);
    #1;
    trk_wbl_rel_valid = 1'b0;
    release_busy      = 1'b0;
  endtask
