// ============================================================================
// bhn_tracker_entry.v : one transaction tracker entry and its sequencer
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_entry #(
    parameter TRACKERS    = 4,
    parameter NUM_CORES   = 4,
    parameter WAYS        = 2,
    parameter ACK_ENTRIES = 2,
    parameter EVB_ENTRIES = 2,
    parameter WBB_LINES   = 2,
    parameter WAIT_W      = 2
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // allocation
    input  wire                                                     alloc_hit,
    input  wire [                                    `BHN_RC_W-1:0] alloc_class,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] alloc_src,
    input  wire [                                   `BHN_TAG_W-1:0] alloc_tag,
    input  wire [                                  `BHN_ADDR_W-1:0] alloc_addr,
    input  wire [                                              2:0] alloc_aop,
    // hazard search result for the request being allocated, and the holder
    // it found, registered and read in the cycle after allocation
    input  wire                                                     cam_park,
    input  wire [                                              1:0] cam_wait_kind,
    input  wire [                                       WAIT_W-1:0] cam_wait_id,
    input  wire                                                     cam_pred,
    // predecessor events, retirement notice of the previous cycle
    input  wire                                                     ret_done_valid,
    input  wire [      ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] ret_done_id,
    // the retired tracker took an ack entry that is not ending in this cycle
    input  wire                                                     ret_ack_live,
    input  wire [((ACK_ENTRIES > 1) ? $clog2(ACK_ENTRIES) : 1)-1:0] ret_ack_id,
    input  wire                                                     ret_evb_valid,
    input  wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] ret_evb_id,
    input  wire [                                  ACK_ENTRIES-1:0] ack_gone_vec,
    input  wire                                                     evb_end_valid,
    input  wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_end_id,
    input  wire                                                     evb_new_valid,
    input  wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_new_id,
    input  wire [                                  `BHN_LINE_W-1:0] evb_new_line,
    // pipeline
    input  wire                                                     iss_grant,
    input  wire                                                     d3_hit,
    input  wire                                                     d3_replay,
    input  wire                                                     d3_fail,
    input  wire [              ((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] d3_way,
    input  wire [                                              2:0] d3_snp_op,
    input  wire                                                     d3_snp_valid,
    input  wire [                                    NUM_CORES-1:0] d3_snp_tgt,
    input  wire                                                     d3_need_wbl,
    input  wire [                                 `BHN_STATE_W-1:0] d3_grant,
    input  wire [                                `BHN_STATUS_W-1:0] d3_status,
    input  wire                                                     d3_wb_accept,
    input  wire                                                     d3_need_ack,
    input  wire                                                     d3_lock,
    // shared resources
    input  wire                                                     mrd_grant,
    input  wire                                                     mrd_done_hit,
    input  wire                                                     mrd_done_err,
    input  wire                                                     wbl_grant,
    input  wire [    ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] wbl_idx,
    input  wire                                                     snp_grant,
    input  wire                                                     snp_done_hit,
    input  wire                                                     snp_done_fwd,
    input  wire                                                     snp_done_dirty,
    input  wire                                                     snd_grant,
    input  wire                                                     snd_done_hit,
    input  wire                                                     opnd_grant,
    input  wire                                                     lop_grant,
    input  wire                                                     lop_done_hit,
    input  wire                                                     rsp_grant,
    input  wire                                                     dat_done_hit,
    input  wire                                                     ret_grant,
    // registered CompAck
    input  wire                                                     cack_valid,
    input  wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] cack_src,
    input  wire [                                  `BHN_LINE_W-1:0] cack_line,
    // entry state
    output wire                                                     valid,
    output wire                                                     held,
    output wire                                                     parked,
    output wire                                                     in_pipe,
    output wire                                                     past_d3,
    output wire                                                     tail,
    output wire [                                              1:0] wait_kind,
    output wire [                                       WAIT_W-1:0] wait_id,
    output wire [                                    `BHN_RC_W-1:0] req_class,
    output wire [    ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] req_src,
    output wire [                                   `BHN_TAG_W-1:0] req_tag,
    output wire [                                  `BHN_ADDR_W-1:0] req_addr,
    output wire [                                              2:0] req_aop,
    // resource requests
    output wire                                                     req_iss,
    output wire                                                     iss_park,
    output wire                                                     req_mrd,
    output wire                                                     req_wbl,
    output wire                                                     wbl_steer,
    output wire                                                     req_snp,
    output wire                                                     req_snd,
    output wire                                                     want_snd,
    output wire                                                     req_rsp,
    output wire                                                     req_opnd,
    output wire                                                     req_lop,
    output wire                                                     req_ret,
    // retirement
    output wire                                                     to_ack,
    output wire                                                     evb_hold_valid,
    output wire [((EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1)-1:0] evb_hold_id,
    output wire                                                     cack_match,
    output wire                                                     filled,
    // action fields
    output wire                                                     lock,
    output wire [              ((WAYS > 1) ? $clog2(WAYS) : 1)-1:0] way,
    output wire [    ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] wbl,
    output wire                                                     need_wbl,
    output wire [                                              2:0] snp_op,
    output wire [                                    NUM_CORES-1:0] snp_tgt,
    output wire [                                 `BHN_STATE_W-1:0] grant_state,
    output wire                                                     rd_err,
    output wire                                                     op_err,
    output wire [                                `BHN_RSP_OP_W-1:0] rsp_op,
    output wire [                                `BHN_STATUS_W-1:0] rsp_status,
    output wire [                                 `BHN_STATE_W-1:0] rsp_state
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam WAY_W = (WAYS > 1) ? $clog2(WAYS) : 1;
  localparam ACK_W = (ACK_ENTRIES > 1) ? $clog2(ACK_ENTRIES) : 1;
  localparam EVB_W = (EVB_ENTRIES > 1) ? $clog2(EVB_ENTRIES) : 1;
  localparam WBL_W = (WBB_LINES > 1) ? $clog2(WBB_LINES) : 1;

  // ==========================================================================
  // Sequencer states
  // ==========================================================================
  // One-hot, so each resource request is a single flop or a pair of them.
  localparam STATES = 18;
  localparam P_IDLE = 0;
  localparam P_PARK = 1;
  localparam P_READY = 2;
  localparam P_PIPE = 3;
  localparam P_WBL = 4;
  localparam P_SNP = 5;
  localparam P_SNP_WAIT = 6;
  localparam P_DATA = 7;
  localparam P_SEND = 8;
  localparam P_SEND_WAIT = 9;
  localparam P_RSP = 10;
  localparam P_WDATA = 11;
  localparam P_RETIRE = 12;
  localparam P_OPND = 13;
  localparam P_MEM = 14;
  localparam P_RWBL = 15;
  localparam P_LOP = 16;
  localparam P_LOP_WAIT = 17;

  localparam [STATES-1:0] BIT0 = 1;
  localparam [STATES-1:0] S_IDLE = BIT0 << P_IDLE;
  localparam [STATES-1:0] S_PARK = BIT0 << P_PARK;
  localparam [STATES-1:0] S_READY = BIT0 << P_READY;
  localparam [STATES-1:0] S_PIPE = BIT0 << P_PIPE;
  localparam [STATES-1:0] S_WBL = BIT0 << P_WBL;
  localparam [STATES-1:0] S_SNP = BIT0 << P_SNP;
  localparam [STATES-1:0] S_SNP_WAIT = BIT0 << P_SNP_WAIT;
  localparam [STATES-1:0] S_DATA = BIT0 << P_DATA;
  localparam [STATES-1:0] S_SEND = BIT0 << P_SEND;
  localparam [STATES-1:0] S_SEND_WAIT = BIT0 << P_SEND_WAIT;
  localparam [STATES-1:0] S_RSP = BIT0 << P_RSP;
  localparam [STATES-1:0] S_WDATA = BIT0 << P_WDATA;
  localparam [STATES-1:0] S_RETIRE = BIT0 << P_RETIRE;
  localparam [STATES-1:0] S_OPND = BIT0 << P_OPND;
  localparam [STATES-1:0] S_MEM = BIT0 << P_MEM;
  localparam [STATES-1:0] S_RWBL = BIT0 << P_RWBL;
  localparam [STATES-1:0] S_LOP = BIT0 << P_LOP;
  localparam [STATES-1:0] S_LOP_WAIT = BIT0 << P_LOP_WAIT;

  localparam [1:0] WAIT_TRK = 2'd0;
  localparam [1:0] WAIT_ACK = 2'd1;
  localparam [1:0] WAIT_EVB = 2'd2;

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Sequencer state
  reg [STATES-1:0] state_reg;
  reg [STATES-1:0] state_next;
  reg [1:0] wait_kind_reg;
  reg [1:0] wait_kind_next;
  reg [WAIT_W-1:0] wait_id_reg;
  reg [WAIT_W-1:0] wait_id_next;
  reg fresh_reg;
  reg tail_reg;
  reg tail_next;

  // Memory read
  reg rd_req_reg;
  reg rd_req_next;
  reg rd_out_reg;
  reg rd_out_next;
  reg rd_keep_reg;
  reg rd_keep_next;
  reg rd_done_reg;
  reg rd_done_next;
  reg rd_err_reg;
  reg rd_err_next;

  // Eviction seen in flight
  reg shadow_valid_reg;
  reg shadow_valid_next;
  reg [EVB_W-1:0] shadow_id_reg;
  reg [EVB_W-1:0] shadow_id_next;

  // Completion flags
  reg acked_reg;
  reg acked_next;
  reg filled_reg;
  reg filled_next;
  reg lock_reg;
  reg lock_next;
  reg need_ack_reg;
  reg need_ack_next;

  // Request and action fields
  reg [`BHN_RC_W-1:0] class_reg;
  reg [CORE_W-1:0] src_reg;
  reg [`BHN_TAG_W-1:0] tag_reg;
  reg [`BHN_ADDR_W-1:0] addr_reg;
  reg [2:0] aop_reg;
  reg [WAY_W-1:0] way_reg;
  reg [WBL_W-1:0] wbl_reg;
  reg need_wbl_reg;
  reg [2:0] snp_op_reg;
  reg [NUM_CORES-1:0] snp_tgt_reg;
  reg [`BHN_STATE_W-1:0] grant_reg;
  reg [`BHN_RSP_OP_W-1:0] rsp_op_reg;
  reg [`BHN_STATUS_W-1:0] rsp_status_reg;
  reg [`BHN_STATE_W-1:0] rsp_state_reg;

  // ==========================================================================
  // Decodes
  // ==========================================================================
  // Request class
  wire [`BHN_LINE_W-1:0] line = addr_reg[`BHN_ADDR_W-1:6];
  wire is_read = (class_reg == `BHN_RC_READ_SHARED) || (class_reg == `BHN_RC_READ_UNIQUE) ||
      (class_reg == `BHN_RC_TX_READ_SH) || (class_reg == `BHN_RC_TX_READ_UN);
  wire is_write = (class_reg == `BHN_RC_WRITE_BACK) || (class_reg == `BHN_RC_WRITE_CLEAN);
  wire is_dataless = (class_reg == `BHN_RC_UPGRADE) || (class_reg == `BHN_RC_TX_REG_READ) ||
      (class_reg == `BHN_RC_TX_REG_WRITE);
  wire grants_e = (class_reg == `BHN_RC_UPGRADE) || (class_reg == `BHN_RC_TX_REG_WRITE);
  wire is_atomic = (class_reg == `BHN_RC_ATOMIC);
  wire is_dma_read = (class_reg == `BHN_RC_DMA_READ);
  wire is_dma_write = (class_reg == `BHN_RC_DMA_WRITE);
  wire is_dma = is_dma_read || is_dma_write;
  wire is_line_op = is_atomic || is_dma;

  // A DMA write carries its full-line flag in the low operation bit.
  wire full_write = is_dma_write && aop_reg[0];
  wire op_reads = is_line_op && !full_write;

  // A line operation answered ERR by its lookup takes the path of a failed
  // memory read without reading, so it writes nothing and its answer carries
  // the error. Only a failed lookup ends at the response.
  wire lookup_err = is_line_op && (d3_status == `BHN_ST_ERR);
  wire lookup_fail = d3_fail && !lookup_err;

  // Line operation after its snoop
  reg [STATES-1:0] op_next;
  always @(*) begin
    if (is_atomic) begin
      op_next = S_OPND;
    end else if (full_write) begin
      op_next = S_RWBL;
    end else begin
      op_next = S_MEM;
    end
  end

  // Allocation and wake events
  wire alloc_read = (alloc_class == `BHN_RC_READ_SHARED) ||
      (alloc_class == `BHN_RC_READ_UNIQUE) || (alloc_class == `BHN_RC_TX_READ_SH) ||
      (alloc_class == `BHN_RC_TX_READ_UN);

  wire before_d3 = state_reg[P_PARK] || state_reg[P_READY];
  wire after_issue = !state_reg[P_IDLE] && !before_d3;
  wire evb_new_match = evb_new_valid && (evb_new_line == line);
  wire read_now = mrd_done_hit && rd_keep_reg;
  wire data_now = rd_done_reg || read_now;
  wire shadow_ends = shadow_valid_reg && evb_end_valid && (evb_end_id == shadow_id_reg);
  wire shadow_live = shadow_valid_reg && !shadow_ends;

  // Holder waited on
  // A new entry reads the registered hazard result in its first cycle, and
  // its own registers from then on, so the search result is not broadcast
  // to the registers of every entry.
  wire [1:0] wait_kind_now = fresh_reg ? cam_wait_kind : wait_kind_reg;
  wire [WAIT_W-1:0] wait_id_now = fresh_reg ? cam_wait_id : wait_id_reg;

  reg [WAIT_W-1:0] ret_ack_wait;
  reg [WAIT_W-1:0] ret_evb_wait;
  reg [WAIT_W-1:0] evb_new_wait;
  reg pred_event;

  always @(*) begin
    ret_ack_wait = {WAIT_W{1'b0}};
    ret_ack_wait[ACK_W-1:0] = ret_ack_id;
    ret_evb_wait = {WAIT_W{1'b0}};
    ret_evb_wait[EVB_W-1:0] = ret_evb_id;
    evb_new_wait = {WAIT_W{1'b0}};
    evb_new_wait[EVB_W-1:0] = evb_new_id;
    case (wait_kind_now)
      WAIT_TRK:
      pred_event = ret_done_valid &&
          (ret_done_id == wait_id_now[((TRACKERS>1)?$clog2(TRACKERS) : 1)-1:0]);
      WAIT_ACK: pred_event = ack_gone_vec[wait_id_now[ACK_W-1:0]];
      default: pred_event = evb_end_valid && (evb_end_id == wait_id_now[EVB_W-1:0]);
    endcase
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // Each one-hot state bit is formed on its own, held unless its state is
  // left and set by the transitions into it. A late grant or completion then
  // reaches only the bits it touches, not a choice over every state.
  wire park_to_ack = (wait_kind_now == WAIT_TRK) && ret_ack_live;
  wire park_to_evb = (wait_kind_now == WAIT_TRK) && ret_evb_valid &&
      !(evb_end_valid && (evb_end_id == ret_evb_id));
  wire park_wake = pred_event && !park_to_ack && !park_to_evb && !evb_new_match;

  reg [STATES-1:0] pipe_to;
  reg [STATES-1:0] snp_to;
  reg [STATES-1:0] exit_when;
  reg [STATES*STATES-1:0] exit_to;
  reg [STATES-1:0] leave;
  reg [STATES-1:0] enter;

  integer k;

  // Exit condition of each state
  // The data send is asked for in the cycle the read completes. The result
  // line of a line operation is reserved only after its own read is back,
  // because the memory port holds a read of a line whose write-back line is
  // reserved. The send grant and the send completion arrive last in the
  // cycle, so their exits are left out here and applied after the table.
  always @(*) begin
    exit_when             = {STATES{1'b0}};
    exit_when[P_PARK]     = park_wake;
    exit_when[P_READY]    = evb_new_match || iss_grant;
    exit_when[P_PIPE]     = d3_hit;
    exit_when[P_WBL]      = wbl_grant;
    exit_when[P_SNP]      = snp_grant;
    exit_when[P_SNP_WAIT] = snp_done_hit;
    exit_when[P_DATA]     = data_now;
    exit_when[P_RSP]      = rsp_grant;
    exit_when[P_WDATA]    = dat_done_hit;
    exit_when[P_OPND]     = opnd_grant;
    exit_when[P_MEM]      = rd_done_reg;
    exit_when[P_RWBL]     = wbl_grant;
    exit_when[P_LOP]      = lop_grant;
    exit_when[P_LOP_WAIT] = lop_done_hit;
    exit_when[P_RETIRE]   = ret_grant;
  end

  // Next state of each state
  always @(*) begin
    // D3 result
    if (d3_replay) begin
      pipe_to = shadow_live ? S_PARK : S_READY;
    end else if (lookup_fail) begin
      pipe_to = S_RSP;
    end else if (is_write) begin
      pipe_to = d3_wb_accept ? S_WBL : S_RSP;
    end else if (d3_snp_valid) begin
      pipe_to = d3_need_wbl ? S_WBL : S_SNP;
    end else if (is_dataless) begin
      pipe_to = S_RSP;
    end else if (lookup_err) begin
      pipe_to = is_atomic ? S_OPND : S_MEM;
    end else if (is_line_op) begin
      pipe_to = op_next;
    end else begin
      pipe_to = S_DATA;
    end

    // Snoop done
    if (is_dataless) begin
      snp_to = S_RSP;
    end else if (is_line_op) begin
      snp_to = op_next;
    end else if (snp_done_fwd) begin
      snp_to = S_RETIRE;
    end else begin
      snp_to = S_DATA;
    end

    // Target table
    exit_to                             = {(STATES * STATES) {1'b0}};
    exit_to[P_PARK*STATES+:STATES]      = S_READY;
    exit_to[P_READY*STATES+:STATES]     = evb_new_match ? S_PARK : S_PIPE;
    exit_to[P_PIPE*STATES+:STATES]      = pipe_to;
    exit_to[P_WBL*STATES+:STATES]       = is_write ? S_RSP : S_SNP;
    exit_to[P_SNP*STATES+:STATES]       = S_SNP_WAIT;
    exit_to[P_SNP_WAIT*STATES+:STATES]  = snp_to;
    exit_to[P_DATA*STATES+:STATES]      = S_SEND;
    exit_to[P_SEND*STATES+:STATES]      = S_SEND_WAIT;
    exit_to[P_SEND_WAIT*STATES+:STATES] = S_RETIRE;
    exit_to[P_RSP*STATES+:STATES]       = (rsp_op_reg == `BHN_RSP_COMP_DBID) ? S_WDATA : S_RETIRE;
    exit_to[P_WDATA*STATES+:STATES]     = is_atomic ? S_MEM : S_RETIRE;
    exit_to[P_OPND*STATES+:STATES]      = S_RSP;
    exit_to[P_MEM*STATES+:STATES]       = (rd_err_reg || is_dma_read) ? S_LOP : S_RWBL;
    exit_to[P_RWBL*STATES+:STATES]      = S_LOP;
    exit_to[P_LOP*STATES+:STATES]       = S_LOP_WAIT;
    exit_to[P_LOP_WAIT*STATES+:STATES]  = S_RETIRE;
    exit_to[P_RETIRE*STATES+:STATES]    = S_IDLE;
  end

  // Transitions
  // Retirement changes only its own two state bits, which keeps the late
  // retire grant off the logic of every other bit. An entry is allocated only
  // while idle, so the allocation decision changes only its first three bits.
  always @(*) begin
    leave = state_reg & exit_when;
    enter = {STATES{1'b0}};
    for (k = 0; k < STATES; k = k + 1) begin
      if (leave[k]) begin
        enter = enter | exit_to[k*STATES+:STATES];
      end
    end

    state_next = (state_reg & ~leave) | enter;

    // Late send events
    if (snd_grant && (state_reg[P_DATA] || state_reg[P_SEND])) begin
      state_next[P_DATA]      = 1'b0;
      state_next[P_SEND]      = 1'b0;
      state_next[P_SEND_WAIT] = 1'b1;
    end
    if (snd_done_hit && state_reg[P_SEND_WAIT]) begin
      state_next[P_SEND_WAIT] = 1'b0;
      state_next[P_RETIRE]    = 1'b1;
    end

    if (alloc_hit) begin
      state_next[P_IDLE]  = 1'b0;
      state_next[P_PARK]  = cam_park;
      state_next[P_READY] = !cam_park;
    end
  end

  // ==========================================================================
  // Sequencer flags
  // ==========================================================================
  always @(*) begin
    wait_kind_next    = wait_kind_now;
    wait_id_next      = wait_id_now;
    tail_next         = tail_reg && !cam_pred && !ret_grant;
    rd_req_next       = rd_req_reg;
    rd_out_next       = rd_out_reg;
    rd_keep_next      = rd_keep_reg;
    rd_done_next      = rd_done_reg;
    rd_err_next       = rd_err_reg;
    shadow_valid_next = shadow_valid_reg && !shadow_ends;
    shadow_id_next    = shadow_id_reg;
    acked_next        = acked_reg;
    filled_next       = filled_reg;
    lock_next         = lock_reg;
    need_ack_next     = need_ack_reg;

    // Memory read bookkeeping
    if (mrd_grant) begin
      rd_req_next  = 1'b0;
      rd_out_next  = 1'b1;
      rd_keep_next = 1'b1;
    end
    if (mrd_done_hit) begin
      rd_out_next = 1'b0;
      if (rd_keep_reg) begin
        rd_done_next = 1'b1;
        rd_err_next  = mrd_done_err;
      end
    end

    // Eviction of the line after issue
    if (evb_new_match && after_issue) begin
      shadow_valid_next = 1'b1;
      shadow_id_next    = evb_new_id;
    end

    // CompAck
    if (cack_match) begin
      acked_next = 1'b1;
    end

    case (1'b1)
      // The ack or eviction entry taken over from a retired predecessor may
      // already be ending in this cycle.
      state_reg[P_PARK]: begin
        if (pred_event) begin
          if (park_to_ack) begin
            wait_kind_next = WAIT_ACK;
            wait_id_next   = ret_ack_wait;
          end else if (park_to_evb) begin
            wait_kind_next = WAIT_EVB;
            wait_id_next   = ret_evb_wait;
          end else if (evb_new_match) begin
            wait_kind_next = WAIT_EVB;
            wait_id_next   = evb_new_wait;
          end
        end
      end

      state_reg[P_READY]: begin
        if (evb_new_match) begin
          wait_kind_next = WAIT_EVB;
          wait_id_next   = evb_new_wait;
          rd_req_next    = 1'b0;
          rd_keep_next   = 1'b0;
          rd_done_next   = 1'b0;
        end
      end

      state_reg[P_PIPE]: begin
        if (d3_hit) begin
          if (d3_replay) begin
            rd_req_next  = 1'b0;
            rd_keep_next = 1'b0;
            rd_done_next = 1'b0;
            if (shadow_live) begin
              wait_kind_next          = WAIT_EVB;
              wait_id_next            = {WAIT_W{1'b0}};
              wait_id_next[EVB_W-1:0] = shadow_id_reg;
              shadow_valid_next       = 1'b0;
            end
          end else begin
            lock_next     = d3_lock;
            need_ack_next = d3_need_ack && !d3_fail;
            // Early data is only trusted when no eviction of the line was
            // seen while the lookup was in flight.
            if (d3_fail || !is_read || shadow_valid_reg) begin
              rd_req_next  = 1'b0;
              rd_keep_next = 1'b0;
              rd_done_next = 1'b0;
            end
            // Without a snoop, a line operation reads now, and a read reads
            // now unless its early read is still good.
            if (lookup_err) begin
              rd_done_next = 1'b1;
              rd_err_next  = 1'b1;
            end else if (!(lookup_fail || is_write || d3_snp_valid || is_dataless)) begin
              if (is_line_op) begin
                rd_req_next = op_reads;
              end else if (!(rd_req_reg || (rd_out_reg && rd_keep_reg) || rd_done_reg) || shadow_valid_reg) begin
                rd_req_next = 1'b1;
              end
            end
          end
        end
      end

      state_reg[P_SNP_WAIT]: begin
        if (snp_done_hit && !is_dataless) begin
          if (is_line_op) begin
            // An atomic or DMA request reads only now, behind any dirty
            // data the snoop wrote back.
            rd_req_next = op_reads;
          end else if (snp_done_fwd) begin
            filled_next  = 1'b1;
            rd_req_next  = 1'b0;
            rd_keep_next = 1'b0;
            rd_done_next = 1'b0;
          end else begin
            // Dirty data without a forward means memory is older than the
            // owner's line, so the read is made again behind the write.
            if (snp_done_dirty) begin
              rd_req_next  = 1'b1;
              rd_keep_next = 1'b0;
              rd_done_next = 1'b0;
            end else if (!(rd_req_reg || (rd_out_reg && rd_keep_reg) || rd_done_reg)) begin
              rd_req_next = 1'b1;
            end
          end
        end
      end

      state_reg[P_DATA], state_reg[P_SEND]: begin
        if (snd_grant) begin
          filled_next = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // New entry
    // An idle entry clears its flags in every cycle, so only the state, the
    // tail flag and the read request wait for the allocation decision. A read
    // of an idle line asks for memory at once.
    if (state_reg[P_IDLE]) begin
      rd_out_next       = 1'b0;
      rd_keep_next      = 1'b0;
      rd_done_next      = 1'b0;
      rd_err_next       = 1'b0;
      shadow_valid_next = 1'b0;
      acked_next        = 1'b0;
      filled_next       = 1'b0;
      lock_next         = 1'b0;
    end
    if (alloc_hit) begin
      tail_next   = 1'b1;
      rd_req_next = !cam_park && alloc_read;
    end

    // Retirement
    if (state_reg[P_RETIRE] && ret_grant) begin
      need_ack_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_IDLE;
      fresh_reg        <= 1'b0;
      wait_kind_reg    <= WAIT_TRK;
      wait_id_reg      <= {WAIT_W{1'b0}};
      tail_reg         <= 1'b0;
      rd_req_reg       <= 1'b0;
      rd_out_reg       <= 1'b0;
      rd_keep_reg      <= 1'b0;
      rd_done_reg      <= 1'b0;
      rd_err_reg       <= 1'b0;
      shadow_valid_reg <= 1'b0;
      shadow_id_reg    <= {EVB_W{1'b0}};
      acked_reg        <= 1'b0;
      filled_reg       <= 1'b0;
      lock_reg         <= 1'b0;
      need_ack_reg     <= 1'b0;
    end else begin
      state_reg        <= state_next;
      fresh_reg        <= alloc_hit;
      wait_kind_reg    <= wait_kind_next;
      wait_id_reg      <= wait_id_next;
      tail_reg         <= tail_next;
      rd_req_reg       <= rd_req_next;
      rd_out_reg       <= rd_out_next;
      rd_keep_reg      <= rd_keep_next;
      rd_done_reg      <= rd_done_next;
      rd_err_reg       <= rd_err_next;
      shadow_valid_reg <= shadow_valid_next;
      shadow_id_reg    <= shadow_id_next;
      acked_reg        <= acked_next;
      filled_reg       <= filled_next;
      lock_reg         <= lock_next;
      need_ack_reg     <= need_ack_next;
    end
  end

  // ==========================================================================
  // Request fields and pipeline actions
  // ==========================================================================
  // The request fields load in every idle cycle, so they too stay off the
  // allocation decision.
  always @(posedge clk) begin
    if (state_reg[P_IDLE]) begin
      class_reg <= alloc_class;
      src_reg   <= alloc_src;
      tag_reg   <= alloc_tag;
      addr_reg  <= alloc_addr;
      aop_reg   <= alloc_aop;
    end
    if (wbl_grant) begin
      wbl_reg <= wbl_idx;
    end
    if (d3_hit && !d3_replay) begin
      way_reg      <= d3_way;
      need_wbl_reg <= d3_need_wbl;
      snp_op_reg   <= d3_snp_op;
      snp_tgt_reg  <= d3_snp_tgt;
      grant_reg    <= d3_grant;
      if (lookup_fail) begin
        rsp_op_reg     <= `BHN_RSP_COMP;
        rsp_status_reg <= (d3_status == `BHN_ST_OK) ? `BHN_ST_FAIL : d3_status;
        rsp_state_reg  <= `BHN_CS_I;
      end else if ((is_write && d3_wb_accept) || is_atomic) begin
        rsp_op_reg     <= `BHN_RSP_COMP_DBID;
        rsp_status_reg <= `BHN_ST_OK;
        rsp_state_reg  <= `BHN_CS_I;
      end else begin
        rsp_op_reg     <= `BHN_RSP_COMP;
        rsp_status_reg <= d3_status;
        rsp_state_reg  <= grants_e ? `BHN_CS_E : `BHN_CS_I;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Entry state
  assign valid = !state_reg[P_IDLE];
  assign held = valid;
  assign parked = state_reg[P_PARK];
  assign in_pipe = state_reg[P_PIPE];
  assign past_d3 = after_issue && !in_pipe;
  assign tail = tail_reg;
  assign wait_kind = wait_kind_now;
  assign wait_id = wait_id_now;
  assign req_class = class_reg;
  assign req_src = src_reg;
  assign req_tag = tag_reg;
  assign req_addr = addr_reg;
  assign req_aop = aop_reg;

  // Resource requests
  assign req_iss = state_reg[P_READY];
  assign iss_park = state_reg[P_READY] && evb_new_match;
  assign req_mrd = rd_req_reg && !rd_out_reg;
  assign req_wbl = state_reg[P_WBL] || state_reg[P_RWBL];
  assign wbl_steer = state_reg[P_WBL];
  assign req_snp = state_reg[P_SNP];
  assign req_snd = state_reg[P_SEND] || (state_reg[P_DATA] && rd_done_reg);
  assign want_snd = state_reg[P_DATA] && rd_keep_reg && !rd_done_reg;
  assign req_rsp = state_reg[P_RSP];
  assign req_opnd = state_reg[P_OPND];
  assign req_lop = state_reg[P_LOP];
  assign to_ack = need_ack_reg && !acked_reg;
  assign req_ret = state_reg[P_RETIRE] && !rd_out_reg;

  // Retirement
  assign evb_hold_valid = shadow_live || (evb_new_match && after_issue);
  assign evb_hold_id = (evb_new_match && after_issue) ? evb_new_id : shadow_id_reg;
  assign cack_match     = cack_valid && past_d3 && need_ack_reg && !acked_reg &&
      (src_reg == cack_src) && (line == cack_line);
  assign filled = filled_reg;

  // Action fields
  assign lock = lock_reg && past_d3;
  assign way = way_reg;
  assign wbl = wbl_reg;
  assign need_wbl = need_wbl_reg;
  assign snp_op = snp_op_reg;
  assign snp_tgt = snp_tgt_reg;
  assign grant_state = grant_reg;
  assign rd_err = read_now ? mrd_done_err : rd_err_reg;
  assign op_err = rd_err_reg;
  assign rsp_op = rsp_op_reg;
  assign rsp_status = rsp_status_reg;
  assign rsp_state = rsp_state_reg;

endmodule
