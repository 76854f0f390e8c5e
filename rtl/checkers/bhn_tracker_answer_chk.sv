// ============================================================================
// bhn_tracker_answer_chk.sv : one answer per request taken by the tracker
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_answer_chk #(
    parameter NUM_CORES   = 64,
    parameter TRACKERS    = 64,
    parameter RQ_ENTRIES  = 64,
    parameter RETRY_DEPTH = 4
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    // Requests
    input logic                                                   trk_req_valid,
    input logic                                                   trk_req_ready,
    input logic [                                  `BHN_RC_W-1:0] trk_req_class,
    input logic [  ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] trk_req_src,
    input logic [                                 `BHN_TAG_W-1:0] trk_req_tag,
    // Answers
    input logic                                                   rsp_trk_valid,
    input logic                                                   rsp_trk_ready,
    // Only the opcode, node, tag and DBID are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                                 `BHN_RSP_W-1:0] rsp_trk_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                   snd_valid,
    input logic                                                   snd_ready,
    input logic [  ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] snd_node,
    input logic [                                 `BHN_TAG_W-1:0] snd_tag,
    input logic                                                   lop_valid,
    input logic                                                   lop_ready,
    input logic [                                            1:0] lop_kind,
    input logic [  ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] lop_node,
    input logic [                                 `BHN_TAG_W-1:0] lop_tag,
    input logic                                                   snp_done_valid,
    input logic [    ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snp_done_id,
    input logic                                                   snp_done_fwd,
    // Transfer unit completions
    input logic                                                   dat_done_valid,
    input logic [                                 `BHN_TAG_W-1:0] dat_done_tag,
    input logic                                                   snd_done_valid,
    input logic [    ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snd_done_id,
    // Entries
    input logic [                                   TRACKERS-1:0] ent_valid,
    // Request queue
    input logic                                                   queue_push_array,
    input logic [((RQ_ENTRIES > 1) ? $clog2(RQ_ENTRIES) : 1)-1:0] queue_write,
    input logic [ ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)+62:0] queue_push_data,
    input logic [((RQ_ENTRIES > 1) ? $clog2(RQ_ENTRIES) : 1)-1:0] queue_read,
    input logic [                     $clog2(RQ_ENTRIES + 1)-1:0] queue_array_count,
    input logic                                                   queue_head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)+62:0] queue_head,
    /* verilator lint_on UNUSEDSIGNAL */
    // Holding registers
    input logic                                                   comp_valid,
    input logic [    ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] comp_id,
    input logic [                              `BHN_RSP_OP_W-1:0] comp_op,
    input logic [  ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] comp_src,
    input logic [                                 `BHN_TAG_W-1:0] comp_tag,
    input logic                                                   snd_hold_valid,
    input logic [    ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snd_hold_id,
    input logic [  ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] snd_hold_node,
    input logic [                                 `BHN_TAG_W-1:0] snd_hold_tag,
    input logic                                                   lop_pick_valid,
    input logic [                                   TRACKERS-1:0] lop_pick,
    // Places and reservations
    input logic                                                   tracker_free,
    input logic                                                   queue_select,
    input logic [          $clog2(TRACKERS + RQ_ENTRIES + 1)-1:0] place_free,
    input logic [          $clog2(TRACKERS + RQ_ENTRIES + 1)-1:0] res_total,
    input logic                                                   unreserved_free
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam RETRY_PTR_W = (RETRY_DEPTH > 1) ? $clog2(RETRY_DEPTH) : 1;
  localparam TAG_W = `BHN_TAG_W;
  localparam RC_W = `BHN_RC_W;
  localparam OP_W = `BHN_RSP_OP_W;
  localparam ADDR_W = `BHN_ADDR_W;
  localparam QUEUE_W = CORE_W + 63;
  localparam RETRY_W = OP_W + `BHN_STATUS_W + CORE_W + TAG_W + ADDR_W;
  localparam PAIRS = NUM_CORES << TAG_W;
  localparam [1:0] KIND_ATOMIC = 2'd0;

  // Entry states
  localparam P_IDLE = 0;
  localparam P_SNP_WAIT = 6;
  localparam P_SEND_WAIT = 9;
  localparam P_RSP = 10;
  localparam P_WDATA = 11;
  localparam P_LOP = 16;
  localparam [17:0] HOLDS = 18'b01_1110_0101_1111_1110;
  localparam [17:0] PAST_D3 = 18'b11_1111_1111_1111_0000;
  localparam [17:0] READ_STATES = 18'b00_0001_0111_1111_1111;
  localparam [17:0] WRITE_STATES = 18'b00_0001_1100_0001_1111;
  localparam [17:0] DATALESS_STATES = 18'b00_0001_0100_0111_1111;
  localparam [17:0] ATOMIC_STATES = 18'b11_1111_1100_0111_1111;
  localparam [17:0] DMA_STATES = 18'b11_1101_0100_0111_1111;

  // ==========================================================================
  // Entry fields and the answer queue, read in place
  // ==========================================================================
  logic [                     17:0] ent_state   [   TRACKERS];
  logic [                 RC_W-1:0] ent_class   [   TRACKERS];
  logic [               CORE_W-1:0] ent_src     [   TRACKERS];
  logic [                TAG_W-1:0] ent_tag     [   TRACKERS];
  logic [                 OP_W-1:0] ent_rsp_op  [   TRACKERS];
  logic [              RETRY_W-1:0] retry_data  [RETRY_DEPTH];
  logic [$clog2(RETRY_DEPTH+1)-1:0] retry_count;
  logic [          RETRY_PTR_W-1:0] retry_read;
  logic [          RETRY_PTR_W-1:0] retry_write;

  for (genvar entry = 0; entry < TRACKERS; entry++) begin : g_entry_tap
    assign ent_state[entry]  = bhn_tracker.g_entry[entry].u_entry.state_reg;
    assign ent_class[entry]  = bhn_tracker.g_entry[entry].u_entry.class_reg;
    assign ent_src[entry]    = bhn_tracker.g_entry[entry].u_entry.src_reg;
    assign ent_tag[entry]    = bhn_tracker.g_entry[entry].u_entry.tag_reg;
    assign ent_rsp_op[entry] = bhn_tracker.g_entry[entry].u_entry.rsp_op_reg;
  end

  for (genvar slot = 0; slot < RETRY_DEPTH; slot++) begin : g_retry_tap
    assign retry_data[slot] = bhn_tracker.u_alloc.u_retry_queue.data_reg[slot];
  end

  assign retry_count = bhn_tracker.u_alloc.u_retry_queue.count_reg;
  assign retry_read  = bhn_tracker.u_alloc.u_retry_queue.read_reg;
  assign retry_write = bhn_tracker.u_alloc.u_retry_queue.write_reg;

  // The request queue array can be a macro, so its rows are kept here.
  logic [QUEUE_W-1:0] queue_rows[RQ_ENTRIES];

  always_ff @(posedge clk) begin
    if (queue_push_array) queue_rows[queue_write] <= queue_push_data;
  end

  // Occupied slots of the answer queue and the request queue array
  logic [RETRY_DEPTH-1:0] retry_live;
  logic [ RQ_ENTRIES-1:0] queue_live;

  always_comb begin
    for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
      retry_live[slot] = ((slot - int'(retry_read) + RETRY_DEPTH) % RETRY_DEPTH) <
          int'(retry_count);
    end
    for (int slot = 0; slot < RQ_ENTRIES; slot++) begin
      queue_live[slot] = ((slot - int'(queue_read) + RQ_ENTRIES) % RQ_ENTRIES) <
          int'(queue_array_count);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RC_W-1:0] row_class(input logic [QUEUE_W-1:0] row);
    return row[56+CORE_W+:RC_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic supported(input logic [RC_W-1:0] kind);
    return (kind <= `BHN_RC_WRITE_CLEAN) ||
        ((kind >= `BHN_RC_ATOMIC) && (kind <= `BHN_RC_TX_REG_WRITE));
  endfunction

  function automatic logic is_dma(input logic [RC_W-1:0] kind);
    return (kind == `BHN_RC_DMA_READ) || (kind == `BHN_RC_DMA_WRITE);
  endfunction

  function automatic logic is_read(input logic [RC_W-1:0] kind);
    return (kind == `BHN_RC_READ_SHARED) || (kind == `BHN_RC_READ_UNIQUE) ||
        (kind == `BHN_RC_TX_READ_SH) || (kind == `BHN_RC_TX_READ_UN);
  endfunction

  function automatic logic [17:0] states_of(input logic [RC_W-1:0] kind);
    case (kind)
      `BHN_RC_READ_SHARED, `BHN_RC_READ_UNIQUE, `BHN_RC_TX_READ_SH, `BHN_RC_TX_READ_UN:
      return READ_STATES;
      `BHN_RC_WRITE_BACK, `BHN_RC_WRITE_CLEAN: return WRITE_STATES;
      `BHN_RC_UPGRADE, `BHN_RC_TX_REG_READ, `BHN_RC_TX_REG_WRITE: return DATALESS_STATES;
      `BHN_RC_ATOMIC: return ATOMIC_STATES;
      `BHN_RC_DMA_READ, `BHN_RC_DMA_WRITE: return DMA_STATES;
      default: return 18'd1;
    endcase
  endfunction

  // ==========================================================================
  // Answer events
  // ==========================================================================
  logic [  OP_W-1:0] rsp_op;
  logic [CORE_W-1:0] rsp_node;
  logic [ TAG_W-1:0] rsp_tag;
  logic [ TAG_W-1:0] rsp_dbid;
  logic              rsp_fire;
  logic              snd_fire;
  logic              lop_fire;
  logic              snp_done_read;
  logic              fwd_fire;
  logic              take;

  assign rsp_op        = rsp_trk_flit[`BHN_RSP_OP];
  assign rsp_node      = rsp_trk_flit[4+:CORE_W];
  assign rsp_tag       = rsp_trk_flit[`BHN_RSP_TAG];
  assign rsp_dbid      = rsp_trk_flit[`BHN_RSP_DBID];
  assign rsp_fire      = rsp_trk_valid && rsp_trk_ready && (rsp_op != `BHN_RSP_CRD_GRANT);
  assign snd_fire      = snd_valid && snd_ready;
  assign lop_fire      = lop_valid && lop_ready && (lop_kind == KIND_ATOMIC);
  assign snp_done_read = ent_state[snp_done_id][P_SNP_WAIT] && is_read(ent_class[snp_done_id]);
  assign fwd_fire      = snp_done_valid && snp_done_fwd && snp_done_read;
  assign take          = trk_req_valid && trk_req_ready;

  // ==========================================================================
  // Requests open for each source and tag
  // ==========================================================================
  // A core may reuse a tag too early, so each pair keeps a small count. Only
  // the pairs of this cycle's events are updated.
  logic [1:0] open_count     [PAIRS];
  logic       open_atomic    [PAIRS];
  logic       answer_unknown;
  logic       flit_unknown;
  logic       rsp_closes;
  int         event_pair     [    5];
  logic [4:0] event_on;

  function automatic int pair(input logic [CORE_W-1:0] src, input logic [TAG_W-1:0] tag);
    return (int'(src) << TAG_W) | int'(tag);
  endfunction

  always_comb begin
    event_pair[0] = pair(trk_req_src, trk_req_tag);
    event_pair[1] = pair(rsp_node, rsp_tag);
    event_pair[2] = pair(snd_node, snd_tag);
    event_pair[3] = pair(lop_node, lop_tag);
    event_pair[4] = pair(ent_src[snp_done_id], ent_tag[snp_done_id]);

    // The CompDBID of an atomic leaves its request open.
    rsp_closes = rsp_fire && !((rsp_op == `BHN_RSP_COMP_DBID) && open_atomic[event_pair[1]]);
    event_on = {fwd_fire, lop_fire, snd_fire, rsp_closes, take};
  end

  function automatic logic [1:0] count_after(input int index);
    int count = int'(open_count[index]);
    for (int source = 1; source < 5; source++) begin
      if (event_on[source] && (event_pair[source] == index) && (count > 0)) count--;
    end
    if (event_on[0] && (event_pair[0] == index) && (count < 3)) count++;
    return 2'(count);
  endfunction

  function automatic logic closes_unknown();
    for (int source = 1; source < 5; source++) begin
      automatic int ahead = 0;
      for (int other = 1; other < source; other++) begin
        if (event_on[other] && (event_pair[other] == event_pair[source])) ahead++;
      end
      if (event_on[source] && (int'(open_count[event_pair[source]]) <= ahead)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < PAIRS; index++) begin
        open_count[index]  <= 2'd0;
        open_atomic[index] <= 1'b0;
      end
      answer_unknown <= 1'b0;
      flit_unknown   <= 1'b0;
    end else begin
      for (int source = 0; source < 5; source++) begin
        if (event_on[source]) open_count[event_pair[source]] <= count_after(event_pair[source]);
      end
      if (take) open_atomic[event_pair[0]] <= (trk_req_class == `BHN_RC_ATOMIC);
      answer_unknown <= closes_unknown();
      flit_unknown   <= rsp_fire && (open_count[event_pair[1]] == 2'd0);
    end
  end

  // ==========================================================================
  // Watched request
  // ==========================================================================
  logic              watch_valid;
  logic              watch_open;
  logic              watch_atomic;
  logic [CORE_W-1:0] watch_src;
  logic [ TAG_W-1:0] watch_tag;
  logic              watch_answer_rsp;
  logic              watch_answer_snd;
  logic              watch_answer_lop;
  logic              watch_answer_fwd;
  logic [       2:0] watch_answers;
  logic              watch_reused;

  assign watch_answer_rsp = rsp_fire && (rsp_node == watch_src) && (rsp_tag == watch_tag) &&
      !((rsp_op == `BHN_RSP_COMP_DBID) && watch_atomic);
  assign watch_answer_snd = snd_fire && (snd_node == watch_src) && (snd_tag == watch_tag);
  assign watch_answer_lop = lop_fire && (lop_node == watch_src) && (lop_tag == watch_tag);
  assign watch_answer_fwd = fwd_fire && (ent_src[snp_done_id] == watch_src) &&
      (ent_tag[snp_done_id] == watch_tag);
  assign watch_answers = 3'(watch_answer_rsp) + 3'(watch_answer_snd) + 3'(watch_answer_lop) +
      3'(watch_answer_fwd);
  assign watch_reused = take && watch_open && (trk_req_src == watch_src) &&
      (trk_req_tag == watch_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
      watch_open  <= 1'b0;
    end else if (watch_reused) begin
      // A reused tag leaves the pair unwatched until a fresh take.
      watch_valid <= 1'b0;
      watch_open  <= 1'b0;
    end else if (watch_open && (watch_answers != 3'd0)) begin
      watch_open <= 1'b0;
    end else if (!watch_open && take && (open_count[pair(trk_req_src, trk_req_tag)] == 2'd0)) begin
      watch_valid  <= 1'b1;
      watch_open   <= 1'b1;
      watch_atomic <= (trk_req_class == `BHN_RC_ATOMIC);
      watch_src    <= trk_req_src;
      watch_tag    <= trk_req_tag;
    end
  end

  // ==========================================================================
  // Places that hold the watched request
  // ==========================================================================
  int   holders;
  logic class_wrong;

  function automatic logic queued_watch(input logic [QUEUE_W-1:0] row);
    return !is_dma(row_class(row)) && (row[48+:TAG_W] == watch_tag) &&
        (row[56+:CORE_W] == watch_src);
  endfunction

  always_comb begin
    holders     = 0;
    class_wrong = 1'b0;

    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (!ent_state[entry][P_IDLE] && !is_dma(
              ent_class[entry]
          ) && (ent_src[entry] == watch_src) && (ent_tag[entry] == watch_tag) &&
              (((ent_state[entry] & HOLDS) != '0) ||
               (ent_state[entry][P_WDATA] && (ent_class[entry] == `BHN_RC_ATOMIC)))) begin
        holders++;
        if ((ent_class[entry] == `BHN_RC_ATOMIC) != watch_atomic) class_wrong = 1'b1;
      end
    end

    for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
      if (retry_live[slot] && (retry_data[slot][ADDR_W+:TAG_W] == watch_tag) &&
          (retry_data[slot][ADDR_W+TAG_W+:CORE_W] == watch_src)) begin
        holders++;
      end
    end

    // DMA accesses carry source zero and their entry as the tag.
    if (queue_head_valid && queued_watch(queue_head)) begin
      holders++;
      if ((row_class(queue_head) == `BHN_RC_ATOMIC) != watch_atomic) class_wrong = 1'b1;
    end
    for (int slot = 0; slot < RQ_ENTRIES; slot++) begin
      if (queue_live[slot] && queued_watch(queue_rows[slot])) begin
        holders++;
        if ((row_class(queue_rows[slot]) == `BHN_RC_ATOMIC) != watch_atomic) class_wrong = 1'b1;
      end
    end

    if (comp_valid && (comp_src == watch_src) && (comp_tag == watch_tag)) begin
      if (!((comp_op == `BHN_RSP_COMP_DBID) && watch_atomic)) holders++;
      if (!watch_open) class_wrong = 1'b1;
      if ((comp_op == `BHN_RSP_COMP_DBID) &&
          ((ent_class[comp_id] == `BHN_RC_ATOMIC) != watch_atomic)) begin
        class_wrong = 1'b1;
      end
    end
    if (rsp_trk_valid && (rsp_node == watch_src) && (rsp_tag == watch_tag) &&
        (rsp_op != `BHN_RSP_CRD_GRANT)) begin
      if (!((rsp_op == `BHN_RSP_COMP_DBID) && watch_atomic)) holders++;
      if (!watch_open) class_wrong = 1'b1;
      if ((rsp_op == `BHN_RSP_COMP_DBID) &&
          ((ent_class[TRK_W'(rsp_dbid)] == `BHN_RC_ATOMIC) != watch_atomic)) begin
        class_wrong = 1'b1;
      end
    end
    if (snd_hold_valid && (snd_hold_node == watch_src) && (snd_hold_tag == watch_tag)) begin
      holders++;
    end
  end

  // ==========================================================================
  // Proof helper invariants
  // ==========================================================================
  logic state_broken;
  logic class_broken;
  logic op_broken;
  logic hold_broken;
  logic [TRACKERS-1:0] lop_state;
  int places_used;

  always_comb begin
    state_broken = 1'b0;
    class_broken = 1'b0;
    op_broken    = 1'b0;
    for (int entry = 0; entry < TRACKERS; entry++) begin
      if (!$onehot(ent_state[entry]) || (ent_valid[entry] == ent_state[entry][P_IDLE])) begin
        state_broken = 1'b1;
      end
      if (ent_valid[entry] && !supported(ent_class[entry]) && !is_dma(ent_class[entry])) begin
        class_broken = 1'b1;
      end
      if ((ent_state[entry] & ~states_of(ent_class[entry])) != '0) class_broken = 1'b1;
      if (((ent_state[entry] & PAST_D3) != '0) && (ent_class[entry] != `BHN_RC_ATOMIC) &&
          (ent_class[entry] != `BHN_RC_WRITE_BACK) && (ent_class[entry] != `BHN_RC_WRITE_CLEAN) &&
          (ent_rsp_op[entry] != `BHN_RSP_COMP)) begin
        class_broken = 1'b1;
      end
      if (ent_state[entry][P_RSP] && (ent_rsp_op[entry] > `BHN_RSP_COMP_DBID)) op_broken = 1'b1;
    end
    for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
      if (retry_live[slot] && (retry_data[slot][RETRY_W-OP_W+:OP_W] != `BHN_RSP_COMP) &&
          (retry_data[slot][RETRY_W-OP_W+:OP_W] != `BHN_RSP_RETRY_ACK)) begin
        op_broken = 1'b1;
      end
    end
    if (comp_valid && (comp_op > `BHN_RSP_COMP_DBID)) op_broken = 1'b1;
    if (rsp_trk_valid && (rsp_op > `BHN_RSP_CRD_GRANT)) op_broken = 1'b1;
  end

  always_comb begin
    for (int entry = 0; entry < TRACKERS; entry++) lop_state[entry] = ent_state[entry][P_LOP];
  end

  always_comb begin
    hold_broken = 1'b0;
    if (snd_hold_valid && !(ent_state[snd_hold_id][P_SEND_WAIT] &&
                            (ent_src[snd_hold_id] == snd_hold_node) &&
                            (ent_tag[snd_hold_id] == snd_hold_tag))) begin
      hold_broken = 1'b1;
    end
    if (comp_valid && (comp_op == `BHN_RSP_COMP_DBID) &&
        !(ent_state[comp_id][P_WDATA] && (ent_src[comp_id] == comp_src) &&
          (ent_tag[comp_id] == comp_tag))) begin
      hold_broken = 1'b1;
    end
    if (rsp_trk_valid && (rsp_op == `BHN_RSP_COMP_DBID) &&
        !(ent_state[TRK_W'(rsp_dbid)][P_WDATA] && (ent_src[TRK_W'(rsp_dbid)] == rsp_node) &&
          (ent_tag[TRK_W'(rsp_dbid)] == rsp_tag))) begin
      hold_broken = 1'b1;
    end
    if (lop_pick_valid && (!$onehot(lop_pick) || ((lop_pick & ~lop_state) != '0))) begin
      hold_broken = 1'b1;
    end
  end

  always_comb begin
    places_used = int'(queue_array_count) + int'(queue_head_valid);
    for (int entry = 0; entry < TRACKERS; entry++) places_used += int'(ent_valid[entry]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_answer_taken :
  assert property (!answer_unknown)
  else $error("tracker answer to a request that is not open");

  a_flit_taken :
  assert property (!flit_unknown)
  else $error("tracker response flit to a request that is not open");

  a_one_answer :
  assert property (watch_open |-> (watch_answers <= 3'd1))
  else $error("two answers to one request in a cycle");

  a_held_until_answered :
  assert property (watch_valid |-> (holders == int'(watch_open)))
  else $error("watched request held %0d times while open is %0b", holders, watch_open);

  a_holder_class :
  assert property (watch_valid |-> !class_wrong)
  else $error("watched request held with the wrong class");

  a_write_data_after_dbid :
  assert property (
      dat_done_valid |->
      !(comp_valid && (comp_op == `BHN_RSP_COMP_DBID) && (`BHN_TAG_W'(comp_id) == dat_done_tag)) &&
      !(rsp_trk_valid && (rsp_op == `BHN_RSP_COMP_DBID) && (rsp_dbid == dat_done_tag)))
  else $error("write data done before its CompDBID left");

  a_send_done_after_send :
  assert property (snd_done_valid |-> !(snd_hold_valid && (snd_hold_id == snd_done_id)))
  else $error("data send done before the send left");

  h_entry_state :
  assert property (!state_broken)
  else $error("tracker entry state broken");

  h_class :
  assert property (!class_broken)
  else $error("tracker entry class and state disagree");

  h_answer_op :
  assert property (!op_broken)
  else $error("answer opcode out of range");

  h_hold_entry :
  assert property (!hold_broken)
  else $error("holding register does not match its entry");

  h_retry_count :
  assert property (
      (int'(retry_count) <= RETRY_DEPTH) &&
      (int'(retry_write) == (int'(retry_read) + int'(retry_count)) % RETRY_DEPTH))
  else $error("answer queue count and pointers disagree");

  h_queue_count :
  assert property (
      (int'(queue_array_count) + int'(queue_head_valid) <= RQ_ENTRIES) &&
      (int'(queue_write) == (int'(queue_read) + int'(queue_array_count)) % RQ_ENTRIES))
  else $error("request queue count and pointers disagree");

  h_tracker_free :
  assert property (tracker_free == !(&ent_valid))
  else $error("free tracker flag disagrees with the entries");

  h_places :
  assert property (
      (int'(place_free) + places_used == TRACKERS + RQ_ENTRIES) && (res_total <= place_free) &&
      (unreserved_free == (place_free > res_total)))
  else $error("place count disagrees with the entries and the queue");

  h_select :
  assert property (queue_select == queue_head_valid)
  else $error("queue select disagrees with the queue head");

  c_watch_answered :
  cover property (watch_open && (watch_answers != 3'd0));

endmodule

bind bhn_tracker bhn_tracker_answer_chk #(
    .NUM_CORES  (NUM_CORES),
    .TRACKERS   (TRACKERS),
    .RQ_ENTRIES (RQ_ENTRIES),
    .RETRY_DEPTH(RETRY_DEPTH)
) u_tracker_answer_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .trk_req_valid    (trk_req_valid),
    .trk_req_ready    (trk_req_ready),
    .trk_req_class    (trk_req_class),
    .trk_req_src      (trk_req_src),
    .trk_req_tag      (trk_req_tag),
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
    .dat_done_valid   (dat_done_valid),
    .dat_done_tag     (dat_done_tag),
    .snd_done_valid   (snd_done_valid),
    .snd_done_id      (snd_done_id),
    .ent_valid        (ent_valid),
    .queue_push_array (u_alloc.u_req_queue.array_write),
    .queue_write      (u_alloc.u_req_queue.write_reg),
    .queue_push_data  (u_alloc.u_req_queue.push_data),
    .queue_read       (u_alloc.u_req_queue.read_reg),
    .queue_array_count(u_alloc.u_req_queue.array_count_reg),
    .queue_head_valid (u_alloc.u_req_queue.head_valid_reg),
    .queue_head       (u_alloc.u_req_queue.head_data_reg),
    .comp_valid       (u_rsp.comp_valid_reg),
    .comp_id          (u_rsp.comp_id_reg),
    .comp_op          (u_rsp.comp_op_reg),
    .comp_src         (u_rsp.comp_src_reg),
    .comp_tag         (u_rsp.comp_tag_reg),
    .snd_hold_valid   (u_send.snd_hold_valid_reg),
    .snd_hold_id      (u_send.snd_hold_id_reg),
    .snd_hold_node    (u_send.snd_hold_node_reg),
    .snd_hold_tag     (u_send.snd_hold_tag_reg),
    .lop_pick_valid   (u_send.u_lop_pick.valid_reg),
    .lop_pick         (u_send.u_lop_pick.pick_reg),
    .tracker_free     (u_alloc.tracker_free_reg),
    .queue_select     (u_alloc.queue_select_reg),
    .place_free       (u_alloc.place_free_reg),
    .res_total        (u_alloc.res_total_reg),
    .unreserved_free  (u_alloc.unreserved_free_reg)
);
