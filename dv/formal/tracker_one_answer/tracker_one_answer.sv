// ============================================================================
// tracker_one_answer.sv : one answer per request taken by the tracker
// ============================================================================
`include "bhn_defs.vh"

module tracker_one_answer_props #(
    parameter NUM_CORES   = 4,
    parameter TRACKERS    = 4,
    parameter RQ_ENTRIES  = 2,
    parameter RETRY_DEPTH = 4
) (
    input wire                                                   clk,
    input wire                                                   rst_n,
    // requests
    input wire                                                   trk_req_valid,
    input wire                                                   trk_req_ready,
    input wire [                                  `BHN_RC_W-1:0] trk_req_class,
    input wire [                          $clog2(NUM_CORES)-1:0] trk_req_src,
    input wire [                                  NUM_CORES-1:0] trk_req_src_hot,
    input wire [                                 `BHN_TAG_W-1:0] trk_req_tag,
    input wire                                                   dma_req_valid,
    // answers
    input wire                                                   rsp_trk_valid,
    input wire                                                   rsp_trk_ready,
    input wire [                                 `BHN_RSP_W-1:0] rsp_trk_flit,
    input wire                                                   snd_valid,
    input wire                                                   snd_ready,
    input wire [                          $clog2(NUM_CORES)-1:0] snd_node,
    input wire [                                 `BHN_TAG_W-1:0] snd_tag,
    input wire                                                   lop_valid,
    input wire                                                   lop_ready,
    input wire [                                            1:0] lop_kind,
    input wire [                          $clog2(NUM_CORES)-1:0] lop_node,
    input wire [                                 `BHN_TAG_W-1:0] lop_tag,
    input wire                                                   snp_done_valid,
    input wire [                           $clog2(TRACKERS)-1:0] snp_done_id,
    input wire                                                   snp_done_fwd,
    // entries
    input wire [                         `BHN_RC_W*TRACKERS-1:0] ent_class,
    input wire [                 $clog2(NUM_CORES)*TRACKERS-1:0] ent_src,
    input wire [                        `BHN_TAG_W*TRACKERS-1:0] ent_tag,
    input wire [                                TRACKERS*18-1:0] ent_state,
    input wire [                     `BHN_RSP_OP_W*TRACKERS-1:0] ent_rsp_op,
    // answer queue
    input wire [                    $clog2(RETRY_DEPTH + 1)-1:0] retry_count,
    input wire [                        $clog2(RETRY_DEPTH)-1:0] retry_read,
    input wire [               RETRY_DEPTH*(16+`BHN_ADDR_W)-1:0] retry_data,
    // request queue
    input wire                                                   queue_head_valid,
    input wire [                                           64:0] queue_head,
    input wire [                     $clog2(RQ_ENTRIES + 1)-1:0] queue_array_count,
    input wire [                         $clog2(RQ_ENTRIES)-1:0] queue_read,
    input wire [                              RQ_ENTRIES*65-1:0] queue_rows,
    input wire [                                           64:0] queue_rdata,
    input wire                                                   queue_last_write,
    input wire [                         $clog2(RQ_ENTRIES)-1:0] queue_last_addr,
    input wire [                                           64:0] queue_last_data,
    // completion and send holding registers
    input wire                                                   comp_valid,
    input wire [                              `BHN_RSP_OP_W-1:0] comp_op,
    input wire [                          $clog2(NUM_CORES)-1:0] comp_src,
    input wire [                                 `BHN_TAG_W-1:0] comp_tag,
    input wire                                                   snd_hold_valid,
    input wire [                           $clog2(TRACKERS)-1:0] snd_hold_id,
    input wire [                          $clog2(NUM_CORES)-1:0] snd_hold_node,
    input wire [                                 `BHN_TAG_W-1:0] snd_hold_tag,
    input wire [                           $clog2(TRACKERS)-1:0] comp_id,
    input wire                                                   lop_pick_valid,
    input wire [                                   TRACKERS-1:0] lop_pick,
    // completions from the transfer unit
    input wire                                                   dat_done_valid,
    input wire [                                 `BHN_TAG_W-1:0] dat_done_tag,
    input wire                                                   snd_done_valid,
    input wire [                           $clog2(TRACKERS)-1:0] snd_done_id,
    // queue pointers and allocation selects
    input wire [                        $clog2(RETRY_DEPTH)-1:0] retry_write,
    input wire [                         $clog2(RQ_ENTRIES)-1:0] queue_write,
    input wire                                                   tracker_free,
    input wire [                                   TRACKERS-1:0] ent_valid,
    input wire [                                   TRACKERS-1:0] free_pick,
    input wire                                                   two_free,
    input wire                                                   gq_empty,
    input wire                                                   gq_none,
    input wire                                                   queue_select,
    input wire                                                   core_select,
    input wire                                                   dma_select,
    // places and reservations
    input wire [          $clog2(TRACKERS + RQ_ENTRIES + 1)-1:0] place_free,
    input wire [          $clog2(TRACKERS + RQ_ENTRIES + 1)-1:0] res_total,
    input wire [$clog2(TRACKERS + RQ_ENTRIES + 1)*NUM_CORES-1:0] res_count,
    input wire [                                  NUM_CORES-1:0] res_held,
    input wire                                                   unreserved_free,
    input wire                                                   dma_reserved,
    input wire [                                            3:0] dma_flags
);

  localparam CORE_W            = $clog2(NUM_CORES);
  localparam TAG_W             = `BHN_TAG_W;
  localparam RC_W              = `BHN_RC_W;
  localparam RSP_OP_W          = `BHN_RSP_OP_W;
  localparam RETRY_W           = 16 + `BHN_ADDR_W;
  localparam [1:0] KIND_ATOMIC = 2'd0;

  // Entry state bits
  localparam P_IDLE            = 0;
  localparam P_SNP_WAIT        = 6;
  localparam P_SEND_WAIT       = 9;
  localparam P_RSP             = 10;
  localparam P_WDATA           = 11;
  localparam P_LOP             = 16;
  localparam [17:0] HOLDS      = 18'b01_1110_0101_1111_1110;
  localparam [17:0] PAST_D3    = 18'b11_1111_1111_1111_0000;

  // ==========================================================================
  // Reset for two cycles at the start, DMA port idle
  // ==========================================================================
  bhn_reset_env u_reset (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_cycle()
  );

  always @(*) begin
    assume (!dma_req_valid);

    // Ingress sends the source both as a number and as one bit per core.
    if (trk_req_valid) assume (trk_req_src_hot == ({{(NUM_CORES - 1) {1'b0}}, 1'b1} << trk_req_src));
  end

  // ==========================================================================
  // Watched request
  // ==========================================================================
  // The watched source and tag are left undriven, and the proof script makes
  // them constants for the trace.
  wire [CORE_W-1:0] watch_src;
  wire [ TAG_W-1:0] watch_tag;
  reg               watch_open;
  reg               watch_atomic;

  function automatic is_read(input [RC_W-1:0] kind);
    is_read = (kind == `BHN_RC_READ_SHARED) || (kind == `BHN_RC_READ_UNIQUE) ||
        (kind == `BHN_RC_TX_READ_SH) || (kind == `BHN_RC_TX_READ_UN);
  endfunction

  function automatic is_dma(input [RC_W-1:0] kind);
    is_dma = (kind == `BHN_RC_DMA_READ) || (kind == `BHN_RC_DMA_WRITE);
  endfunction

  wire take = trk_req_valid && trk_req_ready && (trk_req_src == watch_src) &&
      (trk_req_tag == watch_tag);

  // A core keeps a tag for one request until that request is answered.
  always @(*) begin
    if (watch_open && trk_req_valid && (trk_req_src == watch_src))
      assume (trk_req_tag != watch_tag);
  end

  // ==========================================================================
  // Answers to the watched request
  // ==========================================================================
  wire [3:0] rsp_op       = rsp_trk_flit[`BHN_RSP_OP];
  wire       rsp_to_watch = rsp_trk_valid && rsp_trk_ready &&
      (rsp_trk_flit[`BHN_RSP_NODE] == watch_src) && (rsp_trk_flit[`BHN_RSP_TAG] == watch_tag) &&
      (rsp_op != `BHN_RSP_CRD_GRANT);
  // CompDBID ends a WriteBack or WriteClean, and an atomic ends with its
  // line operation instead.
  wire       rsp_answer   = rsp_to_watch && !((rsp_op == `BHN_RSP_COMP_DBID) && watch_atomic);
  wire       snd_answer   = snd_valid && snd_ready && (snd_node == watch_src) &&
      (snd_tag == watch_tag);
  wire       lop_answer   = lop_valid && lop_ready && (lop_kind == KIND_ATOMIC) &&
      (lop_node == watch_src) && (lop_tag == watch_tag);

  reg     fwd_answer;
  integer fwd_index;

  always @(*) begin
    fwd_answer = 1'b0;
    for (fwd_index = 0; fwd_index < TRACKERS; fwd_index = fwd_index + 1) begin
      if (snp_done_valid && snp_done_fwd && (snp_done_id == fwd_index) &&
          ent_state[fwd_index*18+P_SNP_WAIT] && is_read(ent_class[fwd_index*RC_W+:RC_W]) &&
          (ent_src[fwd_index*CORE_W+:CORE_W] == watch_src) &&
          (ent_tag[fwd_index*TAG_W+:TAG_W] == watch_tag)) begin
        fwd_answer = 1'b1;
      end
    end
  end

  wire [2:0] answers = rsp_answer + snd_answer + lop_answer + fwd_answer;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_open <= 1'b0;
    end else if (take) begin
      watch_open   <= 1'b1;
      watch_atomic <= (trk_req_class == `BHN_RC_ATOMIC);
    end else if (answers != 3'd0) begin
      watch_open <= 1'b0;
    end
  end

  // ==========================================================================
  // Places that hold the watched request before its answer
  // ==========================================================================
  reg     [3:0] holders;
  reg           class_wrong;
  reg     [2:0] slot;
  integer       entry;

  always @(*) begin
    holders     = 4'd0;
    class_wrong = 1'b0;

    // tracker entries
    for (entry = 0; entry < TRACKERS; entry = entry + 1) begin
      if (!ent_state[entry*18+P_IDLE] && !is_dma(ent_class[entry*RC_W+:RC_W]) &&
          (ent_src[entry*CORE_W+:CORE_W] == watch_src) &&
          (ent_tag[entry*TAG_W+:TAG_W] == watch_tag)) begin
        if (((ent_state[entry*18+:18] & HOLDS) != 18'd0) ||
            (ent_state[entry*18+P_WDATA] && (ent_class[entry*RC_W+:RC_W] == `BHN_RC_ATOMIC))) begin
          holders = holders + 4'd1;
          if ((ent_class[entry*RC_W+:RC_W] == `BHN_RC_ATOMIC) != watch_atomic) class_wrong = 1'b1;
        end
      end
    end

    // RetryAck and error answers
    for (entry = 0; entry < RETRY_DEPTH; entry = entry + 1) begin
      slot = entry[2:0] - {1'b0, retry_read};
      if ((slot[1:0] < retry_count) &&
          (retry_data[entry*RETRY_W+`BHN_ADDR_W+:TAG_W] == watch_tag) &&
          (retry_data[entry*RETRY_W+`BHN_ADDR_W+TAG_W+:CORE_W] == watch_src)) begin
        holders = holders + 4'd1;
      end
    end

    // request queue head and array
    if (queue_head_valid && (queue_head[48+:TAG_W] == watch_tag) &&
        (queue_head[56+:CORE_W] == watch_src)) begin
      holders = holders + 4'd1;
      if ((queue_head[58+:RC_W] == `BHN_RC_ATOMIC) != watch_atomic) class_wrong = 1'b1;
    end
    for (entry = 0; entry < RQ_ENTRIES; entry = entry + 1) begin
      slot = entry[2:0] - {2'b00, queue_read};
      if ((slot[0] < queue_array_count) && (queue_rows[entry*65+48+:TAG_W] == watch_tag) &&
          (queue_rows[entry*65+56+:CORE_W] == watch_src)) begin
        holders = holders + 4'd1;
        if ((queue_rows[entry*65+58+:RC_W] == `BHN_RC_ATOMIC) != watch_atomic) class_wrong = 1'b1;
      end
    end

    // completion, response and send registers
    if (comp_valid && (comp_src == watch_src) && (comp_tag == watch_tag) &&
        !((comp_op == `BHN_RSP_COMP_DBID) && watch_atomic)) begin
      holders = holders + 4'd1;
    end
    if (rsp_trk_valid && (rsp_trk_flit[`BHN_RSP_NODE] == watch_src) &&
        (rsp_trk_flit[`BHN_RSP_TAG] == watch_tag) && (rsp_op != `BHN_RSP_CRD_GRANT) &&
        !((rsp_op == `BHN_RSP_COMP_DBID) && watch_atomic)) begin
      holders = holders + 4'd1;
    end
    if (snd_hold_valid && (snd_hold_node == watch_src) && (snd_hold_tag == watch_tag)) begin
      holders = holders + 4'd1;
    end

    // A CompDBID still to leave belongs to an entry of the watched class.
    if (comp_valid && (comp_src == watch_src) && (comp_tag == watch_tag)) begin
      if (!watch_open) class_wrong = 1'b1;
      if ((comp_op == `BHN_RSP_COMP_DBID) &&
          ((ent_class[comp_id*RC_W+:RC_W] == `BHN_RC_ATOMIC) != watch_atomic)) begin
        class_wrong = 1'b1;
      end
    end
    if (rsp_trk_valid && (rsp_trk_flit[`BHN_RSP_NODE] == watch_src) &&
        (rsp_trk_flit[`BHN_RSP_TAG] == watch_tag) && (rsp_op != `BHN_RSP_CRD_GRANT)) begin
      if (!watch_open) class_wrong = 1'b1;
      if ((rsp_op == `BHN_RSP_COMP_DBID) &&
          ((ent_class[rsp_trk_flit[`BHN_RSP_DBID]*RC_W+:RC_W] == `BHN_RC_ATOMIC) != watch_atomic)) begin
        class_wrong = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Transfer unit
  // ==========================================================================
  // WriteData follows its CompDBID, and a send ends only after it has left.
  wire [`BHN_TAG_W-1:0] rsp_dbid = rsp_trk_flit[`BHN_RSP_DBID];

  always @(*) begin
    if (dat_done_valid) begin
      assume (!(comp_valid && (comp_op == `BHN_RSP_COMP_DBID) && (comp_id == dat_done_tag)));
      assume (!(rsp_trk_valid && (rsp_op == `BHN_RSP_COMP_DBID) && (rsp_dbid == dat_done_tag)));
    end
    if (snd_done_valid) assume (!(snd_hold_valid && (snd_hold_id == snd_done_id)));
  end

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  function automatic supported(input [RC_W-1:0] kind);
    supported = (kind <= `BHN_RC_WRITE_CLEAN) ||
        ((kind >= `BHN_RC_ATOMIC) && (kind <= `BHN_RC_TX_REG_WRITE));
  endfunction

  function automatic entry_matches(input integer index, input [CORE_W-1:0] src,
                                   input [TAG_W-1:0] tag, input integer state);
    entry_matches = ent_state[index*18+state] && (ent_src[index*CORE_W+:CORE_W] == src) &&
        (ent_tag[index*TAG_W+:TAG_W] == tag);
  endfunction

  // States each class can reach
  localparam [17:0] READ_STATES     = 18'b00_0001_0111_1111_1111;
  localparam [17:0] WRITE_STATES    = 18'b00_0001_1100_0001_1111;
  localparam [17:0] DATALESS_STATES = 18'b00_0001_0100_0111_1111;
  localparam [17:0] ATOMIC_STATES   = 18'b11_1111_1100_0111_1111;

  function automatic [17:0] states_of(input [RC_W-1:0] kind);
    case (kind)
      `BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE, `BHN_RC_TX_READ_SH, `BHN_RC_TX_READ_UN:
      states_of = READ_STATES;
      `BHN_RC_WRITE_BACK, `BHN_RC_WRITE_CLEAN: states_of = WRITE_STATES;
      `BHN_RC_UPGRADE, `BHN_RC_TX_REG_READ, `BHN_RC_TX_REG_WRITE: states_of = DATALESS_STATES;
      `BHN_RC_ATOMIC: states_of = ATOMIC_STATES;
      default: states_of = 18'd1;
    endcase
  endfunction

  reg           state_broken;
  reg           class_broken;
  reg           hold_broken;
  reg           op_broken;
  reg     [2:0] check_slot;
  reg     [2:0] op_slot;
  integer       check_index;
  integer       hold_index;
  integer       op_index;

  always @(*) begin
    state_broken = 1'b0;
    class_broken = 1'b0;
    for (check_index = 0; check_index < TRACKERS; check_index = check_index + 1) begin
      if ((ent_state[check_index*18+:18] == 18'd0) ||
          ((ent_state[check_index*18+:18] & (ent_state[check_index*18+:18] - 18'd1)) != 18'd0)) begin
        state_broken = 1'b1;
      end
      if (ent_valid[check_index] == ent_state[check_index*18+P_IDLE]) state_broken = 1'b1;
      if (ent_valid[check_index] && !supported(ent_class[check_index*RC_W+:RC_W]))
        class_broken = 1'b1;
      if ((ent_state[check_index*18+:18] &
           ~states_of(ent_class[check_index*RC_W+:RC_W])) != 18'd0) begin
        class_broken = 1'b1;
      end
      // only atomics and accepted writes are answered CompDBID
      if (((ent_state[check_index*18+:18] & PAST_D3) != 18'd0) &&
          (ent_class[check_index*RC_W+:RC_W] != `BHN_RC_ATOMIC) &&
          (ent_class[check_index*RC_W+:RC_W] != `BHN_RC_WRITE_BACK) &&
          (ent_class[check_index*RC_W+:RC_W] != `BHN_RC_WRITE_CLEAN) &&
          (ent_rsp_op[check_index*RSP_OP_W+:RSP_OP_W] != `BHN_RSP_COMP)) begin
        class_broken = 1'b1;
      end
    end
    if (queue_head_valid && !supported(queue_head[58+:RC_W])) class_broken = 1'b1;
    for (check_index = 0; check_index < RQ_ENTRIES; check_index = check_index + 1) begin
      check_slot = check_index[2:0] - {2'b00, queue_read};
      if ((check_slot[0] < queue_array_count) &&
          !supported(queue_rows[check_index*65+58+:RC_W])) begin
        class_broken = 1'b1;
      end
    end
  end

  always @(*) begin
    hold_broken = 1'b0;
    if (snd_hold_valid &&
        !entry_matches(snd_hold_id, snd_hold_node, snd_hold_tag, P_SEND_WAIT)) begin
      hold_broken = 1'b1;
    end
    if (comp_valid && (comp_op == `BHN_RSP_COMP_DBID) &&
        !entry_matches(comp_id, comp_src, comp_tag, P_WDATA)) begin
      hold_broken = 1'b1;
    end
    if (rsp_trk_valid && (rsp_op == `BHN_RSP_COMP_DBID) &&
        !entry_matches(rsp_dbid[1:0], rsp_trk_flit[4+:CORE_W], rsp_trk_flit[`BHN_RSP_TAG],
                       P_WDATA)) begin
      hold_broken = 1'b1;
    end
    for (hold_index = 0; hold_index < TRACKERS; hold_index = hold_index + 1) begin
      if (lop_pick_valid && lop_pick[hold_index] && !ent_state[hold_index*18+P_LOP])
        hold_broken = 1'b1;
    end
    if (lop_pick_valid && ((lop_pick == {TRACKERS{1'b0}}) ||
                           ((lop_pick & (lop_pick - 1'b1)) != {TRACKERS{1'b0}}))) begin
      hold_broken = 1'b1;
    end
  end

  always @(*) begin
    op_broken = 1'b0;
    for (op_index = 0; op_index < TRACKERS; op_index = op_index + 1) begin
      if (ent_state[op_index*18+P_RSP] &&
          (ent_rsp_op[op_index*RSP_OP_W+:RSP_OP_W] > `BHN_RSP_COMP_DBID)) begin
        op_broken = 1'b1;
      end
    end
    for (op_index = 0; op_index < RETRY_DEPTH; op_index = op_index + 1) begin
      op_slot = op_index[2:0] - {1'b0, retry_read};
      if ((op_slot[1:0] < retry_count) &&
          (retry_data[op_index*RETRY_W+60+:4] != `BHN_RSP_COMP) &&
          (retry_data[op_index*RETRY_W+60+:4] != `BHN_RSP_RETRY_ACK)) begin
        op_broken = 1'b1;
      end
    end
    if (comp_valid && (comp_op > `BHN_RSP_COMP_DBID)) op_broken = 1'b1;
    if (rsp_trk_valid && (rsp_op > `BHN_RSP_CRD_GRANT)) op_broken = 1'b1;
  end

  wire [2:0] retry_end         = {1'b0, retry_read} + retry_count;
  wire [1:0] queue_end         = {1'b0, queue_read} + queue_array_count;
  wire       queue_rdata_stale = queue_last_write && (queue_last_addr == queue_read);
  wire       queue_copy_broken = (queue_last_write &&
      (queue_last_data != queue_rows[queue_last_addr*65+:65])) ||
      (!queue_rdata_stale && (queue_rdata != queue_rows[queue_read*65+:65]));

  localparam RES_W              = $clog2(TRACKERS + RQ_ENTRIES + 1);
  localparam [RES_W-1:0] PLACES = TRACKERS + RQ_ENTRIES;

  reg     [RES_W-1:0] places_used;
  reg     [RES_W+2:0] res_sum;
  reg                 res_broken;
  integer             res_index;

  always @(*) begin
    places_used = queue_array_count + queue_head_valid;
    for (res_index = 0; res_index < TRACKERS; res_index = res_index + 1) begin
      places_used = places_used + ent_valid[res_index];
    end
    res_sum    = dma_reserved;
    res_broken = 1'b0;
    for (res_index = 0; res_index < NUM_CORES; res_index = res_index + 1) begin
      res_sum = res_sum + res_count[res_index*RES_W+:RES_W];
      if (res_held[res_index] != (res_count[res_index*RES_W+:RES_W] != {RES_W{1'b0}})) begin
        res_broken = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      // answers
      a_answer_taken : assert (answers <= {2'b00, watch_open});
      a_flit_taken : assert (!rsp_to_watch || watch_open);
      a_held_until_answered : assert (holders == {3'b000, watch_open});
      a_holder_class : assert (!class_wrong);

      // helper invariants
      h_entry_state : assert (!state_broken);
      h_class : assert (!class_broken);
      h_hold_entry : assert (!hold_broken);
      h_answer_op : assert (!op_broken);
      h_retry_count : assert ((retry_count <= RETRY_DEPTH) && (retry_end[1:0] == retry_write));
      h_queue_count :
      assert ((queue_array_count <= RQ_ENTRIES) &&
              (queue_array_count + queue_head_valid <= RQ_ENTRIES) &&
              (queue_end[0] == queue_write));
      h_queue_copy : assert (!queue_copy_broken);
      h_tracker_free : assert (tracker_free == (ent_valid != {TRACKERS{1'b1}}));
      h_free_pick : assert (free_pick == (~ent_valid & (ent_valid + 1'b1)));
      h_two_free : assert (two_free == ((~ent_valid & (~ent_valid - 1'b1)) != {TRACKERS{1'b0}}));
      h_grant_queue_empty : assert (gq_empty == gq_none);
      h_places :
      assert ((place_free + places_used == PLACES) && (res_total <= place_free) &&
              (res_sum == {3'b000, res_total}) && !res_broken && !dma_reserved &&
              (unreserved_free == (place_free > res_total)));
      h_dma_idle : assert (dma_flags == 4'd0);
      h_select :
      assert ((queue_select == queue_head_valid) && (core_select == !queue_head_valid) &&
              !dma_select);
    end
  end

endmodule

bind bhn_tracker tracker_one_answer_props #(
    .NUM_CORES  (NUM_CORES),
    .TRACKERS   (TRACKERS),
    .RQ_ENTRIES (RQ_ENTRIES),
    .RETRY_DEPTH(RETRY_DEPTH)
) u_answer_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .trk_req_valid    (trk_req_valid),
    .trk_req_ready    (trk_req_ready),
    .trk_req_class    (trk_req_class),
    .trk_req_src      (trk_req_src),
    .trk_req_src_hot  (trk_req_src_hot),
    .trk_req_tag      (trk_req_tag),
    .dma_req_valid    (dma_req_valid),
    .rsp_trk_valid    (rsp_trk_valid),
    .rsp_trk_ready    (rsp_trk_ready),
    .rsp_trk_flit     (rsp_trk_flit),
    .snd_valid        (snd_valid),
    .snd_ready        (snd_ready),
    .snd_node         (snd_node),
    .snd_tag          (snd_tag),
    .lop_valid        (lop_valid),
    .lop_ready        (lop_ready),
    .lop_kind         (lop_kind),
    .lop_node         (lop_node),
    .lop_tag          (lop_tag),
    .snp_done_valid   (snp_done_valid),
    .snp_done_id      (snp_done_id),
    .snp_done_fwd     (snp_done_fwd),
    .ent_class        (ent_class),
    .ent_src          (ent_src),
    .ent_tag          (ent_tag),
    .ent_rsp_op       (ent_rsp_op),
    .ent_state        ({
      g_entry[3].u_entry.state_reg,
      g_entry[2].u_entry.state_reg,
      g_entry[1].u_entry.state_reg,
      g_entry[0].u_entry.state_reg
    }),
    .retry_count      (u_alloc.u_retry_queue.count_reg),
    .retry_read       (u_alloc.u_retry_queue.read_reg),
    .retry_data       ({
      u_alloc.u_retry_queue.data_reg[3],
      u_alloc.u_retry_queue.data_reg[2],
      u_alloc.u_retry_queue.data_reg[1],
      u_alloc.u_retry_queue.data_reg[0]
    }),
    .queue_head_valid (u_alloc.u_req_queue.head_valid_reg),
    .queue_head       (u_alloc.u_req_queue.head_data_reg),
    .queue_array_count(u_alloc.u_req_queue.array_count_reg),
    .queue_read       (u_alloc.u_req_queue.read_reg),
    .queue_rows       ({
      u_alloc.u_req_queue.u_array.g_flop.g_row[1].g_real.data_reg,
      u_alloc.u_req_queue.u_array.g_flop.g_row[0].g_real.data_reg
    }),
    .queue_rdata      (u_alloc.u_req_queue.u_array.g_flop.rdata_reg),
    .queue_last_write (u_alloc.u_req_queue.last_write_reg),
    .queue_last_addr  (u_alloc.u_req_queue.last_addr_reg),
    .queue_last_data  (u_alloc.u_req_queue.last_data_reg),
    .comp_valid       (u_rsp.comp_valid_reg),
    .comp_op          (u_rsp.comp_op_reg),
    .comp_src         (u_rsp.comp_src_reg),
    .comp_tag         (u_rsp.comp_tag_reg),
    .snd_hold_valid   (u_send.snd_hold_valid_reg),
    .snd_hold_node    (u_send.snd_hold_node_reg),
    .snd_hold_tag     (u_send.snd_hold_tag_reg),
    .snd_hold_id      (u_send.snd_hold_id_reg),
    .comp_id          (u_rsp.comp_id_reg),
    .lop_pick_valid   (u_send.u_lop_pick.valid_reg),
    .lop_pick         (u_send.u_lop_pick.pick_reg),
    .dat_done_valid   (dat_done_valid),
    .dat_done_tag     (dat_done_tag),
    .snd_done_valid   (snd_done_valid),
    .snd_done_id      (snd_done_id),
    .retry_write      (u_alloc.u_retry_queue.write_reg),
    .queue_write      (u_alloc.u_req_queue.write_reg),
    .tracker_free     (u_alloc.tracker_free_reg),
    .ent_valid        (ent_valid),
    .free_pick        (u_alloc.free_pick),
    .two_free         (u_alloc.two_free_reg),
    .gq_empty         (u_alloc.u_grant_queue.empty_reg),
    .gq_none          (u_alloc.u_grant_queue.count_reg == 0),
    .queue_select     (u_alloc.queue_select_reg),
    .core_select      (u_alloc.core_select_reg),
    .dma_select       (u_alloc.dma_select_reg),
    .place_free       (u_alloc.place_free_reg),
    .res_total        (u_alloc.res_total_reg),
    .res_count        ({
      u_alloc.res_count_reg[3],
      u_alloc.res_count_reg[2],
      u_alloc.res_count_reg[1],
      u_alloc.res_count_reg[0]
    }),
    .res_held         (u_alloc.res_held_reg),
    .unreserved_free  (u_alloc.unreserved_free_reg),
    .dma_reserved     (u_alloc.dma_res_reg),
    .dma_flags        ({
      u_alloc.dma_turn_reg, u_alloc.dma_owe_reg, u_alloc.dma_queued_reg, u_alloc.dma_join_reg
    })
);
