// ============================================================================
// bhn_tracker_send.v : memory read, snoop, write-back and data send arbiters
// ============================================================================
`include "bhn_defs.vh"

module bhn_tracker_send #(
    parameter NUM_CORES = 64,
    parameter TRACKERS  = 64,
    parameter WBB_LINES = 16
) (
    input  wire                                                          clk,
    input  wire                                                          rst_n,
    // entry requests and fields
    input  wire [                                          TRACKERS-1:0] ent_req_mrd,
    input  wire [                                          TRACKERS-1:0] ent_req_wbl,
    input  wire [                                          TRACKERS-1:0] ent_req_snp,
    input  wire [                                          TRACKERS-1:0] ent_req_snd,
    input  wire [                                          TRACKERS-1:0] ent_want_snd,
    input  wire [                                          TRACKERS-1:0] ent_wbl_steer,
    input  wire [                                          TRACKERS-1:0] ent_req_opnd,
    input  wire [                                          TRACKERS-1:0] ent_req_lop,
    input  wire [                                `BHN_RC_W*TRACKERS-1:0] ent_class,
    input  wire [                                        3*TRACKERS-1:0] ent_aop,
    input  wire [                              TRACKERS*`BHN_LINE_W-1:0] ent_line,
    input  wire [                              `BHN_ADDR_W*TRACKERS-1:0] ent_addr,
    input  wire [TRACKERS*((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] ent_src,
    input  wire [                               `BHN_TAG_W*TRACKERS-1:0] ent_tag,
    input  wire [                                        3*TRACKERS-1:0] ent_snp_op,
    input  wire [                                NUM_CORES*TRACKERS-1:0] ent_snp_tgt,
    input  wire [                                          TRACKERS-1:0] ent_need_wbl,
    input  wire [TRACKERS*((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] ent_wbl,
    input  wire [                             `BHN_STATE_W*TRACKERS-1:0] ent_grant_state,
    input  wire [                                          TRACKERS-1:0] ent_rd_err,
    input  wire [                                          TRACKERS-1:0] ent_op_err,
    // grants to the entries
    output wire [                                          TRACKERS-1:0] mrd_grant_vec,
    output wire [                                          TRACKERS-1:0] wbl_grant_vec,
    output wire [                                          TRACKERS-1:0] snp_grant_vec,
    output wire [                                          TRACKERS-1:0] snd_grant_vec,
    output wire [                                          TRACKERS-1:0] opnd_grant_vec,
    output wire [                                          TRACKERS-1:0] lop_grant_vec,
    // completions
    input  wire [                                          TRACKERS-1:0] mrd_done_vec,
    input  wire [                                          TRACKERS-1:0] snp_done_vec,
    input  wire                                                          snp_done_valid,
    input  wire                                                          snp_done_dirty,
    // memory reads
    output wire                                                          mrd_valid,
    input  wire                                                          mrd_ready,
    output wire [           ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] mrd_id,
    output wire [                                       `BHN_LINE_W-1:0] mrd_line,
    // write-back lines and steering
    output wire                                                          wbl_req_valid,
    input  wire                                                          wbl_req_ready,
    output wire [                                       `BHN_LINE_W-1:0] wbl_req_line,
    input  wire [         ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] wbl_idx,
    output wire                                                          wbl_rel_valid,
    output wire [         ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] wbl_rel_idx,
    output wire                                                          steer_valid,
    output wire                                                          steer_opnd,
    output wire [                                        `BHN_TAG_W-1:0] steer_tag,
    output wire [         ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] steer_wbl,
    output wire [                                       `BHN_LINE_W-1:0] steer_line,
    // snoop commands
    output wire                                                          snp_cmd_valid,
    input  wire                                                          snp_cmd_ready,
    output wire [           ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snp_cmd_id,
    output wire [                                                   2:0] snp_cmd_op,
    output wire [                                         NUM_CORES-1:0] snp_cmd_tgt,
    output wire [                                       `BHN_ADDR_W-1:0] snp_cmd_addr,
    output wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] snp_cmd_rq_node,
    output wire [                                        `BHN_TAG_W-1:0] snp_cmd_rq_tag,
    output wire                                                          snp_cmd_dirty_ok,
    // data sends
    output wire                                                          snd_valid,
    input  wire                                                          snd_ready,
    output wire [           ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] snd_id,
    output wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] snd_node,
    output wire [                                        `BHN_TAG_W-1:0] snd_tag,
    output wire [                                      `BHN_STATE_W-1:0] snd_state,
    output wire [                                     `BHN_STATUS_W-1:0] snd_status,
    // line operations
    output wire                                                          lop_valid,
    input  wire                                                          lop_ready,
    output wire [           ((TRACKERS > 1) ? $clog2(TRACKERS) : 1)-1:0] lop_id,
    output wire [                                                   1:0] lop_kind,
    output wire                                                          lop_err,
    output wire [                                                   2:0] lop_aop,
    output wire [                                                   2:0] lop_word,
    output wire [         ((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] lop_node,
    output wire [                                        `BHN_TAG_W-1:0] lop_tag,
    output wire [         ((WBB_LINES > 1) ? $clog2(WBB_LINES) : 1)-1:0] lop_wbl
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam TRK_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam WBL_W = (WBB_LINES > 1) ? $clog2(WBB_LINES) : 1;
  localparam LINE_W = `BHN_LINE_W;
  localparam SEND_W = TRK_W + CORE_W + `BHN_TAG_W + `BHN_STATE_W + 1;

  localparam [1:0] KIND_ATOMIC = 2'd0;
  localparam [1:0] KIND_DMA_WRITE = 2'd1;
  localparam [1:0] KIND_DMA_READ = 2'd2;

  wire    [TRACKERS-1:0] mrd_pick;
  wire    [TRACKERS-1:0] wbl_pick;
  wire    [TRACKERS-1:0] snp_pick;
  wire    [TRACKERS-1:0] snd_pick;
  wire                   mrd_any;
  wire                   wbl_any;
  wire                   snp_any;
  wire                   snd_any;
  wire                   wbl_fire;
  wire    [TRACKERS-1:0] opnd_pick;
  wire    [TRACKERS-1:0] lop_pick;
  wire                   opnd_any;
  wire                   lop_any;
  wire                   opnd_fire;
  reg                    opnd_turn_reg;

  integer                i;

  // ==========================================================================
  // Arbiters
  // ==========================================================================
  // Memory reads
  bhn_tracker_arb2 #(
      .N(TRACKERS)
  ) u_mrd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_mrd),
      .advance(mrd_ready),
      .grant  (mrd_pick),
      .any    (mrd_any)
  );

  // Write-back reservations and snoops
  // These are chosen a cycle ahead, so their ports are driven from the held
  // choice and the entries' fields.
  bhn_tracker_pick #(
      .N(TRACKERS)
  ) u_wbl_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ent_req_wbl),
      .ready(wbl_req_ready && !opnd_turn_reg),
      .valid(wbl_any),
      .pick (wbl_pick),
      .grant(wbl_grant_vec)
  );

  bhn_tracker_pick #(
      .N(TRACKERS)
  ) u_snp_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ent_req_snp),
      .ready(snp_cmd_ready),
      .valid(snp_any),
      .pick (snp_pick),
      .grant(snp_grant_vec)
  );

  // Operand steers and line operations
  // An operand steer uses the steering port in a cycle that no write-back
  // reservation takes. One that has lost a cycle to a reservation has the
  // port in the next, and the reservation waits.
  bhn_tracker_pick #(
      .N(TRACKERS)
  ) u_opnd_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ent_req_opnd),
      .ready(!wbl_fire),
      .valid(opnd_any),
      .pick (opnd_pick),
      .grant(opnd_grant_vec)
  );

  bhn_tracker_pick #(
      .N(TRACKERS)
  ) u_lop_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (ent_req_lop),
      .ready(lop_ready),
      .valid(lop_any),
      .pick (lop_pick),
      .grant(lop_grant_vec)
  );

  // Data sends
  // The data send arbiter fills a holding register, so the send port is
  // driven from flops and the search over every entry ends there.
  reg                     snd_hold_valid_reg;
  reg  [       TRK_W-1:0] snd_hold_id_reg;
  reg  [      CORE_W-1:0] snd_hold_node_reg;
  reg  [  `BHN_TAG_W-1:0] snd_hold_tag_reg;
  reg  [`BHN_STATE_W-1:0] snd_hold_state_reg;
  reg                     snd_hold_err_reg;
  wire                    snd_load;
  wire [    TRACKERS-1:0] read_send_vec;
  wire                    read_direct;

  assign snd_load      = !snd_hold_valid_reg || snd_ready;
  assign read_send_vec = mrd_done_vec & ent_want_snd;
  assign read_direct   = |read_send_vec && !snd_hold_valid_reg;

  bhn_tracker_arb2 #(
      .N(TRACKERS)
  ) u_snd_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ent_req_snd),
      .advance(snd_load),
      .grant  (snd_pick),
      .any    (snd_any)
  );

  assign mrd_grant_vec = mrd_pick & {TRACKERS{mrd_ready}};
  assign wbl_fire      = wbl_any && wbl_req_ready && !opnd_turn_reg;

  // ==========================================================================
  // Selected entry fields
  // ==========================================================================
  reg  [       TRK_W-1:0] mrd_id_mux;
  reg  [      LINE_W-1:0] mrd_line_mux;
  reg  [       TRK_W-1:0] wbl_id_mux;
  reg  [      LINE_W-1:0] wbl_line_mux;
  reg  [       TRK_W-1:0] snp_id_mux;
  reg  [             2:0] snp_op_mux;
  reg  [   NUM_CORES-1:0] snp_tgt_mux;
  reg  [ `BHN_ADDR_W-1:0] snp_addr_mux;
  reg  [      CORE_W-1:0] snp_src_mux;
  reg  [  `BHN_TAG_W-1:0] snp_tag_mux;
  reg                     snp_dirty_ok_mux;
  wire [       TRK_W-1:0] snd_id_mux;
  wire [      CORE_W-1:0] snd_src_mux;
  wire [  `BHN_TAG_W-1:0] snd_tag_mux;
  wire [`BHN_STATE_W-1:0] snd_state_mux;
  wire                    snd_err_mux;
  wire [       TRK_W-1:0] read_id_mux;
  wire [      CORE_W-1:0] read_src_mux;
  wire [  `BHN_TAG_W-1:0] read_tag_mux;
  wire [`BHN_STATE_W-1:0] read_state_mux;
  wire                    read_err_mux;
  reg                     done_need_wbl_mux;
  reg  [       WBL_W-1:0] done_wbl_mux;
  reg                     wbl_steer_mux;
  reg  [       TRK_W-1:0] opnd_id_mux;
  reg  [      LINE_W-1:0] opnd_line_mux;
  reg  [       TRK_W-1:0] lop_id_mux;
  reg  [   `BHN_RC_W-1:0] lop_class_mux;
  reg                     lop_err_mux;
  reg  [             2:0] lop_aop_mux;
  reg  [             2:0] lop_word_mux;
  reg  [      CORE_W-1:0] lop_node_mux;
  reg  [  `BHN_TAG_W-1:0] lop_tag_mux;
  reg  [       WBL_W-1:0] lop_wbl_mux;

  always @(*) begin
    mrd_id_mux        = {TRK_W{1'b0}};
    mrd_line_mux      = {LINE_W{1'b0}};
    wbl_id_mux        = {TRK_W{1'b0}};
    wbl_line_mux      = {LINE_W{1'b0}};
    snp_id_mux        = {TRK_W{1'b0}};
    snp_op_mux        = 3'd0;
    snp_tgt_mux       = {NUM_CORES{1'b0}};
    snp_addr_mux      = {`BHN_ADDR_W{1'b0}};
    snp_src_mux       = {CORE_W{1'b0}};
    snp_tag_mux       = {`BHN_TAG_W{1'b0}};
    snp_dirty_ok_mux  = 1'b0;
    done_need_wbl_mux = 1'b0;
    done_wbl_mux      = {WBL_W{1'b0}};
    wbl_steer_mux     = 1'b0;
    opnd_id_mux       = {TRK_W{1'b0}};
    opnd_line_mux     = {LINE_W{1'b0}};
    lop_id_mux        = {TRK_W{1'b0}};
    lop_class_mux     = {`BHN_RC_W{1'b0}};
    lop_err_mux       = 1'b0;
    lop_aop_mux       = 3'd0;
    lop_word_mux      = 3'd0;
    lop_node_mux      = {CORE_W{1'b0}};
    lop_tag_mux       = {`BHN_TAG_W{1'b0}};
    lop_wbl_mux       = {WBL_W{1'b0}};
    for (i = 0; i < TRACKERS; i = i + 1) begin
      if (mrd_pick[i]) begin
        mrd_id_mux   = mrd_id_mux | i[TRK_W-1:0];
        mrd_line_mux = mrd_line_mux | ent_line[i*LINE_W+:LINE_W];
      end
      if (wbl_pick[i]) begin
        wbl_id_mux = wbl_id_mux | i[TRK_W-1:0];
        wbl_line_mux = wbl_line_mux | ent_line[i*LINE_W+:LINE_W];
        wbl_steer_mux = wbl_steer_mux | ent_wbl_steer[i];
      end
      if (opnd_pick[i]) begin
        opnd_id_mux   = opnd_id_mux | i[TRK_W-1:0];
        opnd_line_mux = opnd_line_mux | ent_line[i*LINE_W+:LINE_W];
      end
      if (lop_pick[i]) begin
        lop_id_mux    = lop_id_mux | i[TRK_W-1:0];
        lop_class_mux = lop_class_mux | ent_class[i*`BHN_RC_W+:`BHN_RC_W];
        lop_err_mux   = lop_err_mux | ent_op_err[i];
        lop_aop_mux   = lop_aop_mux | ent_aop[i*3+:3];
        lop_word_mux  = lop_word_mux | ent_addr[i*`BHN_ADDR_W+3+:3];
        lop_node_mux  = lop_node_mux | ent_src[i*CORE_W+:CORE_W];
        lop_tag_mux   = lop_tag_mux | ent_tag[i*`BHN_TAG_W+:`BHN_TAG_W];
        lop_wbl_mux   = lop_wbl_mux | ent_wbl[i*WBL_W+:WBL_W];
      end
      if (snp_pick[i]) begin
        snp_id_mux       = snp_id_mux | i[TRK_W-1:0];
        snp_op_mux       = snp_op_mux | ent_snp_op[i*3+:3];
        snp_tgt_mux      = snp_tgt_mux | ent_snp_tgt[i*NUM_CORES+:NUM_CORES];
        snp_addr_mux     = snp_addr_mux | ent_addr[i*`BHN_ADDR_W+:`BHN_ADDR_W];
        snp_src_mux      = snp_src_mux | ent_src[i*CORE_W+:CORE_W];
        snp_tag_mux      = snp_tag_mux | ent_tag[i*`BHN_TAG_W+:`BHN_TAG_W];
        snp_dirty_ok_mux = snp_dirty_ok_mux | ent_need_wbl[i];
      end
      if (snp_done_vec[i]) begin
        done_need_wbl_mux = done_need_wbl_mux | ent_need_wbl[i];
        done_wbl_mux      = done_wbl_mux | ent_wbl[i*WBL_W+:WBL_W];
      end
    end
  end

  // Data send fields of the entry a one-hot vector picks
  function [SEND_W-1:0] send_fields;
    input [TRACKERS-1:0] pick;
    input [TRACKERS*CORE_W-1:0] src;
    input [TRACKERS*`BHN_TAG_W-1:0] tag;
    input [TRACKERS*`BHN_STATE_W-1:0] state;
    input [TRACKERS-1:0] err;
    integer n;
    begin
      send_fields = {SEND_W{1'b0}};
      for (n = 0; n < TRACKERS; n = n + 1) begin
        if (pick[n]) begin
          send_fields = send_fields | {n[TRK_W-1:0], src[n*CORE_W+:CORE_W],
              tag[n*`BHN_TAG_W+:`BHN_TAG_W], state[n*`BHN_STATE_W+:`BHN_STATE_W], err[n]};
        end
      end
    end
  endfunction

  assign {snd_id_mux, snd_src_mux, snd_tag_mux, snd_state_mux, snd_err_mux} = send_fields(
      snd_pick, ent_src, ent_tag, ent_grant_state, ent_rd_err
  );
  assign {read_id_mux, read_src_mux, read_tag_mux, read_state_mux, read_err_mux} = send_fields(
      read_send_vec, ent_src, ent_tag, ent_grant_state, ent_rd_err
  );

  // ==========================================================================
  // Memory reads and snoop commands
  // ==========================================================================
  // Memory reads
  assign mrd_valid = mrd_any;
  assign mrd_id = mrd_id_mux;
  assign mrd_line = mrd_line_mux;

  // Snoop commands
  assign snp_cmd_valid = snp_any;
  assign snp_cmd_id = snp_id_mux;
  assign snp_cmd_op = snp_op_mux;
  assign snp_cmd_tgt = snp_tgt_mux;
  assign snp_cmd_addr = snp_addr_mux;
  assign snp_cmd_rq_node = snp_src_mux;
  assign snp_cmd_rq_tag = snp_tag_mux;
  assign snp_cmd_dirty_ok = snp_dirty_ok_mux;

  // ==========================================================================
  // Data sends
  // ==========================================================================
  // A read that completes for an entry waiting on it goes straight to the
  // send port while the holding register is empty, so the fill path keeps
  // its cycle. Otherwise the entry asks the arbiter on the next cycle.
  assign snd_grant_vec = (snd_pick & {TRACKERS{snd_load}}) |
      (read_send_vec & {TRACKERS{!snd_hold_valid_reg && snd_ready}});

  // Holding register
  always @(posedge clk) begin
    if (!rst_n) begin
      snd_hold_valid_reg <= 1'b0;
    end else if (snd_load) begin
      snd_hold_valid_reg <= snd_any;
    end
  end

  always @(posedge clk) begin
    if (snd_load) begin
      snd_hold_id_reg    <= snd_id_mux;
      snd_hold_node_reg  <= snd_src_mux;
      snd_hold_tag_reg   <= snd_tag_mux;
      snd_hold_state_reg <= snd_state_mux;
      snd_hold_err_reg   <= snd_err_mux;
    end
  end

  // Send port
  assign snd_valid = snd_hold_valid_reg || read_direct;
  assign snd_id = snd_hold_valid_reg ? snd_hold_id_reg : read_id_mux;
  assign snd_node = snd_hold_valid_reg ? snd_hold_node_reg : read_src_mux;
  assign snd_tag = snd_hold_valid_reg ? snd_hold_tag_reg : read_tag_mux;
  assign snd_state = snd_hold_valid_reg ? snd_hold_state_reg : read_state_mux;
  assign snd_status = (snd_hold_valid_reg ? snd_hold_err_reg : read_err_mux) ?
      `BHN_ST_ERR : `BHN_ST_OK;

  // ==========================================================================
  // Write-back lines and steering
  // ==========================================================================
  reg              steer_valid_reg;
  reg              steer_opnd_reg;
  reg [ TRK_W-1:0] steer_id_reg;
  reg [ WBL_W-1:0] steer_wbl_reg;
  reg [LINE_W-1:0] steer_line_reg;
  reg              wbl_rel_valid_reg;
  reg [ WBL_W-1:0] wbl_rel_idx_reg;

  assign wbl_req_valid = wbl_any && !opnd_turn_reg;
  assign wbl_req_line = wbl_line_mux;

  // Steering follows the reservation or operand grant by one cycle, well
  // ahead of any data for the tag, which needs a response or snoop sent
  // after this point. A result line of a line operation is not steered.
  assign opnd_fire = opnd_any && !wbl_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      opnd_turn_reg <= 1'b0;
    end else begin
      opnd_turn_reg <= opnd_any && wbl_fire;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      steer_valid_reg   <= 1'b0;
      wbl_rel_valid_reg <= 1'b0;
    end else begin
      steer_valid_reg   <= (wbl_fire && wbl_steer_mux) || opnd_fire;
      wbl_rel_valid_reg <= snp_done_valid && done_need_wbl_mux && !snp_done_dirty;
    end
  end

  always @(posedge clk) begin
    if (wbl_fire) begin
      steer_id_reg   <= wbl_id_mux;
      steer_wbl_reg  <= wbl_idx;
      steer_line_reg <= wbl_line_mux;
      steer_opnd_reg <= 1'b0;
    end else if (opnd_fire) begin
      steer_id_reg   <= opnd_id_mux;
      steer_line_reg <= opnd_line_mux;
      steer_opnd_reg <= 1'b1;
    end
    if (snp_done_valid) begin
      wbl_rel_idx_reg <= done_wbl_mux;
    end
  end

  assign steer_valid   = steer_valid_reg;
  assign steer_opnd    = steer_opnd_reg;
  assign steer_tag     = {{(`BHN_TAG_W - TRK_W) {1'b0}}, steer_id_reg};
  assign steer_wbl     = steer_wbl_reg;
  assign steer_line    = steer_line_reg;
  assign wbl_rel_valid = wbl_rel_valid_reg;
  assign wbl_rel_idx   = wbl_rel_idx_reg;

  // ==========================================================================
  // Line operations
  // ==========================================================================
  // Kind of line operation
  reg [1:0] lop_kind_mux;

  always @(*) begin
    case (lop_class_mux)
      `BHN_RC_DMA_WRITE: lop_kind_mux = KIND_DMA_WRITE;
      `BHN_RC_DMA_READ:  lop_kind_mux = KIND_DMA_READ;
      default:           lop_kind_mux = KIND_ATOMIC;
    endcase
  end

  assign lop_valid = lop_any;
  assign lop_id    = lop_id_mux;
  assign lop_kind  = lop_kind_mux;
  assign lop_err   = lop_err_mux;
  assign lop_aop   = lop_aop_mux;
  assign lop_word  = lop_word_mux;
  assign lop_node  = lop_node_mux;
  assign lop_tag   = lop_tag_mux;
  assign lop_wbl   = lop_wbl_mux;

endmodule
