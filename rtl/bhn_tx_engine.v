// ============================================================================
// bhn_tx_engine.v : abort and commit engine
// ============================================================================
`include "bhn_defs.vh"

// SETS is unused because the engine only sees scrub pass ends.
/* verilator lint_off UNUSEDPARAM */
module bhn_tx_engine #(
    parameter NUM_CORES = 64,
    parameter SETS      = 2048
) (
    /* verilator lint_on UNUSEDPARAM */
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // TxBegin, Commit, core Abort from ingress
    input  wire                                                 txc_valid,
    output wire                                                 txc_ready,
    input  wire [                            `BHN_REQ_OP_W-1:0] txc_op,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] txc_src,
    input  wire [                                NUM_CORES-1:0] txc_src_hot,
    input  wire [                               `BHN_TAG_W-1:0] txc_tag,
    input  wire [                              `BHN_ADDR_W-1:0] txc_addr,
    // AbortAck from ingress
    input  wire                                                 aack_valid,
    input  wire [((NUM_CORES > 1) ? $clog2(NUM_CORES) : 1)-1:0] aack_src,
    // Comp answers to egress
    output wire                                                 rsp_txe_valid,
    input  wire                                                 rsp_txe_ready,
    output wire [                               `BHN_RSP_W-1:0] rsp_txe_flit,
    // Abort flits to egress
    output wire                                                 snp_abt_valid,
    input  wire                                                 snp_abt_ready,
    output wire [                               `BHN_SNP_W-1:0] snp_abt_flit,
    // to the pipeline
    output wire [                              4*NUM_CORES-1:0] live_map,
    output wire [                              4*NUM_CORES-1:0] dead_map,
    output wire [                      `BHN_TS_W*NUM_CORES-1:0] start_ts,
    // abort requests from D3
    input  wire                                                 abr_valid,
    input  wire [                                NUM_CORES-1:0] abr_cores,
    input  wire [                              2*NUM_CORES-1:0] abr_epochs,
    input  wire [                             `BHN_CAUSE_W-1:0] abr_cause,
    input  wire [                                NUM_CORES-1:0] abr_false,
    // scrubber
    input  wire                                                 scrub_pass_end,
    input  wire                                                 scrub_parity,
    output wire                                                 tx_held,
    // counter increments
    output wire [                    $clog2(NUM_CORES + 1)-1:0] cnt_abort_conflict,
    output wire [                    $clog2(NUM_CORES + 1)-1:0] cnt_abort_capacity,
    output wire [                    $clog2(NUM_CORES + 1)-1:0] cnt_abort_other,
    output wire [                    $clog2(NUM_CORES + 1)-1:0] cnt_false_conflict,
    // error events, [0] REQ and [1] RSP
    output wire [                                          1:0] err_valid,
    output wire [                                      2*4-1:0] err_code,
    output wire [                            2*`BHN_NODE_W-1:0] err_node,
    output wire [                                      2*2-1:0] err_chan,
    output wire [                            2*`BHN_ADDR_W-1:0] err_addr
);

  localparam CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam CNT_INC_W = $clog2(NUM_CORES + 1);
  localparam [1:0] CHAN_REQ = 2'd0;
  localparam [1:0] CHAN_RSP = 2'd1;

  // ==========================================================================
  // AbortAck register
  // ==========================================================================
  // AbortAck is taken a cycle late, which keeps its decode off the record
  // update path. Nothing waits on it but a held TxBegin.
  reg              aack_valid_reg;
  reg [CORE_W-1:0] aack_src_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aack_valid_reg <= 1'b0;
    end else begin
      aack_valid_reg <= aack_valid;
    end
  end

  always @(posedge clk) begin
    aack_src_reg <= aack_src;
  end

  // ==========================================================================
  // Records
  // ==========================================================================
  wire [              NUM_CORES-1:0] ans_take;
  wire [              NUM_CORES-1:0] ans_valid;
  wire [   `BHN_TAG_W*NUM_CORES-1:0] ans_tag;
  wire [`BHN_STATUS_W*NUM_CORES-1:0] ans_status;
  wire [              NUM_CORES-1:0] abort_pending;
  wire [              NUM_CORES-1:0] slice_abort;
  wire [              NUM_CORES-1:0] abort_match;
  wire [            2*NUM_CORES-1:0] slice_abort_epochs;
  wire                               core_abort;
  wire                               tx_state_err;
  wire                               unexp_ack;

  bhn_tx_table #(
      .NUM_CORES(NUM_CORES)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .txc_valid         (txc_valid),
      .txc_ready         (txc_ready),
      .txc_op            (txc_op),
      .txc_src_hot       (txc_src_hot),
      .txc_tag           (txc_tag),
      .txc_ts            (txc_addr[`BHN_TS_W-1:0]),
      .aack_valid        (aack_valid_reg),
      .aack_src          (aack_src_reg),
      .abr_valid         (abr_valid),
      .abr_cores         (abr_cores),
      .abr_epochs        (abr_epochs),
      .abort_pending     (abort_pending),
      .scrub_pass_end    (scrub_pass_end),
      .scrub_parity      (scrub_parity),
      .ans_take          (ans_take),
      .ans_valid         (ans_valid),
      .ans_tag           (ans_tag),
      .ans_status        (ans_status),
      .live_map          (live_map),
      .dead_map          (dead_map),
      .start_ts          (start_ts),
      .tx_held           (tx_held),
      .slice_abort       (slice_abort),
      .abort_match       (abort_match),
      .slice_abort_epochs(slice_abort_epochs),
      .core_abort        (core_abort),
      .tx_state_err      (tx_state_err),
      .unexp_ack         (unexp_ack)
  );

  // ==========================================================================
  // Answers and Abort flits
  // ==========================================================================
  bhn_tx_rsp #(
      .NUM_CORES(NUM_CORES)
  ) u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .ans_valid    (ans_valid),
      .ans_tag      (ans_tag),
      .ans_status   (ans_status),
      .ans_take     (ans_take),
      .rsp_txe_valid(rsp_txe_valid),
      .rsp_txe_ready(rsp_txe_ready),
      .rsp_txe_flit (rsp_txe_flit)
  );

  // A core Abort ends only the record that txc names. The grant search takes
  // the matching records apart from the request valid and that one core,
  // because both come late.
  bhn_tx_abort #(
      .NUM_CORES(NUM_CORES)
  ) u_abort (
      .clk          (clk),
      .rst_n        (rst_n),
      .set_cores    (slice_abort),
      .set_valid    (abr_valid),
      .set_match    (abort_match),
      .end_cores    (txc_src_hot),
      .end_valid    (core_abort),
      .set_epochs   (slice_abort_epochs),
      .set_cause    (abr_cause),
      .pending      (abort_pending),
      .snp_abt_valid(snp_abt_valid),
      .snp_abt_ready(snp_abt_ready),
      .snp_abt_flit (snp_abt_flit)
  );

  // ==========================================================================
  // Abort counters
  // ==========================================================================
  // The aborted cores are registered first and counted in the next cycle,
  // to keep the population count off the abort decision path.
  reg  [   NUM_CORES-1:0] aborted_reg;
  reg  [   NUM_CORES-1:0] aborted_false_reg;
  reg  [`BHN_CAUSE_W-1:0] aborted_cause_reg;
  reg                     core_abort_reg;
  wire [   CNT_INC_W-1:0] aborted_count;
  wire [   CNT_INC_W-1:0] false_count;
  wire [   CNT_INC_W-1:0] other_count;
  wire                    cause_conflict;
  wire                    cause_capacity;

  reg  [   CNT_INC_W-1:0] cnt_conflict_reg;
  reg  [   CNT_INC_W-1:0] cnt_capacity_reg;
  reg  [   CNT_INC_W-1:0] cnt_other_reg;
  reg  [   CNT_INC_W-1:0] cnt_false_reg;

  bhn_popcount #(
      .WIDTH(NUM_CORES)
  ) u_aborted_count (
      .in_vec(aborted_reg),
      .count (aborted_count)
  );

  bhn_popcount #(
      .WIDTH(NUM_CORES)
  ) u_false_count (
      .in_vec(aborted_false_reg),
      .count (false_count)
  );

  assign cause_conflict = (aborted_cause_reg == `BHN_CAUSE_CONFLICT);
  assign cause_capacity = (aborted_cause_reg == `BHN_CAUSE_CAPACITY);

  // A core Abort and a slice abort of the same core never meet in one cycle,
  // because the core Abort applies first and ends the epoch.
  assign other_count = ((cause_conflict || cause_capacity) ? {CNT_INC_W{1'b0}} : aborted_count) +
      {{(CNT_INC_W - 1) {1'b0}}, core_abort_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted_reg       <= {NUM_CORES{1'b0}};
      aborted_false_reg <= {NUM_CORES{1'b0}};
      aborted_cause_reg <= `BHN_CAUSE_NONE;
      core_abort_reg    <= 1'b0;
      cnt_conflict_reg  <= {CNT_INC_W{1'b0}};
      cnt_capacity_reg  <= {CNT_INC_W{1'b0}};
      cnt_other_reg     <= {CNT_INC_W{1'b0}};
      cnt_false_reg     <= {CNT_INC_W{1'b0}};
    end else begin
      aborted_reg       <= slice_abort;
      aborted_false_reg <= slice_abort & abr_false;
      aborted_cause_reg <= abr_cause;
      core_abort_reg    <= core_abort;
      cnt_conflict_reg  <= cause_conflict ? aborted_count : {CNT_INC_W{1'b0}};
      cnt_capacity_reg  <= cause_capacity ? aborted_count : {CNT_INC_W{1'b0}};
      cnt_other_reg     <= other_count;
      cnt_false_reg     <= false_count;
    end
  end

  assign cnt_abort_conflict = cnt_conflict_reg;
  assign cnt_abort_capacity = cnt_capacity_reg;
  assign cnt_abort_other    = cnt_other_reg;
  assign cnt_false_conflict = cnt_false_reg;

  // ==========================================================================
  // Error events
  // ==========================================================================
  reg                    req_err_reg;
  reg  [`BHN_NODE_W-1:0] req_err_node_reg;
  reg  [`BHN_ADDR_W-1:0] req_err_addr_reg;
  reg                    rsp_err_reg;
  reg  [`BHN_NODE_W-1:0] rsp_err_node_reg;

  wire [`BHN_NODE_W-1:0] txc_node;
  wire [`BHN_NODE_W-1:0] aack_node;

  generate
    if (CORE_W < `BHN_NODE_W) begin : g_node_pad
      assign txc_node  = {{(`BHN_NODE_W - CORE_W) {1'b0}}, txc_src};
      assign aack_node = {{(`BHN_NODE_W - CORE_W) {1'b0}}, aack_src_reg};
    end else begin : g_node_full
      assign txc_node  = txc_src;
      assign aack_node = aack_src_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      req_err_reg <= 1'b0;
      rsp_err_reg <= 1'b0;
    end else begin
      req_err_reg <= tx_state_err;
      rsp_err_reg <= unexp_ack;
    end
  end

  always @(posedge clk) begin
    if (tx_state_err) begin
      req_err_node_reg <= txc_node;
      req_err_addr_reg <= txc_addr;
    end
    if (unexp_ack) begin
      rsp_err_node_reg <= aack_node;
    end
  end

  assign err_valid = {rsp_err_reg, req_err_reg};
  assign err_code  = {`BHN_ERR_UNEXP_RSP, `BHN_ERR_TX_STATE};
  assign err_node  = {rsp_err_node_reg, req_err_node_reg};
  assign err_chan  = {CHAN_RSP, CHAN_REQ};
  assign err_addr  = {{`BHN_ADDR_W{1'b0}}, req_err_addr_reg};

endmodule
